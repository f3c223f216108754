#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "device.h"
#include "harness.h"
#include "test_registry.h"

using namespace lbn;

namespace {

class Recorder : public Reporter {
 public:
  void violation(int, uint64_t cycle, int, const std::string& cmd, const std::string& rule,
                 const std::string& detail) override {
    rules.insert(rule);
    if (first.empty()) first = "cycle " + std::to_string(cycle) + " " + cmd + ": " + rule + ": " + detail;
    cycles.push_back(cycle);
  }
  void error(const std::string& message) override { rules.insert("error:" + message); }
  void info(const std::string&) override {}
  bool verbose() const override { return false; }

  std::set<std::string> rules;
  std::vector<uint64_t> cycles;
  std::string first;
};

// a timing-set update as the harness drives it, at controller cycles
struct UpdateStep {
  Timing next{};
  uint64_t begin = 0;
  uint64_t load = 0;
  uint64_t end = 0;
};

// Commands at DRAM-clock times, replayed into a fresh device model after a
// legal initialization that ends before kStart. The clock runs at the default
// period unless the script changes it from a cycle on or stops it before a
// cycle.
struct Script {
  static constexpr int64_t kStart = 2 * 1400;

  std::multimap<int64_t, RowCmd> rows;
  std::map<int64_t, ColCmd> cols;
  Timing timing{};
  CtrlCfg cfg{};
  DevicePart part = reference_part();
  TempRate rate = TEMP_1X;
  std::map<uint64_t, int64_t> period_from;
  std::map<uint64_t, int64_t> stop_before;
  std::vector<UpdateStep> updates;
  uint64_t extra_cycles = 40;
  bool skip_init = false;
  uint64_t complete_cycle = 5;
  uint64_t release_cycle = 455;
  uint64_t first_mrw_cycle = 1355;
  std::function<void(DeviceModel&, uint64_t)> each_cycle;

  void row(int64_t t, RowOp op, unsigned bank = 0, unsigned row_addr = 0) { rows.emplace(t, RowCmd{op, bank, row_addr}); }
  void line(int64_t t, ColOp op, unsigned bank, unsigned lcol = 0) {
    for (unsigned atom = 0; atom < 4; ++atom) {
      ColOp atom_op = op;
      if (atom < 3 && op == ColOp::RDA) atom_op = ColOp::RD;
      if (atom < 3 && op == ColOp::WRA) atom_op = ColOp::WR;
      cols[t + atom] = ColCmd{atom_op, bank, lcol * 4 + atom};
    }
  }
  void mrw(int64_t t, unsigned addr, unsigned value) { row(t, RowOp::MRW, 0, (addr << 8) | value); }

  Recorder run(const Build& build) {
    Recorder recorder;
    DeviceModel device(0, recorder, 7, build);
    device.set_timing(timing);
    device.set_cfg(cfg);
    device.set_part(part);
    if (!skip_init) {
      int64_t t = 2 * static_cast<int64_t>(first_mrw_cycle);
      unsigned data = build.ecc ? MR_DATA_ECC : MR_DATA_DM;
      mrw(t, MR_RL, timing.t_rl);
      mrw(t + 10, MR_WL, timing.t_wl);
      mrw(t + 20, MR_WR, timing.t_wr);
      mrw(t + 30, MR_DATA, data);
      mrw(t + 40, MR_REF, 0);
    }
    int64_t last = 0;
    if (!rows.empty()) last = std::max(last, rows.rbegin()->first);
    if (!cols.empty()) last = std::max(last, cols.rbegin()->first);
    uint64_t end = static_cast<uint64_t>(last / 2) + extra_cycles;
    for (const UpdateStep& u : updates) end = std::max(end, u.end);
    bool timed = !period_from.empty() || !stop_before.empty();
    int64_t period = 2 * kDefaultTck;
    int64_t start = 0;
    for (uint64_t c = 0; c <= end; ++c) {
      bool reset_n = c >= release_cycle;
      bool complete = c >= complete_cycle;
      auto stop = stop_before.find(c);
      if (stop != stop_before.end()) {
        device.clock_stopped(static_cast<uint64_t>(start), static_cast<uint64_t>(start + stop->second));
        start += stop->second;
      }
      auto change = period_from.find(c);
      if (change != period_from.end()) period = change->second;
      if (timed) device.set_clock(static_cast<uint64_t>(start), static_cast<uint64_t>(period / 2));
      start += period;
      device.begin_cycle(c, reset_n, complete, rate);
      for (const UpdateStep& u : updates) {
        if (c == u.begin) device.begin_update(u.next);
      }
      for (int slot = 0; slot < 2; ++slot) {
        int64_t t = 2 * static_cast<int64_t>(c) + slot;
        auto range = rows.equal_range(t);
        for (auto it = range.first; it != range.second; ++it) device.row_command(slot, it->second);
        auto col = cols.find(t);
        device.col_command(slot, col == cols.end() ? ColCmd{} : col->second);
      }
      device.end_cycle();
      for (const UpdateStep& u : updates) {
        if (c == u.load) device.load(c);
      }
      if (each_cycle) each_cycle(device, c);
      for (const UpdateStep& u : updates) {
        if (c == u.end && device.updating()) device.end_update();
      }
    }
    return recorder;
  }
};

// An exact case fails on any rule but the expected one.
struct Case {
  std::string name;
  std::string expect;
  std::function<void(Script&)> build;
  bool exact = false;
};

}  // namespace

LBN_TEST(device_selftest) {
  const int64_t T = Script::kStart;
  Timing base = h.timing();
  CtrlCfg cfg = h.cfg();
  const Timing& d = base;

  std::vector<Case> cases = {
      {"legal init", "", [](Script&) {}},
      {"legal read", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 1, 7);
         s.line(T + d.t_rcd_rd, ColOp::RDA, 1, 2);
       }},
      {"tRCD read", "tRCD_RD", [&](Script& s) {
         s.row(T, RowOp::ACT, 1, 7);
         s.line(T + d.t_rcd_rd - 1, ColOp::RD, 1);
       }},
      {"tRCD write ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 1, 7);
         s.line(T + d.t_rcd_wr, ColOp::WR, 1);
       }},
      {"tRCD write", "tRCD_WR", [&](Script& s) {
         s.row(T, RowOp::ACT, 1, 7);
         s.line(T + d.t_rcd_wr - 1, ColOp::WR, 1);
       }},
      {"tRAS ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras, RowOp::PRE, 2);
       }},
      {"tRAS", "tRAS", [&](Script& s) {
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras - 1, RowOp::PRE, 2);
       }},
      {"tRP ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras, RowOp::PRE, 2);
         s.row(T + d.t_rc + d.t_rp, RowOp::ACT, 2, 3);
       }},
      {"tRP", "tRP", [&](Script& s) {
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras + 10, RowOp::PRE, 2);
         s.row(T + d.t_ras + 10 + d.t_rp - 1, RowOp::ACT, 2, 3);
       }},
      // tRP of one clock leaves tRC alone to space the ACTs, so the part is
      // one that meets the set
      {"tRC ok", "", [&](Script& s) {
         s.timing.t_rp = 1;
         s.part = part_for(s.timing, kDefaultTck);
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras, RowOp::PRE, 2);
         s.row(T + d.t_rc, RowOp::ACT, 2, 3);
       }},
      {"tRC", "tRC", [&](Script& s) {
         s.timing.t_rp = 1;
         s.part = part_for(s.timing, kDefaultTck);
         s.row(T, RowOp::ACT, 2, 1);
         s.row(T + d.t_ras, RowOp::PRE, 2);
         s.row(T + d.t_rc - 1, RowOp::ACT, 2, 3);
       }},
      {"tRRD ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + d.t_rrd, RowOp::ACT, 1, 1);
       }},
      {"tRRD", "tRRD", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + d.t_rrd - 1, RowOp::ACT, 1, 1);
       }},
      {"tFAW ok", "", [&](Script& s) {
         for (unsigned b = 0; b < 4; ++b) s.row(T + 2 * b, RowOp::ACT, b, 1);
         s.row(T + d.t_faw, RowOp::ACT, 4, 1);
       }},
      {"tFAW", "tFAW", [&](Script& s) {
         for (unsigned b = 0; b < 4; ++b) s.row(T + 2 * b, RowOp::ACT, b, 1);
         s.row(T + d.t_faw - 1, RowOp::ACT, 4, 1);
       }},
      {"tCCD", "tCCD", [&](Script& s) {
         s.timing.t_ccd = 2;
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
       }},
      {"tWTR ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 2, RowOp::ACT, 1, 1);
         s.line(T + 30, ColOp::WR, 0);
         s.line(T + 30 + 3 + d.t_wl + 1 + d.t_wtr, ColOp::RD, 1);
       }},
      {"tWTR", "tWTR", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 2, RowOp::ACT, 1, 1);
         s.line(T + 30, ColOp::WR, 0);
         s.line(T + 30 + 3 + d.t_wl + 1 + d.t_wtr - 1, ColOp::RD, 1);
       }},
      {"tRTRS ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 2, RowOp::ACT, 1, 1);
         s.line(T + 30, ColOp::RD, 0);
         s.line(T + 30 + 3 + d.t_rl + 1 + d.t_rtrs - d.t_wl, ColOp::WR, 1);
       }},
      {"tRTRS", "tRTRS", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 2, RowOp::ACT, 1, 1);
         s.line(T + 30, ColOp::RD, 0);
         s.line(T + 30 + 3 + d.t_rl + 1 + d.t_rtrs - d.t_wl - 1, ColOp::WR, 1);
       }},
      {"tRTP ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
         s.row(T + 43 + d.t_rtp, RowOp::PRE, 0);
       }},
      {"tRTP", "tRTP", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
         s.row(T + 43 + d.t_rtp - 1, RowOp::PRE, 0);
       }},
      {"tWR ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::WR, 0);
         s.row(T + 43 + d.t_wl + 1 + d.t_wr, RowOp::PRE, 0);
       }},
      {"tWR", "tWR", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::WR, 0);
         s.row(T + 43 + d.t_wl + 1 + d.t_wr - 1, RowOp::PRE, 0);
       }},
      {"WRA then ACT ok", "", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::WRA, 0);
         s.row(T + 43 + d.t_wl + 1 + d.t_wr + d.t_rp, RowOp::ACT, 0, 2);
       }},
      {"WRA then early ACT", "tRP", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::WRA, 0);
         s.row(T + 43 + d.t_wl + 1 + d.t_wr + d.t_rp - 1, RowOp::ACT, 0, 2);
       }},
      {"RDA before tRAS then ACT", "tRP", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + d.t_rcd_rd, ColOp::RDA, 0);
         s.row(T + d.t_ras + d.t_rp - 1, RowOp::ACT, 0, 2);
       }},
      {"tRFCpb ok", "", [&](Script& s) {
         s.row(T, RowOp::REFPB, 3);
         s.row(T + d.t_rfc_pb, RowOp::ACT, 3, 1);
       }},
      {"tRFCpb", "tRFCpb", [&](Script& s) {
         s.row(T, RowOp::REFPB, 3);
         s.row(T + d.t_rfc_pb - 1, RowOp::ACT, 3, 1);
       }},
      {"tRFCab ok", "", [&](Script& s) {
         s.row(T, RowOp::REFAB);
         s.row(T + d.t_rfc_ab, RowOp::ACT, 3, 1);
       }},
      {"tRFCab", "tRFCab", [&](Script& s) {
         s.row(T, RowOp::REFAB);
         s.row(T + d.t_rfc_ab - 1, RowOp::ACT, 5, 1);
       }},
      {"tRFMpb", "tRFMpb", [&](Script& s) {
         s.row(T, RowOp::RFMPB, 6);
         s.row(T + d.t_rfm_pb - 1, RowOp::ACT, 6, 1);
       }},
      // all-bank commands wait for the refresh of every bank
      {"PREA after tRFCpb ok", "", [&](Script& s) {
         s.row(T, RowOp::REFPB, 3);
         s.row(T + d.t_rrefd, RowOp::ACT, 0, 1);
         s.row(T + d.t_rfc_pb, RowOp::PREA);
       }},
      {"PREA inside tRFCpb", "tRFCpb", [&](Script& s) {
         s.row(T, RowOp::REFPB, 7);
         s.row(T + d.t_rrefd, RowOp::ACT, 0, 1);
         s.row(T + d.t_rfc_pb - 1, RowOp::PREA);
       }},
      {"PREA inside tRFMpb", "tRFMpb", [&](Script& s) {
         s.row(T, RowOp::RFMPB, 6);
         s.row(T + d.t_rfm_pb - 1, RowOp::PREA);
       }},
      {"PRE inside tRFCpb", "tRFCpb", [&](Script& s) {
         s.row(T, RowOp::REFPB, 2);
         s.row(T + d.t_rfc_pb - 1, RowOp::PRE, 2);
       }},
      {"PDE inside tRFCpb", "tRFCpb", [&](Script& s) {
         s.row(T, RowOp::REFPB, 4);
         s.row(T + d.t_rfc_pb - 1, RowOp::PDE);
       }},
      {"SRE inside tRFMpb", "tRFMpb", [&](Script& s) {
         s.row(T, RowOp::RFMPB, 1);
         s.row(T + d.t_rfm_pb - 1, RowOp::SRE);
       }},
      {"tRREFD ok", "", [&](Script& s) {
         s.row(T, RowOp::REFPB, 0);
         s.row(T + d.t_rrefd, RowOp::ACT, 1, 1);
         s.row(T + d.t_rrefd + 1, RowOp::REFPB, 2);
         s.row(T + 2 * d.t_rrefd + 1, RowOp::REFPB, 3);
       }},
      {"tRREFD to ACT", "tRREFD", [&](Script& s) {
         s.row(T, RowOp::REFPB, 0);
         s.row(T + d.t_rrefd - 1, RowOp::ACT, 1, 1);
       }},
      {"tRREFD to REFpb", "tRREFD", [&](Script& s) {
         s.row(T, RowOp::REFPB, 0);
         s.row(T + d.t_rrefd - 1, RowOp::REFPB, 1);
       }},
      {"tMRD", "tMRD", [&](Script& s) {
         s.mrw(T, MR_REF, 0);
         s.row(T + d.t_mrd - 1, RowOp::ACT, 1, 1);
       }},
      {"tXP ok", "", [&](Script& s) {
         s.row(T, RowOp::PDE);
         s.row(T + 10, RowOp::PDX);
         s.row(T + 10 + d.t_xp, RowOp::ACT, 0, 1);
       }},
      {"tXP", "tXP", [&](Script& s) {
         s.row(T, RowOp::PDE);
         s.row(T + 10, RowOp::PDX);
         s.row(T + 10 + d.t_xp - 1, RowOp::ACT, 0, 1);
       }},
      {"tXS ok", "", [&](Script& s) {
         s.row(T, RowOp::SRE);
         s.row(T + d.t_xs, RowOp::SRX);
         s.row(T + 2 * d.t_xs, RowOp::REFAB);
         s.row(T + 2 * d.t_xs + d.t_rfc_ab, RowOp::ACT, 0, 1);
       }},
      {"tXS", "tXS", [&](Script& s) {
         s.row(T, RowOp::SRE);
         s.row(T + d.t_xs, RowOp::SRX);
         s.row(T + 2 * d.t_xs - 1, RowOp::REFAB);
       }},
      {"ACT after SRX without REFab", "selfrefresh", [&](Script& s) {
         s.row(T, RowOp::SRE);
         s.row(T + d.t_xs, RowOp::SRX);
         s.row(T + 2 * d.t_xs, RowOp::ACT, 0, 1);
       }},
      {"MRW with an open bank", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.mrw(T + 40, MR_REF, 0);
       }},
      {"self-refresh residency", "tXS", [&](Script& s) {
         s.row(T, RowOp::SRE);
         s.row(T + d.t_xs - 1, RowOp::SRX);
       }},
      {"command in power-down", "powerdown", [&](Script& s) {
         s.row(T, RowOp::PDE);
         s.row(T + 10, RowOp::ACT, 0, 1);
       }},
      {"command in self-refresh", "selfrefresh", [&](Script& s) {
         s.row(T, RowOp::SRE);
         s.row(T + 10, RowOp::REFPB, 0);
       }},
      {"PDE with an open bank", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 40, RowOp::PDE);
       }},
      {"ACT to an open bank", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + d.t_rc, RowOp::ACT, 0, 2);
       }},
      {"RD to a closed bank", "bank_state", [&](Script& s) { s.line(T, ColOp::RD, 0); }},
      {"RD after RDA", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RDA, 0);
         s.line(T + 44, ColOp::RD, 0);
       }},
      {"REFpb to an open bank", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 40, RowOp::REFPB, 0);
       }},
      {"REFab with a bank open", "bank_state", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.row(T + 40, RowOp::REFAB);
       }},
      {"atom missing", "line_split", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
         s.cols.erase(T + 42);
       }},
      {"atoms out of order", "line_split", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
         std::swap(s.cols[T + 41], s.cols[T + 42]);
       }},
      {"early auto-precharge", "line_split", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::RD, 0);
         s.cols[T + 41].op = ColOp::RDA;
       }},
      {"mixed line", "line_split", [&](Script& s) {
         s.row(T, RowOp::ACT, 0, 1);
         s.line(T + 40, ColOp::WR, 0);
         s.cols[T + 42].op = ColOp::RD;
       }},
      {"command before init", "init", [&](Script& s) {
         s.skip_init = true;
         s.row(2 * 1355, RowOp::ACT, 0, 1);
       }},
      {"reset released early", "init", [&](Script& s) { s.release_cycle = 454; }},
      {"first command early", "init", [&](Script& s) { s.first_mrw_cycle = 1354; }},
      {"wrong mode-register value", "mode_register", [&](Script& s) {
         s.skip_init = true;
         int64_t t = 2 * 1355;
         s.mrw(t, MR_RL, d.t_rl + 1);
       }},
      {"wrong mode-register order", "init", [&](Script& s) {
         s.skip_init = true;
         int64_t t = 2 * 1355;
         s.mrw(t, MR_WL, d.t_wl);
       }},
  };

  // the refresh deadline and the activation limit need long runs
  int64_t period = 8 * static_cast<int64_t>(d.t_refi_pb);
  int64_t slack = static_cast<int64_t>(cfg.ref_postpone_max) + 1;
  cases.push_back({"refresh deadline", "refresh_deadline", [&](Script& s) {
                     s.row(T + slack * period + 40, RowOp::NOP);
                   }});
  cases.push_back({"refresh kept", "", [&](Script& s) {
                     for (int64_t k = 0; k < 12; ++k) {
                       for (unsigned b = 0; b < kBanks; ++b) s.row(T + k * period + b * 16, RowOp::REFPB, b);
                     }
                   }});
  cases.push_back({"refresh deadline at 4x", "refresh_deadline", [&](Script& s) {
                     s.rate = TEMP_4X;
                     s.row(T + slack * (period / 4) + 40, RowOp::NOP);
                   }});
  cases.push_back({"activation limit", h.build().rfm ? "rfm_limit" : "", [&](Script& s) {
                     s.cfg.ref_en = 0;
                     for (int k = 0; k <= kRfmLimit; ++k) {
                       s.row(T + k * (d.t_ras + d.t_rp), RowOp::ACT, 0, 1);
                       s.row(T + k * (d.t_ras + d.t_rp) + d.t_ras, RowOp::PRE, 0);
                     }
                   }});
  cases.push_back({"activation limit with RFM", "", [&](Script& s) {
                     s.cfg.ref_en = 0;
                     int64_t t = T;
                     for (int k = 0; k <= kRfmLimit; ++k) {
                       s.row(t, RowOp::ACT, 0, 1);
                       s.row(t + d.t_ras, RowOp::PRE, 0);
                       t += d.t_ras + d.t_rp;
                       if (k == 150) {
                         s.row(t, RowOp::RFMPB, 0);
                         t += d.t_rfm_pb;
                       }
                     }
                   }});

  // Frequency switches through self-refresh. Set A runs at the reset clock
  // and set B at half of it. The testbench clock source rounds each period up
  // to an even number of fs, so both sets meet the reference part there.
  const int64_t period_a = 2 * kDefaultTck;
  const int64_t period_b = 4444446;
  const int64_t stop = 1000000000;
  Timing set_b = base;
  set_b.t_rc = 21;
  set_b.t_ras = 14;
  set_b.t_rp = 8;
  set_b.t_rrd = 1;
  set_b.t_faw = 8;
  set_b.t_ccd = 1;
  set_b.t_rcd_rd = 8;
  set_b.t_rcd_wr = 3;
  set_b.t_rl = 9;
  set_b.t_wl = 7;
  set_b.t_wtr = 2;
  set_b.t_rtp = 2;
  set_b.t_wr = 9;
  set_b.t_rtrs = 1;
  set_b.t_rrefd = 4;
  set_b.t_mrd = 5;
  set_b.t_xp = 4;
  set_b.t_rfc_pb = 126;
  set_b.t_rfc_ab = 171;
  set_b.t_rfm_pb = 90;
  set_b.t_xs = 176;
  set_b.t_refi_pb = 219;
  set_b.t_refi = 1755;

  // Two rows with a read, a write and a read on the counts of set t from time
  // at, each as early as the set allows, and both banks closed again. Returns
  // the first time every bank may activate.
  auto traffic = [](Script& s, const Timing& t, int64_t at) {
    int64_t act_read = at;
    int64_t act_write = at + t.t_rrd;
    int64_t read = act_read + t.t_rcd_rd;
    int64_t write = std::max(act_write + t.t_rcd_wr, read + 3 + t.t_rl + 1 + t.t_rtrs - t.t_wl);
    int64_t read_again = write + 3 + t.t_wl + 1 + t.t_wtr;
    int64_t pre_write = std::max(act_write + t.t_ras, write + 3 + t.t_wl + 1 + t.t_wr);
    int64_t pre_read = std::max({act_read + t.t_ras, read_again + 3 + t.t_rtp, pre_write + 1});
    s.row(act_read, RowOp::ACT, 1, 5);
    s.row(act_write, RowOp::ACT, 2, 6);
    s.line(read, ColOp::RD, 1);
    s.line(write, ColOp::WR, 2);
    s.line(read_again, ColOp::RD, 1, 1);
    s.row(pre_write, RowOp::PRE, 2);
    s.row(pre_read, RowOp::PRE, 1);
    return pre_read + t.t_rp;
  };

  // A switch from set now to set next whose SRE is at time sre: the clock
  // stops and takes its new period ten cycles after SRE, the set loads five
  // cycles later, and SRX, tXS, the REFab, tRFCab and the mode-register writes
  // that differ follow at the earliest. Returns the time after the writes.
  auto switch_at = [](Script& s, const Timing& now, const Timing& next, int64_t sre, int64_t period, int64_t stop_fs) {
    UpdateStep update;
    update.next = next;
    update.begin = static_cast<uint64_t>(sre / 2) - 4;
    uint64_t change = static_cast<uint64_t>(sre / 2) + 10;
    update.load = change + 5;
    s.stop_before[change] = stop_fs;
    s.period_from[change] = period;
    int64_t srx = std::max(sre + now.t_xs, 2 * static_cast<int64_t>(update.load + 2) + next.t_xs);
    int64_t t = srx + next.t_xs + next.t_rfc_ab;
    s.row(sre, RowOp::SRE);
    s.row(srx, RowOp::SRX);
    s.row(srx + next.t_xs, RowOp::REFAB);
    const std::pair<unsigned, int Timing::*> registers[] = {
        {MR_RL, &Timing::t_rl}, {MR_WL, &Timing::t_wl}, {MR_WR, &Timing::t_wr}};
    for (const auto& [addr, field] : registers) {
      if (now.*field == next.*field) continue;
      s.mrw(t, addr, static_cast<unsigned>(next.*field));
      t += next.t_mrd;
    }
    update.end = static_cast<uint64_t>(t / 2) + 1;
    s.updates.push_back(update);
    return t;
  };

  // down to set B and its clock, traffic, up to set up and the reset clock,
  // traffic again
  auto down_and_up = [&](Script& s, const Timing& up, int64_t stop_fs) {
    int64_t t = traffic(s, base, T);
    t = switch_at(s, base, set_b, t + 8, period_b, stop_fs);
    t = traffic(s, set_b, t);
    t = switch_at(s, set_b, up, t + 8, period_a, stop_fs);
    traffic(s, up, t);
  };

  // down to set next at B's clock, then per-bank refresh rounds on the counts
  // of next
  auto refresh_after_down = [&](Script& s, const Timing& next) {
    int64_t t = traffic(s, base, T);
    t = switch_at(s, base, next, t + 8, period_b, stop);
    int64_t round = 8 * static_cast<int64_t>(next.t_refi_pb);
    for (int64_t k = 0; k < 14; ++k) {
      for (unsigned b = 0; b < kBanks; ++b) s.row(t + k * round + b * 16, RowOp::REFPB, b);
    }
  };

  std::vector<Case> switches = {
      {"switch down and up", "", [&](Script& s) { down_and_up(s, base, stop); }, true},
      {"switch without a stop", "", [&](Script& s) { down_and_up(s, base, 0); }, true},
      {"refresh kept after a switch down", "", [&](Script& s) { refresh_after_down(s, set_b); }, true},
      {"clock change in reset", "", [&](Script& s) {
         s.timing = set_b;
         s.stop_before[100] = stop;
         s.period_from[100] = period_b;
         traffic(s, set_b, T);
       }, true},
      {"set B's tRCD after a switch up", "tRCD_RD_ns", [&](Script& s) {
         Timing up = base;
         up.t_rcd_rd = set_b.t_rcd_rd;
         down_and_up(s, up, stop);
       }, true},
      {"set A's refresh interval after a switch down", "refresh_deadline_ns",
       [&](Script& s) { refresh_after_down(s, base); }, true},
      {"set B's RL after a switch up", "read_latency", [&](Script& s) {
         Timing up = base;
         up.t_rl = set_b.t_rl;
         down_and_up(s, up, stop);
       }, true},
      {"set B's WL after a switch up", "write_latency", [&](Script& s) {
         Timing up = base;
         up.t_wl = set_b.t_wl;
         down_and_up(s, up, stop);
       }},
      {"set B's tWR after a switch up", "write_recovery", [&](Script& s) {
         Timing up = base;
         up.t_wr = set_b.t_wr;
         down_and_up(s, up, stop);
       }},
      {"clock change while active", "clock", [&](Script& s) {
         down_and_up(s, base, stop);
         uint64_t first = s.period_from.begin()->first;
         s.stop_before.erase(first);
         s.period_from.erase(first);
         s.period_from[static_cast<uint64_t>(T / 2) + 5] = period_b;
       }, true},
      {"clock stop in power-down", "clock", [&](Script& s) {
         s.row(T, RowOp::PDE);
         s.stop_before[static_cast<uint64_t>(T / 2) + 5] = stop;
         s.row(T + 20, RowOp::PDX);
         s.row(T + 20 + d.t_xp, RowOp::ACT, 0, 1);
       }, true},
  };
  cases.insert(cases.end(), switches.begin(), switches.end());

  int failures = 0;
  for (const Case& c : cases) {
    Script script;
    script.timing = base;
    script.cfg = cfg;
    c.build(script);
    Recorder result = script.run(h.build());
    bool ok = c.expect.empty() ? result.rules.empty() : result.rules.count(c.expect) != 0;
    if (c.exact && !c.expect.empty()) ok &= result.rules.size() == 1;
    if (!c.expect.empty() && ok && result.rules.size() > 1 && c.expect != "init") {
      for (const auto& rule : result.rules) {
        bool related = rule.rfind(c.expect, 0) == 0 || rule == "bank_state" || rule == "line_split" ||
                       rule.rfind("t", 0) == 0;
        if (!related) ok = false;
      }
    }
    std::string seen;
    for (const auto& rule : result.rules) seen += rule + " ";
    std::printf("device_selftest %-28s expect %-16s seen %s%s\n", c.name.c_str(),
                c.expect.empty() ? "nothing" : c.expect.c_str(), seen.empty() ? "nothing" : seen.c_str(),
                ok ? "" : "  <-- wrong");
    if (!ok) {
      ++failures;
      if (!result.first.empty()) std::printf("  first: %s\n", result.first.c_str());
    }
  }

  // the deadline fires in the cycle the debt passes the postpone limit
  {
    Script script;
    script.timing = base;
    script.cfg = cfg;
    script.row(T + slack * period + 40, RowOp::NOP);
    Recorder result = script.run(h.build());
    uint64_t start = static_cast<uint64_t>((2 * 1355 + 40 + base.t_mrd + 1) / 2);
    uint64_t expected = start + static_cast<uint64_t>(slack * period / 2);
    if (result.cycles.empty() || result.cycles.front() + 2 < expected || result.cycles.front() > expected + 2) {
      std::printf("device_selftest refresh deadline fired at %llu, expected near %llu\n",
                  static_cast<unsigned long long>(result.cycles.empty() ? 0 : result.cycles.front()),
                  static_cast<unsigned long long>(expected));
      ++failures;
    }
  }

  if (failures) h.error("device model self-test: " + std::to_string(failures) + " cases wrong");
}
