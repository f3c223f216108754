#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_set>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "regmap.h"
#include "trace_file.h"
#include "txn_model.h"
#include "upstream.h"

namespace lbn {

using TraceStreams = std::array<std::vector<TraceRequest>, kChannels>;

// Data-bus and command counts of every channel inside a window of cycles.
class BusMeter : public Observer {
 public:
  struct Channel {
    uint64_t atoms = 0;
    uint64_t acts = 0;
    uint64_t read_lines = 0;
    uint64_t write_lines = 0;
    uint64_t refreshes = 0;
    // a REFab counts once for every bank
    uint64_t bank_refreshes = 0;
    uint64_t first_atom = 0;
    uint64_t last_atom = 0;
    bool seen = false;
  };

  void start() {
    running_ = true;
    channel_ = {};
  }
  void stop() { running_ = false; }
  const Channel& channel(int ch) const { return channel_[ch]; }

  // atoms per slot between the first and the last column command
  double utilization(int ch) const {
    const Channel& c = channel_[ch];
    if (!c.seen) return 0.0;
    return static_cast<double>(c.atoms) / (2.0 * static_cast<double>(c.last_atom - c.first_atom + 1));
  }
  double bytes_per_act(int ch) const {
    const Channel& c = channel_[ch];
    return c.acts ? 128.0 * static_cast<double>(c.read_lines + c.write_lines) / static_cast<double>(c.acts) : 0.0;
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)cycle;
    (void)slot;
    if (!running_) return;
    if (cmd.op == RowOp::ACT) ++channel_[ch].acts;
    if (cmd.op == RowOp::REFPB || cmd.op == RowOp::REFAB) ++channel_[ch].refreshes;
    if (cmd.op == RowOp::REFPB) ++channel_[ch].bank_refreshes;
    if (cmd.op == RowOp::REFAB) channel_[ch].bank_refreshes += kBanks;
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    if (!running_) return;
    Channel& c = channel_[ch];
    if (!c.seen) c.first_atom = cycle;
    c.seen = true;
    c.last_atom = cycle;
    ++c.atoms;
    if ((event.cmd.col & 3) != 0) return;
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    ++(read ? c.read_lines : c.write_lines);
  }

 private:
  bool running_ = false;
  std::array<Channel, kChannels> channel_{};
};

// Prints every DFI command and upstream transfer of one channel, for +cmdlog=<ch>.
class CommandLog : public Observer {
 public:
  explicit CommandLog(int ch) : ch_(ch) {}
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (ch == ch_) std::printf("%8llu.%d row %s\n", static_cast<unsigned long long>(cycle), slot, row_cmd_text(cmd).c_str());
  }
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    if (ch == ch_) {
      std::printf("%8llu.%d col %s line 0x%06x\n", static_cast<unsigned long long>(cycle), slot,
                  col_cmd_text(event.cmd).c_str(), event.line);
    }
  }
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (ch == ch_) {
      std::printf("%8llu   req %s line 0x%06x tag %u\n", static_cast<unsigned long long>(cycle),
                  req.write ? "write" : "read", req.addr, req.tag);
    }
  }
  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    if (ch == ch_) {
      std::printf("%8llu   rdata tag %u beat %u%s\n", static_cast<unsigned long long>(cycle), beat.tag, beat.beat,
                  beat.error ? " error" : "");
    }
  }
  void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override {
    if (ch == ch_) std::printf("%8llu   wrsp tag %u\n", static_cast<unsigned long long>(cycle), tag);
  }
  void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) override {
    (void)data;
    if (ch == ch_) {
      std::printf("%8llu   wbeat tag %u beat %u mask %016llx\n", static_cast<unsigned long long>(cycle), tag, beat,
                  static_cast<unsigned long long>(mask));
    }
  }
  void on_credit(int ch, uint64_t cycle, unsigned read_credits, unsigned write_credits) override {
    if (ch == ch_) {
      std::printf("%8llu   credit read %u write %u\n", static_cast<unsigned long long>(cycle), read_credits,
                  write_credits);
    }
  }

 private:
  int ch_;
};

// The harness with the transaction model attached, the fill region set from
// +fill_rows, and the common steps of a top-level test.
class TopEnv {
 public:
  explicit TopEnv(Harness& h) : h_(h), model_(h) {
    h_.add_observer(&model_);
    h_.add_observer(&meter_);
    if (h_.options().has("cmdlog")) {
      log_ = std::make_unique<CommandLog>(static_cast<int>(h_.options().get("cmdlog", 0)));
      h_.add_observer(log_.get());
    }
    model_.base = [this](int ch, uint32_t line, bool disturbed) { return base_image(ch, line, disturbed); };
    for (int ch = 0; ch < kChannels; ++ch) {
      Shadow& shadow = h_.up(ch).shadow;
      shadow.base = [this, ch, fill = shadow.base](uint32_t line) {
        if (!preloaded_[ch].count(line)) return fill(line);
        LineImage image = base_image(ch, line, false);
        ShadowLine known;
        known.byte = image.byte;
        known.known = image.known;
        return known;
      };
    }
    rng_.seed(h_.options().seed * 0x51afd6ed4e5ull + 17);
    if (!h_.options().has("fill_rows")) h_.set_fill_rows(64);
    model_.set_line_error_flag(h_.options().get("line_error_flag", 1) != 0);
  }

  Harness& h() { return h_; }
  TxnModel& model() { return model_; }
  BusMeter& meter() { return meter_; }
  std::mt19937_64& rng() { return rng_; }

  // rows that hold known data after initialization
  unsigned data_rows() const { return h_.build().ecc ? std::max(1u, std::min(h_.fill_rows(), 65536u)) : 65536u; }

  LineImage base_image(int ch, uint32_t line, bool disturbed) {
    LineImage image;
    if (h_.build().ecc && !preloaded_[ch].count(line)) {
      if (line_row(line) < h_.fill_rows()) image.known = {~0ull, ~0ull};
      return image;
    }
    if (disturbed) return image;
    LineData data = h_.device(ch).initial_line(line);
    for (int i = 0; i < kLineBytes; ++i) image.byte[i] = static_cast<uint8_t>(data.word[i / 8] >> (8 * (i % 8)));
    image.known = {~0ull, ~0ull};
    return image;
  }

  // +pd_en=0 keeps power-down off, for runs that must avoid its entry
  void bring_up() {
    h_.bring_up();
    if (h_.options().has("pd_en")) {
      h_.cfg().pd_en = static_cast<int>(h_.options().get("pd_en", 1));
      write_ctrl();
    }
  }

  // every channel quiet in the harness and in the model
  bool quiet() const {
    if (!h_.all_idle()) return false;
    for (int ch = 0; ch < kChannels; ++ch) {
      if (!model_.quiet(ch)) return false;
    }
    return true;
  }

  void wait_quiet(uint64_t limit, const std::string& what) {
    h_.wait_until([this] { return quiet(); }, limit, what);
    h_.step(64);
  }

  // Ends a test: every request complete, then every write in the device and
  // every credit home. Writes drain when no read is eligible, or at the latest
  // when the write-age timer runs out, so the wait after quiet is bounded by
  // twice WQ_CTRL.AGE_MAX.
  void finish(uint64_t limit = 200000) {
    wait_quiet(limit, "every request to complete");
    uint64_t settle_limit = 2 * static_cast<uint64_t>(h_.cfg().wq_age_max) + 256;
    uint64_t start = h_.cycle();
    while (!credits_home() && h_.cycle() - start < settle_limit) h_.step();
    if (h_.cycle() - start > 64) {
      std::printf("note: credits came home %llu cycles after the last completion\n",
                  static_cast<unsigned long long>(h_.cycle() - start));
    }
    for (int ch = 0; ch < kChannels; ++ch) {
      const Upstream& up = h_.up(ch);
      if (up.read_credits() != model_.read_credits(ch) || up.write_credits() != model_.write_credits(ch)) {
        h_.error("ch" + std::to_string(ch) + ": the slice holds " + std::to_string(up.read_credits()) + " and " +
                 std::to_string(up.write_credits()) + " credits, the model counts " +
                 std::to_string(model_.read_credits(ch)) + " and " + std::to_string(model_.write_credits(ch)));
      }
    }
    model_.final_check();
    check_device();
    if (h_.failed()) throw TestFailure(h_.failure());
  }

  bool credits_home() const {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (model_.read_credits(ch) != kReadCredits || model_.write_credits(ch) != kWriteCredits) return false;
    }
    return true;
  }

  // the device holds the newest write to every byte that a write touched
  void check_device() {
    for (int ch = 0; ch < kChannels; ++ch) {
      int wrong = 0;
      for (uint32_t line : model_.written_lines(ch)) {
        LineImage expected = model_.expected_now(ch, line);
        LineData stored = h_.device(ch).read_line(line);
        for (int i = 0; i < kLineBytes; ++i) {
          unsigned beat = static_cast<unsigned>(i / 64);
          if (!((expected.known[beat] >> (i % 64)) & 1) || model_.poisoned(ch, line, beat)) continue;
          uint8_t seen = static_cast<uint8_t>(stored.word[i / 8] >> (8 * (i % 8)));
          if (seen == expected.byte[i]) continue;
          if (!wrong++) {
            char text[128];
            std::snprintf(text, sizeof text, "ch%d: device line 0x%06x byte %d is 0x%02x, the newest write gave 0x%02x",
                          ch, line, i, seen, expected.byte[i]);
            h_.error(text);
          }
          break;
        }
      }
      if (wrong > 1) h_.error("ch" + std::to_string(ch) + ": " + std::to_string(wrong) + " lines differ in the device");
    }
  }

  UpOp make_write(uint32_t line, uint64_t mask0 = ~0ull, uint64_t mask1 = ~0ull, int gap = 0) {
    UpOp op;
    op.write = true;
    op.addr = line;
    op.gap = gap;
    for (auto& w : op.data) w = rng_();
    op.mask = {mask0, mask1};
    return op;
  }

  UpOp make_read(uint32_t line, int gap = 0) {
    UpOp op;
    op.addr = line;
    op.gap = gap;
    return op;
  }

  UpOp from_trace(const TraceRequest& request) {
    UpOp op = request.write ? make_write(request.line, request.mask[0], request.mask[1]) : make_read(request.line);
    op.critical = request.critical;
    return op;
  }

  // From now on every read that the feed sends outside the fill rows of an
  // ECC build finds its line in the device with its initial data and the check
  // bytes of that data, as in a build without ECC. Only for traces without
  // writes, because a line is loaded when its read is offered.
  void preload_reads() { preload_ = h_.build().ecc; }

  // a trace that sends one stream to every channel
  std::vector<TraceRequest> trace(const std::string& name) {
    std::vector<TraceRequest> requests = load(name);
    if (!requests.empty() && requests.front().channel >= 0) fail_trace("trace " + name + " holds a stream per channel");
    return requests;
  }

  // The requests of each channel. A trace with "C <n>" lines gives each
  // channel its own stream, and one without them gives every channel the same.
  TraceStreams streams(const std::string& name) {
    std::vector<TraceRequest> requests = load(name);
    bool split = requests.front().channel >= 0;
    TraceStreams out;
    for (const TraceRequest& request : requests) {
      if ((request.channel >= 0) != split || request.channel >= kChannels) {
        fail_trace("trace " + name + " has requests outside a stream of channels 0 to " +
                   std::to_string(kChannels - 1));
      }
      if (split) {
        out[request.channel].push_back(request);
      } else {
        for (auto& stream : out) stream.push_back(request);
      }
    }
    for (int ch = 0; ch < kChannels; ++ch) {
      if (out[ch].empty()) fail_trace("trace " + name + " holds no stream for channel " + std::to_string(ch));
    }
    return out;
  }

  // called on each request of the feed before it is offered
  std::function<void(int ch, TraceRequest& request)> before_offer;

  // Sends the trace on each of the first channels, every request as soon as
  // the slice holds a credit for it.
  void feed(const std::vector<TraceRequest>& trace, int channels) {
    TraceStreams streams;
    streams.fill(trace);
    feed(streams, channels);
  }
  void feed(const TraceStreams& streams, int channels) {
    for (int ch = 0; ch < channels && preload_; ++ch) {
      for (const TraceRequest& request : streams[ch]) {
        if (request.write) fail_trace("a trace with writes is sent with its reads' lines loaded");
      }
    }
    feeding_ = streams;
    fed_.fill(0);
    stopped_ = false;
    for (int ch = 0; ch < channels; ++ch) {
      h_.up(ch).generator = [this, ch](UpOp& op) {
        if (stopped_ || fed_[ch] >= feeding_[ch].size()) return false;
        TraceRequest request = feeding_[ch][fed_[ch]++];
        if (before_offer) before_offer(ch, request);
        if (preload_ && !request.write) preload(ch, request.line);
        op = from_trace(request);
        return true;
      };
    }
  }
  bool fed(int channels) const {
    for (int ch = 0; ch < channels; ++ch) {
      if (fed_[ch] < feeding_[ch].size()) return false;
    }
    return true;
  }
  bool ran_out(int ch) const { return fed_[ch] >= feeding_[ch].size(); }
  // no further request of the trace is offered
  void stop_feed() { stopped_ = true; }

  // requests sent through push, counted so that push_late can wait for them
  void push(int ch, const UpOp& op) {
    ++pushed_[ch];
    h_.up(ch).push(op);
  }

  uint64_t accepted(int ch) const { return h_.up(ch).stats().reads + h_.up(ch).stats().writes; }

  // Sends op once every earlier request of the channel is accepted, with its
  // two data beats held back by 1 to delay cycles each.
  void push_late(int ch, const UpOp& op, int delay) {
    Upstream& up = h_.up(ch);
    uint64_t target = pushed_[ch];
    h_.wait_until([&] { return accepted(ch) >= target; }, 20000, "earlier requests to be accepted");
    int percent = up.wbeat_gap_percent;
    int gap_max = up.wbeat_gap_max;
    up.wbeat_gap_percent = 100;
    up.wbeat_gap_max = std::max(1, delay);
    push(ch, op);
    h_.wait_until([&] { return accepted(ch) > target; }, 20000, "late-beat request to be accepted");
    up.wbeat_gap_percent = percent;
    up.wbeat_gap_max = gap_max;
  }

  // a register write that must be accepted
  void write_reg(uint32_t addr, uint32_t value) {
    if (!h_.apb_write(addr, value)) {
      char text[96];
      std::snprintf(text, sizeof text, "APB write of 0x%08x to 0x%04x answered with PSLVERR", value, addr);
      h_.error(text);
    }
  }

  uint32_t read_reg(uint32_t addr) {
    bool slverr = false;
    uint32_t value = h_.apb_read(addr, &slverr);
    if (slverr) {
      char text[64];
      std::snprintf(text, sizeof text, "APB read of 0x%04x answered with PSLVERR", addr);
      h_.error(text);
    }
    return value;
  }

  // Applies timing through the inactive set. The update's mode-register
  // writes are checked only by check_apply, because some tests set MR_RL of
  // the device models themselves after the apply.
  ApplyRecord apply_timing(const Timing& timing) { return h_.apply_timing_set(timing, 50000); }

  // The writes of an apply against the registers that differ between its two
  // sets, in the order MR_RL, MR_WL, MR_WR, each tMRD after the one before,
  // and every one issued before BUSY was seen low. TSET_DONE must be set, and
  // it is cleared here.
  void check_apply(const ApplyRecord& record) {
    std::vector<unsigned> expected;
    if (record.after.t_rl != record.before.t_rl) expected.push_back(MR_RL);
    if (record.after.t_wl != record.before.t_wl) expected.push_back(MR_WL);
    if (record.after.t_wr != record.before.t_wr) expected.push_back(MR_WR);
    h_.check_apply_writes(record);
    for (int ch = 0; ch < kChannels; ++ch) {
      const UpdateRecord& update = record.channel[ch];
      std::string who = "ch" + std::to_string(ch) + ": ";
      if (update.expected != expected) h_.error(who + "the device model expected other update writes than the sets give");
      if (update.writes.size() != expected.size()) {
        h_.error(who + std::to_string(update.writes.size()) + " mode-register writes in the update, " +
                 std::to_string(expected.size()) + " expected");
      }
      for (size_t i = 0; i < update.writes.size(); ++i) {
        const ModeWrite& write = update.writes[i];
        if (i < expected.size() && write.addr != expected[i]) h_.error(who + "update writes out of order");
        if (write.cycle >= record.end_cycle) h_.error(who + "an update write came after BUSY was seen low");
        if (i == 0) continue;
        const ModeWrite& previous = update.writes[i - 1];
        int64_t gap = (2 * static_cast<int64_t>(write.cycle) + write.slot) -
                      (2 * static_cast<int64_t>(previous.cycle) + previous.slot);
        if (gap < record.after.t_mrd) h_.error(who + "update writes closer than tMRD");
      }
      const DeviceModel& device = h_.device(ch);
      if (device.mode_register(MR_RL) != record.after.t_rl || device.mode_register(MR_WL) != record.after.t_wl ||
          device.mode_register(MR_WR) != record.after.t_wr) {
        h_.error(who + "the device latencies differ from the applied set after the update");
      }
    }
    if (!record.busy_seen && !expected.empty()) h_.error("BUSY never seen high during an apply with update writes");
    if (!(read_reg(LBN_IRQ_STATUS) & LBN_IRQ_TSET_DONE_MASK)) h_.error("TSET_DONE not set after the apply");
    write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_DONE_MASK);
  }

  void print_apply(const ApplyRecord& record) {
    const UpdateRecord& update = record.channel[0];
    std::printf("apply to set %c: APPLY at %llu, load at %llu, %zu writes", record.target ? 'B' : 'A',
                static_cast<unsigned long long>(record.apply_cycle),
                static_cast<unsigned long long>(record.load_cycle), update.writes.size());
    if (!update.writes.empty()) {
      std::printf(" from %llu.%d to %llu.%d", static_cast<unsigned long long>(update.writes.front().cycle),
                  update.writes.front().slot, static_cast<unsigned long long>(update.writes.back().cycle),
                  update.writes.back().slot);
    }
    std::printf(", BUSY low seen at %llu\n", static_cast<unsigned long long>(record.end_cycle));
  }

  // the current controller settings, written to every control register
  void write_ctrl() {
    for (const auto& [addr, value] : regmap::ctrl_writes(h_.cfg())) write_reg(addr, value);
    h_.apply_model_settings();
  }

 private:
  std::vector<TraceRequest> load(const std::string& name) {
    std::string path = h_.options().get_string("cases", "dv/tests/cases") + "/" + name + ".trace";
    std::string error;
    std::vector<TraceRequest> requests = load_trace(path, error);
    if (!error.empty()) fail_trace(error);
    return requests;
  }

  void preload(int ch, uint32_t line) {
    if (line_row(line) < h_.fill_rows() || preloaded_[ch].count(line)) return;
    LineData data = h_.device(ch).initial_line(line);
    for (unsigned beat = 0; beat < 2; ++beat) {
      Beat words;
      uint64_t check = 0;
      for (int w = 0; w < kBeatWords; ++w) {
        words.word[w] = data.word[beat * kBeatWords + w];
        check |= static_cast<uint64_t>(ecc_check_byte(words.word[w])) << (8 * w);
      }
      h_.device(ch).write_beat(line, beat, words, check, 0);
    }
    preloaded_[ch].insert(line);
  }

  [[noreturn]] void fail_trace(const std::string& error) {
    h_.error(error);
    throw TestFailure(error);
  }

  Harness& h_;
  TxnModel model_;
  BusMeter meter_;
  std::unique_ptr<CommandLog> log_;
  std::mt19937_64 rng_;
  TraceStreams feeding_;
  bool stopped_ = false;
  bool preload_ = false;
  std::array<std::unordered_set<uint32_t>, kChannels> preloaded_;
  std::array<size_t, kChannels> fed_{};
  std::array<uint64_t, kChannels> pushed_{};
};

// Random reads and writes over rows [0, rows), a share of them to a few
// recently used lines so that requests meet on one line.
class MixedSource {
 public:
  MixedSource(TopEnv& env, uint64_t seed, uint64_t count, unsigned rows)
      : env_(env), rng_(seed), remaining_(count), rows_(std::max(1u, rows)) {}

  int read_percent = 55;
  int partial_percent = 25;
  int empty_percent = 3;
  int reuse_percent = 25;
  int gap_max = 2;
  unsigned hot_lines = 12;

  bool next(UpOp& op) {
    if (!remaining_) return false;
    --remaining_;
    uint32_t line;
    if (!recent_.empty() && static_cast<int>(rng_() % 100) < reuse_percent) {
      line = recent_[rng_() % recent_.size()];
    } else {
      line = make_line(static_cast<unsigned>(rng_() % rows_), static_cast<unsigned>(rng_() % kBanks),
                       static_cast<unsigned>(rng_() % 4));
      if (recent_.size() < hot_lines) {
        recent_.push_back(line);
      } else {
        recent_[rng_() % recent_.size()] = line;
      }
    }
    int gap = gap_max > 0 ? static_cast<int>(rng_() % (gap_max + 1)) : 0;
    if (static_cast<int>(rng_() % 100) < read_percent) {
      op = env_.make_read(line, gap);
      return true;
    }
    uint64_t mask0 = ~0ull;
    uint64_t mask1 = ~0ull;
    int kind = static_cast<int>(rng_() % 100);
    if (kind < empty_percent) {
      mask0 = 0;
      mask1 = 0;
    } else if (kind < empty_percent + partial_percent) {
      mask0 = rng_() & rng_();
      mask1 = rng_() | rng_();
      if (rng_() % 3 == 0) (rng_() % 2 ? mask0 : mask1) = 0;
    }
    op = env_.make_write(line, mask0, mask1, gap);
    return true;
  }

  bool done() const { return remaining_ == 0; }

 private:
  TopEnv& env_;
  std::mt19937_64 rng_;
  uint64_t remaining_;
  unsigned rows_;
  std::vector<uint32_t> recent_;
};

// Mixed traffic on every channel until it completes and every write has
// reached the device, so that settings can be changed on idle channels.
// Channel ch draws from seed_base + ch.
inline void run_mixed_traffic(TopEnv& env, uint64_t ops, unsigned rows, int read_percent,
                              uint64_t seed_base, const char* what) {
  Harness& h = env.h();
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<MixedSource>(env, seed_base + static_cast<uint64_t>(ch), ops, rows));
    MixedSource* source = sources.back().get();
    source->read_percent = read_percent;
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  h.wait_until(
      [&] {
        for (const auto& source : sources) {
          if (!source->done()) return false;
        }
        return env.quiet();
      },
      200 * ops + 40000, what);
  h.wait_until([&] { return env.credits_home(); }, 4 * static_cast<uint64_t>(h.cfg().wq_age_max) + 2000,
               "every write to reach the device");
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;
}

// Flips data bits of one word in the device, leaving its check byte.
inline void plant_error(DeviceModel& device, uint32_t line, unsigned word, const std::vector<int>& bits) {
  LineData stored = device.read_line(line);
  unsigned beat = word / kBeatWords;
  Beat data;
  uint64_t check = 0;
  for (int w = 0; w < kBeatWords; ++w) {
    data.word[w] = stored.word[beat * kBeatWords + w];
    check |= static_cast<uint64_t>(stored.check[beat * kBeatWords + w]) << (8 * w);
  }
  for (int bit : bits) data.word[word % kBeatWords] ^= 1ull << bit;
  device.write_beat(line, beat, data, check, 0);
}

inline std::string percent(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f%%", 100.0 * value);
  return text;
}

}  // namespace lbn
