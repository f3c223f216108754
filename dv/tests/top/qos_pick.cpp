#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

uint64_t cycles_of(int clocks) { return static_cast<uint64_t>((std::max(clocks, 0) + 1) / 2); }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%06x", value);
  return text;
}

UpOp critical_read(TopEnv& env, uint32_t line) {
  UpOp op = env.make_read(line);
  op.critical = true;
  return op;
}

int run_limit(Harness& h) { return std::max(h.cfg().qos_run_max, 1); }

// line-start figures in controller cycles, from the timing in force
struct PickTiming {
  uint64_t write_to_read = 0;
  uint64_t read_to_write = 0;
  uint64_t rcd = 0;
  uint64_t refresh = 0;
  uint64_t row_cycle = 0;
  uint64_t act_order = 0;
  uint64_t return_path = 0;
};

// The turnarounds run from the first column command of one line to the first
// of the next: WL + 4 atoms + tWTR, and RL + 4 atoms + tRTRS - WL. Seven older
// ACTs fit in two tFAW windows. A read's beat 0 is on the DFI 1 + ceil((RL + 3) / 2)
// cycles after its first RD in p1, beat 1 a cycle later, and beat 0 is upstream
// 3 cycles after that, with two more for a line ahead at the output.
PickTiming pick_timing(Harness& h) {
  const Timing& t = h.timing();
  PickTiming p;
  p.write_to_read = cycles_of(t.t_wl + 4 + t.t_wtr);
  p.read_to_write = cycles_of(t.t_rl + 4 + t.t_rtrs - t.t_wl);
  p.rcd = cycles_of(t.t_rcd_rd);
  p.refresh = cycles_of(t.t_rfc_pb);
  p.row_cycle = cycles_of(t.t_rc);
  p.act_order = 2 * cycles_of(t.t_faw);
  p.return_path = 1 + cycles_of(t.t_rl + 3) + 1 + 3 + 2;
  return p;
}

// Lines that may start while a read head waits at its open row: one in its
// first waiting cycle, one for each older head (one per other bank), two for
// each other bank whose refresh or RFM is urgent, and for an ordinary head the
// critical lines of the run limit.
uint64_t pick_lines(unsigned urgent, uint64_t critical_lines) {
  return 1 + (kBanks - 1) + 2 * static_cast<uint64_t>(urgent) + critical_lines;
}

// The column bus idles in the wait of a read head only while no free head is
// ready. The read is ready two cycles after a read line and a write-to-read
// turnaround after a write line. When the read count holds it, an older write
// head waits, and that head is ready a read-to-write turnaround after the last
// read line. So the line starts in the wait, with its start and its first
// cycle at the front (or its ACT, tRCD before it can start), lie at most two
// cycles and the longest of these apart. The lines ahead are not two cycles
// each, because an older head whose bank has just been refreshed starts a
// turnaround or more after the one before.
uint64_t gap_bound(const PickTiming& t, bool opened) {
  return 2 + std::max({t.write_to_read, t.read_to_write, opened ? t.rcd : 0});
}

uint64_t wait_bound(const PickTiming& t, uint64_t lines, bool opened) { return (lines + 1) * gap_bound(t, opened); }

// T of the wait bound with critical reads queued: T0 = 330 cycles at turn_max 8 and two
// cycles for each further line of turn_max, and max(16 L, 56) more for the classes
uint64_t head_time(Harness& h) {
  uint64_t t0 = 330 + 2 * static_cast<uint64_t>(std::max(h.cfg().turn_max, 1)) - 16;
  return t0 + std::max<uint64_t>(16 * static_cast<uint64_t>(run_limit(h)), 56);
}

// W = 2 (A + N G) + 1 with G = (drain_max + streak_max + 3) T and N = 32
uint64_t queue_wait(Harness& h) {
  const CtrlCfg& cfg = h.cfg();
  uint64_t g = static_cast<uint64_t>(cfg.drain_max + cfg.streak_max + 3) * head_time(h);
  return 2 * (static_cast<uint64_t>(cfg.wq_age_max) + 32 * g) + 1;
}

// A write with both beats at hand waits from the third cycle after its request
// (decision with beat 0, beat 1 and the end of its fill). It is pushed within
// W, then waits at most T behind the line ahead in its bank queue and T at the
// head.
uint64_t write_bound(Harness& h) { return 3 + queue_wait(h) + 2 * head_time(h); }

struct Start {
  uint64_t cycle = 0;
  int slot = 0;
  uint32_t line = 0;
  bool write = false;
};

// line starts, ACTs and read-queue pushes of every channel
class PickLog : public Observer {
 public:
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
    if ((!read && !write) || (event.cmd.col & 3) != 0 || !event.line_valid) return;
    starts[ch].push_back({cycle, slot, event.line, write});
    if (on_start) on_start(ch, starts[ch].back());
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::ACT) acts[ch][cmd.bank].push_back({cycle, cmd.row});
  }

  // a read credit comes back the cycle after its read's push
  void on_credit(int ch, uint64_t cycle, unsigned read_credits, unsigned write_credits) override {
    (void)write_credits;
    for (unsigned i = 0; i < read_credits; ++i) credits[ch].push_back(cycle);
  }

  // the last ACT of bank to row after `from` and before `to`
  bool opened(int ch, unsigned bank, unsigned row, uint64_t from, uint64_t to, uint64_t& cycle) const {
    const auto& log = acts[ch][bank];
    for (auto it = log.rbegin(); it != log.rend(); ++it) {
      if (it->first >= to) continue;
      if (it->first <= from) return false;
      if (it->second == row) {
        cycle = it->first;
        return true;
      }
    }
    return false;
  }

  // the first start of line at or after index, as a read or a write
  bool find(int ch, uint32_t line, bool write, size_t index, Start& found) const {
    const auto& log = starts[ch];
    for (size_t i = index; i < log.size(); ++i) {
      if (log[i].line == line && log[i].write == write) {
        found = log[i];
        return true;
      }
    }
    return false;
  }

  // Lines of other banks that started after `from` and before `to`, and the
  // longest time between two of them, `from` and `to` included.
  uint64_t lines_between(int ch, unsigned bank, uint64_t from, uint64_t to, uint64_t* gap = nullptr) const {
    uint64_t count = 0;
    uint64_t last = from;
    uint64_t longest = 0;
    const auto& log = starts[ch];
    auto it = std::upper_bound(log.begin(), log.end(), from,
                               [](uint64_t value, const Start& s) { return value < s.cycle; });
    for (; it != log.end() && it->cycle < to; ++it) {
      if (line_bank(it->line) == bank) continue;
      ++count;
      longest = std::max(longest, it->cycle - last);
      last = it->cycle;
    }
    if (gap) *gap = std::max(longest, to - last);
    return count;
  }

  std::function<void(int, const Start&)> on_start;
  std::array<std::vector<Start>, kChannels> starts;
  std::array<std::array<std::vector<std::pair<uint64_t, unsigned>>, kBanks>, kChannels> acts;
  std::array<std::vector<uint64_t>, kChannels> credits;
};

// Refresh debt of every bank by the controller's rule: the ticks of the
// interval counter at one constant rate, counted from MR_REF on the DFI, and
// the REFpb and REFab on the DFI, each credited while the debt is above
// -ref_pullin_max. A bank must never owe more than ref_postpone_max. A refresh
// on the DFI counts for the cycle before, in which it was decided. A bank is
// urgent at the postpone limit, and at an activation count (the device
// model's copy of the controller's) of rfm_ref_decrement with its debt above
// -ref_pullin_max or of rfm_threshold.
class DebtWatch : public Observer {
 public:
  DebtWatch(Harness& h, uint64_t interval) : h_(h), interval_(interval) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    Channel& c = channel_[ch];
    if (cmd.op == RowOp::MRW && (cmd.row >> 8) == MR_REF && !c.started) {
      c.started = true;
      c.start = cycle;
      return;
    }
    if (!c.started || (cmd.op != RowOp::REFPB && cmd.op != RowOp::REFAB)) return;
    advance(ch, cycle - 1);
    for (unsigned b = 0; b < kBanks; ++b) {
      if (cmd.op == RowOp::REFPB && b != cmd.bank) continue;
      Bank& bank = c.bank[b];
      if (bank.debt() <= -h_.cfg().ref_pullin_max) continue;
      bool at_limit = bank.debt() >= h_.cfg().ref_postpone_max;
      ++bank.credited;
      if (at_limit && bank.debt() < h_.cfg().ref_postpone_max) {
        uint64_t wait = cycle - bank.limit_since;
        ++bank.episodes;
        bank.longest = std::max(bank.longest, wait);
        bank.limits.push_back({bank.limit_since, cycle});
      }
    }
  }

  void on_cycle_end(uint64_t cycle) override {
    const CtrlCfg& cfg = h_.cfg();
    for (int ch = 0; ch < kChannels; ++ch) {
      Channel& c = channel_[ch];
      if (!c.started || cycle == 0) continue;
      advance(ch, cycle - 1);
      for (unsigned b = 0; b < kBanks; ++b) {
        Bank& bank = c.bank[b];
        int count = h_.device(ch).controller_rfm_count(b);
        bool urgent = bank.debt() >= cfg.ref_postpone_max ||
                      (count >= cfg.rfm_ref_decrement && bank.debt() > -cfg.ref_pullin_max) ||
                      (h_.build().rfm && cfg.rfm_en && cfg.rfm_threshold > 0 && count >= cfg.rfm_threshold);
        if (urgent && !bank.urgent) bank.urgent_since = cycle;
        if (!urgent && bank.urgent) bank.urgents.push_back({bank.urgent_since, cycle});
        bank.urgent = urgent;
        if (bank.debt() <= h_.cfg().ref_postpone_max || bank.reported) continue;
        bank.reported = true;
        h_.error("ch" + std::to_string(ch) + ": bank " + std::to_string(b) + " owes " +
                 std::to_string(bank.debt()) + " refreshes at cycle " + std::to_string(cycle) +
                 ", above the postpone limit of " + std::to_string(h_.cfg().ref_postpone_max) + " (at the limit since " +
                 std::to_string(bank.limit_since) + ")");
      }
    }
  }

  // cycles from a bank's arrival at the postpone limit to its next tick
  uint64_t deadline() const { return (8 * interval_ + 1) / 2; }

  int episodes(int ch, unsigned bank) const { return channel_[ch].bank[bank].episodes; }
  uint64_t longest(int ch, unsigned bank) const { return channel_[ch].bank[bank].longest; }
  int64_t highest(int ch) const {
    int64_t most = 0;
    for (const Bank& bank : channel_[ch].bank) most = std::max(most, bank.highest);
    return most;
  }
  bool started(int ch) const { return channel_[ch].started; }

  // Banks of a channel at the postpone limit, or urgent, at some time from
  // `from` to `to`, as a mask. The urgency reaches the bank engine a cycle
  // late and may still stand a cycle after the refresh that pays it.
  unsigned at_limit(int ch, uint64_t from, uint64_t to) const {
    unsigned mask = 0;
    for (unsigned b = 0; b < kBanks; ++b) {
      const Bank& bank = channel_[ch].bank[b];
      bool open = bank.debt() >= h_.cfg().ref_postpone_max && bank.limit_since <= to + 1;
      for (const auto& [begin, end] : bank.limits) open |= begin <= to + 1 && end + 2 >= from;
      if (open) mask |= 1u << b;
    }
    return mask;
  }
  unsigned urgent(int ch, uint64_t from, uint64_t to) const {
    unsigned mask = 0;
    for (unsigned b = 0; b < kBanks; ++b) {
      const Bank& bank = channel_[ch].bank[b];
      bool open = bank.urgent && bank.urgent_since <= to + 2;
      for (const auto& [begin, end] : bank.urgents) open |= begin <= to + 2 && end + 2 >= from;
      if (open) mask |= 1u << b;
    }
    return mask;
  }

 private:
  struct Bank {
    int64_t ticks = 0;
    int64_t credited = 0;
    int64_t highest = 0;
    uint64_t limit_since = 0;
    uint64_t longest = 0;
    int episodes = 0;
    bool reported = false;
    bool urgent = false;
    uint64_t urgent_since = 0;
    std::vector<std::pair<uint64_t, uint64_t>> limits;
    std::vector<std::pair<uint64_t, uint64_t>> urgents;
    int64_t debt() const { return ticks - credited; }
  };
  struct Channel {
    bool started = false;
    uint64_t start = 0;
    int64_t next_tick = 0;
    std::array<Bank, kBanks> bank{};
  };

  // tick k falls in the first counted cycle n, from 0 at MR_REF, with 2 (n + 1) >= (k + 1) x interval
  uint64_t tick_cycle(const Channel& c, int64_t k) const {
    return c.start + ((static_cast<uint64_t>(k) + 1) * interval_ + 1) / 2 - 1;
  }

  void advance(int ch, uint64_t cycle) {
    Channel& c = channel_[ch];
    while (tick_cycle(c, c.next_tick) <= cycle) {
      Bank& bank = c.bank[static_cast<unsigned>(c.next_tick % kBanks)];
      ++bank.ticks;
      bank.highest = std::max(bank.highest, bank.debt());
      if (bank.debt() == h_.cfg().ref_postpone_max) bank.limit_since = tick_cycle(c, c.next_tick);
      ++c.next_tick;
    }
  }

  Harness& h_;
  uint64_t interval_;
  std::array<Channel, kChannels> channel_{};
};

// the debt count needs MR_REF of every channel
void check_debt_count(Harness& h, const DebtWatch& debts) {
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!debts.started(ch)) h.error("ch" + std::to_string(ch) + ": no MR_REF seen, so no refresh debt is counted");
  }
  if (!h.cfg().ref_en || !h.cfg().ref_pb_en) h.error("per-bank refresh is off, the bounds need it on");
  if (h.failed()) throw TestFailure(h.failure());
}

struct Sample {
  int ch = 0;
  uint32_t line = 0;
  uint64_t from = 0;
  uint64_t at = 0;
  uint64_t wait = 0;
  uint64_t bound = 0;
  uint64_t latency = 0;
  uint64_t latency_bound = 0;
  uint64_t lines = 0;
  uint64_t lines_bound = 0;
  uint64_t gap = 0;
  uint64_t gap_bound = 0;
  unsigned urgent = 0;
};

// Other banks whose refresh or RFM was urgent in a wait, every bank while two
// or more are at the postpone limit (REFab)
unsigned urgent_banks(const DebtWatch& debts, int ch, unsigned bank, uint64_t from, uint64_t to) {
  if (__builtin_popcount(debts.at_limit(ch, from, to)) >= 2) return kBanks - 1;
  return static_cast<unsigned>(__builtin_popcount(debts.urgent(ch, from, to) & ~(1u << bank)));
}

// The wait of a read head from `from` to its first RD at `at`, with the lines
// of the other banks in it against the rule's count plus `extra` lines.
void measure_wait(const PickLog& log, const DebtWatch& debts, const PickTiming& timing, Sample& s, bool opened,
                  uint64_t extra) {
  unsigned bank = line_bank(s.line);
  s.wait = s.at - s.from;
  s.urgent = urgent_banks(debts, s.ch, bank, s.from, s.at);
  s.lines = log.lines_between(s.ch, bank, s.from, s.at, &s.gap);
  s.lines_bound = pick_lines(s.urgent, extra);
  s.gap_bound = gap_bound(timing, opened);
  s.bound = wait_bound(timing, s.lines_bound, opened);
}

// longest figure and count above the bound of each channel
void check_samples(Harness& h, const std::string& what, const std::vector<Sample>& samples,
                   uint64_t Sample::*figure, uint64_t Sample::*bound, Sample& worst) {
  std::array<int, kChannels> over{};
  std::array<uint64_t, kChannels> longest{};
  worst = Sample{};
  bool any = false;
  for (const Sample& s : samples) {
    longest[s.ch] = std::max(longest[s.ch], s.*figure);
    if (s.*figure > s.*bound) {
      if (!over[s.ch]) {
        h.error("ch" + std::to_string(s.ch) + ": " + what + " of line " + hex(s.line) + " is " +
                std::to_string(s.*figure) + ", above its bound of " + std::to_string(s.*bound) + " (from cycle " +
                std::to_string(s.from) + " to " + std::to_string(s.at) + ", " + std::to_string(s.lines) +
                " lines of other banks, " + std::to_string(s.urgent) + " other banks urgent)");
      }
      ++over[s.ch];
    }
    if (!any || s.*figure > worst.*figure) worst = s;
    any = true;
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    if (over[ch] > 1) h.error("ch" + std::to_string(ch) + ": " + std::to_string(over[ch]) + " " + what + "s above the bound");
  }
}

// the count of lines, the gaps and the wait of every sample against their bounds
void check_waits(Harness& h, const std::string& what, const std::vector<Sample>& samples, Sample& worst_wait,
                 Sample& worst_lines, Sample& worst_gap) {
  check_samples(h, what + " wait at the line start", samples, &Sample::wait, &Sample::bound, worst_wait);
  check_samples(h, "count of lines started in the wait of a " + what, samples, &Sample::lines, &Sample::lines_bound,
                worst_lines);
  check_samples(h, "longest idle gap in the wait of a " + what, samples, &Sample::gap, &Sample::gap_bound, worst_gap);
}

// The first read line after initialization returns alone, and no read head
// waits while it is out, so one read on each channel goes ahead of the
// measured traffic.
void first_read(TopEnv& env) {
  for (int ch = 0; ch < kChannels; ++ch) env.push(ch, env.make_read(make_line(0, 0, 0)));
  env.wait_quiet(20000, "the first read of every channel");
}

// One lone read at a time on each channel beside a stream. Each goes to a
// row that is closed when it comes, so its wait runs from the ACT of its row.
struct Lone {
  int ch = 0;
  std::mt19937_64 rng;
  std::vector<uint32_t> lines;
  size_t next = 0;
  bool sent = false;
  bool done = false;
  bool saturated = false;
  bool streaming = true;
  bool stalled = false;
  bool finished = false;
  uint64_t due = 0;
  uint64_t sent_cycle = 0;
  size_t start_index = 0;
  ReadDone record;
  uint64_t stream_index = 0;
};

struct LoneSettings {
  size_t requests = 24;
  int gap_min = 150;
  int gap_max = 400;
  uint64_t warmup = 600;
  uint64_t stall_limit = 20000;
  uint64_t limit = 500000;
};

LoneSettings lone_settings(Harness& h) {
  LoneSettings s;
  s.requests = static_cast<size_t>(h.options().get("requests", 24));
  s.gap_min = static_cast<int>(h.options().get("gap_min", 150));
  s.gap_max = std::max(s.gap_min, static_cast<int>(h.options().get("gap_max", 400)));
  s.warmup = static_cast<uint64_t>(h.options().get("warmup", 600));
  s.stall_limit = static_cast<uint64_t>(h.options().get("stall_limit", 20000));
  s.limit = static_cast<uint64_t>(h.options().get("limit", 500000));
  return s;
}

// distinct lines of rows below `rows` in one bank
std::vector<uint32_t> lone_lines(std::mt19937_64& rng, unsigned bank, unsigned rows, size_t count) {
  std::vector<uint32_t> lines;
  for (unsigned row = 0; row < rows; ++row) {
    for (unsigned col = 0; col < 4; ++col) lines.push_back(make_line(row, bank, col));
  }
  std::shuffle(lines.begin(), lines.end(), rng);
  std::vector<uint32_t> picked;
  unsigned last_row = ~0u;
  for (uint32_t line : lines) {
    if (picked.size() == count) break;
    if (line_row(line) == last_row) continue;
    picked.push_back(line);
    last_row = line_row(line);
  }
  while (picked.size() < count) picked.push_back(lines[picked.size() % lines.size()]);
  return picked;
}

// lone reads of every channel, each sample filled in by measure
std::vector<Sample> run_lone(TopEnv& env, PickLog& log, std::array<Lone, kChannels>& lanes, const LoneSettings& settings,
                             bool critical, const std::function<bool(Lone&, UpOp&)>& stream,
                             const std::function<void(Sample&, bool)>& measure) {
  Harness& h = env.h();
  uint64_t start = h.cycle();
  for (Lone& lane : lanes) {
    lane.due = start + settings.warmup + settings.gap_min +
               lane.rng() % static_cast<uint64_t>(settings.gap_max - settings.gap_min + 1);
    Upstream& up = h.up(lane.ch);
    up.on_read_done = [&lane](const ReadDone& done) {
      if (lane.sent && !lane.done && done.addr == lane.lines[lane.next] && done.req_cycle >= lane.sent_cycle) {
        lane.record = done;
        lane.done = true;
      }
    };
    up.generator = [&env, &log, &lane, &stream, critical](UpOp& op) {
      Harness& harness = env.h();
      if (!lane.sent && !lane.finished && harness.cycle() >= lane.due) {
        if (harness.up(lane.ch).read_credits() == 0) return false;
        op = env.make_read(lane.lines[lane.next]);
        op.critical = critical;
        lane.sent = true;
        lane.done = false;
        lane.sent_cycle = harness.cycle();
        lane.start_index = log.starts[lane.ch].size();
        lane.saturated = kReadCredits - harness.up(lane.ch).read_credits() >= 24;
        return true;
      }
      if (!lane.streaming) return false;
      return stream(lane, op);
    };
  }

  std::vector<Sample> samples;
  auto all_finished = [&] {
    for (const Lone& lane : lanes) {
      if (!lane.finished) return false;
    }
    return true;
  };
  while (!all_finished()) {
    if (h.cycle() - start > settings.limit) {
      h.error("time-out after " + std::to_string(settings.limit) + " cycles of lone reads");
      break;
    }
    h.step();
    for (Lone& lane : lanes) {
      if (!lane.sent) continue;
      if (!lane.done) {
        if (lane.streaming && h.cycle() - lane.sent_cycle > settings.stall_limit) {
          h.error("ch" + std::to_string(lane.ch) + ": lone read of line " + hex(lane.lines[lane.next]) +
                  " not returned within " + std::to_string(settings.stall_limit) + " cycles, stream stopped");
          lane.streaming = false;
          lane.stalled = true;
        }
        continue;
      }
      uint32_t line = lane.lines[lane.next];
      Start rd;
      uint64_t act = 0;
      if (!log.find(lane.ch, line, false, lane.start_index, rd) ||
          !log.opened(lane.ch, line_bank(line), line_row(line), lane.record.req_cycle, rd.cycle, act)) {
        h.error("ch" + std::to_string(lane.ch) + ": lone read of line " + hex(line) +
                " has no ACT of its row and RD after its request");
      } else {
        Sample s;
        s.ch = lane.ch;
        s.line = line;
        s.from = act;
        s.at = rd.cycle;
        s.latency = lane.record.first_beat_cycle - lane.record.req_cycle;
        measure(s, lane.saturated);
        samples.push_back(s);
        if (h.verbose()) {
          std::printf("ch%d: lone 0x%06x request %llu ACT %llu RD %llu first beat %llu, %llu lines, %u banks urgent\n",
                      lane.ch, line, static_cast<unsigned long long>(lane.record.req_cycle),
                      static_cast<unsigned long long>(act), static_cast<unsigned long long>(rd.cycle),
                      static_cast<unsigned long long>(lane.record.first_beat_cycle),
                      static_cast<unsigned long long>(s.lines), s.urgent);
        }
      }
      lane.sent = false;
      ++lane.next;
      lane.due = h.cycle() + settings.gap_min +
                 lane.rng() % static_cast<uint64_t>(settings.gap_max - settings.gap_min + 1);
      if (lane.next == lane.lines.size() || lane.stalled) {
        lane.finished = true;
        lane.streaming = false;
      }
    }
  }
  for (Lone& lane : lanes) {
    lane.streaming = false;
    lane.finished = true;
  }
  env.finish(400000);
  for (Lone& lane : lanes) {
    h.up(lane.ch).generator = nullptr;
    h.up(lane.ch).on_read_done = nullptr;
  }
  std::array<size_t, kChannels> count{};
  for (const Sample& s : samples) ++count[s.ch];
  for (const Lone& lane : lanes) {
    if (count[lane.ch] < settings.requests) {
      h.error("ch" + std::to_string(lane.ch) + ": " + std::to_string(count[lane.ch]) + " lone reads of " +
              std::to_string(settings.requests) + " measured");
    }
  }
  return samples;
}

}  // namespace

// DR49. Critical row hits to banks 0 and 1 at the rate the read credits allow,
// and full writes to one open row of each of banks 2 to 7, so that write hits
// are queued on every write bank and no bank refreshes before it is urgent, at
// TEMP_RATE_4X from the start with pull-in off. The device model and the debt
// count check every refresh deadline. A write is sent only to a line with no
// write of its own still on the way to the device, so the first WR of its line
// after its request carries it, and each must come within the wait bound.
LBN_TEST(qos_dr49) {
  TopEnv env(h);
  PickLog log;
  h.add_observer(&log);
  uint64_t interval = static_cast<uint64_t>(h.timing().t_refi_pb / 4);
  DebtWatch debts(h, interval);
  h.add_observer(&debts);
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_4X);
  h.start_init();
  h.cfg().ref_pullin_max = 0;
  env.write_ctrl();
  h.finish_init();
  h.apply_timing_overrides();
  h.apply_ctrl_overrides();
  check_debt_count(h, debts);
  first_read(env);
  uint32_t sched = env.read_reg(LBN_SCHED_CTRL);
  int turn = static_cast<int>((sched & LBN_SCHED_CTRL_TURN_MAX_MASK) >> LBN_SCHED_CTRL_TURN_MAX_SHIFT);
  if (turn != h.cfg().turn_max) h.error("SCHED_CTRL.TURN_MAX reads " + std::to_string(turn));

  const PickTiming timing = pick_timing(h);
  const uint64_t cycles = static_cast<uint64_t>(h.options().get("cycles", 40000));
  const unsigned read_row = 12;
  const unsigned write_row = 20;
  const uint64_t bound = write_bound(h);

  struct Write {
    int ch = 0;
    uint32_t line = 0;
    uint64_t request = 0;
    uint64_t wr = 0;
  };
  std::vector<Write> writes;
  std::array<std::map<uint32_t, size_t>, kChannels> on_the_way;
  std::array<std::vector<uint32_t>, kChannels> free_lines;
  std::array<std::mt19937_64, kChannels> rngs;
  std::array<uint64_t, kChannels> sent{};
  bool running = true;

  class RequestWatch : public Observer {
   public:
    std::function<void(int, uint64_t, const UpReq&)> request;
    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override { request(ch, cycle, req); }
  } watch;
  watch.request = [&](int ch, uint64_t cycle, const UpReq& req) {
    if (!req.write) return;
    auto it = on_the_way[ch].find(req.addr);
    if (it != on_the_way[ch].end()) writes[it->second].request = cycle;
  };
  h.add_observer(&watch);
  log.on_start = [&](int ch, const Start& start) {
    if (!start.write) return;
    auto it = on_the_way[ch].find(start.line);
    if (it == on_the_way[ch].end()) return;
    Write& write = writes[it->second];
    if (!write.request || start.cycle <= write.request) return;
    write.wr = start.cycle;
    on_the_way[ch].erase(it);
    free_lines[ch].push_back(start.line);
  };

  for (int ch = 0; ch < kChannels; ++ch) {
    rngs[ch].seed(h.options().seed * 48271 + static_cast<uint64_t>(ch));
    for (unsigned bank = 2; bank < kBanks; ++bank) {
      for (unsigned col = 0; col < 4; ++col) free_lines[ch].push_back(make_line(write_row, bank, col));
    }
    h.up(ch).generator = [&, ch](UpOp& op) {
      if (!running) return false;
      Upstream& up = h.up(ch);
      bool read_turn = sent[ch] % 2 == 0;
      bool can_write = up.write_credits() > 0 && !free_lines[ch].empty();
      bool can_read = up.read_credits() > 0;
      if (!can_read && !can_write) return false;
      ++sent[ch];
      if (can_read && (read_turn || !can_write)) {
        uint64_t index = sent[ch] / 2;
        op = critical_read(env, make_line(read_row, static_cast<unsigned>(index % 2), static_cast<unsigned>(index / 2) % 4));
        return true;
      }
      std::vector<uint32_t>& lines = free_lines[ch];
      size_t pick = static_cast<size_t>(rngs[ch]() % lines.size());
      uint32_t line = lines[pick];
      lines[pick] = lines.back();
      lines.pop_back();
      op = env.make_write(line);
      writes.push_back({ch, line, 0, 0});
      on_the_way[ch][line] = writes.size() - 1;
      return true;
    };
  }
  h.step(cycles);
  running = false;
  env.finish(400000);
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  // writes against the wait bound
  uint64_t longest_write = 0;
  int late = 0;
  int missing = 0;
  for (const Write& write : writes) {
    if (!write.request || !write.wr) {
      if (!missing++) h.error("ch" + std::to_string(write.ch) + ": write to " + hex(write.line) + " never seen as a WR");
      continue;
    }
    longest_write = std::max(longest_write, write.wr - write.request);
    if (write.wr - write.request > bound && !late++) {
      h.error("ch" + std::to_string(write.ch) + ": write to " + hex(write.line) + " reached the device " +
              std::to_string(write.wr - write.request) + " cycles after its request, bound " + std::to_string(bound));
    }
  }

  // Critical reads at the line start. A read becomes its bank's head when the
  // read ahead of it starts, if it was pushed by then. It certainly was when
  // three or more pushed reads had not started, because the other bank queue
  // holds at most two. Otherwise the last push before its start stands in,
  // which can only shorten the wait. A bank that opened in the wait restarts it.
  std::vector<Sample> samples;
  for (int ch = 0; ch < kChannels; ++ch) {
    const std::vector<Start>& starts = log.starts[ch];
    const std::vector<uint64_t>& credits = log.credits[ch];
    std::vector<uint64_t> read_starts;
    for (const Start& s : starts) {
      if (!s.write) read_starts.push_back(s.cycle);
    }
    std::array<uint64_t, 2> previous{};
    std::array<bool, 2> seen{};
    for (const Start& s : starts) {
      if (s.write) continue;
      unsigned bank = line_bank(s.line);
      if (bank > 1 || line_row(s.line) != read_row) continue;
      if (seen[bank]) {
        uint64_t from = previous[bank];
        auto count_to = [from](const std::vector<uint64_t>& cycles) {
          return static_cast<uint64_t>(std::upper_bound(cycles.begin(), cycles.end(), from) - cycles.begin());
        };
        uint64_t pushed = count_to(credits);
        uint64_t started = count_to(read_starts);
        uint64_t waiting = pushed > started ? pushed - started : 0;
        if (waiting < 3) {
          auto last = std::upper_bound(credits.begin(), credits.end(), s.cycle - 1);
          if (last != credits.begin()) from = std::max(from, *(last - 1));
        }
        uint64_t act = 0;
        bool opened = log.opened(ch, bank, read_row, from, s.cycle, act);
        if (opened) from = act;
        Sample sample;
        sample.ch = ch;
        sample.line = s.line;
        sample.from = from;
        sample.at = s.cycle;
        measure_wait(log, debts, timing, sample, opened, 0);
        samples.push_back(sample);
      }
      seen[bank] = true;
      previous[bank] = s.cycle;
    }
  }
  Sample worst;
  Sample worst_lines;
  Sample worst_gap;
  check_waits(h, "critical read", samples, worst, worst_lines, worst_gap);

  // the case must have happened on every channel
  uint64_t longest_limit = 0;
  int episodes = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    int write_episodes = 0;
    uint64_t longest = 0;
    for (unsigned bank = 0; bank < kBanks; ++bank) {
      if (bank >= 2) write_episodes += debts.episodes(ch, bank);
      episodes += debts.episodes(ch, bank);
      longest = std::max(longest, debts.longest(ch, bank));
    }
    longest_limit = std::max(longest_limit, longest);
    std::printf("ch%d: %d refreshes of write banks at the postpone limit, longest wait there %llu cycles, highest debt "
                "%lld, device model highest debt %d\n",
                ch, write_episodes, static_cast<unsigned long long>(longest), static_cast<long long>(debts.highest(ch)),
                h.device(ch).stats().max_refresh_debt);
    if (!write_episodes) h.error("ch" + std::to_string(ch) + ": no write bank reached the postpone limit");
  }
  if (samples.size() < 100) h.error("only " + std::to_string(samples.size()) + " critical reads were measured");
  if (missing > 1) h.error(std::to_string(missing) + " writes never seen as a WR");
  if (late > 1) h.error(std::to_string(late) + " writes above the bound");

  std::printf("qos_dr49: write bound %llu = 3 + W %llu + 2 T %llu; critical read: at most %llu lines of other banks "
              "and 2 more for each refreshed bank, gaps of at most %llu cycles, wait bound %llu with no refreshed "
              "bank\n",
              static_cast<unsigned long long>(bound), static_cast<unsigned long long>(queue_wait(h)),
              static_cast<unsigned long long>(head_time(h)), static_cast<unsigned long long>(pick_lines(0, 0)),
              static_cast<unsigned long long>(gap_bound(timing, false)),
              static_cast<unsigned long long>(wait_bound(timing, pick_lines(0, 0), false)));
  std::printf("RESULT qos_dr49 TURN_MAX %d: %zu writes, longest request to WR %llu cycles (bound %llu); %zu critical "
              "reads, longest wait at the line start %llu cycles (ch%d, bound there %llu), most lines in a wait %llu "
              "(bound there %llu), longest gap %llu cycles (bound %llu); %d refreshes at the postpone limit, longest "
              "wait there %llu cycles (deadline %llu)\n",
              h.cfg().turn_max, writes.size(), static_cast<unsigned long long>(longest_write),
              static_cast<unsigned long long>(bound), samples.size(), static_cast<unsigned long long>(worst.wait),
              worst.ch, static_cast<unsigned long long>(worst.bound), static_cast<unsigned long long>(worst_lines.lines),
              static_cast<unsigned long long>(worst_lines.lines_bound), static_cast<unsigned long long>(worst_gap.gap),
              static_cast<unsigned long long>(worst_gap.gap_bound), episodes,
              static_cast<unsigned long long>(longest_limit), static_cast<unsigned long long>(debts.deadline()));
}

namespace {

// one round of the DR50 case on one channel
struct Round {
  enum Role { kOrdinary, kWrite, kFirst, kSecond, kRoles };
  std::array<uint32_t, kRoles> line{};
  std::array<uint64_t, kRoles> request{};
  std::array<uint64_t, kRoles> start{};
  std::array<bool, kRoles> started{};
  size_t sent = 0;
  size_t start_index = 0;
  size_t credit_index = 0;
  uint64_t begun = 0;
  bool active = false;
};

}  // namespace

// DR50. Each round sends an ordinary read O, a write W and critical reads C1
// and C2 back to back to four banks, each on a row that stays open
// (PAGE_IDLE_CLOSE 255), while full writes stream to the other four. O is then
// the oldest head and waits for the write-to-read turnaround while the others
// reach their fronts. The first bank of a round is 3 ch mod 8, so the channels
// meet both orders of banks that reach their fronts in one cycle. Every
// request must complete, each read within its line-start bound and the write
// within the wait bound.
LBN_TEST(qos_dr50) {
  TopEnv env(h);
  DebtWatch debts(h, static_cast<uint64_t>(h.timing().t_refi_pb));
  h.add_observer(&debts);
  env.bring_up();
  check_debt_count(h, debts);
  h.cfg().page_idle_close = 255;
  env.write_ctrl();
  first_read(env);
  PickLog log;
  h.add_observer(&log);
  const PickTiming timing = pick_timing(h);
  const int rounds = static_cast<int>(h.options().get("rounds", 60));
  const uint64_t stall_limit = static_cast<uint64_t>(h.options().get("stall_limit", 20000));
  const int gap_min = static_cast<int>(h.options().get("gap_min", 40));
  const int gap_max = std::max(gap_min, static_cast<int>(h.options().get("gap_max", 160)));
  const int write_reserve = 4;
  const uint64_t limit = static_cast<uint64_t>(run_limit(h));
  const uint64_t write_limit = write_bound(h);
  auto row_of = [](unsigned bank) { return 16 + bank; };

  std::array<Round, kChannels> trial{};
  std::array<int, kChannels> done{};
  std::array<uint64_t, kChannels> due{};
  std::array<uint64_t, kChannels> stream{};
  std::array<std::mt19937_64, kChannels> rngs;
  std::array<bool, kChannels> stalled{};
  std::vector<Sample> samples;
  std::vector<Sample> write_samples;
  std::array<int, kChannels> passed{};
  std::array<int, kChannels> dr50_order{};

  class RequestWatch : public Observer {
   public:
    std::function<void(int, uint64_t, const UpReq&)> request;
    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override { request(ch, cycle, req); }
  } watch;
  watch.request = [&](int ch, uint64_t cycle, const UpReq& req) {
    Round& r = trial[ch];
    if (!r.active) return;
    for (int role = 0; role < Round::kRoles; ++role) {
      if (req.addr == r.line[role] && req.write == (role == Round::kWrite) && !r.request[role]) {
        r.request[role] = cycle;
        if (role == Round::kOrdinary) r.credit_index = log.credits[ch].size();
      }
    }
  };
  h.add_observer(&watch);
  log.on_start = [&](int ch, const Start& start) {
    Round& r = trial[ch];
    if (!r.active) return;
    for (int role = 0; role < Round::kRoles; ++role) {
      if (r.started[role] || !r.request[role] || start.line != r.line[role]) continue;
      if (start.write != (role == Round::kWrite) || start.cycle <= r.request[role]) continue;
      r.start[role] = start.cycle;
      r.started[role] = true;
    }
  };

  for (int ch = 0; ch < kChannels; ++ch) {
    rngs[ch].seed(h.options().seed * 69621 + static_cast<uint64_t>(ch));
    unsigned base = static_cast<unsigned>(3 * ch) % kBanks;
    due[ch] = h.cycle() + 400 + rngs[ch]() % 200;
    h.up(ch).generator = [&, ch, base](UpOp& op) {
      Round& r = trial[ch];
      Upstream& up = h.up(ch);
      if (stalled[ch] || done[ch] >= rounds) return false;
      if (r.active && r.sent < Round::kRoles) {
        int role = static_cast<int>(r.sent);
        if (role == Round::kWrite ? up.write_credits() == 0 : up.read_credits() == 0) return false;
        op = role == Round::kWrite ? env.make_write(r.line[role])
             : role == Round::kOrdinary ? env.make_read(r.line[role])
                                        : critical_read(env, r.line[role]);
        ++r.sent;
        return true;
      }
      if (!r.active && h.cycle() >= due[ch]) {
        r = Round{};
        r.active = true;
        r.begun = h.cycle();
        for (int role = 0; role < Round::kRoles; ++role) {
          unsigned bank = (base + static_cast<unsigned>(role)) % kBanks;
          r.line[role] = make_line(row_of(bank), bank, 3);
        }
        r.start_index = log.starts[ch].size();
        return false;
      }
      if (up.write_credits() <= write_reserve) return false;
      uint64_t index = stream[ch]++;
      unsigned bank = (base + 4 + static_cast<unsigned>(index % 4)) % kBanks;
      op = env.make_write(make_line(row_of(bank), bank, static_cast<unsigned>(index / 4) % 3), ~0ull, ~0ull, 1);
      return true;
    };
  }

  auto finished = [&] {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (done[ch] < rounds && !stalled[ch]) return false;
    }
    return true;
  };
  while (!finished()) {
    h.step();
    for (int ch = 0; ch < kChannels; ++ch) {
      Round& r = trial[ch];
      if (!r.active || r.sent < Round::kRoles) continue;
      bool complete = true;
      for (int role = 0; role < Round::kRoles; ++role) complete &= r.started[role];
      if (!complete) {
        if (h.cycle() - r.begun > stall_limit && !stalled[ch]) {
          std::string missing;
          for (int role = 0; role < Round::kRoles; ++role) {
            if (!r.started[role]) missing += std::string(missing.empty() ? "" : ", ") + "OWCC"[role] + hex(r.line[role]);
          }
          h.error("ch" + std::to_string(ch) + ", round " + std::to_string(done[ch]) + ": no line start of " + missing +
                  " within " + std::to_string(stall_limit) + " cycles of the round");
          stalled[ch] = true;
        }
        continue;
      }

      // Pushes of the round's reads are its read credits, since the stream
      // sends only writes. A credit up to three cycles after C1's request can
      // only be O's. For the others the last credit before the read's start
      // that its request allows stands in, which can only shorten the wait.
      const std::vector<uint64_t>& credits = log.credits[ch];
      for (int role : {Round::kOrdinary, Round::kFirst, Round::kSecond}) {
        uint64_t from = 0;
        bool found = false;
        for (size_t i = r.credit_index; i < credits.size() && credits[i] <= r.start[role]; ++i) {
          if (credits[i] < r.request[role] + 4) continue;
          from = credits[i];
          found = true;
          if (role == Round::kOrdinary && credits[i] <= r.request[Round::kFirst] + 3) break;
        }
        if (!found) {
          h.error("ch" + std::to_string(ch) + ": no read credit between the request and the start of " +
                  hex(r.line[role]));
          continue;
        }
        unsigned bank = line_bank(r.line[role]);
        uint64_t act = 0;
        bool opened = log.opened(ch, bank, row_of(bank), from, r.start[role], act);
        if (opened) from = act;
        Sample s;
        s.ch = ch;
        s.line = r.line[role];
        s.from = from;
        s.at = r.start[role];
        measure_wait(log, debts, timing, s, opened, role == Round::kOrdinary ? kBanks * limit : 0);
        samples.push_back(s);
      }
      Sample w;
      w.ch = ch;
      w.line = r.line[Round::kWrite];
      w.from = r.request[Round::kWrite];
      w.at = r.start[Round::kWrite];
      w.wait = r.start[Round::kWrite] - r.request[Round::kWrite];
      w.bound = write_limit;
      write_samples.push_back(w);

      // the class order passed O, and the order of the DR50 hang
      const auto& s = r.start;
      if (s[Round::kFirst] < s[Round::kOrdinary] || s[Round::kSecond] < s[Round::kOrdinary]) ++passed[ch];
      if (s[Round::kFirst] < s[Round::kOrdinary] && s[Round::kOrdinary] < s[Round::kWrite] &&
          s[Round::kWrite] < s[Round::kSecond]) {
        ++dr50_order[ch];
      }
      if (h.verbose()) {
        std::printf("ch%d: round %d O %llu W %llu C1 %llu C2 %llu, starts O %llu W %llu C1 %llu C2 %llu\n", ch, done[ch],
                    static_cast<unsigned long long>(r.request[0]), static_cast<unsigned long long>(r.request[1]),
                    static_cast<unsigned long long>(r.request[2]), static_cast<unsigned long long>(r.request[3]),
                    static_cast<unsigned long long>(s[0]), static_cast<unsigned long long>(s[1]),
                    static_cast<unsigned long long>(s[2]), static_cast<unsigned long long>(s[3]));
      }
      r.active = false;
      ++done[ch];
      due[ch] = h.cycle() + static_cast<uint64_t>(gap_min) + rngs[ch]() % static_cast<uint64_t>(gap_max - gap_min + 1);
    }
  }
  for (int ch = 0; ch < kChannels; ++ch) stalled[ch] = true;
  env.finish(400000);
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  Sample worst;
  Sample worst_lines;
  Sample worst_gap;
  check_waits(h, "read", samples, worst, worst_lines, worst_gap);
  Sample worst_write;
  check_samples(h, "write request to WR", write_samples, &Sample::wait, &Sample::bound, worst_write);
  int total_passed = 0;
  int total_order = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("ch%d: %d rounds, O passed by a critical read in %d, order C1 O W C2 in %d\n", ch, done[ch], passed[ch],
                dr50_order[ch]);
    total_passed += passed[ch];
    total_order += dr50_order[ch];
    if (!passed[ch]) h.error("ch" + std::to_string(ch) + ": no round in which a critical read started ahead of O");
  }
  std::printf("qos_dr50: a critical read waits for at most %llu lines of other banks and O for %llu more, 2 more "
              "for each refreshed bank, with gaps of at most %llu cycles; write bound %llu\n",
              static_cast<unsigned long long>(pick_lines(0, 0)), static_cast<unsigned long long>(kBanks * limit),
              static_cast<unsigned long long>(gap_bound(timing, true)), static_cast<unsigned long long>(write_limit));
  std::printf("RESULT qos_dr50 TURN_MAX %d RUN_MAX %d: %zu reads, longest wait at the line start %llu cycles (ch%d line "
              "%s, bound there %llu), most lines in a wait %llu (bound there %llu), longest gap %llu cycles (bound "
              "%llu), longest write request to WR %llu cycles (bound %llu), O passed in %d rounds, order C1 O W C2 in "
              "%d\n",
              h.cfg().turn_max, h.cfg().qos_run_max, samples.size(), static_cast<unsigned long long>(worst.wait),
              worst.ch, hex(worst.line).c_str(), static_cast<unsigned long long>(worst.bound),
              static_cast<unsigned long long>(worst_lines.lines), static_cast<unsigned long long>(worst_lines.lines_bound),
              static_cast<unsigned long long>(worst_gap.gap), static_cast<unsigned long long>(worst_gap.gap_bound),
              static_cast<unsigned long long>(worst_write.wait), static_cast<unsigned long long>(write_limit),
              total_passed, total_order);
}

// A lone critical read of a closed row of bank 7 every few hundred cycles
// while full writes stream whole rows of banks 0 to 6 at the column-bus rate,
// each with both beats at its request.
LBN_TEST(qos_pick_read_in_writes) {
  TopEnv env(h);
  DebtWatch debts(h, static_cast<uint64_t>(h.timing().t_refi_pb));
  h.add_observer(&debts);
  env.bring_up();
  check_debt_count(h, debts);
  first_read(env);
  PickLog log;
  h.add_observer(&log);
  LoneSettings settings = lone_settings(h);
  const PickTiming timing = pick_timing(h);
  constexpr unsigned kLoneBank = 7;
  constexpr unsigned kStreamBanks = 7;

  // request to first beat: push by cycle 5 (3 unloaded, 2 behind a write in
  // stage 1), DRAIN_MAX write grants of a drain, the ACT a cycle after the
  // push behind a refresh of the bank, a row cycle and seven older ACTs, the
  // wait at the line start from the ACT, then the return path
  const uint64_t path = 5 + static_cast<uint64_t>(h.cfg().drain_max) + 1 + timing.refresh + timing.row_cycle +
                        timing.act_order + timing.return_path;

  std::array<Lone, kChannels> lanes;
  std::array<uint64_t, kChannels> stream_lines{};
  std::array<uint64_t, kChannels> stream_start{};
  for (int ch = 0; ch < kChannels; ++ch) {
    Lone& lane = lanes[ch];
    lane.ch = ch;
    lane.rng.seed(h.options().seed * 7057 + static_cast<uint64_t>(ch));
    lane.lines = lone_lines(lane.rng, kLoneBank, std::min(64u, env.data_rows()), settings.requests);
  }
  class StreamCount : public Observer {
   public:
    explicit StreamCount(std::array<uint64_t, kChannels>& lines) : lines_(lines) {}
    void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
      (void)cycle;
      (void)slot;
      bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
      if (write && (event.cmd.col & 3) == 0 && event.cmd.bank != kLoneBank) ++lines_[ch];
    }

   private:
    std::array<uint64_t, kChannels>& lines_;
  } counter(stream_lines);
  h.add_observer(&counter);
  for (int ch = 0; ch < kChannels; ++ch) stream_start[ch] = h.cycle();

  std::vector<Sample> samples = run_lone(
      env, log, lanes, settings, true,
      [&env](Lone& lane, UpOp& op) {
        if (env.h().up(lane.ch).write_credits() == 0) return false;
        uint64_t index = lane.stream_index++;
        uint64_t block = index / 4;
        op = env.make_write(make_line(static_cast<unsigned>(1000 + (block / kStreamBanks) % 60000),
                                      static_cast<unsigned>(block % kStreamBanks), static_cast<unsigned>(index % 4)),
                            ~0ull, ~0ull, 1);
        return true;
      },
      [&](Sample& s, bool saturated) {
        (void)saturated;
        measure_wait(log, debts, timing, s, true, 0);
        s.latency_bound = path + s.bound;
      });

  Sample worst_wait;
  Sample worst_lines;
  Sample worst_gap;
  check_waits(h, "critical read", samples, worst_wait, worst_lines, worst_gap);
  Sample worst_latency;
  check_samples(h, "critical read latency", samples, &Sample::latency, &Sample::latency_bound, worst_latency);
  uint64_t span = h.cycle() - stream_start[0];
  for (int ch = 0; ch < kChannels; ++ch) {
    double busy = 2.0 * static_cast<double>(stream_lines[ch]) / static_cast<double>(std::max<uint64_t>(span, 1));
    std::printf("ch%d: %llu write lines in %llu cycles, column bus %s busy with them\n", ch,
                static_cast<unsigned long long>(stream_lines[ch]), static_cast<unsigned long long>(span),
                percent(busy).c_str());
    if (busy < 0.7) h.error("ch" + std::to_string(ch) + ": the write stream kept the column bus only " + percent(busy) + " busy");
  }
  std::printf("qos_pick_read_in_writes: at most %llu lines of other banks and 2 more for each refreshed bank, gaps of "
              "at most %llu cycles, wait bound %llu with no refreshed bank; latency bound %llu = path %llu + wait "
              "bound\n",
              static_cast<unsigned long long>(pick_lines(0, 0)), static_cast<unsigned long long>(gap_bound(timing, true)),
              static_cast<unsigned long long>(wait_bound(timing, pick_lines(0, 0), true)),
              static_cast<unsigned long long>(path + wait_bound(timing, pick_lines(0, 0), true)),
              static_cast<unsigned long long>(path));
  std::printf("RESULT qos_pick_read_in_writes TURN_MAX %d: %zu critical reads, longest latency %llu cycles (ch%d line %s, "
              "bound there %llu), longest wait from the ACT %llu cycles (bound there %llu), most lines in a wait %llu "
              "(bound there %llu), longest gap %llu cycles (bound %llu)\n",
              h.cfg().turn_max, samples.size(), static_cast<unsigned long long>(worst_latency.latency), worst_latency.ch,
              hex(worst_latency.line).c_str(), static_cast<unsigned long long>(worst_latency.latency_bound),
              static_cast<unsigned long long>(worst_wait.wait), static_cast<unsigned long long>(worst_wait.bound),
              static_cast<unsigned long long>(worst_lines.lines), static_cast<unsigned long long>(worst_lines.lines_bound),
              static_cast<unsigned long long>(worst_gap.gap), static_cast<unsigned long long>(worst_gap.gap_bound));
}

// A lone ordinary read of a closed row of bank 7 every few hundred cycles
// while critical row hits to banks 0 to 6 come at the rate the read credits
// allow. Its wait at the line start may add NUM_BANKS x L critical lines, and
// with no other ordinary read at a head, the lines that start past it are at
// most those of a critical read and L.
LBN_TEST(qos_pick_ordinary) {
  TopEnv env(h);
  DebtWatch debts(h, static_cast<uint64_t>(h.timing().t_refi_pb));
  h.add_observer(&debts);
  env.bring_up();
  check_debt_count(h, debts);
  first_read(env);
  PickLog log;
  h.add_observer(&log);
  LoneSettings settings = lone_settings(h);
  const PickTiming timing = pick_timing(h);
  constexpr unsigned kLoneBank = 7;
  constexpr unsigned kHitBanks = 7;
  const uint64_t limit = static_cast<uint64_t>(run_limit(h));
  const unsigned hit_row = 5;

  // request to first beat: push by cycle 3, L critical grants ahead of it in
  // the read queue, the ACT a cycle after the push behind a refresh of the
  // bank, a row cycle and seven older ACTs, the wait at the line start from
  // the ACT, then the return path
  const uint64_t path = 3 + limit + 1 + timing.refresh + timing.row_cycle + timing.act_order + timing.return_path;

  std::array<Lone, kChannels> lanes;
  for (int ch = 0; ch < kChannels; ++ch) {
    Lone& lane = lanes[ch];
    lane.ch = ch;
    lane.rng.seed(h.options().seed * 9241 + static_cast<uint64_t>(ch));
    lane.lines = lone_lines(lane.rng, kLoneBank, std::min(64u, env.data_rows()), settings.requests);
  }
  size_t saturated = 0;
  size_t measured = 0;
  std::vector<Sample> samples = run_lone(
      env, log, lanes, settings, false,
      [&env, hit_row](Lone& lane, UpOp& op) {
        if (env.h().up(lane.ch).read_credits() == 0) return false;
        uint64_t index = lane.stream_index++;
        op = critical_read(env, make_line(hit_row, static_cast<unsigned>(index % kHitBanks),
                                          static_cast<unsigned>(index / kHitBanks) % 4));
        return true;
      },
      [&](Sample& s, bool full) {
        saturated += full;
        ++measured;
        measure_wait(log, debts, timing, s, true, kBanks * limit);
        s.latency_bound = path + s.bound;
        s.lines_bound = pick_lines(s.urgent, limit);
      });

  Sample worst_wait;
  Sample worst_lines;
  Sample worst_gap;
  check_waits(h, "ordinary read", samples, worst_wait, worst_lines, worst_gap);
  Sample worst_latency;
  check_samples(h, "ordinary read latency", samples, &Sample::latency, &Sample::latency_bound, worst_latency);
  if (2 * saturated < measured) {
    h.error(std::to_string(saturated) + " of " + std::to_string(measured) + " ordinary reads met a saturated read queue");
  }
  std::array<uint64_t, kChannels> most{};
  for (const Sample& s : samples) most[s.ch] = std::max(most[s.ch], s.lines);
  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("ch%d: most critical lines past an ordinary read %llu\n", ch, static_cast<unsigned long long>(most[ch]));
    if (most[ch] < limit) {
      h.error("ch" + std::to_string(ch) + ": no ordinary read was passed by the run limit of " + std::to_string(limit) +
              " critical lines");
    }
  }
  std::printf("qos_pick_ordinary: RUN_MAX %d, at most %llu lines of other banks and 2 more for each refreshed bank "
              "(%llu with the rule's NUM_BANKS x L), gaps of at most %llu cycles, wait bound %llu with no refreshed "
              "bank; latency bound %llu = path %llu + wait bound\n",
              h.cfg().qos_run_max, static_cast<unsigned long long>(pick_lines(0, limit)),
              static_cast<unsigned long long>(pick_lines(0, kBanks * limit)),
              static_cast<unsigned long long>(gap_bound(timing, true)),
              static_cast<unsigned long long>(wait_bound(timing, pick_lines(0, kBanks * limit), true)),
              static_cast<unsigned long long>(path + wait_bound(timing, pick_lines(0, kBanks * limit), true)),
              static_cast<unsigned long long>(path));
  std::printf("RESULT qos_pick_ordinary RUN_MAX %d: %zu ordinary reads, longest latency %llu cycles (ch%d line %s, "
              "bound there %llu), longest wait from the ACT %llu cycles (bound there %llu), most lines in a wait %llu "
              "(bound there %llu), longest gap %llu cycles (bound %llu)\n",
              h.cfg().qos_run_max, samples.size(), static_cast<unsigned long long>(worst_latency.latency),
              worst_latency.ch, hex(worst_latency.line).c_str(),
              static_cast<unsigned long long>(worst_latency.latency_bound),
              static_cast<unsigned long long>(worst_wait.wait), static_cast<unsigned long long>(worst_wait.bound),
              static_cast<unsigned long long>(worst_lines.lines), static_cast<unsigned long long>(worst_lines.lines_bound),
              static_cast<unsigned long long>(worst_gap.gap), static_cast<unsigned long long>(worst_gap.gap_bound));
}
