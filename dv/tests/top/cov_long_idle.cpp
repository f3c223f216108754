#include <cstdio>
#include <string>

#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

// An idle time past the 16-bit idle count, with refresh off so that nothing
// wakes the channels, then refresh back on and a read on every channel.
LBN_TEST(cov_long_idle) {
  TopEnv env(h);
  env.bring_up();
  uint64_t idle = static_cast<uint64_t>(h.options().get("idle", 70000));

  h.cfg().ref_en = 0;
  env.write_ctrl();
  h.step(idle);
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!h.device(ch).power_down()) h.error("ch" + std::to_string(ch) + ": not in power-down after the idle time");
  }

  h.cfg().ref_en = 1;
  env.write_ctrl();
  h.step(4000);
  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t line = make_line(2, static_cast<unsigned>(ch), 1);
    env.push(ch, env.make_write(line));
    env.push(ch, env.make_read(line));
  }
  env.finish();
  std::printf("cov_long_idle: %llu idle cycles with refresh off\n", static_cast<unsigned long long>(idle));
}
