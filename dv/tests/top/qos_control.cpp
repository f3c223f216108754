#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"
#include "traffic.h"

using namespace lbn;

namespace {

constexpr uint64_t kQueueEntries = 32;

// request handshake to the scan
constexpr uint64_t kIngressCycles = 2;

// from the grant of a read that holds a write to the write's response
constexpr uint64_t kHoldToResponse = 4;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

uint32_t qos_value(int prio_en, int run_max) {
  return ((static_cast<uint32_t>(prio_en) << LBN_QOS_CTRL_PRIO_EN_SHIFT) & LBN_QOS_CTRL_PRIO_EN_MASK) |
         ((static_cast<uint32_t>(run_max) << LBN_QOS_CTRL_RUN_MAX_SHIFT) & LBN_QOS_CTRL_RUN_MAX_MASK);
}

int prio_of(uint32_t value) {
  return static_cast<int>((value & LBN_QOS_CTRL_PRIO_EN_MASK) >> LBN_QOS_CTRL_PRIO_EN_SHIFT);
}

int run_max_of(uint32_t value) {
  return static_cast<int>((value & LBN_QOS_CTRL_RUN_MAX_MASK) >> LBN_QOS_CTRL_RUN_MAX_SHIFT);
}

int critical_percent(Harness& h, int fallback) {
  int percent = static_cast<int>(h.options().get("critical_percent", fallback));
  if (percent < 0 || percent > 100) {
    h.error("+critical_percent=" + std::to_string(percent) + " is outside 0 to 100");
    throw TestFailure(h.failure());
  }
  return percent;
}

void require_refresh(Harness& h) {
  if (!h.cfg().ref_en) {
    h.error("refresh is off, these tests need it on");
    throw TestFailure(h.failure());
  }
}

// Head time T of the wait bound with read classes, T0 + max(16 L, 56). T0 is
// 330 cycles at turn_max 8 with two cycles per line of the other direction.
uint64_t class_head_time(Harness& h, int run_limit) {
  uint64_t t0 = 330 + 2 * static_cast<uint64_t>(std::max(h.cfg().turn_max, 1)) - 16;
  return t0 + std::max<uint64_t>(16 * static_cast<uint64_t>(std::max(run_limit, 1)), 56);
}

uint64_t unloaded_read(Harness& h) {
  return static_cast<uint64_t>((h.timing().t_rcd_rd + h.timing().t_rl + 1) / 2) + 10;
}

// W of the wait bound, with G = (drain_max + streak_max + 3) T and N = 32
uint64_t push_bound(Harness& h, int run_limit) {
  const CtrlCfg& cfg = h.cfg();
  uint64_t g = static_cast<uint64_t>(cfg.drain_max + cfg.streak_max + 3) * class_head_time(h, run_limit);
  return 2 * (static_cast<uint64_t>(cfg.wq_age_max) + kQueueEntries * g) + 1;
}

// Every DFI row and column command and every upstream read beat, with its
// cycle and slot, in the order the harness sees them.
class ScheduleLog : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (cmd.op == RowOp::NOP) return;
    ++commands_;
    add(ch, cycle, "p" + std::to_string(slot) + " " + row_cmd_text(cmd));
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    ++commands_;
    add(ch, cycle, "p" + std::to_string(slot) + " " + col_cmd_text(event.cmd));
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    ++beats_;
    add(ch, cycle, "rdata tag " + std::to_string(beat.tag) + " beat " + std::to_string(beat.beat));
  }

  std::string summary() const {
    char text[120];
    std::snprintf(text, sizeof text, "schedule digest %016llx over %llu DFI commands and %llu read beats",
                  static_cast<unsigned long long>(hash_), static_cast<unsigned long long>(commands_),
                  static_cast<unsigned long long>(beats_));
    return text;
  }

  // +schedule_out writes the log, +schedule_same_as fails on any difference
  // from a saved log and +schedule_differs_from fails on none
  void report(Harness& h) const {
    std::printf("%s\n", summary().c_str());
    if (!commands_) h.error("no DFI command was logged");
    std::string out = h.options().get_string("schedule_out", "");
    if (!out.empty()) {
      std::ofstream file(out);
      file << summary() << "\n";
      for (const std::string& line : lines_) file << line << "\n";
      if (!file) h.error("cannot write " + out);
    }
    std::string same = h.options().get_string("schedule_same_as", "");
    if (!same.empty()) {
      std::string where;
      if (!load_and_compare(h, same, where)) return;
      if (!where.empty()) {
        h.error("the schedule differs from that of " + same + " " + where);
      } else {
        std::printf("schedule equal to that of %s\n", same.c_str());
      }
    }
    std::string other = h.options().get_string("schedule_differs_from", "");
    if (!other.empty()) {
      std::string where;
      if (!load_and_compare(h, other, where)) return;
      if (where.empty()) {
        h.error("the schedule equals that of " + other);
      } else {
        std::printf("schedule differs from that of %s %s\n", other.c_str(), where.c_str());
      }
    }
  }

 private:
  void add(int ch, uint64_t cycle, const std::string& text) {
    std::string line = std::to_string(cycle) + " ch" + std::to_string(ch) + " " + text;
    for (char c : line) {
      hash_ ^= static_cast<uint8_t>(c);
      hash_ *= 0x100000001b3ull;
    }
    lines_.push_back(std::move(line));
  }

  // false when the saved log cannot be read; where is left empty when equal
  bool load_and_compare(Harness& h, const std::string& path, std::string& where) const {
    std::ifstream file(path);
    std::string saved_summary;
    if (!file || !std::getline(file, saved_summary)) {
      h.error("no saved schedule in " + path);
      return false;
    }
    std::string saved;
    size_t index = 0;
    while (std::getline(file, saved)) {
      if (index >= lines_.size()) {
        where = "after the last event of this run, which ends before \"" + saved + "\"";
        return true;
      }
      if (saved != lines_[index]) {
        where = "at event " + std::to_string(index) + ": \"" + saved + "\" there, \"" + lines_[index] + "\" here";
        return true;
      }
      ++index;
    }
    if (index < lines_.size()) {
      where = "after event " + std::to_string(index) + ", where the saved log ends and this run goes on with \"" +
              lines_[index] + "\"";
    } else if (saved_summary != summary()) {
      where = "in the summary only, \"" + saved_summary + "\" there";
    }
    return true;
  }

  std::vector<std::string> lines_;
  uint64_t hash_ = 0xcbf29ce484222325ull;
  uint64_t commands_ = 0;
  uint64_t beats_ = 0;
};

// reads of each class that completed, over every channel
std::array<uint64_t, 2> reads_done(TopEnv& env) {
  std::array<uint64_t, 2> reads{};
  for (int ch = 0; ch < kChannels; ++ch) {
    const TxnStats& stats = env.model().stats(ch);
    reads[1] += stats.critical_reads_done;
    reads[0] += stats.reads_done - stats.critical_reads_done;
  }
  return reads;
}

// Write request to response of every write, and the longest. Responses come
// in write request order on each channel.
class WriteLatency : public Observer {
 public:
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (req.write) requests_[ch].push_back(cycle);
  }
  void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override {
    (void)tag;
    if (requests_[ch].empty()) return;
    longest = std::max(longest, cycle - requests_[ch].front());
    ++count;
    requests_[ch].pop_front();
  }
  void on_core_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    if (asserted) {
      for (auto& fifo : requests_) fifo.clear();
    }
  }

  uint64_t longest = 0;
  uint64_t count = 0;

 private:
  std::array<std::deque<uint64_t>, kChannels> requests_;
};

// Critical reads whose bank is open on their row and whose line has not
// started since their request. Such a read is at its bank head or right
// behind a hit of the same row, so the line start decides when it goes.
class HeadWatch : public Observer {
 public:
  HeadWatch() {
    for (auto& banks : open_) banks.fill(-1);
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    (void)cycle;
    if (!req.write && req.critical) critical_[ch][req.tag] = {req.addr, false};
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    (void)cycle;
    if (beat.beat == 1) critical_[ch].erase(beat.tag);
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)cycle;
    (void)slot;
    if (cmd.op == RowOp::ACT) {
      open_[ch][cmd.bank] = static_cast<int>(cmd.row);
    } else if (cmd.op == RowOp::PRE || cmd.op == RowOp::REFPB || cmd.op == RowOp::RFMPB) {
      open_[ch][cmd.bank] = -1;
    } else if (cmd.op == RowOp::PREA || cmd.op == RowOp::REFAB || cmd.op == RowOp::SRE) {
      open_[ch].fill(-1);
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)cycle;
    (void)slot;
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    if (read && event.line_valid) {
      for (auto& [tag, waiting] : critical_[ch]) {
        if (waiting.line == event.line) waiting.started = true;
      }
    }
    if (event.cmd.op == ColOp::RDA || event.cmd.op == ColOp::WRA) open_[ch][event.cmd.bank] = -1;
  }

  void on_core_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    if (!asserted) return;
    for (auto& reads : critical_) reads.clear();
    for (auto& banks : open_) banks.fill(-1);
  }

  int waiting(int ch) const {
    int count = 0;
    for (const auto& [tag, read] : critical_[ch]) {
      count += !read.started && open_[ch][line_bank(read.line)] == static_cast<int>(line_row(read.line));
    }
    return count;
  }

  // channels with a critical read waiting at its open row
  int channels_waiting() const {
    int count = 0;
    for (int ch = 0; ch < kChannels; ++ch) count += waiting(ch) > 0;
    return count;
  }

 private:
  struct Read {
    uint32_t line = 0;
    bool started = false;
  };
  std::array<std::map<unsigned, Read>, kChannels> critical_;
  std::array<std::array<int, kBanks>, kChannels> open_;
};

// Mixed traffic over a few rows of every bank, so that row hits and
// turnarounds are frequent, with a share of the reads critical.
struct PickTraffic {
  std::vector<std::unique_ptr<MixedSource>> sources;
  std::vector<std::unique_ptr<ClassSource>> classes;

  void start(TopEnv& env, uint64_t ops, int read_percent, int critical, int backpressure, uint64_t salt) {
    Harness& h = env.h();
    unsigned rows = static_cast<unsigned>(h.options().get("rows", std::min(16u, env.data_rows())));
    for (int ch = 0; ch < kChannels; ++ch) {
      uint64_t seed = h.options().seed * 104723 + salt * 131 + static_cast<uint64_t>(ch);
      sources.push_back(std::make_unique<MixedSource>(env, seed, ops, rows));
      MixedSource* source = sources.back().get();
      source->read_percent = read_percent;
      source->reuse_percent = 30;
      source->gap_max = 1;
      classes.push_back(std::make_unique<ClassSource>(seed * 7907 + 1));
      ClassSource* draw = classes.back().get();
      draw->critical_percent = critical;
      Upstream& up = h.up(ch);
      up.rdata_ready_percent = 100 - backpressure;
      up.wrsp_ready_percent = 100 - backpressure;
      up.wbeat_gap_percent = 20;
      up.generator = [source, draw](UpOp& op) {
        if (!source->next(op)) return false;
        op.critical = !op.write && draw->next();
        return true;
      };
    }
  }

  bool done() const {
    for (const auto& source : sources) {
      if (!source->done()) return false;
    }
    return true;
  }

  void stop(Harness& h) {
    for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;
  }
};

// waits until enough channels hold a critical read at its open row and a write
int wait_heads(TopEnv& env, const HeadWatch& heads, int channels, uint64_t limit) {
  Harness& h = env.h();
  auto writes_out = [&] {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (!h.up(ch).outstanding_writes()) return false;
    }
    return true;
  };
  h.wait_until([&] { return heads.channels_waiting() >= channels && writes_out(); }, limit,
               "critical reads waiting at their open rows");
  return heads.channels_waiting();
}

void check_violations(Harness& h) {
  std::printf("device and PHY rule violations: %llu\n", static_cast<unsigned long long>(h.violations()));
  if (h.violations()) h.error(std::to_string(h.violations()) + " device or PHY rule violations");
}

}  // namespace

// The particle trace on every channel, each channel starting at its own
// offset in it, with a share of the reads critical (+critical_percent) and
// QOS_CTRL from +prio_en and +run_max. The schedule log is saved or compared
// as the +schedule_* options ask.
LBN_TEST(qos_control_schedule) {
  TopEnv env(h);
  env.bring_up();
  require_refresh(h);
  int percent = critical_percent(h, 0);

  // Every run writes QOS_CTRL once and idles as long, so that the traffic of
  // runs with other settings starts in the same cycle and meets the same refreshes.
  h.cfg().qos_en = static_cast<int>(h.options().get("prio_en", 1));
  h.cfg().qos_run_max = static_cast<int>(h.options().get("run_max", 4));
  uint32_t written = qos_value(h.cfg().qos_en, h.cfg().qos_run_max);
  env.write_reg(LBN_QOS_CTRL, written);
  uint32_t qos = env.read_reg(LBN_QOS_CTRL);
  if (qos != written) h.error("QOS_CTRL reads " + hex(qos) + " after " + hex(written) + " was written");
  h.step(static_cast<uint64_t>(h.options().get("settle", 2000)));
  std::printf("QOS_CTRL %s, %d%% of the reads critical, traffic from cycle %llu\n", hex(qos).c_str(), percent,
              static_cast<unsigned long long>(h.cycle()));

  std::vector<TraceRequest> trace = env.trace(h.options().get_string("trace", "particle"));
  std::array<size_t, kChannels> next{};
  std::vector<std::unique_ptr<ClassSource>> classes;
  for (int ch = 0; ch < kChannels; ++ch) {
    next[ch] = 0;
    classes.push_back(std::make_unique<ClassSource>(h.options().seed * 7907 + static_cast<uint64_t>(ch)));
    ClassSource* draw = classes.back().get();
    draw->critical_percent = percent;
    size_t offset = static_cast<size_t>(ch) * trace.size() / kChannels;
    Upstream& up = h.up(ch);
    up.rdata_ready_percent = 80;
    up.wrsp_ready_percent = 80;
    up.wbeat_gap_percent = 20;
    up.generator = [&env, &trace, &next, draw, offset, ch](UpOp& op) {
      if (next[ch] >= trace.size()) return false;
      TraceRequest request = trace[(offset + next[ch]++) % trace.size()];
      request.critical = !request.write && draw->next();
      op = env.from_trace(request);
      return true;
    };
  }

  ScheduleLog log;
  h.add_observer(&log);
  h.wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (next[ch] < trace.size()) return false;
        }
        return env.quiet();
      },
      static_cast<uint64_t>(h.options().get("limit", 80 * trace.size() + 40000)), "the trace to complete");
  env.finish();
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  std::array<uint64_t, 2> reads = reads_done(env);
  std::printf("qos_control_schedule: %llu critical and %llu ordinary reads completed\n",
              static_cast<unsigned long long>(reads[1]), static_cast<unsigned long long>(reads[0]));
  if (percent > 0 && !reads[1]) h.error("no critical read completed");
  if (percent == 0 && reads[1]) h.error("critical reads completed at a share of 0");
  if (percent < 100 && !reads[0]) h.error("no ordinary read completed");
  check_violations(h);
  log.report(h);
}

// PRIO_EN and RUN_MAX written at random moments under mixed traffic with
// critical reads, RUN_MAX 0, 1 and 15 among the values, each write read back.
// Every request must complete with the model's data and within the wait bound.
LBN_TEST(qos_control_toggle) {
  TopEnv env(h);
  env.bring_up();
  require_refresh(h);
  WriteLatency writes;
  h.add_observer(&writes);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 6000));
  PickTraffic traffic;
  traffic.start(env, ops, 60, critical_percent(h, 50), 20, 1);

  std::mt19937_64 rng(h.options().seed * 2713 + 5);
  const std::array<uint32_t, 6> opening = {qos_value(1, 0), qos_value(0, 15), qos_value(1, 15),
                                           qos_value(1, 1), qos_value(0, 0), qos_value(1, 0)};
  std::array<int, 2> prio_writes{};
  std::array<int, 16> run_writes{};
  int largest_limit = std::max(h.cfg().qos_run_max, 1);
  int written = 0;
  auto write_qos = [&](uint32_t value) {
    env.write_reg(LBN_QOS_CTRL, value);
    ++prio_writes[prio_of(value)];
    ++run_writes[run_max_of(value)];
    largest_limit = std::max(largest_limit, std::max(run_max_of(value), 1));
    ++written;
  };
  auto draw_value = [&] {
    static const int kEdges[] = {0, 1, 15};
    int run_max = rng() % 3 == 0 ? kEdges[rng() % 3] : static_cast<int>(rng() % 16);
    return qos_value(static_cast<int>(rng() % 2), run_max);
  };

  while (!traffic.done()) {
    h.step(rng() % 4 == 0 ? 200 + rng() % 600 : 10 + rng() % 190);
    uint32_t value = static_cast<size_t>(written) < opening.size() ? opening[written] : draw_value();
    write_qos(value);

    // a second write straight after, so that a limit stays in force for a few cycles only
    if (rng() % 5 == 0) {
      value = draw_value();
      write_qos(value);
    }
    uint32_t seen = env.read_reg(LBN_QOS_CTRL);
    if (seen != value) h.error("QOS_CTRL reads " + hex(seen) + " after " + hex(value) + " was written");
  }
  env.write_reg(LBN_QOS_CTRL, LBN_QOS_CTRL_RESET);
  h.wait_until([&] { return env.quiet(); }, static_cast<uint64_t>(h.options().get("limit", 150 * ops + 40000)),
               "the traffic to complete");
  env.finish();
  traffic.stop(h);

  uint64_t w = push_bound(h, largest_limit);

  // A read waits at most 2W for its push, then for one line ahead of it and its own at the head.
  uint64_t read_bound = kIngressCycles + 2 * w + 2 * class_head_time(h, largest_limit) + unloaded_read(h);
  uint64_t write_bound = 2 * w + kHoldToResponse;
  std::array<uint64_t, 2> longest{};
  std::array<uint64_t, 2> late{};
  std::array<uint64_t, 2> count{};
  for (int ch = 0; ch < kChannels; ++ch) {
    for (int cls = 0; cls < 2; ++cls) {
      for (uint32_t latency : h.up(ch).stats().class_latency[cls]) {
        ++count[cls];
        longest[cls] = std::max<uint64_t>(longest[cls], latency);
        late[cls] += latency > read_bound;
      }
    }
  }
  uint64_t checked = 0;
  for (int ch = 0; ch < kChannels; ++ch) checked += env.model().stats(ch).bytes_checked;
  std::printf("qos_control_toggle: head time %llu at run limit %d, W %llu, read bound %llu, write bound %llu\n",
              static_cast<unsigned long long>(class_head_time(h, largest_limit)), largest_limit,
              static_cast<unsigned long long>(w), static_cast<unsigned long long>(read_bound),
              static_cast<unsigned long long>(write_bound));
  if (late[0] || late[1]) {
    h.error(std::to_string(late[1]) + " critical and " + std::to_string(late[0]) + " ordinary reads above " +
            std::to_string(read_bound) + " cycles");
  }
  if (writes.longest > write_bound) {
    h.error("a write response took " + std::to_string(writes.longest) + " cycles, bound " +
            std::to_string(write_bound));
  }
  if (!count[0] || !count[1] || !writes.count || !checked) {
    h.error("a class of reads, the writes or the data went unchecked");
  }
  int run_values = 0;
  for (int n : run_writes) run_values += n > 0;
  if (written < 32 || !prio_writes[0] || !prio_writes[1] || !run_writes[0] || !run_writes[1] || !run_writes[15]) {
    h.error("too few QOS_CTRL values were written under traffic");
  }
  check_violations(h);
  std::printf("RESULT qos_control_toggle %d QOS_CTRL writes (PRIO_EN 0 %d, 1 %d, %d RUN_MAX values), %llu critical "
              "reads longest %llu cycles, %llu ordinary longest %llu, %llu writes longest response %llu, %llu bytes "
              "checked\n",
              written, prio_writes[0], prio_writes[1], run_values, static_cast<unsigned long long>(count[1]),
              static_cast<unsigned long long>(longest[1]), static_cast<unsigned long long>(count[0]),
              static_cast<unsigned long long>(longest[0]), static_cast<unsigned long long>(writes.count),
              static_cast<unsigned long long>(writes.longest), static_cast<unsigned long long>(checked));
}

// A core reset alone, several times, in write-heavy traffic while critical
// reads wait at their open rows, with QOS_CTRL away from its reset value. An
// APB read starts in the first cycle after the reset and requests are offered
// from the first cycle the port opens. The traffic must then complete.
LBN_TEST(qos_control_core_reset) {
  TopEnv env(h);
  env.bring_up();
  require_refresh(h);
  HeadWatch heads;
  h.add_observer(&heads);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2500));
  int resets = static_cast<int>(h.options().get("resets", 3));
  int wanted = static_cast<int>(h.options().get("head_channels", 4));
  PickTraffic traffic;
  traffic.start(env, ops, 35, critical_percent(h, 80), 30, 2);
  std::mt19937_64 rng(h.options().seed * 4243 + 7);

  class OpenWatch : public Observer {
   public:
    void on_init_busy(int ch, uint64_t cycle, bool busy) override {
      if (!busy) opened[ch] = cycle;
    }
    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
      (void)req;
      if (opened[ch] && !first[ch]) first[ch] = cycle;
    }
    std::array<uint64_t, kChannels> opened{};
    std::array<uint64_t, kChannels> first{};
  } open;
  h.add_observer(&open);

  const std::array<uint32_t, 4> before = {qos_value(1, 15), qos_value(1, 0), qos_value(0, 1), qos_value(1, 1)};
  int heads_at_resets = 0;
  uint64_t slowest_first = 0;
  for (int round = 0; round < resets; ++round) {
    uint32_t written = before[round % before.size()];
    env.write_reg(LBN_QOS_CTRL, written);
    h.step(500 + rng() % 1000);
    int waiting = wait_heads(env, heads, wanted, 30000);
    heads_at_resets += waiting;

    auto check_closed = [&](int ch) {
      if (h.io().req_ready(ch) || h.io().wdata_ready(ch) || h.io().rdata_valid(ch) || h.io().wrsp_valid(ch)) {
        h.error("ch" + std::to_string(ch) + ": upstream port open in reset or while up_init_busy is high");
      }
    };
    h.set_core_reset(true);
    uint64_t hold = 3 + rng() % 20;
    for (uint64_t i = 0; i < hold; ++i) {
      h.step();
      for (int ch = 0; ch < kChannels; ++ch) check_closed(ch);
    }
    open.opened.fill(0);
    open.first.fill(0);
    h.set_core_reset(false);
    auto first = h.apb().read(LBN_QOS_CTRL);
    auto fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());

    uint64_t start = h.cycle();
    bool busy = true;
    while (busy) {
      h.step();
      busy = false;
      for (int ch = 0; ch < kChannels; ++ch) {
        if (!h.io().init_busy(ch)) continue;
        busy = true;
        check_closed(ch);
      }
      if (fill->done && (fill->slverr || fill->abandoned)) fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
      if (h.cycle() - start > 200000) {
        h.error("initialization after the core reset did not end");
        break;
      }
    }
    if (!fill->done || fill->slverr) h.error("FILL_ROWS could not be written after the core reset");
    if (first->done && !first->slverr && !first->abandoned && first->rdata != LBN_QOS_CTRL_RESET) {
      h.error("QOS_CTRL read in the first cycle after the core reset returned " + hex(first->rdata));
    }
    uint32_t after = env.read_reg(LBN_QOS_CTRL);
    if (after != LBN_QOS_CTRL_RESET) {
      h.error("QOS_CTRL reads " + hex(after) + " after the core reset, reset value " + hex(LBN_QOS_CTRL_RESET));
    }
    h.cfg().qos_en = prio_of(LBN_QOS_CTRL_RESET);
    h.cfg().qos_run_max = run_max_of(LBN_QOS_CTRL_RESET);

    h.wait_until(
        [&] {
          for (int ch = 0; ch < kChannels; ++ch) {
            if (!open.first[ch]) return false;
          }
          return true;
        },
        20000, "a request on every channel after the core reset");
    uint64_t slowest = 0;
    for (int ch = 0; ch < kChannels; ++ch) slowest = std::max(slowest, open.first[ch] - open.opened[ch]);
    slowest_first = std::max(slowest_first, slowest);
    std::printf("round %d: QOS_CTRL %s, %d channels with a critical read at its open row, first read %s, "
                "first request at most %llu cycles after up_init_busy fell\n",
                round, hex(written).c_str(), waiting,
                first->done && !first->slverr ? hex(first->rdata).c_str() : "answered with PSLVERR",
                static_cast<unsigned long long>(slowest));
  }
  h.wait_until([&] { return traffic.done() && env.quiet(); },
               static_cast<uint64_t>(h.options().get("limit", 150 * ops + 40000)), "the traffic to complete");
  env.finish();
  traffic.stop(h);

  uint64_t abandoned = 0;
  for (int ch = 0; ch < kChannels; ++ch) abandoned += env.model().stats(ch).abandoned;
  std::array<uint64_t, 2> reads = reads_done(env);
  if (!abandoned) h.error("no core reset fell on outstanding requests");
  if (!reads[1]) h.error("no critical read completed");
  check_violations(h);
  std::printf("RESULT qos_control_core_reset %d resets, %d channels with a critical read at its open row at them, "
              "%llu requests abandoned, %llu critical and %llu ordinary reads completed, first request at most %llu "
              "cycles after initialization\n",
              resets, heads_at_resets, static_cast<unsigned long long>(abandoned),
              static_cast<unsigned long long>(reads[1]), static_cast<unsigned long long>(reads[0]),
              static_cast<unsigned long long>(slowest_first));
}

// An APB reset alone, several times, during a QOS_CTRL write in write-heavy
// traffic while critical reads wait at their open rows. A QOS_CTRL read and a
// write follow in the first pclk cycle after the reset. The channels must not
// notice the reset, so nothing is abandoned and up_init_busy stays low.
LBN_TEST(qos_control_apb_reset) {
  TopEnv env(h);
  env.bring_up();
  require_refresh(h);
  HeadWatch heads;
  h.add_observer(&heads);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2500));
  int resets = static_cast<int>(h.options().get("resets", 4));
  int wanted = static_cast<int>(h.options().get("head_channels", 4));
  PickTraffic traffic;
  traffic.start(env, ops, 35, critical_percent(h, 80), 30, 3);
  std::mt19937_64 rng(h.options().seed * 7013 + 3);

  class BusyWatch : public Observer {
   public:
    void on_init_busy(int ch, uint64_t cycle, bool busy) override {
      (void)ch;
      (void)cycle;
      rises += busy;
    }
    int rises = 0;
  } busy;
  h.add_observer(&busy);

  const std::array<uint32_t, 4> settled_values = {qos_value(1, 15), qos_value(0, 0), qos_value(1, 0), qos_value(1, 1)};
  const std::array<uint32_t, 4> flight_values = {qos_value(1, 0), qos_value(1, 15), qos_value(0, 4), qos_value(1, 15)};
  int heads_at_resets = 0;
  for (int round = 0; round < resets; ++round) {
    uint32_t settled = settled_values[round % settled_values.size()];
    uint32_t in_flight = flight_values[round % flight_values.size()];
    env.write_reg(LBN_QOS_CTRL, settled);
    h.step(400 + rng() % 800);
    int waiting = wait_heads(env, heads, wanted, 30000);
    heads_at_resets += waiting;

    auto abandoned = h.apb().write(LBN_QOS_CTRL, in_flight);
    h.wait_pclk(1 + rng() % 3);
    h.set_apb_reset(true);
    h.wait_pclk(2 + rng() % 4);
    h.set_apb_reset(false);
    uint32_t next = qos_value(round % 2, static_cast<int>(rng() % 16));
    auto first = h.apb().read(LBN_QOS_CTRL);
    auto second = h.apb().write(LBN_QOS_CTRL, next);
    h.wait_until([&] { return second->done; }, 20000, "APB transfers after the APB reset");
    (void)abandoned;
    if (first->slverr || second->slverr) h.error("an APB transfer after an APB reset alone answered PSLVERR");
    if (first->rdata != settled && first->rdata != in_flight) {
      h.error("QOS_CTRL reads " + hex(first->rdata) + " after the APB reset, expected " + hex(settled) + " or " +
              hex(in_flight));
    }
    uint32_t now = env.read_reg(LBN_QOS_CTRL);
    if (now != next) h.error("QOS_CTRL reads " + hex(now) + " after " + hex(next) + " was written");
    std::printf("round %d: %d channels with a critical read at its open row, QOS_CTRL %s settled, %s in flight, "
                "first read %s, then %s written\n",
                round, waiting, hex(settled).c_str(), hex(in_flight).c_str(), hex(first->rdata).c_str(),
                hex(next).c_str());
  }
  env.write_reg(LBN_QOS_CTRL, LBN_QOS_CTRL_RESET);
  h.wait_until([&] { return traffic.done() && env.quiet(); },
               static_cast<uint64_t>(h.options().get("limit", 150 * ops + 40000)), "the traffic to complete");
  env.finish();
  traffic.stop(h);

  uint64_t abandoned = 0;
  for (int ch = 0; ch < kChannels; ++ch) abandoned += env.model().stats(ch).abandoned;
  std::array<uint64_t, 2> reads = reads_done(env);
  if (abandoned) h.error(std::to_string(abandoned) + " requests abandoned by an APB reset alone");
  if (busy.rises) h.error("up_init_busy rose after an APB reset alone");
  if (!reads[1]) h.error("no critical read completed");
  check_violations(h);
  std::printf("RESULT qos_control_apb_reset %d resets, %d channels with a critical read at its open row at them, "
              "%llu critical and %llu ordinary reads completed\n",
              resets, heads_at_resets, static_cast<unsigned long long>(reads[1]),
              static_cast<unsigned long long>(reads[0]));
}
