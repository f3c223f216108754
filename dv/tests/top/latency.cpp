#include <algorithm>
#include <cstdio>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

LBN_TEST(latency) {
  // power-down exit is not part of the unloaded read
  h.start_init();
  h.cfg().pd_en = 0;
  h.program_ctrl();
  h.finish_init();
  Upstream& up = h.up(0);
  DeviceModel& device = h.device(0);
  const Timing& t = h.timing();
  uint64_t target = static_cast<uint64_t>((t.t_rcd_rd + t.t_rl + 1) / 2) + 10;
  int samples = static_cast<int>(h.options().get("samples", 16));
  unsigned rows = std::max(2u, std::min(h.fill_rows(), 64u));

  // wait out the fill and the idle-close timer
  h.step(200);

  uint64_t gap = static_cast<uint64_t>(h.options().get("gap", 200));
  int refreshing = 0;
  std::vector<uint64_t> latencies;
  ReadDone result;
  bool done = false;
  up.on_read_done = [&](const ReadDone& r) {
    result = r;
    done = true;
  };
  for (int i = 0; i < samples; ++i) {
    unsigned bank = static_cast<unsigned>(i % kBanks);
    unsigned row = static_cast<unsigned>((i / kBanks + 1) % rows);
    uint32_t line = make_line(row, bank, static_cast<unsigned>(i % 4));
    h.step(gap);
    if (device.bank_open(bank) || device.power_down() || device.self_refresh()) continue;
    if (device.bank_ready_cycle(bank) > h.cycle()) {
      ++refreshing;
      continue;
    }
    done = false;
    up.push(read_op(line));
    h.wait_until([&] { return done; }, 2000, "read data");
    latencies.push_back(result.first_beat_cycle - result.req_cycle);
  }
  if (latencies.size() < static_cast<size_t>(samples / 2)) {
    h.error("too few closed-bank reads could be measured");
    return;
  }
  std::vector<uint64_t> sorted = latencies;
  std::sort(sorted.begin(), sorted.end());
  uint64_t median = sorted[sorted.size() / 2];
  std::printf("latency: closed-bank read, request handshake to first beat: min %llu median %llu max %llu cycles over %zu "
              "reads (%d skipped with the bank refreshing), target <= %llu (tRCD + RL = %d tCK)\n",
              static_cast<unsigned long long>(sorted.front()), static_cast<unsigned long long>(median),
              static_cast<unsigned long long>(sorted.back()), sorted.size(), refreshing,
              static_cast<unsigned long long>(target), t.t_rcd_rd + t.t_rl);
  if (median > target) {
    h.error("closed-bank read latency " + std::to_string(median) + " cycles exceeds the target of " +
            std::to_string(target));
  }
}
