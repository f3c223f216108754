#include "clock_source.h"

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

void ClockSource::check_group(bool req, unsigned code, bool ack) {
  if (!knobs_.check) return;
  uint64_t cycle = clock_.cycle();
  if (req && !last_req_ && ack) {
    reporter_.error("clock source: clk_req raised in cycle " + std::to_string(cycle) + " while clk_ack is high");
  }
  if (req && last_req_ && code != last_code_) {
    reporter_.error("clock source: clk_req_freq changed from " + std::to_string(last_code_) + " to " +
                    std::to_string(code) + " in cycle " + std::to_string(cycle) + " while clk_req is high");
  }
  bool waiting = state_ == State::kStopDue || state_ == State::kFreqDue || state_ == State::kAckDue;
  if (!req && last_req_ && waiting && !reset_since_take_) {
    reporter_.error("clock source: clk_req fell in cycle " + std::to_string(cycle) +
                    " before clk_ack with no core reset since the request");
  }
}

void ClockSource::sample(uint64_t cycle, bool req, unsigned code) {
  bool ack = io_.clk_ack();
  check_group(req, code, ack);
  last_req_ = req;
  last_code_ = code;

  switch (state_) {
    case State::kIdle:
      if (!req || ack) break;
      {
        ClockRequest request;
        request.code = code;
        request.from = clock_.freq_in_force();
        request.change = code != request.from;
        request.take_cycle = cycle;
        request.take_fs = clock_.time_fs();
        requests_.push_back(request);
      }
      reset_since_take_ = false;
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
  reset_since_take_ = true;
  if (busy()) requests_.back().core_reset = true;
}

}  // namespace lbn
