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

uint64_t traffic_limit(uint64_t ops) { return 300 * ops + 100000; }

// The PHY's accept cycle counts from the first cycle with dfi_init_start
// high, and the group counts ACCEPT_MAX from the cycle after it, so a PHY
// that lowers dfi_init_complete in cycle ACCEPT_MAX is the last one in time.
int last_accept_cycle(unsigned accept_max) { return static_cast<int>(accept_max); }

// SRX commands of every channel, for the check that no channel left
// self-refresh before its PHY was locked.
class ExitLog : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::SRX) srx[ch].push_back(cycle);
  }
  std::array<std::vector<uint64_t>, kChannels> srx;
};

}  // namespace

// DR39. A switch refused by the PHY of each channel in turn, with the old
// set working under traffic after each, then the PHY of one channel
// accepting in the last cycle of ACCEPT_MAX and another one cycle later.
LBN_TEST(freq_switch_refuse) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  SwitchKnobs knobs;
  bench.set_knobs(knobs);
  ReadStartLog reads(h);
  h.add_observer(&reads);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 5000));
  uint64_t gap = static_cast<uint64_t>(h.options().get("gap", 1000));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 2);
  const Timing b = set_b(bench.reset_set());
  h.step(800);

  for (int ch = 0; ch < kChannels; ++ch) {
    std::string what = "refusal by the PHY of ch" + std::to_string(ch);
    traffic.require(what);
    bench.set_refuse(ch, true);
    unsigned old = bench.active();
    ApplyRecord record = bench.run(b, kCodeB);
    bench.set_refuse(ch, false);
    bench.check_refused(record, old, what);
    h.step(gap);
    for (int other = 0; other < kChannels; ++other) reads.check_alone(other, record.steps.req_fall, what, true);
    if (h.timing().t_rl != bench.reset_set().t_rl) h.error(what + ": the harness took the new set");
  }

  // the edge of ACCEPT_MAX, programmed short to keep the test brief
  unsigned accept_max = static_cast<unsigned>(h.options().get("accept_max", 40));
  bench.write_freq_ctrl(accept_max, 4096);
  int last = last_accept_cycle(accept_max);

  traffic.require("the accept in the last cycle");
  bench.set_accept_at(3, last);
  ApplyRecord in_time = bench.run(b, kCodeB);
  bench.set_accept_at(3, -1);
  std::printf("ch3 accepting in cycle %d of ACCEPT_MAX %u: %s\n", last, accept_max,
              in_time.refused ? "refused" : "accepted");
  bench.check_switch(in_time, kCodeB, nullptr, false, "accept in the last cycle of ACCEPT_MAX");
  h.step(gap);
  ApplyRecord back = bench.switch_to(kCodeA);
  bench.check_switch(back, kCodeA, nullptr, false, "switch back to set A");

  traffic.require("the accept one cycle late");
  bench.set_accept_at(5, last + 1);
  unsigned old = bench.active();
  ApplyRecord late = bench.run(b, kCodeB);
  bench.set_accept_at(5, -1);
  std::printf("ch5 accepting in cycle %d of ACCEPT_MAX %u: %s\n", last + 1, accept_max,
              late.refused ? "refused" : "accepted");
  bench.check_refused(late, old, "accept one cycle after ACCEPT_MAX");
  h.step(gap);

  traffic.finish(traffic_limit(ops));
  env.finish();
}

// A PHY that locks after LOCK_MAX: LOCK_LATE and its interrupt while the
// channel keeps waiting, then the switch completes and traffic resumes.
// The next switch, with a PHY in time, clears LOCK_LATE.
LBN_TEST(freq_switch_lock_late) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  SwitchKnobs knobs;
  bench.set_knobs(knobs);
  ExitLog exits;
  h.add_observer(&exits);
  ReadStartLog reads(h);
  h.add_observer(&reads);
  const int late_ch = static_cast<int>(h.options().get("late_ch", 6));
  const unsigned lock_max = static_cast<unsigned>(h.options().get("lock_max", 120));
  const int lock_time = static_cast<int>(h.options().get("lock_time", 500));
  bench.write_freq_ctrl(256, lock_max);
  bench.set_lock_time(late_ch, lock_time);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2500));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 1);
  h.step(1000);

  bench.start(set_b(bench.reset_set()), kCodeB);
  bench.wait_step(Step::kLock, 40000);
  uint64_t fall = h.cycle();
  h.wait_until([&] { return h.io().irq() || h.phy(late_ch).locked(); }, static_cast<uint64_t>(lock_time) + 2000,
               "irq or the late lock");
  uint64_t irq_cycle = h.cycle();
  bool locked_first = h.phy(late_ch).locked();
  std::printf("init_start fell in cycle %llu, irq rose in cycle %llu, LOCK_MAX %u, ch%d locks %d cycles after the fall\n",
              static_cast<unsigned long long>(fall), static_cast<unsigned long long>(irq_cycle), lock_max, late_ch,
              lock_time);
  if (locked_first) h.error("the late PHY locked before irq rose");
  if (irq_cycle < fall + lock_max) h.error("irq rose before LOCK_MAX cycles had passed");
  if (irq_cycle > fall + lock_max + 4) h.error("irq rose more than four cycles after LOCK_MAX");

  // the channel keeps waiting, and the status shows it
  uint32_t irq = bench.irq_status();
  uint32_t status = bench.status();
  if (!(irq & LBN_IRQ_TSET_LOCK_LATE_MASK)) h.error("IRQ_STATUS.TSET_LOCK_LATE not set at the late lock");
  if (!(status & LBN_TSET_STATUS_LOCK_LATE_MASK)) h.error("TSET_STATUS.LOCK_LATE not set at the late lock");
  if (!(status & LBN_TSET_STATUS_BUSY_MASK)) h.error("BUSY low while a PHY is not locked");
  if (h.phy(late_ch).locked()) h.error("the status reads outlasted the late lock; raise +lock_time");

  ApplyRecord record = bench.finish();
  env.print_apply(record);
  bench.check_switch(record, kCodeB, nullptr, true, "switch with a late lock");
  for (int ch = 0; ch < kChannels; ++ch) {
    auto exit = std::find_if(exits.srx[ch].begin(), exits.srx[ch].end(), [&](uint64_t c) { return c > fall; });
    if (exit == exits.srx[ch].end()) {
      h.error("ch" + std::to_string(ch) + ": no SRX after the switch");
    } else if (*exit <= record.steps.all_locked) {
      h.error("ch" + std::to_string(ch) + ": SRX in cycle " + std::to_string(*exit) + ", before every PHY locked in " +
              std::to_string(record.steps.all_locked));
    }
  }
  if (!(bench.irq_status() & LBN_IRQ_TSET_LOCK_LATE_MASK)) h.error("IRQ_STATUS.TSET_LOCK_LATE cleared by itself");
  env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_LOCK_LATE_MASK);
  h.step(2);
  if (h.io().irq()) h.error("irq high after TSET_LOCK_LATE was cleared");
  h.step(1500);
  for (int ch = 0; ch < kChannels; ++ch) reads.check_alone(ch, FreqBench::channel_end(record, ch), "late lock", true);

  traffic.require("the switch back");
  bench.set_lock_time(late_ch, knobs.lock_cycles);
  ApplyRecord back = bench.switch_to(kCodeA);
  bench.check_switch(back, kCodeA, nullptr, false, "switch back with every PHY in time");
  if (bench.irq_status() & LBN_IRQ_TSET_LOCK_LATE_MASK) h.error("TSET_LOCK_LATE set by a switch in time");
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// Switches between the four codes of the clock source, updates at the code
// in force and refused switches, at random points of a long mixed run, with
// the PHY and clock-source knobs drawn for each apply.
LBN_TEST(freq_switch_random) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  const Options& options = h.options();
  std::mt19937_64 rng(options.seed * 2654435761ull + 5);
  uint64_t ops = static_cast<uint64_t>(options.get("ops", 5000));
  int applies = static_cast<int>(options.get("applies", 8));
  int backpressure = static_cast<int>(options.get("backpressure", 20));
  const unsigned lock_max = 400;
  bench.write_freq_ctrl(256, lock_max);
  for (int ch = 0; ch < kChannels; ++ch) {
    h.up(ch).rdata_ready_percent = 100 - backpressure;
    h.up(ch).wrsp_ready_percent = 100 - backpressure;
  }
  SwitchTraffic traffic(env, options.seed, ops, std::min(48u, env.data_rows()),
                        static_cast<int>(options.get("gap_max", 3)));
  ReadStartLog reads(h);
  h.add_observer(&reads);

  unsigned code = kCodeA;
  Timing now = bench.reset_set();
  std::array<int, 3> counts{};
  for (int k = 0; k < applies; ++k) {
    h.step(300 + rng() % 1500);
    if (traffic.done()) break;
    SwitchKnobs knobs;
    knobs.accept_delay = static_cast<int>(rng() % 120);
    knobs.lock_cycles = static_cast<int>(rng() % 200);
    knobs.take_delay = 1 + rng() % 8;
    knobs.ack_delay = 1 + rng() % 60;
    knobs.release_delay = 1 + rng() % 60;
    knobs.stop_ns = rng() % 600;
    bench.set_knobs(knobs);
    int late_ch = rng() % 5 == 0 ? static_cast<int>(rng() % kChannels) : -1;
    if (late_ch >= 0) bench.set_lock_time(late_ch, static_cast<int>(lock_max) + 20 + static_cast<int>(rng() % 200));

    int kind = static_cast<int>(rng() % 100);
    std::string what = "apply " + std::to_string(k);
    if (kind < 25) {
      Timing next = looser_set(rng, set_for_code(bench.reset_set(), code));
      std::printf("%llu: %s, update at code %u\n", static_cast<unsigned long long>(h.cycle()), what.c_str(), code);
      ApplyRecord record = bench.run(next, code);
      bench.check_update(record, what);
      now = next;
      ++counts[0];
    } else {
      unsigned next_code = (code + 1 + static_cast<unsigned>(rng() % (kCodes - 1))) % kCodes;
      Timing next = set_for_code(bench.reset_set(), next_code);
      if (rng() % 3 == 0) next = looser_set(rng, next);
      bool refuse = kind >= 85;
      int refuse_ch = static_cast<int>(rng() % kChannels);
      if (refuse) bench.set_refuse(refuse_ch, true);
      std::printf("%llu: %s, switch from code %u to %u%s, accept %d, lock %d%s, acknowledge %llu and release %llu "
                  "cycles, stop %llu ns\n",
                  static_cast<unsigned long long>(h.cycle()), what.c_str(), code, next_code,
                  refuse ? " refused by one PHY" : "", knobs.accept_delay, knobs.lock_cycles,
                  late_ch >= 0 ? " with one late" : "", static_cast<unsigned long long>(knobs.ack_delay),
                  static_cast<unsigned long long>(knobs.release_delay), static_cast<unsigned long long>(knobs.stop_ns));
      SwitchBound bound = switch_bound(now, code, next, next_code, h.cfg(), TEMP_1X, knobs, options.pclk_ps);
      unsigned old = bench.active();
      ApplyRecord record = bench.run(next, next_code);
      if (refuse) {
        bench.set_refuse(refuse_ch, false);
        bench.check_refused(record, old, what);
        ++counts[2];
      } else {
        if (late_ch >= 0) {
          bound.new_fs += static_cast<uint64_t>(lock_max + 220) * period_fs(next_code);
          env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_LOCK_LATE_MASK);
        }
        bench.check_switch(record, next_code, &bound, late_ch >= 0, what);
        code = next_code;
        now = next;
        ++counts[1];
      }
      h.step(1200);
      for (int ch = 0; ch < kChannels; ++ch) {
        uint64_t end = refuse ? record.steps.req_fall : FreqBench::channel_end(record, ch);
        reads.check_alone(ch, end, what, false);
      }
    }
  }
  traffic.finish(traffic_limit(ops));
  env.finish();
  int done = counts[0] + counts[1] + counts[2];
  std::printf("freq_switch_random: %d updates, %d switches, %d refused switches, last code %u\n", counts[0], counts[1],
              counts[2], code);
  if (done < applies) h.error("the traffic ended after " + std::to_string(done) + " applies; raise +ops");
}
