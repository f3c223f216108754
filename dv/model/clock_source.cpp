#include "clock_source.h"

#include <algorithm>
#include <array>
#include <string>

namespace lbn {

uint64_t clk_period_of(unsigned code) {
  static constexpr std::array<uint64_t, 4> kMegahertz = {450, 225, 300, 375};
  if (code >= kMegahertz.size()) return 0;
  uint64_t hertz = kMegahertz[code] * 1000000ull;
  uint64_t period = (1000000000000000ull + hertz - 1) / hertz;
  return period + (period & 1);
}

ClockSource::ClockSource(Reporter& reporter, DutIo& io, ClockControl& clock)
    : reporter_(reporter), io_(io), clock_(clock) {}

uint64_t ClockSource::phase(uint64_t period) const {
  uint64_t offset = knobs_.phase_fs % period;
  return offset ? offset : period / 4;
}

// Counted from the rising edge that the source last saw, so that the change
// falls between two edges unless the clock stops meanwhile.
void ClockSource::schedule(State state, uint64_t cycles) {
  state_ = state;
  uint64_t period = clock_.clk_period_fs();
  event_fs_ = clock_.time_fs() + cycles * period + phase(period);
}

// Each check reports only what the group certainly did. clk_ack changes
// between edges and reaches the group through two flops, so the group can see
// it low in a cycle when it was low at the edge before or the one before that.
// A raise of clk_req in cycle k needs three cycles of low acknowledge before
// it, which rules out two high edges in a row among the edges ending cycles
// k - 6 to k - 3.
void ClockSource::check_group(uint64_t cycle, bool req, unsigned code, bool ack) {
  bool rise = req && !last_req_;
  bool fall = !req && last_req_;
  ack_history_ = (ack_history_ << 1) | (ack ? 1u : 0u);
  if (rise) reset_since_rise_ = false;
  if (!knobs_.check) return;

  if (rise) {
    uint64_t window = ack_history_ >> 3;
    if (window & (window >> 1) & 0x7) {
      reporter_.error("clock source: clk_req raised in cycle " + std::to_string(cycle) +
                      " before clk_ack was seen low for three cycles");
    }
    if (reset_seen_ && cycle < reset_cycle_ + kMaxReaction) {
      reporter_.error("clock source: clk_req raised in cycle " + std::to_string(cycle) + ", " +
                      std::to_string(cycle - reset_cycle_) + " cycles after a core reset, " +
                      std::to_string(kMaxReaction) + " required");
    }
  }
  if (req && last_req_ && code != last_code_) {
    reporter_.error("clock source: clk_req_freq changed from " + std::to_string(last_code_) + " to " +
                    std::to_string(code) + " in cycle " + std::to_string(cycle) + " while clk_req is high");
  }
  if (fall && !ack && !reset_since_rise_) {
    reporter_.error("clock source: clk_req fell in cycle " + std::to_string(cycle) +
                    " before clk_ack with no core reset since the request");
  }
}

// A change is seen reaction cycles late. When the reaction is shortened, the
// values that would be skipped go only where no change is lost.
ClockSource::Request ClockSource::seen(bool req, unsigned code) {
  uint64_t reaction = knobs_.reaction;
  if (reaction < 1 || reaction > kMaxReaction) {
    if (!reaction_reported_) {
      reporter_.error("clock source: reaction of " + std::to_string(reaction) + " cycles, 1 to " +
                      std::to_string(kMaxReaction) + " allowed");
    }
    reaction_reported_ = true;
    reaction = std::min(std::max<uint64_t>(reaction, 1), kMaxReaction);
  }
  Request now{req, code};
  if (delay_.empty()) delay_.push_back(now);
  delay_.push_back(now);
  delay_.pop_front();
  while (delay_.size() < reaction) delay_.push_front(delay_.front());
  while (delay_.size() > reaction && delay_[0] == delay_[1]) delay_.pop_front();
  return delay_.front();
}

void ClockSource::sample(uint64_t cycle, bool port_req, unsigned port_code) {
  bool ack = io_.clk_ack();
  check_group(cycle, port_req, port_code, ack);
  last_req_ = port_req;
  last_code_ = port_code;
  Request request = seen(port_req, port_code);
  bool req = request.req;
  unsigned code = request.code;

  switch (state_) {
    case State::kIdle:
      if (!req || ack) break;
      {
        ClockRequest taken;
        taken.code = code;
        taken.from = clock_.freq_in_force();
        taken.change = code != taken.from;
        taken.take_cycle = cycle;
        taken.take_fs = clock_.time_fs();
        requests_.push_back(taken);
      }
      if (!requests_.back().change) {
        schedule(State::kAckDue, knobs_.take_delay + knobs_.ack_delay);
      } else if (!clk_period_of(code)) {
        reporter_.error("clock source: no clock for code " + std::to_string(code) + " requested in cycle " +
                        std::to_string(cycle));
        requests_.back().change = false;
        schedule(State::kAckDue, knobs_.take_delay + knobs_.ack_delay);
      } else {
        schedule(State::kStopDue, knobs_.take_delay);
      }
      break;
    case State::kAcked:
      if (!req) schedule(State::kReleaseDue, knobs_.release_delay);
      break;
    case State::kStopDue:
    case State::kFreqDue:
    case State::kAckDue:
      if (!req) requests_.back().req_fell_early = true;
      break;
    case State::kReleaseDue:
      break;
  }
}

void ClockSource::fire() {
  ClockRequest& request = requests_.back();
  uint64_t now = clock_.time_fs();
  switch (state_) {
    case State::kStopDue:
      request.switch_fs = clock_.change_clock(request.code, knobs_.stop_fs);
      state_ = State::kFreqDue;
      event_fs_ = request.switch_fs + phase(clk_period_of(request.code));
      break;
    case State::kFreqDue:
      io_.set_clk_freq(request.code);
      request.freq_fs = now;
      state_ = State::kAckDue;
      event_fs_ = now + knobs_.ack_delay * clock_.clk_period_fs();
      break;
    case State::kAckDue:
      if (!request.change) {
        io_.set_clk_freq(clock_.freq_in_force());
        request.freq_fs = now;
      }
      io_.set_clk_ack(true);
      request.ack_fs = now;
      request.ack_cycle = clock_.cycle();
      state_ = State::kAcked;
      event_fs_ = kNoEvent;
      break;
    case State::kReleaseDue:
      io_.set_clk_ack(false);
      request.release_fs = now;
      request.release_cycle = clock_.cycle();
      state_ = State::kIdle;
      event_fs_ = kNoEvent;
      break;
    case State::kIdle:
    case State::kAcked:
      event_fs_ = kNoEvent;
      break;
  }
}

void ClockSource::core_reset(bool asserted) {
  if (!asserted) return;
  reset_since_rise_ = true;
  reset_seen_ = true;
  reset_cycle_ = clock_.cycle();
  if (busy()) requests_.back().core_reset = true;
}

}  // namespace lbn
