#include <algorithm>
#include <array>
#include <cstdio>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

namespace {

// Steps through initialization and checks that no upstream port accepts
// anything while up_init_busy is high.
void initialize(Harness& h, uint64_t limit, std::array<uint64_t, kChannels>& busy_fall) {
  busy_fall.fill(0);
  uint64_t start = h.cycle();
  int open = kChannels;
  while (open) {
    h.step();
    for (int ch = 0; ch < kChannels; ++ch) {
      if (h.io().init_busy(ch) && (h.io().req_ready(ch) || h.io().wdata_ready(ch))) {
        h.error("ch" + std::to_string(ch) + ": upstream ready while up_init_busy is high");
      }
      if (busy_fall[ch] || h.up(ch).init_busy()) continue;
      busy_fall[ch] = h.cycle() - 1;
      --open;
    }
    if (h.cycle() - start > limit) {
      h.error("initialization did not end within " + std::to_string(limit) + " cycles");
      return;
    }
  }
}

void check_init(Harness& h, const std::array<uint64_t, kChannels>& busy_fall, uint64_t reset_assert,
                uint64_t reset_release) {
  for (int ch = 0; ch < kChannels; ++ch) {
    DeviceModel& device = h.device(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    if (!device.initialized()) {
      h.error(who + "up_init_busy fell before the mode-register writes");
      continue;
    }
    // tMRD after MR_REF is left to the device check of the first command
    if (busy_fall[ch] < device.last_init_mrw_cycle()) h.error(who + "up_init_busy fell before the MR_REF write");
    if (device.mode_register(MR_RL) != h.timing().t_rl) h.error(who + "MR_RL wrong");
    if (device.mode_register(MR_WL) != h.timing().t_wl) h.error(who + "MR_WL wrong");
    if (device.mode_register(MR_WR) != h.timing().t_wr) h.error(who + "MR_WR wrong");
    if (device.mode_register(MR_DATA) != static_cast<int>(h.build().ecc ? MR_DATA_ECC : MR_DATA_DM)) {
      h.error(who + "MR_DATA wrong");
    }
    if (device.mode_register(MR_REF) != 0) h.error(who + "MR_REF wrong");
    if (h.build().ecc) {
      std::string fill = device.fill_check(std::min(h.fill_rows(), 64u));
      if (!fill.empty()) h.error(who + "fill: " + fill);
    }
    if (h.phy(ch).init_start_cycle() < reset_assert) h.error(who + "dfi_init_start not raised after the reset");
    std::printf("init ch%d: init_start %llu complete %llu MR done %llu busy fell %llu (%llu cycles after reset)\n", ch,
                static_cast<unsigned long long>(h.phy(ch).init_start_cycle()),
                static_cast<unsigned long long>(h.phy(ch).init_complete_cycle()),
                static_cast<unsigned long long>(device.init_done_cycle()),
                static_cast<unsigned long long>(busy_fall[ch]),
                static_cast<unsigned long long>(busy_fall[ch] - reset_release));
  }
}

// one read per channel waits in the driver, so it is offered in the first
// cycle after up_init_busy falls
void queue_first_reads(Harness& h) {
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).push(read_op(make_line(0, static_cast<unsigned>(ch), 1)));
}

}  // namespace

LBN_TEST(init) {
  uint64_t limit = static_cast<uint64_t>(h.options().get("init_limit", 400000));
  std::array<uint64_t, kChannels> busy_fall;

  h.start_init();
  queue_first_reads(h);
  uint64_t release = h.cycle();
  initialize(h, limit, busy_fall);
  h.step(32);
  check_init(h, busy_fall, 0, release);
  h.step(2000);

  // a core reset alone reruns the whole sequence
  uint64_t assert_cycle = h.cycle();
  h.set_core_reset(true);
  h.step(5);
  h.set_core_reset(false);
  release = h.cycle();
  h.program_fill_rows();
  queue_first_reads(h);
  initialize(h, limit, busy_fall);
  h.step(32);
  check_init(h, busy_fall, assert_cycle, release);
  h.step(2000);
}
