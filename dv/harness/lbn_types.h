#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace lbn {

constexpr int kChannels = 8;
constexpr int kBanks = 8;
constexpr int kTags = 64;
constexpr int kReadCredits = 32;
constexpr int kWriteCredits = 31;
constexpr int kRowBits = 16;
constexpr int kLineAddrBits = 21;
constexpr int kTagBits = 6;
constexpr int kBeatWords = 8;
constexpr int kLineWords = 16;
constexpr int kLineBytes = 128;
constexpr int kFreqBits = 5;

// line address fields
inline unsigned line_row(uint32_t line) { return (line >> 5) & 0xffff; }
inline unsigned line_bank(uint32_t line) { return (line >> 2) & 7; }
inline unsigned line_col(uint32_t line) { return line & 3; }
inline uint32_t make_line(unsigned row, unsigned bank, unsigned col) {
  return ((row & 0xffff) << 5) | ((bank & 7) << 2) | (col & 3);
}

enum class RowOp : uint8_t {
  NOP = 0,
  ACT = 1,
  PRE = 2,
  PREA = 3,
  REFPB = 4,
  REFAB = 5,
  RFMPB = 6,
  MRW = 7,
  PDE = 8,
  PDX = 9,
  SRE = 10,
  SRX = 11,
};

enum class ColOp : uint8_t {
  NOP = 0,
  RD = 1,
  RDA = 2,
  WR = 3,
  WRA = 4,
};

enum TempRate : uint8_t {
  TEMP_HALF = 0,
  TEMP_1X = 1,
  TEMP_2X = 2,
  TEMP_4X = 3,
};

enum PwrState : uint8_t {
  PWR_ACTIVE = 0,
  PWR_POWER_DOWN = 1,
  PWR_SELF_REF = 2,
};

constexpr unsigned MR_RL = 0x01;
constexpr unsigned MR_WL = 0x02;
constexpr unsigned MR_WR = 0x03;
constexpr unsigned MR_DATA = 0x04;
constexpr unsigned MR_REF = 0x05;
constexpr unsigned MR_DATA_DM = 1u << 0;
constexpr unsigned MR_DATA_ECC = 1u << 1;

struct Beat {
  std::array<uint64_t, kBeatWords> word{};
  bool operator==(const Beat& other) const { return word == other.word; }
};

struct RowCmd {
  RowOp op = RowOp::NOP;
  unsigned bank = 0;
  unsigned row = 0;
};

struct ColCmd {
  ColOp op = ColOp::NOP;
  unsigned bank = 0;
  unsigned col = 0;
};

struct UpReq {
  bool write = false;
  bool critical = false;
  uint32_t addr = 0;
  unsigned tag = 0;
};

struct UpReadBeat {
  Beat data;
  unsigned tag = 0;
  unsigned beat = 0;
  bool error = false;
};

// packed widths, most significant field first as in the package
constexpr unsigned kUpReqWidth = 1 + 1 + kLineAddrBits + kTagBits;
constexpr unsigned kUpWdataWidth = 512 + 64;
constexpr unsigned kUpRdataWidth = 512 + kTagBits + 1 + 1;
constexpr unsigned kRowCmdWidth = 4 + 3 + 16;
constexpr unsigned kColCmdWidth = 3 + 3 + 4;

inline uint64_t pack_up_req(const UpReq& r) {
  return (uint64_t(r.write) << (1 + kLineAddrBits + kTagBits)) | (uint64_t(r.critical) << (kLineAddrBits + kTagBits)) |
         (uint64_t(r.addr) << kTagBits) | r.tag;
}

inline RowCmd unpack_row_cmd(uint64_t bits) {
  RowCmd c;
  c.row = bits & 0xffff;
  c.bank = (bits >> 16) & 7;
  c.op = static_cast<RowOp>((bits >> 19) & 0xf);
  return c;
}

inline ColCmd unpack_col_cmd(uint64_t bits) {
  ColCmd c;
  c.col = bits & 0xf;
  c.bank = (bits >> 4) & 7;
  c.op = static_cast<ColOp>((bits >> 7) & 7);
  return c;
}

const char* row_op_name(RowOp op);
const char* col_op_name(ColOp op);
std::string row_cmd_text(const RowCmd& c);
std::string col_cmd_text(const ColCmd& c);

// device timing set in DRAM clocks, and the DFI latencies in controller cycles
struct Timing {
  int t_rc, t_ras, t_rp, t_rrd, t_faw, t_ccd, t_rcd_rd, t_rcd_wr, t_rl, t_wl, t_wtr, t_rtp, t_wr,
      t_rtrs, t_rrefd, t_mrd, t_xp, t_rfc_pb, t_rfc_ab, t_rfm_pb, t_xs, t_refi_pb, t_refi, dfi_t_rddata_en,
      dfi_t_wrdata, dfi_t_rdlat_max;
};

struct CtrlCfg {
  int ref_en, ref_pb_en, ref_postpone_max, ref_pullin_max, ref_early_debt, rfm_en, rfm_threshold,
      rfm_ref_decrement, page_idle_close, wq_high_mark, wq_low_mark, wq_age_max, drain_max, streak_max,
      turn_max, qos_en, qos_run_max, pd_en, pd_idle, sr_en, sr_idle, scrub_en, scrub_interval, rd_timeout;
};

struct FieldDesc {
  const char* name;
  unsigned width;
  int Timing::*timing;
  int CtrlCfg::*ctrl;
};

const std::array<FieldDesc, 26>& timing_fields();
const std::array<FieldDesc, 24>& ctrl_fields();
unsigned timing_width();
unsigned ctrl_width();

Timing unpack_timing(const uint32_t* words);
CtrlCfg unpack_ctrl(const uint32_t* words);
std::string timing_text(const Timing& t);

// the looser of two sets in every field, for checks while an apply runs
Timing looser_timing(const Timing& a, const Timing& b);

struct Build {
  bool ecc = true;
  bool guard = true;
  bool rfm = true;
  bool counters = true;
  unsigned row_sig_w = 2;
  std::string name() const;
};

// device constants of the specification
constexpr int kResetLowAfterInit = 900;
constexpr int kPowerUpWait = 1800;
constexpr int kRfmLimit = 192;
constexpr int kRfmPerRefresh = 80;
constexpr int kRfmPerRfm = 96;

}  // namespace lbn
