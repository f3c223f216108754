#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "top_env.h"

namespace lbn {

// Channel performance counters against the DFI events seen between a clear
// and a stop. The APB writes reach the core at a cycle the testbench does not
// see, so an event inside the span of either write may or may not count.
// Without COUNTERS_EN every counter and CHN_CNT_CTRL read as zero.
class CounterCheck : public Observer {
 public:
  explicit CounterCheck(TopEnv& env) : env_(env) { env_.h().add_observer(this); }

  void start() {
    events_ = {};
    first_ = span(LBN_CHN_CNT_CTRL_ENABLE_MASK | LBN_CHN_CNT_CTRL_CLEAR_MASK);
    running_ = true;
  }

  void stop_and_check(const std::string& name) {
    Harness& h = env_.h();
    last_ = span(0);
    running_ = false;
    const bool built = h.build().counters;
    int checked = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      const uint32_t window = LBN_CHN(ch);
      std::string who = name + " ch" + std::to_string(ch) + ": ";
      uint32_t control = env_.read_reg(window + LBN_CHN_CNT_CTRL);
      if (control != 0) h.error(who + "CHN_CNT_CTRL reads " + std::to_string(control) + " after the stop");
      for (int kind = 0; kind < kKinds; ++kind) {
        uint32_t value = env_.read_reg(window + kRegister[kind]);
        uint64_t low = count(ch, kind, first_.second + 1, last_.first);
        uint64_t high = count(ch, kind, first_.first, last_.second + 1);
        if (!built) low = high = 0;
        if (value < low || value > high) {
          char text[160];
          std::snprintf(text, sizeof text, "%s counter 0x%02x reads %u, %llu to %llu events seen", who.c_str(),
                        kRegister[kind], value, static_cast<unsigned long long>(low),
                        static_cast<unsigned long long>(high));
          h.error(text);
        }
        ++checked;
      }
      uint64_t cycles = env_.read_reg(window + LBN_CHN_CNT_CYCLE);
      uint64_t occupancy = env_.read_reg(window + LBN_CHN_CNT_OCC_LO) |
                           (uint64_t(env_.read_reg(window + LBN_CHN_CNT_OCC_HI) & LBN_CHN_CNT_OCC_HI_MASK) << 32);
      uint64_t cycles_low = built ? last_.first - first_.second - 1 : 0;
      uint64_t cycles_high = built ? last_.second - first_.first + 1 : 0;
      if (cycles < cycles_low || cycles > cycles_high) {
        h.error(who + "cycle counter reads " + std::to_string(cycles) + ", expected " + std::to_string(cycles_low) +
                " to " + std::to_string(cycles_high));
      }
      bool busy = events_[ch][kRdLine].size() + events_[ch][kWrLine].size() > 0;
      if (built ? busy && !occupancy : occupancy != 0) {
        h.error(who + "occupancy counter reads " + std::to_string(occupancy));
      }
    }
    std::printf(built ? "%s: %d counters checked against the DFI\n" : "%s: %d counters read as zero without counters\n",
                name.c_str(), checked);
  }

  void on_dfi_row(int ch, uint64_t cycle, int, const RowCmd& cmd) override {
    if (cmd.op == RowOp::ACT) add(ch, kAct, cycle);
    if (cmd.op == RowOp::REFPB || cmd.op == RowOp::REFAB) add(ch, kRef, cycle);
    if (cmd.op == RowOp::RFMPB) add(ch, kRfm, cycle);
  }
  void on_dfi_col(int ch, uint64_t cycle, int, const DfiColEvent& event) override {
    if ((event.cmd.col & 3) != 0) return;
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    add(ch, read ? kRdLine : kWrLine, cycle);
  }
  void on_dfi_rddata(int ch, uint64_t cycle, const Beat&, uint64_t) override { add(ch, kRdBeat, cycle); }
  void on_dfi_wrdata(int ch, uint64_t cycle, uint32_t, unsigned, const Beat&, uint64_t, uint64_t) override {
    add(ch, kWrBeat, cycle);
  }

 private:
  enum Kind { kAct, kRdLine, kWrLine, kRdBeat, kWrBeat, kRef, kRfm, kKinds };
  static constexpr uint32_t kRegister[kKinds] = {LBN_CHN_CNT_ACT,     LBN_CHN_CNT_RD_LINE, LBN_CHN_CNT_WR_LINE,
                                                 LBN_CHN_CNT_RD_BEAT, LBN_CHN_CNT_WR_BEAT, LBN_CHN_CNT_REF,
                                                 LBN_CHN_CNT_RFM};

  // first and last cycle of the writes of value to every channel's control
  std::pair<uint64_t, uint64_t> span(uint32_t value) {
    Harness& h = env_.h();
    std::pair<uint64_t, uint64_t> cycles{h.cycle(), 0};
    for (int ch = 0; ch < kChannels; ++ch) env_.write_reg(LBN_CHN(ch) + LBN_CHN_CNT_CTRL, value);
    cycles.second = h.cycle();
    return cycles;
  }

  void add(int ch, Kind kind, uint64_t cycle) {
    if (running_ || !last_.second) events_[ch][kind].push_back(cycle);
  }

  // events in [from, to)
  uint64_t count(int ch, int kind, uint64_t from, uint64_t to) const {
    uint64_t n = 0;
    for (uint64_t cycle : events_[ch][kind]) n += cycle >= from && cycle < to;
    return n;
  }

  TopEnv& env_;
  bool running_ = false;
  std::pair<uint64_t, uint64_t> first_{0, 0};
  std::pair<uint64_t, uint64_t> last_{0, 0};
  std::array<std::array<std::vector<uint64_t>, kKinds>, kChannels> events_{};
};

}  // namespace lbn
