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

class Rules : public Reporter {
 public:
  void violation(int, uint64_t cycle, int slot, const std::string& cmd, const std::string& rule,
                 const std::string& detail) override {
    seen.insert(rule);
    if (first.empty()) first = std::to_string(cycle) + "." + std::to_string(slot) + " " + cmd + ": " + rule + ": " + detail;
  }
  void error(const std::string& message) override { seen.insert("error:" + message); }
  void info(const std::string&) override {}
  bool verbose() const override { return false; }

  std::set<std::string> seen;
  std::string first;
};

int hold_length(const Timing& t) {
  return (t.t_rc | t.t_ras | t.t_rp | t.t_rrd | t.t_faw | t.t_ccd | t.t_rcd_rd | t.t_rcd_wr | t.t_wtr | t.t_rtp |
          t.t_rtrs | t.t_rrefd | t.t_mrd | t.t_xp | t.t_rfc_pb | t.t_rfc_ab | t.t_rfm_pb | t.t_xs) +
         4;
}

// Commands at DRAM-clock times around one update, replayed into a fresh
// device model after a legal initialization.
struct UpdateScript {
  static constexpr int64_t kStart = 2 * 1400;

  Timing timing{};
  Timing next{};
  CtrlCfg cfg{};
  std::multimap<int64_t, RowCmd> rows;
  std::map<int64_t, ColCmd> cols;
  uint64_t begin_cycle = 0;
  uint64_t load_cycle = ~0ull;
  uint64_t end_cycle = 0;
  std::function<void(DeviceModel&, uint64_t)> each_cycle;
  UpdateRecord record;

  void row(int64_t t, RowOp op, unsigned bank = 0, unsigned row_addr = 0) { rows.emplace(t, RowCmd{op, bank, row_addr}); }
  void line(int64_t t, ColOp op, unsigned bank) {
    ColOp plain = op == ColOp::RDA ? ColOp::RD : op == ColOp::WRA ? ColOp::WR : op;
    for (unsigned atom = 0; atom < 4; ++atom) cols[t + atom] = ColCmd{atom == 3 ? op : plain, bank, atom};
  }
  void mrw(int64_t t, unsigned addr, int value) {
    row(t, RowOp::MRW, 0, (addr << 8) | (static_cast<unsigned>(value) & 0xff));
  }

  // the first DRAM clock after the hold of the load
  int64_t hold_end() const { return 2 * (static_cast<int64_t>(load_cycle) + 1) + hold_length(next); }

  Rules run(const Build& build) {
    Rules rules;
    DeviceModel device(0, rules, 3, build);
    device.set_timing(timing);
    device.set_cfg(cfg);
    // the new sets are shorter than the reference part, so the device is a
    // faster part that both sets meet
    device.set_part(part_for(next, kDefaultTck, part_for(timing, kDefaultTck)));
    int64_t t0 = 2 * 1355;
    mrw(t0, MR_RL, timing.t_rl);
    mrw(t0 + 10, MR_WL, timing.t_wl);
    mrw(t0 + 20, MR_WR, timing.t_wr);
    mrw(t0 + 30, MR_DATA, build.ecc ? MR_DATA_ECC : MR_DATA_DM);
    mrw(t0 + 40, MR_REF, 0);
    int64_t last = std::max(rows.rbegin()->first, cols.empty() ? 0 : cols.rbegin()->first);
    uint64_t end = std::max(static_cast<uint64_t>(last / 2), end_cycle) + 20;
    for (uint64_t c = 0; c <= end; ++c) {
      device.begin_cycle(c, c >= 455, c >= 5, TEMP_1X);
      if (c == begin_cycle) device.begin_update(next);
      for (int slot = 0; slot < 2; ++slot) {
        int64_t t = 2 * static_cast<int64_t>(c) + slot;
        auto range = rows.equal_range(t);
        for (auto it = range.first; it != range.second; ++it) device.row_command(slot, it->second);
        auto col = cols.find(t);
        device.col_command(slot, col == cols.end() ? ColCmd{} : col->second);
      }
      device.end_cycle();
      if (c == load_cycle) device.load(c);
      if (each_cycle) each_cycle(device, c);
      if (c == end_cycle && device.updating()) record = device.end_update();
    }
    return rules;
  }
};

struct Case {
  std::string name;
  std::string expect;
  std::function<void(UpdateScript&)> build;
  std::function<std::string(const UpdateScript&)> check;
};

}  // namespace

// The device model's side of a timing-set update, against scripted commands.
LBN_TEST(tset_device_selftest) {
  const int64_t T = UpdateScript::kStart;
  const Timing base = h.timing();
  Timing next = base;
  next.t_rcd_rd = base.t_rcd_rd - 5;
  next.t_rfc_ab = 200;
  next.t_xs = 250;
  next.t_mrd = 6;
  next.t_rl = base.t_rl + 1;
  next.t_wl = base.t_wl + 1;
  Timing longer = next;
  longer.t_rfc_ab = 500;
  Timing intervals = next;
  intervals.t_rl = base.t_rl;
  intervals.t_wl = base.t_wl;

  // an update after an ACT, a read line and a PRE, with both writes at the
  // end of the hold and a read on the new set after them
  auto update = [&](UpdateScript& s) {
    s.row(T, RowOp::ACT, 0, 3);
    s.line(T + base.t_rcd_rd, ColOp::RD, 0);
    s.row(T + 40, RowOp::PRE, 0);
    s.begin_cycle = static_cast<uint64_t>(T + 60) / 2;
    s.load_cycle = s.begin_cycle + 5;
    return s.hold_end();
  };

  std::vector<Case> cases = {
      {"writes and the new set", "",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold, MR_RL, s.next.t_rl);
         s.mrw(hold + s.next.t_mrd, MR_WL, s.next.t_wl);
         int64_t act = hold + 2 * s.next.t_mrd;
         s.row(act, RowOp::ACT, 1, 9);
         s.line(act + s.next.t_rcd_rd, ColOp::RDA, 1);
         s.end_cycle = static_cast<uint64_t>(act / 2) + 40;
       },
       [&](const UpdateScript& s) -> std::string {
         if (s.record.writes.size() != 2 || !s.record.missing.empty() || !s.record.load_seen ||
             s.record.load_cycle != s.load_cycle) {
           return "record shows " + std::to_string(s.record.writes.size()) + " writes";
         }
         return "";
       }},
      {"new tRCD after the load", "tRCD_RD",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold, MR_RL, s.next.t_rl);
         s.mrw(hold + s.next.t_mrd, MR_WL, s.next.t_wl);
         int64_t act = hold + 2 * s.next.t_mrd;
         s.row(act, RowOp::ACT, 1, 9);
         s.line(act + s.next.t_rcd_rd - 1, ColOp::RDA, 1);
         s.end_cycle = static_cast<uint64_t>(act / 2) + 40;
       },
       nullptr},
      {"old tRCD before the load", "tRCD_RD",
       [&](UpdateScript& s) {
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.row(T, RowOp::ACT, 0, 3);
         s.line(T + base.t_rcd_rd - 1, ColOp::RDA, 0);
         s.load_cycle = static_cast<uint64_t>(T + base.t_rcd_rd + 3) / 2 + 1;
         int64_t hold = s.hold_end();
         s.mrw(hold + 40, MR_RL, s.next.t_rl);
         s.mrw(hold + 40 + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 60;
       },
       nullptr},
      {"running interval keeps its old end", "tRFCab",
       [&](UpdateScript& s) {
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.row(T, RowOp::REFAB);
         s.load_cycle = static_cast<uint64_t>(T / 2) + 1;
         int64_t hold = s.hold_end();
         s.mrw(hold, MR_RL, s.next.t_rl);
         s.mrw(hold + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
       },
       nullptr},
      {"running interval ended on the old set", "",
       [&](UpdateScript& s) {
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.row(T, RowOp::REFAB);
         s.load_cycle = static_cast<uint64_t>(T / 2) + 1;
         int64_t first = std::max(s.hold_end(), T + base.t_rfc_ab);
         s.mrw(first, MR_RL, s.next.t_rl);
         s.mrw(first + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(first / 2) + 40;
       },
       nullptr},
      {"running interval restarted at the new length", "tRFCab",
       [&](UpdateScript& s) {
         s.next = longer;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.row(T, RowOp::REFAB);
         s.load_cycle = static_cast<uint64_t>(T / 2) + 1;
         int64_t restart = 2 * (static_cast<int64_t>(s.load_cycle) + 2);
         s.mrw(restart + longer.t_rfc_ab - 1, MR_RL, s.next.t_rl);
         s.mrw(restart + longer.t_rfc_ab - 1 + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(restart / 2) + longer.t_rfc_ab;
       },
       nullptr},
      {"writes out of order", "tset_update",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold, MR_WL, s.next.t_wl);
         s.mrw(hold + s.next.t_mrd, MR_RL, s.next.t_rl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
       },
       nullptr},
      {"write of a wrong value", "tset_update",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold, MR_RL, s.next.t_rl + 1);
         s.mrw(hold + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
       },
       nullptr},
      {"command between the writes", "tset_update",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold, MR_RL, s.next.t_rl);
         s.row(hold + s.next.t_mrd, RowOp::REFPB, 2);
         s.mrw(hold + 2 * s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
       },
       nullptr},
      {"write inside the hold", "tset_update",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.mrw(hold - 1, MR_RL, s.next.t_rl);
         s.mrw(hold - 1 + s.next.t_mrd, MR_WL, s.next.t_wl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
       },
       nullptr},
      {"write that the update does not need", "tset_update",
       [&](UpdateScript& s) {
         s.next = intervals;
         int64_t hold = update(s);
         s.mrw(hold + 200, MR_RL, s.next.t_rl);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 200;
       },
       nullptr},
      {"write outside an update", "tset_update",
       [&](UpdateScript& s) {
         s.begin_cycle = ~0ull;
         s.next = base;
         s.row(T, RowOp::ACT, 0, 3);
         s.row(T + base.t_ras, RowOp::PRE, 0);
         s.mrw(T + base.t_ras + base.t_rp, MR_RL, base.t_rl);
         s.end_cycle = 1;
       },
       nullptr},
      {"writes missing when BUSY falls", "",
       [&](UpdateScript& s) {
         int64_t hold = update(s);
         s.row(hold + 400, RowOp::REFPB, 1);
         s.end_cycle = static_cast<uint64_t>(hold / 2) + 100;
       },
       [&](const UpdateScript& s) -> std::string {
         if (s.record.missing != std::vector<unsigned>{MR_RL, MR_WL}) return "MR_RL and MR_WL not reported missing";
         return "";
       }},
      {"no write, new set from the load", "",
       [&](UpdateScript& s) {
         s.next = intervals;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.load_cycle = static_cast<uint64_t>(T / 2) - 5;
         int64_t act = s.hold_end();
         s.row(act, RowOp::ACT, 0, 3);
         s.line(act + intervals.t_rcd_rd, ColOp::RDA, 0);
         s.end_cycle = static_cast<uint64_t>(act / 2) + 40;
       },
       [&](const UpdateScript& s) -> std::string {
         if (!s.record.load_seen || !s.record.writes.empty() || !s.record.missing.empty()) return "record wrong";
         return "";
       }},
      {"no write, old set until the load", "tRCD_RD",
       [&](UpdateScript& s) {
         s.next = intervals;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.row(T, RowOp::ACT, 0, 3);
         s.line(T + intervals.t_rcd_rd, ColOp::RDA, 0);
         s.load_cycle = static_cast<uint64_t>(T / 2) + 40;
         s.end_cycle = s.load_cycle + 40;
       },
       nullptr},
      {"no write, command inside the hold", "tset_update",
       [&](UpdateScript& s) {
         s.next = intervals;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.load_cycle = static_cast<uint64_t>(T / 2);
         s.end_cycle = s.load_cycle + 3;
         s.row(s.hold_end() - 1, RowOp::ACT, 0, 3);
       },
       nullptr},
      {"refresh decided in the load cycle", "",
       [&](UpdateScript& s) {
         s.next = intervals;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.load_cycle = static_cast<uint64_t>(T / 2);
         s.row(T + 2, RowOp::REFPB, 4);
         s.end_cycle = s.load_cycle + 3;
       },
       nullptr},
      {"ACT decided in the load cycle", "tset_update",
       [&](UpdateScript& s) {
         s.next = intervals;
         s.begin_cycle = static_cast<uint64_t>(T / 2) - 10;
         s.load_cycle = static_cast<uint64_t>(T / 2);
         s.row(T + 3, RowOp::ACT, 4, 3);
         s.end_cycle = s.load_cycle + 3;
       },
       nullptr},
      {"no load before BUSY falls", "",
       [&](UpdateScript& s) {
         update(s);
         s.load_cycle = ~0ull;
         s.end_cycle = s.begin_cycle + 100;
       },
       [&](const UpdateScript& s) -> std::string {
         if (s.record.load_seen) return "load reported without a pulse";
         return "";
       }},
  };

  // the device's read latency changes at the MR_RL write itself
  bool latency_wrong = false;
  Case latency{"read latency at the write", "",
               [&](UpdateScript& s) {
                 int64_t hold = update(s);
                 s.mrw(hold, MR_RL, s.next.t_rl);
                 s.mrw(hold + s.next.t_mrd, MR_WL, s.next.t_wl);
                 s.end_cycle = static_cast<uint64_t>(hold / 2) + 40;
                 int64_t write_cycle = hold / 2;
                 int rl_before = base.t_rl;
                 int rl_after = s.next.t_rl;
                 s.each_cycle = [&latency_wrong, write_cycle, rl_before, rl_after](DeviceModel& device, uint64_t c) {
                   int want = static_cast<int64_t>(c) < write_cycle ? rl_before : rl_after;
                   if (c > 1400 && device.read_latency() != want) latency_wrong = true;
                 };
               },
               [&](const UpdateScript&) -> std::string {
                 return latency_wrong ? "read latency not switched at the MR_RL write" : "";
               }};
  cases.push_back(latency);

  int failures = 0;
  for (const Case& c : cases) {
    UpdateScript script;
    script.timing = base;
    script.next = next;
    script.cfg = h.cfg();
    script.cfg.ref_en = 0;
    c.build(script);
    Rules rules = script.run(h.build());
    bool ok = c.expect.empty() ? rules.seen.empty() : rules.seen.count(c.expect) != 0;
    std::string note = c.check ? c.check(script) : "";
    if (!note.empty()) ok = false;
    std::string seen;
    for (const auto& rule : rules.seen) seen += rule + " ";
    std::printf("tset_device_selftest %-46s expect %-12s seen %s%s%s\n", c.name.c_str(),
                c.expect.empty() ? "nothing" : c.expect.c_str(), seen.empty() ? "nothing" : seen.c_str(),
                note.empty() ? "" : ("  " + note).c_str(), ok ? "" : "  <-- wrong");
    if (!ok) {
      ++failures;
      if (!rules.first.empty()) std::printf("  first: %s\n", rules.first.c_str());
    }
  }
  if (failures) h.error("tset_device_selftest: " + std::to_string(failures) + " cases wrong");
}
