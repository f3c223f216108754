#include "power_model.h"

namespace lbn {

namespace {

const char* state_name(PwrState state) {
  switch (state) {
    case PWR_ACTIVE: return "active";
    case PWR_POWER_DOWN: return "power-down";
    case PWR_SELF_REF: return "self-refresh";
  }
  return "?";
}

}  // namespace

void PowerModel::start(const CtrlCfg& cfg) {
  running_ = true;
  resume(cfg);
}

// The new settings are already in force when the APB write ends, so the
// acknowledge due next cycle is taken again with them.
void PowerModel::resume(const CtrlCfg& cfg) {
  pd_en_ = cfg.pd_en != 0;
  sr_en_ = cfg.sr_en != 0;
  ack_checked_ = running_;
  bool meet = true;
  for (int ch = 0; ch < kChannels; ++ch) meet &= meets(state_[ch]);
  ack_ = meet;
}

bool PowerModel::meets(PwrState state) const {
  switch (target_) {
    case PWR_POWER_DOWN: return state == PWR_POWER_DOWN;
    case PWR_SELF_REF: return state == PWR_SELF_REF;
    default:
      return state == PWR_ACTIVE || (state == PWR_POWER_DOWN && pd_en_) || (state == PWR_SELF_REF && sr_en_);
  }
}

void PowerModel::fail(uint64_t cycle, const std::string& text) {
  ++mismatches_;
  reporter_.error("power model: cycle " + std::to_string(cycle) + ": " + text);
}

void PowerModel::on_core_reset(uint64_t cycle, bool asserted) {
  (void)cycle;
  if (!asserted) return;
  state_.fill(PWR_ACTIVE);
  group_state_ = PWR_ACTIVE;
  ack_ = true;
  agree_ = true;
  meet_ = true;
  running_ = false;
  ack_checked_ = false;
}

void PowerModel::on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) {
  (void)cycle;
  (void)slot;
  switch (cmd.op) {
    case RowOp::PDE: state_[ch] = PWR_POWER_DOWN; break;
    case RowOp::SRE: state_[ch] = PWR_SELF_REF; break;
    case RowOp::PDX:
    case RowOp::SRX: state_[ch] = PWR_ACTIVE; break;
    default: break;
  }
}

// Called after every DFI command of the cycle has been seen, so state_ holds
// what the channels report in this cycle and the outputs follow next cycle.
void PowerModel::on_cycle_end(uint64_t cycle) {
  bool ack = io_.pwr_ack();
  PwrState group = io_.pwr_state();
  if (running_) {
    ++cycles_checked_;
    if (group != group_state_) {
      fail(cycle, std::string("pwr_state is ") + state_name(group) + ", expected " + state_name(group_state_));
    }
    if (ack_checked_ && ack != ack_) {
      fail(cycle, std::string("pwr_ack is ") + (ack ? "high" : "low") + " under a request for " +
                      state_name(target_) + ", channel 0 reports " + state_name(state_[0]));
    }
  }

  // outputs of the next cycle
  target_ = port_[1];
  port_[1] = port_[0];
  port_[0] = io_.pwr_req();
  bool agree = true;
  bool meet = true;
  for (int ch = 0; ch < kChannels; ++ch) {
    agree &= state_[ch] == state_[0];
    meet &= meets(state_[ch]);
  }
  if (agree) group_state_ = state_[0];
  if (meet && !ack_) ++ack_rises_;
  if (!meet && ack_) ++ack_falls_;
  ack_ = meet;
}

}  // namespace lbn
