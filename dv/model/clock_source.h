#pragma once

#include <cstdint>
#include <deque>
#include <limits>
#include <vector>

#include "dut_io.h"
#include "report.h"

namespace lbn {

// Controller clock period of a frequency code, rounded up to an even number
// of femtoseconds so that the DRAM clock is a whole number of them. An
// unknown code gives 0.
uint64_t clk_period_of(unsigned code);

// the clock generator, as the clock source drives it
class ClockControl {
 public:
  virtual ~ClockControl() = default;
  virtual uint64_t time_fs() const = 0;
  virtual uint64_t cycle() const = 0;
  virtual uint64_t clk_period_fs() const = 0;
  virtual unsigned freq_in_force() const = 0;

  // Holds clk low after its next falling edge for the longer half period of
  // the two codes plus stop_fs, then runs at the period of code. Returns the
  // time of the first rising edge at the new period.
  virtual uint64_t change_clock(unsigned code, uint64_t stop_fs) = 0;
};

struct ClockSourceKnobs {
  // cycles from a change of clk_req to the rising edge at which the source
  // sees it, 1 for the edge that ends the cycle of the change, at most 32
  uint64_t reaction = 1;
  // cycles from taking a request to stopping the clock
  uint64_t take_delay = 1;
  // time the clock is held low beyond its phase
  uint64_t stop_fs = 20000000;
  // cycles at the new clock from clk_freq to clk_ack high, or from taking a
  // request for the code in force to clk_ack high
  uint64_t ack_delay = 2;
  // cycles from seeing clk_req low to clk_ack low
  uint64_t release_delay = 1;
  // offset of every output change after a rising edge of clk, 0 for a
  // quarter period
  uint64_t phase_fs = 0;
  // report breaks of the protocol by the group as errors
  bool check = true;
};

constexpr uint64_t kMaxReaction = 32;

// one request as the source served it; the cycles are those in progress
// when the output changed
struct ClockRequest {
  unsigned code = 0;
  unsigned from = 0;
  bool change = false;
  uint64_t take_cycle = 0;
  uint64_t take_fs = 0;
  uint64_t switch_fs = 0;
  uint64_t freq_fs = 0;
  uint64_t ack_cycle = 0;
  uint64_t ack_fs = 0;
  uint64_t release_cycle = 0;
  uint64_t release_fs = 0;
  bool req_fell_early = false;
  bool core_reset = false;
};

// The clock source of the group: a four-phase handshake on clk_req and
// clk_ack. clk_ack and clk_freq change between clk edges. The protocol checks
// look at the ports as they are, and the handshake at clk_req as the source
// sees it after its reaction time.
class ClockSource {
 public:
  static constexpr uint64_t kNoEvent = std::numeric_limits<uint64_t>::max();

  ClockSource(Reporter& reporter, DutIo& io, ClockControl& clock);

  ClockSourceKnobs& knobs() { return knobs_; }

  // at each rising edge of clk, with clk_req and clk_req_freq of the cycle
  // it ends
  void sample(uint64_t cycle, bool req, unsigned code);

  // the next output change, made by fire() at that time
  uint64_t next_event_fs() const { return event_fs_; }
  void fire();
  void postpone(uint64_t fs) { event_fs_ += fs; }

  void core_reset(bool asserted);

  bool busy() const { return state_ != State::kIdle; }
  const std::vector<ClockRequest>& requests() const { return requests_; }

 private:
  enum class State { kIdle, kStopDue, kFreqDue, kAckDue, kAcked, kReleaseDue };

  struct Request {
    bool req = false;
    unsigned code = 0;
    bool operator==(const Request& other) const { return req == other.req && code == other.code; }
  };

  uint64_t phase(uint64_t period) const;
  void schedule(State state, uint64_t cycles);
  void check_group(uint64_t cycle, bool req, unsigned code, bool ack);
  Request seen(bool req, unsigned code);

  Reporter& reporter_;
  DutIo& io_;
  ClockControl& clock_;
  ClockSourceKnobs knobs_;

  State state_ = State::kIdle;
  uint64_t event_fs_ = kNoEvent;
  std::vector<ClockRequest> requests_;

  // clk_req as the source sees it, oldest first
  std::deque<Request> delay_;
  bool reaction_reported_ = false;

  // the ports, for the checks
  bool last_req_ = false;
  unsigned last_code_ = 0;
  uint64_t ack_history_ = 0;
  bool reset_since_rise_ = false;
  bool reset_seen_ = false;
  uint64_t reset_cycle_ = 0;
};

}  // namespace lbn
