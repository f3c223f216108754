#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "freq_env.h"
#include "harness.h"
#include "top_env.h"

namespace lbn {

// Read lines as they start on the DFI, with the device's RL, for the check
// that the first line after a switch returns alone.
class ReadStartLog : public Observer {
 public:
  struct Start {
    uint64_t cycle;
    int slot;
    int rl;
  };

  explicit ReadStartLog(Harness& h) : h_(h) {}

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    if (read && (event.cmd.col & 3) == 0) starts[ch].push_back({cycle, slot, h_.device(ch).read_latency()});
  }

  // The next line starts no earlier than two cycles after the settle cycle
  // of the first line after cycle after. Too few lines is reported only when
  // required, because a refused or idle switch may see none.
  void check_alone(int ch, uint64_t after, const std::string& what, bool required) {
    const auto& list = starts[ch];
    auto first = std::find_if(list.begin(), list.end(), [&](const Start& s) { return s.cycle > after; });
    std::string who = "ch" + std::to_string(ch) + ": ";
    if (first == list.end() || first + 1 == list.end()) {
      if (required) h_.error(who + "fewer than two read lines after the " + what + ", so the first cannot be checked");
      return;
    }
    uint64_t beat1 = first->cycle + 1 + static_cast<uint64_t>((first->rl + first->slot + 3) / 2) + 1;
    if ((first + 1)->cycle < beat1 + 3) {
      h_.error(who + "read line started in cycle " + std::to_string((first + 1)->cycle) +
               " behind the first line after the " + what + ", whose beat 1 is due in cycle " + std::to_string(beat1));
    }
  }

  std::array<std::vector<Start>, kChannels> starts;

 private:
  Harness& h_;
};

// Mixed traffic on every channel that runs while the test steps.
class SwitchTraffic {
 public:
  SwitchTraffic(TopEnv& env, uint64_t seed, uint64_t ops, unsigned rows, int gap_max, int read_percent = 55)
      : env_(env) {
    for (int ch = 0; ch < kChannels; ++ch) {
      sources_.push_back(std::make_unique<MixedSource>(env, seed * 6007 + static_cast<uint64_t>(ch), ops, rows));
      MixedSource* source = sources_.back().get();
      source->gap_max = gap_max;
      source->read_percent = read_percent;
      env.h().up(ch).generator = [source](UpOp& op) { return source->next(op); };
    }
  }

  bool done() const {
    for (const auto& source : sources_) {
      if (!source->done()) return false;
    }
    return true;
  }

  void finish(uint64_t limit) {
    env_.h().wait_until([this] { return done() && env_.quiet(); }, limit, "the traffic to complete");
    for (int ch = 0; ch < kChannels; ++ch) env_.h().up(ch).generator = nullptr;
  }

  // the traffic must outlast a step of the test
  void require(const std::string& what) {
    if (done()) env_.h().error("the traffic ended before " + what + "; raise +ops");
  }

 private:
  TopEnv& env_;
  std::vector<std::unique_ptr<MixedSource>> sources_;
};

// Mode-register writes of initialization, each with the code and clock
// period in force when it went out. Initialization must run at set A.
class InitClockWatch : public Observer {
 public:
  explicit InitClockWatch(Harness& h) : h_(h) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op != RowOp::MRW || h_.device(ch).initialized()) return;
    ++writes;
    if (h_.freq_in_force() != kCodeA || h_.clk_period_fs() != period_fs(kCodeA)) {
      if (!wrong++) {
        h_.error("ch" + std::to_string(ch) + ": initialization write in cycle " + std::to_string(cycle) +
                 " at code " + std::to_string(h_.freq_in_force()) + ", period " +
                 std::to_string(h_.clk_period_fs()) + " fs");
      }
    }
  }

  uint64_t writes = 0;
  uint64_t wrong = 0;

 private:
  Harness& h_;
};

// Requests that keep every bank of a channel busy with hits to one row, so
// that no bank closes for a refresh before it is urgent.
class HotRows {
 public:
  HotRows(TopEnv& env, uint64_t seed) : env_(env), rng_(seed) {}

  bool running = true;

  bool next(UpOp& op) {
    if (!running) return false;
    unsigned bank = static_cast<unsigned>(rng_() % kBanks);
    uint32_t line = make_line(1, bank, static_cast<unsigned>(rng_() % 4));
    if (rng_() % 10 < 7) {
      op = env_.make_read(line);
    } else {
      op = env_.make_write(line, rng_() % 4 ? ~0ull : rng_(), ~0ull);
    }
    return true;
  }

 private:
  TopEnv& env_;
  std::mt19937_64 rng_;
};

// +steps=0,3,4 picks steps by their index in Step, every step by default
inline std::vector<Step> step_list(Harness& h, const std::vector<Step>& all) {
  std::string text = h.options().get_string("steps", "");
  if (text.empty()) return all;
  std::vector<Step> steps;
  size_t start = 0;
  while (start <= text.size()) {
    size_t comma = text.find(',', start);
    if (comma == std::string::npos) comma = text.size();
    int index = std::stoi(text.substr(start, comma - start));
    if (index < 0 || index >= static_cast<int>(Step::kCount)) {
      h.error("+steps takes indices of switch steps");
      throw TestFailure(h.failure());
    }
    steps.push_back(static_cast<Step>(index));
    start = comma + 1;
  }
  return steps;
}

// knobs that keep the switch long enough in a step to lay an event on it
inline SwitchKnobs knobs_for(Step step) {
  SwitchKnobs knobs;
  if (step == Step::kDfi) knobs.accept_delay = 60;
  if (step == Step::kClkWait) knobs.ack_delay = 300;
  if (step == Step::kLock) knobs.lock_cycles = 200;
  if (step == Step::kAckLow) knobs.release_delay = 400;
  return knobs;
}

// cycles into a step before its event, so that the event falls inside it
inline uint64_t into_step(Step step) {
  switch (step) {
    case Step::kQuiesce: return 3;
    case Step::kDfi: return 12;
    case Step::kClkWait: return 40;
    case Step::kLock: return 40;
    case Step::kRelease: return 4;
    case Step::kAckLow: return 10;
    default: return 0;
  }
}

// The register sets return to their reset values with the core, so the
// models do too.
inline void restart_models(Harness& h) {
  h.timing() = h.io().timing_default();
  h.cfg() = h.io().ctrl_default();
  h.apply_model_settings();
}

inline std::unique_ptr<MixedSource> endless(TopEnv& env, uint64_t seed, int ch) {
  auto source = std::make_unique<MixedSource>(env, seed * 4241 + static_cast<uint64_t>(ch), ~0ull,
                                              std::min(16u, env.data_rows()));
  source->gap_max = 2;
  return source;
}

inline void stop_traffic(TopEnv& env) {
  for (int ch = 0; ch < kChannels; ++ch) env.h().up(ch).generator = nullptr;
}

}  // namespace lbn
