#pragma once

#include <cstdint>

#include "lbn_types.h"

class Vlbn_tb_top;

namespace lbn {

// A push into a bank queue of a channel. Only reads are told apart.
struct BankQueuePush {
  bool valid = false;
  bool read = false;
  unsigned bank = 0;
  unsigned tag = 0;
};

// The start of an upstream read's line, given with its first RD.
struct ReadLineStart {
  bool valid = false;
  unsigned bank = 0;
  unsigned tag = 0;
};

class DutIo {
 public:
  explicit DutIo(Vlbn_tb_top* top) : top_(top) {}

  // clocks, resets, build
  void set_clk(bool level);
  void set_pclk(bool level);
  bool clk() const;
  bool pclk() const;
  void set_rst_n(bool level);
  void set_presetn(bool level);
  Build build() const;
  Timing timing_default() const;
  CtrlCfg ctrl_default() const;

  // upstream request and write data
  void set_req(int ch, bool valid, const UpReq& req);
  bool req_valid(int ch) const;
  bool req_ready(int ch) const;
  void set_wdata(int ch, bool valid, const Beat& data, uint64_t mask);
  bool wdata_valid(int ch) const;
  bool wdata_ready(int ch) const;

  // upstream read data, write response, credits
  bool rdata_valid(int ch) const;
  UpReadBeat rdata(int ch) const;
  void set_rdata_ready(int ch, bool ready);
  bool rdata_ready(int ch) const;
  bool wrsp_valid(int ch) const;
  unsigned wrsp_tag(int ch) const;
  void set_wrsp_ready(int ch, bool ready);
  bool wrsp_ready(int ch) const;
  unsigned rd_credit(int ch) const;
  unsigned wr_credit(int ch) const;
  bool init_busy(int ch) const;

  // dfi commands and data
  RowCmd row_cmd(int ch, int slot) const;
  ColCmd col_cmd(int ch, int slot) const;
  bool wrdata_en(int ch) const;
  Beat wrdata(int ch) const;
  uint64_t wrdata_ecc(int ch) const;
  uint64_t wrdata_mask(int ch) const;
  bool rddata_en(int ch) const;
  void set_rddata(int ch, bool valid, const Beat& data, uint64_t check);

  // dfi control and status
  bool reset_n(int ch) const;
  bool init_start(int ch) const;
  unsigned dfi_frequency(int ch) const;
  void set_init_complete(int ch, bool level);
  bool init_complete(int ch) const;
  void set_phymstr_req(int ch, bool level);
  bool phymstr_ack(int ch) const;
  void set_temp_rate(int ch, TempRate rate);

  // apb, interrupt, power state
  void set_apb(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata);
  bool pready() const;
  bool pslverr() const;
  uint32_t prdata() const;
  bool irq() const;
  void set_pwr_req(PwrState state);
  PwrState pwr_req() const;
  PwrState pwr_state() const;
  bool pwr_ack() const;

  // clock source
  bool clk_req() const;
  unsigned clk_req_freq() const;
  void set_clk_ack(bool level);
  bool clk_ack() const;
  void set_clk_freq(unsigned code);
  unsigned clk_freq() const;

  // timing-set handshake between the group and the channels
  bool tset_load() const;
  bool tset_req() const;
  unsigned tset_ack() const;

  // bank queues inside each channel, one bit per bank for the occupancy
  BankQueuePush bq_push(int ch) const;
  unsigned bq_empty(int ch) const;
  unsigned bq_full(int ch) const;
  ReadLineStart rd_start(int ch) const;

 private:
  Vlbn_tb_top* top_;
};

}  // namespace lbn
