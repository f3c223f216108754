#include <algorithm>
#include <cstdio>
#include <string>

#include "harness.h"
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
// new clock. The group side of the protocol is broken on purpose three times.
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
  request = handshake(h, 1);
  if (request.change || h.freq_log().size() != changes) h.error("a request for the code in force changed the clock");
  expect_equal(h, request.ack_cycle - request.take_cycle, 1 + knobs.take_delay + knobs.ack_delay,
               "cycles to acknowledge the code in force");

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
  h.force_clk_req(true, 0);
  requests = h.clock_source().requests().size();
  h.wait_until([&] { return h.clock_source().requests().size() > requests; }, 10, "the request for code 0");
  h.set_core_reset(true);
  h.force_clk_req(false, 0);
  h.wait_until([&] { return h.io().clk_ack(); }, 200, "clk_ack for code 0");
  h.wait_until([&] { return !h.io().clk_ack(); }, 20, "clk_ack to fall after code 0");
  expect_equal(h, h.freq_in_force(), 0, "code after an early fall across a core reset");
  expect_equal(h, h.expected_error_count("before clk_ack with no core reset"), 1, "reports of the early falls");

  // clk_req raised again while clk_ack is still high
  h.expect_error("while clk_ack is high");
  knobs.release_delay = 40;
  h.force_clk_req(true, 0);
  h.wait_until([&] { return h.io().clk_ack(); }, 20, "clk_ack for code 0");
  h.force_clk_req(false, 0);
  h.step(3);
  h.force_clk_req(true, 0);
  h.wait_until([&] { return !h.io().clk_ack(); }, 60, "the slow fall of clk_ack");
  knobs.release_delay = 1;
  handshake(h, 0);
  expect_equal(h, h.expected_error_count("while clk_ack is high"), 1, "reports of clk_req raised early");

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
