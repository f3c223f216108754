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
// its check bytes, eight banks, mode registers, and every timing and state rule
// at DRAM-clock (slot) resolution. Time t = 2 * cycle + slot.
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

  // Real time of the cycle that begins and the DRAM clock period in force,
  // and a stop of the clock. Both are ignored by this model.
  void set_clock(uint64_t cycle_start_fs, uint64_t tck_fs) {
    (void)cycle_start_fs;
    (void)tck_fs;
  }
  void clock_stopped(uint64_t from_fs, uint64_t to_fs) {
    (void)from_fs;
    (void)to_fs;
  }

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

  enum class State { kReset, kPowerUp, kModeRegs, kReady, kPowerDown, kSelfRefresh };
  enum class Update { kIdle, kBefore, kLoaded };

  struct Bank {
    bool open = false;
    unsigned row = 0;
    Time act = kNever;
    Time pre = kNever;
    Time rd = kNever;
    Time wr = kNever;
    Time ref = kNever;
    Time rfm = kNever;
    uint64_t refreshes = 0;
    int rfm_count = 0;
    int controller_count = 0;
    bool deadline_reported = false;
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

  void need(bool ok, const char* rule, const std::string& detail);
  void need_after(Time last, int interval, int interval_before, const char* rule, const char* what);
  void need_after(Time last, int Timing::*field, const char* rule, const char* what);
  void note_update_command(bool update_write, bool refresh);
  void update_write(unsigned addr, unsigned value);
  int before_read_latency() const { return switch_time_ == kNever ? read_latency() : before_rl_; }
  int before_write_latency() const { return switch_time_ == kNever ? write_latency() : before_wl_; }
  int before_write_recovery() const { return switch_time_ == kNever ? write_recovery() : before_wr_; }
  bool accepts_command(const char* name, bool is_exit);
  void check_precharge(unsigned bank);
  void close_bank(unsigned bank, Time when);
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

  State state_ = State::kReset;
  uint64_t cycle_ = 0;
  int slot_ = 0;
  Time now_ = 0;
  std::string cmd_text_;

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
  std::deque<Time> act_window_;
  Time last_act_ = kNever;
  Time last_rd_ = kNever;
  Time last_wr_ = kNever;
  Time last_col_ = kNever;
  Time last_ref_pb_ = kNever;
  Time last_ref_ab_ = kNever;
  Time last_mrw_ = kNever;
  Time last_pdx_ = kNever;
  Time last_srx_ = kNever;
  Time last_sre_ = kNever;
  unsigned last_ref_pb_bank_ = kBanks;
  Burst burst_;
  bool refab_owed_ = false;

  // refresh deadline
  TempRate rate_ = TEMP_1X;
  double refresh_due_ = 0.0;
  bool refresh_check_ = true;
  bool rfm_check_ = true;
  bool rfm_threshold_check_ = false;

  std::unordered_map<uint32_t, StoredLine> array_;
  DeviceStats stats_;
};

}  // namespace lbn
