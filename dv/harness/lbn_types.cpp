#include "lbn_types.h"

#include <algorithm>
#include <cstdio>

#include "bits.h"

namespace lbn {

const char* row_op_name(RowOp op) {
  switch (op) {
    case RowOp::NOP: return "NOP";
    case RowOp::ACT: return "ACT";
    case RowOp::PRE: return "PRE";
    case RowOp::PREA: return "PREA";
    case RowOp::REFPB: return "REFpb";
    case RowOp::REFAB: return "REFab";
    case RowOp::RFMPB: return "RFMpb";
    case RowOp::MRW: return "MRW";
    case RowOp::PDE: return "PDE";
    case RowOp::PDX: return "PDX";
    case RowOp::SRE: return "SRE";
    case RowOp::SRX: return "SRX";
  }
  return "ROW?";
}

const char* col_op_name(ColOp op) {
  switch (op) {
    case ColOp::NOP: return "NOP";
    case ColOp::RD: return "RD";
    case ColOp::RDA: return "RDA";
    case ColOp::WR: return "WR";
    case ColOp::WRA: return "WRA";
  }
  return "COL?";
}

std::string row_cmd_text(const RowCmd& c) {
  char text[64];
  if (c.op == RowOp::MRW) {
    std::snprintf(text, sizeof text, "MRW mr=0x%02x value=0x%02x", c.row >> 8, c.row & 0xff);
  } else {
    std::snprintf(text, sizeof text, "%s bank=%u row=0x%04x", row_op_name(c.op), c.bank, c.row);
  }
  return text;
}

std::string col_cmd_text(const ColCmd& c) {
  char text[64];
  std::snprintf(text, sizeof text, "%s bank=%u col=0x%x", col_op_name(c.op), c.bank, c.col);
  return text;
}

const std::array<FieldDesc, 26>& timing_fields() {
  static const std::array<FieldDesc, 26> fields = {{
      {"t_rc", 8, &Timing::t_rc, nullptr},
      {"t_ras", 8, &Timing::t_ras, nullptr},
      {"t_rp", 8, &Timing::t_rp, nullptr},
      {"t_rrd", 8, &Timing::t_rrd, nullptr},
      {"t_faw", 8, &Timing::t_faw, nullptr},
      {"t_ccd", 8, &Timing::t_ccd, nullptr},
      {"t_rcd_rd", 8, &Timing::t_rcd_rd, nullptr},
      {"t_rcd_wr", 8, &Timing::t_rcd_wr, nullptr},
      {"t_rl", 8, &Timing::t_rl, nullptr},
      {"t_wl", 8, &Timing::t_wl, nullptr},
      {"t_wtr", 8, &Timing::t_wtr, nullptr},
      {"t_rtp", 8, &Timing::t_rtp, nullptr},
      {"t_wr", 8, &Timing::t_wr, nullptr},
      {"t_rtrs", 8, &Timing::t_rtrs, nullptr},
      {"t_rrefd", 8, &Timing::t_rrefd, nullptr},
      {"t_mrd", 8, &Timing::t_mrd, nullptr},
      {"t_xp", 8, &Timing::t_xp, nullptr},
      {"t_rfc_pb", 10, &Timing::t_rfc_pb, nullptr},
      {"t_rfc_ab", 10, &Timing::t_rfc_ab, nullptr},
      {"t_rfm_pb", 10, &Timing::t_rfm_pb, nullptr},
      {"t_xs", 10, &Timing::t_xs, nullptr},
      {"t_refi_pb", 12, &Timing::t_refi_pb, nullptr},
      {"t_refi", 12, &Timing::t_refi, nullptr},
      {"dfi_t_rddata_en", 5, &Timing::dfi_t_rddata_en, nullptr},
      {"dfi_t_wrdata", 5, &Timing::dfi_t_wrdata, nullptr},
      {"dfi_t_rdlat_max", 5, &Timing::dfi_t_rdlat_max, nullptr},
  }};
  return fields;
}

const std::array<FieldDesc, 24>& ctrl_fields() {
  static const std::array<FieldDesc, 24> fields = {{
      {"ref_en", 1, nullptr, &CtrlCfg::ref_en},
      {"ref_pb_en", 1, nullptr, &CtrlCfg::ref_pb_en},
      {"ref_postpone_max", 4, nullptr, &CtrlCfg::ref_postpone_max},
      {"ref_pullin_max", 4, nullptr, &CtrlCfg::ref_pullin_max},
      {"ref_early_debt", 4, nullptr, &CtrlCfg::ref_early_debt},
      {"rfm_en", 1, nullptr, &CtrlCfg::rfm_en},
      {"rfm_threshold", 8, nullptr, &CtrlCfg::rfm_threshold},
      {"rfm_ref_decrement", 8, nullptr, &CtrlCfg::rfm_ref_decrement},
      {"page_idle_close", 8, nullptr, &CtrlCfg::page_idle_close},
      {"wq_high_mark", 6, nullptr, &CtrlCfg::wq_high_mark},
      {"wq_low_mark", 6, nullptr, &CtrlCfg::wq_low_mark},
      {"wq_age_max", 10, nullptr, &CtrlCfg::wq_age_max},
      {"drain_max", 6, nullptr, &CtrlCfg::drain_max},
      {"streak_max", 4, nullptr, &CtrlCfg::streak_max},
      {"turn_max", 5, nullptr, &CtrlCfg::turn_max},
      {"qos_en", 1, nullptr, &CtrlCfg::qos_en},
      {"qos_run_max", 4, nullptr, &CtrlCfg::qos_run_max},
      {"pd_en", 1, nullptr, &CtrlCfg::pd_en},
      {"pd_idle", 10, nullptr, &CtrlCfg::pd_idle},
      {"sr_en", 1, nullptr, &CtrlCfg::sr_en},
      {"sr_idle", 16, nullptr, &CtrlCfg::sr_idle},
      {"scrub_en", 1, nullptr, &CtrlCfg::scrub_en},
      {"scrub_interval", 16, nullptr, &CtrlCfg::scrub_interval},
      {"rd_timeout", 8, nullptr, &CtrlCfg::rd_timeout},
  }};
  return fields;
}

unsigned timing_width() {
  unsigned width = 0;
  for (const auto& f : timing_fields()) width += f.width;
  return width;
}

unsigned ctrl_width() {
  unsigned width = 0;
  for (const auto& f : ctrl_fields()) width += f.width;
  return width;
}

Timing unpack_timing(const uint32_t* words) {
  Timing t{};
  unsigned msb = timing_width();
  for (const auto& f : timing_fields()) {
    msb -= f.width;
    t.*(f.timing) = static_cast<int>(word_bits(words, msb, f.width));
  }
  return t;
}

CtrlCfg unpack_ctrl(const uint32_t* words) {
  CtrlCfg c{};
  unsigned msb = ctrl_width();
  for (const auto& f : ctrl_fields()) {
    msb -= f.width;
    c.*(f.ctrl) = static_cast<int>(word_bits(words, msb, f.width));
  }
  return c;
}

std::string timing_text(const Timing& t) {
  std::string text;
  for (const auto& f : timing_fields()) {
    text += f.name;
    text += "=" + std::to_string(t.*(f.timing)) + " ";
  }
  return text;
}

Timing looser_timing(const Timing& a, const Timing& b) {
  Timing t{};
  for (const auto& f : timing_fields()) t.*(f.timing) = std::min(a.*(f.timing), b.*(f.timing));
  t.t_refi_pb = std::max(a.t_refi_pb, b.t_refi_pb);
  t.t_refi = std::max(a.t_refi, b.t_refi);
  return t;
}

std::string Build::name() const {
  if (!ecc) return "no_ecc";
  if (!guard) return "no_guard";
  if (!rfm) return "no_rfm";
  if (!counters) return "no_counters";
  return "default";
}

}  // namespace lbn
