#include <algorithm>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "regmap.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// counts DFI commands that show a low-power entry
class EntryWatch : public Observer {
 public:
  int power_down = 0;
  int self_refresh = 0;
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)ch;
    (void)cycle;
    (void)slot;
    if (cmd.op == RowOp::PDE) ++power_down;
    if (cmd.op == RowOp::SRE) ++self_refresh;
  }
};

// Longer command intervals drawn from the seed. The refresh fields, RL, WL
// and tWR are kept, because the device model takes them at other moments.
Timing next_timing(std::mt19937_64& rng, const Timing& base, const Timing& now) {
  auto pick = [&](int low, int span) { return low + static_cast<int>(rng() % (span + 1)); };
  Timing t = now;
  t.t_rcd_rd = pick(base.t_rcd_rd, 6);
  t.t_rcd_wr = pick(base.t_rcd_wr, 8);
  t.t_rp = pick(base.t_rp, 6);
  t.t_ras = pick(base.t_ras, 8);
  t.t_rc = std::max(base.t_rc, t.t_ras + t.t_rp) + pick(0, 4);
  t.t_rrd = pick(base.t_rrd, 4);
  t.t_faw = std::max(base.t_faw, 4 * t.t_rrd) + pick(0, 12);
  t.t_wtr = pick(base.t_wtr, 4);
  t.t_rtp = pick(base.t_rtp, 4);
  t.t_rtrs = pick(base.t_rtrs, 2);
  t.t_rrefd = pick(base.t_rrefd, 4);
  t.t_xp = pick(base.t_xp, 4);
  t.t_xs = pick(base.t_xs, 40);
  return t;
}

}  // namespace

// Random traffic on every channel with training windows, timing-set applies
// and power-state requests laid over it at random times.
LBN_TEST(rand_maint) {
  TopEnv env(h);
  const Options& options = h.options();
  uint64_t ops = static_cast<uint64_t>(options.get("ops", 1500));
  uint64_t event_gap = static_cast<uint64_t>(options.get("event_gap", 250));
  int backpressure = static_cast<int>(options.get("backpressure", 30));
  unsigned kinds = static_cast<unsigned>(options.get("events", 7));
  env.bring_up();
  EntryWatch entries;
  h.add_observer(&entries);
  const Timing base = h.timing();
  std::mt19937_64 rng(options.seed * 2654435761ull + 77);

  // traffic
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<MixedSource>(env, options.seed * 15485863 + static_cast<uint64_t>(ch), ops,
                                                    static_cast<unsigned>(options.get("rows", std::min(64u, env.data_rows())))));
    MixedSource* source = sources.back().get();
    source->reuse_percent = static_cast<int>(options.get("reuse_percent", 25));
    source->gap_max = static_cast<int>(options.get("gap_max", 8));
    Upstream& up = h.up(ch);
    up.rdata_ready_percent = 100 - backpressure;
    up.wrsp_ready_percent = 100 - backpressure;
    up.generator = [source](UpOp& op) { return source->next(op); };
  }
  auto traffic_done = [&] {
    for (const auto& source : sources) {
      if (!source->done()) return false;
    }
    return true;
  };

  // The training window stays under the limit that the refresh debt sets,
  // taken at four times the refresh rate and in controller cycles.
  int window_max = (h.cfg().ref_postpone_max - 2) * 8 * (base.t_refi_pb / 4) / 2;
  int trainings = 0;
  int applies = 0;
  int power_requests = 0;
  uint64_t limit = static_cast<uint64_t>(options.get("limit", 150 * ops + 60000));
  uint64_t start = h.cycle();

  while (!(traffic_done() && env.quiet())) {
    if (h.cycle() - start > limit) {
      h.error("time-out waiting for traffic with maintenance events to complete");
      break;
    }
    h.step(1 + rng() % (2 * event_gap));
    if (traffic_done()) {
      // The patrol keeps a read in flight on some channel most of the time,
      // so the channels would be seen idle only by chance. It stops with the
      // traffic.
      if (h.cfg().scrub_en) {
        h.cfg().scrub_en = 0;
        env.write_ctrl();
      }
      continue;
    }

    // +events is a mask of the kinds: 1 training, 2 apply, 4 power request
    unsigned kind = static_cast<unsigned>(rng() % 4);
    if (!((kinds >> std::min(kind, 2u)) & 1)) continue;
    switch (kind) {
      case 0: {
        int ch = static_cast<int>(rng() % kChannels);
        if (h.phy(ch).training_busy() || window_max < 16) break;
        int window = 16 + static_cast<int>(rng() % static_cast<uint64_t>(window_max * 3 / 4));
        std::printf("%llu: training window of %d cycles on ch%d\n", static_cast<unsigned long long>(h.cycle()), window,
                    ch);
        h.phy(ch).request_training(window);
        ++trainings;
        break;
      }
      case 1: {
        Timing next = next_timing(rng, base, h.timing());
        std::printf("%llu: timing-set apply\n", static_cast<unsigned long long>(h.cycle()));
        unsigned target = (env.read_reg(LBN_TSET_STATUS) & LBN_TSET_STATUS_ACTIVE_MASK) ? 0 : 1;
        for (const auto& [addr, value] : regmap::timing_writes(target, next)) {
          env.write_reg(addr, value);
          if (h.verbose()) {
            std::printf("%llu: wrote 0x%08x to 0x%04x\n", static_cast<unsigned long long>(h.cycle()), value, addr);
          }
        }
        h.timing() = looser_timing(h.timing(), next);
        h.apply_model_settings();
        env.write_reg(LBN_TSET_CTRL, (target << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK);
        h.wait_until(
            [&] {
              uint32_t status = h.apb_read(LBN_TSET_STATUS);
              bool active = (status & LBN_TSET_STATUS_ACTIVE_MASK) != 0;
              return !(status & LBN_TSET_STATUS_BUSY_MASK) && active == (target == 1);
            },
            60000, "timing-set apply under traffic");
        std::printf("%llu: timing-set apply done\n", static_cast<unsigned long long>(h.cycle()));
        h.timing() = next;
        h.apply_model_settings();
        ++applies;
        break;
      }
      default: {
        PwrState state = rng() % 2 ? PWR_SELF_REF : PWR_POWER_DOWN;
        bool by_register = rng() % 2;
        std::printf("%llu: %s requested %s\n", static_cast<unsigned long long>(h.cycle()),
                    state == PWR_SELF_REF ? "self-refresh" : "power-down", by_register ? "in PSTATE_REQ" : "on the port");
        if (by_register) {
          env.write_reg(LBN_PSTATE_REQ, state);
        } else {
          h.io().set_pwr_req(state);
        }
        h.step(100 + rng() % (2 * event_gap));
        if (by_register) {
          env.write_reg(LBN_PSTATE_REQ, PWR_ACTIVE);
        } else {
          h.io().set_pwr_req(PWR_ACTIVE);
        }
        ++power_requests;
        break;
      }
    }
  }

  h.wait_until(
      [&] { return h.training_idle(); },
      20000, "training windows to close");
  env.finish();

  uint64_t reads = 0;
  for (int ch = 0; ch < kChannels; ++ch) reads += env.model().stats(ch).reads_done;
  std::printf("rand_maint: %llu reads, %d training windows, %d timing-set applies, %d power requests, "
              "%d PDE and %d SRE\n",
              static_cast<unsigned long long>(reads), trainings, applies, power_requests, entries.power_down,
              entries.self_refresh);
  if (!reads) h.error("rand_maint: no read completed");
  bool missing = ((kinds & 1) && !trainings) || ((kinds & 2) && !applies) || ((kinds & 4) && !power_requests);
  if (missing) h.error("rand_maint: a kind of event was never laid over the traffic");
}
