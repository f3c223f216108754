#pragma once

#include <cstdint>
#include <vector>

#include "lbn_types.h"

namespace lbn {

struct FrFcfsRequest {
  uint64_t arrival = 0;  // controller cycle
  bool write = false;
  uint32_t line = 0;
};

struct FrFcfsResult {
  uint64_t acts = 0;
  uint64_t read_lines = 0;
  uint64_t write_lines = 0;
  uint64_t refreshes = 0;
  uint64_t first_slot = 0;
  uint64_t last_slot = 0;
  double bytes_per_act() const {
    return acts ? 128.0 * static_cast<double>(read_lines + write_lines) / static_cast<double>(acts) : 0.0;
  }
  double utilization() const {
    uint64_t span = last_slot > first_slot ? last_slot - first_slot + 1 : 1;
    return 4.0 * static_cast<double>(read_lines + write_lines) / static_cast<double>(span);
  }
};

// Full-window FR-FCFS on one channel at DRAM-clock resolution: every request
// that has arrived is visible, a column command for the oldest ready row hit
// goes first, and row commands are taken in arrival order among the banks
// whose timing allows one. Pages stay open until a queued miss needs the bank
// and no queued request hits its row. Refresh is per bank, one due every
// tREFIpb in bank order, paid while the bank has no queued request or forced
// at the postpone limit.
class FrFcfsPolicy {
 public:
  FrFcfsPolicy(const Timing& timing, const CtrlCfg& cfg) : timing_(timing), cfg_(cfg) {}

  FrFcfsResult run(const std::vector<FrFcfsRequest>& requests) const;

 private:
  Timing timing_;
  CtrlCfg cfg_;
};

}  // namespace lbn
