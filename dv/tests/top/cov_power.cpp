#include <algorithm>
#include <cstdio>
#include <string>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

const char* state_name(unsigned state) {
  switch (state) {
    case PWR_ACTIVE:
      return "active";
    case PWR_POWER_DOWN:
      return "power-down";
    default:
      return "self-refresh";
  }
}

class PowerSteps {
 public:
  explicit PowerSteps(TopEnv& env) : env_(env), h_(env.h()) {}

  // the register and the port each request a state, the deeper one wins
  void request(unsigned reg, PwrState port) {
    h_.io().set_pwr_req(port);
    env_.write_reg(LBN_PSTATE_REQ, reg);
    unsigned target = std::max(std::min(reg, 2u), static_cast<unsigned>(port));
    uint32_t status = env_.read_reg(LBN_PSTATE_STATUS);
    unsigned seen = (status & LBN_PSTATE_STATUS_TARGET_MASK) >> LBN_PSTATE_STATUS_TARGET_SHIFT;
    if (seen != target) {
      h_.error("PSTATE_STATUS target " + std::to_string(seen) + " for register " + std::to_string(reg) +
               " and port " + std::to_string(port) + ", expected " + std::to_string(target));
    }
  }

  // every channel in state with the acknowledge high, in the port and the register
  void reach(PwrState state, bool check_ack) {
    std::string what = std::string("pwr_state ") + state_name(state);
    h_.wait_until([&] { return h_.io().pwr_state() == state && (!check_ack || h_.io().pwr_ack()); }, 40000, what);
    for (int ch = 0; ch < kChannels; ++ch) {
      DeviceModel& device = h_.device(ch);
      bool in_state = state == PWR_POWER_DOWN   ? device.power_down()
                      : state == PWR_SELF_REF ? device.self_refresh()
                                              : !device.power_down() && !device.self_refresh();
      if (!in_state) h_.error("ch" + std::to_string(ch) + ": device not in " + state_name(state));
    }
    check_status();
  }

  // Refresh wakes the channels in step, so the register is compared with the
  // port values seen while the read is in flight.
  void check_status() {
    auto read = h_.apb().read(LBN_PSTATE_STATUS);
    unsigned states = 0;
    unsigned acks = 0;
    h_.wait_until(
        [&] {
          states |= 1u << h_.io().pwr_state();
          acks |= 1u << h_.io().pwr_ack();
          return read->done;
        },
        20000, "PSTATE_STATUS read");
    unsigned state = read->rdata & LBN_PSTATE_STATUS_STATE_MASK;
    unsigned ack = (read->rdata & LBN_PSTATE_STATUS_ACK_MASK) ? 1 : 0;
    if (read->slverr || !((states >> state) & 1) || !((acks >> ack) & 1)) {
      h_.error("PSTATE_STATUS reads state " + std::to_string(state) + " ack " + std::to_string(ack) +
               ", not a value of pwr_state and pwr_ack during the read");
    }
    ++status_checks_;
  }

  int status_checks() const { return status_checks_; }

  // one write and one read per channel, taken in the low-power state
  void wake_all(unsigned round) {
    for (int ch = 0; ch < kChannels; ++ch) {
      uint32_t line = make_line(3 + round % 8, static_cast<unsigned>(ch + round) % kBanks, round % 4);
      env_.push(ch, env_.make_write(line));
      env_.push(ch, env_.make_read(line));
    }
    env_.wait_quiet(40000, "requests in a low-power state");
  }

 private:
  TopEnv& env_;
  Harness& h_;
  int status_checks_ = 0;
};

}  // namespace

// Power-down and self-refresh by register and by port, each woken by
// traffic, automatic self-refresh, and training while the channels sleep.
LBN_TEST(cov_power) {
  TopEnv env(h);
  env.bring_up();
  PowerSteps power(env);
  env.write_reg(LBN_IRQ_ENABLE, LBN_IRQ_PSTATE_DONE_MASK);

  // register requests
  power.request(LBN_PSTATE_POWER_DOWN, PWR_ACTIVE);
  power.reach(PWR_POWER_DOWN, true);
  if (!(env.read_reg(LBN_IRQ_STATUS) & LBN_IRQ_PSTATE_DONE_MASK)) h.error("PSTATE_DONE not set at pwr_ack");
  h.step(4);
  if (!h.io().irq()) h.error("irq low with PSTATE_DONE set and enabled");
  env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_PSTATE_DONE_MASK);
  power.wake_all(0);
  power.reach(PWR_POWER_DOWN, true);

  power.request(LBN_PSTATE_SELF_REF, PWR_ACTIVE);
  power.reach(PWR_SELF_REF, true);
  power.wake_all(1);
  power.reach(PWR_SELF_REF, true);
  power.request(3, PWR_ACTIVE);
  power.reach(PWR_SELF_REF, true);

  // port requests, alone and against the register
  power.request(LBN_PSTATE_ACTIVE, PWR_POWER_DOWN);
  power.reach(PWR_POWER_DOWN, true);
  power.request(LBN_PSTATE_POWER_DOWN, PWR_SELF_REF);
  power.reach(PWR_SELF_REF, true);
  power.wake_all(2);
  power.request(LBN_PSTATE_ACTIVE, PWR_POWER_DOWN);
  power.reach(PWR_POWER_DOWN, true);

  // training in power-down
  h.phy(2).request_training(200);
  h.wait_until([&] { return !h.phy(2).training_busy(); }, 20000, "training window in power-down");
  if (h.phy(2).training_results().empty()) h.error("no training window was granted in power-down");
  power.reach(PWR_POWER_DOWN, true);

  // back to active with power-down off, so every channel reports active
  h.cfg().pd_en = 0;
  env.write_ctrl();
  power.request(LBN_PSTATE_ACTIVE, PWR_ACTIVE);
  power.reach(PWR_ACTIVE, true);
  power.wake_all(3);

  // automatic power-down and then self-refresh on idle
  h.cfg().pd_en = 1;
  h.cfg().sr_en = 1;
  h.cfg().sr_idle = 600;
  env.write_ctrl();
  power.reach(PWR_SELF_REF, false);
  h.phy(5).request_training(300);
  h.wait_until([&] { return !h.phy(5).training_busy(); }, 20000, "training window in self-refresh");
  power.wake_all(4);
  h.cfg().sr_en = 0;
  h.cfg().sr_idle = 8192;
  env.write_ctrl();
  power.wake_all(5);

  env.write_reg(LBN_IRQ_ENABLE, LBN_IRQ_ENABLE_RESET);
  env.finish();
  std::printf("cov_power: %d status reads, %zu and %zu training windows, power-down entries %llu, "
              "self-refresh entries %llu on ch0\n",
              power.status_checks(),
              h.phy(2).training_results().size(), h.phy(5).training_results().size(),
              static_cast<unsigned long long>(h.device(0).stats().power_down),
              static_cast<unsigned long long>(h.device(0).stats().self_refresh));
}
