#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// ACTs and RFMpbs of one channel, in DFI order per bank
class BankRowLog : public Observer {
 public:
  struct Event {
    uint64_t cycle = 0;
    RowOp op = RowOp::NOP;
    unsigned row = 0;
  };

  explicit BankRowLog(int ch) : ch_(ch) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (ch != ch_) return;
    if (cmd.op == RowOp::ACT || cmd.op == RowOp::RFMPB) {
      events[cmd.bank].push_back({cycle, cmd.op, cmd.row});
    } else if (cmd.op == RowOp::REFPB) {
      events[cmd.bank].push_back({cycle, cmd.op, 0});
    } else if (cmd.op == RowOp::REFAB) {
      for (auto& bank : events) bank.push_back({cycle, cmd.op, 0});
    }
  }

  std::array<std::vector<Event>, kBanks> events;

 private:
  int ch_;
};

unsigned other_row(unsigned row, unsigned rows, unsigned step) { return (row + step) % rows; }

}  // namespace

// DR10 in the build without the guard. A bank at one activation below the
// RFM threshold gets a row miss at its head and a second row miss queued
// behind it; the second ACT must wait for the RFMpb. The threshold and the
// decrement are lowered through RFM_CTRL so that a bank reaches the
// threshold after a few misses.
LBN_TEST(dr10_rfm_no_guard) {
  TopEnv env(h);
  if (h.build().guard || !h.build().rfm) {
    h.error("dr10_rfm_no_guard needs the build with RFM and without the guard");
    return;
  }
  const int ch = 0;
  BankRowLog log(ch);
  h.add_observer(&log);
  env.bring_up();

  int threshold = static_cast<int>(h.options().get("threshold", 6));
  int decrement = static_cast<int>(h.options().get("decrement", 4));
  h.cfg().rfm_threshold = threshold;
  h.cfg().rfm_ref_decrement = decrement;
  env.write_ctrl();
  for (int c = 0; c < kChannels; ++c) h.device(c).set_rfm_threshold_check(true);

  DeviceModel& device = h.device(ch);
  unsigned rows = std::min(64u, env.data_rows());
  int rounds = static_cast<int>(h.options().get("rounds", 3));
  int cases = 0;
  int rfm_between = 0;

  for (int round = 0; round < rounds; ++round) {
    for (unsigned bank = 0; bank < kBanks; ++bank) {
      // single misses until the count is one below the threshold
      unsigned row = (7 * bank + 3 * static_cast<unsigned>(round)) % rows;
      int attempts = 0;
      while (device.controller_rfm_count(bank) != threshold - 1) {
        if (++attempts > 40 * threshold + 200) {
          h.error("bank " + std::to_string(bank) + " never reached an activation count of " +
                  std::to_string(threshold - 1));
          throw TestFailure(h.failure());
        }
        row = other_row(row, rows, 5);
        env.push(ch, env.make_read(make_line(row, bank, attempts % 4)));
        env.wait_quiet(5000, "single miss to complete");
      }

      // head miss, then a second miss queued behind it
      unsigned head_row = other_row(row, rows, 11);
      unsigned next_row = other_row(row, rows, 23);
      size_t seen = log.events[bank].size();
      uint32_t head_line = make_line(head_row, bank, static_cast<unsigned>(round) % 4);
      uint32_t next_line = make_line(next_row, bank, static_cast<unsigned>(round + 1) % 4);
      int variant = (round + static_cast<int>(bank)) % 3;
      env.push(ch, env.make_read(head_line));
      if (variant == 1) env.push(ch, env.make_read(make_line(head_row, bank, (line_col(head_line) + 2) % 4)));
      if (variant == 2) {
        env.push(ch, env.make_write(next_line));
      } else {
        env.push(ch, env.make_read(next_line));
      }
      // a write is answered before it reaches the device, so wait for its ACT
      h.wait_until(
          [&] {
            const std::vector<BankRowLog::Event>& events = log.events[bank];
            for (size_t i = seen; i < events.size(); ++i) {
              if (events[i].op == RowOp::ACT && events[i].row == next_row) return true;
            }
            return false;
          },
          5000, "second miss to activate");
      env.wait_quiet(5000, "miss pair to complete");
      ++cases;

      // A refresh can take the count below the threshold before the RFMpb, so
      // either one must come between the two ACTs.
      const std::vector<BankRowLog::Event>& events = log.events[bank];
      int head_act = -1;
      int next_act = -1;
      int rfm = -1;
      for (size_t i = seen; i < events.size(); ++i) {
        const BankRowLog::Event& e = events[i];
        if (e.op == RowOp::ACT && e.row == head_row && head_act < 0) head_act = static_cast<int>(i);
        if (e.op == RowOp::ACT && e.row == next_row && next_act < 0) next_act = static_cast<int>(i);
        if (e.op != RowOp::ACT && head_act >= 0 && next_act < 0 && rfm < 0) {
          rfm = static_cast<int>(i);
          if (e.op == RowOp::RFMPB) ++rfm_between;
        }
      }
      if (head_act < 0 || next_act < 0 || next_act < head_act) {
        h.error("bank " + std::to_string(bank) + ": the two misses did not activate in request order");
      } else if (rfm < 0) {
        h.error("bank " + std::to_string(bank) + ": the second miss activated with no RFMpb or refresh after the first");
      }
      if (h.failed()) throw TestFailure(h.failure());
    }
  }

  // random misses to few rows on every channel, with the threshold checked
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1500));
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int c = 0; c < kChannels; ++c) {
    sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 977 + c, ops, std::min(8u, rows)));
    MixedSource* source = sources.back().get();
    source->reuse_percent = 10;
    source->gap_max = 0;
    h.up(c).generator = [source](UpOp& op) { return source->next(op); };
  }
  h.wait_until(
      [&] {
        for (auto& source : sources) {
          if (!source->done()) return false;
        }
        return env.quiet();
      },
      static_cast<uint64_t>(h.options().get("limit", 200 * ops + 20000)), "random misses to complete");
  env.finish();

  uint64_t rfms = 0;
  int highest = 0;
  for (int c = 0; c < kChannels; ++c) {
    rfms += h.device(c).stats().rfm;
    highest = std::max(highest, h.device(c).stats().max_rfm_count);
  }
  std::printf("dr10_rfm_no_guard: threshold %d, decrement %d, %d miss pairs at the threshold, %d with the RFMpb "
              "between, %llu RFMpb in all, highest device count %d\n",
              threshold, decrement, cases, rfm_between, static_cast<unsigned long long>(rfms), highest);
  if (!rfms) h.error("no RFMpb was issued");
}

namespace {

// Requests that keep every bank busy with row hits, and a share of misses,
// so that busy banks postpone their refreshes.
class HotRowSource {
 public:
  HotRowSource(TopEnv& env, uint64_t seed, unsigned rows) : env_(env), rng_(seed), rows_(std::max(2u, rows)) {}

  bool running = true;
  int read_percent = 70;
  int miss_percent = 6;

  bool next(UpOp& op) {
    if (!running) return false;
    unsigned bank = static_cast<unsigned>(rng_() % kBanks);
    if (static_cast<int>(rng_() % 100) < miss_percent) row_[bank] = static_cast<unsigned>(rng_() % rows_);
    uint32_t line = make_line(row_[bank], bank, static_cast<unsigned>(rng_() % 4));
    if (static_cast<int>(rng_() % 100) < read_percent) {
      op = env_.make_read(line);
    } else {
      uint64_t mask = rng_() % 4 ? ~0ull : rng_();
      op = env_.make_write(line, mask, ~0ull);
    }
    return true;
  }

 private:
  TopEnv& env_;
  std::mt19937_64 rng_;
  unsigned rows_;
  std::array<unsigned, kBanks> row_{};
};

}  // namespace

// DR9. Saturating traffic at TEMP_RATE_4X, then a training window on every
// channel whose acknowledge stays high for the longest time the PHY may hold
// it, (POSTPONE_MAX - 2) x 8 x tREFIpb at 4X, with traffic offered through
// the window and after it. The device model checks every refresh deadline.
LBN_TEST(dr9_train_max) {
  TopEnv env(h);
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_4X);
  env.bring_up();
  if (h.options().get("all_bank", 0)) {
    h.cfg().ref_pb_en = 0;
    env.write_ctrl();
  }

  // the longest window in controller cycles, which covers all-bank mode too
  const CtrlCfg& cfg = h.cfg();
  const Timing& timing = h.timing();
  int per_bank = (cfg.ref_postpone_max - 2) * 8 * (timing.t_refi_pb / 4);
  int window = static_cast<int>(h.options().get("window", per_bank / 2));
  int windows = static_cast<int>(h.options().get("windows", 2));
  uint64_t saturate = static_cast<uint64_t>(h.options().get("saturate", 6000));

  unsigned rows = std::min(64u, env.data_rows());
  std::vector<std::unique_ptr<HotRowSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<HotRowSource>(env, h.options().seed * 313 + ch, rows));
    HotRowSource* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }

  for (int round = 0; round < windows; ++round) {
    h.step(saturate);

    // the PHY's own count leaves the acknowledge high for two cycles more
    for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).request_training(window - 2);
    h.wait_until(
        [&] { return h.training_idle(); },
        static_cast<uint64_t>(window) + 20000, "training windows to close");
  }
  h.step(saturate);
  for (auto& source : sources) source->running = false;
  env.finish(400000);

  uint64_t worst_quiesce = 0;
  int checked = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    for (const TrainingResult& result : h.phy(ch).training_results()) {
      uint64_t high = result.ack_drop_cycle - result.ack_cycle;
      worst_quiesce = std::max(worst_quiesce, result.ack_cycle - result.request_cycle);
      if (high != static_cast<uint64_t>(window)) {
        h.error("ch" + std::to_string(ch) + ": acknowledge high for " + std::to_string(high) + " cycles, the test needs " +
                std::to_string(window));
      }
      ++checked;
    }
  }
  if (checked != windows * kChannels) h.error("only " + std::to_string(checked) + " training windows completed");

  int debt = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    debt = std::max(debt, h.device(ch).stats().max_refresh_debt);
    reads += h.up(ch).stats().read_done;
    writes += h.up(ch).stats().write_done;
  }
  std::printf("dr9_train_max: %s refresh at 4X, %d windows of %d cycles, longest request to acknowledge %llu cycles, "
              "%llu reads and %llu writes, highest refresh debt %d\n",
              cfg.ref_pb_en ? "per-bank" : "all-bank", checked, window,
              static_cast<unsigned long long>(worst_quiesce), static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(writes), debt);
  if (h.failed()) throw TestFailure(h.failure());
}
