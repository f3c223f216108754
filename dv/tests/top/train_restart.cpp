#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct ReadLine {
  uint32_t line = 0;
  int slot = 0;
  uint64_t rd_cycle = 0;
  int beats = 0;
  std::array<uint64_t, 2> beat_cycle{};
  std::array<bool, 2> lost{};
};

// Read lines of every channel on the DFI in issue order, with the cycles of
// their beats. A beat in a cycle marked as stray belongs to no line.
class LineWatch : public Observer {
 public:
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    if (!event.line_valid || event.atom != 0) return;
    if (event.cmd.op != ColOp::RD && event.cmd.op != ColOp::RDA) return;
    ReadLine line;
    line.line = event.line;
    line.slot = slot;
    line.rd_cycle = cycle;
    lines[ch].push_back(line);
  }

  void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) override {
    (void)data;
    (void)check;
    beat(ch, cycle, false);
  }

  void on_dfi_rddata_lost(int ch, uint64_t cycle) override { beat(ch, cycle, true); }

  std::array<std::vector<ReadLine>, kChannels> lines;
  std::array<std::set<uint64_t>, kChannels> stray_cycles;
  std::array<int, kChannels> unowned{};

 private:
  void beat(int ch, uint64_t cycle, bool lost) {
    if (stray_cycles[ch].count(cycle)) return;
    size_t& next = next_[ch];
    while (next < lines[ch].size() && lines[ch][next].beats == 2) ++next;
    if (next == lines[ch].size()) {
      ++unowned[ch];
      return;
    }
    ReadLine& line = lines[ch][next];
    line.beat_cycle[line.beats] = cycle;
    line.lost[line.beats] = lost;
    ++line.beats;
  }

  std::array<size_t, kChannels> next_{};
};

// Reads of distinct lines, banks first, then line columns, then rows. Past
// the last line of the rows the walk starts over.
class DistinctReads {
 public:
  DistinctReads(TopEnv& env, unsigned rows) : env_(env), rows_(std::max(1u, rows)) {}

  bool next(UpOp& op) {
    if (paused) return false;
    unsigned index = count_++ % (rows_ * kBanks * 4);
    op = env_.make_read(make_line(index / (kBanks * 4), index % kBanks, index / kBanks % 4));
    return true;
  }

  bool paused = false;

 private:
  TopEnv& env_;
  unsigned rows_;
  unsigned count_ = 0;
};

std::vector<int> parse_list(const std::string& text) {
  std::vector<int> values;
  size_t start = 0;
  while (start <= text.size()) {
    size_t comma = text.find(',', start);
    if (comma == std::string::npos) comma = text.size();
    std::string item = text.substr(start, comma - start);
    if (item.empty() || item.find_first_not_of("0123456789") != std::string::npos) return {};
    values.push_back(std::stoi(item));
    start = comma + 1;
  }
  return values;
}

class TrainRestart {
 public:
  explicit TrainRestart(Harness& h) : h_(h), env_(h) {
    h_.add_observer(&watch_);
    unsigned mask = static_cast<unsigned>(h_.options().get("channels", 0x04));
    for (int ch = 0; ch < kChannels; ++ch) {
      if ((mask >> ch) & 1) channels_.push_back(ch);
    }
    if (channels_.empty()) fail("+channels selects no channel");
    gap_ = static_cast<uint64_t>(h_.options().get("gap", 1500));
    window_ = static_cast<int>(h_.options().get("window", 300));
  }

  // Training windows under traffic, each ending with the next PHY latency of
  // +latencies. Channel i takes the list rotated by i.
  void windows() {
    const int start = static_cast<int>(h_.options().get("start_latency", 0));
    const std::vector<int> latencies = latency_list("latencies", "7");
    const int count = static_cast<int>(h_.options().get("windows", static_cast<int64_t>(latencies.size())));
    const std::string traffic = h_.options().get_string("traffic", "read");
    if (traffic != "read" && traffic != "mixed") fail("+traffic takes read or mixed");
    bring_up(start, std::max(start, *std::max_element(latencies.begin(), latencies.end())));

    std::array<std::vector<int>, kChannels> after{};
    for (size_t i = 0; i < channels_.size(); ++i) {
      std::vector<int>& list = after[channels_[i]];
      for (size_t k = 0; k < latencies.size(); ++k) list.push_back(latencies[(k + i) % latencies.size()]);
      h_.phy(channels_[i]).set_training_read_latencies(list);
    }
    std::printf("train_restart: %zu channels, %s traffic, PHY latency %d, then %d windows of %d cycles\n",
                channels_.size(), traffic.c_str(), start, count, window_);

    std::vector<std::unique_ptr<MixedSource>> sources;
    for (int ch : channels_) {
      sources.push_back(std::make_unique<MixedSource>(env_, h_.options().seed * 977 + static_cast<uint64_t>(ch),
                                                      ~0ull, env_.data_rows()));
      MixedSource* source = sources.back().get();
      if (traffic == "read") {
        source->read_percent = 100;
        source->gap_max = 0;
      }
      h_.up(ch).generator = [source](UpOp& op) { return source->next(op); };
    }
    h_.step(gap_);
    for (int w = 0; w < count; ++w) {
      train_all(static_cast<size_t>(w) + 1);
      h_.step(gap_);
    }
    stop_traffic();

    for (int ch : channels_) {
      const std::vector<TrainingResult>& results = h_.phy(ch).training_results();
      if (results.size() != static_cast<size_t>(count)) {
        fail("ch" + std::to_string(ch) + " ran " + std::to_string(results.size()) + " training windows of " +
             std::to_string(count));
      }
      for (size_t w = 0; w < results.size(); ++w) {
        check_alone(ch, results[w], after[ch][w % after[ch].size()], "window " + std::to_string(w));
      }
      if (rd_fault(ch)) h_.error("ch" + std::to_string(ch) + ": CHN_IRQ_STATUS.RD_FAULT set with no PHY fault");
      if (watch_.unowned[ch]) h_.error("ch" + std::to_string(ch) + ": read beats with no read line outstanding");
    }
    if (h_.failed()) throw TestFailure(h_.failure());
    env_.finish();
  }

  // A lost or stray beat on the first read line after a training window.
  void fault_after_window() {
    const std::string fault = h_.options().get_string("fault", "beat0");
    const unsigned mask = fault == "beat0" ? 1u : fault == "beat1" ? 2u : fault == "both" ? 3u : fault == "stray" ? 4u : 0u;
    if (!mask) fail("+fault takes beat0, beat1, both or stray");
    const int start = static_cast<int>(h_.options().get("start_latency", 0));
    const int latency = static_cast<int>(h_.options().get("latency", 5));
    if (mask == 4 && latency < 1) fail("a stray beat inside the window needs a PHY latency of 1 or more");
    bring_up(start, std::max(start, latency));
    for (int ch : channels_) h_.phy(ch).set_training_read_latencies({latency});
    std::printf("train_restart_fault: %zu channels, PHY latency %d, then %d after the window, %s on the first line\n",
                channels_.size(), start, latency, fault.c_str());

    start_distinct();
    h_.step(gap_);

    std::array<size_t, kChannels> done_from{};
    std::array<size_t, kChannels> lines_from{};
    std::array<bool, kChannels> armed{};
    std::array<bool, kChannels> marked{};
    std::array<uint64_t, kChannels> ack_cycle{};
    for (int ch : channels_) {
      allow_flags(ch, true);
      done_from[ch] = env_.model().reads_done(ch).size();
      h_.phy(ch).request_training(window_);
    }

    // The drop is armed inside the window, so it falls on the first read
    // line after it. A stray beat is marked before it arrives.
    h_.wait_until(
        [&] {
          bool all = true;
          for (int ch : channels_) {
            if (!armed[ch] && h_.io().phymstr_ack(ch)) {
              armed[ch] = true;
              ack_cycle[ch] = h_.cycle();
              lines_from[ch] = watch_.lines[ch].size();
              h_.phy(ch).drop_line_after_gap(mask, 0);
            }
            if (armed[ch] && !marked[ch] && watch_.lines[ch].size() > lines_from[ch]) {
              marked[ch] = true;
              if (mask & 4) watch_.stray_cycles[ch].insert(beat0_due(watch_.lines[ch][lines_from[ch]]) + latency - 1);
            }
            all &= marked[ch];
          }
          return all;
        },
        static_cast<uint64_t>(window_) + 40000, "the first read line after the training window");
    h_.step(gap_);
    stop_traffic();

    for (int ch : channels_) {
      std::string who = "ch" + std::to_string(ch) + ": ";
      if (h_.phy(ch).faults_pending()) fail(who + "the PHY never applied the fault");
      const std::vector<ReadLine>& lines = watch_.lines[ch];
      const ReadLine& first = lines[lines_from[ch]];
      if (h_.phy(ch).gap_drop_rd_cycle() != first.rd_cycle) {
        fail(who + "the fault did not fall on the first read line after the window");
      }
      std::printf("train_restart_fault: ch%d window acknowledged in cycle %llu, first line 0x%06x RD in cycle %llu "
                  "slot %d\n",
                  ch, static_cast<unsigned long long>(ack_cycle[ch]), first.line,
                  static_cast<unsigned long long>(first.rd_cycle), first.slot);
      check_flags(ch, done_from[ch], lines_from[ch], {first.line}, "a fault on the first line after the window");
      if (!rd_fault(ch)) h_.error(who + "CHN_IRQ_STATUS.RD_FAULT not set after the fault");
    }
    if (h_.failed()) throw TestFailure(h_.failure());
    clean_batch("after the recovery");
    env_.finish();
  }

  // The PHY latency changes outside a training window: one read fault at the
  // first line with the new latency. A shorter latency is taken while no read
  // is in flight, because the PHY returns lines in issue order.
  void change_outside() {
    const int start = static_cast<int>(h_.options().get("start_latency", 0));
    const int latency = static_cast<int>(h_.options().get("latency", 7));
    if (latency == start) fail("+latency must differ from +start_latency");
    bring_up(start, std::max(start, latency));
    std::printf("latency_change_outside: %zu channels, PHY latency %d, then %d %s\n", channels_.size(), start,
                latency, latency > start ? "inside the stream" : "with no read in flight");

    start_distinct();
    h_.step(gap_);
    std::array<size_t, kChannels> done_from{};
    std::array<size_t, kChannels> lines_from{};
    if (latency < start) {
      pause_distinct(true);
      h_.wait_until(
          [&] {
            for (int ch : channels_) {
              if (!env_.model().quiet(ch) || h_.phy(ch).reads_in_flight()) return false;
            }
            return true;
          },
          40000, "the reads in flight to return");
    }
    for (int ch : channels_) {
      allow_flags(ch, true);
      done_from[ch] = env_.model().reads_done(ch).size();
      lines_from[ch] = watch_.lines[ch].size();
      h_.phy(ch).set_extra_read_latency(latency);
    }
    pause_distinct(false);
    h_.step(gap_);
    stop_traffic();

    // beat 0 of the first line with the new latency arrives early, at the
    // expected cycle plus the lower latency, or is missed at its due cycle,
    // which is taken as a fault in the next cycle
    for (int ch : channels_) {
      std::string who = "ch" + std::to_string(ch) + ": ";
      const std::vector<ReadLine>& lines = watch_.lines[ch];
      if (lines.size() <= lines_from[ch]) fail(who + "no read line after the change");
      const ReadLine& first = lines[lines_from[ch]];
      uint64_t fault = beat0_due(first) + static_cast<uint64_t>(std::min(start, latency)) + (latency > start ? 1 : 0);
      std::set<uint32_t> expected;
      for (size_t i = lines_from[ch]; i < lines.size() && lines[i].rd_cycle <= fault + 1; ++i) {
        expected.insert(lines[i].line);
      }
      std::printf("latency_change_outside: ch%d first line 0x%06x RD in cycle %llu, fault in cycle %llu, %zu lines "
                  "started up to the block\n",
                  ch, first.line, static_cast<unsigned long long>(first.rd_cycle),
                  static_cast<unsigned long long>(fault), expected.size());
      check_flags(ch, done_from[ch], lines_from[ch], expected, "the latency change");
      if (!rd_fault(ch)) h_.error(who + "CHN_IRQ_STATUS.RD_FAULT not set after the latency change");
      if (watch_.unowned[ch]) h_.error(who + "read beats with no read line outstanding");
    }
    if (h_.failed()) throw TestFailure(h_.failure());
    clean_batch("at the new latency");
    env_.finish();
  }

 private:
  [[noreturn]] void fail(const std::string& text) {
    h_.error(text);
    throw TestFailure(text);
  }

  std::vector<int> latency_list(const char* name, const char* fallback) {
    std::vector<int> list = parse_list(h_.options().get_string(name, fallback));
    if (list.empty()) fail(std::string("+") + name + " takes a comma-separated list of cycle counts");
    return list;
  }

  // The recovery wait is raised to cover the longest PHY latency, so that no
  // late beat of a faulted line arrives after the recovery.
  void bring_up(int start, int longest) {
    env_.bring_up();
    h_.cfg().rd_timeout = static_cast<int>(h_.options().get("rd_timeout", 64));
    if (longest > h_.cfg().rd_timeout) fail("every PHY latency must be within rd_timeout");
    env_.write_ctrl();
    Timing timing = h_.timing();
    timing.dfi_t_rdlat_max = std::min(31, std::max(timing.dfi_t_rdlat_max, 16 + longest));
    if (timing.dfi_t_rdlat_max != h_.timing().dfi_t_rdlat_max) env_.apply_timing(timing);
    for (int ch : channels_) {
      if (!watch_.lines[ch].empty()) fail("read lines went out before the PHY latency was set");
      h_.phy(ch).set_extra_read_latency(start);
      env_.write_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_RD_FAULT_MASK);
    }
  }

  uint64_t beat0_due(const ReadLine& line) const {
    return line.rd_cycle + 1 + static_cast<uint64_t>((h_.timing().t_rl + line.slot + 3) / 2);
  }

  bool rd_fault(int ch) { return (env_.read_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS) & LBN_CHN_IRQ_RD_FAULT_MASK) != 0; }

  void allow_flags(int ch, bool allow) {
    h_.up(ch).allow_read_error = allow;
    env_.model().allow_any_error_flag(ch, allow);
  }

  void start_distinct() {
    for (int ch : channels_) {
      if (!reads_[ch]) reads_[ch] = std::make_unique<DistinctReads>(env_, env_.data_rows());
      DistinctReads* source = reads_[ch].get();
      h_.up(ch).generator = [source](UpOp& op) { return source->next(op); };
    }
  }

  void pause_distinct(bool paused) {
    for (int ch : channels_) reads_[ch]->paused = paused;
  }

  void stop_traffic() {
    for (int ch : channels_) h_.up(ch).generator = nullptr;
    env_.wait_quiet(80000, "the traffic to complete");
    h_.wait_until([&] { return env_.credits_home(); }, 4 * static_cast<uint64_t>(h_.cfg().wq_age_max) + 2000,
                  "every write to reach the device");
  }

  void train_all(size_t results) {
    for (int ch : channels_) h_.phy(ch).request_training(window_);
    h_.wait_until(
        [&] {
          for (int ch : channels_) {
            if (h_.phy(ch).training_results().size() < results) return false;
          }
          return true;
        },
        static_cast<uint64_t>(window_) + 40000, "the training windows to end");
  }

  // The first read line after the window returns alone: the next RD goes
  // two cycles after its settle cycle at the earliest.
  void check_alone(int ch, const TrainingResult& result, int latency, const std::string& what) {
    const std::vector<ReadLine>& lines = watch_.lines[ch];
    size_t index = 0;
    while (index < lines.size() && lines[index].rd_cycle < result.ack_cycle) ++index;
    std::string who = "ch" + std::to_string(ch) + " " + what + ": ";
    if (index + 1 >= lines.size()) fail(who + "fewer than two read lines after the window");
    const ReadLine& first = lines[index];
    const ReadLine& next = lines[index + 1];
    if (first.beats != 2 || first.lost[0] || first.lost[1]) fail(who + "the first line after the window lost a beat");
    int64_t offset = static_cast<int64_t>(first.beat_cycle[0]) - static_cast<int64_t>(beat0_due(first));
    if (offset != latency) {
      fail(who + "the PHY returned the first line " + std::to_string(offset) + " cycles late, not " +
           std::to_string(latency));
    }
    uint64_t earliest = first.beat_cycle[1] + 3;
    std::printf("train_restart: ch%d %s, ACK %llu to %llu, first line RD %llu, beats %llu and %llu (%lld late), "
                "next RD %llu, earliest %llu\n",
                ch, what.c_str(), static_cast<unsigned long long>(result.ack_cycle),
                static_cast<unsigned long long>(result.ack_drop_cycle), static_cast<unsigned long long>(first.rd_cycle),
                static_cast<unsigned long long>(first.beat_cycle[0]),
                static_cast<unsigned long long>(first.beat_cycle[1]), static_cast<long long>(offset),
                static_cast<unsigned long long>(next.rd_cycle), static_cast<unsigned long long>(earliest));
    if (next.rd_cycle < earliest) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "ch%d %s: the first read line after the window (RD in cycle %llu, beat 1 in cycle %llu) did not "
                    "return alone, the next RD went in cycle %llu",
                    ch, what.c_str(), static_cast<unsigned long long>(first.rd_cycle),
                    static_cast<unsigned long long>(first.beat_cycle[1]),
                    static_cast<unsigned long long>(next.rd_cycle));
      h_.error(text);
    }
  }

  // Every read since done_from completed once, and the reads with the error
  // flag are exactly the expected lines. The lines must be distinct.
  void check_flags(int ch, size_t done_from, size_t lines_from, const std::set<uint32_t>& expected,
                   const std::string& what) {
    std::string who = "ch" + std::to_string(ch) + ", " + what + ": ";
    std::set<uint32_t> seen;
    for (size_t i = lines_from; i < watch_.lines[ch].size(); ++i) {
      if (!seen.insert(watch_.lines[ch][i].line).second) fail(who + "a line was read twice, so flags cannot be told apart");
    }
    std::map<uint32_t, int> count;
    std::set<uint32_t> flagged;
    const std::vector<TxnReadRecord>& done = env_.model().reads_done(ch);
    for (size_t i = done_from; i < done.size(); ++i) {
      ++count[done[i].addr];
      if (done[i].error_mask) flagged.insert(done[i].addr);
    }
    for (const auto& [line, times] : count) {
      if (times != 1) fail(who + "a read was completed " + std::to_string(times) + " times");
    }
    std::printf("train_restart: ch%d %zu reads, %zu with the error flag, %zu expected\n", ch, count.size(),
                flagged.size(), expected.size());
    for (uint32_t line : expected) {
      if (!flagged.count(line)) {
        char text[160];
        std::snprintf(text, sizeof text, "%sline 0x%06x completed without the error flag", who.c_str(), line);
        h_.error(text);
      }
    }
    for (uint32_t line : flagged) {
      if (!expected.count(line)) {
        char text[160];
        std::snprintf(text, sizeof text, "%sline 0x%06x has the error flag but was not started by the block",
                      who.c_str(), line);
        h_.error(text);
      }
    }
    allow_flags(ch, false);
  }

  // after the fault, reads return clean and take no further fault
  void clean_batch(const char* what) {
    for (int ch : channels_) env_.write_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_RD_FAULT_MASK);
    start_distinct();
    h_.step(gap_);
    stop_traffic();
    for (int ch : channels_) {
      if (rd_fault(ch)) h_.error("ch" + std::to_string(ch) + ": read fault in the clean reads " + what);
    }
    if (h_.failed()) throw TestFailure(h_.failure());
  }

  Harness& h_;
  TopEnv env_;
  LineWatch watch_;
  std::vector<int> channels_;
  std::array<std::unique_ptr<DistinctReads>, kChannels> reads_;
  uint64_t gap_ = 1500;
  int window_ = 300;
};

}  // namespace

LBN_TEST(train_restart) {
  TrainRestart test(h);
  test.windows();
}

LBN_TEST(train_restart_fault) {
  TrainRestart test(h);
  test.fault_after_window();
}

LBN_TEST(latency_change_outside) {
  TrainRestart test(h);
  test.change_outside();
}
