#pragma once

#include <array>
#include <cstdint>

#include "dut_io.h"
#include "observer.h"

namespace lbn {

enum class SwitchStep { kNone, kQuiesce, kSelfRefreshAck, kDfi, kLoad, kClock, kLock, kRelease };
constexpr int kSwitchSteps = 7;
const char* switch_step_name(SwitchStep step);

// First cycle of each step of one apply, 0 where the step did not happen.
// A cycle is the one whose closing edge saw the change.
struct ApplySteps {
  uint64_t req_rise = 0;
  uint64_t first_ack = 0;
  uint64_t acks_high = 0;
  uint64_t init_start_rise = 0;
  uint64_t all_accepted = 0;
  uint64_t load = 0;
  uint64_t clk_req_rise = 0;
  uint64_t clk_ack_rise = 0;
  uint64_t clk_req_fall = 0;
  uint64_t init_start_fall = 0;
  uint64_t all_locked = 0;
  uint64_t req_fall = 0;
  uint64_t acks_low = 0;
  uint64_t busy_low = 0;
};

// Follows every apply at the boundary between the group and the channels,
// whoever wrote TSET_CTRL. The frequency codes of the two sets and the active
// code are kept from the register writes that the group accepted, and an
// apply is a switch when the selected set's code differs from the active one.
class SwitchTracker : public Observer {
 public:
  explicit SwitchTracker(DutIo& io) : io_(io) {}

  // end of each cycle, ahead of the other observers
  void sample(uint64_t cycle);

  void on_core_reset(uint64_t cycle, bool asserted) override;
  void on_apb(uint64_t pclk_cycle, bool write, uint32_t addr, uint32_t data, bool slverr) override;

  bool running() const { return running_; }
  bool switching() const { return running_ && switching_; }
  SwitchStep step() const;
  const ApplySteps& steps() const { return steps_; }
  uint64_t applies() const { return applies_; }

  unsigned active_set() const { return active_set_; }
  unsigned active_code() const { return active_code_; }
  unsigned set_code(unsigned set) const { return set_code_[set & 1]; }

 private:
  DutIo& io_;
  bool running_ = false;
  bool switching_ = false;
  bool last_req_ = false;
  ApplySteps steps_;
  uint64_t applies_ = 0;

  std::array<unsigned, 2> set_code_{};
  unsigned select_ = 0;
  unsigned active_set_ = 0;
  unsigned active_code_ = 0;
};

}  // namespace lbn
