#pragma once

#include <cstdint>

#include "lbn_types.h"

namespace lbn {

// Every event carries the controller cycle in which the transfer took place,
// that is the cycle whose closing clock edge sampled valid and ready high.
// Column commands also carry the line address that the device model resolved
// from its open row (line_valid is false where the bank was closed).
struct DfiColEvent {
  ColCmd cmd;
  bool line_valid = false;
  uint32_t line = 0;
  unsigned atom = 0;
};

class Observer {
 public:
  virtual ~Observer() = default;

  // resets and status
  virtual void on_core_reset(uint64_t cycle, bool asserted) {}
  virtual void on_apb_reset(uint64_t cycle, bool asserted) {}
  virtual void on_init_busy(int ch, uint64_t cycle, bool busy) {}

  // upstream
  virtual void on_up_req(int ch, uint64_t cycle, const UpReq& req) {}
  virtual void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data,
                           uint64_t mask) {}
  virtual void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) {}
  virtual void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) {}
  virtual void on_credit(int ch, uint64_t cycle, unsigned read_credits, unsigned write_credits) {}

  // dfi
  virtual void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) {}
  virtual void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) {}
  virtual void on_dfi_wrdata(int ch, uint64_t cycle, uint32_t line, unsigned beat, const Beat& data,
                             uint64_t check, uint64_t mask) {}
  virtual void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) {}
  // a read beat that the PHY model lost instead of delivering
  virtual void on_dfi_rddata_lost(int ch, uint64_t cycle) {}
  virtual void on_phymstr(int ch, uint64_t cycle, bool req, bool ack) {}

  // apb
  virtual void on_apb(uint64_t pclk_cycle, bool write, uint32_t addr, uint32_t data, bool slverr) {}

  virtual void on_cycle_end(uint64_t cycle) {}
};

}  // namespace lbn
