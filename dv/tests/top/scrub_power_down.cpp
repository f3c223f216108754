#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// DFI commands of every channel, with times in DRAM clocks (2 x cycle + slot)
class PatrolWatch : public Observer {
 public:
  struct Read {
    int64_t time = 0;
    uint32_t line = 0;
    int64_t act = -1;
  };
  struct Channel {
    std::vector<Read> reads;
    std::vector<int64_t> pde;
    std::vector<int64_t> pdx;
    std::array<int64_t, kBanks> act{};
    uint64_t writes = 0;
    std::vector<std::string> other;
  };

  bool running = false;

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (!running) return;
    Channel& c = channel_[ch];
    int64_t time = 2 * static_cast<int64_t>(cycle) + slot;
    switch (cmd.op) {
      case RowOp::PDE: c.pde.push_back(time); break;
      case RowOp::PDX: c.pdx.push_back(time); break;
      case RowOp::ACT: c.act[cmd.bank] = time; break;
      case RowOp::PRE: break;
      default: c.other.push_back(row_cmd_text(cmd) + " in cycle " + std::to_string(cycle)); break;
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    if (!running || (event.cmd.col & 3) != 0) return;
    Channel& c = channel_[ch];
    if (event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA) {
      ++c.writes;
      return;
    }
    Read read;
    read.time = 2 * static_cast<int64_t>(cycle) + slot;
    read.line = event.line;
    read.act = c.act[event.cmd.bank];
    c.reads.push_back(read);
  }

  const Channel& channel(int ch) const { return channel_[ch]; }

 private:
  std::array<Channel, kChannels> channel_{};
};

// last value in v below limit, or -1
int64_t last_before(const std::vector<int64_t>& v, int64_t limit) {
  auto it = std::lower_bound(v.begin(), v.end(), limit);
  return it == v.begin() ? -1 : *(it - 1);
}

// first value in v at or after from, or -1
int64_t first_from(const std::vector<int64_t>& v, int64_t from) {
  auto it = std::lower_bound(v.begin(), v.end(), from);
  return it == v.end() ? -1 : *it;
}

}  // namespace

// The patrol scrubber on channels with no upstream traffic after
// initialization, with power-down on idle (+pd_en=0 for the control run).
// SR_EN stays at its reset value of 0. Self-refresh holds scrub reads by
// design and no scrub read ends it, so a run longer than SR_IDLE would stop
// the patrol there for another reason. REF_EN is 0, the setting kept for
// tests, because an idle channel pulls refreshes in at every wake, and a
// refresh keeps the channel up for tRFCpb and can hold the patrol read's
// bank, so the wakes would no longer follow the scrub interval alone.
//
// Expected figures, with I = INTERVAL and times in controller cycles:
// - The scrubber counts I cycles, in power-down as in normal operation, from
//   the cycle after SCRUB_EN is written or after its previous request was
//   taken, and holds the request until the channel takes it. A sleeping
//   channel first presents PDX and then admits the read, and the bank engine
//   takes it into its empty bank queue. None of these handshakes is given to
//   the cycle, so the wait from request to take is allowed kWake = 16 cycles,
//   which covers tXP (4 cycles) and four registered steps of up to 3 cycles
//   each.
// - The patrol RD follows its take by tXP, ACT and tRCD, about 12 cycles, the
//   same for every read but for the slot. Two RDs are therefore I - kSpread
//   to I + kWake + kSpread apart, with kSpread = 4 for the slot and the
//   comparison a cycle ahead, and the first comes I to I + kWake + 16 cycles
//   after the write.
// - In T cycles after the write, floor((T - kWake - 16) / (I + kWake +
//   kSpread)) to floor(T / (I - kSpread)) reads fall: 10 to 11 for I = 300
//   and T = 3,500.
// - Every read finds the channel asleep, so it follows a PDX by at least tXP
//   at its ACT. Idle cycles are counted in power-down too and restarted only
//   by upstream activity, so the channel enters power-down again once the
//   patrol row is closed, by the idle-close timer at the latest. The test
//   allows PAGE_IDLE_CLOSE + PD_IDLE + tRTP + tRP + 16 cycles from the RD to
//   the PDE (tRTP and tRP taken as cycles), which also covers a design that
//   counts PD_IDLE again from the wake.
// - The patrol address starts at 0 after reset and rises by one a read, and
//   SCRUB_ADDR reads the next one.
LBN_TEST(scrub_power_down) {
  const Options& options = h.options();
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("scrub_power_down needs a build with ECC");
    return;
  }
  PatrolWatch watch;
  h.add_observer(&watch);
  h.bring_up();

  CtrlCfg& cfg = h.cfg();
  cfg.ref_en = static_cast<int>(options.get("ref_en", 0));
  cfg.pd_en = static_cast<int>(options.get("pd_en", 1));
  cfg.pd_idle = static_cast<int>(options.get("pd_idle", 32));
  cfg.sr_en = 0;
  cfg.scrub_en = 0;
  cfg.scrub_interval = static_cast<int>(options.get("interval", 300));
  env.write_ctrl();
  if (!cfg.ref_en) {
    for (int ch = 0; ch < kChannels; ++ch) h.device(ch).set_refresh_check(false);
  }
  h.step(static_cast<uint64_t>(options.get("settle", 600)));

  // SCRUB_CTRL alone, so that the cycle of the write is known
  cfg.scrub_en = 1;
  const uint32_t scrub_ctrl = (1u << LBN_SCRUB_CTRL_SCRUB_EN_SHIFT) |
                              (static_cast<uint32_t>(cfg.scrub_interval) << LBN_SCRUB_CTRL_INTERVAL_SHIFT);
  // The first patrol read wakes a channel that went to sleep before the watch started.
  std::array<bool, kChannels> asleep_at_start{};
  for (int ch = 0; ch < kChannels; ++ch) asleep_at_start[ch] = h.device(ch).power_down();
  watch.running = true;
  const int64_t before = static_cast<int64_t>(h.cycle());
  env.write_reg(LBN_SCRUB_CTRL, scrub_ctrl);
  h.apply_model_settings();
  const int64_t enabled = static_cast<int64_t>(h.cycle());
  const int64_t cycles = options.get("cycles", 3500);

  const int64_t interval = cfg.scrub_interval;
  const int64_t kWake = 16;
  const int64_t kSpread = 4;
  const int64_t first_max = interval + kWake + 16;
  const int64_t gap_min = interval - kSpread;
  const int64_t gap_max = interval + kWake + kSpread;
  const int64_t count_min = (cycles - kWake - 16) / gap_max;
  const int64_t count_max = cycles / gap_min;
  const Timing& t = h.timing();
  const int64_t pde_max = cfg.page_idle_close + cfg.pd_idle + t.t_rtp + t.t_rp + 16;
  const int64_t end = 2 * (enabled + cycles);

  // past the window by the PDE bound, so that the last read's PDE is seen
  h.step(static_cast<uint64_t>(cycles + pde_max + 8));

  for (int ch = 0; ch < kChannels; ++ch) {
    const PatrolWatch::Channel& c = watch.channel(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    const std::vector<PatrolWatch::Read>& reads = c.reads;
    int64_t count = std::count_if(reads.begin(), reads.end(), [&](const PatrolWatch::Read& r) { return r.time < end; });
    if (count < count_min || count > count_max) {
      h.error(who + std::to_string(count) + " patrol reads in " + std::to_string(cycles) +
              " cycles after SCRUB_EN was set, " + std::to_string(count_min) + " to " + std::to_string(count_max) +
              " expected");
    }
    if (c.writes) h.error(who + std::to_string(c.writes) + " write lines with no upstream traffic and no error");
    for (const auto& text : c.other) h.error(who + "unexpected " + text);

    int64_t shortest = INT64_MAX;
    int64_t longest = 0;
    int64_t latest_pde = 0;
    int64_t closest_pdx = INT64_MAX;
    for (size_t i = 0; i < static_cast<size_t>(count); ++i) {
      const PatrolWatch::Read& read = reads[i];
      std::string at = who + "patrol read " + std::to_string(i) + " (RD in cycle " + std::to_string(read.time / 2) +
                       ")";
      if (read.line != static_cast<uint32_t>(i)) {
        char text[64];
        std::snprintf(text, sizeof text, " of line 0x%06x, expected 0x%06x", read.line, static_cast<unsigned>(i));
        h.error(at + text);
      }
      int64_t previous = i ? reads[i - 1].time : 2 * before;
      int64_t gap = (read.time - previous) / 2;
      if (i == 0 && (read.time / 2 < before + interval || read.time / 2 > enabled + first_max)) {
        h.error(at + " came " + std::to_string(read.time / 2 - enabled) + " cycles after SCRUB_EN was set, " +
                std::to_string(interval) + " to " + std::to_string(first_max) + " expected");
      }
      if (i > 0) {
        shortest = std::min(shortest, gap);
        longest = std::max(longest, gap);
        if (gap < gap_min || gap > gap_max) {
          h.error(at + " came " + std::to_string(gap) + " cycles after the one before, " + std::to_string(gap_min) +
                  " to " + std::to_string(gap_max) + " expected");
        }
      }
      if (!cfg.pd_en) continue;

      // asleep when the request came, woken by it
      int64_t pdx = last_before(c.pdx, read.act);
      int64_t pde = last_before(c.pde, read.act);
      bool asleep = pde >= 0 ? pde <= pdx : i == 0 && asleep_at_start[ch];
      if (pdx < 0 || pdx < previous || !asleep) {
        h.error(at + " did not wake the channel from power-down");
      } else if (read.act - pdx < t.t_xp) {
        h.error(at + " has its ACT " + std::to_string(read.act - pdx) + " tCK after PDX, tXP is " +
                std::to_string(t.t_xp));
      } else {
        closest_pdx = std::min(closest_pdx, read.act - pdx);
      }

      // asleep again
      int64_t next = first_from(c.pde, read.time);
      int64_t after = next < 0 ? -1 : (next - read.time) / 2;
      if (next < 0 || (i + 1 < reads.size() && next > reads[i + 1].act) || after > pde_max) {
        h.error(at + " was not followed by PDE within " + std::to_string(pde_max) + " cycles" +
                (next < 0 ? std::string() : " (it came after " + std::to_string(after) + ")"));
      } else {
        latest_pde = std::max(latest_pde, after);
      }
    }
    if (!cfg.pd_en && (!c.pde.empty() || !c.pdx.empty())) {
      h.error(who + std::to_string(c.pde.size()) + " PDE and " + std::to_string(c.pdx.size()) +
              " PDX with power-down off");
    }
    std::printf("scrub_power_down: ch%d %lld patrol reads, %lld to %lld cycles apart, %zu PDE, %zu PDX, "
                "ACT at least %lld tCK after PDX, PDE at most %lld cycles after the RD\n",
                ch, static_cast<long long>(count), static_cast<long long>(count > 1 ? shortest : 0),
                static_cast<long long>(longest), c.pde.size(), c.pdx.size(),
                static_cast<long long>(closest_pdx == INT64_MAX ? -1 : closest_pdx),
                static_cast<long long>(latest_pde));
  }

  // the next patrol address, read right after a patrol read of the channel
  for (int ch = 0; ch < kChannels && !h.failed(); ++ch) {
    size_t seen = watch.channel(ch).reads.size();
    h.wait_until([&] { return watch.channel(ch).reads.size() > seen; }, static_cast<uint64_t>(gap_max + 32),
                 "a patrol read of ch" + std::to_string(ch));
    seen = watch.channel(ch).reads.size();
    uint32_t next = env.read_reg(LBN_CHN(ch) + LBN_CHN_SCRUB_ADDR);
    if (watch.channel(ch).reads.size() != seen) continue;
    if (next != static_cast<uint32_t>(seen)) {
      h.error("ch" + std::to_string(ch) + ": SCRUB_ADDR reads " + std::to_string(next) + " after " +
              std::to_string(seen) + " patrol reads from line 0");
    }
  }
  watch.running = false;
  cfg.scrub_en = 0;
  env.write_ctrl();
  env.finish();
}
