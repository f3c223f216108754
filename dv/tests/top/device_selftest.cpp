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

// Commands at DRAM-clock times, replayed into a fresh device model after a
// legal initialization that ends before kStart.
struct Script {
  static constexpr int64_t kStart = 2 * 1400;

  std::multimap<int64_t, RowCmd> rows;
  std::map<int64_t, ColCmd> cols;
  Timing timing{};
  CtrlCfg cfg{};
  DevicePart part = reference_part();
  TempRate rate = TEMP_1X;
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
    for (uint64_t c = 0; c <= end; ++c) {
      bool reset_n = c >= release_cycle;
      bool complete = c >= complete_cycle;
      device.begin_cycle(c, reset_n, complete, rate);
      for (int slot = 0; slot < 2; ++slot) {
        int64_t t = 2 * static_cast<int64_t>(c) + slot;
        auto range = rows.equal_range(t);
        for (auto it = range.first; it != range.second; ++it) device.row_command(slot, it->second);
        auto col = cols.find(t);
        device.col_command(slot, col == cols.end() ? ColCmd{} : col->second);
      }
      device.end_cycle();
      if (each_cycle) each_cycle(device, c);
    }
    return recorder;
  }
};

struct Case {
  std::string name;
  std::string expect;
  std::function<void(Script&)> build;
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

  int failures = 0;
  for (const Case& c : cases) {
    Script script;
    script.timing = base;
    script.cfg = cfg;
    c.build(script);
    Recorder result = script.run(h.build());
    bool ok = c.expect.empty() ? result.rules.empty() : result.rules.count(c.expect) != 0;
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
