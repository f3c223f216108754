#include <algorithm>
#include <cstdio>
#include <vector>

#include "frfcfs.h"
#include "harness.h"
#include "lbn_regs.h"
#include "read_window.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct TraceResult {
  double worst_utilization = 1.0;
  int worst_channel = 0;
};

// Runs one trace on the first channels with the slice always ready, then
// prints the data-bus utilization and bytes per activate of each channel.
TraceResult run_measured(TopEnv& env, const char* name, int channels) {
  Harness& h = env.h();
  std::vector<TraceRequest> trace = env.trace(name);
  uint64_t limit = static_cast<uint64_t>(h.options().get("limit", 60 * trace.size() + 20000));

  // channel counters around the run, read on an idle channel
  const uint32_t counters[3] = {LBN_CHN_CNT_ACT, LBN_CHN_CNT_RD_LINE, LBN_CHN_CNT_WR_LINE};
  std::vector<std::array<uint32_t, 3>> before(channels);
  bool counted = h.build().counters;
  for (int ch = 0; ch < channels && counted; ++ch) {
    for (int i = 0; i < 3; ++i) before[ch][i] = env.read_reg(LBN_CHN(ch) + counters[i]);
  }

  env.meter().start();
  env.feed(trace, channels);
  h.wait_until([&] { return env.fed(channels) && env.quiet(); }, limit, std::string(name) + " trace to complete");
  env.finish();
  env.meter().stop();

  for (int ch = 0; ch < channels && counted; ++ch) {
    const BusMeter::Channel& c = env.meter().channel(ch);
    const uint64_t seen[3] = {c.acts, c.read_lines, c.write_lines};
    for (int i = 0; i < 3; ++i) {
      uint32_t delta = env.read_reg(LBN_CHN(ch) + counters[i]) - before[ch][i];
      if (delta != static_cast<uint32_t>(seen[i])) {
        char text[128];
        std::snprintf(text, sizeof text, "ch%d: counter at 0x%02x moved by %u over the trace, %llu commands seen", ch,
                      counters[i], delta, static_cast<unsigned long long>(seen[i]));
        h.error(text);
      }
    }
  }

  TraceResult result;
  for (int ch = 0; ch < channels; ++ch) {
    const BusMeter::Channel& c = env.meter().channel(ch);
    double utilization = env.meter().utilization(ch);
    std::printf("%s ch%d: %llu lines in %llu cycles, utilization %s, %llu ACT, %.1f B per ACT, %llu refreshes\n", name,
                ch, static_cast<unsigned long long>(c.read_lines + c.write_lines),
                static_cast<unsigned long long>(c.last_atom - c.first_atom + 1), percent(utilization).c_str(),
                static_cast<unsigned long long>(c.acts), env.meter().bytes_per_act(ch),
                static_cast<unsigned long long>(c.refreshes));
    if (utilization < result.worst_utilization) {
      result.worst_utilization = utilization;
      result.worst_channel = ch;
    }
  }
  return result;
}

void check_utilization(Harness& h, const char* what, const TraceResult& result, double target) {
  std::printf("RESULT %s utilization %s (worst channel %d), target >= %s\n", what,
              percent(result.worst_utilization).c_str(), result.worst_channel, percent(target).c_str());
  if (result.worst_utilization < target) {
    h.error(std::string(what) + " utilization " + percent(result.worst_utilization) + " on ch" +
            std::to_string(result.worst_channel) + " is below the target of " + percent(target));
  }
}

// Refresh and RFM commands of one channel, for the latency samples.
class MaintenanceLog : public Observer {
 public:
  explicit MaintenanceLog(int ch) : ch_(ch) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (ch != ch_) return;
    bool all = cmd.op == RowOp::REFAB;
    if (all || cmd.op == RowOp::REFPB || cmd.op == RowOp::RFMPB) events_.push_back({cycle, all, cmd.bank});
  }

  // no refresh of the bank in [since, start), and none of any bank in [start, end]
  bool quiet(unsigned bank, uint64_t since, uint64_t start, uint64_t end) const {
    for (const Event& e : events_) {
      if (e.cycle >= start && e.cycle <= end) return false;
      if (e.cycle >= since && e.cycle < start && (e.all || e.bank == bank)) return false;
    }
    return true;
  }

 private:
  struct Event {
    uint64_t cycle;
    bool all;
    unsigned bank;
  };
  int ch_;
  std::vector<Event> events_;
};

}  // namespace

LBN_TEST(perf_streaming) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  env.bring_up();
  TraceResult result = run_measured(env, "streaming", channels);
  check_utilization(h, "streaming read", result, 0.88);
}

// Uniform random reads over the whole array, a stream of its own for each
// channel. The target is taken on the mean of the channels, because the
// figure of one channel over one window moves by a few points with the
// stream drawn.
LBN_TEST(perf_gups) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  env.preload_reads();
  env.feed(env.streams("gups"), channels);
  env.bring_up();
  ReadWindow plan = read_window(h);
  WindowFigures figures = measure_window(env, channels, plan, plan.warmup);

  for (int ch = 0; ch < channels; ++ch) {
    const BusMeter::Channel& c = env.meter().channel(ch);
    std::printf("gups ch%d: %llu lines in %llu cycles, utilization %s, %llu ACT, %llu bank refreshes of %llu due\n",
                ch, static_cast<unsigned long long>(c.read_lines + c.write_lines),
                static_cast<unsigned long long>(plan.window), percent(figures.utilization[ch]).c_str(),
                static_cast<unsigned long long>(c.acts), static_cast<unsigned long long>(figures.refreshes[ch]),
                static_cast<unsigned long long>(kBanks * plan.due));
  }
  std::printf("RESULT uniform random 128 B read utilization %s (mean of %d channels over %llu cycles after %llu), "
              "target >= 60.0%%\n",
              percent(figures.mean_utilization).c_str(), channels, static_cast<unsigned long long>(plan.window),
              static_cast<unsigned long long>(plan.warmup));
  if (figures.mean_utilization < 0.60) {
    h.error("uniform random 128 B read utilization " + percent(figures.mean_utilization) +
            ", mean of the channels, is below the target of 60.0%");
  }
  env.stop_feed();
  env.finish();
}

// The 44%-write particle mix with the slice always ready. No target is set for it.
LBN_TEST(perf_particle) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  env.bring_up();
  TraceResult result = run_measured(env, "particle", channels);
  std::printf("RESULT particle mix utilization %s (worst channel %d), no target\n",
              percent(result.worst_utilization).c_str(), result.worst_channel);
}

// Bytes per activate of the controller against full-window FR-FCFS on the
// stream that the controller accepted, with arrivals at the accepting cycles.
LBN_TEST(perf_spmv) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  env.bring_up();
  run_measured(env, "spmv", channels);

  FrFcfsPolicy policy(h.timing(), h.cfg());
  double worst = 1e9;
  int worst_channel = 0;
  for (int ch = 0; ch < channels; ++ch) {
    std::vector<FrFcfsRequest> stream;
    for (const auto& arrival : env.model().arrivals(ch)) stream.push_back({arrival.cycle, arrival.write, arrival.addr});
    FrFcfsResult reference = policy.run(stream);
    if (reference.read_lines + reference.write_lines != stream.size()) {
      h.error("ch" + std::to_string(ch) + ": the FR-FCFS model did not finish the stream");
      continue;
    }
    double rtl = env.meter().bytes_per_act(ch);
    double ratio = reference.bytes_per_act() > 0 ? rtl / reference.bytes_per_act() : 0.0;
    std::printf("spmv ch%d: %.1f B per ACT, FR-FCFS %.1f B per ACT (%llu ACT, utilization %s), ratio %s\n", ch, rtl,
                reference.bytes_per_act(), static_cast<unsigned long long>(reference.acts),
                percent(reference.utilization()).c_str(), percent(ratio).c_str());
    if (ratio < worst) {
      worst = ratio;
      worst_channel = ch;
    }
  }
  std::printf("RESULT spmv bytes per activate %s of FR-FCFS (worst channel %d), target >= 95.0%%\n",
              percent(worst).c_str(), worst_channel);
  if (worst < 0.95) {
    h.error("SPMV-like bytes per activate " + percent(worst) + " of the FR-FCFS model on ch" +
            std::to_string(worst_channel) + " is below the target of 95%");
  }
}

// Reads to a closed bank of an otherwise idle channel, power-down off so that
// no exit is counted: request handshake to the first data beat. A sample is
// left out when a refresh or RFM command falls between the request and the
// data, or its bank was still inside tRFCpb or tRFMpb at the request, because
// the target is stated for the read path alone.
LBN_TEST(perf_latency) {
  TopEnv env(h);
  int samples = static_cast<int>(h.options().get("samples", 32));
  env.bring_up();
  h.cfg().pd_en = 0;
  env.write_ctrl();

  // An idle channel pulls refreshes in until every bank is at the pull-in limit, and
  // samples taken in that burst mostly meet a refresh, so the burst is let pass first.
  h.step(static_cast<uint64_t>(h.options().get("settle", 3000)));
  MaintenanceLog maintenance(0);
  h.add_observer(&maintenance);

  DeviceModel& device = h.device(0);
  const Timing& t = h.timing();
  uint64_t base = static_cast<uint64_t>((t.t_rcd_rd + t.t_rl + 1) / 2);
  uint64_t target = base + 10;
  uint64_t busy_cycles = static_cast<uint64_t>((std::max(t.t_rfc_pb, t.t_rfm_pb) + 1) / 2);
  unsigned rows = std::min(64u, env.data_rows());

  std::vector<uint64_t> clean;
  int disturbed = 0;
  uint64_t worst_disturbed = 0;
  for (int i = 0; i < samples; ++i) {
    unsigned bank = static_cast<unsigned>((i * 3) % kBanks);
    uint32_t line = make_line(static_cast<unsigned>((i * 7) % rows), bank, static_cast<unsigned>(i % 4));
    h.wait_until([&] { return env.quiet() && !device.bank_open(bank) && !device.power_down(); }, 5000,
                 "bank " + std::to_string(bank) + " to close");
    h.step(4 + i % 3);
    size_t before = env.model().reads_done(0).size();
    env.push(0, env.make_read(line));
    h.wait_until([&] { return env.model().reads_done(0).size() > before; }, 2000, "read data");
    const TxnReadRecord& record = env.model().reads_done(0).back();
    uint64_t latency = record.first_beat_cycle - record.req_cycle;
    bool quiet = maintenance.quiet(bank, record.req_cycle > busy_cycles ? record.req_cycle - busy_cycles : 0,
                                   record.req_cycle, record.first_beat_cycle);
    if (quiet) {
      clean.push_back(latency);
    } else {
      ++disturbed;
      worst_disturbed = std::max(worst_disturbed, latency);
    }
    if (h.verbose()) {
      std::printf("latency: line 0x%06x request %llu first beat %llu, %llu cycles%s\n", line,
                  static_cast<unsigned long long>(record.req_cycle),
                  static_cast<unsigned long long>(record.first_beat_cycle), static_cast<unsigned long long>(latency),
                  quiet ? "" : ", refresh in the way");
    }
  }
  env.finish();

  std::printf("latency: %d of %d samples met a refresh or RFM and are left out, the worst of them %llu cycles\n",
              disturbed, samples, static_cast<unsigned long long>(worst_disturbed));
  if (clean.size() < static_cast<size_t>(samples) / 2) {
    h.error("fewer than half of the latency samples were free of refresh");
    return;
  }
  std::sort(clean.begin(), clean.end());
  std::printf("RESULT closed-bank read latency min %llu median %llu max %llu cycles over %zu reads, "
              "%llu after tRCD + RL (%llu cycles), target <= 10\n",
              static_cast<unsigned long long>(clean.front()), static_cast<unsigned long long>(clean[clean.size() / 2]),
              static_cast<unsigned long long>(clean.back()), clean.size(),
              static_cast<unsigned long long>(clean.back() > base ? clean.back() - base : 0),
              static_cast<unsigned long long>(base));
  if (clean.back() > target) {
    h.error("closed-bank read latency " + std::to_string(clean.back()) + " cycles exceeds " + std::to_string(target) +
            " (tRCD + RL + 10 cycles)");
  }
}
