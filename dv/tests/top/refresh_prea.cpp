#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// Refresh debt of every bank, counted from the DFI at one constant rate.
// Counting starts in the cycle MR_REF is on the DFI (n = 0), and tick k falls
// in the first counted cycle n with 2 (n + 1) >= (k + 1) x interval, due to
// bank k mod 8. A REFpb of the bank or a REFab pays one, except at a debt of
// -ref_pullin_max. A tick and a refresh in one cycle leave the debt as it
// was, so the tick is taken first. At the end of every cycle no bank may owe
// more than ref_postpone_max.
class RefreshDebt : public Observer {
 public:
  RefreshDebt(Harness& h, int interval) : h_(h), interval_(interval) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    Channel& c = channel_[ch];
    if (cmd.op == RowOp::MRW && (cmd.row >> 8) == MR_REF) {
      if (!c.started) {
        c.started = true;
        c.start = cycle;
      }
      return;
    }
    if (!c.started || (cmd.op != RowOp::REFPB && cmd.op != RowOp::REFAB)) return;
    tick_until(ch, cycle);
    for (unsigned b = 0; b < kBanks; ++b) {
      if (cmd.op == RowOp::REFPB && b != cmd.bank) continue;
      Bank& bank = c.bank[b];
      if (bank.ticks - bank.paid <= -h_.cfg().ref_pullin_max) continue;
      ++bank.paid;
    }
  }

  void on_cycle_end(uint64_t cycle) override {
    for (int ch = 0; ch < kChannels; ++ch) {
      Channel& c = channel_[ch];
      if (!c.started) continue;
      tick_until(ch, cycle);
      for (unsigned b = 0; b < kBanks; ++b) {
        Bank& bank = c.bank[b];
        int64_t debt = bank.ticks - bank.paid;
        bank.highest = std::max(bank.highest, debt);
        if (debt <= h_.cfg().ref_postpone_max || bank.reported) continue;
        bank.reported = true;
        h_.error("ch" + std::to_string(ch) + ": bank " + std::to_string(b) + " owes " + std::to_string(debt) +
                 " refreshes at the end of cycle " + std::to_string(cycle) + ", above the postpone limit of " +
                 std::to_string(h_.cfg().ref_postpone_max) + " (its last tick fell in cycle " +
                 std::to_string(bank.last_tick) + ")");
      }
    }
  }

  bool started(int ch) const { return channel_[ch].started; }
  uint64_t start(int ch) const { return channel_[ch].start; }
  int64_t highest(int ch) const {
    int64_t most = INT64_MIN;
    for (const Bank& bank : channel_[ch].bank) most = std::max(most, bank.highest);
    return most;
  }

 private:
  struct Bank {
    int64_t ticks = 0;
    int64_t paid = 0;
    int64_t highest = INT64_MIN;
    uint64_t last_tick = 0;
    bool reported = false;
  };
  struct Channel {
    bool started = false;
    uint64_t start = 0;
    int64_t next = 0;
    std::array<Bank, kBanks> bank{};
  };

  uint64_t tick_cycle(const Channel& c, int64_t k) const {
    uint64_t clocks = static_cast<uint64_t>(k + 1) * static_cast<uint64_t>(interval_);
    return c.start + (clocks + 1) / 2 - 1;
  }

  void tick_until(int ch, uint64_t cycle) {
    Channel& c = channel_[ch];
    while (tick_cycle(c, c.next) <= cycle) {
      Bank& bank = c.bank[static_cast<unsigned>(c.next % kBanks)];
      ++bank.ticks;
      bank.last_tick = tick_cycle(c, c.next);
      ++c.next;
    }
  }

  Harness& h_;
  int interval_;
  std::array<Channel, kChannels> channel_{};
};

// All-bank and per-bank refresh commands and the banks that traffic reached,
// counted while the traffic runs.
class RefreshCount : public Observer {
 public:
  struct Channel {
    uint64_t refab = 0;
    uint64_t prea = 0;
    uint64_t refpb = 0;
    int64_t last_refpb = -1;
    int64_t shortest_prea = -1;
    std::array<uint64_t, kBanks> read_lines{};
    std::array<uint64_t, kBanks> write_lines{};
  };

  bool running = false;

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (!running) return;
    Channel& c = channel_[ch];
    int64_t time = 2 * static_cast<int64_t>(cycle) + slot;
    if (cmd.op == RowOp::REFAB) ++c.refab;
    if (cmd.op == RowOp::REFPB) {
      ++c.refpb;
      c.last_refpb = time;
    }
    if (cmd.op == RowOp::PREA) {
      ++c.prea;
      if (c.last_refpb >= 0 && (c.shortest_prea < 0 || time - c.last_refpb < c.shortest_prea)) {
        c.shortest_prea = time - c.last_refpb;
      }
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)cycle;
    (void)slot;
    if (!running || (event.cmd.col & 3) != 0) return;
    bool write = event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA;
    ++(write ? channel_[ch].write_lines : channel_[ch].read_lines)[event.cmd.bank];
  }

  const Channel& channel(int ch) const { return channel_[ch]; }

 private:
  std::array<Channel, kChannels> channel_{};
};

}  // namespace

// Streaming reads and writes (30% writes) on every bank of every channel at
// TEMP_RATE_4X with a postpone limit of 1 and an early debt of 1, so that two
// banks at the limit often need a REFab while another bank is inside its
// tRFCpb, with PHY training windows laid over the traffic. The device model
// checks every command against the refreshes of each bank it acts on, the
// transaction model checks the data, and RefreshDebt holds every bank to the
// postpone limit, which a PREA held for tRFCpb delays together with its REFab.
//
// The limit on a training window, (ref_postpone_max - 2) x 8 x tREFIpb_eff,
// is below zero at a postpone limit of 1. The windows are kept below one round
// of ticks less the three cycles before the acknowledge (433 cycles at 4X).
// No bank owes a refresh at the quiet point, so a bank still takes at most
// one tick in a window and owes no more than 1 when it ends.
LBN_TEST(refresh_prea) {
  const Options& options = h.options();
  TopEnv env(h);
  const int interval = h.timing().t_refi_pb / 4;
  RefreshDebt debt(h, interval);
  RefreshCount count;
  h.add_observer(&debt);
  h.add_observer(&count);
  for (int ch = 0; ch < kChannels; ++ch) h.phy(ch).set_temp_rate(TEMP_4X);

  // The limits are written before MR_REF, so that they hold from the first tick.
  h.start_init();
  h.cfg().ref_postpone_max = static_cast<int>(options.get("postpone", 1));
  h.cfg().ref_early_debt = static_cast<int>(options.get("early_debt", 1));
  env.write_ctrl();
  uint64_t written = h.cycle();
  h.finish_init();
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!debt.started(ch)) {
      h.error("ch" + std::to_string(ch) + ": no MR_REF seen, so no refresh debt is counted");
    } else if (debt.start(ch) <= written) {
      h.error("ch" + std::to_string(ch) + ": MR_REF came before REF_CTRL was written");
    }
  }
  if (h.failed()) throw TestFailure(h.failure());

  const uint64_t ops = static_cast<uint64_t>(options.get("ops", 6000));
  const unsigned rows = std::min(64u, env.data_rows());
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<MixedSource>(env, options.seed * 104729 + static_cast<uint64_t>(ch), ops, rows));
    MixedSource* source = sources.back().get();
    source->read_percent = 70;
    source->gap_max = 0;
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  auto traffic_done = [&] {
    for (const auto& source : sources) {
      if (!source->done()) return false;
    }
    return true;
  };

  const uint64_t train_every = static_cast<uint64_t>(options.get("train_every", 500));
  const int train_window = static_cast<int>(options.get("train_window", 100));
  const uint64_t limit = static_cast<uint64_t>(options.get("limit", 100 * ops + 40000));
  const uint64_t start = h.cycle();
  uint64_t next_train = start + train_every;
  int train_channel = 0;
  count.running = true;
  while (!(traffic_done() && env.quiet())) {
    if (h.cycle() - start > limit) {
      h.error("traffic did not complete within " + std::to_string(limit) + " cycles");
      throw TestFailure(h.failure());
    }
    if (train_every && h.cycle() >= next_train) {
      if (!h.phy(train_channel).training_busy()) h.phy(train_channel).request_training(train_window);
      train_channel = (train_channel + 1) % kChannels;
      next_train += train_every;
    }
    h.step();
  }
  count.running = false;
  uint64_t cycles = h.cycle() - start;
  h.wait_until(
      [&] { return h.training_idle(); },
      20000, "training windows to close");
  env.finish();

  const uint64_t min_refab = static_cast<uint64_t>(options.get("min_refab", 3));
  for (int ch = 0; ch < kChannels; ++ch) {
    const RefreshCount::Channel& c = count.channel(ch);
    size_t windows = h.phy(ch).training_results().size();
    std::printf("refresh_prea: ch%d %llu REFab, %llu PREA, %llu REFpb, shortest REFpb to PREA %lld tCK, "
                "%zu training windows, highest debt %lld\n",
                ch, static_cast<unsigned long long>(c.refab), static_cast<unsigned long long>(c.prea),
                static_cast<unsigned long long>(c.refpb), static_cast<long long>(c.shortest_prea), windows,
                static_cast<long long>(debt.highest(ch)));
    std::string who = "ch" + std::to_string(ch) + ": ";
    if (c.refab < min_refab) {
      h.error(who + std::to_string(c.refab) + " REFab under traffic, at least " + std::to_string(min_refab) +
              " needed");
    }
    if (train_every && windows == 0) h.error(who + "no training window was acknowledged");
    for (unsigned b = 0; b < kBanks; ++b) {
      if (!c.read_lines[b] || !c.write_lines[b]) {
        h.error(who + "bank " + std::to_string(b) + " saw " + std::to_string(c.read_lines[b]) + " read and " +
                std::to_string(c.write_lines[b]) + " write lines, both are needed");
      }
    }
  }
  std::printf("refresh_prea: %llu cycles of traffic at TEMP_RATE_4X, postpone limit %d, early debt %d\n",
              static_cast<unsigned long long>(cycles), h.cfg().ref_postpone_max, h.cfg().ref_early_debt);
}
