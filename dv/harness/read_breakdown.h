#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>

#include "lbn_types.h"
#include "observer.h"

namespace lbn {

class Harness;

// Splits the latency of each read served from DRAM at its push into the bank
// queue, the cycle it became the head of that queue and its first RD on the
// DFI. The shares add up to the latency of the upstream port, and count the
// reads whose request was accepted between start() and stop().
class ReadBreakdown : public Observer {
 public:
  struct Shares {
    uint64_t reads = 0;
    uint64_t queue = 0;
    uint64_t queue_busy = 0;
    uint64_t queue_full = 0;
    uint64_t queue_writes = 0;
    uint64_t queue_reads = 0;
    uint64_t bank = 0;
    uint64_t head = 0;
    uint64_t after_act = 0;
    uint64_t ret = 0;
    uint64_t opened = 0;

    void add(const Shares& other);
  };

  explicit ReadBreakdown(Harness& h) : h_(h) {}

  void start();
  void stop() { running_ = false; }

  // by channel and class (0 ordinary, 1 critical)
  const Shares& shares(int ch, int cls) const { return shares_[ch][cls]; }
  // reads of the window answered without a line of their own
  uint64_t forwarded(int ch) const { return forwarded_[ch]; }
  static std::string text(const Shares& shares);

  void on_core_reset(uint64_t cycle, bool asserted) override;
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override;
  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override;
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override;
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override;
  void on_cycle_end(uint64_t cycle) override;

 private:
  struct Read {
    bool critical = false;
    bool pushed = false;
    bool headed = false;
    bool started = false;
    unsigned bank = 0;
    uint64_t request = 0;
    uint64_t busy = 0;
    uint64_t full = 0;
    uint64_t writes = 0;
    uint64_t reads = 0;
    uint64_t push = 0;
    uint64_t head = 0;
    uint64_t pop = 0;
    uint64_t start = 0;
    uint64_t act = 0;
  };

  struct Entry {
    bool read = false;
    unsigned tag = 0;
  };

  struct Channel {
    std::unordered_map<unsigned, Read> reads;
    std::array<std::deque<Entry>, kBanks> queue;
    std::array<bool, kBanks> pushed{};
    std::array<uint64_t, kBanks> act{};
    std::array<bool, kBanks> act_seen{};
    std::array<uint64_t, kBanks> first_rd{};
    std::array<bool, kBanks> first_rd_seen{};
  };

  void sample(int ch, uint64_t cycle);
  void became_head(int ch, const Entry& entry, uint64_t cycle);
  void fail(int ch, uint64_t cycle, const std::string& what);

  Harness& h_;
  bool running_ = false;
  bool reset_ = false;
  std::array<Channel, kChannels> channel_{};
  std::array<std::array<Shares, 2>, kChannels> shares_{};
  std::array<uint64_t, kChannels> forwarded_{};
};

}  // namespace lbn
