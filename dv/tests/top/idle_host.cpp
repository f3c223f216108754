#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <unordered_set>
#include <utility>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

constexpr int64_t kNone = -1;

// Host activity, open banks, column lines and power commands of every channel.
// Host activity is every request handshake, every read beat returned upstream
// and every DFI write beat of a line that a host write has touched.
class IdleWatch : public Observer {
 public:
  struct Act {
    int64_t cycle = kNone;
    unsigned bank = 0;
    unsigned row = 0;
  };
  struct Channel {
    int64_t init_end = kNone;
    std::vector<int64_t> activity;
    // changes of the open-bank mask, as (2 x cycle + slot, mask after)
    std::vector<std::pair<int64_t, unsigned>> banks;
    std::array<std::vector<int64_t>, kBanks> closes;
    unsigned open = 0;
    std::vector<int64_t> sre;
    std::vector<int64_t> srx;
    uint64_t pde = 0;
    std::vector<std::pair<int64_t, uint32_t>> reads;
    std::vector<std::pair<int64_t, uint32_t>> writes;
    std::unordered_set<uint32_t> host_lines;
    Act last_act;
    uint64_t acts = 0;
  };

  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    if (!busy) channel_[ch].init_end = static_cast<int64_t>(cycle);
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    note(ch, cycle);
    if (req.write) channel_[ch].host_lines.insert(req.addr);
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat&) override { note(ch, cycle); }

  void on_dfi_wrdata(int ch, uint64_t cycle, uint32_t line, unsigned, const Beat&, uint64_t, uint64_t) override {
    if (channel_[ch].host_lines.count(line)) note(ch, cycle);
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    Channel& c = channel_[ch];
    int64_t now = static_cast<int64_t>(cycle);
    switch (cmd.op) {
      case RowOp::ACT:
        ++c.acts;
        c.last_act = Act{now, cmd.bank, cmd.row};
        set_open(c, now, slot, c.open | (1u << cmd.bank));
        break;
      case RowOp::PRE:
        close(c, now, slot, cmd.bank);
        break;
      case RowOp::PREA:
        for (unsigned bank = 0; bank < kBanks; ++bank) {
          if ((c.open >> bank) & 1) close(c, now, slot, bank);
        }
        break;
      case RowOp::SRE: c.sre.push_back(now); break;
      case RowOp::SRX: c.srx.push_back(now); break;
      case RowOp::PDE: ++c.pde; break;
      default: break;
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    Channel& c = channel_[ch];
    int64_t now = static_cast<int64_t>(cycle);
    ColOp op = event.cmd.op;
    if ((event.cmd.col & 3) == 0) {
      bool read = op == ColOp::RD || op == ColOp::RDA;
      (read ? c.reads : c.writes).emplace_back(now, event.line);
    }
    if (op == ColOp::RDA || op == ColOp::WRA) close(c, now, slot, event.cmd.bank);
  }

  const Channel& channel(int ch) const { return channel_[ch]; }

  // last host activity at or before cycle, or kNone
  int64_t last_activity(int ch, int64_t cycle) const {
    const std::vector<int64_t>& a = channel_[ch].activity;
    auto it = std::upper_bound(a.begin(), a.end(), cycle);
    return it == a.begin() ? kNone : *(it - 1);
  }

  int64_t last_activity(int ch) const {
    const std::vector<int64_t>& a = channel_[ch].activity;
    return a.empty() ? kNone : a.back();
  }

  // first cycle from `from` on at the end of which no bank is open, by the DFI
  // commands, or kNone while a bank is still open
  int64_t all_closed(int ch, int64_t from) const {
    const auto& changes = channel_[ch].banks;
    auto it = std::upper_bound(changes.begin(), changes.end(), 2 * from + 1,
                               [](int64_t time, const std::pair<int64_t, unsigned>& e) { return time < e.first; });
    if (it == changes.begin() || (it - 1)->second == 0) return from;
    for (; it != changes.end(); ++it) {
      if (it->second == 0) return it->first / 2;
    }
    return kNone;
  }

  // first close of bank at or after cycle, or kNone
  int64_t bank_close(int ch, unsigned bank, int64_t cycle) const {
    const std::vector<int64_t>& v = channel_[ch].closes[bank];
    auto it = std::lower_bound(v.begin(), v.end(), cycle);
    return it == v.end() ? kNone : *it;
  }

  // first SRE at or after cycle, or kNone
  int64_t first_sre(int ch, int64_t cycle) const {
    const std::vector<int64_t>& v = channel_[ch].sre;
    auto it = std::lower_bound(v.begin(), v.end(), cycle);
    return it == v.end() ? kNone : *it;
  }

 private:
  void note(int ch, uint64_t cycle) {
    std::vector<int64_t>& a = channel_[ch].activity;
    int64_t now = static_cast<int64_t>(cycle);
    if (a.empty() || a.back() != now) a.push_back(now);
  }

  static void set_open(Channel& c, int64_t cycle, int slot, unsigned open) {
    if (open == c.open) return;
    c.open = open;
    c.banks.emplace_back(2 * cycle + slot, open);
  }

  static void close(Channel& c, int64_t cycle, int slot, unsigned bank) {
    if (!((c.open >> bank) & 1)) return;
    c.closes[bank].push_back(cycle);
    set_open(c, cycle, slot, c.open & ~(1u << bank));
  }

  std::array<Channel, kChannels> channel_{};
};

int64_t half(int tck) { return (tck + 1) / 2; }

// Time from the take of a patrol read to its bank closed, in cycles. Its bank
// may be in a per-bank refresh, then the line needs tXP after a wake, ACT to
// RD, the read return and tRTP, and the row is closed by the idle-close timer.
// 16 cycles cover the registered handshakes of admission, decode and close.
int64_t patrol_line_time(const Timing& t, const CtrlCfg& cfg) {
  return half(t.t_rfc_pb) + half(t.t_xp + t.t_rcd_rd + t.t_rl + t.t_rtp) + cfg.page_idle_close + 16;
}

// Time added by the correction of a patrol line. The idle-close timer may have
// closed the row before the read-modify-write arrives, so it can need tRP and
// tRCD again before its read, then the write data, tWR and the idle close.
int64_t correction_time(const Timing& t, const CtrlCfg& cfg) {
  return half(t.t_rp + t.t_rcd_rd + t.t_rl + t.t_wl + t.t_wr) + cfg.page_idle_close + 16;
}

// Latest SRE beyond SR_IDLE, in cycles, given the patrol work that can hold
// the channel before the count starts and before the entry. After that the
// entry leaves power-down (tXP), and SRE can wait for tRFCpb after a pulled-in
// refresh. 16 cycles cover the idle register and the quiesce steps.
int64_t entry_bound(const Timing& t, int64_t patrol) { return patrol + half(t.t_rfc_pb) + half(t.t_xp) + 16; }

void set_idle_settings(Harness& h, int64_t sr_idle, int64_t interval) {
  CtrlCfg& cfg = h.cfg();
  const Options& options = h.options();
  cfg.ref_en = 1;
  cfg.pd_en = static_cast<int>(options.get("pd_en", 1));
  cfg.sr_en = 1;
  cfg.sr_idle = static_cast<int>(sr_idle);
  cfg.scrub_en = 1;
  cfg.scrub_interval = static_cast<int>(interval);
}

bool channel_done(Harness& h, TopEnv& env, int ch) {
  return h.up(ch).idle() && env.model().quiet(ch) && env.model().read_credits(ch) == kReadCredits &&
         env.model().write_credits(ch) == kWriteCredits;
}

// Every SRE against the last host activity before it. The count restarts
// until the channel is first empty, so the floor is the first cycle after that
// activity with every bank closed, or the end of initialization.
int64_t check_sre_floor(Harness& h, const IdleWatch& watch, int ch, int64_t sr_idle) {
  const IdleWatch::Channel& c = watch.channel(ch);
  std::string who = "ch" + std::to_string(ch) + ": ";
  int64_t closest = INT64_MAX;
  for (int64_t sre : c.sre) {
    int64_t activity = watch.last_activity(ch, sre);
    int64_t floor = activity == kNone ? c.init_end : watch.all_closed(ch, activity);
    if (floor == kNone || floor > sre) {
      h.error(who + "SRE in cycle " + std::to_string(sre) + " with a bank open");
      continue;
    }
    closest = std::min(closest, sre - floor);
    if (sre - floor < sr_idle) {
      h.error(who + "SRE in cycle " + std::to_string(sre) + ", " + std::to_string(sre - floor) +
              " cycles after the channel was first empty in cycle " + std::to_string(floor) +
              (activity == kNone ? " (end of initialization)"
                                 : " (last host activity in cycle " + std::to_string(activity) + ")") +
              ", SR_IDLE is " + std::to_string(sr_idle));
    }
  }
  return closest;
}

void check_stray_writes(Harness& h, const IdleWatch& watch, int ch, int64_t from) {
  const IdleWatch::Channel& c = watch.channel(ch);
  for (const auto& [cycle, line] : c.writes) {
    if (cycle < from || c.host_lines.count(line)) continue;
    char text[128];
    std::snprintf(text, sizeof text, "ch%d: write of line 0x%06x in cycle %lld, which no host write touched", ch,
                  line, static_cast<long long>(cycle));
    h.error(text);
    return;
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%06x", value);
  return text;
}

}  // namespace

// Bursts of host traffic with idle gaps on every channel, the patrol scrubber
// running through the gaps. A gap is either shorter than SR_IDLE or longer
// than SR_IDLE plus the entry bound, never in between, so that no request
// meets an entry in progress.
LBN_TEST(idle_host_restart) {
  const Options& options = h.options();
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("idle_host_restart needs a build with ECC");
    return;
  }
  IdleWatch watch;
  h.add_observer(&watch);
  env.bring_up();
  const int64_t sr_idle = options.get("sr_idle", 2000);
  set_idle_settings(h, sr_idle, options.get("interval", 300));
  env.write_ctrl();

  const Timing& t = h.timing();
  const CtrlCfg& cfg = h.cfg();
  // A patrol line in the channel at the last activity is waited for before
  // the count starts, and one more can be in it when the count ends, because
  // the interval is longer than a line.
  const int64_t bound = entry_bound(t, 2 * patrol_line_time(t, cfg));
  const int gaps = static_cast<int>(options.get("gaps", 10));
  const unsigned rows = env.data_rows();
  std::printf("idle_host_restart: SR_IDLE %lld, scrub interval %d, PD_EN %d, entry bound %lld cycles\n",
              static_cast<long long>(sr_idle), cfg.scrub_interval, cfg.pd_en, static_cast<long long>(bound));

  struct Gap {
    int64_t push = 0;
    bool long_gap = false;
    bool asleep = false;
  };
  struct Schedule {
    std::mt19937_64 rng;
    std::unique_ptr<MixedSource> source;
    std::vector<bool> kinds;
    std::vector<Gap> gaps;
    bool in_gap = false;
    int64_t next = 0;
    uint64_t bursts = 0;
  };
  std::array<Schedule, kChannels> schedule;

  auto start_burst = [&](int ch) {
    Schedule& s = schedule[ch];
    uint64_t count = 1 + s.rng() % 16;
    s.source = std::make_unique<MixedSource>(env, s.rng(), count, rows);
    s.source->read_percent = 50;
    s.source->partial_percent = 35;
    s.source->gap_max = 6;
    MixedSource* source = s.source.get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
    ++s.bursts;
  };

  // as many long gaps as short ones, in random order
  for (int ch = 0; ch < kChannels; ++ch) {
    Schedule& s = schedule[ch];
    s.rng.seed(options.seed * 7393 + 101 * static_cast<uint64_t>(ch) + 1);
    for (int i = 0; i < gaps; ++i) s.kinds.push_back(i % 2 == 0);
    std::shuffle(s.kinds.begin(), s.kinds.end(), s.rng);
    start_burst(ch);
  }

  const uint64_t limit = h.cycle() + static_cast<uint64_t>(gaps) * static_cast<uint64_t>(sr_idle + bound + 3000) +
                         20000;
  for (;;) {
    bool finished = true;
    for (int ch = 0; ch < kChannels; ++ch) {
      Schedule& s = schedule[ch];
      int64_t now = static_cast<int64_t>(h.cycle());
      if (!s.in_gap) {
        if (!s.source->done() || !channel_done(h, env, ch)) {
          finished = false;
          continue;
        }
        h.up(ch).generator = nullptr;
        size_t index = s.gaps.size();
        if (index == s.kinds.size()) continue;
        finished = false;
        bool long_gap = s.kinds[index];
        int64_t length = long_gap ? sr_idle + bound + 64 + static_cast<int64_t>(s.rng() % 800)
                         : s.rng() % 3 == 0 ? sr_idle - 16 - static_cast<int64_t>(s.rng() % 48)
                                            : 32 + static_cast<int64_t>(s.rng() % static_cast<uint64_t>(sr_idle - 96));
        int64_t activity = watch.last_activity(ch);
        s.next = (activity == kNone ? now : activity) + length;
        s.in_gap = true;
        Gap gap;
        gap.long_gap = long_gap;
        s.gaps.push_back(gap);
      } else {
        finished = false;
        if (now < s.next) continue;
        Gap& gap = s.gaps.back();
        gap.push = now;
        gap.asleep = h.device(ch).self_refresh();
        s.in_gap = false;
        start_burst(ch);
      }
    }
    if (finished) break;
    if (h.cycle() > limit) {
      h.error("time-out: the bursts and gaps did not complete");
      break;
    }
    h.step();
  }
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;
  env.finish();

  for (int ch = 0; ch < kChannels; ++ch) {
    const IdleWatch::Channel& c = watch.channel(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    int64_t closest = check_sre_floor(h, watch, ch, sr_idle);
    check_stray_writes(h, watch, ch, c.init_end);

    int64_t latest = 0;
    int longs = 0;
    size_t patrols = 0;
    for (const Gap& gap : schedule[ch].gaps) {
      int64_t activity = watch.last_activity(ch, gap.push - 1);
      std::string at = who + "gap after host activity in cycle " + std::to_string(activity);
      if (!gap.long_gap) {
        auto taken = std::lower_bound(c.activity.begin(), c.activity.end(), gap.push);
        if (taken != c.activity.end() && *taken - activity >= sr_idle) {
          h.error(at + ": the next request came " + std::to_string(*taken - activity) +
                  " cycles later in a gap meant to be shorter than SR_IDLE");
        }
        continue;
      }
      ++longs;
      int64_t sre = watch.first_sre(ch, activity + 1);
      auto first_read = std::upper_bound(c.reads.begin(), c.reads.end(), std::make_pair(activity, ~0u));
      auto last_read = std::lower_bound(c.reads.begin(), c.reads.end(),
                                        std::make_pair(sre == kNone ? gap.push : sre, 0u));
      size_t count = last_read > first_read ? static_cast<size_t>(last_read - first_read) : 0;
      patrols += count;
      if (!count) h.error(at + ": no patrol read in the gap");
      if (sre == kNone || sre >= gap.push) {
        h.error(at + ": no SRE in the " + std::to_string(gap.push - activity) + " cycles to the next burst, SR_IDLE " +
                std::to_string(sr_idle) + " plus " + std::to_string(bound) + " expected");
        continue;
      }
      latest = std::max(latest, sre - activity - sr_idle);
      if (sre - activity > sr_idle + bound) {
        h.error(at + ": SRE " + std::to_string(sre - activity) + " cycles later, SR_IDLE " + std::to_string(sr_idle) +
                " plus at most " + std::to_string(bound) + " expected");
      }
      auto exit = std::lower_bound(c.srx.begin(), c.srx.end(), sre);
      if ((exit != c.srx.end() && *exit < gap.push) || !gap.asleep) {
        h.error(at + ": not in self-refresh when the next burst started in cycle " + std::to_string(gap.push));
      }
    }
    std::printf("idle_host_restart: ch%d %llu bursts, %d long gaps with %zu patrol reads in them, %zu SRE, %zu SRX, "
                "%llu PDE",
                ch, static_cast<unsigned long long>(schedule[ch].bursts), longs, patrols, c.sre.size(), c.srx.size(),
                static_cast<unsigned long long>(c.pde));
    if (closest != INT64_MAX) {
      std::printf(", SRE at least %lld cycles after the channel was first empty, at most SR_IDLE + %lld after the "
                  "last host activity",
                  static_cast<long long>(closest), static_cast<long long>(latest));
    }
    std::printf("\n");
  }
}

// Single-bit errors planted in most of the lines that the patrol visits first,
// and no host traffic after initialization. The settings are written during
// the power-up waits, so the idle count runs from the end of initialization.
LBN_TEST(idle_scrub_correction) {
  const Options& options = h.options();
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("idle_scrub_correction needs a build with ECC");
    return;
  }
  IdleWatch watch;
  h.add_observer(&watch);
  const int64_t sr_idle = options.get("sr_idle", 3000);
  const int64_t interval = options.get("interval", 300);
  h.start_init();
  set_idle_settings(h, sr_idle, interval);
  env.write_ctrl();
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!h.up(ch).init_busy()) h.error("ch" + std::to_string(ch) + ": initialization ended before the settings");
  }
  h.finish_init();

  const Timing& t = h.timing();
  const CtrlCfg& cfg = h.cfg();
  // The channel is empty at the end of initialization, so only the line and
  // correction in the channel when the count ends hold the entry.
  const int64_t bound = entry_bound(t, patrol_line_time(t, cfg) + correction_time(t, cfg));
  const int64_t settle = 200;
  const uint32_t planted_lines = static_cast<uint32_t>((sr_idle + bound) / interval + 8);
  auto planted = [](uint32_t line_addr) { return (line_addr & 3) != 3; };

  // errors behind the controller, ahead of the first patrol read
  std::mt19937_64 rng(options.seed * 2861 + 5);
  int64_t init_end = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const IdleWatch::Channel& c = watch.channel(ch);
    init_end = std::max(init_end, c.init_end);
    if (!c.reads.empty()) {
      h.error("ch" + std::to_string(ch) + ": a patrol read in cycle " + std::to_string(c.reads.front().first) +
              " came before the errors were planted");
    }
    for (uint32_t addr = 0; addr < planted_lines; ++addr) {
      if (!planted(addr)) continue;
      unsigned word = rng() % kLineWords;
      int bit = static_cast<int>(rng() % 64);
      plant_error(h.device(ch), addr, word, {bit});
    }
  }
  unsigned errors = 0;
  for (uint32_t addr = 0; addr < planted_lines; ++addr) errors += planted(addr);
  std::printf("idle_scrub_correction: SR_IDLE %lld, scrub interval %lld, PD_EN %d, entry bound %lld cycles, "
              "errors in %u of lines 0 to %u\n",
              static_cast<long long>(sr_idle), static_cast<long long>(interval), cfg.pd_en,
              static_cast<long long>(bound), errors, planted_lines - 1);

  uint64_t deadline = static_cast<uint64_t>(init_end + sr_idle + bound + 64);
  while (h.cycle() < deadline) {
    bool asleep = true;
    for (int ch = 0; ch < kChannels; ++ch) asleep = asleep && !watch.channel(ch).sre.empty();
    if (asleep) break;
    h.step();
  }
  h.step(400);

  for (int ch = 0; ch < kChannels; ++ch) {
    const IdleWatch::Channel& c = watch.channel(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    DeviceModel& device = h.device(ch);
    check_sre_floor(h, watch, ch, sr_idle);
    int64_t sre = watch.first_sre(ch, c.init_end);
    if (sre == kNone) {
      h.error(who + "no SRE within " + std::to_string(static_cast<int64_t>(h.cycle()) - c.init_end) +
              " cycles of the end of initialization, SR_IDLE " + std::to_string(sr_idle) + " plus at most " +
              std::to_string(bound) + " expected");
    } else if (sre - c.init_end > sr_idle + bound) {
      h.error(who + "SRE " + std::to_string(sre - c.init_end) + " cycles after the end of initialization, SR_IDLE " +
              std::to_string(sr_idle) + " plus at most " + std::to_string(bound) + " expected");
    }
    if (!c.srx.empty()) h.error(who + "SRX in cycle " + std::to_string(c.srx.front()) + " with no request");
    int64_t end = sre == kNone ? static_cast<int64_t>(h.cycle()) : sre;

    // every planted line read well before SRE is written back before it
    std::vector<uint32_t> visited;
    for (const auto& [cycle, addr] : c.reads) {
      if (cycle + settle > end) break;
      if (visited.empty() || visited.back() < addr) visited.push_back(addr);
    }
    std::unordered_set<uint32_t> written;
    for (const auto& [cycle, addr] : c.writes) {
      if (cycle < c.init_end) continue;
      if (cycle >= end) break;
      written.insert(addr);
      if (!planted(addr) || addr >= planted_lines) h.error(who + "write of clean line " + hex(addr));
    }
    int expected = 0;
    for (size_t i = 0; i < visited.size(); ++i) {
      uint32_t addr = visited[i];
      if (addr != static_cast<uint32_t>(i)) {
        h.error(who + "patrol read " + std::to_string(i) + " after reset was of line " + hex(addr));
        break;
      }
      if (!planted(addr) || addr >= planted_lines) continue;
      ++expected;
      if (!written.count(addr)) {
        h.error(who + "no correction of line " + hex(addr) + " before SRE in cycle " + std::to_string(end));
        continue;
      }
      LineData stored = device.read_line(addr);
      for (int w = 0; w < kLineWords; ++w) {
        if (stored.word[w] != 0 || ecc_classify(stored.word[w], stored.check[w]) != 0) {
          h.error(who + "line " + hex(addr) + " word " + std::to_string(w) + " not restored by its correction");
          break;
        }
      }
    }
    const int minimum = static_cast<int>(options.get("corrections", 5));
    if (expected < minimum) {
      h.error(who + std::to_string(expected) + " planted lines read before SRE, at least " + std::to_string(minimum) +
              " needed to exercise the corrections");
    }
    uint32_t status = env.read_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS);
    uint32_t count = env.read_reg(LBN_CHN(ch) + LBN_CHN_ECC_COUNT) & LBN_CHN_ECC_COUNT_SBE_MASK;
    if (expected && !(status & LBN_CHN_IRQ_SCRUB_FIX_MASK)) h.error(who + "SCRUB_FIX not set after the corrections");
    if (static_cast<int>(count) < expected) {
      h.error(who + "ECC_COUNT.SBE reads " + std::to_string(count) + " after " + std::to_string(expected) +
              " corrected lines");
    }
    std::printf("idle_scrub_correction: ch%d SRE %lld cycles after the end of initialization, %zu patrol lines and "
                "%zu corrections before it, %d planted lines corrected, %llu PDE\n",
                ch, static_cast<long long>(sre == kNone ? -1 : sre - c.init_end), visited.size(), written.size(),
                expected, static_cast<unsigned long long>(c.pde));
  }
  env.finish();
}

// A host request offered in the cycle after a patrol ACT, while the line is
// in the channel, then no traffic until SRE. Each round starts with a read
// that wakes the channel, so that the patrol runs again.
LBN_TEST(idle_host_during_patrol) {
  const Options& options = h.options();
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("idle_host_during_patrol needs a build with ECC");
    return;
  }
  IdleWatch watch;
  h.add_observer(&watch);
  env.bring_up();
  const int64_t sr_idle = options.get("sr_idle", 2000);
  const int64_t interval = options.get("interval", 300);
  set_idle_settings(h, sr_idle, interval);
  env.write_ctrl();

  const Timing& t = h.timing();
  const CtrlCfg& cfg = h.cfg();
  const int64_t bound = entry_bound(t, 2 * patrol_line_time(t, cfg));
  const int rounds = static_cast<int>(options.get("rounds", 6));
  const unsigned rows = env.data_rows();
  std::printf("idle_host_during_patrol: SR_IDLE %lld, scrub interval %lld, PD_EN %d, entry bound %lld cycles\n",
              static_cast<long long>(sr_idle), static_cast<long long>(interval), cfg.pd_en,
              static_cast<long long>(bound));

  enum class Step { kWake, kAwake, kWatch, kProbe, kSleep, kRest, kDone };
  struct Round {
    IdleWatch::Act act;
    int64_t push = 0;
    int64_t quiet = 0;
    int64_t sre = kNone;
    std::string kind;
    bool asleep = false;
  };
  struct State {
    Step step = Step::kWake;
    std::vector<Round> rounds;
    uint64_t acts = 0;
    int64_t until = 0;
  };
  std::array<State, kChannels> state;
  std::mt19937_64 rng(options.seed * 4513 + 29);

  auto probe = [&](int ch, Round& round) {
    int index = static_cast<int>(state[ch].rounds.size()) - 1;
    bool same_bank = index % 2 == 0;
    bool same_row = index % 4 == 2;
    unsigned bank = same_bank ? round.act.bank : (round.act.bank + 1 + static_cast<unsigned>(rng() % 7)) % kBanks;
    unsigned row = same_row ? round.act.row : (round.act.row + 1 + static_cast<unsigned>(rng() % (rows - 1))) % rows;
    uint32_t addr = make_line(row, bank, static_cast<unsigned>(rng() % 4));
    int op = (index + ch) % 3;
    round.kind = std::string(op == 0 ? "read" : op == 1 ? "full write" : "partial write") +
                 (same_bank ? " to the patrol bank" : " to another bank") +
                 (same_row ? ", patrol row" : ", other row");
    env.push(ch, op == 0 ? env.make_read(addr) : env.make_write(addr, op == 1 ? ~0ull : rng() & rng(), ~0ull));
  };

  const uint64_t limit = h.cycle() + static_cast<uint64_t>(rounds) * static_cast<uint64_t>(sr_idle + bound + 4000) +
                         20000;
  for (;;) {
    bool finished = true;
    for (int ch = 0; ch < kChannels; ++ch) {
      State& s = state[ch];
      int64_t now = static_cast<int64_t>(h.cycle());
      switch (s.step) {
        case Step::kWake: {
          uint32_t addr = make_line(static_cast<unsigned>(rng() % rows), static_cast<unsigned>(rng() % kBanks),
                                    static_cast<unsigned>(rng() % 4));
          env.push(ch, env.make_read(addr));
          s.rounds.emplace_back();
          s.step = Step::kAwake;
          break;
        }
        case Step::kAwake:
          if (!channel_done(h, env, ch)) break;
          s.acts = watch.channel(ch).acts;
          s.until = now + interval + 400;
          s.step = Step::kWatch;
          break;
        case Step::kWatch: {
          Round& round = s.rounds.back();
          if (watch.channel(ch).acts != s.acts) {
            round.act = watch.channel(ch).last_act;
            round.push = now;
            probe(ch, round);
            s.step = Step::kProbe;
          } else if (now > s.until) {
            h.error("ch" + std::to_string(ch) + ": no patrol ACT within " + std::to_string(interval + 400) +
                    " cycles of the wake read");
            s.step = Step::kDone;
          }
          break;
        }
        case Step::kProbe:
          if (!channel_done(h, env, ch)) break;
          s.rounds.back().quiet = watch.last_activity(ch);
          s.until = s.rounds.back().quiet + sr_idle + bound + 64;
          s.step = Step::kSleep;
          break;
        case Step::kSleep: {
          Round& round = s.rounds.back();
          round.sre = watch.first_sre(ch, round.push);
          if (round.sre != kNone) {
            s.until = now + 100 + static_cast<int64_t>(rng() % 400);
            s.step = Step::kRest;
          } else if (now > s.until) {
            s.step = Step::kRest;
          }
          break;
        }
        case Step::kRest:
          if (now < s.until) break;
          s.rounds.back().asleep = h.device(ch).self_refresh();
          s.step = static_cast<int>(s.rounds.size()) < rounds ? Step::kWake : Step::kDone;
          break;
        case Step::kDone:
          break;
      }
      finished = finished && s.step == Step::kDone;
    }
    if (finished) break;
    if (h.cycle() > limit) {
      h.error("time-out: the probe rounds did not complete");
      break;
    }
    h.step();
  }
  env.finish();

  for (int ch = 0; ch < kChannels; ++ch) {
    const IdleWatch::Channel& c = watch.channel(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    check_sre_floor(h, watch, ch, sr_idle);
    check_stray_writes(h, watch, ch, c.init_end);
    int64_t earliest = INT64_MAX;
    int64_t latest = 0;
    int outlasted = 0;
    for (size_t i = 0; i < state[ch].rounds.size(); ++i) {
      const Round& round = state[ch].rounds[i];
      if (round.act.cycle == kNone) continue;
      std::string at = who + "round " + std::to_string(i) + " (" + round.kind + " after the patrol ACT in cycle " +
                       std::to_string(round.act.cycle) + ")";
      auto taken = std::lower_bound(c.activity.begin(), c.activity.end(), round.push);
      int64_t offered = taken == c.activity.end() ? kNone : *taken;
      int64_t patrol_close = watch.bank_close(ch, round.act.bank, round.act.cycle);
      if (patrol_close == kNone || offered == kNone || offered >= patrol_close) {
        h.error(at + ": the request was taken in cycle " + std::to_string(offered) +
                ", after the patrol bank had closed");
        continue;
      }
      outlasted += patrol_close > round.quiet;
      if (round.sre == kNone) {
        h.error(at + ": no SRE within SR_IDLE " + std::to_string(sr_idle) + " plus " + std::to_string(bound) +
                " cycles of the last host activity in cycle " + std::to_string(round.quiet));
        continue;
      }
      int64_t activity = watch.last_activity(ch, round.sre);
      int64_t floor = std::max(watch.all_closed(ch, activity), patrol_close);
      earliest = std::min(earliest, round.sre - floor - sr_idle);
      latest = std::max(latest, round.sre - activity - sr_idle);
      if (round.sre - floor < sr_idle) {
        h.error(at + ": SRE in cycle " + std::to_string(round.sre) + ", " + std::to_string(round.sre - floor) +
                " cycles after the request and the patrol line had left, SR_IDLE is " + std::to_string(sr_idle));
      }
      if (round.sre - activity > sr_idle + bound) {
        h.error(at + ": SRE " + std::to_string(round.sre - activity) + " cycles after the last host activity, SR_IDLE " +
                std::to_string(sr_idle) + " plus at most " + std::to_string(bound) + " expected");
      }
      if (!round.asleep) h.error(at + ": not in self-refresh after SRE with no request");
    }
    std::printf("idle_host_during_patrol: ch%d %zu rounds, %d with the patrol bank closed after the last host "
                "activity, %zu SRE",
                ch, state[ch].rounds.size(), outlasted, c.sre.size());
    if (earliest != INT64_MAX) {
      std::printf(", SRE at least SR_IDLE + %lld cycles after the channel was first empty, at most SR_IDLE + %lld "
                  "after the last host activity",
                  static_cast<long long>(earliest), static_cast<long long>(latest));
    }
    std::printf("\n");
  }
}
