#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct Counts {
  uint64_t ref_pb = 0;
  uint64_t ref_ab = 0;
  uint64_t rfm = 0;
};

Counts counts(Harness& h) {
  Counts total;
  for (int ch = 0; ch < kChannels; ++ch) {
    total.ref_pb += h.device(ch).stats().ref_pb;
    total.ref_ab += h.device(ch).stats().ref_ab;
    total.rfm += h.device(ch).stats().rfm;
  }
  return total;
}

// Misses on one bank of channel ch, so that its activation count climbs.
void hammer_bank(TopEnv& env, int ch, unsigned bank, int count) {
  for (int i = 0; i < count; ++i) {
    env.push(ch, env.make_read(make_line(static_cast<unsigned>(i) % 64, bank, static_cast<unsigned>(i) % 4)));
  }
  env.wait_quiet(40 * static_cast<uint64_t>(count) + 20000, "row misses on one bank");
}

}  // namespace

// Every temperature rate, all-bank refresh, refresh switched off and on
// again, tight postpone and pull-in limits, and refresh management, each
// under traffic. The device model checks every deadline and timing.
LBN_TEST(cov_refresh) {
  TopEnv env(h);
  env.bring_up();
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 250));
  uint64_t seed = h.options().seed;

  // temperature rates, changed between phases
  for (TempRate rate : {TEMP_HALF, TEMP_2X, TEMP_4X, TEMP_1X}) {
    Counts before = counts(h);
    for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(rate);
    run_mixed_traffic(env, ops, 32, 55, (seed + rate) * 977, "refresh-phase traffic");
    h.step(3000);
    if (counts(h).ref_pb == before.ref_pb) h.error("no REFpb at rate " + std::to_string(rate));
  }

  // all-bank refresh
  Counts before = counts(h);
  h.cfg().ref_pb_en = 0;
  env.write_ctrl();
  run_mixed_traffic(env, ops, 32, 60, (seed + 11) * 977, "refresh-phase traffic");
  h.step(4000);
  if (counts(h).ref_ab == before.ref_ab) h.error("no REFab in all-bank mode");
  h.cfg().ref_pb_en = 1;
  env.write_ctrl();

  // Tight limits under a write-heavy load. The pull-in limit stays, because
  // an idle channel may already hold that many refreshes in advance.
  h.cfg().ref_postpone_max = 2;
  h.cfg().ref_early_debt = 1;
  env.write_ctrl();
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_4X);
  run_mixed_traffic(env, ops, 64, 30, (seed + 12) * 977, "refresh-phase traffic");
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_1X);
  h.cfg().ref_postpone_max = 8;
  h.cfg().ref_early_debt = 2;
  env.write_ctrl();

  // refresh off, then on again with the debt of the pause
  h.cfg().ref_en = 0;
  env.write_ctrl();
  before = counts(h);
  run_mixed_traffic(env, ops / 2, 16, 50, (seed + 13) * 977, "refresh-phase traffic");
  if (counts(h).ref_pb + counts(h).ref_ab != before.ref_pb + before.ref_ab) h.error("refresh issued while off");
  h.cfg().ref_en = 1;
  env.write_ctrl();
  run_mixed_traffic(env, ops / 2, 16, 50, (seed + 14) * 977, "refresh-phase traffic");

  // refresh management on one bank of each channel, below the pull-in count
  if (h.build().rfm) {
    before = counts(h);
    h.cfg().rfm_threshold = 24;
    env.write_ctrl();
    for (int ch = 0; ch < kChannels; ++ch) hammer_bank(env, ch, static_cast<unsigned>(ch), 120);
    if (counts(h).rfm == before.rfm) h.error("no RFMpb at a threshold of 24");
    h.wait_until([&] { return env.credits_home(); }, 4000, "credits after the RFM phase");
    CtrlCfg reset_cfg = h.io().ctrl_default();
    h.cfg().rfm_threshold = reset_cfg.rfm_threshold;
    env.write_ctrl();
  }

  env.finish();
  Counts total = counts(h);
  std::printf("cov_refresh: REFpb %llu, REFab %llu, RFMpb %llu\n", static_cast<unsigned long long>(total.ref_pb),
              static_cast<unsigned long long>(total.ref_ab), static_cast<unsigned long long>(total.rfm));
}
