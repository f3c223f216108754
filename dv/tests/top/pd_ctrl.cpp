#include <cstdio>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

// Power-down is switched off while idle channels are in power-down or about
// to enter it, and every channel must still serve a read afterwards.
LBN_TEST(pd_ctrl_change) {
  h.bring_up();
  h.step(static_cast<uint64_t>(h.options().get("idle", 300)));
  int sleeping = 0;
  for (int ch = 0; ch < kChannels; ++ch) sleeping += h.device(ch).power_down();
  std::printf("pd_ctrl_change: %d channels in power-down before the write\n", sleeping);

  h.cfg().pd_en = 0;
  h.program_ctrl();
  h.step(200);
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).push(read_op(make_line(1, static_cast<unsigned>(ch), 2)));
  h.drain(5000, "one read per channel");
  for (int ch = 0; ch < kChannels; ++ch) {
    if (h.up(ch).stats().read_done != 1) h.error("ch" + std::to_string(ch) + ": read not completed");
    if (h.device(ch).power_down()) h.error("ch" + std::to_string(ch) + ": still in power-down");
  }
}
