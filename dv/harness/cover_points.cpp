#include "cover_points.h"

#include <array>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>

#include "harness.h"
#include "regmap.h"
#include "switch_tracker.h"
#include "txn_model.h"

namespace lbn {
namespace {

enum Point {
  kOrderForward,
  kOrderLink,
  kOrderCoalesce,
  kOrderWawDependency,
  kOrderWarHold,
  kReadErrorLine,
  kReadFaultLine,
  kPowerDownEntry,
  kSelfRefreshEntry,
  kActiveAfterLowPower,
  kLowPowerAck,
  kTrainingWindow,
  kTrainingWindowLowPower,
  kCoreResetAlone,
  kApbResetAlone,
  kBothResets,
  kCriticalRead,
  kCriticalWrite,
  kBothClassesOutstanding,
  kPointCount,
};

const std::array<const char*, kPointCount> kPointNames = {
    "order_forward",
    "order_link",
    "order_coalesce",
    "order_waw_dependency",
    "order_war_hold",
    "read_error_line",
    "read_fault_line",
    "power_down_entry",
    "self_refresh_entry",
    "active_after_low_power",
    "low_power_ack",
    "training_window",
    "training_window_low_power",
    "core_reset_alone",
    "apb_reset_alone",
    "both_resets",
    "critical_read",
    "critical_write",
    "both_classes_outstanding",
};

// events met in each step of a frequency switch, counted as
// switch_<step>_<event>
enum SwitchEvent {
  kEventCoreReset,
  kEventApbReset,
  kEventTraining,
  kEventPowerRequest,
  kEventApplyInInit,
  kEventSecondApply,
  kEventCount,
};

const std::array<const char*, kEventCount> kEventNames = {
    "core_reset", "apb_reset", "training", "power_request", "apply_in_init", "second_apply",
};

struct WriteRecord {
  uint32_t line = 0;
  bool full = true;
};

struct ReadRecord {
  uint32_t line = 0;
  uint64_t device_reads = 0;
  uint64_t bad_beats = 0;
  std::shared_ptr<WriteRecord> write;
  bool error = false;
  bool critical = false;
};

// line starts on the DFI and the newest upstream write of one line
struct LineState {
  uint64_t device_reads = 0;
  uint64_t device_writes = 0;
  std::shared_ptr<WriteRecord> newest_write;
  uint64_t writes_at_newest = 0;
  int open_reads = 0;
  uint64_t reads_at_open = 0;
  unsigned window_writes = 0;
  uint64_t window_device_writes = 0;
  bool window_met = false;
};

struct ChannelState {
  std::unordered_map<uint32_t, LineState> lines;
  std::map<unsigned, ReadRecord> reads;
  std::map<unsigned, std::shared_ptr<WriteRecord>> writes;
  uint64_t bad_beats = 0;
  bool window_open = false;
  // outstanding reads by class, 0 ordinary and 1 critical
  std::array<int, 2> class_reads{};
};

class PortCover : public Observer {
 public:
  explicit PortCover(Harness& h) : h_(h) {
    const std::string flag = "+verilator+coverage+file+";
    for (const auto& arg : h.options().args) {
      if (arg.compare(0, flag.size(), flag) != 0) continue;
      std::string path = arg.substr(flag.size());
      size_t slash = path.rfind('/');
      path_ = (slash == std::string::npos ? std::string() : path.substr(0, slash + 1)) + "cover_points.txt";
    }
  }

  void write() const {
    if (path_.empty()) return;
    FILE* file = std::fopen(path_.c_str(), "w");
    if (!file) {
      std::printf("ERROR cannot write %s\n", path_.c_str());
      return;
    }
    for (int point = 0; point < kPointCount; ++point) {
      std::fprintf(file, "%s %llu\n", kPointNames[point], static_cast<unsigned long long>(counts_[point]));
    }
    for (int step = 1; step <= kSwitchSteps; ++step) {
      for (int event = 0; event < kEventCount; ++event) {
        std::fprintf(file, "switch_%s_%s %llu\n", switch_step_name(static_cast<SwitchStep>(step)), kEventNames[event],
                     static_cast<unsigned long long>(switch_counts_[step - 1][event]));
      }
    }
    std::fclose(file);
  }

  // resets
  void on_core_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    if (asserted) {
      switch_event(kEventCoreReset);
      step_ = SwitchStep::kNone;
      core_ = true;
      core_alone_ = !apb_;
      if (apb_) {
        apb_alone_ = false;
        both_ = true;
      }
      for (auto& channel : channels_) channel = ChannelState{};
      return;
    }
    core_ = false;
    if (core_alone_) ++counts_[kCoreResetAlone];
    if (!apb_ && !apb_alone_ && both_) ++counts_[kBothResets];
    both_ = apb_;
  }

  void on_apb_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    if (asserted) {
      switch_event(kEventApbReset);
      apb_ = true;
      apb_alone_ = !core_;
      if (core_) {
        core_alone_ = false;
        both_ = true;
      }
      return;
    }
    apb_ = false;
    if (apb_alone_) ++counts_[kApbResetAlone];
    if (!core_ && both_) {
      ++counts_[kBothResets];
      both_ = false;
    }
  }

  // Line history starts over after initialization, because the fill writes
  // every line of the fill rows.
  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    (void)cycle;
    if (!busy) channels_[ch] = ChannelState{};
  }

  // upstream
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    (void)cycle;
    ChannelState& channel = channels_[ch];
    LineState& line = channel.lines[req.addr];
    bool write_pending = line.newest_write && line.device_writes == line.writes_at_newest;
    if (req.critical) ++counts_[req.write ? kCriticalWrite : kCriticalRead];
    if (!req.write) {
      ++channel.class_reads[req.critical];
      if (channel.class_reads[!req.critical]) ++counts_[kBothClassesOutstanding];
      ReadRecord& read = channel.reads[req.tag];
      read = ReadRecord{};
      read.critical = req.critical;
      read.line = req.addr;
      read.device_reads = line.device_reads;
      read.bad_beats = channel.bad_beats;
      if (write_pending) {
        read.write = line.newest_write;
        return;
      }
      if (!line.open_reads) line.reads_at_open = line.device_reads;
      ++line.open_reads;
      return;
    }
    if (line.open_reads && line.device_reads == line.reads_at_open) ++counts_[kOrderWarHold];
    if (write_pending) line.window_met = true;
    if (!line.window_writes) line.window_device_writes = line.device_writes;
    ++line.window_writes;
    channel.window_open = true;
    auto record = std::make_shared<WriteRecord>();
    record->line = req.addr;
    line.newest_write = record;
    line.writes_at_newest = line.device_writes;
    channel.writes[req.tag] = record;
  }

  void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) override {
    (void)cycle;
    (void)beat;
    (void)data;
    auto found = channels_[ch].writes.find(tag);
    if (found != channels_[ch].writes.end() && mask != ~0ull) found->second->full = false;
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    (void)cycle;
    ChannelState& channel = channels_[ch];
    auto found = channel.reads.find(beat.tag);
    if (found == channel.reads.end()) return;
    ReadRecord& read = found->second;
    read.error |= beat.error;
    if (beat.beat != 1) return;

    LineState& line = channel.lines[read.line];
    bool device_read = line.device_reads != read.device_reads;
    if (read.write && read.write->full && !device_read) ++counts_[kOrderForward];
    if (read.write && !read.write->full && device_read) ++counts_[kOrderLink];
    if (read.error) {
      ++counts_[kReadErrorLine];
      bool decoded_clean = h_.build().ecc && channel.bad_beats == read.bad_beats;
      if (decoded_clean || !h_.build().ecc) ++counts_[kReadFaultLine];
    }
    if (!read.write && line.open_reads) --line.open_reads;
    if (channel.class_reads[read.critical]) --channel.class_reads[read.critical];
    channel.reads.erase(found);
  }

  // dfi
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)cycle;
    (void)slot;
    if (!event.line_valid || event.atom != 0) return;
    LineState& line = channels_[ch].lines[event.line];
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    ++(read ? line.device_reads : line.device_writes);
  }

  void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) override {
    (void)cycle;
    if (!h_.build().ecc) return;
    for (int word = 0; word < kBeatWords; ++word) {
      if (ecc_classify(data.word[word], static_cast<uint8_t>(check >> (8 * word))) == 2) {
        ++channels_[ch].bad_beats;
        return;
      }
    }
  }

  void on_phymstr(int ch, uint64_t cycle, bool req, bool ack) override {
    (void)ch;
    (void)cycle;
    if (req && !ack) switch_event(kEventTraining);
    if (!req || !ack) return;
    ++counts_[kTrainingWindow];
    if (state_ != PWR_ACTIVE) ++counts_[kTrainingWindowLowPower];
  }

  // A second APPLY is refused with PSLVERR while an apply runs, which tells
  // it from the write that started the switch.
  void on_apb(uint64_t pclk_cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override {
    (void)pclk_cycle;
    if (!write) return;
    if (addr == LBN_PSTATE_REQ) switch_event(kEventPowerRequest);
    if (addr == LBN_TSET_CTRL && (data & LBN_TSET_CTRL_APPLY_MASK) && slverr) switch_event(kEventSecondApply);
  }

  // Once every write credit of a channel is home, each accepted write has
  // reached the device or been merged, so the line counts are final.
  void on_cycle_end(uint64_t cycle) override {
    (void)cycle;
    SwitchStep step = h_.tracker().step();
    if (step != step_) init_counted_ = false;
    step_ = step;
    PwrState request = h_.io().pwr_req();
    if (request != pwr_req_) switch_event(kEventPowerRequest);
    pwr_req_ = request;
    bool initializing = false;
    for (int ch = 0; ch < kChannels; ++ch) initializing |= h_.up(ch).init_busy();
    if (initializing && !init_counted_ && step_ != SwitchStep::kNone) {
      switch_event(kEventApplyInInit);
      init_counted_ = true;
    }

    PwrState state = h_.io().pwr_state();
    if (state != state_) {
      if (state == PWR_POWER_DOWN) ++counts_[kPowerDownEntry];
      if (state == PWR_SELF_REF) ++counts_[kSelfRefreshEntry];
      if (state == PWR_ACTIVE) ++counts_[kActiveAfterLowPower];
      state_ = state;
    }
    bool ack = h_.io().pwr_ack();
    if (ack && !ack_ && state != PWR_ACTIVE) ++counts_[kLowPowerAck];
    ack_ = ack;

    for (int ch = 0; ch < kChannels; ++ch) {
      ChannelState& channel = channels_[ch];
      if (!channel.window_open) continue;
      const Upstream& up = h_.up(ch);
      if (up.write_credits() != kWriteCredits || up.outstanding_writes()) continue;
      for (auto& [address, line] : channel.lines) {
        (void)address;
        if (!line.window_writes) continue;
        uint64_t device_writes = line.device_writes - line.window_device_writes;
        if (line.window_met && device_writes < line.window_writes) ++counts_[kOrderCoalesce];
        if (line.window_met && device_writes >= 2) ++counts_[kOrderWawDependency];
        line.window_writes = 0;
        line.window_met = false;
      }
      channel.window_open = false;
    }
  }

 private:
  void switch_event(SwitchEvent event) {
    if (step_ != SwitchStep::kNone) ++switch_counts_[static_cast<int>(step_) - 1][event];
  }

  Harness& h_;
  std::string path_;
  std::array<uint64_t, kPointCount> counts_{};
  std::array<std::array<uint64_t, kEventCount>, kSwitchSteps> switch_counts_{};
  SwitchStep step_ = SwitchStep::kNone;
  bool init_counted_ = false;
  PwrState pwr_req_ = PWR_ACTIVE;
  std::array<ChannelState, kChannels> channels_;
  bool core_ = false;
  bool apb_ = false;
  bool core_alone_ = false;
  bool apb_alone_ = false;
  bool both_ = false;
  PwrState state_ = PWR_ACTIVE;
  bool ack_ = false;
};

std::unique_ptr<PortCover> port_cover;

void write_port_cover() {
  if (port_cover) port_cover->write();
}

}  // namespace

void attach_cover_points(Harness& h) {
  port_cover = std::make_unique<PortCover>(h);
  h.add_observer(port_cover.get());
  std::atexit(write_port_cover);
}

}  // namespace lbn
