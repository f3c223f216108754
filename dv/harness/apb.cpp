#include "apb.h"

namespace lbn {

std::shared_ptr<ApbOp> ApbDriver::write(uint32_t addr, uint32_t data) {
  auto op = std::make_shared<ApbOp>();
  op->write = true;
  op->addr = addr;
  op->wdata = data;
  queue_.push_back(op);
  return op;
}

std::shared_ptr<ApbOp> ApbDriver::read(uint32_t addr) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  queue_.push_back(op);
  return op;
}

void ApbDriver::sample() {
  if (phase_ != Phase::kAccess || !io_.pready()) return;
  current_->slverr = io_.pslverr();
  current_->rdata = io_.prdata();
  current_->done = true;
  current_->end_pclk = pclk_cycle_;
  if (current_->slverr) ++slverr_count_;
  ++transfers_;
  for (auto* o : observers_) {
    o->on_apb(pclk_cycle_, current_->write, current_->addr, current_->write ? current_->wdata : current_->rdata,
              current_->slverr);
  }
  current_.reset();
  phase_ = Phase::kIdle;
}

void ApbDriver::drive() {
  ++pclk_cycle_;
  switch (phase_) {
    case Phase::kIdle:
      if (queue_.empty()) {
        io_.set_apb(false, false, false, 0, 0);
        return;
      }
      current_ = queue_.front();
      queue_.pop_front();
      current_->start_pclk = pclk_cycle_;
      phase_ = Phase::kSetup;
      io_.set_apb(true, false, current_->write, current_->addr, current_->wdata);
      return;
    case Phase::kSetup:
      phase_ = Phase::kAccess;
      io_.set_apb(true, true, current_->write, current_->addr, current_->wdata);
      return;
    case Phase::kAccess:
      return;
  }
}

void ApbDriver::reset() {
  if (current_) {
    current_->abandoned = true;
    current_->done = true;
    current_.reset();
  }
  for (auto& op : queue_) {
    op->abandoned = true;
    op->done = true;
  }
  queue_.clear();
  phase_ = Phase::kIdle;
  io_.set_apb(false, false, false, 0, 0);
}

}  // namespace lbn
