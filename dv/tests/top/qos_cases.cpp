#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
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

// A request is in stage 1 the cycle after its handshake and is seen by the scan the cycle after that.
constexpr uint64_t kIngressCycles = 2;

// A bank granted in cycle g is masked in g + 1 by the grant register and in g + 2 because the push
// found its bank queue not empty, so a bank that streams row hits takes a grant every third cycle.
// A bank queue that fills or blocks holds its head for at most T, which the bounds add once.
constexpr uint64_t kGrantCycles = 3;

// Lines that start after a request without having waited for it: two in the bank queue or the
// grant register (a grant never meets a full bank queue) and one pushed in the cycle the new entry
// is first seen waiting, which neither the streak counter nor the run counter counts.
constexpr uint64_t kLinesAhead = 3;

// From the grant of the read that holds a write to the write's response: the push (stage 3), the
// write's decision and beat 0 in the next cycle, beat 1 and the response FIFO, then the response.
constexpr uint64_t kHoldToResponse = 4;

// read-queue depth, and the entries of one round of a scan pointer
constexpr uint64_t kQueueEntries = 32;

// Head time T of the wait bound, 330 cycles at turn_max 8 with two cycles per line of the other
// direction. It holds one per-bank refresh, one RFM and a row cycle, so no bound below allows a
// second refresh of the bank.
uint64_t head_time(Harness& h) { return 330 + 2 * static_cast<uint64_t>(std::max(h.cfg().turn_max, 1)) - 16; }

// closed-bank read, request to first beat: tRCD + RL in controller cycles and 10 of pipeline
uint64_t unloaded_read(Harness& h) {
  return static_cast<uint64_t>((h.timing().t_rcd_rd + h.timing().t_rl + 1) / 2) + 10;
}

// a read that at most `lines` lines of its bank may pass, request to first beat
uint64_t read_bound(Harness& h, uint64_t lines) {
  return kIngressCycles + kGrantCycles * (lines + 1) + head_time(h) + unloaded_read(h);
}

int run_limit(Harness& h) { return std::max(h.cfg().qos_run_max, 1); }

uint32_t qos_value(int prio_en, int run_max) {
  return ((static_cast<uint32_t>(prio_en) << LBN_QOS_CTRL_PRIO_EN_SHIFT) & LBN_QOS_CTRL_PRIO_EN_MASK) |
         ((static_cast<uint32_t>(run_max) << LBN_QOS_CTRL_RUN_MAX_SHIFT) & LBN_QOS_CTRL_RUN_MAX_MASK);
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

UpOp critical_read(TopEnv& env, uint32_t line) {
  UpOp op = env.make_read(line);
  op.critical = true;
  return op;
}

// refresh on, and QOS_CTRL as the settings give it
void check_settings(TopEnv& env) {
  Harness& h = env.h();
  if (!h.cfg().ref_en) h.error("refresh is off, the bounds assume it on");
  uint32_t qos = env.read_reg(LBN_QOS_CTRL);
  std::printf("QOS_CTRL %s, STREAK_MAX %d, TURN_MAX %d, T %llu cycles\n", hex(qos).c_str(), h.cfg().streak_max,
              h.cfg().turn_max, static_cast<unsigned long long>(head_time(h)));
  if (qos != qos_value(h.cfg().qos_en, h.cfg().qos_run_max)) {
    h.error("QOS_CTRL reads " + hex(qos) + ", " + hex(qos_value(h.cfg().qos_en, h.cfg().qos_run_max)) +
            " was written");
  }
  if (h.failed()) throw TestFailure(h.failure());
}

// Line starts on the DFI, refreshes of each bank, and the critical reads
// outstanding on each channel.
class QosLog : public Observer {
 public:
  struct Start {
    uint64_t cycle;
    uint32_t line;
    bool write;
  };

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
    if ((!read && !write) || (event.cmd.col & 3) != 0 || !event.line_valid) return;
    starts[ch].push_back({cycle, event.line, write});
    if (on_start) on_start(ch, starts[ch].back());
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::REFPB || cmd.op == RowOp::RFMPB) refreshes[ch].push_back({cycle, cmd.bank});
    if (cmd.op == RowOp::REFAB) refreshes[ch].push_back({cycle, kBanks});
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    (void)cycle;
    if (!req.write && req.critical) critical_tags[ch] |= 1ull << req.tag;
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    (void)cycle;
    if (beat.beat == 1) critical_tags[ch] &= ~(1ull << beat.tag);
  }

  void on_core_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    if (asserted) critical_tags.fill(0);
  }

  int critical_outstanding(int ch) const { return __builtin_popcountll(critical_tags[ch]); }

  // the first read start of line after cycle from, and the lines of its bank that started before it
  bool find_read(int ch, uint32_t line, uint64_t from, uint64_t& cycle, uint64_t& ahead) const {
    const std::vector<Start>& log = starts[ch];
    auto it = std::upper_bound(log.begin(), log.end(), from,
                               [](uint64_t value, const Start& s) { return value < s.cycle; });
    ahead = 0;
    for (; it != log.end(); ++it) {
      if (!it->write && it->line == line) {
        cycle = it->cycle;
        return true;
      }
      if (line_bank(it->line) == line_bank(line)) ++ahead;
    }
    return false;
  }

  bool refreshed(int ch, unsigned bank, uint64_t from, uint64_t to) const {
    for (const auto& [cycle, which] : refreshes[ch]) {
      if (cycle >= from && cycle <= to && (which == bank || which == kBanks)) return true;
    }
    return false;
  }

  std::function<void(int, const Start&)> on_start;
  std::array<std::vector<Start>, kChannels> starts;
  std::array<std::vector<std::pair<uint64_t, unsigned>>, kChannels> refreshes;
  std::array<uint64_t, kChannels> critical_tags{};
};

struct Sample {
  int ch = 0;
  uint32_t line = 0;
  uint64_t latency = 0;
  uint64_t ahead = 0;
  bool disturbed = false;
  bool saturated = false;
};

// One probe read at a time on each channel beside a stream that the
// generator gives. The probe is the only read of its line while it is out.
struct Lane {
  int ch = 0;
  std::mt19937_64 rng;
  unsigned bank = 0;
  unsigned row = 0;
  std::vector<uint32_t> probes;
  size_t next = 0;
  bool sent = false;
  bool accepted = false;
  bool done = false;
  bool saturated = false;
  bool streaming = true;
  bool stalled = false;
  bool finished = false;
  uint64_t due = 0;
  uint64_t sent_cycle = 0;
  uint64_t request = 0;
  ReadDone record;
  uint64_t stream_index = 0;
};

struct ProbeSettings {
  size_t probes = 16;
  int gap_min = 100;
  int gap_max = 300;
  uint64_t warmup = 400;
  uint64_t stall_limit = 8000;
  uint64_t limit = 400000;
};

ProbeSettings probe_settings(Harness& h) {
  ProbeSettings settings;
  settings.probes = static_cast<size_t>(h.options().get("probes", 16));
  settings.gap_min = static_cast<int>(h.options().get("gap_min", 100));
  settings.gap_max = std::max(settings.gap_min, static_cast<int>(h.options().get("gap_max", 300)));
  settings.warmup = static_cast<uint64_t>(h.options().get("warmup", 400));
  settings.stall_limit = static_cast<uint64_t>(h.options().get("stall_limit", 8000));
  settings.limit = static_cast<uint64_t>(h.options().get("limit", 400000));
  return settings;
}

uint64_t draw_gap(Lane& lane, const ProbeSettings& settings) {
  return static_cast<uint64_t>(settings.gap_min) +
         lane.rng() % static_cast<uint64_t>(settings.gap_max - settings.gap_min + 1);
}

// Runs every lane until its probes are done. stream gives the next stream
// request of a lane, or false to send nothing this cycle. A probe whose read
// is not done after stall_limit cycles stops its stream.
std::vector<Sample> run_probes(TopEnv& env, QosLog& log, std::array<Lane, kChannels>& lanes,
                               const ProbeSettings& settings, const std::function<bool(Lane&, UpOp&)>& stream) {
  Harness& h = env.h();
  uint64_t start = h.cycle();
  for (Lane& lane : lanes) {
    lane.due = start + settings.warmup + draw_gap(lane, settings);
    Upstream& up = h.up(lane.ch);
    up.on_read_done = [&lane](const ReadDone& done) {
      if (lane.sent && done.addr == lane.probes[lane.next] && !done.critical) {
        lane.record = done;
        lane.done = true;
      }
    };
    up.generator = [&env, &lane, &stream](UpOp& op) {
      Harness& harness = env.h();
      if (!lane.sent && !lane.finished && harness.cycle() >= lane.due) {
        op = env.make_read(lane.probes[lane.next]);
        lane.sent = true;
        lane.done = false;
        lane.sent_cycle = harness.cycle();
        lane.saturated = kReadCredits - harness.up(lane.ch).read_credits() >= 24;
        return true;
      }
      if (!lane.streaming) return false;
      return stream(lane, op);
    };
  }

  std::vector<Sample> samples;
  auto all_finished = [&] {
    for (const Lane& lane : lanes) {
      if (!lane.finished) return false;
    }
    return true;
  };
  while (!all_finished()) {
    if (h.cycle() - start > settings.limit) {
      h.error("time-out after " + std::to_string(settings.limit) + " cycles of probes");
      break;
    }
    h.step();
    for (Lane& lane : lanes) {
      if (!lane.sent) continue;
      if (!lane.done) {
        if (lane.streaming && h.cycle() - lane.sent_cycle > settings.stall_limit) {
          std::printf("ch%d: probe read of line 0x%06x not done after %llu cycles at cycle %llu, stream stopped\n",
                      lane.ch, lane.probes[lane.next], static_cast<unsigned long long>(settings.stall_limit),
                      static_cast<unsigned long long>(h.cycle()));
          lane.streaming = false;
          lane.stalled = true;
        }
        continue;
      }
      Sample sample;
      sample.ch = lane.ch;
      sample.line = lane.record.addr;
      sample.latency = lane.record.first_beat_cycle - lane.record.req_cycle;
      sample.saturated = lane.saturated;
      uint64_t rd = 0;
      if (!log.find_read(lane.ch, sample.line, lane.record.req_cycle, rd, sample.ahead)) {
        h.error("ch" + std::to_string(lane.ch) + ": no RD of probe line " + hex(sample.line) +
                " after its request, so it was not read from the device");
      }
      sample.disturbed = log.refreshed(lane.ch, line_bank(sample.line), lane.record.req_cycle, rd);
      samples.push_back(sample);
      if (h.verbose()) {
        std::printf("ch%d: probe 0x%06x request %llu RD %llu first beat %llu, %llu lines ahead%s\n", lane.ch,
                    sample.line, static_cast<unsigned long long>(lane.record.req_cycle),
                    static_cast<unsigned long long>(rd), static_cast<unsigned long long>(lane.record.first_beat_cycle),
                    static_cast<unsigned long long>(sample.ahead), sample.disturbed ? ", refresh" : "");
      }
      lane.sent = false;
      ++lane.next;
      lane.due = h.cycle() + draw_gap(lane, settings);
      if (lane.next == lane.probes.size() || lane.stalled) {
        lane.finished = true;
        lane.streaming = false;
      }
    }
  }
  for (Lane& lane : lanes) {
    lane.streaming = false;
    lane.finished = true;
  }
  env.finish();
  for (Lane& lane : lanes) {
    h.up(lane.ch).generator = nullptr;
    h.up(lane.ch).on_read_done = nullptr;
  }
  return samples;
}

// The longest latency and the most lines ahead against their bounds, per
// channel. Lines ahead are checked on the samples that no refresh disturbed,
// and at least half of them must be undisturbed.
void report(Harness& h, const std::string& name, const std::vector<Sample>& samples, uint64_t latency_bound,
            uint64_t lines_bound, const std::array<Lane, kChannels>& lanes, size_t wanted) {
  uint64_t worst_latency = 0;
  uint64_t worst_ahead = 0;
  size_t undisturbed = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    size_t count = 0;
    size_t clean = 0;
    uint64_t longest = 0;
    uint64_t most = 0;
    int late = 0;
    int crowded = 0;
    for (const Sample& s : samples) {
      if (s.ch != ch) continue;
      ++count;
      longest = std::max(longest, s.latency);
      if (s.latency > latency_bound) ++late;
      if (s.disturbed) continue;
      ++clean;
      most = std::max(most, s.ahead);
      if (s.ahead > lines_bound) ++crowded;
    }
    undisturbed += clean;
    worst_latency = std::max(worst_latency, longest);
    worst_ahead = std::max(worst_ahead, most);
    std::printf("ch%d: %zu probes, longest %llu cycles, %zu without refresh, most lines ahead %llu\n", ch, count,
                static_cast<unsigned long long>(longest), clean, static_cast<unsigned long long>(most));
    std::string who = "ch" + std::to_string(ch) + ": ";
    if (late) {
      h.error(who + std::to_string(late) + " probe reads above the bound of " + std::to_string(latency_bound) +
              " cycles, the longest " + std::to_string(longest));
    }
    if (crowded) {
      h.error(who + std::to_string(crowded) + " probe reads passed by more than " + std::to_string(lines_bound) +
              " lines of their bank, the most " + std::to_string(most));
    }
    if (lanes[ch].stalled) h.error(who + "a probe read was not served while the stream ran");
    if (count < wanted) h.error(who + std::to_string(count) + " probe reads of " + std::to_string(wanted) + " done");
  }
  if (2 * undisturbed < samples.size()) {
    h.error(std::to_string(samples.size() - undisturbed) + " of " + std::to_string(samples.size()) +
            " probes met a refresh of their bank, too many for the count of lines");
  }
  std::printf("RESULT %s longest latency %llu cycles (bound %llu), most lines ahead %llu (bound %llu), %zu probes, "
              "%zu without refresh\n",
              name.c_str(), static_cast<unsigned long long>(worst_latency),
              static_cast<unsigned long long>(latency_bound), static_cast<unsigned long long>(worst_ahead),
              static_cast<unsigned long long>(lines_bound), samples.size(), undisturbed);
}

// row with a signature other than that of row, below the filled rows
unsigned other_signature_row(Harness& h, unsigned row, unsigned index, unsigned rows) {
  unsigned mask = (1u << std::min(h.build().row_sig_w, 16u)) - 1;
  unsigned candidate = row;
  for (unsigned seen = 0; seen <= index;) {
    candidate = (candidate + 1) % rows;
    if ((candidate & mask) != (row & mask)) ++seen;
  }
  return candidate;
}

}  // namespace

// DR43. From an empty read queue, a critical read C, an ordinary read O1 and
// an ordinary read O2 land in entries 0, 1 and 2. Further reads keep at most
// three reads in the queue, alternating critical and ordinary, so each new
// read takes the lowest entry just freed. With one scan pointer for both
// classes the grants run C, O1, C', O1', ... and O2 waits for the epoch age;
// with a pointer per class the ordinary pointer stands at entry 1 after O1
// and O2 is granted next. Every read goes to one row of one bank, so the RD
// order of that bank is the grant order.
LBN_TEST(qos_dr43_pointer) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  int trials = static_cast<int>(h.options().get("trials", 16));
  uint64_t stall_limit = static_cast<uint64_t>(h.options().get("stall_limit", 4000));
  constexpr int kQueueTarget = 3;

  // O2 waits for at most two other ordinary grants, and each ordinary grant,
  // its own included, for at most the run limit of critical grants
  uint64_t limit = static_cast<uint64_t>(run_limit(h));
  uint64_t lines_bound = kLinesAhead + 2 + 3 * limit;
  uint64_t latency_bound = read_bound(h, lines_bound);

  std::array<Lane, kChannels> lanes;
  for (int ch = 0; ch < kChannels; ++ch) {
    lanes[ch].ch = ch;
    lanes[ch].bank = static_cast<unsigned>(ch);
    lanes[ch].row = 8 + static_cast<unsigned>(ch);
  }
  std::vector<Sample> samples;
  std::string pattern;
  for (int trial = 0; trial < trials; ++trial) {
    env.wait_quiet(20000, "the read queues to empty");
    uint64_t start = h.cycle();
    for (Lane& lane : lanes) {
      uint32_t probe = make_line(lane.row, lane.bank, 3);
      lane.probes = {probe};
      lane.next = 0;
      lane.sent = true;
      lane.done = false;
      lane.streaming = true;
      lane.stalled = false;
      lane.stream_index = 0;
      Upstream& up = h.up(lane.ch);
      up.on_read_done = [&lane, probe](const ReadDone& done) {
        if (done.addr == probe && !done.critical) {
          lane.record = done;
          lane.done = true;
        }
      };
      env.push(lane.ch, critical_read(env, make_line(lane.row, lane.bank, 0)));
      env.push(lane.ch, env.make_read(make_line(lane.row, lane.bank, 1)));
      env.push(lane.ch, env.make_read(probe));
      up.generator = [&env, &lane](UpOp& op) {
        Upstream& port = env.h().up(lane.ch);
        if (!lane.streaming || kReadCredits - port.read_credits() >= kQueueTarget) return false;
        bool critical = lane.stream_index++ % 2 == 0;
        op = critical ? critical_read(env, make_line(lane.row, lane.bank, 0))
                      : env.make_read(make_line(lane.row, lane.bank, 1));
        return true;
      };
    }

    auto all_done = [&] {
      for (const Lane& lane : lanes) {
        if (!lane.done) return false;
      }
      return true;
    };
    while (!all_done()) {
      h.step();
      for (Lane& lane : lanes) {
        if (lane.streaming && (lane.done || h.cycle() - start > stall_limit)) {
          if (!lane.done) lane.stalled = true;
          lane.streaming = false;
        }
      }
      if (h.cycle() - start > 4 * stall_limit) {
        h.error("trial " + std::to_string(trial) + ": O2 not done after the streams stopped");
        break;
      }
    }
    for (Lane& lane : lanes) {
      lane.streaming = false;
      if (!lane.done) continue;
      Sample sample;
      sample.ch = lane.ch;
      sample.line = lane.record.addr;
      sample.latency = lane.record.first_beat_cycle - lane.record.req_cycle;
      uint64_t rd = 0;
      if (!log.find_read(lane.ch, sample.line, lane.record.req_cycle, rd, sample.ahead)) {
        h.error("ch" + std::to_string(lane.ch) + ": no RD of O2 after its request");
      }
      sample.disturbed = log.refreshed(lane.ch, lane.bank, start, rd);
      samples.push_back(sample);
      if (lane.stalled) {
        h.error("ch" + std::to_string(lane.ch) + ", trial " + std::to_string(trial) + ": O2 not done within " +
                std::to_string(stall_limit) + " cycles of the stream");
      }

      // grant order seen on the bank, C critical, O ordinary, P for O2
      if (lane.ch == 0 && trial < 4) {
        std::string order;
        for (const QosLog::Start& s : log.starts[0]) {
          if (s.cycle < start || s.write || line_bank(s.line) != lane.bank) continue;
          unsigned col = line_col(s.line);
          order += col == 0 ? "C" : col == 3 ? "P" : "O";
          if (col == 3 || order.size() >= 24) break;
        }
        pattern += (pattern.empty() ? "" : ", ") + order;
      }
    }
    if (h.failed()) break;
  }
  env.finish();
  for (Lane& lane : lanes) {
    h.up(lane.ch).generator = nullptr;
    h.up(lane.ch).on_read_done = nullptr;
  }
  std::printf("qos_dr43_pointer: RD order on channel 0 until O2 in the first trials: %s\n", pattern.c_str());
  std::printf("qos_dr43_pointer: line bound %llu = %llu + 2 + 3 x run limit %llu, latency bound %llu\n",
              static_cast<unsigned long long>(lines_bound), static_cast<unsigned long long>(kLinesAhead),
              static_cast<unsigned long long>(limit), static_cast<unsigned long long>(latency_bound));
  report(h, "qos_dr43_pointer", samples, latency_bound, lines_bound, lanes, static_cast<size_t>(trials));
}

// DR44. Critical reads stream row hits to row X of bank 3, and an ordinary
// read of row Y of bank 3, whose signature differs from X's, comes every few
// hundred cycles. The miss must be admitted once streak_max hits have been
// pushed while it waited, whatever their class.
LBN_TEST(qos_dr44_streak) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  ProbeSettings settings = probe_settings(h);
  constexpr unsigned kBank = 3;
  constexpr unsigned kRowX = 12;
  unsigned rows = std::min(64u, env.data_rows());

  // hits admitted while the miss waits, and the lines that were ahead of it
  uint64_t lines_bound = static_cast<uint64_t>(h.cfg().streak_max) + kLinesAhead;
  uint64_t latency_bound = read_bound(h, lines_bound);

  std::array<Lane, kChannels> lanes;
  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.ch = ch;
    lane.rng.seed(h.options().seed * 7919 + static_cast<uint64_t>(ch));
    lane.bank = kBank;
    lane.row = kRowX;
    for (size_t i = 0; i < settings.probes; ++i) {
      unsigned row = other_signature_row(h, kRowX, static_cast<unsigned>(i + ch) % 8, rows);
      lane.probes.push_back(make_line(row, kBank, static_cast<unsigned>(lane.rng() % 4)));
    }
  }
  std::vector<Sample> samples = run_probes(env, log, lanes, settings, [&env](Lane& lane, UpOp& op) {
    if (env.h().up(lane.ch).read_credits() == 0) return false;
    op = critical_read(env, make_line(lane.row, lane.bank, static_cast<unsigned>(lane.stream_index++ % 4)));
    return true;
  });
  std::printf("qos_dr44_streak: line bound %llu = streak_max %d + %llu, latency bound %llu\n",
              static_cast<unsigned long long>(lines_bound), h.cfg().streak_max,
              static_cast<unsigned long long>(kLinesAhead), static_cast<unsigned long long>(latency_bound));
  report(h, "qos_dr44_streak", samples, latency_bound, lines_bound, lanes, settings.probes);
}

// DR46. Every read critical, at the full rate the credits allow, with 30%
// writes over the filled rows of all banks and a quarter of the reads to
// lines used just before. A write is sent only to a line with no write of its
// own still on the way to the device, so the first WR of its line after its
// request carries it. Each write's response and its WR must come within the
// bounds below, and the harness checks every read's data.
LBN_TEST(qos_dr46_writes) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 3000));
  int write_percent = static_cast<int>(h.options().get("write_percent", 30));
  unsigned rows = std::min(64u, env.data_rows());

  // W of the wait bound with G = (drain_max + streak_max + 3) T, N = 32 and A = wq_age_max. A write
  // is held at the ingress only by a read of its bank, column and signature that was queued before
  // it, and such a read is pushed within 2W (W after a write it may depend on), so the response
  // comes within 2W of the request, and the write then waits at most W before its push and T at
  // its bank head.
  const CtrlCfg& cfg = h.cfg();
  uint64_t g = static_cast<uint64_t>(cfg.drain_max + cfg.streak_max + 3) * head_time(h);
  uint64_t w = 2 * (static_cast<uint64_t>(cfg.wq_age_max) + kQueueEntries * g) + 1;
  uint64_t response_bound = 2 * w + kHoldToResponse;
  uint64_t wr_bound = 3 * w + head_time(h) + kHoldToResponse;

  struct Write {
    int ch;
    uint32_t line;
    uint64_t request = 0;
    uint64_t response = 0;
    uint64_t wr = 0;
    bool responded = false;
    bool written = false;
  };
  std::vector<Write> writes;
  std::array<std::map<uint32_t, size_t>, kChannels> on_the_way;
  std::array<std::map<unsigned, size_t>, kChannels> by_tag;
  std::array<std::map<uint32_t, size_t>, kChannels> generated;

  class WriteWatch : public Observer {
   public:
    std::function<void(int, uint64_t, const UpReq&)> request;
    std::function<void(int, uint64_t, unsigned)> response;
    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override { request(ch, cycle, req); }
    void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override { response(ch, cycle, tag); }
  } watch;
  watch.request = [&](int ch, uint64_t cycle, const UpReq& req) {
    if (!req.write) return;
    auto it = generated[ch].find(req.addr);
    if (it == generated[ch].end()) {
      h.error("ch" + std::to_string(ch) + ": write to " + hex(req.addr) + " accepted but never sent");
      return;
    }
    writes[it->second].request = cycle;
    by_tag[ch][req.tag] = it->second;
    generated[ch].erase(it);
  };
  watch.response = [&](int ch, uint64_t cycle, unsigned tag) {
    auto it = by_tag[ch].find(tag);
    if (it == by_tag[ch].end()) return;
    writes[it->second].response = cycle;
    writes[it->second].responded = true;
    by_tag[ch].erase(it);
  };
  log.on_start = [&](int ch, const QosLog::Start& start) {
    if (!start.write) return;
    auto it = on_the_way[ch].find(start.line);
    if (it == on_the_way[ch].end()) return;
    Write& write = writes[it->second];
    if (write.request && start.cycle > write.request) {
      write.wr = start.cycle;
      write.written = true;
      on_the_way[ch].erase(it);
    }
  };
  h.add_observer(&watch);

  std::array<std::mt19937_64, kChannels> rngs;
  std::array<std::vector<uint32_t>, kChannels> recent;
  std::array<uint64_t, kChannels> sent{};
  for (int ch = 0; ch < kChannels; ++ch) {
    rngs[ch].seed(h.options().seed * 104729 + static_cast<uint64_t>(ch));
    h.up(ch).generator = [&, ch](UpOp& op) {
      if (sent[ch] >= ops) return false;
      std::mt19937_64& rng = rngs[ch];
      auto fresh = [&] {
        return make_line(static_cast<unsigned>(rng() % rows), static_cast<unsigned>(rng() % kBanks),
                         static_cast<unsigned>(rng() % 4));
      };
      uint32_t line = !recent[ch].empty() && rng() % 4 == 0 ? recent[ch][rng() % recent[ch].size()] : fresh();
      bool write = static_cast<int>(rng() % 100) < write_percent;
      for (int attempt = 0; write && on_the_way[ch].count(line) && attempt < 8; ++attempt) line = fresh();
      if (write && on_the_way[ch].count(line)) write = false;
      if (recent[ch].size() < 12) {
        recent[ch].push_back(line);
      } else {
        recent[ch][rng() % recent[ch].size()] = line;
      }
      ++sent[ch];
      if (!write) {
        op = critical_read(env, line);
        return true;
      }
      uint64_t mask0 = ~0ull;
      uint64_t mask1 = ~0ull;
      if (rng() % 4 == 0) {
        mask0 = rng() | 1;
        mask1 = rng();
      }
      op = env.make_write(line, mask0, mask1);
      writes.push_back({ch, line});
      on_the_way[ch][line] = writes.size() - 1;
      generated[ch][line] = writes.size() - 1;
      return true;
    };
  }
  h.wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (sent[ch] < ops) return false;
        }
        return env.quiet();
      },
      200 * ops + 40000, "the critical reads and the writes to complete");
  env.finish();
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  uint64_t longest_response = 0;
  uint64_t longest_wr = 0;
  int late_response = 0;
  int late_wr = 0;
  int missing = 0;
  for (const Write& write : writes) {
    if (!write.request || !write.responded || !write.written) {
      if (!missing++) {
        h.error("ch" + std::to_string(write.ch) + ": write to " + hex(write.line) +
                (!write.responded ? " never answered" : " never seen as a WR on the DFI"));
      }
      continue;
    }
    longest_response = std::max(longest_response, write.response - write.request);
    longest_wr = std::max(longest_wr, write.wr - write.request);
    late_response += write.response - write.request > response_bound;
    late_wr += write.wr - write.request > wr_bound;
  }
  if (missing > 1) h.error(std::to_string(missing) + " writes without a response or a WR");
  if (late_response) h.error(std::to_string(late_response) + " write responses later than the bound");
  if (late_wr) h.error(std::to_string(late_wr) + " writes reached the device later than the bound");

  uint64_t reads = 0;
  uint64_t checked = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    reads += h.up(ch).stats().read_done;
    checked += env.model().stats(ch).bytes_checked;
  }
  if (!checked) h.error("no read data was checked");
  std::printf("qos_dr46_writes: W %llu = 2 x (wq_age_max %d + 32 x G %llu) + 1\n", static_cast<unsigned long long>(w),
              cfg.wq_age_max, static_cast<unsigned long long>(g));
  std::printf("RESULT qos_dr46_writes %zu writes, longest response %llu cycles (bound %llu), longest request to WR "
              "%llu cycles (bound %llu), %llu critical reads, %llu bytes checked\n",
              writes.size(), static_cast<unsigned long long>(longest_response),
              static_cast<unsigned long long>(response_bound), static_cast<unsigned long long>(longest_wr),
              static_cast<unsigned long long>(wr_bound), static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(checked));
}

// A saturating stream of critical row hits to one bank of each channel and
// an ordinary read of the same row every few hundred cycles. While the
// ordinary read is eligible, at most the run limit (RUN_MAX, 0 acting as 1)
// of critical grants come before it. All reads share one bank and row, so
// the RD order of the bank is the grant order.
LBN_TEST(qos_run_limit) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  ProbeSettings settings = probe_settings(h);

  // critical grants while the ordinary read is eligible, and the lines that were ahead of it
  uint64_t lines_bound = static_cast<uint64_t>(run_limit(h)) + kLinesAhead;
  uint64_t latency_bound = read_bound(h, lines_bound);

  std::array<Lane, kChannels> lanes;
  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.ch = ch;
    lane.rng.seed(h.options().seed * 6151 + static_cast<uint64_t>(ch));
    lane.bank = static_cast<unsigned>(ch);
    lane.row = 20;
    lane.probes.assign(settings.probes, make_line(lane.row, lane.bank, 3));
  }
  std::vector<Sample> samples = run_probes(env, log, lanes, settings, [&env](Lane& lane, UpOp& op) {
    if (env.h().up(lane.ch).read_credits() == 0) return false;
    op = critical_read(env, make_line(lane.row, lane.bank, static_cast<unsigned>(lane.stream_index++ % 3)));
    return true;
  });
  size_t saturated = 0;
  for (const Sample& s : samples) saturated += s.saturated;
  if (2 * saturated < samples.size()) {
    h.error(std::to_string(saturated) + " of " + std::to_string(samples.size()) +
            " ordinary reads met a saturated read queue");
  }
  std::printf("qos_run_limit: RUN_MAX %d, line bound %llu = run limit %d + %llu, latency bound %llu\n",
              h.cfg().qos_run_max, static_cast<unsigned long long>(lines_bound), run_limit(h),
              static_cast<unsigned long long>(kLinesAhead), static_cast<unsigned long long>(latency_bound));
  report(h, "qos_run_limit_" + std::to_string(h.cfg().qos_run_max), samples, latency_bound, lines_bound, lanes,
         settings.probes);
}

// Write-after-read hold under saturating critical reads. Row hits to one
// bank fill the read queue, three critical reads to one ordinary, then an
// ordinary read R of line L and a full write W of L follow. W waits at the
// ingress until R is pushed, and every request behind W waits with it, so
// nothing enters the read queue during the hold. R is scanned as critical
// while it holds W and a critical read is queued. W's data must reach the
// device before the next pair, or R would be forwarded from it.
LBN_TEST(qos_war_hold) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  ProbeSettings settings = probe_settings(h);

  // Nothing enters the read queue while W holds the ingress, so R is granted after at most the 31
  // other entries, one grant each.
  uint64_t hold_lines = kQueueEntries - 1 + kLinesAhead;
  uint64_t response_bound = 1 + kGrantCycles * kQueueEntries + head_time(h) + kHoldToResponse;

  struct Pair {
    bool sent = false;
    bool answered = false;
    bool stored = false;
    uint64_t request = 0;
    uint64_t response = 0;
    uint64_t next_request = 0;
    int reads_behind = 0;
    unsigned tag = 0;
  };
  std::array<Pair, kChannels> pairs;
  std::array<Lane, kChannels> lanes;
  class PairWatch : public Observer {
   public:
    explicit PairWatch(std::array<Pair, kChannels>& pairs) : pairs_(pairs) {}
    void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
      Pair& pair = pairs_[ch];
      if (req.write) {
        pair.request = cycle;
        pair.tag = req.tag;
      } else if (pair.request && !pair.next_request && ++pair.reads_behind == 2) {
        pair.next_request = cycle;
      }
    }
    void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override {
      Pair& pair = pairs_[ch];
      if (pair.request && !pair.answered && tag == pair.tag) {
        pair.response = cycle;
        pair.answered = true;
      }
    }

   private:
    std::array<Pair, kChannels>& pairs_;
  } watch(pairs);
  h.add_observer(&watch);
  log.on_start = [&](int ch, const QosLog::Start& start) {
    Pair& pair = pairs[ch];
    if (start.write && pair.answered && start.line == lanes[ch].probes[0]) pair.stored = true;
  };

  for (int ch = 0; ch < kChannels; ++ch) {
    Lane& lane = lanes[ch];
    lane.ch = ch;
    lane.rng.seed(h.options().seed * 3571 + static_cast<uint64_t>(ch));
    lane.bank = static_cast<unsigned>(ch);
    lane.row = 24;
    lane.probes = {make_line(lane.row, lane.bank, 3)};
    lane.due = h.cycle() + settings.warmup + draw_gap(lane, settings);
    h.up(ch).generator = [&env, &lane](UpOp& op) {
      if (!lane.streaming || env.h().up(lane.ch).read_credits() == 0) return false;
      uint64_t index = lane.stream_index++;
      op = index % 4 == 3 ? env.make_read(make_line(lane.row, lane.bank, 1 + static_cast<unsigned>(index / 4) % 2))
                          : critical_read(env, make_line(lane.row, lane.bank, 0));
      return true;
    };
  }

  struct Hold {
    int ch;
    uint64_t response;
    uint64_t ahead;
    uint64_t behind;
  };
  std::vector<Hold> holds;
  uint64_t start = h.cycle();
  auto all_finished = [&] {
    for (const Lane& lane : lanes) {
      if (!lane.finished) return false;
    }
    return true;
  };
  while (!all_finished()) {
    if (h.cycle() - start > settings.limit) {
      h.error("time-out after " + std::to_string(settings.limit) + " cycles of held writes");
      break;
    }
    h.step();
    for (Lane& lane : lanes) {
      Pair& pair = pairs[lane.ch];
      if (lane.finished) continue;
      if (!pair.sent) {
        if (h.cycle() < lane.due) continue;
        pair = Pair{};
        pair.sent = true;
        lane.sent_cycle = h.cycle();
        env.push(lane.ch, env.make_read(lane.probes[0]));
        env.push(lane.ch, env.make_write(lane.probes[0]));
        continue;
      }
      if (!pair.answered || !pair.stored || !pair.next_request) {
        if (h.cycle() - lane.sent_cycle > settings.stall_limit) {
          h.error("ch" + std::to_string(lane.ch) + ": the held write to " + hex(lane.probes[0]) +
                  " was not answered and written within " + std::to_string(settings.stall_limit) + " cycles");
          lane.finished = true;
          lane.streaming = false;
        }
        continue;
      }
      uint64_t rd = 0;
      uint64_t ahead = 0;
      if (!log.find_read(lane.ch, lane.probes[0], pair.request - 1, rd, ahead)) {
        h.error("ch" + std::to_string(lane.ch) + ": no RD of the read that held the write to " + hex(lane.probes[0]));
      }
      holds.push_back({lane.ch, pair.response - pair.request, ahead, pair.next_request - pair.request});
      if (h.verbose()) {
        std::printf("ch%d: write request %llu response %llu, R's RD %llu, %llu lines before R\n", lane.ch,
                    static_cast<unsigned long long>(pair.request), static_cast<unsigned long long>(pair.response),
                    static_cast<unsigned long long>(rd), static_cast<unsigned long long>(ahead));
      }
      pair.sent = false;
      lane.due = h.cycle() + draw_gap(lane, settings);
      if (++lane.next == settings.probes) {
        lane.finished = true;
        lane.streaming = false;
      }
    }
  }
  for (Lane& lane : lanes) lane.streaming = false;
  env.finish();
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  uint64_t longest = 0;
  uint64_t most = 0;
  uint64_t behind = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    size_t count = 0;
    int late = 0;
    int crowded = 0;
    for (const Hold& hold : holds) {
      if (hold.ch != ch) continue;
      ++count;
      longest = std::max(longest, hold.response);
      most = std::max(most, hold.ahead);
      behind = std::max(behind, hold.behind);
      late += hold.response > response_bound;
      crowded += hold.ahead > hold_lines;
    }
    std::string who = "ch" + std::to_string(ch) + ": ";
    if (late) {
      h.error(who + std::to_string(late) + " held writes answered later than " + std::to_string(response_bound));
    }
    if (crowded) {
      h.error(who + std::to_string(crowded) + " reads that held a write passed by more than " +
              std::to_string(hold_lines) + " lines");
    }
    if (count < settings.probes) {
      h.error(who + std::to_string(count) + " held writes of " + std::to_string(settings.probes));
    }
  }
  std::printf("qos_war_hold: response bound %llu = 1 + 3 x 32 + T %llu + %llu, line bound %llu\n",
              static_cast<unsigned long long>(response_bound), static_cast<unsigned long long>(head_time(h)),
              static_cast<unsigned long long>(kHoldToResponse), static_cast<unsigned long long>(hold_lines));
  std::printf("RESULT qos_war_hold longest write request to response %llu cycles (bound %llu), most lines before R "
              "%llu (bound %llu), longest wait of the second request behind the write %llu cycles, %zu holds\n",
              static_cast<unsigned long long>(longest), static_cast<unsigned long long>(response_bound),
              static_cast<unsigned long long>(most), static_cast<unsigned long long>(hold_lines),
              static_cast<unsigned long long>(behind), holds.size());
}

namespace {

// mixed traffic whose reads are critical at a given share
struct ClassTraffic {
  std::vector<std::unique_ptr<MixedSource>> sources;
  std::array<std::mt19937_64, kChannels> rngs;

  void start(TopEnv& env, uint64_t ops, int critical_percent, int backpressure) {
    Harness& h = env.h();
    for (int ch = 0; ch < kChannels; ++ch) {
      sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 104729 + static_cast<uint64_t>(ch), ops,
                                                      std::min(64u, env.data_rows())));
      rngs[ch].seed(h.options().seed * 31 + static_cast<uint64_t>(ch));
      MixedSource* source = sources.back().get();
      source->gap_max = 1;
      Upstream& up = h.up(ch);
      up.rdata_ready_percent = 100 - backpressure;
      up.wrsp_ready_percent = 100 - backpressure;
      up.wbeat_gap_percent = 20;
      std::mt19937_64* rng = &rngs[ch];
      up.generator = [source, rng, critical_percent](UpOp& op) {
        if (!source->next(op)) return false;
        op.critical = !op.write && static_cast<int>((*rng)() % 100) < critical_percent;
        return true;
      };
    }
  }

  bool done() const {
    for (const auto& source : sources) {
      if (!source->done()) return false;
    }
    return true;
  }

  void finish(TopEnv& env, uint64_t ops, const char* name) {
    Harness& h = env.h();
    h.wait_until([&] { return done() && env.quiet(); },
                 static_cast<uint64_t>(h.options().get("limit", 150 * ops + 40000)), "the traffic to complete");
    env.finish();
    std::array<uint64_t, 2> reads{};
    uint64_t writes = 0;
    uint64_t checked = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      h.up(ch).generator = nullptr;
      for (int cls = 0; cls < 2; ++cls) reads[cls] += h.up(ch).stats().class_latency[cls].size();
      writes += env.model().stats(ch).write_responses;
      checked += env.model().stats(ch).bytes_checked;
    }
    std::printf("%s: %llu critical and %llu ordinary reads, %llu writes completed, %llu bytes checked\n", name,
                static_cast<unsigned long long>(reads[1]), static_cast<unsigned long long>(reads[0]),
                static_cast<unsigned long long>(writes), static_cast<unsigned long long>(checked));
    if (!reads[0] || !reads[1] || !checked) {
      h.error(std::string(name) + ": a class of reads or the data went unchecked");
    }
  }
};

// waits until every channel has a critical read outstanding
void wait_critical_queued(TopEnv& env, const QosLog& log, uint64_t limit) {
  env.h().wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (log.critical_outstanding(ch) < 2) return false;
        }
        return true;
      },
      limit, "critical reads outstanding on every channel");
}

}  // namespace

// QOS_CTRL written every few hundred cycles while mixed traffic with critical
// reads runs, each value read back. Every request must complete with its data.
LBN_TEST(qos_toggle) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2500));
  ClassTraffic traffic;
  traffic.start(env, ops, 50, 20);
  std::mt19937_64 rng(h.options().seed * 2719 + 1);
  std::array<int, 2> prio_writes{};
  std::array<int, 16> run_writes{};
  int toggles = 0;
  while (!traffic.done()) {
    h.step(150 + rng() % 450);
    int prio_en = toggles % 2 ? 0 : 1;
    int run_max = toggles < 16 ? toggles : static_cast<int>(rng() % 16);
    uint32_t value = qos_value(prio_en, run_max);
    env.write_reg(LBN_QOS_CTRL, value);
    uint32_t seen = env.read_reg(LBN_QOS_CTRL);
    if (seen != value) h.error("QOS_CTRL reads " + hex(seen) + " after " + hex(value) + " was written");
    ++prio_writes[prio_en];
    ++run_writes[run_max];
    ++toggles;
  }
  h.cfg().qos_en = 1;
  h.cfg().qos_run_max = 4;
  env.write_reg(LBN_QOS_CTRL, LBN_QOS_CTRL_RESET);
  traffic.finish(env, ops, "qos_toggle");
  int run_values = 0;
  for (int count : run_writes) run_values += count > 0;
  std::printf("RESULT qos_toggle %d QOS_CTRL writes under traffic, PRIO_EN 0 %d times and 1 %d times, %d RUN_MAX "
              "values\n",
              toggles, prio_writes[0], prio_writes[1], run_values);
  if (!prio_writes[0] || !prio_writes[1] || run_values < 16) h.error("too few settings were written under traffic");
}

// A core reset alone in mid-traffic with critical reads outstanding, an APB
// read and upstream requests offered from the first cycle after it. QOS_CTRL
// must read its reset value afterwards, and the traffic must then complete.
LBN_TEST(qos_core_reset) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1500));
  int resets = static_cast<int>(h.options().get("resets", 2));
  ClassTraffic traffic;
  traffic.start(env, ops, 70, 30);
  std::mt19937_64 rng(h.options().seed * 4241 + 3);
  int critical_at_reset = 0;

  for (int round = 0; round < resets; ++round) {
    uint32_t written = qos_value(round % 2, 9 + round);
    env.write_reg(LBN_QOS_CTRL, written);
    h.step(600 + rng() % 1200);
    wait_critical_queued(env, log, 20000);
    for (int ch = 0; ch < kChannels; ++ch) critical_at_reset += log.critical_outstanding(ch);

    h.set_core_reset(true);
    uint64_t hold = 3 + rng() % 20;
    for (uint64_t i = 0; i < hold; ++i) {
      h.step();
      for (int ch = 0; ch < kChannels; ++ch) {
        if (h.io().req_ready(ch) || h.io().rdata_valid(ch) || h.io().wrsp_valid(ch)) {
          h.error("ch" + std::to_string(ch) + ": upstream port open during the core reset");
        }
      }
    }
    h.set_core_reset(false);
    auto first = h.apb().read(LBN_QOS_CTRL);
    auto fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());

    uint64_t start = h.cycle();
    bool busy = true;
    while (busy) {
      h.step();
      busy = false;
      for (int ch = 0; ch < kChannels; ++ch) busy |= h.io().init_busy(ch);
      if (fill->done && (fill->slverr || fill->abandoned)) fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
      if (h.cycle() - start > 200000) {
        h.error("initialization after the core reset did not end");
        break;
      }
    }
    if (!fill->done || fill->slverr) h.error("FILL_ROWS could not be written after the core reset");
    if (first->done && !first->slverr && !first->abandoned && first->rdata != LBN_QOS_CTRL_RESET) {
      h.error("QOS_CTRL read in the first cycle after the core reset returned " + hex(first->rdata));
    }
    uint32_t after = env.read_reg(LBN_QOS_CTRL);
    std::printf("round %d: QOS_CTRL %s before the reset, %s after it, first read %s\n", round, hex(written).c_str(),
                hex(after).c_str(),
                first->done && !first->slverr ? hex(first->rdata).c_str() : "answered with PSLVERR");
    if (after != LBN_QOS_CTRL_RESET) {
      h.error("QOS_CTRL reads " + hex(after) + " after the core reset, reset value " + hex(LBN_QOS_CTRL_RESET));
    }
  }
  traffic.finish(env, ops, "qos_core_reset");
  uint64_t abandoned = 0;
  for (int ch = 0; ch < kChannels; ++ch) abandoned += env.model().stats(ch).abandoned;
  std::printf("RESULT qos_core_reset %d resets, %d critical reads outstanding at them, %llu requests abandoned\n",
              resets, critical_at_reset, static_cast<unsigned long long>(abandoned));
  if (!abandoned) h.error("no core reset fell on outstanding requests");
}

// An APB reset alone during a QOS_CTRL write, with critical reads
// outstanding, and a QOS_CTRL read as the first transfer after it. An APB
// reset leaves the core registers as they are, so the read must return the
// value settled before the reset or the one in flight, whole.
LBN_TEST(qos_apb_reset) {
  TopEnv env(h);
  env.bring_up();
  check_settings(env);
  QosLog log;
  h.add_observer(&log);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1200));
  int resets = static_cast<int>(h.options().get("resets", 3));
  ClassTraffic traffic;
  traffic.start(env, ops, 70, 30);
  std::mt19937_64 rng(h.options().seed * 7001 + 9);
  int busy_rises = 0;
  class BusyWatch : public Observer {
   public:
    explicit BusyWatch(int& rises) : rises_(rises) {}
    void on_init_busy(int ch, uint64_t cycle, bool busy) override {
      (void)ch;
      (void)cycle;
      if (busy) ++rises_;
    }

   private:
    int& rises_;
  } busy(busy_rises);
  h.add_observer(&busy);

  for (int round = 0; round < resets; ++round) {
    h.step(400 + rng() % 800);
    wait_critical_queued(env, log, 20000);
    uint32_t settled = qos_value(round % 2, 5 + 3 * round);
    env.write_reg(LBN_QOS_CTRL, settled);
    uint32_t in_flight = qos_value((round + 1) % 2, 15 - round);

    auto abandoned = h.apb().write(LBN_QOS_CTRL, in_flight);
    h.wait_pclk(1 + rng() % 3);
    h.set_apb_reset(true);
    h.wait_pclk(2 + rng() % 4);
    h.set_apb_reset(false);
    auto first = h.apb().read(LBN_QOS_CTRL);
    h.wait_until([&] { return first->done; }, 20000, "QOS_CTRL read after the APB reset");
    (void)abandoned;
    std::printf("round %d: QOS_CTRL %s settled, %s in flight at the APB reset, first read %s\n", round,
                hex(settled).c_str(), hex(in_flight).c_str(), hex(first->rdata).c_str());
    if (first->slverr) h.error("QOS_CTRL read after an APB reset alone answered PSLVERR");
    if (first->rdata != settled && first->rdata != in_flight) {
      h.error("QOS_CTRL reads " + hex(first->rdata) + " after the APB reset, expected " + hex(settled) + " or " +
              hex(in_flight));
    }
  }
  env.write_reg(LBN_QOS_CTRL, LBN_QOS_CTRL_RESET);
  traffic.finish(env, ops, "qos_apb_reset");
  std::printf("RESULT qos_apb_reset %d resets, up_init_busy rose %d times\n", resets, busy_rises);
  if (busy_rises) h.error("up_init_busy rose after an APB reset alone");
}
