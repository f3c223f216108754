#include <algorithm>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

int pick(std::mt19937_64& rng, int low, int high) { return low + static_cast<int>(rng() % (high - low + 1)); }

// every interval shorter than the reset set, with RL 16 and WL 10
Timing short_set(const Timing& base) {
  Timing t = base;
  t.t_rcd_rd = 10;
  t.t_rcd_wr = 4;
  t.t_rp = 10;
  t.t_ras = 20;
  t.t_rc = 31;
  t.t_rrd = 1;
  t.t_faw = 9;
  t.t_wtr = 2;
  t.t_rtp = 3;
  t.t_wr = 14;
  t.t_rrefd = 5;
  t.t_mrd = 6;
  t.t_xp = 5;
  t.t_rfc_pb = 170;
  t.t_rfc_ab = 240;
  t.t_rfm_pb = 120;
  t.t_xs = 250;
  t.t_rl = 16;
  t.t_wl = 10;
  return t;
}

// A legal set drawn around the reset set, each interval either shorter or
// longer. WL stays at 9 or above, because dfi_t_wrdata is at most
// floor((WL - 1) / 2).
Timing random_set(std::mt19937_64& rng, const Timing& base, bool keep_latencies) {
  Timing t = base;
  bool shorter = rng() % 2;
  auto vary = [&](int value, int low) {
    return shorter ? pick(rng, std::max(low, value / 2), value) : pick(rng, value, value + value / 2 + 2);
  };
  t.t_rcd_rd = vary(base.t_rcd_rd, 1);
  t.t_rcd_wr = vary(base.t_rcd_wr, 1);
  t.t_rp = vary(base.t_rp, 1);
  t.t_ras = vary(base.t_ras, 1);
  t.t_rc = std::max(vary(base.t_rc, 1), t.t_ras + t.t_rp);
  t.t_rrd = vary(base.t_rrd, 1);
  t.t_faw = std::max(vary(base.t_faw, 1), 4 * t.t_rrd);
  t.t_wtr = vary(base.t_wtr, 1);
  t.t_rtp = vary(base.t_rtp, 1);
  t.t_rtrs = pick(rng, 0, base.t_rtrs + 2);
  t.t_rrefd = vary(base.t_rrefd, 1);
  t.t_mrd = vary(base.t_mrd, 1);
  t.t_xp = vary(base.t_xp, 1);
  t.t_rfc_pb = vary(base.t_rfc_pb, 6);
  t.t_rfc_ab = vary(base.t_rfc_ab, 6);
  t.t_rfm_pb = vary(base.t_rfm_pb, 6);
  t.t_xs = vary(base.t_xs, 6);
  t.t_refi_pb = pick(rng, base.t_refi_pb - 100, base.t_refi_pb + 40);
  t.t_refi = 8 * t.t_refi_pb + pick(rng, 0, 6);
  if (!keep_latencies) {
    t.t_rl = pick(rng, base.t_rl, base.t_rl + 4);
    t.t_wl = pick(rng, base.t_wl, base.t_wl + 3);
    t.t_wr = pick(rng, base.t_wr - 4, base.t_wr + 6);
  }
  return t;
}

// The sets applied here are shorter than the reference part, and a random set
// may refresh less often, so every device models a faster part that each set
// of the run meets. Called before the apply of each set.
void fit_part(Harness& h, const Timing& set) {
  for (int ch = 0; ch < kChannels; ++ch) {
    DeviceModel& device = h.device(ch);
    device.set_part(part_for(set, device.tck_fs(), device.part()));
  }
}

// Mixed traffic on every channel that runs while the test steps.
class Traffic {
 public:
  Traffic(TopEnv& env, uint64_t seed, uint64_t ops, unsigned rows, int gap_max) : env_(env) {
    for (int ch = 0; ch < kChannels; ++ch) {
      sources_.push_back(std::make_unique<MixedSource>(env, seed * 7919 + static_cast<uint64_t>(ch), ops, rows));
      MixedSource* source = sources_.back().get();
      source->gap_max = gap_max;
      env.h().up(ch).generator = [source](UpOp& op) { return source->next(op); };
    }
  }

  bool done() const {
    for (const auto& source : sources_) {
      if (!source->done()) return false;
    }
    return true;
  }

  void finish(uint64_t limit) {
    env_.h().wait_until([this] { return done() && env_.quiet(); }, limit, "the traffic to complete");
    for (int ch = 0; ch < kChannels; ++ch) env_.h().up(ch).generator = nullptr;
  }

 private:
  TopEnv& env_;
  std::vector<std::unique_ptr<MixedSource>> sources_;
};

// Every read line's first RD on the DFI, per channel, with the device's RL.
class ReadStarts : public Observer {
 public:
  struct Start {
    uint64_t cycle;
    int slot;
    int rl;
  };

  explicit ReadStarts(Harness& h) : h_(h) {}

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    if (read && (event.cmd.col & 3) == 0) starts[ch].push_back({cycle, slot, h_.device(ch).read_latency()});
  }

  std::array<std::vector<Start>, kChannels> starts;

 private:
  Harness& h_;
};

// The first read line after a restart returns alone: the next line starts no
// earlier than two cycles after its settle cycle, which follows its beat 1.
void check_alone(Harness& h, const ReadStarts& reads, int ch, uint64_t after, const std::string& what) {
  const auto& starts = reads.starts[ch];
  auto first = std::find_if(starts.begin(), starts.end(), [&](const ReadStarts::Start& s) { return s.cycle > after; });
  std::string who = "ch" + std::to_string(ch) + ": ";
  if (first == starts.end() || first + 1 == starts.end()) {
    h.error(who + "fewer than two read lines after the " + what + ", so the first cannot be checked");
    return;
  }
  uint64_t beat1 = first->cycle + 1 + static_cast<uint64_t>((first->rl + first->slot + 2 + 1) / 2) + 1;
  if ((first + 1)->cycle < beat1 + 3) {
    h.error(who + "read line started in cycle " + std::to_string((first + 1)->cycle) + " behind the first line after the " +
            what + ", whose beat 1 is due in cycle " + std::to_string(beat1));
  }
}

// An update ends at its last write, or after the cycle that follows the load
// when nothing is written.
void check_first_line_alone(Harness& h, const ReadStarts& reads, const ApplyRecord& record) {
  for (int ch = 0; ch < kChannels; ++ch) {
    const UpdateRecord& update = record.channel[ch];
    uint64_t end = update.writes.empty() ? record.load_cycle + 1 : update.writes.back().cycle;
    check_alone(h, reads, ch, end, "update");
  }
}

uint64_t traffic_limit(uint64_t ops) { return 300 * ops + 100000; }

}  // namespace

// Saturating mixed traffic on every channel, with an apply of a set with
// shorter intervals and RL 16, WL 10 in the middle, and the reset set applied
// again later.
LBN_TEST(tset_directed) {
  TopEnv env(h);
  env.bring_up();
  ReadStarts reads(h);
  h.add_observer(&reads);
  const Timing base = h.timing();
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1200));
  for (int ch = 0; ch < kChannels; ++ch) {
    h.up(ch).rdata_ready_percent = 100;
    h.up(ch).wrsp_ready_percent = 100;
  }
  Traffic traffic(env, h.options().seed, ops, std::min(16u, env.data_rows()), 0);

  h.step(static_cast<uint64_t>(h.options().get("apply_at", 3000)));
  fit_part(h, short_set(base));
  ApplyRecord record = env.apply_timing(short_set(base));
  env.print_apply(record);
  env.check_apply(record);
  h.step(1500);
  check_first_line_alone(h, reads, record);

  if (!traffic.done()) {
    ApplyRecord back = env.apply_timing(base);
    env.print_apply(back);
    env.check_apply(back);
  } else {
    h.error("the traffic ended before the second apply; raise +ops");
  }
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// Applies of random legal sets at random points of a random mixed run.
// +keep_latencies leaves RL, WL and tWR as they are.
LBN_TEST(tset_random) {
  TopEnv env(h);
  env.bring_up();
  const Timing base = h.timing();
  const Options& options = h.options();
  uint64_t ops = static_cast<uint64_t>(options.get("ops", 3000));
  int applies = static_cast<int>(options.get("applies", 5));
  bool keep_latencies = options.has("keep_latencies");
  int backpressure = static_cast<int>(options.get("backpressure", 20));
  for (int ch = 0; ch < kChannels; ++ch) {
    h.up(ch).rdata_ready_percent = 100 - backpressure;
    h.up(ch).wrsp_ready_percent = 100 - backpressure;
  }
  std::mt19937_64 rng(options.seed * 104729 + 3);
  Traffic traffic(env, options.seed, ops, std::min(static_cast<unsigned>(options.get("rows", 48)), env.data_rows()),
                  static_cast<int>(options.get("gap_max", 4)));

  int done = 0;
  for (int k = 0; k < applies && !traffic.done(); ++k) {
    h.step(200 + rng() % 2000);
    if (traffic.done()) break;
    Timing next = random_set(rng, base, keep_latencies);
    if (rng() % 4 == 0) next = base;
    std::printf("%llu: apply %d: %s\n", static_cast<unsigned long long>(h.cycle()), k, timing_text(next).c_str());
    fit_part(h, next);
    ApplyRecord record = env.apply_timing(next);
    env.print_apply(record);
    env.check_apply(record);
    ++done;
  }
  traffic.finish(traffic_limit(ops));
  env.finish();
  std::printf("tset_random: %d applies\n", done);
  if (done < applies) h.error("the traffic ended after " + std::to_string(done) + " applies; raise +ops");
}

// A PHY training request on one channel meets an apply of the short set:
// raised just before the APPLY write (+when=0), right after it while the
// channels quiesce (+when=1), or at the channel's first update write (+when=2).
LBN_TEST(tset_training) {
  TopEnv env(h);
  env.bring_up();
  ReadStarts reads(h);
  h.add_observer(&reads);
  const Options& options = h.options();
  int when = static_cast<int>(options.get("when", 1));
  int ch = static_cast<int>(options.get("train_ch", 3));
  int window = static_cast<int>(options.get("window", 300));
  uint64_t ops = static_cast<uint64_t>(options.get("ops", 1000));
  Timing next = short_set(h.timing());
  if (options.has("keep_latencies")) {
    next.t_rl = h.timing().t_rl;
    next.t_wl = h.timing().t_wl;
    next.t_wr = h.timing().t_wr;
  }
  fit_part(h, next);
  Traffic traffic(env, options.seed, ops, std::min(32u, env.data_rows()), 1);
  h.step(2000);

  struct Trigger : Observer {
    Harness* harness = nullptr;
    int ch = 0;
    int window = 0;
    bool armed = false;
    uint64_t cycle = 0;
    void on_dfi_row(int channel, uint64_t now, int, const RowCmd& cmd) override {
      if (!armed || channel != ch || cmd.op != RowOp::MRW || !harness->device(ch).update_loaded()) return;
      harness->phy(ch).request_training(window);
      armed = false;
      cycle = now;
    }
  } trigger;
  trigger.harness = &h;
  trigger.ch = ch;
  trigger.window = window;
  h.add_observer(&trigger);

  if (when == 0) {
    h.phy(ch).request_training(window);
    h.step(2);
    env.h().start_apply(next);
  } else if (when == 1) {
    env.h().start_apply(next);
    h.phy(ch).request_training(window);
  } else {
    trigger.armed = true;
    env.h().start_apply(next);
  }
  ApplyRecord record = env.h().finish_apply();
  env.print_apply(record);
  if (when == 2) {
    if (trigger.armed) {
      h.error("no update write on ch" + std::to_string(ch) + " to raise the training request at");
    } else {
      std::printf("training requested on ch%d at its first update write in cycle %llu\n", ch,
                  static_cast<unsigned long long>(trigger.cycle));
    }
  }
  env.check_apply(record);
  h.wait_until([&] { return !h.phy(ch).training_busy(); }, 20000, "the training window to close");
  if (h.phy(ch).training_results().empty()) h.error("the training window was never acknowledged");
  h.step(1500);
  for (const auto& result : h.phy(ch).training_results()) {
    std::printf("training on ch%d: requested %llu, acknowledged %llu, released %llu\n", ch,
                static_cast<unsigned long long>(result.request_cycle),
                static_cast<unsigned long long>(result.ack_cycle),
                static_cast<unsigned long long>(result.ack_drop_cycle));
    check_alone(h, reads, ch, result.ack_drop_cycle, "training window");
  }
  check_first_line_alone(h, reads, record);
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// APPLY written while every channel initializes. The update is served after
// the initialization's own mode-register writes, which carry the old set.
LBN_TEST(tset_during_init) {
  TopEnv env(h);
  Timing next = short_set(h.timing());
  if (h.options().has("keep_latencies")) {
    next.t_rl = h.timing().t_rl;
    next.t_wl = h.timing().t_wl;
    next.t_wr = h.timing().t_wr;
  }
  fit_part(h, next);
  h.start_init();
  h.step(static_cast<uint64_t>(h.options().get("apply_at", 200)));
  bool busy = true;
  for (int ch = 0; ch < kChannels; ++ch) busy &= h.up(ch).init_busy();
  if (!busy) h.error("initialization ended before the apply could be requested");
  h.start_apply(next);
  ApplyRecord record = h.finish_apply(200000);
  env.print_apply(record);
  h.finish_init();
  for (int ch = 0; ch < kChannels; ++ch) {
    const auto& writes = record.channel[ch].writes;
    if (!writes.empty() && writes.front().cycle <= h.device(ch).last_init_mrw_cycle()) {
      h.error("ch" + std::to_string(ch) + ": an update write came before the MR_REF write of initialization");
    }
  }
  env.check_apply(record);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 600));
  Traffic traffic(env, h.options().seed, ops, std::min(32u, env.data_rows()), 2);
  traffic.finish(traffic_limit(ops));
  env.finish();
}

// Applies that change each of RL, WL and tWR alone, in pairs and all
// together, each followed by traffic.
LBN_TEST(tset_writes) {
  TopEnv env(h);
  env.bring_up();
  const Timing base = h.timing();
  std::vector<Timing> sets;
  for (unsigned mask = 1; mask < 8; ++mask) {
    Timing t = base;
    if (mask & 1) t.t_rl = base.t_rl + 1 + static_cast<int>(mask % 3);
    if (mask & 2) t.t_wl = base.t_wl + 1;
    if (mask & 4) t.t_wr = base.t_wr + 2;
    sets.push_back(t);
    sets.push_back(base);
  }
  uint64_t seed = h.options().seed;
  for (const Timing& next : sets) {
    ApplyRecord record = env.apply_timing(next);
    env.print_apply(record);
    env.check_apply(record);
    run_mixed_traffic(env, 60, std::min(16u, env.data_rows()), 50, seed, "traffic after an apply");
    seed += kChannels;
  }
  env.finish();
}

// An apply of the active set and one that changes intervals only write no
// mode register.
LBN_TEST(tset_no_change) {
  TopEnv env(h);
  env.bring_up();
  Timing base = h.timing();
  Timing intervals = short_set(base);
  intervals.t_rl = base.t_rl;
  intervals.t_wl = base.t_wl;
  intervals.t_wr = base.t_wr;
  fit_part(h, intervals);
  uint64_t seed = h.options().seed;
  for (const Timing& next : {base, intervals, intervals, base}) {
    ApplyRecord record = env.apply_timing(next);
    env.print_apply(record);
    env.check_apply(record);
    run_mixed_traffic(env, 100, std::min(16u, env.data_rows()), 55, seed, "traffic after an apply");
    seed += kChannels;
  }
  env.finish();
}
