#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "dut_io.h"
#include "lbn_types.h"
#include "observer.h"
#include "report.h"

namespace lbn {

// Group power-state outputs as the specification defines them. Each channel
// reports the state its own power commands on the DFI put it in, the request
// reaches the channels two cycles after the pwr_req port changes, and
// pwr_ack and pwr_state follow the agreement of all eight channels one cycle
// later. IRQ_STATUS.PSTATE_DONE is left to the test.
class PowerModel : public Observer {
 public:
  PowerModel(Reporter& reporter, DutIo& io) : reporter_(reporter), io_(io) {}

  // Checks start with the settings in force. While suspended, for the length
  // of an APB write to PD_CTRL, only pwr_state is checked.
  void start(const CtrlCfg& cfg);
  void suspend() { ack_checked_ = false; }
  void resume(const CtrlCfg& cfg);

  PwrState channel_state(int ch) const { return state_[ch]; }
  PwrState target() const { return target_; }
  bool expected_ack() const { return ack_; }
  uint64_t ack_rises() const { return ack_rises_; }
  uint64_t ack_falls() const { return ack_falls_; }
  uint64_t mismatches() const { return mismatches_; }
  uint64_t cycles_checked() const { return cycles_checked_; }

  void on_core_reset(uint64_t cycle, bool asserted) override;
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override;
  void on_cycle_end(uint64_t cycle) override;

 private:
  bool meets(PwrState state) const;
  void fail(uint64_t cycle, const std::string& text);

  Reporter& reporter_;
  DutIo& io_;
  bool running_ = false;
  bool ack_checked_ = false;
  bool pd_en_ = true;
  bool sr_en_ = false;

  std::array<PwrState, kChannels> state_{};
  std::array<PwrState, 2> port_{PWR_ACTIVE, PWR_ACTIVE};
  PwrState target_ = PWR_ACTIVE;
  bool ack_ = true;
  PwrState group_state_ = PWR_ACTIVE;
  bool agree_ = true;
  bool meet_ = true;

  uint64_t ack_rises_ = 0;
  uint64_t ack_falls_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t cycles_checked_ = 0;
};

}  // namespace lbn
