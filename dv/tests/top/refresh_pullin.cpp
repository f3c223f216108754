#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "regmap.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// Refresh debt of every bank by the specification, from the ticks of the
// interval counter and the REFpb and REFab on the DFI. It holds for per-bank
// refresh at one constant rate with no self-refresh.
class PullinCount : public Observer {
 public:
  struct Bank {
    int64_t ticks = 0;
    int64_t refreshes = 0;
    int64_t credited = 0;
    int64_t beyond_limit = 0;
    int64_t debt() const { return ticks - credited; }
  };

  explicit PullinCount(Harness& h) : h_(h) {}

  int limit = 8;

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    Channel& c = channel_[ch];
    if (cmd.op == RowOp::MRW && (cmd.row >> 8) == MR_REF && !c.started) {
      c.started = true;
      c.start = cycle;
      return;
    }
    if (!c.started || (cmd.op != RowOp::REFPB && cmd.op != RowOp::REFAB)) return;
    advance(ch, cycle);
    for (unsigned b = 0; b < kBanks; ++b) {
      if (cmd.op == RowOp::REFPB && b != cmd.bank) continue;
      Bank& bank = c.bank[b];
      ++bank.refreshes;
      if (bank.debt() > -limit) {
        ++bank.credited;
      } else if (cmd.op == RowOp::REFPB) {
        ++bank.beyond_limit;
        if (!reported_++) {
          h_.error("ch" + std::to_string(ch) + ": REFpb of bank " + std::to_string(b) + " at cycle " +
                   std::to_string(cycle) + " with debt " + std::to_string(bank.debt()) + " and a pull-in limit of " +
                   std::to_string(limit));
        }
      }
    }
  }

  void on_cycle_end(uint64_t cycle) override {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (channel_[ch].started) advance(ch, cycle);
    }
  }

  const Bank& bank(int ch, unsigned b) const { return channel_[ch].bank[b]; }
  bool started(int ch) const { return channel_[ch].started; }

  // cycles from cycle to the next tick of channel ch
  uint64_t to_next_tick(int ch, uint64_t cycle) const {
    uint64_t next = tick_cycle(channel_[ch], channel_[ch].next_tick);
    return next > cycle ? next - cycle : 0;
  }

  bool all_at(int debt) const {
    for (const Channel& c : channel_) {
      for (const Bank& bank : c.bank) {
        if (bank.debt() != debt) return false;
      }
    }
    return true;
  }

 private:
  struct Channel {
    bool started = false;
    uint64_t start = 0;
    int64_t next_tick = 0;
    std::array<Bank, kBanks> bank{};
  };

  // Tick k falls in the first counted cycle n, from 0 at MR_REF on the DFI,
  // with 2 (n + 1) >= (k + 1) x tREFIpb.
  uint64_t tick_cycle(const Channel& c, int64_t k) const {
    uint64_t interval = static_cast<uint64_t>(h_.timing().t_refi_pb);
    return c.start + ((static_cast<uint64_t>(k) + 1) * interval + 1) / 2 - 1;
  }

  void advance(int ch, uint64_t cycle) {
    Channel& c = channel_[ch];
    while (tick_cycle(c, c.next_tick) <= cycle) {
      ++c.bank[static_cast<unsigned>(c.next_tick % kBanks)].ticks;
      ++c.next_tick;
    }
  }

  Harness& h_;
  std::array<Channel, kChannels> channel_{};
  int reported_ = 0;
};

// Every bank of every channel at a debt of -limit, or one above it while a
// tick waits for its refresh.
bool pulled_in_to(const PullinCount& count, int limit) {
  for (int ch = 0; ch < kChannels; ++ch) {
    for (unsigned b = 0; b < kBanks; ++b) {
      int64_t debt = count.bank(ch, b).debt();
      if (debt != -limit && debt != -limit + 1) return false;
    }
  }
  return true;
}

// REF_CTRL alone, so that the write lands within a few cycles
void write_ref_ctrl(TopEnv& env) {
  Harness& h = env.h();
  for (const auto& [addr, value] : regmap::ctrl_writes(h.cfg())) {
    if (addr == LBN_REF_CTRL) env.write_reg(addr, value);
  }
  h.apply_model_settings();
}

}  // namespace

// An idle channel at the highest pull-in, then REF_CTRL.PULLIN_MAX lowered
// on the idle channels. Pull-in must stop until the debt of a bank has risen
// above the new limit and then hold it there, through idle time, traffic and
// idle time again. The limit is raised back at the end. The REFpb are
// counted against the specification's debt, and the device model checks
// every deadline.
LBN_TEST(refresh_pullin_lower) {
  TopEnv env(h);
  PullinCount count(h);
  h.add_observer(&count);
  env.bring_up();
  h.cfg().pd_en = 0;
  env.write_ctrl();

  const int high = h.cfg().ref_pullin_max;
  const int low = static_cast<int>(h.options().get("pullin", 2));
  const uint64_t round = 8 * static_cast<uint64_t>((h.timing().t_refi_pb + 1) / 2);
  count.limit = high;
  if (!h.cfg().ref_pb_en || !h.cfg().ref_en || low >= high || low < 0) {
    h.error("refresh_pullin_lower needs per-bank refresh and a new limit below " + std::to_string(high));
    throw TestFailure(h.failure());
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!count.started(ch)) h.error("ch" + std::to_string(ch) + ": MR_REF not seen");
  }

  h.wait_until([&] { return count.all_at(-high); }, static_cast<uint64_t>(high + 2) * round,
               "every bank to pull in " + std::to_string(high) + " refreshes");

  // the write lands between ticks, so that no refresh is on its way
  h.wait_until(
      [&] {
        if (!count.all_at(-high)) return false;
        for (int ch = 0; ch < kChannels; ++ch) {
          if (count.to_next_tick(ch, h.cycle()) < 100) return false;
        }
        return true;
      },
      4 * round, "a cycle between ticks");
  std::array<std::array<int64_t, kBanks>, kChannels> ticks_before{};
  std::array<std::array<int64_t, kBanks>, kChannels> refreshes_before{};
  for (int ch = 0; ch < kChannels; ++ch) {
    for (unsigned b = 0; b < kBanks; ++b) {
      ticks_before[ch][b] = count.bank(ch, b).ticks;
      refreshes_before[ch][b] = count.bank(ch, b).refreshes;
    }
  }
  uint64_t written = h.cycle();
  h.cfg().ref_pullin_max = low;
  write_ref_ctrl(env);
  count.limit = low;
  std::printf("refresh_pullin_lower: PULLIN_MAX %d to %d at cycle %llu, written in %llu cycles\n", high, low,
              static_cast<unsigned long long>(written), static_cast<unsigned long long>(h.cycle() - written));

  // Idle. A bank refreshes again only once its debt is above -low, so it
  // gets high - low refreshes fewer than its ticks.
  h.step(static_cast<uint64_t>(high - low + 2) * round);
  if (!pulled_in_to(count, low)) h.error("the debt did not settle at the new limit while idle");
  for (int ch = 0; ch < kChannels; ++ch) {
    for (unsigned b = 0; b < kBanks; ++b) {
      const PullinCount::Bank& bank = count.bank(ch, b);
      int64_t ticks = bank.ticks - ticks_before[ch][b];
      int64_t refreshes = bank.refreshes - refreshes_before[ch][b];
      int64_t expected = ticks - (high - low);
      if (refreshes != expected && refreshes != expected - 1) {
        h.error("ch" + std::to_string(ch) + " bank " + std::to_string(b) + ": " + std::to_string(refreshes) +
                " refreshes for " + std::to_string(ticks) + " ticks after the limit fell from " +
                std::to_string(high) + " to " + std::to_string(low));
      }
    }
  }
  if (h.failed()) throw TestFailure(h.failure());

  // traffic at the new limit, then idle again
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 400));
  unsigned rows = std::min(64u, env.data_rows());
  run_mixed_traffic(env, ops, rows, 55, h.options().seed * 613, "traffic at the lower limit");
  h.step(2 * round);
  if (!pulled_in_to(count, low)) h.error("the debt did not return to the new limit after traffic");

  // raised back, the idle channel pulls in to the old limit again
  count.limit = high;
  h.cfg().ref_pullin_max = high;
  write_ref_ctrl(env);
  h.step(static_cast<uint64_t>(high - low + 2) * round);
  if (!pulled_in_to(count, high)) h.error("the debt did not reach the raised limit");

  env.finish();
  int64_t beyond = 0;
  int worst = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    for (unsigned b = 0; b < kBanks; ++b) beyond += count.bank(ch, b).beyond_limit;
    worst = std::max(worst, h.device(ch).stats().max_refresh_debt);
  }
  std::printf("refresh_pullin_lower: REFpb beyond the limit %lld, highest device debt %d\n",
              static_cast<long long>(beyond), worst);
}
