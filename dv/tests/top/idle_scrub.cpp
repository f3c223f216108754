#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "power_model.h"
#include "regmap.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// Power commands, refreshes and patrol reads of every channel, with times in
// DRAM clocks (2 x cycle + slot), and the first cycle of each channel with
// up_init_busy low.
class IdleWatch : public Observer {
 public:
  struct Read {
    int64_t time = 0;
    unsigned bank = 0;
    // PRE or PREA of the bank after the RD, or the RDA itself
    int64_t closed = -1;
  };
  struct Channel {
    int64_t ready = -1;
    std::vector<Read> reads;
    std::vector<int64_t> pde;
    std::vector<int64_t> pdx;
    std::vector<int64_t> sre;
    std::vector<int64_t> srx;
    std::vector<int64_t> refreshes;
    std::vector<std::string> after_sre;
    uint64_t writes = 0;
    uint64_t requests = 0;
  };

  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    if (!busy && channel_[ch].ready < 0) channel_[ch].ready = static_cast<int64_t>(cycle);
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    (void)cycle;
    (void)req;
    ++channel_[ch].requests;
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    Channel& c = channel_[ch];
    if (c.ready < 0) return;
    int64_t time = 2 * static_cast<int64_t>(cycle) + slot;
    if (!c.sre.empty() && cmd.op != RowOp::SRE) {
      c.after_sre.push_back(row_cmd_text(cmd) + " in cycle " + std::to_string(cycle));
    }
    switch (cmd.op) {
      case RowOp::PDE: c.pde.push_back(time); break;
      case RowOp::PDX: c.pdx.push_back(time); break;
      case RowOp::SRE: c.sre.push_back(time); break;
      case RowOp::SRX: c.srx.push_back(time); break;
      case RowOp::REFPB:
      case RowOp::REFAB: c.refreshes.push_back(time); break;
      case RowOp::PRE:
      case RowOp::PREA:
        for (Read& read : c.reads) {
          if (read.closed < 0 && (cmd.op == RowOp::PREA || read.bank == cmd.bank)) read.closed = time;
        }
        break;
      default: break;
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    Channel& c = channel_[ch];
    if (c.ready < 0) return;
    if (!c.sre.empty()) c.after_sre.push_back(col_cmd_text(event.cmd) + " in cycle " + std::to_string(cycle));
    if ((event.cmd.col & 3) != 0) return;
    if (event.cmd.op == ColOp::WR || event.cmd.op == ColOp::WRA) {
      ++c.writes;
      return;
    }
    Read read;
    read.time = 2 * static_cast<int64_t>(cycle) + slot;
    read.bank = event.cmd.bank;
    if (event.cmd.op == ColOp::RDA) read.closed = read.time;
    c.reads.push_back(read);
  }

  const Channel& channel(int ch) const { return channel_[ch]; }

 private:
  std::array<Channel, kChannels> channel_{};
};

// first value in v at or after from, or -1
int64_t first_from(const std::vector<int64_t>& v, int64_t from) {
  auto it = std::lower_bound(v.begin(), v.end(), from);
  return it == v.end() ? -1 : *it;
}

// DRAM clocks to controller cycles, rounded up
int64_t cycles_of(int tck) { return (tck + 1) / 2; }

struct IdleCase {
  const char* name;
  int interval;
  int sr_idle;
  int pd_en;
  int pd_idle;
  // only SCRUB_EN and SR_EN set on top of the reset values
  bool reset_values;
};

// Writes the settings while initialization runs, so that all of them are in
// force when up_init_busy falls, and returns once it has fallen everywhere.
void bring_up_with(TopEnv& env, const IdleCase& setup) {
  Harness& h = env.h();
  CtrlCfg& cfg = h.cfg();
  h.start_init();

  cfg.scrub_en = 1;
  cfg.sr_en = 1;
  if (setup.reset_values) {
    uint32_t pd_ctrl = env.read_reg(LBN_PD_CTRL);
    uint32_t sr_idle = env.read_reg(LBN_SR_IDLE);
    uint32_t scrub_ctrl = env.read_reg(LBN_SCRUB_CTRL);
    if (pd_ctrl != LBN_PD_CTRL_RESET || sr_idle != LBN_SR_IDLE_RESET || scrub_ctrl != LBN_SCRUB_CTRL_RESET) {
      char text[160];
      std::snprintf(text, sizeof text, "PD_CTRL, SR_IDLE and SCRUB_CTRL read 0x%08x, 0x%08x and 0x%08x after reset",
                    pd_ctrl, sr_idle, scrub_ctrl);
      h.error(text);
    }
    env.write_reg(LBN_PD_CTRL, pd_ctrl | LBN_PD_CTRL_SR_EN_MASK);
    env.write_reg(LBN_SCRUB_CTRL, scrub_ctrl | LBN_SCRUB_CTRL_SCRUB_EN_MASK);
    cfg.pd_en = (LBN_PD_CTRL_RESET & LBN_PD_CTRL_PD_EN_MASK) >> LBN_PD_CTRL_PD_EN_SHIFT;
    cfg.pd_idle = (LBN_PD_CTRL_RESET & LBN_PD_CTRL_PD_IDLE_MASK) >> LBN_PD_CTRL_PD_IDLE_SHIFT;
    cfg.sr_idle = (LBN_SR_IDLE_RESET & LBN_SR_IDLE_SR_IDLE_MASK) >> LBN_SR_IDLE_SR_IDLE_SHIFT;
    cfg.scrub_interval = (LBN_SCRUB_CTRL_RESET & LBN_SCRUB_CTRL_INTERVAL_MASK) >> LBN_SCRUB_CTRL_INTERVAL_SHIFT;
  } else {
    cfg.pd_en = setup.pd_en;
    cfg.pd_idle = setup.pd_idle;
    cfg.sr_idle = setup.sr_idle;
    cfg.scrub_interval = setup.interval;
    for (const auto& [addr, value] : regmap::ctrl_writes(cfg)) {
      if (addr == LBN_PD_CTRL || addr == LBN_SR_IDLE || addr == LBN_SCRUB_CTRL) env.write_reg(addr, value);
    }
  }
  if (cfg.pd_en != setup.pd_en || cfg.pd_idle != setup.pd_idle || cfg.sr_idle != setup.sr_idle ||
      cfg.scrub_interval != setup.interval) {
    h.error(std::string(setup.name) + ": the settings in force differ from the case");
  }
  h.apply_model_settings();

  for (int ch = 0; ch < kChannels; ++ch) {
    if (!h.up(ch).init_busy()) {
      h.error("ch" + std::to_string(ch) + ": initialization ended before the settings were written");
    }
  }
  h.finish_init();
}

// Every channel idle from the end of initialization, with the patrol
// scrubber at an interval below SR_IDLE and refresh on. The reference is the
// first cycle with up_init_busy low on the channel (R). Patrol reads,
// scrub corrections and refresh do not restart the idle count, and nothing
// else happens, so the count reaches SR_IDLE in cycle R + SR_IDLE - 1 at the
// earliest and SRE can come no earlier than cycle R + SR_IDLE.
//
// SRE must follow within B cycles of R + SR_IDLE. The waits that can lie
// between the count reaching SR_IDLE and SRE, in series, are
// - two refreshes of one bank, tRFCpb each: one that holds a presented PDE
//   or the patrol line's ACT, and one pulled in after the wake or after the
//   patrol row closes, which SRE must wait out,
// - the rest of a refresh round, eight REFpb tRREFD apart,
// - PDX and tXP, when the due entry finds the channel in power-down,
// - a patrol line that falls due first, from its ACT (tRCD, the RD) to its
//   bank closed by the idle timer (PAGE_IDLE_CLOSE, tRTP) and tRP after it,
// - the quiesce, four cycles on a quiet channel, and 8 cycles for the
//   registered steps of the entry decision and the command port.
// No bank owes more than one refresh at a time here. Every bank is pulled
// in on an idle channel, and ticks reach the banks tREFIpb apart (219
// cycles), while an owed refresh is paid within tRFCpb of its tick, so the
// quiesce never pays a REFab. At the reset timing set B is 338 cycles with
// power-down on and 332 with it off.
//
// With power-down on, a patrol read before the entry wakes the channel and
// must be followed by PDE within tRP + tRFCpb + 8 cycles of its bank being
// closed. The idle count passed PD_IDLE long before, so only the REFpb that
// the idle channel pulls in for the freed bank holds the PDE back.
void idle_scrub(Harness& h, const IdleCase& setup) {
  const Options& options = h.options();
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error(std::string(setup.name) + " needs a build with ECC");
    return;
  }
  IdleWatch watch;
  h.add_observer(&watch);
  PowerModel power(h, h.io());
  h.add_observer(&power);
  bring_up_with(env, setup);
  CtrlCfg& cfg = h.cfg();
  power.start(cfg);

  const Timing& t = h.timing();
  const int64_t sr_idle = cfg.sr_idle;
  const int64_t refresh = cycles_of(t.t_rfc_pb);
  const int64_t round = 8 * cycles_of(t.t_rrefd);
  const int64_t wake = cfg.pd_en ? 2 + cycles_of(t.t_xp) : 0;
  const int64_t patrol = cycles_of(t.t_rcd_rd) + 2 + cfg.page_idle_close + cycles_of(t.t_rtp) + cycles_of(t.t_rp);
  const int64_t sre_bound = 2 * refresh + round + wake + patrol + 4 + 8;
  const int64_t pde_bound = cycles_of(t.t_rp) + refresh + 8;

  const int64_t run = options.get("run", 5 * sr_idle);
  int64_t last_ready = 0;
  for (int ch = 0; ch < kChannels; ++ch) last_ready = std::max(last_ready, watch.channel(ch).ready);
  h.step(static_cast<uint64_t>(std::max<int64_t>(last_ready + run - static_cast<int64_t>(h.cycle()), 0)));

  for (int ch = 0; ch < kChannels; ++ch) {
    const IdleWatch::Channel& c = watch.channel(ch);
    std::string who = std::string(setup.name) + ": ch" + std::to_string(ch) + ": ";
    const int64_t due = c.ready + sr_idle;
    if (c.requests) h.error(who + std::to_string(c.requests) + " upstream requests taken, none sent");
    if (c.writes) h.error(who + std::to_string(c.writes) + " write lines with no upstream traffic");

    // entry
    if (c.sre.empty()) {
      h.error(who + "no SRE in " + std::to_string(run) + " idle cycles after initialization ended in cycle " +
              std::to_string(c.ready) + ", SR_IDLE " + std::to_string(sr_idle));
      continue;
    }
    const int64_t sre = c.sre.front() / 2;
    if (sre < due || sre > due + sre_bound) {
      h.error(who + "SRE in cycle " + std::to_string(sre) + ", " + std::to_string(sre - c.ready) +
              " cycles after initialization ended, " + std::to_string(sr_idle) + " to " +
              std::to_string(sr_idle + sre_bound) + " expected");
    }

    // staying in self-refresh
    if (c.sre.size() > 1 || !c.srx.empty()) {
      h.error(who + std::to_string(c.sre.size()) + " SRE and " + std::to_string(c.srx.size()) +
              " SRX on an idle channel");
    }
    for (const auto& text : c.after_sre) h.error(who + text + " after SRE");
    if (!h.device(ch).self_refresh()) h.error(who + "the device is not in self-refresh at the end");
    if (power.channel_state(ch) != PWR_SELF_REF) h.error(who + "not in self-refresh by its DFI commands at the end");

    // patrol reads and power-down before the entry
    size_t before = 0;
    int64_t latest_pde = -1;
    for (const IdleWatch::Read& read : c.reads) {
      if (read.time >= c.sre.front()) continue;
      ++before;
      std::string at = who + "patrol read in cycle " + std::to_string(read.time / 2);
      if (read.closed < 0 || read.closed > c.sre.front()) {
        h.error(at + " left its bank open at SRE");
        continue;
      }
      if (!cfg.pd_en || read.closed / 2 + pde_bound >= due) continue;
      int64_t pde = first_from(c.pde, read.closed);
      int64_t after = pde < 0 ? -1 : (pde - read.closed) / 2;
      if (pde < 0 || after > pde_bound) {
        std::string seen = pde < 0 ? std::string() : " (it came after " + std::to_string(after) + ")";
        h.error(at + ": no PDE within " + std::to_string(pde_bound) + " cycles of its bank closed in cycle " +
                std::to_string(read.closed / 2) + seen);
      } else {
        latest_pde = std::max(latest_pde, after);
      }
    }
    if (!before) h.error(who + "no patrol read before SRE");
    if (!cfg.pd_en && (!c.pde.empty() || !c.pdx.empty())) {
      h.error(who + std::to_string(c.pde.size()) + " PDE and " + std::to_string(c.pdx.size()) +
              " PDX with power-down off");
    }
    std::printf("%s: ch%d SRE %lld cycles after initialization (%lld past SR_IDLE, bound %lld), %zu patrol reads "
                "before it, %zu PDE, %zu refreshes",
                setup.name, ch, static_cast<long long>(sre - c.ready), static_cast<long long>(sre - due),
                static_cast<long long>(sre_bound), before, c.pde.size(), c.refreshes.size());
    if (latest_pde >= 0) {
      std::printf(", PDE at most %lld cycles after a patrol row closed (bound %lld)",
                  static_cast<long long>(latest_pde), static_cast<long long>(pde_bound));
    }
    std::printf("\n");
  }

  // group state
  if (h.io().pwr_state() != PWR_SELF_REF) {
    h.error(std::string(setup.name) + ": pwr_state is not self-refresh at the end");
  }
  uint32_t status = env.read_reg(LBN_PSTATE_STATUS);
  if ((status & LBN_PSTATE_STATUS_STATE_MASK) >> LBN_PSTATE_STATUS_STATE_SHIFT != LBN_PSTATE_SELF_REF) {
    char text[96];
    std::snprintf(text, sizeof text, "%s: PSTATE_STATUS reads 0x%08x in self-refresh", setup.name, status);
    h.error(text);
  }
  env.finish();
}

}  // namespace

LBN_TEST(idle_scrub_self_refresh) { idle_scrub(h, {"idle_scrub_self_refresh", 305, 863, 1, 33, false}); }

LBN_TEST(idle_scrub_self_refresh_pd_off) { idle_scrub(h, {"idle_scrub_self_refresh_pd_off", 305, 863, 0, 33, false}); }

LBN_TEST(idle_scrub_self_refresh_reset_values) {
  idle_scrub(h, {"idle_scrub_self_refresh_reset_values", 4096, 8192, 1, 64, true});
}
