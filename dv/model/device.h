#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "lbn_types.h"
#include "observer.h"
#include "report.h"

namespace lbn {

struct LineData {
  std::array<uint64_t, kLineWords> word{};
  std::array<uint8_t, kLineWords> check{};
};

struct DeviceStats {
  uint64_t act = 0;
  uint64_t pre = 0;
  uint64_t prea = 0;
  uint64_t read_lines = 0;
  uint64_t write_lines = 0;
  uint64_t ref_pb = 0;
  uint64_t ref_ab = 0;
  uint64_t rfm = 0;
  uint64_t mrw = 0;
  uint64_t power_down = 0;
  uint64_t self_refresh = 0;
  int max_refresh_debt = 0;
  int max_rfm_count = 0;
};

// The physical part in femtoseconds: every minimum interval and latency of the
// command rules, and the two refresh intervals, which are maxima.
struct DevicePart {
  int64_t t_rc, t_ras, t_rp, t_rrd, t_faw, t_ccd, t_rcd_rd, t_rcd_wr, t_rl, t_wl, t_wtr, t_rtp, t_wr, t_rtrs,
      t_rrefd, t_mrd, t_xp, t_rfc_pb, t_rfc_ab, t_rfm_pb, t_xs, t_refi_pb, t_refi;
};

// DRAM clock of the reset frequency as the testbench generates it (900 MHz,
// rounded up to an even number of fs per controller cycle)
constexpr int64_t kDefaultTck = 1111112;

// the reference table of the specification
DevicePart reference_part();

// A faster part that a set meets at a DRAM clock of tck_fs: each minimum of
// from lowered and each refresh interval raised to what the set gives.
DevicePart part_for(const Timing& set, int64_t tck_fs, const DevicePart& from = reference_part());

struct ModeWrite {
  uint64_t cycle = 0;
  int slot = 0;
  unsigned addr = 0;
  unsigned value = 0;
};

// what one device saw of a timing-set update
struct UpdateRecord {
  bool load_seen = false;
  uint64_t load_cycle = 0;
  std::vector<unsigned> expected;
  std::vector<ModeWrite> writes;
  std::vector<unsigned> missing;
};

// One DRAM channel as the controller sees it through the DFI: the array with
// its check bytes, eight banks, mode registers, and every timing and state rule.
// Each interval is checked twice: in DRAM clocks (slots, t = 2 * cycle + slot)
// against the programmed set, and in real time against the part.
class DeviceModel {
 public:
  DeviceModel(int ch, Reporter& reporter, uint64_t seed, const Build& build);

  // An update in progress keeps its own sets, so a settings write meanwhile
  // changes only the set that follows it.
  void set_timing(const Timing& timing) {
    if (update_ == Update::kIdle) timing_ = timing;
  }
  void set_cfg(const CtrlCfg& cfg) { cfg_ = cfg; }
  const Timing& timing() const { return timing_; }
  const CtrlCfg& cfg() const { return cfg_; }
  void set_part(const DevicePart& part) { part_ = part; }
  const DevicePart& part() const { return part_; }

  // Real time of the next cycle's p0 and the DRAM clock period in force (p1 is
  // one period later), given before begin_cycle. Without it the cycle follows
  // the last one at the same period, from kDefaultTck at time zero.
  void set_clock(uint64_t cycle_start_fs, uint64_t tck_fs);
  void clock_stopped(uint64_t from_fs, uint64_t to_fs);
  int64_t tck_fs() const { return tck_fs_; }

  // per cycle: begin, row and column of slot 0, row and column of slot 1, end
  void begin_cycle(uint64_t cycle, bool reset_n, bool init_complete, TempRate rate);
  void row_command(int slot, const RowCmd& cmd);
  DfiColEvent col_command(int slot, const ColCmd& cmd);
  void end_cycle();

  // Timing-set update: the old set holds until the load, then the new set
  // with the running intervals restarted, and the device latencies change
  // at the update's own mode-register writes. load() follows the commands
  // of the load cycle.
  void begin_update(const Timing& next);
  void load(uint64_t cycle);
  UpdateRecord end_update();
  // a refused switch loads nothing, so the old set stays in force
  UpdateRecord cancel_update();
  bool updating() const { return update_ != Update::kIdle; }
  bool update_loaded() const { return update_ == Update::kLoaded; }
  size_t update_writes_left() const;
  // the value the controller last wrote to a mode register, -1 before any
  int written_mode_register(unsigned addr) const { return written_[addr & 0xff]; }

  // array contents
  LineData read_line(uint32_t line) const;
  LineData initial_line(uint32_t line) const;
  void write_beat(uint32_t line, unsigned beat, const Beat& data, uint64_t check, uint64_t mask);
  bool written_since_init(uint32_t line) const;

  // state
  bool in_reset() const { return state_ == State::kReset; }
  bool initialized() const { return init_done_; }
  uint64_t init_done_cycle() const { return init_done_cycle_; }
  uint64_t last_init_mrw_cycle() const { return last_init_mrw_cycle_; }
  int mode_register(unsigned addr) const { return mode_[addr & 0xff]; }
  // Stands in for a mode-register write outside the controller, for tests
  // that apply a timing set with another latency after initialization.
  void set_mode_register(unsigned addr, int value) { mode_[addr & 0xff] = value; }
  int read_latency() const;
  int write_latency() const;
  int write_recovery() const;
  bool bank_open(unsigned bank) const { return bank_[bank].open; }
  unsigned open_row(unsigned bank) const { return bank_[bank].row; }
  uint64_t refreshes(unsigned bank) const { return bank_[bank].refreshes; }
  int rfm_count(unsigned bank) const { return bank_[bank].rfm_count; }
  // first cycle in which an ACT to the bank meets tRP, tRFCpb, tRFMpb and tRFCab
  uint64_t bank_ready_cycle(unsigned bank) const;
  bool power_down() const { return state_ == State::kPowerDown; }
  bool self_refresh() const { return state_ == State::kSelfRefresh; }
  const DeviceStats& stats() const { return stats_; }

  // zero lines with matching check bytes in rows [0, rows) of every bank
  std::string fill_check(unsigned rows) const;

  // deadline check switches, for tests that turn refresh off
  void set_refresh_check(bool enabled) { refresh_check_ = enabled; }
  void set_rfm_check(bool enabled) { rfm_check_ = enabled; }

  // The controller's activation count, kept with the programmed threshold and
  // decrement. With the check on, an ACT at a count of rfm_threshold fails.
  void set_rfm_threshold_check(bool enabled) { rfm_threshold_check_ = enabled; }
  int controller_rfm_count(unsigned bank) const { return bank_[bank].controller_count; }

 private:
  using Time = int64_t;
  static constexpr Time kNever = INT64_MIN / 4;

  // a command in DRAM clocks and in fs
  struct Stamp {
    Time clk = kNever;
    int64_t fs = 0;
    bool never() const { return clk == kNever; }
  };

  enum class State { kReset, kPowerUp, kModeRegs, kReady, kPowerDown, kSelfRefresh };
  enum class Update { kIdle, kBefore, kLoaded };

  struct Bank {
    bool open = false;
    unsigned row = 0;
    Stamp act;
    Stamp pre;
    Stamp rd;
    Stamp wr;
    Stamp ref;
    Stamp rfm;
    int64_t write_end_fs = 0;
    uint64_t refreshes = 0;
    int rfm_count = 0;
    int controller_count = 0;
    bool deadline_reported = false;
    bool deadline_ns_reported = false;
  };

  struct Burst {
    bool active = false;
    Time start = 0;
    unsigned bank = 0;
    unsigned lcol = 0;
    bool write = false;
    int next_atom = 0;
    uint32_t line = 0;
  };

  struct StoredLine {
    LineData data;
    uint64_t epoch = 0;
  };

  enum class Kind { kOther, kUpdateWrite, kRefresh, kSelfRefreshExit };

  void need(bool ok, const std::string& rule, const std::string& detail);
  void need_after(const Stamp& last, int interval, int interval_before, const char* rule, const char* what);
  void need_ns(const Stamp& last, int64_t since_fs, int64_t required_fs, const char* rule, const char* what);
  void need_after(const Stamp& last, int Timing::*field, int64_t DevicePart::*part, const char* rule,
                  const char* what);
  void need_latencies(bool write);
  void need_write_recovery();
  Stamp stamp() const { return Stamp{now_, now_fs_}; }
  int64_t fs_at(Time clk) const { return now_fs_ + (clk - now_) * tck_fs_; }
  void time_cycle(uint64_t cycle);
  bool clock_may_change() const { return state_ == State::kReset || state_ == State::kSelfRefresh; }
  bool counting_refresh() const;
  void note_update_command(Kind kind);
  void update_write(unsigned addr, unsigned value);
  int before_read_latency() const { return switch_time_ == kNever ? read_latency() : before_rl_; }
  int before_write_latency() const { return switch_time_ == kNever ? write_latency() : before_wl_; }
  int before_write_recovery() const { return switch_time_ == kNever ? write_recovery() : before_wr_; }
  bool accepts_command(const char* name, bool is_exit);
  void check_precharge(unsigned bank);
  void close_bank(unsigned bank, const Stamp& when);
  void check_refreshing(unsigned banks);
  static unsigned banks_of(RowOp op, unsigned bank);
  void refresh_bank(unsigned bank);
  void reset_device();
  void check_deadlines();
  double refresh_period() const;

  int ch_;
  Reporter& reporter_;
  uint64_t seed_;
  Build build_;
  Timing timing_{};
  CtrlCfg cfg_{};

  DevicePart part_ = reference_part();

  State state_ = State::kReset;
  uint64_t cycle_ = 0;
  int slot_ = 0;
  Time now_ = 0;
  int64_t now_fs_ = 0;
  std::string cmd_text_;

  // clock
  bool clock_given_ = false;
  int64_t given_start_fs_ = 0;
  int64_t given_tck_fs_ = kDefaultTck;
  bool clock_timed_ = false;
  uint64_t cycle_timed_ = 0;
  int64_t cycle_start_fs_ = 0;
  int64_t tck_fs_ = kDefaultTck;
  bool stop_reported_ = false;

  // initialization
  bool reset_seen_low_ = false;
  bool last_complete_ = false;
  uint64_t complete_rise_cycle_ = 0;
  bool complete_risen_ = false;
  Time reset_release_ = kNever;
  int init_step_ = 0;
  bool init_done_ = false;
  uint64_t init_done_cycle_ = 0;
  uint64_t last_init_mrw_cycle_ = 0;
  uint64_t epoch_ = 1;
  std::array<int, 256> mode_{};
  std::array<int, 256> written_{};

  // timing-set update
  Update update_ = Update::kIdle;
  Timing next_{};
  Timing before_{};
  uint64_t load_cycle_ = 0;
  bool load_in_self_refresh_ = false;
  Time switch_time_ = kNever;
  Time restart_ = kNever;
  Time hold_end_ = kNever;
  int before_rl_ = 0;
  int before_wl_ = 0;
  int before_wr_ = 0;
  std::vector<unsigned> expected_writes_;
  UpdateRecord update_record_;

  // timing state
  std::array<Bank, kBanks> bank_{};
  std::deque<Stamp> act_window_;
  Stamp last_act_;
  Stamp last_rd_;
  Stamp last_wr_;
  Stamp last_col_;
  Stamp last_ref_pb_;
  Stamp last_ref_ab_;
  Stamp last_mrw_;
  Stamp last_pdx_;
  Stamp last_srx_;
  Stamp last_sre_;
  int64_t read_end_fs_ = 0;
  int64_t write_end_fs_ = 0;
  unsigned last_ref_pb_bank_ = kBanks;
  Burst burst_;
  bool refab_owed_ = false;

  // refresh deadline
  TempRate rate_ = TEMP_1X;
  double refresh_due_ = 0.0;
  double refresh_due_ns_ = 0.0;
  bool refresh_check_ = true;
  bool rfm_check_ = true;
  bool rfm_threshold_check_ = false;

  std::unordered_map<uint32_t, StoredLine> array_;
  DeviceStats stats_;
};

}  // namespace lbn
