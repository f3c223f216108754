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

SwitchKnobs knobs_from(const Options& options) {
  SwitchKnobs knobs;
  knobs.accept_delay = static_cast<int>(options.get("accept_delay", knobs.accept_delay));
  knobs.lock_cycles = static_cast<int>(options.get("lock_cycles", knobs.lock_cycles));
  knobs.ack_delay = static_cast<uint64_t>(options.get("ack_delay", static_cast<int64_t>(knobs.ack_delay)));
  knobs.stop_ns = static_cast<uint64_t>(options.get("stop_ns", static_cast<int64_t>(knobs.stop_ns)));
  return knobs;
}

uint64_t traffic_limit(uint64_t ops) { return 300 * ops + 100000; }

// An apply of the active set by TSET_CTRL alone: it loads, changes no clock,
// runs no DFI handshake, keeps ACTIVE and sets TSET_DONE.
void check_reapply(TopEnv& env, FreqBench& bench, const std::string& what) {
  Harness& h = env.h();
  unsigned set = bench.active();
  unsigned code = h.freq_in_force();
  ApplySteps steps = bench.reapply_active();
  bench.check_no_clock(what);
  if (!steps.load) h.error(what + ": no load");
  if (steps.init_start_rise || steps.clk_req_rise) h.error(what + ": a DFI or clock handshake in an update");
  uint32_t status = bench.status();
  if (((status & LBN_TSET_STATUS_ACTIVE_MASK) ? 1u : 0u) != set) h.error(what + ": ACTIVE changed");
  if (status & (LBN_TSET_STATUS_SWITCH_MASK | LBN_TSET_STATUS_REFUSED_MASK)) {
    h.error(what + ": SWITCH or REFUSED set after an update");
  }
  if (field_of(status, LBN_TSET_STATUS_CLK_FREQ_MASK, LBN_TSET_STATUS_CLK_FREQ_SHIFT) != code) {
    h.error(what + ": CLK_FREQ changed");
  }
  if (!(bench.irq_status() & LBN_IRQ_TSET_DONE_MASK)) h.error(what + ": TSET_DONE not set");
  env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_DONE_MASK);
}

void full_ready(Harness& h) {
  for (int ch = 0; ch < kChannels; ++ch) {
    h.up(ch).rdata_ready_percent = 100;
    h.up(ch).wrsp_ready_percent = 100;
  }
}

}  // namespace

// Mixed traffic on every channel, a switch to set B and one back to set A,
// each checked step by step, against its apply-to-done bound, and by the
// first read line after it.
LBN_TEST(freq_switch_down_up) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  SwitchKnobs knobs = knobs_from(h.options());
  bench.set_knobs(knobs);
  ReadStartLog reads(h);
  h.add_observer(&reads);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1500));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 1);
  h.step(static_cast<uint64_t>(h.options().get("apply_at", 1200)));

  Timing from = h.timing();
  unsigned from_code = kCodeA;
  for (unsigned code : {kCodeB, kCodeA}) {
    std::string what = "switch to code " + std::to_string(code);
    traffic.require(what);
    Timing to = set_for_code(bench.reset_set(), code);
    SwitchBound bound = switch_bound(from, from_code, to, code, h.cfg(), TEMP_1X, knobs, h.options().pclk_ps);
    ApplyRecord record = bench.run(to, code);
    env.print_apply(record);
    bench.check_switch(record, code, &bound, false, what);
    h.step(1500);
    for (int ch = 0; ch < kChannels; ++ch) reads.check_alone(ch, FreqBench::channel_end(record, ch), what, true);
    from = to;
    from_code = code;
  }
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// Refresh commands per bank, REFab counted for every bank.
class RefreshLog : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::REFPB) last[ch][cmd.bank] = cycle;
    if (cmd.op == RowOp::REFAB) last[ch].fill(cycle);
    if (cmd.op == RowOp::REFPB || cmd.op == RowOp::REFAB) ++count[ch];
  }
  // every bank refreshed at or after cycle since
  bool all_since(uint64_t since) const {
    for (const auto& banks : last) {
      for (uint64_t cycle : banks) {
        if (cycle < since) return false;
      }
    }
    return true;
  }
  std::array<std::array<uint64_t, kBanks>, kChannels> last{};
  std::array<uint64_t, kChannels> count{};
};

// DR38. Row hits on every bank at TEMP_RATE_4X, with pull-in off, so that
// no bank closes for a refresh before it is urgent. After enough rounds of
// ticks for every bank to have reached the postpone limit, each bank is
// refreshed only there, once a round, and sits at the limit or one below.
// The switch down and the one back up are each taken once every bank has
// had such a refresh in the last round and a quarter. The device model checks every
// refresh deadline in real time across both clocks.
LBN_TEST(freq_switch_temp4x_postpone) {
  TopEnv env(h);
  FreqBench bench(env);
  RefreshLog refreshes;
  h.add_observer(&refreshes);
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_4X);
  h.start_init();
  h.cfg().ref_pullin_max = 0;
  env.write_ctrl();
  h.finish_init();
  SwitchKnobs knobs = knobs_from(h.options());
  bench.set_knobs(knobs);
  full_ready(h);
  const int postpone = h.cfg().ref_postpone_max;

  std::vector<std::unique_ptr<HotRows>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<HotRows>(env, h.options().seed * 313 + static_cast<uint64_t>(ch)));
    HotRows* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }

  Timing from = h.timing();
  unsigned from_code = kCodeA;
  for (unsigned code : {kCodeB, kCodeA}) {
    std::string what = "switch to code " + std::to_string(code) + " at 4X";
    uint64_t round = static_cast<uint64_t>(8 * effective_interval(from.t_refi_pb, TEMP_4X) / 2);
    uint64_t saturated = h.cycle() + static_cast<uint64_t>(postpone + 2) * round;
    h.step(saturated - h.cycle());
    // A bank at the limit waits for its close after each tick, so its gaps
    // vary around one round and a window of exactly one round can miss a bank.
    uint64_t window = round + round / 4;
    h.wait_until([&] { return refreshes.all_since(h.cycle() > window ? h.cycle() - window : 0); }, 4 * round,
                 "every bank refreshed within the last round and a quarter");
    int highest = 0;
    for (int ch = 0; ch < kChannels; ++ch) highest = std::max(highest, h.device(ch).stats().max_refresh_debt);
    std::printf("%s: APPLY in cycle %llu, every bank refreshed in the last %llu cycles, highest debt so far %d\n",
                what.c_str(), static_cast<unsigned long long>(h.cycle()), static_cast<unsigned long long>(window),
                highest);
    // The device model counts every bank's ticks at the end of each round of
    // eight intervals, while the controller ticks bank b b + 1 intervals into
    // the round, so the model's debt can be one below the controller's.
    if (highest < postpone - 1) h.error(what + ": no bank reached the postpone limit before the switch");
    Timing to = set_for_code(bench.reset_set(), code);
    SwitchBound bound = switch_bound(from, from_code, to, code, h.cfg(), TEMP_4X, knobs, h.options().pclk_ps);
    ApplyRecord record = bench.run(to, code);
    env.print_apply(record);
    bench.check_switch(record, code, &bound, false, what);
    from = to;
    from_code = code;
  }

  h.step(static_cast<uint64_t>(h.options().get("after", 3000)));
  for (auto& source : sources) source->running = false;
  env.finish(400000);
  int debt = 0;
  for (int ch = 0; ch < kChannels; ++ch) debt = std::max(debt, h.device(ch).stats().max_refresh_debt);
  std::printf("freq_switch_temp4x_postpone: highest refresh debt %d, limit %d\n", debt, postpone);
  if (debt > postpone) h.error("a bank owed more than the postpone limit");
}

// Applies that follow each other under saturating traffic, updates at the
// code in force and switches, each started as soon as BUSY of the one before
// is seen low. The test runs with a fast pclk, so that the set writes ahead
// of an APPLY take less than tREFIpb where that interval is long enough.
LBN_TEST(freq_switch_close_applies) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  SwitchKnobs knobs = knobs_from(h.options());
  bench.set_knobs(knobs);
  full_ready(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 4000));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(16u, env.data_rows()), 0);
  std::mt19937_64 rng(h.options().seed * 1543 + 7);
  h.step(600);

  // code of each apply in turn, an update where it repeats the one before
  const unsigned codes[] = {kCodeA, kCodeB, kCodeB, kCodeA, kCodeA, kCodeB, kCodeA, kCodeB, kCodeA};
  unsigned code = kCodeA;
  uint64_t previous_end = 0;
  int close = 0;
  int close_switches = 0;
  int close_updates = 0;
  int index = 0;
  for (unsigned next_code : codes) {
    bool is_switch = next_code != code;
    std::string what = "apply " + std::to_string(index++) + (is_switch ? ", switch to code " : ", update at code ") +
                       std::to_string(next_code);
    traffic.require(what);
    Timing next = set_for_code(bench.reset_set(), next_code);
    if (!is_switch) next = looser_set(rng, next);
    int refi_cycles = h.timing().t_refi_pb / 2;
    ApplyRecord record = bench.run(next, next_code);
    if (previous_end) {
      uint64_t gap = record.steps.req_rise - previous_end;
      std::printf("%s: request %llu cycles after every acknowledge of the previous apply fell, tREFIpb is %d cycles\n",
                  what.c_str(), static_cast<unsigned long long>(gap), refi_cycles);
      bool near = gap < static_cast<uint64_t>(refi_cycles);
      close += near;
      close_switches += near && is_switch;
      close_updates += near && !is_switch;
    }
    if (is_switch) {
      bench.check_switch(record, next_code, nullptr, false, what);
    } else {
      bench.check_update(record, what);
    }
    previous_end = record.steps.acks_low;
    code = next_code;
  }
  int pairs = static_cast<int>(std::size(codes)) - 1;
  std::printf("freq_switch_close_applies: %d of %d applies closer than tREFIpb to the one before\n", close, pairs);
  // Writing a whole set and TSET_CTRL takes about 110 cycles even at a 1 GHz
  // pclk, which is longer than tREFIpb of the faster sets, so only some pairs
  // can be close. At least one switch and one update must be.
  if (close_switches == 0 || close_updates == 0) {
    h.error("no switch or no update came closer than tREFIpb to the apply before; raise the pclk frequency");
  }
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// DR42. FREQ of the active set cannot be written, an apply of the active
// set is an update at the clock in force, and an inactive set with the
// active code is an update too. Every write to a set, FREQ_CTRL or
// TSET_CTRL while a switch runs is refused.
LBN_TEST(freq_switch_active_freq) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  bench.set_knobs(knobs_from(h.options()));
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1200));
  SwitchTraffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 3);
  std::mt19937_64 rng(h.options().seed * 977 + 1);

  auto expect_value = [&](uint32_t addr, uint32_t expected, const char* what) {
    uint32_t value = env.read_reg(addr);
    if (value != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "%s reads 0x%08x, 0x%08x expected", what, value, expected);
      h.error(text);
    }
  };
  auto expect_refused = [&](uint32_t addr, uint32_t value, const char* what) {
    if (h.apb_write(addr, value)) h.error(std::string("write to ") + what + " accepted");
  };

  // reset values
  expect_value(LBN_IRQ_ENABLE, 0x0000FF0Cu, "IRQ_ENABLE");
  expect_value(LBN_FREQ_CTRL, 0x10000100u, "FREQ_CTRL");
  expect_value(LBN_TSET_A + LBN_TIM8, 0, "TIM8 of set A");
  expect_value(LBN_TSET_B + LBN_TIM8, 0, "TIM8 of set B");
  uint32_t status = bench.status();
  if (!(status & LBN_TSET_STATUS_CLK_READY_MASK) || (status & LBN_TSET_STATUS_CLK_FREQ_MASK)) {
    h.error("TSET_STATUS does not show the clock ready at code 0 after initialization");
  }

  // FREQ of the active set
  expect_refused(LBN_TSET_A + LBN_TIM8, kCodeB, "FREQ of the active set A");
  expect_value(LBN_TSET_A + LBN_TIM8, 0, "TIM8 of set A after the refused write");
  expect_refused(LBN_TSET_A + LBN_TIM0, LBN_TIM0_RESET + 1, "TIM0 of the active set A");

  // the active set applied again: an update with no clock change
  check_reapply(env, bench, "apply of the active set A");

  // an inactive set with the active code: an update
  ApplyRecord same_code = bench.run(looser_set(rng, bench.reset_set()), kCodeA);
  bench.check_update(same_code, "apply of set B with code 0");

  // a switch to the inactive set, with writes refused while it runs
  const unsigned target = bench.active() ^ 1u;
  const uint32_t target_base = LBN_TSET(target);
  const uint32_t old_base = LBN_TSET(target ^ 1u);
  bench.start(set_b(bench.reset_set()), kCodeB);
  bool switch_seen = false;
  const uint32_t refused[] = {old_base + LBN_TIM8, target_base + LBN_TIM8, old_base + LBN_TIM7, LBN_FREQ_CTRL,
                              LBN_TSET_CTRL};
  const uint32_t values[] = {kCodeB, kCodeA, LBN_TIM7_RESET, 0x10000080u,
                             LBN_TSET_CTRL_APPLY_MASK | ((target ^ 1u) << LBN_TSET_CTRL_SELECT_SHIFT)};
  int written_busy = 0;
  for (size_t i = 0; i < std::size(refused); ++i) {
    uint32_t before = bench.status();
    if (!(before & LBN_TSET_STATUS_BUSY_MASK)) break;
    switch_seen |= (before & LBN_TSET_STATUS_SWITCH_MASK) != 0;
    bool accepted = h.apb_write(refused[i], values[i]);
    uint32_t after = bench.status();
    if (!(after & LBN_TSET_STATUS_BUSY_MASK)) break;
    ++written_busy;
    if (accepted) {
      char text[96];
      std::snprintf(text, sizeof text, "write to 0x%04x accepted while a switch runs", refused[i]);
      h.error(text);
    }
  }
  if (written_busy < static_cast<int>(std::size(refused))) {
    h.error("the switch ended before every write could be tried while it ran");
  }
  if (!switch_seen) h.error("TSET_STATUS.SWITCH never seen while the switch ran");
  ApplyRecord record = bench.finish();
  bench.check_switch(record, kCodeB, nullptr, false, "switch to the inactive set");
  expect_value(LBN_FREQ_CTRL, 0x10000100u, "FREQ_CTRL after the refused write");
  expect_value(old_base + LBN_TIM8, kCodeA, "TIM8 of the old set after the refused write");

  // the target set is active now
  expect_refused(target_base + LBN_TIM8, kCodeA, "FREQ of the active set");
  expect_value(target_base + LBN_TIM8, kCodeB, "TIM8 of the active set after the refused write");
  check_reapply(env, bench, "apply of the active set after the switch");

  // FREQ of the inactive set takes a write
  env.write_reg(old_base + LBN_TIM8, 3);
  expect_value(old_base + LBN_TIM8, 3, "TIM8 of the inactive set");
  env.write_reg(old_base + LBN_TIM8, kCodeA);

  traffic.finish(traffic_limit(ops));
  env.finish();
}

// The apply-to-done time of a switch down and back up on idle channels,
// and the streaming read utilization at set B, both printed as measured.
LBN_TEST(freq_switch_perf) {
  TopEnv env(h);
  FreqBench bench(env);
  env.bring_up();
  SwitchKnobs knobs = knobs_from(h.options());
  bench.set_knobs(knobs);
  h.step(2000);

  Timing a = bench.reset_set();
  Timing b = set_b(a);
  SwitchBound down_bound = switch_bound(a, kCodeA, b, kCodeB, h.cfg(), TEMP_1X, knobs, h.options().pclk_ps);
  ApplyRecord down = bench.run(b, kCodeB);
  bench.check_switch(down, kCodeB, &down_bound, false, "idle switch to set B");

  std::vector<TraceRequest> trace = env.trace("streaming");
  env.meter().start();
  env.feed(trace, kChannels);
  h.wait_until([&] { return env.fed(kChannels) && env.quiet(); }, 60 * trace.size() + 20000,
               "streaming trace at set B");
  env.finish();
  env.meter().stop();
  double worst = 1.0;
  int worst_channel = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const BusMeter::Channel& c = env.meter().channel(ch);
    double utilization = env.meter().utilization(ch);
    std::printf("streaming at set B ch%d: %llu lines in %llu cycles, utilization %s, %llu refreshes\n", ch,
                static_cast<unsigned long long>(c.read_lines + c.write_lines),
                static_cast<unsigned long long>(c.last_atom - c.first_atom + 1), percent(utilization).c_str(),
                static_cast<unsigned long long>(c.refreshes));
    if (utilization < worst) {
      worst = utilization;
      worst_channel = ch;
    }
  }

  h.step(1000);
  SwitchBound up_bound = switch_bound(b, kCodeB, a, kCodeA, h.cfg(), TEMP_1X, knobs, h.options().pclk_ps);
  ApplyRecord up = bench.run(a, kCodeA);
  bench.check_switch(up, kCodeA, &up_bound, false, "idle switch to set A");

  std::printf("RESULT switch apply to done: A to B %.1f ns (bound %.1f ns), B to A %.1f ns (bound %.1f ns)\n",
              down.apply_to_done_ns, down_bound.total_ns(), up.apply_to_done_ns, up_bound.total_ns());
  std::printf("RESULT streaming read utilization at set B %s (worst channel %d), measured\n", percent(worst).c_str(),
              worst_channel);
  env.finish();
}
