#include "device.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <type_traits>

namespace lbn {

namespace {

uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

const unsigned kInitOrder[5] = {MR_RL, MR_WL, MR_WR, MR_DATA, MR_REF};

template <typename T>
auto format_arg(T value) {
  if constexpr (std::is_integral_v<T> || std::is_enum_v<T>) {
    return static_cast<long long>(value);
  } else {
    return value;
  }
}

template <typename... Args>
std::string format(const char* fmt, Args... args) {
  char text[200];
  std::snprintf(text, sizeof text, fmt, format_arg(args)...);
  return text;
}

// refreshes due in real time run faster by this factor than at TEMP_RATE_HALF
double rate_factor(TempRate rate) {
  switch (rate) {
    case TEMP_HALF: return 1.0;
    case TEMP_1X: return 2.0;
    case TEMP_2X: return 4.0;
    case TEMP_4X: return 8.0;
  }
  return 2.0;
}

double ns(int64_t fs) { return static_cast<double>(fs) * 1e-6; }

int64_t clocks_for(int64_t fs, int64_t tck_fs) { return (fs + tck_fs - 1) / tck_fs; }

struct PartField {
  int Timing::*set;
  int64_t DevicePart::*part;
  bool maximum;
};

const PartField kPartFields[] = {
    {&Timing::t_rc, &DevicePart::t_rc, false},           {&Timing::t_ras, &DevicePart::t_ras, false},
    {&Timing::t_rp, &DevicePart::t_rp, false},           {&Timing::t_rrd, &DevicePart::t_rrd, false},
    {&Timing::t_faw, &DevicePart::t_faw, false},         {&Timing::t_ccd, &DevicePart::t_ccd, false},
    {&Timing::t_rcd_rd, &DevicePart::t_rcd_rd, false},   {&Timing::t_rcd_wr, &DevicePart::t_rcd_wr, false},
    {&Timing::t_rl, &DevicePart::t_rl, false},           {&Timing::t_wl, &DevicePart::t_wl, false},
    {&Timing::t_wtr, &DevicePart::t_wtr, false},         {&Timing::t_rtp, &DevicePart::t_rtp, false},
    {&Timing::t_wr, &DevicePart::t_wr, false},           {&Timing::t_rtrs, &DevicePart::t_rtrs, false},
    {&Timing::t_rrefd, &DevicePart::t_rrefd, false},     {&Timing::t_mrd, &DevicePart::t_mrd, false},
    {&Timing::t_xp, &DevicePart::t_xp, false},           {&Timing::t_rfc_pb, &DevicePart::t_rfc_pb, false},
    {&Timing::t_rfc_ab, &DevicePart::t_rfc_ab, false},   {&Timing::t_rfm_pb, &DevicePart::t_rfm_pb, false},
    {&Timing::t_xs, &DevicePart::t_xs, false},           {&Timing::t_refi_pb, &DevicePart::t_refi_pb, true},
    {&Timing::t_refi, &DevicePart::t_refi, true},
};

int scaled_interval(int interval, TempRate rate) {
  switch (rate) {
    case TEMP_HALF: return 2 * interval;
    case TEMP_1X: return interval;
    case TEMP_2X: return interval / 2;
    case TEMP_4X: return interval / 4;
  }
  return interval;
}

}  // namespace

DevicePart reference_part() {
  constexpr int64_t kNs = 1000000;
  DevicePart p{};
  p.t_rc = 45 * kNs;
  p.t_ras = 29 * kNs;
  p.t_rp = 16 * kNs;
  p.t_rrd = 2 * kNs;
  p.t_faw = 16 * kNs;
  p.t_ccd = 1110000;
  p.t_rcd_rd = 16 * kNs;
  p.t_rcd_wr = 6 * kNs;
  p.t_rl = 16 * kNs;
  p.t_wl = 10 * kNs;
  p.t_wtr = 3 * kNs;
  p.t_rtp = 3500000;
  p.t_wr = 20 * kNs;
  p.t_rtrs = 1 * kNs;
  p.t_rrefd = 8 * kNs;
  p.t_mrd = 10 * kNs;
  p.t_xp = 7500000;
  p.t_rfc_pb = 280 * kNs;
  p.t_rfc_ab = 380 * kNs;
  p.t_rfm_pb = 200 * kNs;
  p.t_xs = 390 * kNs;
  p.t_refi_pb = 487500000;
  p.t_refi = 3900 * kNs;
  return p;
}

DevicePart part_for(const Timing& set, int64_t tck_fs, const DevicePart& from) {
  DevicePart p = from;
  for (const PartField& f : kPartFields) {
    int64_t given = static_cast<int64_t>(set.*f.set) * tck_fs;
    p.*f.part = f.maximum ? std::max(p.*f.part, given) : std::min(p.*f.part, given);
  }
  return p;
}

DeviceModel::DeviceModel(int ch, Reporter& reporter, uint64_t seed, const Build& build)
    : ch_(ch), reporter_(reporter), seed_(seed), build_(build) {
  mode_.fill(-1);
  written_.fill(-1);
}

void DeviceModel::need(bool ok, const std::string& rule, const std::string& detail) {
  if (!ok) reporter_.violation(ch_, cycle_, slot_, cmd_text_, rule, detail);
}

// An interval that began before a timing-set load ran on the old length, and
// one still running at p0 of cycle L + 2 ends no earlier than the new length
// after that slot.
void DeviceModel::need_after(const Stamp& last, int interval, int interval_before, const char* rule,
                             const char* what) {
  if (last.never()) return;
  Time end = last.clk + interval;
  if (switch_time_ != kNever && last.clk < switch_time_) {
    end = last.clk + interval_before;
    if (end > restart_) end = std::max<Time>(end, restart_ + interval);
  }
  if (now_ < end) {
    need(false, rule, format("%lld tCK after the last %s, %lld required", now_ - last.clk, what, end - last.clk));
  }
}

// The part's own interval in real time, reported as the rule with _ns added.
void DeviceModel::need_ns(const Stamp& last, int64_t since_fs, int64_t required_fs, const char* rule,
                          const char* what) {
  if (last.never() || now_fs_ - since_fs >= required_fs) return;
  need(false, std::string(rule) + "_ns",
       format("%.3f ns after the %s, %.3f ns required at tCK %.3f ns", ns(now_fs_ - since_fs), what, ns(required_fs),
              ns(tck_fs_)));
}

void DeviceModel::need_after(const Stamp& last, int Timing::*field, int64_t DevicePart::*part, const char* rule,
                             const char* what) {
  need_after(last, timing_.*field, before_.*field, rule, what);
  need_ns(last, last.fs, part_.*part, rule, (std::string("last ") + what).c_str());
}

// The device runs on its mode registers, which must cover the part's
// latencies at the clock in force.
void DeviceModel::need_latencies(bool write) {
  int64_t rl = clocks_for(part_.t_rl, tck_fs_);
  int64_t wl = clocks_for(part_.t_wl, tck_fs_);
  need(read_latency() >= rl, "read_latency",
       format("%s with MR_RL %lld, below %lld for tCK %.3f ns", write ? "WR" : "RD", read_latency(), rl, ns(tck_fs_)));
  need(write_latency() >= wl, "write_latency",
       format("%s with MR_WL %lld, below %lld for tCK %.3f ns", write ? "WR" : "RD", write_latency(), wl,
              ns(tck_fs_)));
}

void DeviceModel::need_write_recovery() {
  int64_t wr = clocks_for(part_.t_wr, tck_fs_);
  need(write_recovery() >= wr, "write_recovery",
       format("write recovery with MR_WR %lld, below %lld for tCK %.3f ns", write_recovery(), wr, ns(tck_fs_)));
}

void DeviceModel::set_clock(uint64_t cycle_start_fs, uint64_t tck_fs) {
  clock_given_ = true;
  given_start_fs_ = static_cast<int64_t>(cycle_start_fs);
  given_tck_fs_ = static_cast<int64_t>(tck_fs);
}

void DeviceModel::clock_stopped(uint64_t from_fs, uint64_t to_fs) {
  slot_ = -1;
  cmd_text_ = "clock";
  need(clock_may_change(), "clock",
       format("clock stopped outside self-refresh from %.3f ns to %.3f ns", ns(static_cast<int64_t>(from_fs)),
              ns(static_cast<int64_t>(to_fs))));
  stop_reported_ = true;
}

// The clock may stop or change its period only in reset or self-refresh,
// where no interval of the part runs in DRAM clocks.
void DeviceModel::time_cycle(uint64_t cycle) {
  int64_t start = clock_timed_ ? cycle_start_fs_ + static_cast<int64_t>(cycle - cycle_timed_) * 2 * tck_fs_
                               : static_cast<int64_t>(cycle) * 2 * tck_fs_;
  int64_t tck = tck_fs_;
  if (clock_given_) {
    start = given_start_fs_;
    tck = given_tck_fs_;
  }
  clock_given_ = false;
  slot_ = -1;
  cmd_text_ = "clock";
  if (clock_timed_ && cycle == cycle_timed_ + 1) {
    int64_t gap = start - (cycle_start_fs_ + 2 * tck_fs_);
    need(gap >= 0, "clock", format("cycle starts %.3f ns before the previous one has ended", ns(-gap)));
    if (gap > 0 && !stop_reported_) {
      need(clock_may_change(), "clock", format("clock stopped outside self-refresh for %.3f ns", ns(gap)));
    }
    if (tck != tck_fs_) {
      need(clock_may_change(), "clock",
           format("clock changed outside self-refresh, tCK %.3f ns to %.3f ns", ns(tck_fs_), ns(tck)));
    }
    if (gap > 0 && counting_refresh() && cfg_.ref_en) {
      double period = cfg_.ref_pb_en ? 8.0 * part_.t_refi_pb : static_cast<double>(part_.t_refi);
      refresh_due_ns_ += static_cast<double>(gap) * rate_factor(rate_) / (2.0 * period);
    }
  }
  stop_reported_ = false;
  clock_timed_ = true;
  cycle_timed_ = cycle;
  cycle_start_fs_ = start;
  tck_fs_ = tck;
  now_fs_ = start;
}

void DeviceModel::reset_device() {
  state_ = State::kReset;
  for (auto& b : bank_) b = Bank{};
  act_window_.clear();
  last_act_ = last_rd_ = last_wr_ = last_col_ = Stamp{};
  last_ref_pb_ = last_ref_ab_ = last_mrw_ = last_pdx_ = last_srx_ = last_sre_ = Stamp{};
  last_ref_pb_bank_ = kBanks;
  burst_ = Burst{};
  refab_owed_ = false;
  complete_risen_ = false;
  reset_release_ = kNever;
  init_step_ = 0;
  init_done_ = false;
  refresh_due_ = 0.0;
  refresh_due_ns_ = 0.0;
  mode_.fill(-1);
  written_.fill(-1);
  switch_time_ = kNever;
  hold_end_ = kNever;
  load_in_self_refresh_ = false;
  update_ = Update::kIdle;
  ++epoch_;
}

void DeviceModel::begin_cycle(uint64_t cycle, bool reset_n, bool init_complete, TempRate rate) {
  cycle_ = cycle;
  slot_ = -1;
  now_ = 2 * static_cast<Time>(cycle);

  if (init_complete && !last_complete_) {
    complete_rise_cycle_ = cycle;
    complete_risen_ = true;
  }
  last_complete_ = init_complete;

  if (!reset_n) {
    if (state_ != State::kReset || !reset_seen_low_) reset_device();
    reset_seen_low_ = true;
  }
  time_cycle(cycle);
  rate_ = rate;
  if (!reset_n || state_ != State::kReset) return;
  cmd_text_ = "dfi_reset_n release";
  if (!reset_seen_low_) {
    need(false, "init", "dfi_reset_n high before any device reset");
    reset_seen_low_ = true;
  }
  need(complete_risen_ && init_complete, "init", "dfi_reset_n released before dfi_init_complete");
  if (complete_risen_) {
    Time held = 2 * static_cast<Time>(cycle - complete_rise_cycle_);
    need(held >= kResetLowAfterInit, "init",
         format("dfi_reset_n held low %lld tCK after dfi_init_complete, %lld required", held,
                kResetLowAfterInit));
  }
  reset_release_ = now_;
  state_ = State::kPowerUp;
}

bool DeviceModel::accepts_command(const char* name, bool is_exit) {
  switch (state_) {
    case State::kReset:
      need(false, "reset", std::string(name) + " while dfi_reset_n is low");
      return false;
    case State::kPowerUp:
      need(now_ - reset_release_ >= kPowerUpWait, "init",
           format("first command %lld tCK after dfi_reset_n release, %lld required", now_ - reset_release_,
                  kPowerUpWait));
      state_ = State::kModeRegs;
      break;
    case State::kPowerDown:
      if (!is_exit) {
        need(false, "powerdown", std::string(name) + " during power-down");
        return false;
      }
      break;
    case State::kSelfRefresh:
      if (!is_exit) {
        need(false, "selfrefresh", std::string(name) + " during self-refresh");
        return false;
      }
      break;
    default:
      break;
  }
  need_after(last_mrw_, &Timing::t_mrd, &DevicePart::t_mrd, "tMRD", "MRW");
  need_after(last_ref_ab_, &Timing::t_rfc_ab, &DevicePart::t_rfc_ab, "tRFCab", "REFab");
  need_after(last_pdx_, &Timing::t_xp, &DevicePart::t_xp, "tXP", "PDX");
  need_after(last_srx_, &Timing::t_xs, &DevicePart::t_xs, "tXS", "SRX");
  return true;
}

void DeviceModel::check_precharge(unsigned bank) {
  const Bank& k = bank_[bank];
  need_after(k.act, &Timing::t_ras, &DevicePart::t_ras, "tRAS", "ACT");
  need_after(k.rd, &Timing::t_rtp, &DevicePart::t_rtp, "tRTP", "RD");
  need_after(k.wr, write_latency() + 1 + write_recovery(), before_write_latency() + 1 + before_write_recovery(), "tWR",
             "WR");
  need_ns(k.wr, k.write_end_fs, part_.t_wr, "tWR", "end of write data");
  if (!k.wr.never() && k.wr.clk > k.act.clk) need_write_recovery();
}

void DeviceModel::close_bank(unsigned bank, const Stamp& when) {
  bank_[bank].open = false;
  bank_[bank].pre = when;
}

// A REFpb or RFMpb keeps its bank busy for tRFCpb or tRFMpb, and every
// command that acts on the bank waits for it, the all-bank ones included.
void DeviceModel::check_refreshing(unsigned banks) {
  for (unsigned b = 0; b < kBanks; ++b) {
    if (!((banks >> b) & 1)) continue;
    const Bank& k = bank_[b];
    need_after(k.ref, &Timing::t_rfc_pb, &DevicePart::t_rfc_pb, "tRFCpb", format("REFpb of bank %lld", b).c_str());
    need_after(k.rfm, &Timing::t_rfm_pb, &DevicePart::t_rfm_pb, "tRFMpb", format("RFMpb of bank %lld", b).c_str());
  }
}

unsigned DeviceModel::banks_of(RowOp op, unsigned bank) {
  switch (op) {
    case RowOp::ACT:
    case RowOp::PRE:
    case RowOp::REFPB:
    case RowOp::RFMPB:
      return 1u << bank;
    case RowOp::PREA:
    case RowOp::REFAB:
    case RowOp::PDE:
    case RowOp::PDX:
    case RowOp::SRE:
    case RowOp::SRX:
      return (1u << kBanks) - 1;
    default:
      return 0;
  }
}

void DeviceModel::refresh_bank(unsigned bank) {
  Bank& k = bank_[bank];
  ++k.refreshes;
  k.rfm_count = std::max(0, k.rfm_count - kRfmPerRefresh);
  k.controller_count = std::max(0, k.controller_count - cfg_.rfm_ref_decrement);
  k.deadline_reported = false;
  k.deadline_ns_reported = false;
}

void DeviceModel::row_command(int slot, const RowCmd& cmd) {
  if (cmd.op == RowOp::NOP) return;
  slot_ = slot;
  now_ = 2 * static_cast<Time>(cycle_) + slot;
  now_fs_ = cycle_start_fs_ + slot * tck_fs_;
  cmd_text_ = row_cmd_text(cmd);
  bool in_init = state_ == State::kReset || state_ == State::kPowerUp || state_ == State::kModeRegs;
  bool refresh = cmd.op == RowOp::REFPB || cmd.op == RowOp::REFAB || cmd.op == RowOp::RFMPB;
  Kind kind = cmd.op == RowOp::MRW && !in_init ? Kind::kUpdateWrite
              : refresh                        ? Kind::kRefresh
              : cmd.op == RowOp::SRX           ? Kind::kSelfRefreshExit
                                               : Kind::kOther;
  note_update_command(kind);
  bool is_exit = cmd.op == RowOp::PDX || cmd.op == RowOp::SRX;
  if (!accepts_command(row_op_name(cmd.op), is_exit)) return;
  if (state_ == State::kModeRegs && cmd.op != RowOp::MRW) {
    need(false, "init", "command before the mode-register writes of initialization ended");
  }
  check_refreshing(banks_of(cmd.op, cmd.bank));

  Bank& k = bank_[cmd.bank];
  switch (cmd.op) {
    case RowOp::ACT: {
      need(!refab_owed_, "selfrefresh", "ACT after SRX before the REFab that follows self-refresh");
      need(!k.open, "bank_state", "ACT to an open bank");
      need_after(k.pre, &Timing::t_rp, &DevicePart::t_rp, "tRP", "PRE");
      need_after(k.act, &Timing::t_rc, &DevicePart::t_rc, "tRC", "ACT");
      need_after(last_act_, &Timing::t_rrd, &DevicePart::t_rrd, "tRRD", "ACT");
      if (act_window_.size() >= 4) {
        need_after(act_window_[act_window_.size() - 4], &Timing::t_faw, &DevicePart::t_faw, "tFAW", "ACT");
      }
      if (last_ref_pb_bank_ != cmd.bank) {
        need_after(last_ref_pb_, &Timing::t_rrefd, &DevicePart::t_rrefd, "tRREFD", "REFpb");
      }
      k.open = true;
      k.row = cmd.row;
      k.act = stamp();
      last_act_ = stamp();
      act_window_.push_back(stamp());
      if (act_window_.size() > 4) act_window_.pop_front();
      ++k.rfm_count;
      stats_.max_rfm_count = std::max(stats_.max_rfm_count, k.rfm_count);
      if (rfm_check_ && build_.rfm && cfg_.rfm_en) {
        need(k.rfm_count <= kRfmLimit, "rfm_limit",
             format("bank %lld activation count %lld exceeds %lld", cmd.bank, k.rfm_count, kRfmLimit));
      }
      if (rfm_threshold_check_ && build_.rfm && cfg_.rfm_en && cfg_.rfm_threshold > 0) {
        need(k.controller_count < cfg_.rfm_threshold, "rfm_threshold",
             format("ACT to bank %lld at activation count %lld, threshold %lld", cmd.bank, k.controller_count,
                    cfg_.rfm_threshold));
      }
      k.controller_count = std::min(511, k.controller_count + 1);
      ++stats_.act;
      break;
    }
    case RowOp::PRE:
      if (k.open) {
        check_precharge(cmd.bank);
        close_bank(cmd.bank, stamp());
      }
      ++stats_.pre;
      break;
    case RowOp::PREA:
      for (unsigned b = 0; b < kBanks; ++b) {
        if (!bank_[b].open) continue;
        check_precharge(b);
        close_bank(b, stamp());
      }
      ++stats_.prea;
      break;
    case RowOp::REFPB:
    case RowOp::RFMPB: {
      bool is_ref = cmd.op == RowOp::REFPB;
      if (!is_ref) need(build_.rfm, "rfm_build", "RFMpb from a build without refresh management");
      need(!k.open, "bank_state", is_ref ? "REFpb to an open bank" : "RFMpb to an open bank");
      need_after(k.pre, &Timing::t_rp, &DevicePart::t_rp, "tRP", "PRE");
      if (is_ref && last_ref_pb_bank_ != cmd.bank) {
        need_after(last_ref_pb_, &Timing::t_rrefd, &DevicePart::t_rrefd, "tRREFD", "REFpb");
      }
      if (is_ref) {
        refresh_bank(cmd.bank);
        k.ref = stamp();
        last_ref_pb_ = stamp();
        last_ref_pb_bank_ = cmd.bank;
        ++stats_.ref_pb;
      } else {
        k.rfm_count = std::max(0, k.rfm_count - kRfmPerRfm);
        k.controller_count = std::max(0, k.controller_count - cfg_.rfm_threshold);
        k.rfm = stamp();
        ++stats_.rfm;
      }
      break;
    }
    case RowOp::REFAB:
      for (unsigned b = 0; b < kBanks; ++b) {
        const Bank& other = bank_[b];
        need(!other.open, "bank_state", format("REFab with bank %lld open", b));
        need_after(other.pre, &Timing::t_rp, &DevicePart::t_rp, "tRP", "PRE");
      }
      for (unsigned b = 0; b < kBanks; ++b) refresh_bank(b);
      last_ref_ab_ = stamp();
      refab_owed_ = false;
      ++stats_.ref_ab;
      break;
    case RowOp::MRW: {
      unsigned addr = cmd.row >> 8;
      unsigned value = cmd.row & 0xff;
      for (unsigned b = 0; b < kBanks; ++b) need(!bank_[b].open, "bank_state", format("MRW with bank %lld open", b));
      if (state_ == State::kModeRegs) {
        unsigned expected_addr = kInitOrder[init_step_];
        need(addr == expected_addr, "init",
             format("mode register 0x%02llx written where 0x%02llx is next", addr, expected_addr));
        int expected = -1;
        switch (addr) {
          case MR_RL: expected = timing_.t_rl; break;
          case MR_WL: expected = timing_.t_wl; break;
          case MR_WR: expected = timing_.t_wr; break;
          case MR_DATA: expected = build_.ecc ? MR_DATA_ECC : MR_DATA_DM; break;
          case MR_REF: expected = 0; break;
          default: break;
        }
        need(static_cast<int>(value) == expected, "mode_register",
             format("mode register 0x%02llx value 0x%02llx, expected 0x%02llx", addr, value, expected));
        ++init_step_;
        if (init_step_ == 5) {
          init_done_ = true;
          init_done_cycle_ = static_cast<uint64_t>((now_ + timing_.t_mrd + 1) / 2);
          last_init_mrw_cycle_ = cycle_;
          state_ = State::kReady;
          refresh_due_ = 0.0;
          refresh_due_ns_ = 0.0;
          for (auto& b : bank_) {
            b.refreshes = 0;
            b.deadline_reported = false;
            b.deadline_ns_reported = false;
          }
        }
      } else if (update_ == Update::kLoaded) {
        update_write(addr, value);
      } else {
        need(false, "tset_update", "MRW outside initialization and a timing-set update");
      }
      mode_[addr] = static_cast<int>(value);
      written_[addr] = static_cast<int>(value);
      last_mrw_ = stamp();
      ++stats_.mrw;
      break;
    }
    case RowOp::PDE:
      for (unsigned b = 0; b < kBanks; ++b) need(!bank_[b].open, "bank_state", format("PDE with bank %lld open", b));
      need(!burst_.active, "powerdown", "PDE inside a line");
      state_ = State::kPowerDown;
      ++stats_.power_down;
      break;
    case RowOp::PDX:
      need(state_ == State::kPowerDown, "powerdown", "PDX outside power-down");
      for (unsigned b = 0; b < kBanks; ++b) need(!bank_[b].open, "bank_state", format("PDX with bank %lld open", b));
      if (state_ == State::kPowerDown) state_ = State::kReady;
      last_pdx_ = stamp();
      break;
    case RowOp::SRE:
      for (unsigned b = 0; b < kBanks; ++b) need(!bank_[b].open, "bank_state", format("SRE with bank %lld open", b));
      state_ = State::kSelfRefresh;
      last_sre_ = stamp();
      ++stats_.self_refresh;
      break;
    case RowOp::SRX:
      need(state_ == State::kSelfRefresh, "selfrefresh", "SRX outside self-refresh");
      need_after(last_sre_, &Timing::t_xs, &DevicePart::t_xs, "tXS", "SRE");
      if (state_ == State::kSelfRefresh) state_ = State::kReady;
      last_srx_ = stamp();
      refab_owed_ = true;
      break;
    default:
      need(false, "encoding", format("unknown row opcode %lld", static_cast<int>(cmd.op)));
      break;
  }
}

DfiColEvent DeviceModel::col_command(int slot, const ColCmd& cmd) {
  DfiColEvent event;
  event.cmd = cmd;
  slot_ = slot;
  now_ = 2 * static_cast<Time>(cycle_) + slot;
  now_fs_ = cycle_start_fs_ + slot * tck_fs_;

  if (cmd.op == ColOp::NOP) {
    if (burst_.active) {
      cmd_text_ = "col NOP";
      need(false, "line_split", format("atom %lld of the line on bank %lld missing", burst_.next_atom, burst_.bank));
      burst_.active = false;
    }
    return event;
  }

  cmd_text_ = col_cmd_text(cmd);
  if (cmd.op != ColOp::RD && cmd.op != ColOp::RDA && cmd.op != ColOp::WR && cmd.op != ColOp::WRA) {
    need(false, "encoding", format("unknown column opcode %lld", static_cast<int>(cmd.op)));
    return event;
  }
  note_update_command(Kind::kOther);
  if (!accepts_command(col_op_name(cmd.op), false)) {
    burst_.active = false;
    return event;
  }
  if (state_ == State::kModeRegs) need(false, "init", "command before the mode-register writes of initialization ended");

  bool write = cmd.op == ColOp::WR || cmd.op == ColOp::WRA;
  bool auto_pre = cmd.op == ColOp::RDA || cmd.op == ColOp::WRA;
  unsigned atom = cmd.col & 3;
  unsigned lcol = cmd.col >> 2;
  Bank& k = bank_[cmd.bank];

  // line split
  if (burst_.active) {
    bool same = cmd.bank == burst_.bank && lcol == burst_.lcol && write == burst_.write &&
                static_cast<int>(atom) == burst_.next_atom;
    need(same, "line_split",
         format("expected atom %lld of the line on bank %lld, column %lld", burst_.next_atom, burst_.bank,
                burst_.lcol));
    if (!same) burst_.active = false;
  }
  if (!burst_.active) {
    need(atom == 0, "line_split", format("line starts at atom %lld", atom));
    burst_ = Burst{};
    burst_.active = true;
    burst_.start = now_;
    burst_.bank = cmd.bank;
    burst_.lcol = lcol;
    burst_.write = write;
    burst_.next_atom = static_cast<int>(atom);
  }
  need(!auto_pre || atom == 3, "line_split", "auto-precharge before the last atom of a line");

  // bank state and timing
  need(k.open, "bank_state", "column command to a closed bank");
  check_refreshing(1u << cmd.bank);
  need_latencies(write);
  need_after(last_col_, &Timing::t_ccd, &DevicePart::t_ccd, "tCCD", "column command");

  // Data rules run from the end of a burst in real time: the data of an atom
  // ends (latency + 1) tCK after its command at the clock it was issued at.
  if (write) {
    need_after(k.act, &Timing::t_rcd_wr, &DevicePart::t_rcd_wr, "tRCD_WR", "ACT");
    need_after(last_rd_, read_latency() + 1 + timing_.t_rtrs - write_latency(),
               before_read_latency() + 1 + before_.t_rtrs - before_write_latency(), "tRTRS", "RD");
    int64_t turnaround = now_fs_ + write_latency() * tck_fs_ - read_end_fs_;
    need(last_rd_.never() || turnaround >= part_.t_rtrs, "tRTRS_ns",
         format("write data starts %.3f ns after the end of read data, %.3f ns required at tCK %.3f ns",
                ns(turnaround), ns(part_.t_rtrs), ns(tck_fs_)));
  } else {
    need_after(k.act, &Timing::t_rcd_rd, &DevicePart::t_rcd_rd, "tRCD_RD", "ACT");
    need_after(last_wr_, write_latency() + 1 + timing_.t_wtr, before_write_latency() + 1 + before_.t_wtr, "tWTR", "WR");
    need_ns(last_wr_, write_end_fs_, part_.t_wtr, "tWTR", "end of write data");
  }

  if (k.open) {
    event.line_valid = true;
    event.line = make_line(k.row, cmd.bank, lcol);
    event.atom = atom;
    if (atom == 0) burst_.line = event.line;
  }
  if (atom == 0) ++(write ? stats_.write_lines : stats_.read_lines);

  last_col_ = stamp();
  if (write) {
    last_wr_ = stamp();
    k.wr = stamp();
    write_end_fs_ = now_fs_ + (write_latency() + 1) * tck_fs_;
    k.write_end_fs = write_end_fs_;
  } else {
    last_rd_ = stamp();
    k.rd = stamp();
    read_end_fs_ = now_fs_ + (read_latency() + 1) * tck_fs_;
  }

  // The internal precharge of RDA waits for the part's tRTP and tRAS as well.
  // That of WRA follows MR_WR, which must therefore cover the part's tWR.
  if (auto_pre && k.open) {
    Stamp pre;
    if (write) {
      need_write_recovery();
      pre.clk = std::max<Time>(now_ + write_latency() + 1 + write_recovery(), k.act.clk + timing_.t_ras);
      pre.fs = std::max(fs_at(pre.clk), k.act.fs + part_.t_ras);
    } else {
      pre.clk = std::max<Time>(now_ + timing_.t_rtp, k.act.clk + timing_.t_ras);
      pre.fs = std::max({fs_at(pre.clk), now_fs_ + part_.t_rtp, k.act.fs + part_.t_ras});
    }
    close_bank(cmd.bank, pre);
  }

  ++burst_.next_atom;
  if (burst_.next_atom >= 4) burst_.active = false;
  return event;
}

namespace {

// the load hold in DRAM clocks
int hold_length(const Timing& t) {
  return (t.t_rc | t.t_ras | t.t_rp | t.t_rrd | t.t_faw | t.t_ccd | t.t_rcd_rd | t.t_rcd_wr | t.t_wtr | t.t_rtp |
          t.t_rtrs | t.t_rrefd | t.t_mrd | t.t_xp | t.t_rfc_pb | t.t_rfc_ab | t.t_rfm_pb | t.t_xs) +
         4;
}

int update_value(const Timing& t, unsigned addr) {
  switch (addr) {
    case MR_RL: return t.t_rl;
    case MR_WL: return t.t_wl;
    case MR_WR: return t.t_wr;
    default: return -1;
  }
}

const unsigned kUpdateOrder[3] = {MR_RL, MR_WL, MR_WR};

}  // namespace

void DeviceModel::begin_update(const Timing& next) {
  next_ = next;
  update_ = Update::kBefore;
  update_record_ = UpdateRecord{};
  expected_writes_.clear();
  hold_end_ = kNever;
}

void DeviceModel::load(uint64_t cycle) {
  if (update_ != Update::kBefore) return;
  before_ = timing_;
  before_rl_ = read_latency();
  before_wl_ = write_latency();
  before_wr_ = write_recovery();
  timing_ = next_;
  load_cycle_ = cycle;
  switch_time_ = 2 * (static_cast<Time>(cycle) + 1);
  restart_ = 2 * (static_cast<Time>(cycle) + 2);
  hold_end_ = switch_time_ + hold_length(next_);

  // A load in self-refresh is a frequency switch. No interval but the
  // residency runs, so there is no load hold, and SRX, the REFab after it and
  // the refreshes owed come before the mode-register writes.
  load_in_self_refresh_ = state_ == State::kSelfRefresh;
  if (load_in_self_refresh_) hold_end_ = restart_;
  for (unsigned addr : kUpdateOrder) {
    if (written_[addr] != update_value(next_, addr)) expected_writes_.push_back(addr);
  }
  update_record_.load_seen = true;
  update_record_.load_cycle = cycle;
  update_record_.expected = expected_writes_;
  update_ = Update::kLoaded;
}

// The hold outlives the apply, because BUSY can be seen low long before it
// ends when nothing is written.
void DeviceModel::note_update_command(Kind kind) {
  if (hold_end_ == kNever) return;
  if (now_ < restart_) {
    need(kind == Kind::kRefresh, "tset_update", "command other than a refresh decided in the cycle of the load");
    return;
  }
  if (now_ < hold_end_) {
    need(false, "tset_update",
         format("command at DRAM clock %lld, inside the hold of the load in cycle %lld (to DRAM clock %lld)", now_,
                load_cycle_, hold_end_));
  }
  bool before_writes = kind == Kind::kOther || (!load_in_self_refresh_ && kind != Kind::kUpdateWrite);
  if (update_ == Update::kLoaded && before_writes && update_writes_left() > 0) {
    need(false, "tset_update", "command before the mode-register writes of the timing-set update ended");
  }
}

void DeviceModel::update_write(unsigned addr, unsigned value) {
  size_t index = update_record_.writes.size();
  update_record_.writes.push_back(ModeWrite{cycle_, slot_, addr, value});
  if (index >= expected_writes_.size()) {
    need(false, "tset_update", format("mode register 0x%02llx written, although the update leaves it as it was", addr));
    return;
  }
  unsigned expected = expected_writes_[index];
  need(addr == expected, "tset_update",
       format("mode register 0x%02llx written where 0x%02llx is next", addr, expected));
  int value_expected = update_value(next_, addr);
  need(static_cast<int>(value) == value_expected, "tset_update",
       format("mode register 0x%02llx value 0x%02llx, the new set gives 0x%02llx", addr, value, value_expected));
}

size_t DeviceModel::update_writes_left() const {
  size_t done = update_record_.writes.size();
  return done < expected_writes_.size() ? expected_writes_.size() - done : 0;
}

// Without a load the new set is taken from the next cycle, with no hold, so
// that the test goes on after the harness has reported the missing pulse.
UpdateRecord DeviceModel::end_update() {
  if (update_ == Update::kBefore) {
    before_ = timing_;
    before_rl_ = read_latency();
    before_wl_ = write_latency();
    before_wr_ = write_recovery();
    timing_ = next_;
    switch_time_ = 2 * (static_cast<Time>(cycle_) + 1);
    restart_ = switch_time_;
  }
  for (size_t i = update_record_.writes.size(); i < expected_writes_.size(); ++i) {
    update_record_.missing.push_back(expected_writes_[i]);
  }
  update_ = Update::kIdle;
  return update_record_;
}

UpdateRecord DeviceModel::cancel_update() {
  expected_writes_.clear();
  update_ = Update::kIdle;
  return update_record_;
}

double DeviceModel::refresh_period() const {
  if (cfg_.ref_pb_en) return 8.0 * scaled_interval(timing_.t_refi_pb, rate_);
  return scaled_interval(timing_.t_refi, rate_);
}

bool DeviceModel::counting_refresh() const {
  return init_done_ && cycle_ >= init_done_cycle_ && state_ != State::kReset && state_ != State::kSelfRefresh;
}

// The deadline is kept twice. In DRAM clocks of the programmed set it is the
// rule of the specification. In real time at the part's tREFIpb or tREFI it
// does not depend on the cycle count, so a set whose refresh interval is too
// long for the clock in force is caught. Both counts stop from SRE to SRX,
// because the device refreshes itself, and resume at SRX from where they
// stood, with the part of an interval that had passed at SRE kept in real
// time. The REFab owed after SRX is the rule "selfrefresh" at the next ACT.
void DeviceModel::check_deadlines() {
  if (!counting_refresh() || !refresh_check_ || !cfg_.ref_en) return;
  double period = refresh_period();
  double period_fs = cfg_.ref_pb_en ? 8.0 * part_.t_refi_pb : static_cast<double>(part_.t_refi);
  if (period <= 0 || period_fs <= 0) return;
  refresh_due_ += 2.0 / period;
  refresh_due_ns_ += static_cast<double>(2 * tck_fs_) * rate_factor(rate_) / (2.0 * period_fs);
  long long due = static_cast<long long>(std::floor(refresh_due_));
  long long required = due - cfg_.ref_postpone_max;
  long long required_ns = static_cast<long long>(std::floor(refresh_due_ns_)) - cfg_.ref_postpone_max;
  slot_ = -1;
  cmd_text_ = "refresh";
  for (unsigned b = 0; b < kBanks; ++b) {
    Bank& k = bank_[b];
    long long refreshes = static_cast<long long>(k.refreshes);
    long long debt = due - refreshes;
    stats_.max_refresh_debt = std::max<int>(stats_.max_refresh_debt, static_cast<int>(debt));
    if (refreshes < required && !k.deadline_reported) {
      need(false, "refresh_deadline", format("bank %lld has %lld refreshes, %lld required", b, refreshes, required));
      k.deadline_reported = true;
    }
    if (refreshes < required_ns && !k.deadline_ns_reported) {
      need(false, "refresh_deadline_ns",
           format("bank %lld has %lld refreshes, %lld required by the part's %.3f ns refresh period", b, refreshes,
                  required_ns, ns(static_cast<int64_t>(period_fs))));
      k.deadline_ns_reported = true;
    }
  }
}

void DeviceModel::end_cycle() { check_deadlines(); }

uint64_t DeviceModel::bank_ready_cycle(unsigned bank) const {
  const Bank& k = bank_[bank];
  Time ready = 0;
  if (!k.pre.never()) ready = std::max(ready, k.pre.clk + timing_.t_rp);
  if (!k.ref.never()) ready = std::max(ready, k.ref.clk + timing_.t_rfc_pb);
  if (!k.rfm.never()) ready = std::max(ready, k.rfm.clk + timing_.t_rfm_pb);
  if (!last_ref_ab_.never()) ready = std::max(ready, last_ref_ab_.clk + timing_.t_rfc_ab);
  return static_cast<uint64_t>((ready + 1) / 2);
}

int DeviceModel::read_latency() const { return mode_[MR_RL] >= 0 ? mode_[MR_RL] : timing_.t_rl; }

int DeviceModel::write_latency() const { return mode_[MR_WL] >= 0 ? mode_[MR_WL] : timing_.t_wl; }

int DeviceModel::write_recovery() const { return mode_[MR_WR] >= 0 ? mode_[MR_WR] : timing_.t_wr; }

LineData DeviceModel::initial_line(uint32_t line) const {
  LineData data;
  uint64_t base = mix64(seed_ ^ (uint64_t(ch_) << 40) ^ (uint64_t(line) << 8));
  for (int w = 0; w < kLineWords; ++w) {
    data.word[w] = mix64(base + w);
    data.check[w] = static_cast<uint8_t>(mix64(base + 0x100 + w));
  }
  return data;
}

LineData DeviceModel::read_line(uint32_t line) const {
  auto it = array_.find(line);
  return it == array_.end() ? initial_line(line) : it->second.data;
}

void DeviceModel::write_beat(uint32_t line, unsigned beat, const Beat& data, uint64_t check, uint64_t mask) {
  auto it = array_.find(line);
  if (it == array_.end()) it = array_.emplace(line, StoredLine{initial_line(line), 0}).first;
  StoredLine& stored = it->second;
  for (int w = 0; w < kBeatWords; ++w) {
    int word = static_cast<int>(beat) * kBeatWords + w;
    uint64_t keep = 0;
    for (int byte = 0; byte < 8; ++byte) {
      if ((mask >> (8 * w + byte)) & 1) keep |= 0xffull << (8 * byte);
    }
    stored.data.word[word] = (stored.data.word[word] & keep) | (data.word[w] & ~keep);
    stored.data.check[word] = static_cast<uint8_t>(check >> (8 * w));
  }
  stored.epoch = epoch_;
}

bool DeviceModel::written_since_init(uint32_t line) const {
  auto it = array_.find(line);
  return it != array_.end() && it->second.epoch == epoch_;
}

std::string DeviceModel::fill_check(unsigned rows) const {
  unsigned missing = 0;
  unsigned nonzero = 0;
  std::string listed;
  for (unsigned row = 0; row < rows; ++row) {
    for (unsigned bank = 0; bank < kBanks; ++bank) {
      for (unsigned col = 0; col < 4; ++col) {
        uint32_t line = make_line(row, bank, col);
        auto it = array_.find(line);
        bool written = it != array_.end() && it->second.epoch == epoch_;
        bool zero = written;
        int bad_word = -1;
        for (int w = 0; written && w < kLineWords; ++w) {
          if (it->second.data.word[w] != 0 || it->second.data.check[w] != 0) {
            zero = false;
            if (bad_word < 0) bad_word = w;
          }
        }
        if (zero) continue;
        ++(written ? nonzero : missing);
        if (missing + nonzero > 6) continue;
        if (written) {
          listed += format(" 0x%06llx word %lld = %016llx check %02llx;", line, bad_word,
                           static_cast<unsigned long long>(it->second.data.word[bad_word]),
                           it->second.data.check[bad_word]);
        } else {
          listed += format(" 0x%06llx unwritten;", line);
        }
      }
    }
  }
  if (!missing && !nonzero) return "";
  return format("%lld lines unwritten, %lld not zero:", missing, nonzero) + listed;
}

}  // namespace lbn
