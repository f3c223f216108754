#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "freq_env.h"
#include "freq_traffic.h"
#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// SRE commands of every channel
class EntryLog : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::SRE) sre[ch].push_back(cycle);
    if (cmd.op == RowOp::SRX) srx[ch].push_back(cycle);
  }
  uint64_t first_after(const std::vector<uint64_t>& list, uint64_t cycle) const {
    auto it = std::upper_bound(list.begin(), list.end(), cycle);
    return it == list.end() ? 0 : *it;
  }
  std::array<std::vector<uint64_t>, kChannels> sre;
  std::array<std::vector<uint64_t>, kChannels> srx;
};

// TSET_CTRL writes with APPLY, each queued once the one before has ended,
// while an apply runs. The load step lasts a cycle or two, so one write is
// aimed at it: the stream pauses in the DFI handshake and the write goes
// out one measured write time ahead of the load expected from the PHY's
// accept delay, moved by shift cycles. Writes stop at the fall of the
// acknowledges, so that none can reach the group after BUSY has fallen.
class SecondApplies : public Observer {
 public:
  explicit SecondApplies(Harness& h) : h_(h) {}
  void start(unsigned select, int accept_delay, int shift) {
    select_ = select;
    accept_delay_ = accept_delay;
    shift_ = shift;
    running_ = true;
    aimed_ = false;
    refreshed_ = false;
  }
  void stop() { running_ = false; }

  // A write lands some cycles after it is issued, so the writes stop at the
  // REFab after SRX. The acknowledges fall no earlier than tRFCab later, and a
  // write still in flight then cannot land after BUSY has fallen.
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)ch;
    (void)cycle;
    (void)slot;
    if (cmd.op == RowOp::REFAB && h_.tracker().running() && h_.tracker().steps().req_fall) refreshed_ = true;
  }

  void on_cycle_end(uint64_t cycle) override {
    if (last_ && last_->done && !counted_) {
      counted_ = true;
      latency_ = cycle - issued_;
      if (!last_->abandoned) {
        ++writes;
        accepted += !last_->slverr;
        ++by_step[static_cast<int>(h_.tracker().step())];
      }
    }
    if (!running_ || (last_ && !last_->done)) return;
    const SwitchTracker& tracker = h_.tracker();
    const ApplySteps& steps = tracker.steps();
    if (!tracker.running() || steps.acks_low || refreshed_) return;
    if (!aimed_ && steps.init_start_rise && !steps.load) {
      int64_t target = static_cast<int64_t>(steps.init_start_rise) + accept_delay_ + 2 + shift_;
      if (static_cast<int64_t>(cycle + latency_) < target) return;
      aimed_ = true;
    }
    last_ = h_.apb().write(LBN_TSET_CTRL, (select_ << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK);
    issued_ = cycle;
    counted_ = false;
  }

  uint64_t writes = 0;
  uint64_t accepted = 0;
  std::array<uint64_t, kSwitchSteps + 1> by_step{};

 private:
  Harness& h_;
  bool running_ = false;
  bool aimed_ = false;
  bool refreshed_ = false;
  bool counted_ = true;
  unsigned select_ = 0;
  int accept_delay_ = 0;
  int shift_ = 0;
  uint64_t issued_ = 0;
  uint64_t latency_ = 0;
  std::shared_ptr<ApbOp> last_;
};

// pwr_state, pwr_ack and irq in every cycle of an apply, against the
// values of the cycle in which grp_chn_tset_req rose
class HoldWatch : public Observer {
 public:
  explicit HoldWatch(Harness& h) : h_(h) {}
  void arm() {
    waiting_ = true;
    checking_ = false;
    changes.clear();
    irq_cycles.clear();
  }
  void disarm() {
    waiting_ = false;
    checking_ = false;
  }
  void on_cycle_end(uint64_t cycle) override {
    if (waiting_ && h_.tracker().running()) {
      waiting_ = false;
      checking_ = true;
      state = h_.io().pwr_state();
      ack = h_.io().pwr_ack();
    }
    if (!checking_) return;
    if (h_.io().pwr_state() != state || h_.io().pwr_ack() != ack) changes.push_back(cycle);
    if (h_.io().irq()) irq_cycles.push_back(cycle);
  }
  PwrState state = PWR_ACTIVE;
  bool ack = true;
  std::vector<uint64_t> changes;
  std::vector<uint64_t> irq_cycles;

 private:
  Harness& h_;
  bool waiting_ = false;
  bool checking_ = false;
};

// a batch of reads and writes on every channel
void push_batch(TopEnv& env, std::mt19937_64& rng, int count) {
  unsigned rows = std::min(16u, env.data_rows());
  for (int ch = 0; ch < kChannels; ++ch) {
    for (int i = 0; i < count; ++i) {
      uint32_t line = make_line(static_cast<unsigned>(rng() % rows), static_cast<unsigned>(rng() % kBanks),
                                static_cast<unsigned>(rng() % 4));
      env.push(ch, rng() % 3 ? env.make_read(line) : env.make_write(line));
    }
  }
}

}  // namespace

// A second APPLY at every step of a switch: a stream of TSET_CTRL writes
// from the APPLY on, each answered PSLVERR with no effect, and the switch
// ends as it would alone. The test runs with a fast pclk so that the writes
// come every few cycles, and each switch aims one write at the load a cycle
// further on.
LBN_TEST(freq_switch_second_apply) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 4000));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 2);
  SecondApplies second(h);
  h.add_observer(&second);
  int switches = static_cast<int>(h.options().get("switches", 5));
  for (int k = 0; k < switches; ++k) {
    unsigned code = bench.active_code() == kCodeA ? kCodeB : kCodeA;
    std::string what = "switch " + std::to_string(k) + " to code " + std::to_string(code) + " under second applies";
    SwitchKnobs knobs;
    knobs.lock_cycles = 80;
    knobs.ack_delay = 40;
    knobs.release_delay = 60;
    bench.set_knobs(knobs);
    h.step(600);
    traffic.require(what);
    uint64_t writes = second.writes;
    second.start(bench.active() ^ 1u, knobs.accept_delay, k - switches / 2);
    ApplyRecord record = bench.switch_to(code);
    second.stop();
    h.wait_until([&] { return !h.apb().busy(); }, 20000, "the second applies to end");
    std::printf("%s: %llu second applies\n", what.c_str(), static_cast<unsigned long long>(second.writes - writes));
    if (second.writes == writes) h.error(what + ": no second APPLY was made");
    bench.check_switch(record, code, nullptr, false, what);
  }
  std::printf("freq_switch_second_apply: %llu second applies, %llu accepted, by step:",
              static_cast<unsigned long long>(second.writes), static_cast<unsigned long long>(second.accepted));
  for (int step = 1; step <= kSwitchSteps; ++step) {
    std::printf(" %s %llu", switch_step_name(static_cast<SwitchStep>(step)),
                static_cast<unsigned long long>(second.by_step[step]));
  }
  std::printf("\n");
  if (second.accepted) h.error("a second APPLY was accepted while an apply ran");
  traffic.finish(300 * ops + 100000);
  env.finish();
}

// A training request (+event=train) or a self-refresh request on the
// power-state port (+event=pwr) at each step of a switch. Training waits
// until the channel's acknowledge of the switch has fallen. pwr_state and
// pwr_ack hold while the switch runs, and the request is served after it.
// +event=pwr also takes a switch that finds every channel in self-refresh.
LBN_TEST(freq_switch_events) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  EntryLog entries;
  HoldWatch hold(h);
  h.add_observer(&entries);
  h.add_observer(&hold);
  ReadStartLog reads(h);
  h.add_observer(&reads);
  const bool training = h.options().get_string("event", "train") == "train";
  const int window = static_cast<int>(h.options().get("window", 120));
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 6000));
  std::mt19937_64 rng(h.options().seed * 3571 + 2);

  // Training runs under traffic that never stops. Self-refresh is entered
  // only by idle channels, so the requests ahead of each switch are a batch
  // that ends before the channels are asked to sleep.
  std::unique_ptr<SwitchTraffic> traffic;
  if (training) traffic = std::make_unique<SwitchTraffic>(env, h.options().seed, ops, std::min(32u, env.data_rows()), 2);
  const std::vector<Step> steps =
      step_list(h, {Step::kQuiesce, Step::kSrAck, Step::kDfi, Step::kLoad, Step::kClkWait, Step::kLock,
                    Step::kRelease});
  if (!training) env.write_reg(LBN_IRQ_ENABLE, 0x0000FF0Cu | LBN_IRQ_PSTATE_DONE_MASK);
  int round = 0;
  uint64_t load_lead = 0;

  for (Step step : steps) {
    std::string what = std::string(training ? "training" : "self-refresh request") + " at step " + step_name(step);
    if (traffic) traffic->require(what);
    int ch = round++ % kChannels;
    unsigned code = bench.active_code() == kCodeA ? kCodeB : kCodeA;
    bench.set_knobs(knobs_for(step));
    h.step(800);
    if (!training) push_batch(env, rng, 24);

    hold.arm();
    uint64_t apply = h.cycle();
    bench.start(set_for_code(bench.reset_set(), code), code);
    // The load step lasts one cycle, and an event made once the load has been
    // seen falls into the clock step. The event is therefore made in the load
    // cycle itself, as many cycles after every PHY accepted as the load came
    // in the switch before.
    bool aimed = step == Step::kLoad && load_lead;
    if (aimed) {
      bench.wait_step(Step::kAccepted, 40000);
      h.step(load_lead - 1);
    } else {
      bench.wait_step(step, 40000);
      h.step(into_step(step));
    }
    uint64_t event = h.cycle();
    size_t results = h.phy(ch).training_results().size();
    if (training) {
      h.phy(ch).request_training(window);
    } else {
      h.io().set_pwr_req(PWR_SELF_REF);
    }
    ApplyRecord record = bench.finish();
    hold.disarm();
    bench.check_switch(record, code, nullptr, false, what);
    if (aimed && record.steps.load != event) {
      h.error(what + ": the event was made in cycle " + std::to_string(event) + ", the load came in cycle " +
              std::to_string(record.steps.load));
    }
    if (step == Step::kLoad && !aimed) h.error(what + ": no switch before it to time the load from");
    if (record.steps.load && record.steps.all_accepted) load_lead = record.steps.load - record.steps.all_accepted;
    uint64_t end = FreqBench::channel_end(record, ch);
    uint64_t sre = entries.first_after(entries.sre[ch], apply);

    if (training) {
      h.wait_until([&] { return h.phy(ch).training_results().size() > results && !h.phy(ch).training_busy(); },
                   40000, "the training window");
      const TrainingResult& result = h.phy(ch).training_results().back();
      std::printf("%s on ch%d: requested %llu, acknowledged %llu, channel in self-refresh from %llu, acknowledge "
                  "of the switch up to %llu\n",
                  what.c_str(), ch, static_cast<unsigned long long>(result.request_cycle),
                  static_cast<unsigned long long>(result.ack_cycle), static_cast<unsigned long long>(sre),
                  static_cast<unsigned long long>(end));
      if (sre && result.ack_cycle >= sre && result.ack_cycle <= end) {
        h.error(what + ": training acknowledged while the channel acknowledged the switch");
      }
      if (sre && event > sre && result.ack_cycle <= end) {
        h.error(what + ": a request made in the switch was served before the channel's acknowledge fell");
      }
      h.step(1500);
      reads.check_alone(ch, result.ack_drop_cycle, what + " window", true);
    } else {
      uint64_t held_to = record.steps.acks_low;
      for (uint64_t cycle : hold.changes) {
        if (cycle < held_to) {
          h.error(what + ": pwr_state or pwr_ack changed in cycle " + std::to_string(cycle) + " while the switch ran");
          break;
        }
      }
      for (uint64_t cycle : hold.irq_cycles) {
        if (cycle < held_to) {
          h.error(what + ": PSTATE_DONE raised irq in cycle " + std::to_string(cycle) + " while the switch ran");
          break;
        }
      }
      h.wait_until([&] { return h.io().pwr_state() == PWR_SELF_REF && h.io().pwr_ack(); }, 20000,
                   "self-refresh after the switch");
      for (int c = 0; c < kChannels; ++c) {
        uint64_t exit = entries.first_after(entries.srx[c], record.steps.req_fall);
        uint64_t entry = exit ? entries.first_after(entries.sre[c], exit) : 0;
        if (!exit || !entry) h.error(what + ": ch" + std::to_string(c) + " did not leave the switch and enter again");
      }
      if (!(bench.irq_status() & LBN_IRQ_PSTATE_DONE_MASK)) h.error(what + ": PSTATE_DONE not set after the switch");
      env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_PSTATE_DONE_MASK);
      h.io().set_pwr_req(PWR_ACTIVE);
      h.wait_until([&] { return h.io().pwr_state() == PWR_ACTIVE && h.io().pwr_ack(); }, 20000,
                   "active after self-refresh");
      env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_PSTATE_DONE_MASK);
      h.step(800);
    }
  }

  // a switch that finds every channel in self-refresh leaves it, switches,
  // and returns to it, with pwr_state and pwr_ack held throughout
  if (!training) {
    h.io().set_pwr_req(PWR_SELF_REF);
    h.wait_until([&] { return h.io().pwr_state() == PWR_SELF_REF && h.io().pwr_ack(); }, 20000, "self-refresh");
    env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_PSTATE_DONE_MASK);
    unsigned code = bench.active_code() == kCodeA ? kCodeB : kCodeA;
    bench.set_knobs(SwitchKnobs{});
    hold.arm();
    ApplyRecord record = bench.switch_to(code);
    hold.disarm();
    bench.check_switch(record, code, nullptr, false, "switch in self-refresh");
    for (uint64_t cycle : hold.changes) {
      if (cycle < record.steps.acks_low) {
        h.error("switch in self-refresh: pwr_state or pwr_ack changed while the switch ran");
        break;
      }
    }
    h.wait_until(
        [&] {
          for (int c = 0; c < kChannels; ++c) {
            if (!h.device(c).self_refresh()) return false;
          }
          return h.io().pwr_state() == PWR_SELF_REF && h.io().pwr_ack();
        },
        20000, "every channel back in self-refresh after the switch");
    h.io().set_pwr_req(PWR_ACTIVE);
    h.wait_until([&] { return h.io().pwr_state() == PWR_ACTIVE && h.io().pwr_ack(); }, 20000, "active");
  }
  if (traffic) {
    traffic->finish(300 * ops + 100000);
  } else {
    run_mixed_traffic(env, 200, std::min(16u, env.data_rows()), 55, h.options().seed, "traffic after the switches");
  }
  env.finish();
}

// An APPLY while the group runs its clock handshake after reset, and one
// while every channel initializes after a core reset. Each switch waits,
// initialization runs at set A's clock, and the switch runs once it ends.
LBN_TEST(freq_switch_during_init) {
  TopEnv env(h);
  FreqBench bench(env);
  InitClockWatch init(h);
  h.add_observer(&init);
  SwitchKnobs slow;
  slow.ack_delay = static_cast<uint64_t>(h.options().get("ack_delay", 1500));
  bench.set_knobs(slow);

  // during the clock handshake of the power-up
  h.start_init();
  bench.start(set_b(bench.reset_set()), kCodeB);
  uint32_t status = bench.status();
  if (status & LBN_TSET_STATUS_CLK_READY_MASK) {
    h.error("the clock handshake ended before the apply was written; raise +ack_delay");
  }
  ApplyRecord first = bench.finish(200000);
  h.finish_init();
  for (int ch = 0; ch < kChannels; ++ch) {
    if (first.steps.acks_high <= h.device(ch).init_done_cycle()) {
      h.error("ch" + std::to_string(ch) + ": the switch began before initialization ended");
    }
  }
  bench.check_switch(first, kCodeB, nullptr, false, "apply during the clock handshake");
  if (init.wrong || !init.writes) h.error("initialization did not run at set A's clock");
  run_mixed_traffic(env, 300, std::min(16u, env.data_rows()), 55, h.options().seed, "traffic at set B");

  // during the initialization that follows a core reset
  bench.set_knobs(SwitchKnobs{});
  h.set_core_reset(true);
  h.step(6);
  h.set_core_reset(false);
  auto fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
  for (int ch = 0; ch < kChannels; ++ch) env.push(ch, env.make_read(make_line(1, static_cast<unsigned>(ch), 0)));
  restart_models(h);
  h.wait_until(
      [&] {
        if (fill->done && (fill->slverr || fill->abandoned)) fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
        return fill->done && !fill->slverr && !fill->abandoned;
      },
      20000, "the fill-row write after the core reset");
  h.wait_until([&] { return (bench.status() & LBN_TSET_STATUS_CLK_READY_MASK) != 0; }, 20000,
               "the clock handshake after the core reset");
  uint64_t writes = init.writes;
  bench.start(set_b(bench.reset_set()), kCodeB);
  bool busy = true;
  for (int ch = 0; ch < kChannels; ++ch) busy &= h.up(ch).init_busy();
  if (!busy) h.error("initialization ended before the apply was written");
  ApplyRecord second = bench.finish(200000);
  h.finish_init();
  for (int ch = 0; ch < kChannels; ++ch) {
    if (second.steps.acks_high <= h.device(ch).init_done_cycle()) {
      h.error("ch" + std::to_string(ch) + ": the switch began before initialization ended");
    }
  }
  bench.check_switch(second, kCodeB, nullptr, false, "apply during initialization");
  if (init.wrong || init.writes == writes) h.error("initialization after the core reset did not run at set A's clock");
  run_mixed_traffic(env, 300, std::min(16u, env.data_rows()), 55, h.options().seed + 8, "traffic at set B");
  env.finish();
}
