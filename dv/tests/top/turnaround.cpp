#include <algorithm>
#include <array>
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

constexpr unsigned kLoneBank = 7;
constexpr unsigned kStreamBanks = 7;
constexpr double kLeastBusy = 0.85;

// head time T of the wait bound, 330 cycles at turn_max 8 and two cycles per line either way
uint64_t head_time(int turn_max) { return 330 + 2 * static_cast<uint64_t>(std::max(turn_max, 1)) - 16; }

uint64_t unloaded_read(Harness& h) {
  return static_cast<uint64_t>((h.timing().t_rcd_rd + h.timing().t_rl + 1) / 2) + 10;
}

// Lone read among writes: 5 cycles to the push behind a write in stage 1, drain_max + 1 to the
// grant, T at the head, then the unloaded closed-bank latency of tRCD + RL + 10 cycles.
uint64_t read_bound(Harness& h) {
  return 5 + static_cast<uint64_t>(h.cfg().drain_max) + 1 + head_time(h.cfg().turn_max) + unloaded_read(h);
}

// Lone write among reads: 4 cycles to the push with both beats at hand, wq_age_max + 2 for the
// epoch and the drain that the age starts, T at the head, and 1 from the line start to its WR.
uint64_t write_bound(Harness& h) {
  return 4 + static_cast<uint64_t>(h.cfg().wq_age_max) + 2 + head_time(h.cfg().turn_max) + 1;
}

// Lines of the seven stream banks: whole rows in turn, or a new row for every
// line of a bank so that each line misses.
class LineStream {
 public:
  LineStream(uint64_t seed, bool random_rows, unsigned rows) : rng_(seed), random_rows_(random_rows), rows_(rows) {}

  uint32_t next() {
    uint64_t index = index_++;
    if (!random_rows_) {
      uint64_t block = index / 4;
      return make_line(static_cast<unsigned>((block / kStreamBanks) % rows_),
                       static_cast<unsigned>(block % kStreamBanks), static_cast<unsigned>(index % 4));
    }
    unsigned bank = static_cast<unsigned>(index % kStreamBanks);
    unsigned row;
    do {
      row = static_cast<unsigned>(rng_() % rows_);
    } while (row == last_row_[bank]);
    last_row_[bank] = row;
    return make_line(row, bank, static_cast<unsigned>(rng_() % 4));
  }

 private:
  std::mt19937_64 rng_;
  bool random_rows_;
  unsigned rows_;
  uint64_t index_ = 0;
  std::array<unsigned, kStreamBanks> last_row_{};
};

// distinct lines of the lone bank, one per request
std::vector<uint32_t> lone_lines(std::mt19937_64& rng, size_t count) {
  std::vector<unsigned> rows(65536);
  for (unsigned row = 0; row < rows.size(); ++row) rows[row] = row;
  std::shuffle(rows.begin(), rows.end(), rng);
  std::vector<uint32_t> lines;
  for (size_t i = 0; i < count; ++i) lines.push_back(make_line(rows[i], kLoneBank, static_cast<unsigned>(rng() % 4)));
  return lines;
}

// One channel: the stream, and the lone requests placed one at a time, each
// a random gap after the one before has finished.
struct Lane {
  std::unique_ptr<LineStream> stream;
  std::mt19937_64 rng;
  std::vector<uint32_t> lines;
  std::vector<std::array<uint64_t, kLineWords>> data;
  size_t next = 0;
  bool sent = false;
  uint64_t sent_cycle = 0;
  size_t reads_before = 0;
  uint64_t due = 0;
  bool streaming = true;
  bool stalled = false;
  bool finished = false;
  uint64_t stream_start = 0;
  uint64_t stream_end = 0;
  size_t stream_lines = 0;
};

struct Sample {
  int ch = 0;
  uint32_t line = 0;
  uint64_t latency = 0;
};

struct LaneSettings {
  size_t requests;
  int gap_min;
  int gap_max;
  uint64_t warmup;
  uint64_t stall_limit;
};

LaneSettings lane_settings(Harness& h) {
  LaneSettings settings;
  settings.requests = static_cast<size_t>(h.options().get("requests", 32));
  settings.gap_min = static_cast<int>(h.options().get("gap_min", 150));
  settings.gap_max = std::max(settings.gap_min, static_cast<int>(h.options().get("gap_max", 400)));
  settings.warmup = static_cast<uint64_t>(h.options().get("warmup", 600));
  settings.stall_limit = static_cast<uint64_t>(h.options().get("stall_limit", 20000));
  return settings;
}

uint64_t draw_gap(Lane& lane, const LaneSettings& settings) {
  uint64_t span = static_cast<uint64_t>(settings.gap_max - settings.gap_min + 1);
  return static_cast<uint64_t>(settings.gap_min) + lane.rng() % span;
}

// refresh on at its default rate, and TURN_MAX in the register as the settings give it
void check_settings(TopEnv& env) {
  Harness& h = env.h();
  if (!h.cfg().ref_en) h.error("refresh is off, the bound assumes it on");
  uint32_t sched = env.read_reg(LBN_SCHED_CTRL);
  int field = static_cast<int>((sched & LBN_SCHED_CTRL_TURN_MAX_MASK) >> LBN_SCHED_CTRL_TURN_MAX_SHIFT);
  std::printf("SCHED_CTRL 0x%08x, TURN_MAX %d, DRAIN_MAX %d, WQ_AGE_MAX %d\n", sched, field, h.cfg().drain_max,
              h.cfg().wq_age_max);
  if (field != h.cfg().turn_max) {
    h.error("SCHED_CTRL.TURN_MAX reads " + std::to_string(field) + ", " + std::to_string(h.cfg().turn_max) +
            " was written");
  }
  if (h.failed()) throw TestFailure(h.failure());
}

bool data_equal(const TxnReadRecord& record, const std::array<uint64_t, kLineWords>& data) {
  for (int beat = 0; beat < 2; ++beat) {
    for (int w = 0; w < kBeatWords; ++w) {
      if (record.data[beat].word[w] != data[beat * kBeatWords + w]) return false;
    }
  }
  return true;
}

// first WR of each lone write on the DFI
class LoneWrites : public Observer {
 public:
  std::array<uint32_t, kChannels> line{};
  std::array<uint64_t, kChannels> request{};
  std::array<uint64_t, kChannels> start{};
  std::array<bool, kChannels> requested{};
  std::array<bool, kChannels> started{};

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (!req.write || line_bank(req.addr) != kLoneBank) return;
    line[ch] = req.addr;
    request[ch] = cycle;
    requested[ch] = true;
    started[ch] = false;
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
    if (!write || (event.cmd.col & 3) != 0 || event.cmd.bank != kLoneBank) return;
    if (!requested[ch] || started[ch] || !event.line_valid || event.line != line[ch]) return;
    start[ch] = cycle;
    started[ch] = true;
  }
};

// A stream of whole rows must keep the column bus nearly full, or the lone
// requests never met the load that the test is about.
void check_stream(Harness& h, const std::array<Lane, kChannels>& lanes, const char* kind, double least) {
  for (int ch = 0; ch < kChannels; ++ch) {
    const Lane& lane = lanes[ch];
    uint64_t span = lane.stream_end > lane.stream_start ? lane.stream_end - lane.stream_start : 1;
    double busy = 2.0 * static_cast<double>(lane.stream_lines) / static_cast<double>(span);
    std::printf("ch%d: %zu %s lines in %llu cycles of stream, column bus %s busy with them\n", ch, lane.stream_lines,
                kind, static_cast<unsigned long long>(span), percent(busy).c_str());
    if (busy < least) {
      h.error("ch" + std::to_string(ch) + ": the " + kind + " stream kept the column bus only " + percent(busy) +
              " busy, below " + percent(least));
    }
  }
}

// stream lines of each channel from its first lone request to its last
class StreamCount : public Observer {
 public:
  explicit StreamCount(std::array<Lane, kChannels>& lanes) : lanes_(lanes) {}
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    Lane& lane = lanes_[ch];
    if ((event.cmd.col & 3) != 0 || event.cmd.bank == kLoneBank) return;
    if (!lane.stream_start || cycle < lane.stream_start || lane.stream_end) return;
    ++lane.stream_lines;
  }

 private:
  std::array<Lane, kChannels>& lanes_;
};

void report(Harness& h, const char* name, const char* what, const std::vector<Sample>& samples, uint64_t bound,
            size_t wanted, const std::array<Lane, kChannels>& lanes) {
  Sample worst;
  for (const Sample& s : samples) {
    if (s.latency >= worst.latency) worst = s;
  }
  std::printf("RESULT %s longest %s latency %llu cycles (ch%d, line 0x%06x), bound %llu at TURN_MAX %d, %zu requests\n",
              name, what, static_cast<unsigned long long>(worst.latency), worst.ch, worst.line,
              static_cast<unsigned long long>(bound), h.cfg().turn_max, samples.size());

  std::array<int, kChannels> over{};
  std::array<uint64_t, kChannels> longest{};
  std::array<size_t, kChannels> count{};
  for (const Sample& s : samples) {
    ++count[s.ch];
    longest[s.ch] = std::max(longest[s.ch], s.latency);
    if (s.latency > bound) ++over[s.ch];
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("ch%d: %zu %s requests, longest %llu cycles, %d above the bound\n", ch, count[ch], what,
                static_cast<unsigned long long>(longest[ch]), over[ch]);
    if (over[ch]) {
      h.error("ch" + std::to_string(ch) + ": " + std::to_string(over[ch]) + " lone " + what +
              " requests above the bound of " + std::to_string(bound) + " cycles, the longest " +
              std::to_string(longest[ch]));
    }
    if (lanes[ch].stalled) {
      h.error("ch" + std::to_string(ch) + ": a lone " + std::string(what) +
              " request was not served while the stream ran, so the stream was stopped");
    }
    if (count[ch] < wanted) {
      h.error("ch" + std::to_string(ch) + ": " + std::to_string(count[ch]) + " lone " + what + " requests of " +
              std::to_string(wanted) + " completed");
    }
  }
}

// Full-rate writes to seven banks, each with both beats at the request, and a
// lone read of a preloaded line of the eighth bank every few hundred cycles.
void read_in_writes(Harness& h, const char* name, bool random_rows) {
  TopEnv env(h);
  LaneSettings settings = lane_settings(h);
  env.bring_up();
  check_settings(env);
  uint64_t bound = read_bound(h);

  // lone lines with data of their own
  std::array<Lane, kChannels> lanes;
  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.rng.seed(h.options().seed * 7919 + static_cast<uint64_t>(ch));
    uint64_t stream_seed = h.options().seed * 104723 + static_cast<uint64_t>(ch);
    lane.stream = std::make_unique<LineStream>(stream_seed, random_rows, 65536);
    lane.lines = lone_lines(lane.rng, settings.requests);
    for (uint32_t line : lane.lines) {
      UpOp op = env.make_write(line);
      lane.data.push_back(op.data);
      env.push(ch, op);
    }
  }
  env.wait_quiet(200000, "the lone lines to be written");
  h.wait_until([&] { return env.credits_home(); }, 4 * static_cast<uint64_t>(h.cfg().wq_age_max) + 2000,
               "the lone lines to reach the device");

  // stream and lone reads
  StreamCount counter(lanes);
  h.add_observer(&counter);
  uint64_t start = h.cycle();
  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.due = start + settings.warmup + draw_gap(lane, settings);
    h.up(ch).generator = [&env, &lane, ch](UpOp& op) {
      Harness& harness = env.h();
      if (!lane.sent && !lane.finished && harness.cycle() >= lane.due) {
        op = env.make_read(lane.lines[lane.next]);
        lane.sent = true;
        lane.sent_cycle = harness.cycle();
        lane.reads_before = env.model().reads_done(ch).size();
        if (!lane.stream_start) lane.stream_start = harness.cycle();
        return true;
      }
      if (!lane.streaming || harness.up(ch).write_credits() == 0) return false;
      op = env.make_write(lane.stream->next(), ~0ull, ~0ull, 1);
      return true;
    };
  }

  std::vector<Sample> samples;
  std::vector<std::string> wrong;
  auto all_finished = [&] {
    for (const Lane& lane : lanes) {
      if (!lane.finished) return false;
    }
    return true;
  };
  uint64_t limit = static_cast<uint64_t>(h.options().get("limit", 400000));
  while (!all_finished()) {
    if (h.cycle() - start > limit) {
      h.error("time-out after " + std::to_string(limit) + " cycles of lone reads");
      break;
    }
    h.step();
    for (int ch = 0; ch < kChannels; ++ch) {
      Lane& lane = lanes[ch];
      if (!lane.sent) continue;
      const std::vector<TxnReadRecord>& done = env.model().reads_done(ch);
      if (done.size() <= lane.reads_before) {
        if (lane.streaming && h.cycle() - lane.sent_cycle > settings.stall_limit) {
          std::printf("ch%d: read of line 0x%06x waiting for %llu cycles at cycle %llu, writes stopped\n", ch,
                      lane.lines[lane.next], static_cast<unsigned long long>(settings.stall_limit),
                      static_cast<unsigned long long>(h.cycle()));
          lane.streaming = false;
          lane.stalled = true;
          lane.stream_end = h.cycle();
        }
        continue;
      }
      const TxnReadRecord& record = done.back();
      uint32_t line = lane.lines[lane.next];
      samples.push_back({ch, line, record.first_beat_cycle - record.req_cycle});
      if (record.addr != line || record.error_mask || !data_equal(record, lane.data[lane.next])) {
        char text[128];
        std::snprintf(text, sizeof text, "ch%d: lone read of line 0x%06x returned other data than was written", ch,
                      line);
        wrong.push_back(text);
      }
      if (h.verbose()) {
        std::printf("ch%d: read 0x%06x request %llu first beat %llu, %llu cycles\n", ch, line,
                    static_cast<unsigned long long>(record.req_cycle),
                    static_cast<unsigned long long>(record.first_beat_cycle),
                    static_cast<unsigned long long>(record.first_beat_cycle - record.req_cycle));
      }
      lane.sent = false;
      ++lane.next;
      lane.due = h.cycle() + draw_gap(lane, settings);
      if (lane.next == lane.lines.size() || lane.stalled) {
        lane.finished = true;
        lane.streaming = false;
        if (!lane.stream_end) lane.stream_end = h.cycle();
      }
    }
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    lanes[ch].streaming = false;
    if (!lanes[ch].stream_end) lanes[ch].stream_end = h.cycle();
  }
  env.finish();
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  check_stream(h, lanes, "write", random_rows ? 0.0 : kLeastBusy);
  std::printf("read bound %llu = 5 + drain_max %d + 1 + T %llu + unloaded %llu\n",
              static_cast<unsigned long long>(bound), h.cfg().drain_max,
              static_cast<unsigned long long>(head_time(h.cfg().turn_max)),
              static_cast<unsigned long long>(unloaded_read(h)));
  for (const std::string& text : wrong) h.error(text);
  report(h, name, "read", samples, bound, settings.requests, lanes);
}

}  // namespace

LBN_TEST(turn_read_in_writes) { read_in_writes(h, "turn_read_in_writes", false); }

LBN_TEST(turn_read_in_writes_random_rows) { read_in_writes(h, "turn_read_in_writes_random_rows", true); }

// Full-rate reads over the filled rows of seven banks and a lone write to the
// eighth bank every few hundred cycles, timed from its request to its first
// WR on the DFI, then every lone line read back.
LBN_TEST(turn_write_in_reads) {
  TopEnv env(h);
  LaneSettings settings = lane_settings(h);
  env.bring_up();
  check_settings(env);
  uint64_t bound = write_bound(h);

  LoneWrites watch;
  h.add_observer(&watch);
  std::array<Lane, kChannels> lanes;
  StreamCount counter(lanes);
  h.add_observer(&counter);
  uint64_t start = h.cycle();
  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.rng.seed(h.options().seed * 7919 + static_cast<uint64_t>(ch));
    lane.stream = std::make_unique<LineStream>(0, false, std::min(64u, env.data_rows()));
    lane.lines = lone_lines(lane.rng, settings.requests);
    lane.due = start + settings.warmup + draw_gap(lane, settings);
    h.up(ch).generator = [&env, &lane, ch](UpOp& op) {
      Harness& harness = env.h();
      if (!lane.sent && !lane.finished && harness.cycle() >= lane.due) {
        op = env.make_write(lane.lines[lane.next]);
        lane.data.push_back(op.data);
        lane.sent = true;
        lane.sent_cycle = harness.cycle();
        if (!lane.stream_start) lane.stream_start = harness.cycle();
        return true;
      }
      if (!lane.streaming || harness.up(ch).read_credits() == 0) return false;
      op = env.make_read(lane.stream->next());
      return true;
    };
  }

  std::vector<Sample> samples;
  auto all_finished = [&] {
    for (const Lane& lane : lanes) {
      if (!lane.finished) return false;
    }
    return true;
  };
  uint64_t limit = static_cast<uint64_t>(h.options().get("limit", 400000));
  while (!all_finished()) {
    if (h.cycle() - start > limit) {
      h.error("time-out after " + std::to_string(limit) + " cycles of lone writes");
      break;
    }
    h.step();
    for (int ch = 0; ch < kChannels; ++ch) {
      Lane& lane = lanes[ch];
      if (!lane.sent) continue;
      if (!watch.started[ch] || watch.line[ch] != lane.lines[lane.next]) {
        if (lane.streaming && h.cycle() - lane.sent_cycle > settings.stall_limit) {
          std::printf("ch%d: write of line 0x%06x waiting for %llu cycles at cycle %llu, reads stopped\n", ch,
                      lane.lines[lane.next], static_cast<unsigned long long>(settings.stall_limit),
                      static_cast<unsigned long long>(h.cycle()));
          lane.streaming = false;
          lane.stalled = true;
          lane.stream_end = h.cycle();
        }
        continue;
      }
      uint64_t latency = watch.start[ch] - watch.request[ch];
      samples.push_back({ch, lane.lines[lane.next], latency});
      if (h.verbose()) {
        std::printf("ch%d: write 0x%06x request %llu WR %llu, %llu cycles\n", ch, lane.lines[lane.next],
                    static_cast<unsigned long long>(watch.request[ch]),
                    static_cast<unsigned long long>(watch.start[ch]), static_cast<unsigned long long>(latency));
      }
      lane.sent = false;
      watch.requested[ch] = false;
      ++lane.next;
      lane.due = h.cycle() + draw_gap(lane, settings);
      if (lane.next == lane.lines.size() || lane.stalled) {
        lane.finished = true;
        lane.streaming = false;
        if (!lane.stream_end) lane.stream_end = h.cycle();
      }
    }
  }

  // stream reads, the longest from request to first beat
  uint64_t stream_longest = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    lanes[ch].streaming = false;
    if (!lanes[ch].stream_end) lanes[ch].stream_end = h.cycle();
  }
  env.wait_quiet(200000, "the stream reads to complete");
  for (int ch = 0; ch < kChannels; ++ch) {
    for (const TxnReadRecord& record : env.model().reads_done(ch)) {
      stream_longest = std::max(stream_longest, record.first_beat_cycle - record.req_cycle);
    }
    h.up(ch).generator = nullptr;
  }

  // read-back
  std::array<size_t, kChannels> first{};
  for (int ch = 0; ch < kChannels; ++ch) {
    first[ch] = env.model().reads_done(ch).size();
    for (size_t i = 0; i < lanes[ch].data.size(); ++i) env.push(ch, env.make_read(lanes[ch].lines[i]));
  }
  env.finish();
  int wrong = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const std::vector<TxnReadRecord>& done = env.model().reads_done(ch);
    if (done.size() - first[ch] != lanes[ch].data.size()) {
      h.error("ch" + std::to_string(ch) + ": " + std::to_string(done.size() - first[ch]) + " read-backs for " +
              std::to_string(lanes[ch].data.size()) + " lone writes");
      continue;
    }
    for (size_t i = first[ch]; i < done.size(); ++i) {
      const TxnReadRecord& record = done[i];
      auto at = std::find(lanes[ch].lines.begin(), lanes[ch].lines.end(), record.addr);
      size_t index = static_cast<size_t>(at - lanes[ch].lines.begin());
      if (index >= lanes[ch].data.size() || record.error_mask || !data_equal(record, lanes[ch].data[index])) {
        if (!wrong++) {
          char text[128];
          std::snprintf(text, sizeof text, "ch%d: read-back of lone write 0x%06x differs from the data written", ch,
                        record.addr);
          h.error(text);
        }
      }
    }
  }
  if (wrong > 1) h.error(std::to_string(wrong) + " lone writes read back wrong");

  check_stream(h, lanes, "read", kLeastBusy);
  std::printf("stream reads: longest %llu cycles from request to first beat\n",
              static_cast<unsigned long long>(stream_longest));
  std::printf("write bound %llu = 4 + wq_age_max %d + 2 + T %llu + 1\n", static_cast<unsigned long long>(bound),
              h.cfg().wq_age_max, static_cast<unsigned long long>(head_time(h.cfg().turn_max)));
  report(h, "turn_write_in_reads", "write", samples, bound, settings.requests, lanes);
}
