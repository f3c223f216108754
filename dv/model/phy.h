#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <set>
#include <vector>

#include "device.h"
#include "dut_io.h"
#include "lbn_types.h"
#include "observer.h"
#include "report.h"

namespace lbn {

// One DFI frequency handshake: dfi_init_start raised after initialization.
// Cycles are 0 where the step did not happen.
struct FreqHandshake {
  unsigned code = 0;
  unsigned from = 0;
  unsigned lock_code = 0;
  uint64_t start_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t return_cycle = 0;
  uint64_t clock_cycle = 0;
  uint64_t end_cycle = 0;
  uint64_t lock_cycle = 0;
  bool abandoned = false;
};

// How the PHY answers a frequency handshake. With r the first cycle with
// dfi_init_start high, dfi_init_complete is first low in cycle
// r + accept_delay (accept_delay of 0 counts as 1), or in cycle
// r + timeout_cycle for an accept meant to come after ACCEPT_MAX. An accept
// at the refusal comes in the cycle after dfi_frequency returned to the old
// code, which is the cycle in which dfi_init_start falls. The PHY accepts only
// while it has not seen dfi_init_start low. Once it has seen the fall it
// raises dfi_init_complete lock_time cycles after the first cycle with
// dfi_init_start low.
struct PhyFreqKnobs {
  enum class Answer { kAccept, kRefuse, kTimeOut, kAtRefusal };
  Answer answer = Answer::kAccept;
  int accept_delay = 4;
  int timeout_cycle = 0;
  int lock_time = 24;
};

// How the PHY answers the dfi_init_start of a core reset. Before the fall it
// raises dfi_init_complete delay cycles after the first cycle with
// dfi_init_start high, and again lock_time cycles after a clock change. After
// the fall it raises it lock_time cycles after the first cycle with
// dfi_init_start low. The relock does both, lowering dfi_init_complete in the
// cycle after the fall.
struct PhyInitKnobs {
  enum class Answer { kBeforeFall, kAfterFall, kRelockAtFall };
  Answer answer = Answer::kBeforeFall;
  int delay = 12;
};

struct TrainingResult {
  uint64_t request_cycle = 0;
  uint64_t ack_cycle = 0;
  uint64_t release_cycle = 0;
  uint64_t ack_drop_cycle = 0;
  int window = 0;
};

// DFI PHY at 1:2: command decode into the device model, read-data return at
// the specified latency, write-data capture, init and training handshakes,
// temperature status, and one-shot read faults.
class PhyModel {
 public:
  PhyModel(int ch, Reporter& reporter, DeviceModel& device, DutIo& io, const std::vector<Observer*>& observers,
           uint64_t seed);

  void set_timing(const Timing& timing) { timing_ = timing; }
  PhyInitKnobs& init_knobs() { return init_knobs_; }
  void set_init_delay(int cycles) { init_knobs_.delay = cycles; }
  void set_init_answer(PhyInitKnobs::Answer answer) { init_knobs_.answer = answer; }

  // The clock of the cycle that starts now, given before drive(). A new code
  // is a clock change, which the PHY expects only inside a frequency
  // handshake it accepted, or while dfi_init_start is high in initialization.
  // Either way dfi_init_complete is low in this cycle.
  void set_clock(uint64_t cycle, uint64_t cycle_start_fs, uint64_t tck_fs, unsigned code);
  void clock_stopped(uint64_t from_fs, uint64_t to_fs) { device_.clock_stopped(from_fs, to_fs); }
  unsigned freq_in_force() const { return code_; }

  // frequency handshake
  PhyFreqKnobs& freq_knobs() { return freq_knobs_; }
  void accept_switch(int cycles) {
    freq_knobs_.answer = PhyFreqKnobs::Answer::kAccept;
    freq_knobs_.accept_delay = cycles;
  }
  void refuse_switch() { freq_knobs_.answer = PhyFreqKnobs::Answer::kRefuse; }
  void time_out_switch(int cycle) {
    freq_knobs_.answer = PhyFreqKnobs::Answer::kTimeOut;
    freq_knobs_.timeout_cycle = cycle;
  }
  void accept_at_refusal() { freq_knobs_.answer = PhyFreqKnobs::Answer::kAtRefusal; }
  // The group's dfi_init_start is high from cycle r, and a PHY whose
  // dfi_init_complete is low in cycle r + ACCEPT_MAX has accepted in time. The
  // group reads the PHYs only from cycle r + 3, so a shorter limit acts as 3.
  static int last_accept_delay(unsigned accept_max) { return std::max(static_cast<int>(accept_max), 3); }
  void accept_in_last_cycle(unsigned accept_max) { accept_switch(last_accept_delay(accept_max)); }
  void set_lock_time(int cycles) { freq_knobs_.lock_time = cycles; }
  bool locked() const { return init_complete_ && state_ == State::kIdle; }
  bool freq_handshake_running() const {
    return state_ == State::kRequest || state_ == State::kAccepted || (state_ == State::kRelock && relock_handshake_);
  }
  unsigned lock_code() const { return lock_code_; }
  const std::vector<FreqHandshake>& freq_handshakes() const { return freq_handshakes_; }

  // end of a cycle: sample every DFI output of the cycle
  void sample(uint64_t cycle);

  // start of a cycle: drive the PHY outputs for the cycle
  void drive(uint64_t cycle);

  // temperature and training
  void set_temp_rate(TempRate rate) { rate_ = rate; }
  TempRate temp_rate() const { return rate_; }
  void request_training(int window_cycles);
  bool training_busy() const { return train_state_ != Train::kIdle; }
  const std::vector<TrainingResult>& training_results() const { return training_results_; }

  // one-shot read faults, applied to the next beat delivered
  void drop_read_beat() { fault_drop_ = true; }
  void delay_read_beat(int cycles) { fault_delay_ = cycles; }
  void stray_read_beat() { fault_stray_ = true; }
  // Drops beat index (0 or 1) of the first line whose beat falls inside an
  // unbroken run of read beats, with run beats before it and run after it.
  void drop_read_beat_in_stream(unsigned index, int run) {
    stream_drop_index_ = static_cast<int>(index);
    stream_drop_run_ = run;
  }
  uint64_t stream_drop_cycle() const { return stream_drop_cycle_; }
  // Drops the beats in beat_mask (bit k for beat k) of the next read line
  // whose RD comes at least gap cycles after the previous read line, or that
  // is the first read line the PHY sees. Bit 2 adds a stray beat in the cycle
  // ahead of that line's beat 0.
  void drop_line_after_gap(unsigned beat_mask, uint64_t gap) {
    gap_drop_mask_ = beat_mask & 7;
    gap_drop_gap_ = gap;
  }
  uint64_t gap_drop_rd_cycle() const { return gap_drop_rd_cycle_; }
  // every read line returns this many cycles after the latency the
  // controller is programmed with
  void set_extra_read_latency(int cycles) { extra_read_latency_ = cycles; }
  // Each training window ends with the next extra read latency of the list,
  // which starts over once used up. The change is made when the PHY drops
  // dfi_phymstr_req, while no read is in flight.
  void set_training_read_latencies(const std::vector<int>& cycles) {
    train_latencies_ = cycles;
    train_latency_next_ = 0;
  }
  // bit < 64 flips a data bit of the word, 64..71 a check bit
  void flip_read_bits(int word, const std::vector<int>& bits) {
    fault_flip_word_ = word;
    fault_flip_bits_ = bits;
  }
  bool faults_pending() const;

  bool reads_in_flight() const { return !read_beats_.empty(); }
  uint64_t read_beats_delivered() const { return read_beats_delivered_; }
  uint64_t write_beats_taken() const { return write_beats_taken_; }
  uint64_t init_complete_cycle() const { return init_complete_cycle_; }
  uint64_t init_start_cycle() const { return init_start_cycle_; }
  // first cycle with dfi_init_start low after a core reset, and the first
  // from two cycles later with dfi_init_complete high
  uint64_t init_fall_cycle() const { return init_fall_cycle_; }
  uint64_t init_taken_cycle() const { return init_taken_cycle_; }
  uint64_t reset_release_cycle() const { return reset_release_cycle_; }

 private:
  enum class Train { kIdle, kRequest, kWindow, kRelease };
  enum class State { kInit, kIdle, kRequest, kAccepted, kRelock };

  struct ReadBeat {
    Beat data;
    uint64_t check = 0;
    bool stray = false;
    bool drop = false;
    unsigned index = 0;
  };

  struct WriteBeat {
    uint32_t line = 0;
    unsigned beat = 0;
  };

  void init_handshake(uint64_t cycle, bool init_start, bool reset_n);
  void check_frequency(uint64_t cycle, bool init_start, bool rise, bool reset_fall, unsigned frequency);
  void start_init(uint64_t cycle);
  void end_init(uint64_t cycle, unsigned frequency);
  void handshake_drive(uint64_t cycle);
  void check_reset_release(uint64_t cycle);
  void check_command(uint64_t cycle, int slot, const std::string& what, bool init_start, bool reset_n);
  void end_freq(bool abandoned);
  void schedule_read(uint64_t cycle, int slot, uint32_t line);
  void schedule_write(uint64_t cycle, uint32_t line);
  void put_read_beat(uint64_t cycle, const ReadBeat& beat);
  void violation(uint64_t cycle, int slot, const std::string& what, const char* rule, const std::string& detail);
  uint64_t next_random();

  int ch_;
  Reporter& reporter_;
  DeviceModel& device_;
  DutIo& io_;
  const std::vector<Observer*>& observers_;
  uint64_t random_state_;
  Timing timing_{};

  // init handshake
  PhyInitKnobs init_knobs_;
  State state_ = State::kInit;
  bool last_init_start_ = false;
  bool init_complete_ = false;
  bool drop_complete_ = false;
  uint64_t complete_due_ = 0;
  uint64_t init_start_cycle_ = 0;
  uint64_t init_complete_cycle_ = 0;
  uint64_t init_fall_cycle_ = 0;
  uint64_t init_taken_cycle_ = 0;
  uint64_t reset_release_cycle_ = 0;
  bool last_reset_n_ = false;
  bool initialized_ = false;
  bool driven_complete_ = false;

  // clock and frequency handshake
  bool clock_known_ = false;
  unsigned code_ = 0;
  unsigned lock_code_ = 0;
  uint64_t cycle_start_fs_ = 0;
  uint64_t tck_fs_ = 0;
  uint64_t clock_change_cycle_ = 0;
  State clock_change_state_ = State::kInit;
  PhyFreqKnobs freq_knobs_;
  uint64_t relock_cycle_ = 0;
  bool relock_handshake_ = false;
  bool frequency_known_ = false;
  unsigned last_frequency_ = 0;
  std::vector<FreqHandshake> freq_handshakes_;

  // data return and capture
  std::map<uint64_t, ReadBeat> read_beats_;
  std::set<uint64_t> rddata_en_expected_;
  std::map<uint64_t, WriteBeat> write_beats_;
  uint64_t read_beats_delivered_ = 0;
  uint64_t write_beats_taken_ = 0;

  // temperature and training
  TempRate rate_ = TEMP_1X;
  Train train_state_ = Train::kIdle;
  int train_window_ = 0;
  int train_count_ = 0;
  TrainingResult train_current_;
  std::vector<TrainingResult> training_results_;

  // faults
  bool fault_drop_ = false;
  int fault_delay_ = 0;
  bool fault_stray_ = false;
  int stream_drop_index_ = -1;
  int stream_drop_run_ = 0;
  uint64_t stream_drop_cycle_ = 0;
  int valid_run_ = 0;
  unsigned gap_drop_mask_ = 0;
  uint64_t gap_drop_gap_ = 0;
  uint64_t gap_drop_rd_cycle_ = 0;
  bool read_line_seen_ = false;
  uint64_t last_read_line_cycle_ = 0;
  int extra_read_latency_ = 0;
  std::vector<int> train_latencies_;
  size_t train_latency_next_ = 0;
  int fault_flip_word_ = -1;
  std::vector<int> fault_flip_bits_;
};

}  // namespace lbn
