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

class InitBusyWatch : public Observer {
 public:
  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    (void)ch;
    (void)cycle;
    if (busy) ++rises;
  }
  int rises = 0;
};

// Asserts the APB reset a number of pclk cycles after the harness raised
// its flag for the TSET_CTRL write, holds it, and queues a status read and
// a TSET_CTRL read in the first pclk cycle after it.
class ApbResetAtApply : public Observer {
 public:
  explicit ApbResetAtApply(Harness& h) : h_(h) {}

  void arm(uint64_t offset, uint64_t hold) {
    offset_ = offset;
    hold_ = hold;
    state_ = State::kWaiting;
    status.reset();
    select.reset();
  }
  bool done() const { return state_ == State::kDone; }

  void on_cycle_end(uint64_t cycle) override {
    (void)cycle;
    if (state_ == State::kWaiting && h_.apply_running()) {
      start_ = h_.pclk_cycle();
      state_ = State::kCounting;
    }
    if (state_ == State::kCounting && h_.pclk_cycle() >= start_ + offset_) {
      h_.set_apb_reset(true);
      release_ = h_.pclk_cycle() + hold_;
      state_ = State::kHeld;
    } else if (state_ == State::kHeld && h_.pclk_cycle() >= release_) {
      h_.set_apb_reset(false);
      status = h_.apb().read(LBN_TSET_STATUS);
      select = h_.apb().read(LBN_TSET_CTRL);
      state_ = State::kDone;
    }
  }

  std::shared_ptr<ApbOp> status;
  std::shared_ptr<ApbOp> select;

 private:
  enum class State { kIdle, kWaiting, kCounting, kHeld, kDone };
  Harness& h_;
  State state_ = State::kIdle;
  uint64_t offset_ = 0;
  uint64_t hold_ = 2;
  uint64_t start_ = 0;
  uint64_t release_ = 0;
};

// The first accesses after a core reset: a status read and the fill-row
// write in the first cycle, the fill-row write again while the bridge
// answers PSLVERR, then initialization to its end. The fill is not read
// back, because the traffic writes over it from the first cycle.
void recover(TopEnv& env, uint64_t limit) {
  Harness& h = env.h();
  auto status = h.apb().read(LBN_TSET_STATUS);
  auto fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
  uint64_t start = h.cycle();
  h.wait_until(
      [&] {
        if (fill->done && (fill->slverr || fill->abandoned)) fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
        for (int ch = 0; ch < kChannels; ++ch) {
          if (h.up(ch).init_busy()) return false;
        }
        return fill->done;
      },
      limit, "initialization after the core reset");
  if (fill->slverr || fill->abandoned) h.error("fill-row register could not be written after the core reset");
  if (status->done && !status->slverr && (status->rdata & LBN_TSET_STATUS_ACTIVE_MASK)) {
    h.error("TSET_STATUS read in the first cycle after the core reset shows set B active");
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!h.device(ch).initialized()) h.error("ch" + std::to_string(ch) + ": upstream opened before device init ended");
  }
  std::printf("initialization ended %llu cycles after the core reset\n",
              static_cast<unsigned long long>(h.cycle() - start));
}

// After a core reset: set A and its clock, the post-reset handshake closed.
void check_after_reset(Harness& h, FreqBench& bench, const InitClockWatch& init, uint64_t writes_before,
                       uint64_t rises_before, const std::string& what) {
  if (h.freq_in_force() != kCodeA || h.clk_period_fs() != period_fs(kCodeA)) {
    h.error(what + ": code " + std::to_string(h.freq_in_force()) + " in force after the core reset");
  }
  if (init.writes == writes_before) h.error(what + ": no initialization write seen after the core reset");
  if (bench.ports().clk_req_rises == rises_before) h.error(what + ": no clock handshake after the core reset");
  if (bench.ports().clk_req_code != kCodeA) h.error(what + ": the handshake after the core reset asked for another code");
  uint32_t status = bench.status();
  uint32_t mask = LBN_TSET_STATUS_ACTIVE_MASK | LBN_TSET_STATUS_BUSY_MASK | LBN_TSET_STATUS_CLK_READY_MASK |
                  LBN_TSET_STATUS_CLK_FREQ_MASK | LBN_TSET_STATUS_CLK_REQ_MASK | LBN_TSET_STATUS_CLK_ACK_MASK |
                  LBN_TSET_STATUS_REFUSED_MASK | LBN_TSET_STATUS_LOCK_LATE_MASK;
  if ((status & mask) != LBN_TSET_STATUS_CLK_READY_MASK) {
    char text[128];
    std::snprintf(text, sizeof text, "%s: TSET_STATUS reads 0x%08x after the core reset", what.c_str(), status);
    h.error(text);
  }
  if (bench.irq_status() & (LBN_IRQ_TSET_DONE_MASK | LBN_IRQ_TSET_REFUSED_MASK | LBN_IRQ_TSET_LOCK_LATE_MASK)) {
    h.error(what + ": an apply cause in IRQ_STATUS after the core reset");
  }
}

}  // namespace

// DR40. A core reset in each step of a switch to set B, with traffic and
// an APB access from the first cycle after it. Initialization must run at
// set A's clock, after a clock handshake that the group always runs, and
// traffic must work afterwards. The step of the clock request is taken with
// a source that acknowledges late, so the reset falls on a change that the
// source has taken and not yet acknowledged.
LBN_TEST(freq_switch_core_reset) {
  TopEnv env(h);
  FreqBench bench(env);
  InitClockWatch init(h);
  h.add_observer(&init);
  env.bring_up();
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(endless(env, h.options().seed, ch));
    MixedSource* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  std::mt19937_64 rng(h.options().seed * 7919 + 3);
  const std::vector<Step> steps =
      step_list(h, {Step::kQuiesce, Step::kSrAck, Step::kDfi, Step::kAccepted, Step::kLoad, Step::kClkWait,
                    Step::kClkAcked, Step::kLock, Step::kRelease, Step::kAckLow});

  for (Step step : steps) {
    std::string what = std::string("core reset at step ") + step_name(step);
    bench.set_knobs(knobs_for(step));
    h.step(600 + rng() % 400);

    bench.start(set_b(bench.reset_set()), kCodeB);
    uint64_t apply = h.cycle();
    bench.wait_step(step, 40000);
    h.step(into_step(step));
    uint64_t writes = init.writes;
    uint64_t rises = bench.ports().clk_req_rises;
    std::printf("%s: reset %llu cycles after the APPLY write, clk_req %d, clk_ack %d, init_start %d\n", what.c_str(),
                static_cast<unsigned long long>(h.cycle() - apply), h.io().clk_req(), h.io().clk_ack(),
                h.io().init_start(0));

    h.set_core_reset(true);
    h.step(3 + rng() % 8);
    h.set_core_reset(false);
    restart_models(h);
    recover(env, 200000);
    check_after_reset(h, bench, init, writes, rises, what);
    if (init.wrong) throw TestFailure(h.failure());
    h.step(1500);
  }
  stop_traffic(env);
  env.finish();
  std::printf("freq_switch_core_reset: %zu resets, %llu initialization writes, all at code 0\n", steps.size(),
              static_cast<unsigned long long>(init.writes));
}

// DR41. An APB reset in the cycles of the TSET_CTRL write that starts a
// switch, each round one pclk later, then an APB reset in each step of a
// running switch. The write takes effect whole or not at all (SELECT and
// the apply together), the core keeps running, and a switch that started
// completes. A write that took no effect is made again, so that every round
// ends with the switch done.
LBN_TEST(freq_switch_apb_reset) {
  TopEnv env(h);
  FreqBench bench(env);
  InitBusyWatch busy;
  env.bring_up();
  h.add_observer(&busy);
  bench.set_knobs(SwitchKnobs{});
  ApbResetAtApply at_apply(h);
  h.add_observer(&at_apply);
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(endless(env, h.options().seed, ch));
    MixedSource* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  std::mt19937_64 rng(h.options().seed * 7001 + 9);
  const char* abandoned = "timing-set apply refused";
  h.expect_error(abandoned);
  int rounds = static_cast<int>(h.options().get("rounds", 4));
  int performed = 0;

  for (int round = 0; round < rounds; ++round) {
    std::string what = "APB reset " + std::to_string(round) + " pclk into the TSET_CTRL write";
    h.step(500 + rng() % 300);
    unsigned old = bench.active();
    unsigned code = bench.active_code() == kCodeA ? kCodeB : kCodeA;
    env.write_reg(LBN_TSET_CTRL, old << LBN_TSET_CTRL_SELECT_SHIFT);
    uint64_t applies = h.tracker().applies();
    uint64_t lost = h.expected_error_count(abandoned);

    at_apply.arm(static_cast<uint64_t>(round), 2 + rng() % 3);
    bench.start(set_for_code(bench.reset_set(), code), code);
    h.wait_until([&] { return at_apply.done() && at_apply.select->done; }, 20000, "the APB access after the reset");
    if (at_apply.status->slverr || at_apply.select->slverr) h.error(what + ": APB access after the reset answered PSLVERR");
    h.step(100);
    bool started = h.tracker().applies() != applies;
    unsigned selected = (at_apply.select->rdata & LBN_TSET_CTRL_SELECT_MASK) ? 1u : 0u;
    bool okay = h.expected_error_count(abandoned) == lost;
    std::printf("%s: write %s, %s\n", what.c_str(), okay ? "answered OKAY" : "abandoned",
                started ? "switch started" : "nothing started");
    if (okay && !started) h.error(what + ": the write was answered OKAY but no apply started");
    if (started != (selected != old)) h.error(what + ": SELECT and the apply did not take effect together");
    if (!started) {
      uint32_t status = bench.status();
      if ((status & LBN_TSET_STATUS_BUSY_MASK) || bench.clock_touched()) {
        h.error(what + ": an apply runs although none started");
      }
      env.write_reg(LBN_TSET_CTRL, ((old ^ 1u) << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK);
    } else {
      ++performed;
    }
    ApplyRecord record = bench.finish();
    bench.check_switch(record, code, nullptr, false, what);

    // The apply of the active set brings the tracker back in step where the
    // APB reset hid a write that took effect.
    bench.reapply_active();
    env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_DONE_MASK);
  }

  const std::vector<Step> steps = step_list(
      h, {Step::kQuiesce, Step::kSrAck, Step::kDfi, Step::kLoad, Step::kClkWait, Step::kLock, Step::kRelease});
  for (Step step : steps) {
    std::string what = std::string("APB reset at step ") + step_name(step);
    bench.set_knobs(knobs_for(step));
    h.step(500 + rng() % 300);
    unsigned code = bench.active_code() == kCodeA ? kCodeB : kCodeA;
    bench.start(set_for_code(bench.reset_set(), code), code);
    bench.wait_step(step, 40000);
    h.step(into_step(step));
    h.set_apb_reset(true);
    h.wait_pclk(2 + rng() % 3);
    h.set_apb_reset(false);
    auto first = h.apb().read(LBN_TSET_STATUS);
    h.wait_until([&] { return first->done; }, 20000, "the APB access after the reset");
    if (first->slverr) h.error(what + ": APB access after the reset answered PSLVERR");
    if (!(first->rdata & LBN_TSET_STATUS_BUSY_MASK) && bench.at_step(step)) h.error(what + ": BUSY low in the switch");
    ApplyRecord record = bench.finish();
    bench.check_switch(record, code, nullptr, false, what);
  }

  stop_traffic(env);
  env.finish();
  std::printf("freq_switch_apb_reset: %d of %d writes took effect before the reset, up_init_busy rose %d times\n",
              performed, rounds, busy.rises);
  if (busy.rises) h.error("up_init_busy rose after an APB reset alone");
}

