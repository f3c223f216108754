#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct Phase {
  const char* name;
  int read_percent;
  int reuse_percent;
  int ready_percent;
  int wbeat_gap_percent;
  int wbeat_gap_max;
  unsigned rows;
};

}  // namespace

// Upstream backpressure and queue limits: read data and write responses
// held for long stretches so that credits run out, late write beats, a
// write-heavy load with low drain marks and a short age limit, and settings
// at the ends of their ranges for the page policy and the drain.
LBN_TEST(cov_backpressure) {
  TopEnv env(h);
  env.bring_up();
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 400));

  const std::vector<Phase> phases = {
      {"stalled read data and responses", 70, 20, 4, 10, 3, 32},
      {"late write beats", 30, 30, 90, 80, 24, 16},
      {"writes on a few lines", 20, 80, 60, 20, 6, 4},
      {"reads on a few lines", 80, 80, 50, 20, 6, 4},
  };
  const CtrlCfg reset_cfg = h.io().ctrl_default();

  int index = 0;
  for (const Phase& phase : phases) {
    // settings at the ends of their ranges, changed on idle channels
    CtrlCfg& cfg = h.cfg();
    cfg.wq_high_mark = index % 2 ? 4 : reset_cfg.wq_high_mark;
    cfg.wq_low_mark = index % 2 ? 1 : reset_cfg.wq_low_mark;
    cfg.wq_age_max = index % 2 ? 24 : reset_cfg.wq_age_max;
    cfg.drain_max = index == 2 ? 1 : reset_cfg.drain_max;
    cfg.streak_max = index == 3 ? 1 : reset_cfg.streak_max;
    cfg.page_idle_close = index == 0 ? 0 : index == 1 ? 255 : reset_cfg.page_idle_close;
    env.write_ctrl();

    std::vector<std::unique_ptr<MixedSource>> sources;
    for (int ch = 0; ch < kChannels; ++ch) {
      sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 7919 + 131 * index + ch, ops,
                                                      phase.rows));
      MixedSource* source = sources.back().get();
      source->read_percent = phase.read_percent;
      source->reuse_percent = phase.reuse_percent;
      source->gap_max = 0;
      Upstream& up = h.up(ch);
      up.rdata_ready_percent = phase.ready_percent;
      up.wrsp_ready_percent = phase.ready_percent;
      up.wbeat_gap_percent = phase.wbeat_gap_percent;
      up.wbeat_gap_max = phase.wbeat_gap_max;
      up.generator = [source](UpOp& op) { return source->next(op); };
    }

    uint64_t exhausted = 0;
    h.wait_until(
        [&] {
          for (int ch = 0; ch < kChannels; ++ch) {
            const Upstream& up = h.up(ch);
            if (up.read_credits() == 0 || up.write_credits() == 0) ++exhausted;
          }
          for (const auto& source : sources) {
            if (!source->done()) return false;
          }
          return env.quiet();
        },
        400 * ops + 50000, phase.name);
    h.wait_until([&] { return env.credits_home(); }, 4 * static_cast<uint64_t>(cfg.wq_age_max) + 2000,
                 "every write to reach the device");
    std::printf("cov_backpressure: %s, %llu channel-cycles without a credit\n", phase.name,
                static_cast<unsigned long long>(exhausted));
    for (int ch = 0; ch < kChannels; ++ch) {
      Upstream& up = h.up(ch);
      up.generator = nullptr;
      up.rdata_ready_percent = 100;
      up.wrsp_ready_percent = 100;
      up.wbeat_gap_percent = 0;
    }
    ++index;
  }

  h.cfg() = reset_cfg;
  env.write_ctrl();
  env.finish();
}
