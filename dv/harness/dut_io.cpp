#include "dut_io.h"

#include "Vlbn_tb_top.h"
#include "bits.h"

namespace lbn {

namespace {

template <typename P>
Beat get_beat(const P& port, unsigned lsb) {
  Beat beat;
  for (int w = 0; w < kBeatWords; ++w) beat.word[w] = get_bits(port, lsb + 64 * w, 64);
  return beat;
}

template <typename P>
void set_beat(P& port, unsigned lsb, const Beat& beat) {
  for (int w = 0; w < kBeatWords; ++w) set_bits(port, lsb + 64 * w, 64, beat.word[w]);
}

bool bit(uint64_t value, int index) { return (value >> index) & 1; }

template <typename T>
void set_bit(T& port, int index, bool level) {
  set_bits(port, index, 1, level);
}

}  // namespace

void DutIo::set_clk(bool level) { top_->clk = level; }
void DutIo::set_pclk(bool level) { top_->pclk = level; }
bool DutIo::clk() const { return top_->clk; }
bool DutIo::pclk() const { return top_->pclk; }
void DutIo::set_rst_n(bool level) { top_->rst_n = level; }
void DutIo::set_presetn(bool level) { top_->presetn = level; }

Build DutIo::build() const {
  Build b;
  b.ecc = bit(top_->tb_build, 0);
  b.guard = bit(top_->tb_build, 1);
  b.rfm = bit(top_->tb_build, 2);
  b.counters = bit(top_->tb_build, 3);
  b.row_sig_w = top_->tb_row_sig_w;
  return b;
}

Timing DutIo::timing_default() const { return unpack_timing(word_ptr(top_->tb_timing_default)); }
CtrlCfg DutIo::ctrl_default() const { return unpack_ctrl(word_ptr(top_->tb_ctrl_default)); }

void DutIo::set_req(int ch, bool valid, const UpReq& req) {
  set_bit(top_->up_req_valid, ch, valid);
  set_bits(top_->up_req, ch * kUpReqWidth, kUpReqWidth, pack_up_req(req));
}

bool DutIo::req_valid(int ch) const { return bit(top_->up_req_valid, ch); }
bool DutIo::req_ready(int ch) const { return bit(top_->up_req_ready, ch); }

void DutIo::set_wdata(int ch, bool valid, const Beat& data, uint64_t mask) {
  set_bit(top_->up_wdata_valid, ch, valid);
  unsigned lsb = ch * kUpWdataWidth;
  set_bits(top_->up_wdata, lsb, 64, mask);
  set_beat(top_->up_wdata, lsb + 64, data);
}

bool DutIo::wdata_valid(int ch) const { return bit(top_->up_wdata_valid, ch); }
bool DutIo::wdata_ready(int ch) const { return bit(top_->up_wdata_ready, ch); }

bool DutIo::rdata_valid(int ch) const { return bit(top_->up_rdata_valid, ch); }

UpReadBeat DutIo::rdata(int ch) const {
  unsigned lsb = ch * kUpRdataWidth;
  UpReadBeat beat;
  beat.error = get_bits(top_->up_rdata, lsb, 1);
  beat.beat = get_bits(top_->up_rdata, lsb + 1, 1);
  beat.tag = get_bits(top_->up_rdata, lsb + 2, kTagBits);
  beat.data = get_beat(top_->up_rdata, lsb + 2 + kTagBits);
  return beat;
}

void DutIo::set_rdata_ready(int ch, bool ready) { set_bit(top_->up_rdata_ready, ch, ready); }
bool DutIo::rdata_ready(int ch) const { return bit(top_->up_rdata_ready, ch); }
bool DutIo::wrsp_valid(int ch) const { return bit(top_->up_wrsp_valid, ch); }
unsigned DutIo::wrsp_tag(int ch) const { return get_bits(top_->up_wrsp_tag, ch * kTagBits, kTagBits); }
void DutIo::set_wrsp_ready(int ch, bool ready) { set_bit(top_->up_wrsp_ready, ch, ready); }
bool DutIo::wrsp_ready(int ch) const { return bit(top_->up_wrsp_ready, ch); }
unsigned DutIo::rd_credit(int ch) const { return get_bits(top_->up_rd_credit, 2 * ch, 2); }
unsigned DutIo::wr_credit(int ch) const { return get_bits(top_->up_wr_credit, 2 * ch, 2); }
bool DutIo::init_busy(int ch) const { return bit(top_->up_init_busy, ch); }

RowCmd DutIo::row_cmd(int ch, int slot) const {
  const auto& port = slot ? top_->dfi_row_cmd_p1 : top_->dfi_row_cmd_p0;
  return unpack_row_cmd(get_bits(port, ch * kRowCmdWidth, kRowCmdWidth));
}

ColCmd DutIo::col_cmd(int ch, int slot) const {
  const auto& port = slot ? top_->dfi_col_cmd_p1 : top_->dfi_col_cmd_p0;
  return unpack_col_cmd(get_bits(port, ch * kColCmdWidth, kColCmdWidth));
}

bool DutIo::wrdata_en(int ch) const { return bit(top_->dfi_wrdata_en, ch); }
Beat DutIo::wrdata(int ch) const { return get_beat(top_->dfi_wrdata, ch * 512); }
uint64_t DutIo::wrdata_ecc(int ch) const { return get_bits(top_->dfi_wrdata_ecc, ch * 64, 64); }
uint64_t DutIo::wrdata_mask(int ch) const { return get_bits(top_->dfi_wrdata_mask, ch * 64, 64); }
bool DutIo::rddata_en(int ch) const { return bit(top_->dfi_rddata_en, ch); }

void DutIo::set_rddata(int ch, bool valid, const Beat& data, uint64_t check) {
  set_bit(top_->dfi_rddata_valid, ch, valid);
  set_beat(top_->dfi_rddata, ch * 512, data);
  set_bits(top_->dfi_rddata_ecc, ch * 64, 64, check);
}

bool DutIo::reset_n(int ch) const { return bit(top_->dfi_reset_n, ch); }
bool DutIo::init_start(int ch) const { return bit(top_->dfi_init_start, ch); }
unsigned DutIo::dfi_frequency(int ch) const { return get_bits(top_->dfi_frequency, ch * kFreqBits, kFreqBits); }
void DutIo::set_init_complete(int ch, bool level) { set_bit(top_->dfi_init_complete, ch, level); }
bool DutIo::init_complete(int ch) const { return bit(top_->dfi_init_complete, ch); }
void DutIo::set_phymstr_req(int ch, bool level) { set_bit(top_->dfi_phymstr_req, ch, level); }
bool DutIo::phymstr_ack(int ch) const { return bit(top_->dfi_phymstr_ack, ch); }
void DutIo::set_temp_rate(int ch, TempRate rate) { set_bits(top_->dfi_temp_rate, 2 * ch, 2, rate); }

void DutIo::set_apb(bool psel, bool penable, bool pwrite, uint32_t paddr, uint32_t pwdata) {
  top_->psel = psel;
  top_->penable = penable;
  top_->pwrite = pwrite;
  top_->paddr = paddr;
  top_->pwdata = pwdata;
}

bool DutIo::pready() const { return top_->pready; }
bool DutIo::pslverr() const { return top_->pslverr; }
uint32_t DutIo::prdata() const { return top_->prdata; }
bool DutIo::irq() const { return top_->irq; }
void DutIo::set_pwr_req(PwrState state) { top_->pwr_req = state; }
PwrState DutIo::pwr_req() const { return static_cast<PwrState>(top_->pwr_req); }
PwrState DutIo::pwr_state() const { return static_cast<PwrState>(top_->pwr_state); }
bool DutIo::pwr_ack() const { return top_->pwr_ack; }
bool DutIo::clk_req() const { return top_->clk_req; }
unsigned DutIo::clk_req_freq() const { return top_->clk_req_freq; }
void DutIo::set_clk_ack(bool level) { top_->clk_ack = level; }
bool DutIo::clk_ack() const { return top_->clk_ack; }
void DutIo::set_clk_freq(unsigned code) { top_->clk_freq = code & ((1u << kFreqBits) - 1); }
unsigned DutIo::clk_freq() const { return top_->clk_freq; }

bool DutIo::tset_load() const { return top_->tb_tset_load; }
bool DutIo::tset_req() const { return top_->tb_tset_req; }
unsigned DutIo::tset_ack() const { return top_->tb_tset_ack; }

BankQueuePush DutIo::bq_push(int ch) const {
  BankQueuePush push;
  push.valid = bit(top_->tb_bq_push_valid, ch);
  push.read = bit(top_->tb_bq_push_read, ch);
  push.bank = get_bits(top_->tb_bq_push_bank, 3 * ch, 3);
  push.tag = get_bits(top_->tb_bq_push_tag, kTagBits * ch, kTagBits);
  return push;
}

unsigned DutIo::bq_empty(int ch) const { return get_bits(top_->tb_bq_empty, kBanks * ch, kBanks); }
unsigned DutIo::bq_full(int ch) const { return get_bits(top_->tb_bq_full, kBanks * ch, kBanks); }

ReadLineStart DutIo::rd_start(int ch) const {
  ReadLineStart start;
  start.valid = bit(top_->tb_rd_start_valid, ch);
  start.bank = get_bits(top_->tb_rd_start_bank, 3 * ch, 3);
  start.tag = get_bits(top_->tb_rd_start_tag, kTagBits * ch, kTagBits);
  return start;
}

}  // namespace lbn
