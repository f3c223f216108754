#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "dut_io.h"
#include "observer.h"

namespace lbn {

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t rdata = 0;
  bool slverr = false;
  bool done = false;
  bool abandoned = false;
  uint64_t start_pclk = 0;
  uint64_t end_pclk = 0;
};

// APB requester on pclk: SETUP then ACCESS until PREADY, back to back when
// more transfers wait.
class ApbDriver {
 public:
  ApbDriver(DutIo& io, const std::vector<Observer*>& observers) : io_(io), observers_(observers) {}

  std::shared_ptr<ApbOp> write(uint32_t addr, uint32_t data);
  std::shared_ptr<ApbOp> read(uint32_t addr);
  bool busy() const { return current_ || !queue_.empty(); }

  // before and after each rising edge of pclk
  void sample();
  void drive();
  void reset();

  uint64_t pclk_cycle() const { return pclk_cycle_; }
  uint64_t slverr_count() const { return slverr_count_; }
  uint64_t transfers() const { return transfers_; }

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  DutIo& io_;
  const std::vector<Observer*>& observers_;
  std::deque<std::shared_ptr<ApbOp>> queue_;
  std::shared_ptr<ApbOp> current_;
  Phase phase_ = Phase::kIdle;
  uint64_t pclk_cycle_ = 0;
  uint64_t slverr_count_ = 0;
  uint64_t transfers_ = 0;
};

}  // namespace lbn
