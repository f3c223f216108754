#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

LBN_TEST(stress) {
  const Options& options = h.options();
  uint64_t ops = static_cast<uint64_t>(options.get("ops", 600));
  int channels = static_cast<int>(options.get("channels", kChannels));
  int backpressure = static_cast<int>(options.get("backpressure", 30));
  unsigned rows = static_cast<unsigned>(options.get("rows", h.build().ecc ? 16 : 64));
  int temp = static_cast<int>(options.get("temp", TEMP_1X));

  // +tim_ can program intervals far below the reference part, so the devices
  // model a part that the overridden set meets
  Timing overridden = h.timing();
  bool overrides = false;
  for (const auto& f : timing_fields()) {
    std::string name = std::string("tim_") + f.name;
    if (!options.has(name)) continue;
    overridden.*(f.timing) = static_cast<int>(options.get(name, 0));
    overrides = true;
  }
  if (overrides) {
    for (int ch = 0; ch < kChannels; ++ch) {
      DeviceModel& device = h.device(ch);
      device.set_part(part_for(overridden, device.tck_fs(), device.part()));
    }
  }

  h.bring_up();
  if (h.build().ecc && rows > h.fill_rows()) rows = h.fill_rows();

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int ch = 0; ch < channels; ++ch) {
    traffic.push_back(std::make_unique<RandomTraffic>(options.seed * 131 + ch, ops, rows));
    RandomTraffic* source = traffic.back().get();
    source->read_percent = static_cast<int>(options.get("read_percent", 60));
    source->partial_percent = static_cast<int>(options.get("partial_percent", 20));
    source->reuse_percent = static_cast<int>(options.get("reuse_percent", 20));
    source->gap_max = static_cast<int>(options.get("gap_max", 2));
    Upstream& up = h.up(ch);
    up.rdata_ready_percent = 100 - backpressure;
    up.wrsp_ready_percent = 100 - backpressure;
    up.wbeat_gap_percent = backpressure;
    up.generator = [source](UpOp& op) { return source->next(op); };
    h.phy(ch).set_temp_rate(static_cast<TempRate>(temp));
  }

  uint64_t limit = static_cast<uint64_t>(options.get("limit", 200 * ops + 20000));
  uint64_t train_every = static_cast<uint64_t>(options.get("train_every", 0));
  int train_window = static_cast<int>(options.get("train_window", 64));
  uint64_t start = h.cycle();
  uint64_t next_train = start + train_every;
  int train_channel = 0;
  auto finished = [&] {
    for (auto& source : traffic) {
      if (!source->done()) return false;
    }
    return h.all_idle();
  };
  while (!finished()) {
    if (h.cycle() - start > limit) {
      h.error("random traffic did not complete within " + std::to_string(limit) + " cycles");
      return;
    }
    if (train_every && h.cycle() >= next_train) {
      if (!h.phy(train_channel).training_busy()) h.phy(train_channel).request_training(train_window);
      train_channel = (train_channel + 1) % channels;
      next_train += train_every;
    }
    h.step();
  }
  h.wait_until(
      [&] { return h.training_idle(); },
      20000, "training windows to close");
  h.step(static_cast<uint64_t>(options.get("settle", 200)));

  // Write lines outlive their answers, and a backlog of row misses to one bank
  // drains at one row cycle per line. Every line of the buffer is allowed the
  // longest time at the head of its bank queue (330 cycles at the default
  // timing) before the credits are checked.
  uint64_t credit_limit = static_cast<uint64_t>(options.get("credit_limit", kWriteCredits * 330));
  h.wait_until(
      [&] {
        for (int ch = 0; ch < channels; ++ch) {
          if (h.up(ch).write_credits() != kWriteCredits || h.up(ch).read_credits() != kReadCredits) return false;
        }
        return true;
      },
      credit_limit, "credits to come home");

  uint64_t windows = 0;
  uint64_t worst_ack = 0;
  for (int ch = 0; ch < channels; ++ch) {
    for (const auto& window : h.phy(ch).training_results()) {
      ++windows;
      worst_ack = std::max(worst_ack, window.ack_cycle - window.request_cycle);
    }
  }
  if (train_every) {
    std::printf("stress: %llu training windows of %d cycles, longest request to acknowledge %llu cycles\n",
                static_cast<unsigned long long>(windows), train_window, static_cast<unsigned long long>(worst_ack));
  }

  uint64_t reads = 0;
  uint64_t writes = 0;
  for (int ch = 0; ch < channels; ++ch) {
    reads += h.up(ch).stats().read_done;
    writes += h.up(ch).stats().write_done;
  }
  std::printf("stress: %d channels, %llu reads and %llu writes over %u rows, backpressure %d%%\n", channels,
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes), rows, backpressure);
}
