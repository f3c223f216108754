#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "read_breakdown.h"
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
  double worst_utilization = 1.0;
  int worst_channel = 0;
  double in_flight = 0.0;
};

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

  RunFigures run;
  run.in_flight = in_flight.mean();
  std::array<std::vector<uint32_t>, 2> pooled;
  for (int ch = 0; ch < channels; ++ch) {
    ChannelFigures figures;
    const UpstreamStats& stats = h.up(ch).stats();
    for (int cls = 0; cls < 2; ++cls) {
      const std::vector<uint32_t>& all = stats.class_latency[cls];
      std::vector<uint32_t> samples(all.begin() + static_cast<std::ptrdiff_t>(before[ch][cls]), all.end());
      if (samples.size() != trace.reads[cls]) {
        h.error("ch" + std::to_string(ch) + ": " + label + ": " + std::to_string(samples.size()) + " " +
                (cls ? "critical" : "ordinary") + " reads completed, the trace holds " +
                std::to_string(trace.reads[cls]));
      }
      figures.latency[cls] = summarize_latency(samples);
      pooled[cls].insert(pooled[cls].end(), samples.begin(), samples.end());
    }
    figures.utilization = env.meter().utilization(ch);
    std::printf("%s ch%d: critical %llu reads %s, ordinary %llu reads %s, utilization %s\n", label.c_str(), ch,
                static_cast<unsigned long long>(figures.latency[kCritical].count),
                latency_text(figures.latency[kCritical]).c_str(),
                static_cast<unsigned long long>(figures.latency[kOrdinary].count),
                latency_text(figures.latency[kOrdinary]).c_str(), percent(figures.utilization).c_str());
    if (figures.utilization < run.worst_utilization) {
      run.worst_utilization = figures.utilization;
      run.worst_channel = ch;
    }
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
  std::printf("RESULT qos %s: critical %s, ordinary %s (cycles, all channels), utilization %s (worst channel %d), "
              "%.1f reads in flight on average\n",
              label.c_str(), latency_text(run.pooled[kCritical]).c_str(),
              latency_text(run.pooled[kOrdinary]).c_str(), percent(run.worst_utilization).c_str(),
              run.worst_channel, run.in_flight);
  return run;
}

// Latency targets on the run with priority on, utilization against the run
// with priority off, each on every channel. A floor of 0 sets no floor.
void check_targets(Harness& h, const ClassTrace& trace, const RunFigures& on, const RunFigures& off, double floor) {
  double worst_mean = 0.0;
  double worst_p99 = 0.0;
  double worst_drop = -1.0;
  int mean_channel = 0;
  int p99_channel = 0;
  int drop_channel = 0;

  for (size_t ch = 0; ch < on.channel.size(); ++ch) {
    const LatencySummary& critical = on.channel[ch].latency[kCritical];
    const LatencySummary& ordinary = on.channel[ch].latency[kOrdinary];
    std::string who = "ch" + std::to_string(ch) + ": " + trace.name + ": ";
    if (!critical.count || !ordinary.count) {
      h.error(who + "a class has no completed read, so the latency targets cannot be checked");
      continue;
    }

    double mean = critical.mean / ordinary.mean;
    double p99 = static_cast<double>(critical.p99) / static_cast<double>(ordinary.p99);
    double drop = off.channel[ch].utilization - on.channel[ch].utilization;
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
    if (drop > 0.02) {
      h.error(who + "utilization " + percent(on.channel[ch].utilization) + " with priority on, " +
              percent(off.channel[ch].utilization) + " with priority off, more than 2 points lower");
    }
    if (on.channel[ch].utilization < floor) {
      h.error(who + "utilization " + percent(on.channel[ch].utilization) + " with priority on is below " +
              percent(floor));
    }

    if (mean > worst_mean) {
      worst_mean = mean;
      mean_channel = static_cast<int>(ch);
    }
    if (p99 > worst_p99) {
      worst_p99 = p99;
      p99_channel = static_cast<int>(ch);
    }
    if (drop > worst_drop) {
      worst_drop = drop;
      drop_channel = static_cast<int>(ch);
    }
  }

  const char* name = trace.name.c_str();
  std::printf("RESULT qos %s critical mean latency %.2f of the ordinary mean (worst channel %d), target <= 0.50\n",
              name, worst_mean, mean_channel);
  std::printf("RESULT qos %s critical p99 latency %.2f of the ordinary p99 (worst channel %d), target <= 0.75\n", name,
              worst_p99, p99_channel);
  std::printf("RESULT qos %s utilization %.1f points lower with priority on (worst channel %d), target <= 2.0\n",
              name, 100.0 * worst_drop, drop_channel);
  if (floor > 0.0) {
    std::printf("RESULT qos %s utilization with priority on %s (worst channel %d), target >= %s\n", name,
                percent(on.worst_utilization).c_str(), on.worst_channel, percent(floor).c_str());
  }
}

// The trace with one read in +share critical, priority off and then on.
void run_pair(Harness& h, const std::string& trace_name, double floor) {
  TopEnv env(h);
  int channels = static_cast<int>(h.options().get("channels", kChannels));
  int period = static_cast<int>(std::max<int64_t>(1, h.options().get("share", 8)));
  InFlightMeter in_flight(h, channels);
  ReadBreakdown breakdown(h);
  h.add_observer(&in_flight);
  h.add_observer(&breakdown);
  env.bring_up();
  ClassTrace trace = mark_critical(env, trace_name, period);

  RunFigures off = run_trace(env, in_flight, breakdown, trace, channels, false);
  RunFigures on = run_trace(env, in_flight, breakdown, trace, channels, true);
  check_targets(h, trace, on, off, floor);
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
  env.bring_up();

  for (int period : periods) {
    ClassTrace trace = mark_critical(env, trace_name, period);
    run_trace(env, in_flight, breakdown, trace, channels, false);
    run_trace(env, in_flight, breakdown, trace, channels, true);
  }
}
