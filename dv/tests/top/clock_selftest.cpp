#include <algorithm>
#include <cstdio>
#include <string>

#include "freq_env.h"
#include "harness.h"
#include "lbn_regs.h"
#include "regmap.h"
#include "test_registry.h"

using namespace lbn;

namespace {

bool all_complete(Harness& h, bool level) {
  for (int ch = 0; ch < kChannels; ++ch) {
    if (h.io().init_complete(ch) != level) return false;
  }
  return true;
}

// one request of a stand-in group, held until the acknowledge
// cycles of low clk_ack that the stand-in group waits before a new request
constexpr uint64_t kQuietAck = 5;

ClockRequest handshake(Harness& h, unsigned code) {
  h.force_clk_req(true, code);
  h.wait_until([&] { return h.io().clk_ack(); }, 5000, "clk_ack to rise");
  h.force_clk_req(false, code);
  h.wait_until([&] { return !h.io().clk_ack(); }, 5000, "clk_ack to fall");
  return h.clock_source().requests().back();
}

void expect_equal(Harness& h, uint64_t got, uint64_t want, const std::string& what) {
  if (got == want) return;
  h.error(what + ": " + std::to_string(got) + ", expected " + std::to_string(want));
}

class Tim8Writes : public Observer {
 public:
  void on_apb(uint64_t pclk_cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override {
    (void)pclk_cycle;
    (void)data;
    (void)slverr;
    if (write && (addr == LBN_TSET(0) + LBN_TIM8 || addr == LBN_TSET(1) + LBN_TIM8)) ++count;
  }
  int count = 0;
};

}  // namespace

// The clock source serves a stand-in group while the core is held in reset,
// where every channel keeps dfi_init_start high, so each PHY relocks at the
// new clock. The group side of the protocol is broken on purpose, each check
// at its boundary.
LBN_TEST(harness_clock_selftest) {
  const uint64_t periods[] = {2222224, 4444446, 3333334, 2666668};
  for (unsigned code = 0; code < 4; ++code) {
    expect_equal(h, clk_period_of(code), periods[code], "period of code " + std::to_string(code));
  }
  expect_equal(h, clk_period_of(4), 0, "period of code 4");
  expect_equal(h, h.clk_period_fs(), periods[0], "period at time zero");
  expect_equal(h, h.freq_in_force(), 0, "code at time zero");

  h.step(40);
  if (!all_complete(h, true)) h.error("a PHY has not completed initialization after 40 cycles in reset");
  uint64_t rise = h.time_fs();
  h.step(1);
  expect_equal(h, h.time_fs() - rise, periods[0], "cycle at code 0");

  // change to code 1
  ClockSourceKnobs& knobs = h.clock_source().knobs();
  int lock_time = h.phy(0).freq_knobs().lock_time;
  uint64_t stretched = 0;
  uint64_t pclk_at_rise = h.pclk_cycle();
  uint64_t pclk_in_stretch = 0;
  h.force_clk_req(true, 1);
  h.wait_until(
      [&] {
        if (h.freq_in_force() == 1) {
          stretched = h.time_fs() - rise;
          pclk_in_stretch = h.pclk_cycle() - pclk_at_rise;
          return true;
        }
        rise = h.time_fs();
        pclk_at_rise = h.pclk_cycle();
        return false;
      },
      100, "the clock change to code 1");
  uint64_t longer_half = std::max(periods[0], periods[1]) / 2;
  expect_equal(h, stretched, periods[0] / 2 + longer_half + knobs.stop_fs, "cycle that holds the stop");
  if (pclk_in_stretch < stretched / (h.options().pclk_ps * 1000)) h.error("pclk stopped with clk");
  if (h.freq_log().size() != 1) h.error("clock log does not hold exactly one change");
  const FreqChange change = h.freq_log().back();
  expect_equal(h, change.from * 10 + change.to, 1, "codes of the logged change");
  expect_equal(h, change.cycle, h.cycle(), "cycle of the logged change");
  expect_equal(h, change.time_fs, h.time_fs(), "time of the logged change");
  expect_equal(h, change.stopped_fs, longer_half - periods[0] / 2 + knobs.stop_fs, "stop of the logged change");
  if (!all_complete(h, false)) h.error("a PHY kept dfi_init_complete high in the first cycle at the new clock");
  rise = h.time_fs();
  h.step(1);
  expect_equal(h, h.time_fs() - rise, periods[1], "cycle at code 1");
  h.wait_until([&] { return all_complete(h, true); }, lock_time + 10, "the PHYs to lock at code 1");
  expect_equal(h, h.cycle(), change.cycle + lock_time, "cycle of the lock at code 1");

  h.wait_until([&] { return h.io().clk_ack(); }, 100, "clk_ack for code 1");
  expect_equal(h, h.io().clk_freq(), 1, "clk_freq at the acknowledge");
  ClockRequest request = h.clock_source().requests().back();
  uint64_t stop_cycle = request.take_fs + knobs.take_delay * periods[0];
  expect_equal(h, request.switch_fs, stop_cycle + periods[0] / 2 + longer_half + knobs.stop_fs, "restart time");
  expect_equal(h, request.switch_fs, change.time_fs, "restart time against the clock log");
  uint64_t phase = knobs.phase_fs % periods[1] ? knobs.phase_fs % periods[1] : periods[1] / 4;
  expect_equal(h, request.freq_fs, request.switch_fs + phase, "clk_freq change time");
  expect_equal(h, request.ack_fs, request.freq_fs + knobs.ack_delay * periods[1], "clk_ack rise time");
  if ((request.ack_fs - request.switch_fs) % (periods[1] / 2) == 0) h.error("clk_ack rose at a clk edge");
  h.force_clk_req(false, 1);
  h.wait_until([&] { return !h.io().clk_ack(); }, knobs.release_delay + 4, "clk_ack to fall");

  // the code in force
  size_t changes = h.freq_log().size();
  h.step(kQuietAck);
  request = handshake(h, 1);
  if (request.change || h.freq_log().size() != changes) h.error("a request for the code in force changed the clock");
  expect_equal(h, request.ack_cycle - request.take_cycle, 1 + knobs.take_delay + knobs.ack_delay,
               "cycles to acknowledge the code in force");

  h.step(kQuietAck);
  handshake(h, 0);
  expect_equal(h, h.freq_in_force(), 0, "code after the change back");
  h.wait_until([&] { return all_complete(h, true); }, lock_time + 10, "the PHYs to lock at code 0");

  // clk_req falling early: the change still runs
  h.expect_error("before clk_ack with no core reset");
  h.force_clk_req(true, 2);
  size_t requests = h.clock_source().requests().size();
  h.wait_until([&] { return h.clock_source().requests().size() > requests; }, 10, "the request for code 2");
  h.force_clk_req(false, 2);
  h.wait_until([&] { return h.io().clk_ack(); }, 200, "clk_ack for code 2");
  h.wait_until([&] { return !h.io().clk_ack(); }, 20, "clk_ack to fall after code 2");
  expect_equal(h, h.freq_in_force(), 2, "code after an early fall of clk_req");
  if (!h.clock_source().requests().back().req_fell_early) h.error("early fall of clk_req not recorded");
  expect_equal(h, h.expected_error_count("before clk_ack with no core reset"), 1, "reports of the early fall");

  // the same early fall across a core reset is legal
  h.step(kQuietAck);
  h.force_clk_req(true, 0);
  requests = h.clock_source().requests().size();
  h.wait_until([&] { return h.clock_source().requests().size() > requests; }, 10, "the request for code 0");
  h.set_core_reset(true);
  uint64_t reset_cycle = h.cycle();
  h.force_clk_req(false, 0);
  h.wait_until([&] { return h.io().clk_ack(); }, 200, "clk_ack for code 0");
  h.wait_until([&] { return !h.io().clk_ack(); }, 20, "clk_ack to fall after code 0");
  expect_equal(h, h.freq_in_force(), 0, "code after an early fall across a core reset");
  expect_equal(h, h.expected_error_count("before clk_ack with no core reset"), 1, "reports of the early falls");

  // clk_req low for 32 cycles after a core reset: a raise in the last cycle
  // of the 32 is reported, one in the cycle after is not
  const std::string after_reset = "cycles after a core reset";
  h.expect_error(after_reset);
  if (h.cycle() >= reset_cycle + 31) h.error("the change after the core reset took 31 cycles or more");
  h.step(reset_cycle + 31 - h.cycle());
  handshake(h, 0);
  expect_equal(h, h.expected_error_count(after_reset), 1, "reports of clk_req raised 31 cycles after a core reset");
  h.set_core_reset(true);
  reset_cycle = h.cycle();
  h.step(32);
  handshake(h, 0);
  expect_equal(h, h.expected_error_count(after_reset), 1, "reports of clk_req raised 32 cycles after a core reset");

  // clk_req raised again while clk_ack is still high
  const std::string early_raise = "before clk_ack was seen low for three cycles";
  h.expect_error(early_raise);
  h.step(kQuietAck);
  knobs.release_delay = 40;
  h.force_clk_req(true, 0);
  h.wait_until([&] { return h.io().clk_ack(); }, 20, "clk_ack for code 0");
  h.force_clk_req(false, 0);
  h.step(3);
  h.force_clk_req(true, 0);
  h.wait_until([&] { return !h.io().clk_ack(); }, 60, "the slow fall of clk_ack");
  knobs.release_delay = 1;
  h.step(kQuietAck);
  handshake(h, 0);
  expect_equal(h, h.expected_error_count(early_raise), 1, "reports of clk_req raised while clk_ack is high");

  // With clk_ack low from cycle a, a raise in cycle a + 4 came before three
  // cycles of low acknowledge out of the group's synchronizer, and one in
  // cycle a + 5 did not.
  request = h.clock_source().requests().back();
  if (h.cycle() > request.release_cycle + 4) h.error("clk_ack fell too long ago for the raise in cycle a + 4");
  h.step(request.release_cycle + 4 - h.cycle());
  request = handshake(h, 0);
  expect_equal(h, h.expected_error_count(early_raise), 2, "reports of clk_req raised four cycles after clk_ack fell");
  h.step(request.release_cycle + 5 - h.cycle());
  request = handshake(h, 0);
  expect_equal(h, h.expected_error_count(early_raise), 2, "reports of clk_req raised five cycles after clk_ack fell");

  // the longest reaction: the change of clk_req in cycle k seen at the edge
  // that ends cycle k + 31, and a longer one refused
  knobs.reaction = kMaxReaction;
  h.step(8);
  uint64_t raise = h.cycle();
  request = handshake(h, 1);
  expect_equal(h, request.take_cycle, raise + kMaxReaction - 1, "cycle in which a request is taken at the longest reaction");
  expect_equal(h, h.freq_in_force(), 1, "code after a request at the longest reaction");
  expect_equal(h, request.release_cycle - request.ack_cycle >= kMaxReaction - 1, 1, "release at the longest reaction");
  h.wait_until([&] { return all_complete(h, true); }, lock_time + 10, "the PHYs to lock at code 1");
  h.expect_error("reaction of 33 cycles");
  knobs.reaction = kMaxReaction + 1;
  h.step(8);
  raise = h.cycle();
  request = handshake(h, 0);
  expect_equal(h, request.take_cycle, raise + kMaxReaction - 1, "cycle in which a request is taken at a reaction past the bound");
  expect_equal(h, h.expected_error_count("reaction of 33 cycles"), 1, "reports of a reaction past the bound");
  knobs.reaction = 1;
  h.wait_until([&] { return all_complete(h, true); }, lock_time + 10, "the PHYs to lock at code 0");

  // clk_req_freq changed while clk_req is high
  h.expect_error("clk_req_freq changed");
  h.force_clk_req(true, 0);
  h.step(2);
  h.force_clk_req(true, 3);
  h.step(2);
  handshake(h, 3);
  expect_equal(h, h.freq_in_force(), 0, "code after a request whose code changed");
  expect_equal(h, h.expected_error_count("clk_req_freq changed"), 1, "reports of the changed code");

  h.release_clk_req();
  h.wait_until([&] { return all_complete(h, true); }, lock_time + 10, "the PHYs to lock");
  h.bring_up();
  std::printf("harness_clock_selftest: %zu clock changes, %zu requests served\n", h.freq_log().size(),
              h.clock_source().requests().size());
}

// A timing-set update through the harness: the steps of the apply in the
// order of the specification, no switch step, no clock change and no write
// to TIM8, whose code already matches.
LBN_TEST(harness_apply_selftest) {
  Tim8Writes tim8;
  h.add_observer(&tim8);
  h.bring_up();
  Timing next = h.timing();
  next.t_xp += 1;
  next.t_rtp += 1;
  ApplyRecord record = h.apply_timing_set(next);
  const ApplySteps& steps = record.steps;

  if (record.switching || record.refused || record.lock_late) h.error("update recorded as a switch, refused or late");
  expect_equal(h, record.code_before * 10 + record.code_after, 0, "codes of the update");
  expect_equal(h, static_cast<uint64_t>(record.loads), 1, "loads of the update");
  if (!steps.req_rise || !steps.first_ack || !steps.acks_high || !steps.load || !steps.req_fall || !steps.acks_low) {
    h.error("a step of the update was not recorded");
  }
  bool ordered = record.apply_cycle < steps.req_rise && steps.req_rise <= steps.first_ack &&
                 steps.first_ack <= steps.acks_high && steps.acks_high < steps.load &&
                 steps.load < steps.req_fall && steps.req_fall <= steps.acks_low && steps.acks_low <= steps.busy_low;
  if (!ordered) h.error("steps of the update out of order");
  expect_equal(h, steps.req_fall, steps.load + 1, "request fall after the load");
  expect_equal(h, steps.load, record.load_cycle, "load cycle of the record");
  uint64_t switch_steps = steps.init_start_rise | steps.all_accepted | steps.clk_req_rise | steps.clk_ack_rise |
                          steps.init_start_fall | steps.all_locked;
  if (switch_steps) h.error("switch step recorded in an update");
  if (!h.freq_log().empty()) h.error("clock changed in an update");
  if (tim8.count) h.error("TIM8 written for an update that keeps the code");
  double ns = double(record.end_fs - record.apply_fs) / 1e6;
  if (record.apply_to_done_ns <= 0.0 || record.apply_to_done_ns != ns) h.error("apply-to-done time not recorded");
  std::printf("harness_apply_selftest: request %llu, acknowledged %llu, load %llu, released %llu, %.1f ns\n",
              static_cast<unsigned long long>(steps.req_rise), static_cast<unsigned long long>(steps.acks_high),
              static_cast<unsigned long long>(steps.load), static_cast<unsigned long long>(steps.acks_low),
              record.apply_to_done_ns);
}

namespace {

std::string handshake_text(const FreqHandshake& handshake) {
  auto from = [&](uint64_t cycle) {
    return cycle ? "r + " + std::to_string(cycle - handshake.start_cycle) : std::string("none");
  };
  return "dfi_init_start high from cycle r = " + std::to_string(handshake.start_cycle) + ", accepted " +
         from(handshake.accept_cycle) + ", dfi_frequency back " + from(handshake.return_cycle) + ", fall " +
         from(handshake.end_cycle) + ", locked " + from(handshake.lock_cycle) + " for code " +
         std::to_string(handshake.lock_code);
}

}  // namespace

// With the group's dfi_init_start high from cycle r, a PHY whose
// dfi_init_complete is first low in cycle r + ACCEPT_MAX - 1 has accepted in
// time and one first low in cycle r + ACCEPT_MAX has not. A PHY that accepts
// in the cycle of the refusal relocks at the old code, and the group lowers
// grp_chn_tset_req only after it has locked.
LBN_TEST(harness_accept_selftest) {
  h.bring_up();
  const unsigned accept_max = static_cast<unsigned>(h.options().get("accept_max", 40));
  if (!h.apb_write(LBN_FREQ_CTRL, regmap::freq_ctrl_value(accept_max, 4096))) h.error("FREQ_CTRL write refused");
  const Timing set_a = h.timing();
  const Timing b = set_b(set_a);
  const int accept_delay = h.phy(0).freq_knobs().accept_delay;
  const int lock_time = h.phy(0).freq_knobs().lock_time;
  auto back_to_a = [&] {
    if (h.freq_in_force() == kCodeA) return;
    ApplyRecord back = h.switch_timing_set(set_a, kCodeA);
    if (back.refused) h.error("the switch back to code 0 was refused");
  };

  // in the last cycle
  h.phy(3).accept_in_last_cycle(accept_max);
  ApplyRecord in_time = h.switch_timing_set(b, kCodeB);
  FreqHandshake last = h.phy(3).freq_handshakes().back();
  h.phy(3).accept_switch(accept_delay);
  std::printf("ch3 %s: %s\n", handshake_text(last).c_str(), in_time.refused ? "refused" : "switched");
  const uint64_t last_delay = static_cast<uint64_t>(PhyModel::last_accept_delay(accept_max));
  expect_equal(h, last.accept_cycle - last.start_cycle, last_delay, "accept cycle of ch3 after r");
  if (in_time.refused) h.error("a PHY first low in cycle r + ACCEPT_MAX was refused");
  expect_equal(h, last.lock_code, kCodeB, "code ch3 locked for");
  back_to_a();

  // a cycle late
  h.phy(5).time_out_switch(static_cast<int>(last_delay) + 1);
  ApplyRecord late = h.switch_timing_set(b, kCodeB);
  FreqHandshake after = h.phy(5).freq_handshakes().back();
  h.phy(5).accept_switch(accept_delay);
  std::printf("ch5 %s: %s\n", handshake_text(after).c_str(), late.refused ? "refused" : "switched");
  expect_equal(h, after.accept_cycle - after.start_cycle, last_delay + 1, "accept cycle of ch5 after r");
  if (!late.refused) h.error("a PHY first low in cycle r + ACCEPT_MAX + 1 was taken as in time");
  if (late.refused) expect_equal(h, after.lock_code, kCodeA, "code ch5 locked for after the refusal");
  back_to_a();

  // in the cycle of the refusal
  h.phy(6).accept_at_refusal();
  ApplyRecord refusal = h.switch_timing_set(b, kCodeB);
  FreqHandshake at = h.phy(6).freq_handshakes().back();
  h.phy(6).accept_switch(accept_delay);
  std::printf("ch6 %s: %s, grp_chn_tset_req low in cycle r + %llu\n", handshake_text(at).c_str(),
              refusal.refused ? "refused" : "switched",
              static_cast<unsigned long long>(refusal.steps.req_fall - at.start_cycle));
  if (!refusal.refused) h.error("a switch with a PHY that never accepts in time was not refused");
  if (!at.return_cycle) h.error("dfi_frequency did not return to the old code at the refusal");
  expect_equal(h, at.accept_cycle, at.return_cycle + 1, "accept cycle of ch6 against the return of dfi_frequency");
  expect_equal(h, at.end_cycle, at.accept_cycle, "fall of dfi_init_start against the accept of ch6");
  expect_equal(h, at.lock_code, kCodeA, "code ch6 locked for after the refusal");
  expect_equal(h, at.lock_cycle, at.end_cycle + lock_time, "lock cycle of ch6");
  if (refusal.steps.req_fall <= at.lock_cycle) h.error("grp_chn_tset_req fell before ch6 had locked");
  expect_equal(h, h.freq_in_force(), kCodeA, "code after the refusal");
  h.drain(20000, "the end of the test");
}
