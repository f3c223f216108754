#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

uint64_t byte_mask(int first, int count) {
  uint64_t mask = 0;
  for (int i = first; i < first + count && i < 64; ++i) mask |= 1ull << i;
  return mask;
}

void wait_device_writes(TopEnv& env, int ch, uint64_t target, const std::string& what) {
  Harness& h = env.h();
  h.wait_until([&] { return h.device(ch).stats().write_lines >= target && env.quiet(); }, 10000, what);
}

// Marks the cycle in which the fourth ACT of a tFAW window is seen.
class FawWatch : public Observer {
 public:
  FawWatch(int ch, int faw) : ch_(ch), faw_(faw) {}

  bool full = false;
  int64_t window_start = 0;
  uint64_t full_cycle = 0;

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (ch != ch_ || cmd.op != RowOp::ACT) return;
    int64_t now = 2 * static_cast<int64_t>(cycle) + slot;
    acts_.push_back(now);
    if (acts_.size() > 4) acts_.pop_front();
    if (acts_.size() == 4 && now - acts_.front() < faw_ && !full) {
      full = true;
      window_start = acts_.front();
      full_cycle = cycle;
    }
  }

 private:
  int ch_;
  int faw_;
  std::deque<int64_t> acts_;
};

// Counts refreshes issued inside a write drain while every bank of the
// channel has had a command in the last busy_window cycles.
class DrainRefreshWatch : public Observer {
 public:
  explicit DrainRefreshWatch(uint64_t busy_window) : busy_window_(busy_window) {}

  std::array<uint64_t, kChannels> hits{};
  std::array<uint64_t, kChannels> refreshes{};

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    Channel& c = channel_[ch];
    if (cmd.op == RowOp::ACT || cmd.op == RowOp::PRE) c.last_bank[cmd.bank] = cycle;
    if (cmd.op != RowOp::REFPB && cmd.op != RowOp::REFAB) return;
    ++refreshes[ch];
    bool draining = c.last_write && cycle - c.last_write <= 8;
    bool all_busy = true;
    for (unsigned b = 0; b < kBanks; ++b) {
      if (b == cmd.bank && cmd.op == RowOp::REFPB) continue;
      all_busy &= c.last_bank[b] && cycle - c.last_bank[b] <= busy_window_;
    }
    if (draining && all_busy) ++hits[ch];
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    Channel& c = channel_[ch];
    c.last_bank[event.cmd.bank] = cycle;
    if (event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA) c.last_write = cycle;
  }

 private:
  struct Channel {
    uint64_t last_write = 0;
    std::array<uint64_t, kBanks> last_bank{};
  };
  uint64_t busy_window_;
  std::array<Channel, kChannels> channel_{};
};

// Counts refreshes between self-refresh exit and the first ACT after it.
class ExitRefreshWatch : public Observer {
 public:
  std::array<uint64_t, kChannels> srx_cycle{};
  std::array<int, kChannels> refreshes{};
  std::array<bool, kChannels> open{};

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (cmd.op == RowOp::SRX) {
      srx_cycle[ch] = cycle;
      refreshes[ch] = 0;
      open[ch] = true;
    } else if (open[ch] && (cmd.op == RowOp::REFPB || cmd.op == RowOp::REFAB)) {
      refreshes[ch] += cmd.op == RowOp::REFAB ? kBanks : 1;
    } else if (cmd.op == RowOp::ACT) {
      open[ch] = false;
    }
  }
};

}  // namespace

// A masked write, a read of its line and a second write to the line, sent
// with gaps from none to longer than the write path, over a line whose old
// contents are either still queued or already in the device.
LBN_TEST(corner_masked_rw) {
  TopEnv env(h);
  env.bring_up();
  const int ch = 0;
  DeviceModel& device = h.device(ch);

  const std::vector<std::array<uint64_t, 2>> first_masks = {
      {0x00000000ffffffffull, 0},
      {0x0f0f0f0f0f0f0f0full, 0xf0f0f0f0f0f0f0f0ull},
      {0, 0},
      {0, ~0ull},
  };
  const std::vector<std::array<uint64_t, 2>> second_masks = {
      {~0ull, ~0ull},
      {0xffff0000ffff0000ull, 0x00000000000000ffull},
  };
  const int gaps[] = {0, 1, 2, 4, 7, 12, 20};
  unsigned rows = std::min(64u, env.data_rows());

  int variant = 0;
  for (int gap : gaps) {
    for (const auto& first : first_masks) {
      for (const auto& second : second_masks) {
        uint32_t line = make_line(1 + static_cast<unsigned>(variant / 32) % (rows - 1),
                                  static_cast<unsigned>(variant % kBanks), static_cast<unsigned>((variant / 8) % 4));
        uint64_t writes_before = device.stats().write_lines;
        env.push(ch, env.make_write(line));
        if (variant % 2) wait_device_writes(env, ch, writes_before + 1, "old contents to reach the device");
        env.push(ch, env.make_write(line, first[0], first[1], gap));
        env.push(ch, env.make_read(line, gap));
        env.push(ch, env.make_write(line, second[0], second[1]));
        env.push(ch, env.make_read(line));
        env.wait_quiet(20000, "masked write, read, write sequence");
        ++variant;
      }
    }
  }
  env.finish();

  const TxnStats& stats = env.model().stats(ch);
  std::printf("corner_masked_rw: %d sequences, %llu reads, %llu bytes checked, %llu unknown\n", variant,
              static_cast<unsigned long long>(stats.reads_done), static_cast<unsigned long long>(stats.bytes_checked),
              static_cast<unsigned long long>(stats.bytes_unknown));
  if (stats.reads_done != 2ull * variant) h.error("not every read of the sequences completed");
  if (stats.bytes_unknown || stats.bytes_checked != 256ull * variant) {
    h.error("some returned bytes could not be checked against known contents");
  }
}

// Double-bit and single-bit errors on the read phase of a read-modify-write,
// in a word that the write leaves partly old and in one that it covers.
LBN_TEST(corner_dbe_rmw) {
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("corner_dbe_rmw needs a build with ECC");
    return;
  }
  env.bring_up();
  const int ch = 0;
  DeviceModel& device = h.device(ch);
  PhyModel& phy = h.phy(ch);
  h.up(ch).allow_read_error = true;
  const uint32_t window = LBN_CHN(ch);
  env.write_reg(window + LBN_CHN_IRQ_ENABLE, LBN_CHN_IRQ_ECC_DBE_MASK | LBN_CHN_IRQ_ECC_SBE_MASK);

  struct Case {
    const char* name;
    unsigned word;
    std::vector<int> bits;
    bool poison;
  };
  const std::vector<Case> cases = {
      {"double-bit error in a word left partly old", 2, {3, 40}, true},
      {"double-bit error in a word the write covers", 0, {5, 17}, false},
      {"single-bit error in a word left partly old", 2, {9}, false},
      {"double-bit error across check and data bits", 5, {7, 64 + 3}, true},
  };

  // beat 0: words 0 and 1 whole, bytes 0 to 3 of word 2; beat 1 whole
  const uint64_t mask0 = byte_mask(0, 20);
  int index = 0;
  for (const Case& c : cases) {
    uint32_t line = make_line(2 + static_cast<unsigned>(index), static_cast<unsigned>(index % kBanks), 1);
    std::printf("corner_dbe_rmw: %s, line 0x%06x\n", c.name, line);

    uint64_t writes_before = device.stats().write_lines;
    UpOp old = env.make_write(line);
    env.push(ch, old);
    wait_device_writes(env, ch, writes_before + 1, "old contents to reach the device");
    uint32_t count_before = env.read_reg(window + LBN_CHN_ECC_COUNT);

    phy.flip_read_bits(static_cast<int>(c.word), c.bits);
    env.model().expect_dfi_error(ch, c.word, static_cast<unsigned>(c.bits.size()));
    UpOp write = env.make_write(line, mask0, ~0ull);
    writes_before = device.stats().write_lines;
    env.push(ch, write);
    wait_device_writes(env, ch, writes_before + 1, "read-modify-write to finish");
    if (phy.faults_pending()) h.error("the read-modify-write read no data from the device");

    // log and interrupt
    uint32_t count_after = env.read_reg(window + LBN_CHN_ECC_COUNT);
    unsigned sbe = ((count_after & LBN_CHN_ECC_COUNT_SBE_MASK) - (count_before & LBN_CHN_ECC_COUNT_SBE_MASK)) & 0xffff;
    unsigned dbe = (((count_after & LBN_CHN_ECC_COUNT_DBE_MASK) >> LBN_CHN_ECC_COUNT_DBE_SHIFT) -
                    ((count_before & LBN_CHN_ECC_COUNT_DBE_MASK) >> LBN_CHN_ECC_COUNT_DBE_SHIFT)) &
                   0xffff;
    bool double_bit = c.bits.size() >= 2;
    if (sbe != (double_bit ? 0u : 1u) || dbe != (double_bit ? 1u : 0u)) {
      h.error(std::string(c.name) + ": ECC count moved by " + std::to_string(sbe) + " single-bit and " +
              std::to_string(dbe) + " double-bit errors");
    }
    uint32_t last = env.read_reg(window + LBN_CHN_ECC_LAST);
    if (!(last & LBN_CHN_ECC_VALID_MASK) || ((last & LBN_CHN_ECC_ADDR_MASK) >> LBN_CHN_ECC_ADDR_SHIFT) != line ||
        !!(last & LBN_CHN_ECC_DBE_MASK) != double_bit) {
      char text[128];
      std::snprintf(text, sizeof text, "%s: ECC_LAST reads 0x%08x for line 0x%06x", c.name, last, line);
      h.error(text);
    }
    if (double_bit) {
      uint32_t status = env.read_reg(window + LBN_CHN_IRQ_STATUS);
      if (!(status & LBN_CHN_IRQ_ECC_DBE_MASK)) h.error(std::string(c.name) + ": ECC_DBE status bit not set");
      if (!h.io().irq()) h.error(std::string(c.name) + ": irq low with ECC_DBE enabled and set");
    }

    // device contents: merged words, and old words outside the error untouched
    LineData stored = device.read_line(line);
    for (int w = 0; w < kLineWords; ++w) {
      uint64_t want;
      if (w < 2 || w >= kBeatWords) {
        want = write.data[w];
      } else if (w == 2) {
        want = (write.data[w] & 0xffffffffull) | (old.data[w] & ~0xffffffffull);
      } else {
        want = old.data[w];
      }
      bool corrupted_word = static_cast<unsigned>(w) == c.word && c.poison;
      if (!corrupted_word && stored.word[w] != want) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: device word %d holds %016llx, expected %016llx", c.name, w,
                      static_cast<unsigned long long>(stored.word[w]), static_cast<unsigned long long>(want));
        h.error(text);
      }
    }

    // read back: the error flag on beat 0 exactly when a word was poisoned
    size_t done_before = env.model().reads_done(ch).size();
    env.push(ch, env.make_read(line));
    h.wait_until([&] { return env.model().reads_done(ch).size() > done_before; }, 5000, "read back");
    unsigned flags = env.model().reads_done(ch).back().error_mask;
    unsigned expected = c.poison ? (h.options().get("line_error_flag", 1) ? 3u : 1u) : 0u;
    if (flags != expected) {
      h.error(std::string(c.name) + ": read back with error flags 0x" + std::to_string(flags) + ", expected " +
              (c.poison ? "beat 0 only" : "none"));
    }
    env.wait_quiet(5000, "read back");
    ++index;
  }
  env.finish();
}

// A training request raised right after the fourth ACT of a tFAW window.
// tFAW is raised to +faw (40 tCK) through a timing-set apply first, because
// misses to eight banks do not come close enough to fill the default window.
LBN_TEST(corner_train_tfaw) {
  TopEnv env(h);
  env.bring_up();
  Timing wide = h.timing();
  wide.t_faw = static_cast<int>(h.options().get("faw", 40));
  if (wide.t_faw != h.timing().t_faw) env.apply_timing(wide);
  const int ch = 0;
  PhyModel& phy = h.phy(ch);
  FawWatch watch(ch, h.timing().t_faw);
  h.add_observer(&watch);
  unsigned rows = std::min(64u, env.data_rows());

  int inside = 0;
  const int rounds = static_cast<int>(h.options().get("rounds", 4));
  for (int round = 0; round < rounds; ++round) {
    env.wait_quiet(20000, "quiet channel");
    h.step(48);
    watch.full = false;
    for (unsigned b = 0; b < kBanks; ++b) {
      env.push(ch, env.make_read(make_line((5 + 2 * round + b) % rows, b, b % 4)));
    }
    h.wait_until([&] { return watch.full; }, 400, "four ACTs inside one tFAW window");
    int64_t request_slot = 2 * static_cast<int64_t>(watch.full_cycle + 1);
    if (request_slot < watch.window_start + h.timing().t_faw) ++inside;
    size_t results = phy.training_results().size();
    phy.request_training(64 + 96 * round);

    // requests that wait behind the window
    for (unsigned b = 0; b < kBanks; ++b) {
      uint32_t line = make_line((6 + 2 * round + b) % rows, b, (b + 1) % 4);
      env.push(ch, env.make_write(line, ~0ull, b % 2 ? ~0ull : 0x00ff00ff00ff00ffull));
      env.push(ch, env.make_read(line));
    }
    h.wait_until([&] { return phy.training_results().size() > results; }, 40000, "training window to end");
    const TrainingResult& result = phy.training_results().back();
    std::printf("corner_train_tfaw: round %d window %d, request at %llu, ACK at %llu (%llu cycles), released %llu\n",
                round, result.window, static_cast<unsigned long long>(result.request_cycle),
                static_cast<unsigned long long>(result.ack_cycle),
                static_cast<unsigned long long>(result.ack_cycle - result.request_cycle),
                static_cast<unsigned long long>(result.ack_drop_cycle));
    if (result.ack_cycle < result.request_cycle) h.error("training acknowledged before it was requested");
  }
  env.finish();
  std::printf("corner_train_tfaw: %d of %d requests raised inside a full tFAW window\n", inside, rounds);
  if (!inside) h.error("no training request could be raised inside a full tFAW window");
}

// Saturating writes over all banks at four times the refresh rate, so that
// refreshes fall due inside write drains with every bank busy.
LBN_TEST(corner_refresh_drain) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2500));
  env.bring_up();
  DrainRefreshWatch watch(96);
  h.add_observer(&watch);

  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    h.phy(ch).set_temp_rate(TEMP_4X);
    sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 977 + ch, ops, env.data_rows()));
    MixedSource* source = sources.back().get();
    source->read_percent = 15;
    source->partial_percent = 20;
    source->reuse_percent = 5;
    source->gap_max = 0;
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  h.wait_until(
      [&] {
        for (auto& source : sources) {
          if (!source->done()) return false;
        }
        return env.quiet();
      },
      static_cast<uint64_t>(h.options().get("limit", 120 * ops + 40000)), "write-heavy traffic to complete");
  env.finish();

  uint64_t total = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("corner_refresh_drain ch%d: %llu refreshes, %llu inside a drain with all banks busy, "
                "max refresh debt %d\n",
                ch, static_cast<unsigned long long>(watch.refreshes[ch]),
                static_cast<unsigned long long>(watch.hits[ch]), h.device(ch).stats().max_refresh_debt);
    total += watch.hits[ch];
  }
  if (!total) h.error("no refresh fell inside a write drain with all eight banks busy");
}

// Self-refresh requested under traffic at four times the refresh rate, held
// for many refresh intervals, and left with requests waiting at the port.
LBN_TEST(corner_sr_exit) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 500));
  uint64_t hold = static_cast<uint64_t>(h.options().get("hold", 3000));
  env.bring_up();
  ExitRefreshWatch watch;
  h.add_observer(&watch);

  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    h.phy(ch).set_temp_rate(TEMP_4X);
    sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 31 + ch, ops, env.data_rows()));
    MixedSource* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  h.step(static_cast<uint64_t>(h.options().get("busy", 3000)));
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;

  // enter with the traffic still draining
  h.io().set_pwr_req(PWR_SELF_REF);
  h.wait_until([&] { return h.io().pwr_state() == PWR_SELF_REF && h.io().pwr_ack(); }, 100000,
               "self-refresh entry");
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!h.device(ch).self_refresh()) h.error("ch" + std::to_string(ch) + ": device not in self-refresh");
  }
  h.step(hold);

  // leave, with requests offered from the first cycle
  h.io().set_pwr_req(PWR_ACTIVE);
  for (int ch = 0; ch < kChannels; ++ch) {
    for (int i = 0; i < 16; ++i) {
      uint32_t line = make_line(static_cast<unsigned>(i * 3 % std::min(64u, env.data_rows())),
                                static_cast<unsigned>(i % kBanks), static_cast<unsigned>(i % 4));
      env.push(ch, i % 3 == 1 ? env.make_write(line, ~0ull, 0xffff0000ffff0000ull) : env.make_read(line));
    }
  }
  h.wait_until([&] { return h.io().pwr_state() == PWR_ACTIVE; }, 20000, "self-refresh exit");
  env.finish();

  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("corner_sr_exit ch%d: %llu self-refresh entries, %d refreshes between SRX and the first ACT, "
                "max refresh debt %d\n",
                ch, static_cast<unsigned long long>(h.device(ch).stats().self_refresh), watch.refreshes[ch],
                h.device(ch).stats().max_refresh_debt);
    if (!h.device(ch).stats().self_refresh) h.error("ch" + std::to_string(ch) + ": no self-refresh entry seen");
    if (!watch.srx_cycle[ch]) h.error("ch" + std::to_string(ch) + ": no self-refresh exit seen");
  }
}
