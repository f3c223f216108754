#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "read_breakdown.h"
#include "read_window.h"
#include "regmap.h"
#include "test_registry.h"
#include "top_env.h"
#include "upstream.h"

using namespace lbn;

namespace {

enum { kOrdinary = 0, kCritical = 1 };

// reads accepted and not yet answered, averaged over the cycles of a run
class InFlightMeter : public Observer {
 public:
  InFlightMeter(Harness& h, int channels) : h_(h), channels_(channels) {}

  void start() {
    running_ = true;
    cycles_ = 0;
    sum_ = 0;
  }
  void stop() { running_ = false; }
  double mean() const { return cycles_ ? double(sum_) / double(cycles_ * channels_) : 0.0; }

  void on_cycle_end(uint64_t cycle) override {
    (void)cycle;
    if (!running_) return;
    ++cycles_;
    for (int ch = 0; ch < channels_; ++ch) sum_ += h_.up(ch).outstanding_reads();
  }

 private:
  Harness& h_;
  int channels_;
  bool running_ = false;
  uint64_t cycles_ = 0;
  uint64_t sum_ = 0;
};

struct ChannelFigures {
  std::array<LatencySummary, 2> latency;
  double utilization = 0.0;
};

struct RunFigures {
  std::vector<ChannelFigures> channel;
  std::array<LatencySummary, 2> pooled;
  double mean_utilization = 0.0;
  double in_flight = 0.0;
};

using ClassSamples = std::vector<std::array<std::vector<uint32_t>, 2>>;

// A trace with every period-th read marked critical (every read at period 1)
// and its read count per class. +reads_only drops the writes of the trace.
struct ClassTrace {
  std::string name;
  std::vector<TraceRequest> requests;
  std::array<uint64_t, 2> reads{};
};

ClassTrace mark_critical(TopEnv& env, const std::string& trace, int period) {
  ClassTrace out;
  bool reads_only = env.h().options().has("reads_only");
  out.name = trace + (reads_only ? " reads only" : "") + (period == 1 ? " all reads" : " 1/" + std::to_string(period));
  out.requests = env.trace(trace);
  if (reads_only) {
    out.requests.erase(std::remove_if(out.requests.begin(), out.requests.end(),
                                      [](const TraceRequest& request) { return request.write; }),
                       out.requests.end());
  }
  uint64_t count = 0;
  for (TraceRequest& request : out.requests) {
    if (request.write) continue;
    request.critical = ++count % static_cast<uint64_t>(period) == 0;
    ++out.reads[request.critical ? kCritical : kOrdinary];
  }
  return out;
}

std::string latency_text(const LatencySummary& l) {
  if (!l.count) return "none";
  char text[96];
  std::snprintf(text, sizeof text, "mean %.1f p99 %llu max %llu", l.mean, static_cast<unsigned long long>(l.p99),
                static_cast<unsigned long long>(l.max));
  return text;
}

std::string priority_text(Harness& h, bool priority) {
  return std::string(priority ? "priority on" : "priority off") + ", RUN_MAX " + std::to_string(h.cfg().qos_run_max);
}

// Prints the latency of each class, the shares of the latency and the
// utilization of each channel and of all channels, and returns them.
RunFigures report_run(const std::string& label, const ClassSamples& samples, const std::vector<double>& utilization,
                      double in_flight, const ReadBreakdown& breakdown, const std::string& span) {
  int channels = static_cast<int>(samples.size());
  RunFigures run;
  run.in_flight = in_flight;
  std::array<std::vector<uint32_t>, 2> pooled;
  for (int ch = 0; ch < channels; ++ch) {
    ChannelFigures figures;
    for (int cls = 0; cls < 2; ++cls) {
      figures.latency[cls] = summarize_latency(samples[ch][cls]);
      pooled[cls].insert(pooled[cls].end(), samples[ch][cls].begin(), samples[ch][cls].end());
    }
    figures.utilization = utilization[ch];
    std::printf("%s ch%d: critical %llu reads %s, ordinary %llu reads %s, utilization %s\n", label.c_str(), ch,
                static_cast<unsigned long long>(figures.latency[kCritical].count),
                latency_text(figures.latency[kCritical]).c_str(),
                static_cast<unsigned long long>(figures.latency[kOrdinary].count),
                latency_text(figures.latency[kOrdinary]).c_str(), percent(figures.utilization).c_str());
    run.mean_utilization += figures.utilization / channels;
    run.channel.push_back(figures);
  }

  // latency shares in cycles, per read from DRAM
  std::array<ReadBreakdown::Shares, 2> shares{};
  uint64_t forwarded = 0;
  for (int ch = 0; ch < channels; ++ch) {
    for (int cls = kCritical; cls >= kOrdinary; --cls) {
      std::printf("%s ch%d: %s shares: %s\n", label.c_str(), ch, cls ? "critical" : "ordinary",
                  ReadBreakdown::text(breakdown.shares(ch, cls)).c_str());
      shares[cls].add(breakdown.shares(ch, cls));
    }
    forwarded += breakdown.forwarded(ch);
  }
  for (int cls = kCritical; cls >= kOrdinary; --cls) {
    std::printf("RESULT qos %s: %s shares: %s (cycles, all channels)\n", label.c_str(),
                cls ? "critical" : "ordinary", ReadBreakdown::text(shares[cls]).c_str());
  }
  if (forwarded) {
    std::printf("%s: %llu reads answered without a line of their own\n", label.c_str(),
                static_cast<unsigned long long>(forwarded));
  }

  for (int cls = 0; cls < 2; ++cls) run.pooled[cls] = summarize_latency(pooled[cls]);
  std::printf("RESULT qos %s: critical %s, ordinary %s (cycles, all channels), utilization %s (mean of %d channels%s), "
              "%.1f reads in flight on average\n",
              label.c_str(), latency_text(run.pooled[kCritical]).c_str(),
              latency_text(run.pooled[kOrdinary]).c_str(), percent(run.mean_utilization).c_str(), channels,
              span.c_str(), run.in_flight);
  return run;
}

// Runs the trace on the first channels with PRIO_EN set as given and the
// slice always ready, and collects the latency of each class from the reads
// of this run alone.
RunFigures run_trace(TopEnv& env, InFlightMeter& in_flight, ReadBreakdown& breakdown, const ClassTrace& trace,
                     int channels, bool priority) {
  Harness& h = env.h();
  std::string label = trace.name + ", " + priority_text(h, priority);
  uint64_t limit = static_cast<uint64_t>(h.options().get("limit", 60 * trace.requests.size() + 20000));

  h.cfg().qos_en = priority ? 1 : 0;
  env.write_ctrl();

  // Every run starts after the same idle time, because an idle channel pulls
  // refreshes in, and a run that starts before that has ended meets them early.
  h.step(static_cast<uint64_t>(h.options().get("settle", 3000)));

  std::vector<std::array<size_t, 2>> before(channels);
  for (int ch = 0; ch < channels; ++ch) {
    for (int cls = 0; cls < 2; ++cls) before[ch][cls] = h.up(ch).stats().class_latency[cls].size();
  }

  env.meter().start();
  in_flight.start();
  breakdown.start();
  env.feed(trace.requests, channels);
  h.wait_until([&] { return env.fed(channels) && env.quiet(); }, limit, label + " to complete");
  breakdown.stop();
  in_flight.stop();
  env.finish();
  env.meter().stop();

  ClassSamples samples(channels);
  std::vector<double> utilization(channels);
  for (int ch = 0; ch < channels; ++ch) {
    for (int cls = 0; cls < 2; ++cls) {
      const std::vector<uint32_t>& all = h.up(ch).stats().class_latency[cls];
      samples[ch][cls].assign(all.begin() + static_cast<std::ptrdiff_t>(before[ch][cls]), all.end());
      if (samples[ch][cls].size() != trace.reads[cls]) {
        h.error("ch" + std::to_string(ch) + ": " + label + ": " + std::to_string(samples[ch][cls].size()) + " " +
                (cls ? "critical" : "ordinary") + " reads completed, the trace holds " +
                std::to_string(trace.reads[cls]));
      }
    }
    utilization[ch] = env.meter().utilization(ch);
  }
  return report_run(label, samples, utilization, in_flight.mean(), breakdown, "");
}

struct Phase {
  bool priority = true;
  int period = 8;
};

// Writes QOS_CTRL alone, because the refresh settings must not be written
// while the channels are busy.
void write_priority(TopEnv& env, bool priority) {
  Harness& h = env.h();
  h.cfg().qos_en = priority ? 1 : 0;
  for (const auto& [addr, value] : regmap::ctrl_writes(h.cfg())) {
    if (addr == LBN_QOS_CTRL) env.write_reg(addr, value);
  }
  h.apply_model_settings();
}

// Sends a trace with a stream per channel from the end of initialization on
// and measures one window for each phase in turn, with the priority and the
// share of critical reads of that phase, so that the channels are never idle.
std::vector<RunFigures> run_windows(TopEnv& env, InFlightMeter& in_flight, ReadBreakdown& breakdown,
                                    const std::string& trace_name, const TraceStreams& streams,
                                    const std::vector<Phase>& phases, int channels) {
  Harness& h = env.h();
  int period = phases.front().period;
  std::array<uint64_t, kChannels> reads{};
  env.before_offer = [&](int ch, TraceRequest& request) {
    if (!request.write) request.critical = ++reads[ch] % static_cast<uint64_t>(period) == 0;
  };
  env.preload_reads();
  env.feed(streams, channels);
  env.bring_up();
  ReadWindow plan = read_window(h);
  std::string span = " over " + std::to_string(plan.window) + " cycles";

  std::vector<RunFigures> runs;
  for (size_t i = 0; i < phases.size(); ++i) {
    period = phases[i].period;
    write_priority(env, phases[i].priority);
    std::string label = trace_name + (period == 1 ? " all reads" : " 1/" + std::to_string(period)) + ", " +
                        priority_text(h, phases[i].priority);
    WindowFigures window = measure_window(
        env, channels, plan, i ? plan.change : plan.warmup,
        [&] {
          in_flight.start();
          breakdown.start();
        },
        [&] {
          breakdown.stop();
          in_flight.stop();
        });
    ClassSamples samples(window.latency.begin(), window.latency.begin() + channels);
    std::vector<double> utilization(window.utilization.begin(), window.utilization.begin() + channels);
    runs.push_back(report_run(label, samples, utilization, in_flight.mean(), breakdown, span));
  }
  env.stop_feed();
  env.finish();
  env.before_offer = nullptr;
  return runs;
}

// Latency targets on the run with priority on, on every channel. The
// utilization targets, against the run with priority off and the floor, are
// taken on the mean of the channels, because the windows of a trace with a
// stream per channel see other parts of each stream, and the figure of one
// channel over one window moves by a few points with the part it sees. A
// floor of 0 sets no floor.
void check_targets(Harness& h, const std::string& trace_name, const RunFigures& on, const RunFigures& off,
                   double floor) {
  double worst_mean = 0.0;
  double worst_p99 = 0.0;
  double worst_drop = -1.0;
  int mean_channel = 0;
  int p99_channel = 0;
  int drop_channel = 0;
  double drop = off.mean_utilization - on.mean_utilization;

  for (size_t ch = 0; ch < on.channel.size(); ++ch) {
    const LatencySummary& critical = on.channel[ch].latency[kCritical];
    const LatencySummary& ordinary = on.channel[ch].latency[kOrdinary];
    std::string who = "ch" + std::to_string(ch) + ": " + trace_name + ": ";
    if (!critical.count || !ordinary.count) {
      h.error(who + "a class has no completed read, so the latency targets cannot be checked");
      continue;
    }

    double mean = critical.mean / ordinary.mean;
    double p99 = static_cast<double>(critical.p99) / static_cast<double>(ordinary.p99);
    double channel_drop = off.channel[ch].utilization - on.channel[ch].utilization;
    char text[160];
    if (mean > 0.5) {
      std::snprintf(text, sizeof text, "critical mean %.1f is %.2f of the ordinary mean %.1f, target <= 0.50",
                    critical.mean, mean, ordinary.mean);
      h.error(who + text);
    }
    if (p99 > 0.75) {
      std::snprintf(text, sizeof text, "critical p99 %llu is %.2f of the ordinary p99 %llu, target <= 0.75",
                    static_cast<unsigned long long>(critical.p99), p99,
                    static_cast<unsigned long long>(ordinary.p99));
      h.error(who + text);
    }
    if (mean > worst_mean) {
      worst_mean = mean;
      mean_channel = static_cast<int>(ch);
    }
    if (p99 > worst_p99) {
      worst_p99 = p99;
      p99_channel = static_cast<int>(ch);
    }
    if (channel_drop > worst_drop) {
      worst_drop = channel_drop;
      drop_channel = static_cast<int>(ch);
    }
  }

  const char* name = trace_name.c_str();
  std::printf("RESULT qos %s critical mean latency %.2f of the ordinary mean (worst channel %d), target <= 0.50\n",
              name, worst_mean, mean_channel);
  std::printf("RESULT qos %s critical p99 latency %.2f of the ordinary p99 (worst channel %d), target <= 0.75\n", name,
              worst_p99, p99_channel);
  std::printf("RESULT qos %s utilization %.1f points lower with priority on (mean of %zu channels, %.1f on channel "
              "%d), target <= 2.0\n",
              name, 100.0 * drop, on.channel.size(), 100.0 * worst_drop, drop_channel);
  if (drop > 0.02) {
    h.error(trace_name + ": utilization " + percent(on.mean_utilization) + " with priority on, " +
            percent(off.mean_utilization) + " with priority off, mean of " + std::to_string(on.channel.size()) +
            " channels, more than 2 points lower");
  }
  if (floor > 0.0) {
    std::printf("RESULT qos %s utilization with priority on %s (mean of %zu channels), target >= %s\n", name,
                percent(on.mean_utilization).c_str(), on.channel.size(), percent(floor).c_str());
    if (on.mean_utilization < floor) {
      h.error(trace_name + ": utilization " + percent(on.mean_utilization) + " with priority on, mean of " +
              std::to_string(on.channel.size()) + " channels, is below " + percent(floor));
    }
  }
}

// A trace with a stream per channel reads the whole array and is measured
// over windows of one stream, a trace without them over whole runs.
bool windowed(const TraceStreams& streams) { return streams[0].front().channel >= 0; }

// The trace with one read in +share critical, priority off and then on.
void run_pair(Harness& h, const std::string& trace_name, double floor) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  int period = static_cast<int>(std::max<int64_t>(1, h.options().get("share", 8)));
  InFlightMeter in_flight(h, channels);
  ReadBreakdown breakdown(h);
  h.add_observer(&in_flight);
  h.add_observer(&breakdown);

  TraceStreams streams = env.streams(trace_name);
  if (windowed(streams)) {
    std::vector<RunFigures> runs =
        run_windows(env, in_flight, breakdown, trace_name, streams, {{false, period}, {true, period}}, channels);
    std::string name = trace_name + (period == 1 ? " all reads" : " 1/" + std::to_string(period));
    check_targets(h, name, runs[1], runs[0], floor);
    return;
  }
  env.bring_up();
  ClassTrace trace = mark_critical(env, trace_name, period);
  RunFigures off = run_trace(env, in_flight, breakdown, trace, channels, false);
  RunFigures on = run_trace(env, in_flight, breakdown, trace, channels, true);
  check_targets(h, trace.name, on, off, floor);
}

}  // namespace

LBN_TEST(qos_gups) { run_pair(h, "gups", 0.60); }

LBN_TEST(qos_particle) { run_pair(h, "particle", 0.0); }

// One read in 32, 8 and 2 critical, then every read, each with priority off
// and on, or the shares given by +shares (32,8 for example). Only completion
// is checked.
LBN_TEST(qos_share_sweep) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  std::string trace_name = h.options().get_string("trace", "gups");
  std::vector<int> periods;
  std::string shares = h.options().get_string("shares", "32,8,2,1");
  for (size_t start = 0; start < shares.size();) {
    size_t end = std::min(shares.find(',', start), shares.size());
    int period = std::atoi(shares.substr(start, end - start).c_str());
    if (period < 1) {
      h.error("+shares=" + shares + " holds a share that is not a whole number of reads of at least 1");
      return;
    }
    periods.push_back(period);
    start = end + 1;
  }
  InFlightMeter in_flight(h, channels);
  ReadBreakdown breakdown(h);
  h.add_observer(&in_flight);
  h.add_observer(&breakdown);

  TraceStreams streams = env.streams(trace_name);
  if (windowed(streams)) {
    std::vector<Phase> phases;
    for (int period : periods) {
      phases.push_back({false, period});
      phases.push_back({true, period});
    }
    run_windows(env, in_flight, breakdown, trace_name, streams, phases, channels);
    return;
  }
  env.bring_up();
  for (int period : periods) {
    ClassTrace trace = mark_critical(env, trace_name, period);
    run_trace(env, in_flight, breakdown, trace, channels, false);
    run_trace(env, in_flight, breakdown, trace, channels, true);
  }
}
