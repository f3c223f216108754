#include "switch_tracker.h"

#include "lbn_types.h"
#include "regmap.h"

namespace lbn {

const char* switch_step_name(SwitchStep step) {
  switch (step) {
    case SwitchStep::kNone:
      return "none";
    case SwitchStep::kQuiesce:
      return "quiesce";
    case SwitchStep::kSelfRefreshAck:
      return "sr_ack";
    case SwitchStep::kDfi:
      return "dfi";
    case SwitchStep::kLoad:
      return "load";
    case SwitchStep::kClock:
      return "clock";
    case SwitchStep::kLock:
      return "lock";
    case SwitchStep::kRelease:
      return "release";
  }
  return "none";
}

SwitchStep SwitchTracker::step() const {
  if (!switching()) return SwitchStep::kNone;
  if (!steps_.init_start_rise) return steps_.first_ack ? SwitchStep::kSelfRefreshAck : SwitchStep::kQuiesce;
  if (!steps_.init_start_fall) {
    if (!steps_.load) return SwitchStep::kDfi;
    return steps_.clk_req_rise ? SwitchStep::kClock : SwitchStep::kLoad;
  }
  return steps_.all_locked ? SwitchStep::kRelease : SwitchStep::kLock;
}

void SwitchTracker::sample(uint64_t cycle) {
  bool req = io_.tset_req();
  bool rise = req && !last_req_;
  last_req_ = req;
  if (rise && (!running_ || steps_.req_fall)) {
    running_ = true;
    switching_ = set_code_[select_] != active_code_;
    steps_ = ApplySteps{};
    steps_.req_rise = cycle;
    ++applies_;
  }
  if (!running_) return;

  unsigned acks = io_.tset_ack();
  unsigned all = (1u << kChannels) - 1;
  bool starts = true;
  bool no_starts = true;
  bool completes = true;
  bool no_completes = true;
  for (int ch = 0; ch < kChannels; ++ch) {
    starts &= io_.init_start(ch);
    no_starts &= !io_.init_start(ch);
    completes &= io_.init_complete(ch);
    no_completes &= !io_.init_complete(ch);
  }
  auto first = [cycle](uint64_t& step, bool seen) {
    if (!step && seen) step = cycle;
  };

  first(steps_.first_ack, acks != 0);
  first(steps_.acks_high, acks == all);
  if (steps_.acks_high) first(steps_.init_start_rise, starts);
  if (steps_.init_start_rise) {
    switching_ = true;
    first(steps_.all_accepted, no_completes);
    first(steps_.init_start_fall, no_starts);
  }
  if (io_.tset_load() && !steps_.load) {
    steps_.load = cycle;
    active_set_ = select_;
    active_code_ = set_code_[select_];
  }
  if (steps_.load) first(steps_.clk_req_rise, io_.clk_req());
  if (steps_.clk_req_rise) {
    first(steps_.clk_ack_rise, io_.clk_ack());
    first(steps_.clk_req_fall, !io_.clk_req());
  }
  if (steps_.init_start_fall) first(steps_.all_locked, completes);
  first(steps_.req_fall, !req);
  if (steps_.req_fall) first(steps_.acks_low, acks == 0);
  if (steps_.acks_low && !io_.clk_ack()) running_ = false;
}

void SwitchTracker::on_core_reset(uint64_t cycle, bool asserted) {
  (void)cycle;
  if (!asserted) return;
  running_ = false;
  last_req_ = false;
  set_code_ = {};
  select_ = 0;
  active_set_ = 0;
  active_code_ = 0;
}

void SwitchTracker::on_apb(uint64_t pclk_cycle, bool write, uint32_t addr, uint32_t data, bool slverr) {
  (void)pclk_cycle;
  if (!write || slverr) return;
  for (unsigned set = 0; set < 2; ++set) {
    if (addr == LBN_TSET(set) + LBN_TIM8) set_code_[set] = (data & LBN_TIM8_FREQ_MASK) >> LBN_TIM8_FREQ_SHIFT;
  }
  if (addr != LBN_TSET_CTRL) return;
  select_ = (data & LBN_TSET_CTRL_SELECT_MASK) >> LBN_TSET_CTRL_SELECT_SHIFT;
  if (running_ && !steps_.init_start_rise && (data & LBN_TSET_CTRL_APPLY_MASK)) {
    switching_ = set_code_[select_] != active_code_;
  }
}

}  // namespace lbn
