#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

// With ROW_SIG_W = 1 (HARNESS_BUILD=narrow_sig) the signature is the low bit
// of the row, so rows 40 and 42 share one and rows 41 and 43 the other.

namespace {

constexpr std::array<unsigned, 4> kRows = {40, 41, 42, 43};

unsigned row_signature(const Harness& h, unsigned row) {
  unsigned width = std::min(h.build().row_sig_w, 16u);
  return row & ((1u << width) - 1);
}

bool signature_shared(const Harness& h, unsigned rows_used) {
  for (unsigned i = 0; i < rows_used; ++i) {
    for (unsigned j = i + 1; j < rows_used; ++j) {
      if (row_signature(h, kRows[i]) == row_signature(h, kRows[j])) return true;
    }
  }
  return false;
}

// Cases whose rows share a signature, where the spec predicts a false hit
// and a refused push, and cases whose rows do not. A refused push leaves no
// trace at the ports or in the registers, so the test counts the cases it
// predicts and makes sure that both kinds ran wherever the width allows.
struct SignatureCases {
  int shared = 0;
  int distinct = 0;

  void count(bool same) { ++(same ? shared : distinct); }

  void check(Harness& h, const std::string& what, bool possible) const {
    std::printf("%s: %d with a shared signature, %d without, at ROW_SIG_W %u\n", what.c_str(), shared, distinct,
                h.build().row_sig_w);
    if ((possible && !shared) || !distinct) {
      h.error(what + ": " + std::to_string(shared) + " cases with a shared signature and " + std::to_string(distinct) +
              " without, both kinds must run");
    }
  }
};

// row triples (P, A, B) of distinct rows, the first count of them
std::vector<std::array<unsigned, 3>> row_triples(unsigned rows_used, int count) {
  std::vector<std::array<unsigned, 3>> triples;
  for (unsigned p = 0; p < rows_used; ++p) {
    for (unsigned a = 0; a < rows_used; ++a) {
      for (unsigned b = 0; b < rows_used; ++b) {
        if (p == a || a == b || p == b) continue;
        triples.push_back({kRows[p], kRows[a], kRows[b]});
      }
    }
  }
  if (count >= 0 && static_cast<size_t>(count) < triples.size()) triples.resize(static_cast<size_t>(count));
  return triples;
}

// ACTs, precharges and refreshes of channel 0, a PREA with bank kBanks
class BankActs : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (ch != 0) return;
    if (cmd.op == RowOp::ACT) acts.push_back({cycle, cmd.bank, cmd.row, slot});
    if (cmd.op == RowOp::PRE) closes.push_back({cycle, cmd.bank, 0, slot});
    if (cmd.op == RowOp::PREA) closes.push_back({cycle, kBanks, 0, slot});
    bool refresh = cmd.op == RowOp::REFPB || cmd.op == RowOp::RFMPB;
    if (refresh) refreshes.push_back({cycle, cmd.bank, 0, slot});
    if (cmd.op == RowOp::REFAB) {
      for (unsigned bank = 0; bank < kBanks; ++bank) refreshes.push_back({cycle, bank, 0, slot});
    }
  }

  struct Event {
    uint64_t cycle;
    unsigned bank;
    unsigned row;
    int slot;
  };
  std::vector<Event> acts;
  std::vector<Event> closes;
  std::vector<Event> refreshes;

  std::vector<Event> acts_of(unsigned bank, uint64_t from) const {
    std::vector<Event> found;
    for (const Event& e : acts) {
      if (e.bank == bank && e.cycle >= from) found.push_back(e);
    }
    return found;
  }
  bool refreshed(unsigned bank, uint64_t from, uint64_t to) const {
    for (const Event& e : refreshes) {
      if (e.bank == bank && e.cycle >= from && e.cycle <= to) return true;
    }
    return false;
  }
};

// DFI write lines of channel 0, by line address
class LineWrites : public Observer {
 public:
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)cycle;
    (void)slot;
    bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
    if (ch == 0 && write && (event.cmd.col & 3) == 0 && event.line_valid) ++count[event.line];
  }
  std::map<uint32_t, int> count;
};

void report_checked(Harness& h, TopEnv& env, const char* name, int sequences) {
  const TxnStats& stats = env.model().stats(0);
  std::printf("%s: %d sequences, %llu reads, %llu writes, %llu bytes checked, %llu unknown\n", name, sequences,
              static_cast<unsigned long long>(stats.reads_done), static_cast<unsigned long long>(stats.writes),
              static_cast<unsigned long long>(stats.bytes_checked),
              static_cast<unsigned long long>(stats.bytes_unknown));
  if (!stats.bytes_checked || stats.bytes_unknown) h.error(std::string(name) + ": returned bytes left unchecked");
}

}  // namespace

// DR16. Two hits to row P fill bank queue b, a read of row A waits behind
// them, and a write W to row B follows. W's hit bit is exact at its
// decision. The push of A, which goes ahead of W because reads are granted
// first, broadcasts A's signature, so W takes a false hit when B shares A's
// signature and W was decided before that push. Its push is then refused
// while A holds the bank queue.
//   pinned: W is full and a read forwarded from it pins it while the read
//   data port is stalled, so a newer write W2 to the line depends on W. W is
//   always decided before A's push.
//   sweep:  W is unpinned and a write W3 to the line follows 0 to 31 cycles
//   later, so one of them is decided in the cycle W's push is refused.
// A read of the line at the end, and the device after the run, must show
// the newest write.
LBN_TEST(queue_dr16_cancel) {
  TopEnv env(h);
  env.bring_up();
  const int ch = 0;
  Upstream& up = h.up(ch);
  int sequences = 0;
  int span = static_cast<int>(h.options().get("span", 32));
  SignatureCases pinned;
  SignatureCases sweep;

  for (const auto& [p, a, b] : row_triples(4, static_cast<int>(h.options().get("triples", 24)))) {
    pinned.count(row_signature(h, b) == row_signature(h, a));
    unsigned bank = static_cast<unsigned>(sequences % kBanks);
    uint32_t line = make_line(b, bank, 3);
    up.rdata_ready_percent = 0;
    env.push(ch, env.make_read(make_line(p, bank, 0)));
    env.push(ch, env.make_read(make_line(p, bank, 1)));
    env.push(ch, env.make_read(make_line(a, bank, 2)));
    env.push(ch, env.make_write(line));
    env.push(ch, env.make_read(line));
    env.push(ch, env.make_write(line, 0x00ff00ff00ff00ffull, ~0ull));
    h.step(160);
    up.rdata_ready_percent = 100;
    env.push(ch, env.make_read(line));
    env.wait_quiet(20000, "pinned cancel sequence to complete");
    ++sequences;
  }

  for (const auto& [p, a, b] : row_triples(3, -1)) {
    for (int delay = 0; delay < span; ++delay) {
      sweep.count(row_signature(h, b) == row_signature(h, a));
      unsigned bank = static_cast<unsigned>(sequences % kBanks);
      unsigned col = static_cast<unsigned>(delay) % 4;
      uint32_t line = make_line(b, bank, col);
      env.push(ch, env.make_read(make_line(p, bank, (col + 1) % 4)));
      env.push(ch, env.make_read(make_line(p, bank, (col + 2) % 4)));
      env.push(ch, env.make_read(make_line(a, bank, (col + 3) % 4)));
      env.push(ch, env.make_write(line, ~0ull, 0xffffffff00000000ull, delay));
      env.push(ch, env.make_write(line, 0x0000ffff0000ffffull, 0x00000000ffffffffull));
      env.push(ch, env.make_read(line));
      env.wait_quiet(20000, "cancel-cycle sequence to complete");
      ++sequences;
    }
  }
  env.finish();
  pinned.check(h, "queue_dr16_cancel pinned sequences, a refused push of W in each shared one",
               signature_shared(h, 4));
  sweep.check(h, "queue_dr16_cancel sweep sequences, a refused push of W in shared ones decided before A's push",
              signature_shared(h, 3));
  report_checked(h, env, "queue_dr16_cancel", sequences);
}

// DR17. A write W2 to the line of write W is decided in the cycle the scan
// picks W, with W2's beats held back. One or two reads of W's row go first
// and hold W's bank queue, so W is picked when the first of them has issued,
// and W2 follows W by 0 to 24 cycles. A line written
// once to the device took the coalesce and a line written twice took a new
// entry, and the sweep must show both, so that it crosses the pick cycle.
LBN_TEST(queue_dr17_pick_coalesce) {
  TopEnv env(h);
  LineWrites writes;
  env.bring_up();
  h.add_observer(&writes);
  const int ch = 0;
  int sequences = 0;
  int hold = static_cast<int>(h.options().get("hold", 40));
  unsigned rows = std::min(64u, env.data_rows());
  std::vector<uint32_t> lines;

  for (int reads = 1; reads <= 2; ++reads) {
    for (int delay = 0; delay <= 24; ++delay) {
      unsigned bank = static_cast<unsigned>(sequences % kBanks);
      unsigned row = 2 + static_cast<unsigned>(sequences) % (rows - 2);
      unsigned col = static_cast<unsigned>(sequences / kBanks) % 4;
      uint32_t line = make_line(row, bank, col);
      for (int i = 0; i < reads; ++i) env.push(ch, env.make_read(make_line(row, bank, (col + 1 + i) % 4)));
      lines.push_back(line);
      bool partial = sequences % 2;
      env.push(ch, partial ? env.make_write(line, 0xffffffff00000000ull, ~0ull, delay)
                           : env.make_write(line, ~0ull, ~0ull, delay));
      UpOp late = env.make_write(line, 0x00000000ffff0000ull, 0xff000000000000ffull);
      late.beat_gap = {hold, 0};
      env.push(ch, late);
      env.push(ch, env.make_read(line));
      env.wait_quiet(20000, "pick-cycle coalesce sequence to complete");
      ++sequences;
    }
  }
  env.finish();

  int once = 0;
  int twice = 0;
  for (uint32_t line : lines) {
    int count = writes.count.count(line) ? writes.count[line] : 0;
    if (count == 1) ++once;
    if (count == 2) ++twice;
  }
  std::printf("queue_dr17_pick_coalesce: %d lines written once (coalesced), %d twice (new entry), %d otherwise\n", once,
              twice, static_cast<int>(lines.size()) - once - twice);
  if (!once || !twice) h.error("the sweep did not cross the cycle in which W is picked");
  report_checked(h, env, "queue_dr17_pick_coalesce", sequences);
}

// Forced signature collisions. Directed part: a read of row X opens bank b,
// a read or write of row Y follows as a miss, and eight more reads of row X
// follow with STREAK_MAX at 15. The hits are all reads, because a write hit
// does not mask a read miss in read mode. Where X and Y share a signature,
// the push of X gives Y a false hit, and Y's push is refused when it is
// granted on it, whatever the bank queue holds. Either way the bank must see
// exactly two ACTs, X then Y, because a push of Y behind a hit would open Y
// between the hits of X. Random part: reads and writes to two banks over
// four rows, data checked, with the requests that follow another row of the
// same signature in their bank counted.
LBN_TEST(queue_sig_collision) {
  TopEnv env(h);
  BankActs acts;
  h.add_observer(&acts);
  env.bring_up();
  const int ch = 0;
  h.cfg().streak_max = 15;
  env.write_ctrl();

  int patterns = 0;
  int counted = 0;
  SignatureCases cases;
  for (unsigned x = 0; x < kRows.size(); ++x) {
    for (unsigned y = 0; y < kRows.size(); ++y) {
      if (x == y) continue;
      for (unsigned bank = 0; bank < kBanks; bank += 3) {
        uint64_t start = h.cycle();
        unsigned row_x = kRows[x];
        unsigned row_y = kRows[y];
        env.push(ch, env.make_read(make_line(row_x, bank, 0)));
        env.push(ch, patterns % 2 ? env.make_write(make_line(row_y, bank, 1)) : env.make_read(make_line(row_y, bank, 1)));
        for (unsigned i = 1; i <= 8; ++i) env.push(ch, env.make_read(make_line(row_x, bank, i % 4)));
        h.wait_until([&] { return env.quiet(); }, 20000, "guard pattern to complete");
        uint64_t end = h.cycle();
        h.step(64);
        ++patterns;
        if (acts.refreshed(bank, start, end)) continue;
        ++counted;
        cases.count(row_signature(h, row_x) == row_signature(h, row_y));
        std::vector<BankActs::Event> seen = acts.acts_of(bank, start);
        bool right = seen.size() == 2 && seen[0].row == row_x && seen[1].row == row_y;
        if (!right) {
          std::string rows_seen;
          for (const auto& e : seen) rows_seen += " " + std::to_string(e.row);
          h.error("bank " + std::to_string(bank) + ", rows " + std::to_string(row_x) + " then " + std::to_string(row_y) +
                  ": ACTs to rows" + rows_seen + ", expected " + std::to_string(row_x) + " " + std::to_string(row_y));
        }
      }
    }
  }
  if (counted < patterns / 2) h.error("refresh disturbed too many guard patterns");
  cases.check(h, "queue_sig_collision guard patterns without refresh", signature_shared(h, kRows.size()));

  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 3000));
  std::mt19937_64& rng = env.rng();
  uint64_t sent = 0;
  std::array<int, 2> last_row = {-1, -1};
  uint64_t same_signature = 0;
  h.up(ch).generator = [&](UpOp& op) {
    if (sent >= ops) return false;
    ++sent;
    uint32_t line = make_line(kRows[rng() % kRows.size()], static_cast<unsigned>(rng() % 2), static_cast<unsigned>(rng() % 4));
    unsigned row = line_row(line);
    int& last = last_row[line_bank(line)];
    if (last >= 0 && static_cast<unsigned>(last) != row &&
        row_signature(h, static_cast<unsigned>(last)) == row_signature(h, row)) {
      ++same_signature;
    }
    last = static_cast<int>(row);
    if (rng() % 100 < 55) {
      op = env.make_read(line, static_cast<int>(rng() % 2));
    } else {
      uint64_t mask = rng() % 3 ? ~0ull : rng();
      op = env.make_write(line, mask, rng() % 4 ? ~0ull : rng(), static_cast<int>(rng() % 2));
    }
    return true;
  };
  h.wait_until([&] { return sent >= ops && env.quiet(); }, 200 * ops + 20000, "random same-bank traffic to complete");
  h.up(ch).generator = nullptr;
  env.finish();
  std::printf("queue_sig_collision: %d guard patterns, %d without refresh, all with two ACTs\n", patterns, counted);
  std::printf("queue_sig_collision: %llu of %llu random requests follow another row of the same signature in their bank\n",
              static_cast<unsigned long long>(same_signature), static_cast<unsigned long long>(ops));
  if (!same_signature && signature_shared(h, kRows.size())) {
    h.error("no random request followed another row of the same signature in its bank");
  }
  report_checked(h, env, "queue_sig_collision", patterns);
}

// A row miss offered around the cycle in which a patrol-scrub read is
// admitted to the same bank. The scrubber walks the lines upward, so once
// the read of column 1 of a row is seen, the read of column 2 is due one
// interval later. Both hit the row that the read of column 0 opened, because
// the idle-close time is raised. The miss, a read or write of row Y, follows
// at offsets swept around that cycle, and in the last third of the trials a
// read of the scrubbed line follows the miss. Data is checked throughout.
//
// The guard keeps the miss out of a bank queue that holds the patrol line.
// Its PRE and ACT cannot show this, because tRTP and tRP after the patrol
// line's last RD outlast the grant and push latency in either order. The
// auto-precharge does: a miss still waiting in the queues when the patrol
// line starts sets txq_bke_pend_miss, so the patrol line must end in an RDA
// wherever tRAS allows it, and a miss pushed behind the patrol line leaves
// a plain RD followed by a PRE.
LBN_TEST(queue_scrub_meets_miss) {
  TopEnv env(h);
  BankActs acts;
  h.add_observer(&acts);

  class ScrubReads : public Observer {
   public:
    struct Column {
      uint64_t cycle;
      int slot;
      ColOp op;
      unsigned bank;
      uint32_t line;
      unsigned atom;
    };

    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
      if (ch != 0) return;
      requested.push_back(req.addr);
      accepted[req.addr] = cycle;
    }
    void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) override {
      (void)tag;
      (void)data;
      (void)mask;
      if (ch == 0 && beat == 1) last_wbeat = cycle;
    }
    void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
      if (ch != 0 || event.cmd.op == ColOp::NOP || !event.line_valid) return;
      columns.push_back({cycle, slot, event.cmd.op, event.cmd.bank, event.line, event.atom});
      bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
      if (!read || event.atom != 0) return;
      if (std::find(requested.begin(), requested.end(), event.line) == requested.end()) {
        seen.push_back({cycle, event.line});
      }
    }

    // the four column commands of the line that starts at or after cycle
    std::vector<Column> line_commands(uint32_t line, uint64_t from) const {
      std::vector<Column> found;
      for (const Column& c : columns) {
        if (c.line == line && c.cycle >= from && found.size() < 4) found.push_back(c);
      }
      return found;
    }

    std::vector<uint32_t> requested;
    std::map<uint32_t, uint64_t> accepted;
    uint64_t last_wbeat = 0;
    std::vector<Column> columns;
    std::vector<std::pair<uint64_t, uint32_t>> seen;
  } scrubs;
  h.add_observer(&scrubs);
  env.bring_up();
  const int ch = 0;
  const Timing& timing = h.timing();

  int interval = static_cast<int>(h.options().get("interval", 40));
  h.cfg().scrub_en = 1;
  h.cfg().scrub_interval = interval;
  h.cfg().page_idle_close = 255;
  env.write_ctrl();

  int meetings = 0;
  int checked = 0;
  uint64_t act_total = 0;
  int trials = static_cast<int>(h.options().get("trials", 96));
  for (int trial = 0; trial < trials; ++trial) {
    size_t before = scrubs.seen.size();
    h.wait_until(
        [&] {
          return scrubs.seen.size() > before && line_col(scrubs.seen.back().second) == 1;
        },
        static_cast<uint64_t>(interval) * 64 + 20000, "a patrol-scrub read");
    auto [seen_cycle, seen_line] = scrubs.seen.back();
    int offset = trial % 16 - 10;
    uint64_t due = seen_cycle + static_cast<uint64_t>(interval + offset);
    while (h.cycle() < due) h.step();

    unsigned bank = line_bank(seen_line);
    unsigned row_y = 44 + static_cast<unsigned>(trial) % 16;
    uint32_t miss = make_line(row_y, bank, 0);
    bool write = trial % 3 == 2;
    bool scrubbed_read = trial >= trials * 2 / 3;
    uint64_t start = h.cycle();
    env.push(ch, write ? env.make_write(miss) : env.make_read(miss));
    if (scrubbed_read) env.push(ch, env.make_read(make_line(line_row(seen_line), bank, line_col(seen_line))));
    h.wait_until([&] { return env.quiet(); }, 20000, "scrub meeting to complete");
    uint64_t end = h.cycle();
    act_total += acts.acts_of(bank, start).size();
    ++meetings;
    if (scrubbed_read) continue;

    // the patrol line, the miss's ACT and the row the patrol line hit
    uint32_t patrol = seen_line + 1;
    std::vector<ScrubReads::Column> patrol_cmds = scrubs.line_commands(patrol, seen_cycle + 1);
    const BankActs::Event* miss_act = nullptr;
    for (const BankActs::Event& e : acts.acts) {
      if (e.bank == bank && e.row == row_y && e.cycle >= start) {
        miss_act = &e;
        break;
      }
    }
    if (patrol_cmds.size() != 4 || !miss_act) continue;
    uint64_t patrol_rd = patrol_cmds[0].cycle;
    if (miss_act->cycle < patrol_rd || acts.refreshed(bank, seen_cycle, end)) continue;
    const BankActs::Event* open = nullptr;
    for (const BankActs::Event& e : acts.acts) {
      if (e.bank == bank && e.cycle < patrol_rd) open = &e;
    }
    if (!open) continue;

    // ready in the queues by the cycle after the patrol line's start, with a cycle to spare
    uint64_t ready = write ? scrubs.last_wbeat + 2 : scrubs.accepted[miss] + 3;
    if (ready > patrol_rd) continue;

    // auto-precharge allowed by tRAS and by tRC less tRP after the row's ACT
    uint64_t last_slot = 2 * patrol_cmds[3].cycle + static_cast<uint64_t>(patrol_cmds[3].slot);
    uint64_t act_slot = 2 * open->cycle + static_cast<uint64_t>(open->slot);
    uint64_t close_after = static_cast<uint64_t>(std::max(timing.t_ras, timing.t_rc - timing.t_rp));
    if (last_slot + static_cast<uint64_t>(timing.t_rtp) < act_slot + close_after) continue;
    ++checked;

    bool precharged = false;
    for (const BankActs::Event& e : acts.closes) {
      if ((e.bank == bank || e.bank == static_cast<unsigned>(kBanks)) && e.cycle >= patrol_rd && e.cycle <= miss_act->cycle) precharged = true;
    }
    if (patrol_cmds[3].op != ColOp::RDA || precharged) {
      char text[320];
      std::snprintf(text, sizeof text,
                    "trial %d, bank %u: the %s of row %u, accepted in cycle %llu, waited in the queues while patrol "
                    "line 0x%06x started in cycle %llu, so the patrol line must end in an RDA, but its last column "
                    "command was %s%s, so the miss entered the bank queue behind the patrol line",
                    trial, bank, write ? "write" : "read", row_y,
                    static_cast<unsigned long long>(scrubs.accepted[miss]), patrol,
                    static_cast<unsigned long long>(patrol_rd), col_cmd_text({patrol_cmds[3].op, bank, 0}).c_str(),
                    precharged ? " and a PRE of the bank followed it" : "");
      h.error(text);
    }
  }
  h.cfg().scrub_en = 0;
  env.write_ctrl();
  env.finish();
  std::printf("queue_scrub_meets_miss: %d meetings at scrub interval %d, %.2f ACTs per meeting, %d with the miss "
              "waiting in the queues while a patrol line started\n",
              meetings, interval, meetings ? static_cast<double>(act_total) / meetings : 0.0, checked);
  if (checked < 4) h.error("fewer than four meetings left the miss waiting in the queues while the patrol line started");
  report_checked(h, env, "queue_scrub_meets_miss", meetings);
}

