#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "top_env.h"

namespace lbn {

// Cycles of a saturating read stream that is sent from the end of
// initialization on: the warm-up before the first window, the window, and the
// warm-up after a change of settings between two windows.
struct ReadWindow {
  uint64_t warmup = 0;
  uint64_t window = 0;
  uint64_t change = 0;
  // refreshes that fall due to each bank in the window
  uint64_t due = 0;
};

// The stream is sent from the end of initialization on, so the channel is
// never idle and pulls no refresh in. It still starts with the refreshes that
// fell due during initialization, at most REF_CTRL.POSTPONE_MAX a bank, which
// it pays at its early mark on top of its ticks. The warm-up leaves a round of
// eight tREFIpb for each of them, and measure_window checks that the window
// meets the refreshes that fall due in it. The window is a whole number of
// rounds, so that every bank owes the same number of refreshes in it. After a
// change of settings the refresh state carries on, and two rounds let the
// reads accepted before the change complete.
inline ReadWindow read_window(Harness& h) {
  uint64_t round = static_cast<uint64_t>(kBanks * h.timing().t_refi_pb / 2);
  uint64_t rounds = static_cast<uint64_t>(h.options().get("window_rounds", 16));
  ReadWindow out;
  out.warmup = static_cast<uint64_t>(h.cfg().ref_postpone_max) * round;
  out.window = rounds * round;
  out.change = 2 * round;
  out.due = rounds;
  return out;
}

struct WindowFigures {
  std::array<double, kChannels> utilization{};
  std::array<uint64_t, kChannels> refreshes{};
  // request to first beat of the reads accepted in the window, by channel and
  // class (0 ordinary, 1 critical)
  std::array<std::array<std::vector<uint32_t>, 2>, kChannels> latency;
  double mean_utilization = 0.0;
};

// Lets the feed run for warmup cycles, measures the window with start and
// stop called at its ends, and keeps the feed going until every read
// accepted in the window has completed, so that none of them is served after
// the load has changed. A channel whose bank refreshes in the window differ
// from those that fall due in it by more than one per bank, which the place
// of a refresh at the edges can cause, was helped by refreshes done before
// the window or held back by owed ones, and fails.
inline WindowFigures measure_window(TopEnv& env, int channels, const ReadWindow& plan, uint64_t warmup,
                                    const std::function<void()>& start = nullptr,
                                    const std::function<void()>& stop = nullptr) {
  Harness& h = env.h();
  WindowFigures figures;
  uint64_t begin = ~0ull;
  uint64_t end = ~0ull;
  std::array<uint64_t, kChannels> accepted{};
  for (int ch = 0; ch < channels; ++ch) {
    h.up(ch).on_read_done = [&figures, &begin, &end, ch](const ReadDone& done) {
      if (done.req_cycle < begin || done.req_cycle >= end) return;
      figures.latency[ch][done.critical ? 1 : 0].push_back(
          static_cast<uint32_t>(done.first_beat_cycle - done.req_cycle));
    };
  }

  h.step(warmup);
  begin = h.cycle();
  for (int ch = 0; ch < channels; ++ch) accepted[ch] = h.up(ch).stats().reads;
  env.meter().start();
  if (start) start();
  h.step(plan.window);
  env.meter().stop();
  if (stop) stop();
  end = h.cycle();
  for (int ch = 0; ch < channels; ++ch) accepted[ch] = h.up(ch).stats().reads - accepted[ch];

  h.wait_until(
      [&] {
        for (int ch = 0; ch < channels; ++ch) {
          if (figures.latency[ch][0].size() + figures.latency[ch][1].size() < accepted[ch]) return false;
        }
        return true;
      },
      20000, "the reads of the window to complete");
  for (int ch = 0; ch < channels; ++ch) {
    h.up(ch).on_read_done = nullptr;
    if (env.ran_out(ch)) {
      h.error("ch" + std::to_string(ch) + ": the trace ran out before the reads of the window completed");
    }
  }

  for (int ch = 0; ch < channels; ++ch) {
    const BusMeter::Channel& c = env.meter().channel(ch);
    figures.utilization[ch] = static_cast<double>(c.atoms) / (2.0 * static_cast<double>(plan.window));
    figures.refreshes[ch] = c.bank_refreshes;
    figures.mean_utilization += figures.utilization[ch] / channels;
    uint64_t due = kBanks * plan.due;
    if (c.bank_refreshes + kBanks < due || c.bank_refreshes > due + kBanks) {
      h.error("ch" + std::to_string(ch) + ": " + std::to_string(c.bank_refreshes) +
              " bank refreshes in a window in which " + std::to_string(due) + " fall due");
    }
  }
  return figures;
}

}  // namespace lbn
