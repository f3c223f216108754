#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb.h"
#include "clock_source.h"
#include "device.h"
#include "dut_io.h"
#include "lbn_types.h"
#include "observer.h"
#include "phy.h"
#include "report.h"
#include "switch_tracker.h"
#include "upstream.h"

class Vlbn_tb_top;
class VerilatedContext;
class VerilatedVcdC;

namespace lbn {

class EventLog;

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 2000000;
  uint64_t pclk_ps = 10000;
  bool verbose = false;
  std::string vcd;
  int max_violations = 20;
  std::vector<std::string> args;

  // +name=value from the command line, with a default
  int64_t get(const std::string& name, int64_t fallback) const;
  std::string get_string(const std::string& name, const std::string& fallback) const;
  bool has(const std::string& name) const;
};

class TestFailure : public std::exception {
 public:
  explicit TestFailure(std::string reason) : reason_(std::move(reason)) {}
  const char* what() const noexcept override { return reason_.c_str(); }

 private:
  std::string reason_;
};

// One timing-set apply as the harness saw it. The apply cycle and time are
// taken before the APPLY write, the load cycle from grp_chn_tset_load and the
// end cycle and time after the TSET_STATUS read that showed BUSY low. An apply
// is a switch when the selected set's code differs from the active code.
struct ApplyRecord {
  unsigned target = 0;
  Timing before{};
  Timing after{};
  unsigned code_before = 0;
  unsigned code_after = 0;
  bool switching = false;
  bool refused = false;
  bool lock_late = false;
  bool core_reset = false;
  uint64_t apply_cycle = 0;
  uint64_t apply_fs = 0;
  uint64_t load_cycle = 0;
  int loads = 0;
  uint64_t end_cycle = 0;
  uint64_t end_fs = 0;
  double apply_to_done_ns = 0.0;
  bool busy_seen = false;
  ApplySteps steps;
  std::array<UpdateRecord, kChannels> channel;
};

// A change of the controller clock. A stop alone keeps the code.
struct FreqChange {
  uint64_t cycle = 0;
  uint64_t time_fs = 0;
  unsigned from = 0;
  unsigned to = 0;
  uint64_t stopped_fs = 0;
};

class Harness : public Reporter, public ClockControl {
 public:
  explicit Harness(const Options& options);
  ~Harness() override;

  // reporter
  void violation(int ch, uint64_t cycle, int slot, const std::string& cmd, const std::string& rule,
                 const std::string& detail) override;
  void error(const std::string& message) override;
  void info(const std::string& message) override;

  // an error whose message contains text is counted instead of failing the test
  void expect_error(const std::string& text);
  uint64_t expected_error_count(const std::string& text) const;
  bool verbose() const override { return options_.verbose; }

  // time and the controller clock
  uint64_t cycle() const override { return cycle_; }
  uint64_t time_fs() const override { return time_fs_; }
  uint64_t time_ps() const { return time_fs_ / 1000; }
  uint64_t pclk_cycle() const { return pclk_cycle_; }
  uint64_t clk_period_fs() const override { return clk_period_fs_; }
  unsigned freq_in_force() const override { return clk_code_; }
  uint64_t change_clock(unsigned code, uint64_t stop_fs) override;
  uint64_t stop_clock(uint64_t stop_fs) { return change_clock(clk_code_, stop_fs); }
  const std::vector<FreqChange>& freq_log() const { return freq_log_; }
  ClockSource& clock_source() { return *clock_source_; }
  const SwitchTracker& tracker() const { return *tracker_; }
  // The clock source sees these values instead of the group's clk_req and
  // clk_req_freq, for tests of the source itself.
  void force_clk_req(bool req, unsigned code) {
    forced_clk_req_ = true;
    forced_req_ = req;
    forced_code_ = code;
  }
  void release_clk_req() { forced_clk_req_ = false; }
  void step(uint64_t cycles = 1);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void wait_pclk(uint64_t cycles);

  // resets, asserted asynchronously, each domain on its own
  void set_core_reset(bool asserted);
  void set_apb_reset(bool asserted);
  void reset_both(uint64_t cycles = 8);

  // registers
  bool apb_write(uint32_t addr, uint32_t data, uint64_t limit = 20000);
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr, uint64_t limit = 20000);

  // both resets and the fill-row setting, then the whole power-up of every channel
  void start_init();
  void apply_timing_overrides();
  void apply_ctrl_overrides();
  void program_fill_rows();
  void bring_up(uint64_t limit = 200000);
  void finish_init(uint64_t limit = 200000);
  bool all_idle() const;
  bool training_idle() const;
  void drain(uint64_t limit, const std::string& what);

  // state shared with tests
  const Options& options() const { return options_; }
  const Build& build() const { return build_; }
  Timing& timing() { return timing_; }
  CtrlCfg& cfg() { return cfg_; }
  void apply_model_settings();
  void program_ctrl();

  // writes one timing set; the test applies it and then updates timing()
  void write_timing_set(unsigned set, const Timing& timing);

  // Applies a set through the inactive one. The device models and the PHY
  // models keep the old set until the load and take the new one from there,
  // and the clock changes when the clock source acts. start_apply keeps the
  // active code and start_switch gives the set its own. A refused switch
  // keeps the old set.
  void start_apply(const Timing& next);
  void start_switch(const Timing& next, unsigned code);
  ApplyRecord finish_apply(uint64_t limit = 60000);
  ApplyRecord apply_timing_set(const Timing& next, uint64_t limit = 60000);
  ApplyRecord switch_timing_set(const Timing& next, unsigned code, uint64_t limit = 60000);
  bool apply_running() const { return apply_running_; }
  // the running apply, or the last one, which a core reset ends
  const ApplyRecord& last_apply() const { return apply_; }
  void write_freq(unsigned set, unsigned code);
  // the registers that the record shows unwritten, reported as errors
  void check_apply_writes(const ApplyRecord& record);
  unsigned fill_rows() const { return fill_rows_; }
  void set_fill_rows(unsigned rows) { fill_rows_ = rows; }
  std::mt19937_64& rng() { return rng_; }
  DutIo& io() { return *io_; }
  Upstream& up(int ch) { return *up_[ch]; }
  PhyModel& phy(int ch) { return *phy_[ch]; }
  DeviceModel& device(int ch) { return *device_[ch]; }
  ApbDriver& apb() { return *apb_; }
  void add_observer(Observer* observer) { observers_.push_back(observer); }
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }
  uint64_t violations() const { return violations_; }

  // end of test checks: every device clean, credits home, nothing outstanding
  void final_checks();
  void print_summary();

 private:
  void advance_edge();
  void sample_core();
  void drive_core();
  void shadow_bases();
  void fail_now();
  void check_assertions();
  void take_load();
  void set_model_knobs();
  void begin_apply(const Timing& next, unsigned code);
  void start_cycle_clock();
  void dump_trace();

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlbn_tb_top> top_;
  std::unique_ptr<DutIo> io_;
  VerilatedVcdC* vcd_ = nullptr;

  uint64_t time_fs_ = 0;
  uint64_t cycle_ = 0;
  uint64_t pclk_cycle_ = 0;
  uint64_t reset_grace_ = 1;
  int assertion_errors_ = 0;
  uint64_t next_clk_edge_fs_ = 0;
  uint64_t next_pclk_edge_fs_ = 0;
  uint64_t last_dump_ps_ = 0;
  bool dumped_ = false;

  // controller clock
  unsigned clk_code_ = 0;
  uint64_t clk_period_fs_ = 0;
  uint64_t last_fall_fs_ = 0;
  bool change_pending_ = false;
  unsigned pending_code_ = 0;
  uint64_t pending_rise_fs_ = 0;
  uint64_t nominal_rise_fs_ = 0;
  std::vector<FreqChange> freq_log_;
  std::unique_ptr<ClockSource> clock_source_;
  bool forced_clk_req_ = false;
  bool forced_req_ = false;
  unsigned forced_code_ = 0;
  std::unique_ptr<SwitchTracker> tracker_;

  bool core_reset_ = true;
  bool apb_reset_ = true;

  Build build_;
  Timing timing_{};
  CtrlCfg cfg_{};
  unsigned fill_rows_ = 65536;
  std::mt19937_64 rng_;

  std::vector<Observer*> observers_;
  std::array<std::unique_ptr<DeviceModel>, kChannels> device_;
  std::array<std::unique_ptr<PhyModel>, kChannels> phy_;
  std::array<std::unique_ptr<Upstream>, kChannels> up_;
  std::unique_ptr<ApbDriver> apb_;
  std::unique_ptr<EventLog> event_log_;

  bool apply_running_ = false;
  ApplyRecord apply_;

  std::vector<std::pair<std::string, uint64_t>> expected_errors_;
  std::string failure_;
  uint64_t violations_ = 0;
  uint64_t errors_ = 0;
};

}  // namespace lbn
