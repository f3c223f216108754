#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "regmap.h"
#include "top_env.h"

namespace lbn {

constexpr unsigned kCodeA = 0;
constexpr unsigned kCodeB = 1;
constexpr unsigned kCodes = 4;

// controller clock of each code in the clock-source model
inline uint64_t clk_khz(unsigned code) {
  switch (code) {
    case 1: return 225000;
    case 2: return 300000;
    case 3: return 375000;
    default: return 450000;
  }
}

// The generator rounds the nominal period up to an even number of fs, so
// that half a period (one DRAM clock) is a whole number of fs.
inline uint64_t period_fs(unsigned code) {
  uint64_t khz = clk_khz(code);
  return 2 * ((1000000000000ull + 2 * khz - 1) / (2 * khz));
}

// DRAM clocks that cover ps, or the most that fit in ps, at the DRAM clock of a code
inline int clocks_up(uint64_t ps, unsigned code) {
  return static_cast<int>((ps * 2 * clk_khz(code) + 999999999ull) / 1000000000ull);
}
inline int clocks_down(uint64_t ps, unsigned code) {
  return static_cast<int>(ps * 2 * clk_khz(code) / 1000000000ull);
}

// the 450 MHz set that the specification gives beside the reset set
inline Timing set_b(const Timing& reset) {
  Timing t = reset;
  t.t_rc = 21;
  t.t_ras = 14;
  t.t_rp = 8;
  t.t_rrd = 1;
  t.t_faw = 8;
  t.t_ccd = 1;
  t.t_rcd_rd = 8;
  t.t_rcd_wr = 3;
  t.t_rl = 9;
  t.t_wl = 7;
  t.t_wtr = 2;
  t.t_rtp = 2;
  t.t_wr = 9;
  t.t_rtrs = 1;
  t.t_rrefd = 4;
  t.t_mrd = 5;
  t.t_xp = 4;
  t.t_rfc_pb = 126;
  t.t_rfc_ab = 171;
  t.t_rfm_pb = 90;
  t.t_xs = 176;
  t.t_refi_pb = 219;
  t.t_refi = 1755;
  t.dfi_t_rddata_en = 4;
  t.dfi_t_wrdata = 3;
  t.dfi_t_rdlat_max = 16;
  return t;
}

// A set for the clock of a code from the device table of the specification:
// minimum intervals rounded up, the refresh intervals rounded down, RL and
// WL at their least for the clock, and WL at 7 or more so that dfi_t_wrdata
// can be 3. dfi_t_rddata_en keeps the distance of three cycles to beat 0
// that both default-like sets have.
inline Timing set_for_code(const Timing& reset, unsigned code) {
  if (code == kCodeA) return reset;
  if (code == kCodeB) return set_b(reset);
  Timing t = reset;
  t.t_rc = clocks_up(45000, code);
  t.t_ras = clocks_up(29000, code);
  t.t_rp = clocks_up(16000, code);
  t.t_rrd = clocks_up(2000, code);
  t.t_faw = clocks_up(16000, code);
  t.t_ccd = 1;
  t.t_rcd_rd = clocks_up(16000, code);
  t.t_rcd_wr = clocks_up(6000, code);
  t.t_rl = clocks_up(16000, code);
  t.t_wl = std::max(7, clocks_up(10000, code));
  t.t_wtr = clocks_up(3000, code);
  t.t_rtp = clocks_up(3500, code);
  t.t_wr = clocks_up(20000, code);
  t.t_rtrs = 1;
  t.t_rrefd = clocks_up(8000, code);
  t.t_mrd = clocks_up(10000, code);
  t.t_xp = clocks_up(7500, code);
  t.t_rfc_pb = clocks_up(280000, code);
  t.t_rfc_ab = clocks_up(380000, code);
  t.t_rfm_pb = clocks_up(200000, code);
  t.t_xs = clocks_up(390000, code);
  t.t_refi_pb = clocks_down(487500, code);
  t.t_refi = clocks_down(3900000, code);
  t.dfi_t_rddata_en = (t.t_rl + 3) / 2 - 2;
  t.dfi_t_wrdata = (t.t_wl - 1) / 2;
  return t;
}

// Every interval of base lengthened by up to a quarter, the refresh
// intervals shortened by as much, latencies kept. The set still meets the
// device table at the clock base was made for.
inline Timing looser_set(std::mt19937_64& rng, const Timing& base) {
  Timing t = base;
  auto longer = [&](int value) { return value + static_cast<int>(rng() % static_cast<uint64_t>(value / 4 + 2)); };
  t.t_rcd_rd = longer(base.t_rcd_rd);
  t.t_rcd_wr = longer(base.t_rcd_wr);
  t.t_rp = longer(base.t_rp);
  t.t_ras = longer(base.t_ras);
  t.t_rc = std::max(longer(base.t_rc), t.t_ras + t.t_rp);
  t.t_rrd = longer(base.t_rrd);
  t.t_faw = std::max(longer(base.t_faw), 4 * t.t_rrd);
  t.t_wtr = longer(base.t_wtr);
  t.t_rtp = longer(base.t_rtp);
  t.t_rrefd = longer(base.t_rrefd);
  t.t_mrd = longer(base.t_mrd);
  t.t_xp = longer(base.t_xp);
  t.t_xs = longer(base.t_xs);
  t.t_refi_pb = base.t_refi_pb - static_cast<int>(rng() % static_cast<uint64_t>(base.t_refi_pb / 4));
  t.t_refi = 8 * t.t_refi_pb;
  return t;
}

inline uint32_t field_of(uint32_t value, uint32_t mask, unsigned shift) { return (value & mask) >> shift; }

inline int effective_interval(int interval, TempRate rate) {
  switch (rate) {
    case TEMP_HALF: return 2 * interval;
    case TEMP_2X: return interval / 2;
    case TEMP_4X: return interval / 4;
    default: return interval;
  }
}

inline uint64_t half_up(int clocks) { return static_cast<uint64_t>((clocks + 1) / 2); }

// Knobs of the PHY and clock-source models for one switch. The PHY counts
// its accept from the first cycle with dfi_init_start high and its lock from
// the first cycle with it low. The source takes a request take_delay cycles
// after it sees it, stops the clock for stop_ns beyond the longer half
// period, raises clk_ack ack_delay cycles into the new clock, and lowers it
// release_delay cycles after it sees clk_req low.
struct SwitchKnobs {
  int accept_delay = 6;
  int lock_cycles = 24;
  uint64_t take_delay = 1;
  uint64_t ack_delay = 2;
  uint64_t release_delay = 1;
  uint64_t stop_ns = 40;
};

// The longest time from the APPLY write to BUSY low for a switch from set
// from to set to, with the knobs of the test, added up over the steps of the
// sequence. Each step is counted at its worst, so the sum bounds every run.
//   old clock, quiesce: 16 bank-queue entries, each a row miss tRC after the
//     one before; with every bank at the postpone limit, P / (1 - tRFCab /
//     (8 x tREFIpb_eff)) REFab of tRFCab each; SRE and the registered
//     acknowledge, 4 cycles
//   old clock, DFI handshake: the registered AND and init_start, 2 cycles,
//     the PHY's accept delay and the registered accept, 2 cycles; the load,
//     2 cycles; clk_req from its flop, 1 cycle; the source's take delay
//   source: the longer half period and the stop
//   new clock: the source's acknowledge delay, the acknowledge through two
//     synchronizer flops and clk_req low, 4 cycles; the PHY's lock time and
//     the registered lock, 2 cycles; req low, 1 cycle
//   new clock, release: SRX residency floor(tXS / 2) + 3 from the load; tXS
//     after SRX; the REFab owed after self-refresh; one REFpb for the tick
//     after SRX; three mode-register writes tMRD apart; the registered
//     acknowledges, 2 cycles; the source's release delay, its two
//     synchronizer flops and BUSY, 4 cycles
//   APB: the TSET_STATUS read that sees BUSY low, 16 pclk
struct SwitchBound {
  uint64_t old_fs = 0;
  uint64_t source_fs = 0;
  uint64_t new_fs = 0;
  uint64_t apb_fs = 0;
  uint64_t total_fs() const { return old_fs + source_fs + new_fs + apb_fs; }
  double total_ns() const { return static_cast<double>(total_fs()) / 1e6; }
};

inline SwitchBound switch_bound(const Timing& from, unsigned from_code, const Timing& to, unsigned to_code,
                                const CtrlCfg& cfg, TempRate rate, const SwitchKnobs& knobs, uint64_t pclk_ps) {
  SwitchBound bound;
  int refi_eff = effective_interval(from.t_refi_pb, rate);
  double ratio = 1.0 - static_cast<double>(from.t_rfc_ab) / (8.0 * refi_eff);
  uint64_t refabs = static_cast<uint64_t>(std::ceil(cfg.ref_postpone_max / ratio));
  uint64_t quiesce = 2 * kBanks * half_up(from.t_rc) + refabs * half_up(from.t_rfc_ab) + 4;
  uint64_t handshake = 2 + static_cast<uint64_t>(knobs.accept_delay) + 2 + 2 + 1 + knobs.take_delay;
  bound.old_fs = (quiesce + handshake) * period_fs(from_code);

  bound.source_fs = std::max(period_fs(from_code), period_fs(to_code)) / 2 + knobs.stop_ns * 1000000ull;

  uint64_t lock = knobs.ack_delay + 4 + static_cast<uint64_t>(knobs.lock_cycles) + 2 + 1;
  uint64_t release = static_cast<uint64_t>(to.t_xs / 2 + 3) + half_up(to.t_xs) + half_up(to.t_rfc_ab) +
                     half_up(to.t_rfc_pb) + 3 * half_up(to.t_mrd) + 2 + knobs.release_delay + 4;
  bound.new_fs = (lock + release) * period_fs(to_code);
  bound.apb_fs = 16 * pclk_ps * 1000ull;
  return bound;
}

// The frequency ports of the group, sampled at the end of every cycle: all
// eight dfi_frequency equal, clk_req_freq stable while clk_req is high, and
// the rises of clk_req, dfi_init_start and irq counted.
class FreqPortWatch : public Observer {
 public:
  explicit FreqPortWatch(Harness& h) : h_(h) {}

  void on_core_reset(uint64_t cycle, bool asserted) override {
    (void)cycle;
    in_reset_ = asserted;
    if (!asserted) return;
    req_ = false;
    start_ = true;
  }

  void on_cycle_end(uint64_t cycle) override {
    if (in_reset_) return;
    DutIo& io = h_.io();
    unsigned code = io.dfi_frequency(0);
    for (int ch = 1; ch < kChannels; ++ch) {
      if (io.dfi_frequency(ch) != code && !reported_frequency_) {
        reported_frequency_ = true;
        h_.error("cycle " + std::to_string(cycle) + ": dfi_frequency of ch" + std::to_string(ch) + " is " +
                 std::to_string(io.dfi_frequency(ch)) + ", ch0 has " + std::to_string(code));
      }
    }
    dfi_frequency = code;

    bool req = io.clk_req();
    if (req && !req_) {
      ++clk_req_rises;
      clk_req_rise_cycle = cycle;
      req_code_ = io.clk_req_freq();
      clk_req_code = req_code_;
    } else if (req && io.clk_req_freq() != req_code_ && !reported_code_) {
      reported_code_ = true;
      h_.error("cycle " + std::to_string(cycle) + ": clk_req_freq changed while clk_req was high");
    }
    req_ = req;

    bool start = io.init_start(0);
    if (start && !start_) {
      ++init_start_rises;
      init_start_rise_cycle = cycle;
      init_start_code = code;
    }
    start_ = start;

    bool irq = io.irq();
    if (irq && !irq_) irq_rise_cycle = cycle;
    irq_ = irq;
  }

  uint64_t clk_req_rises = 0;
  uint64_t clk_req_rise_cycle = 0;
  unsigned clk_req_code = 0;
  uint64_t init_start_rises = 0;
  uint64_t init_start_rise_cycle = 0;
  unsigned init_start_code = 0;
  unsigned dfi_frequency = 0;
  uint64_t irq_rise_cycle = 0;

 private:
  Harness& h_;
  bool in_reset_ = true;
  bool req_ = false;
  bool start_ = true;
  bool irq_ = false;
  unsigned req_code_ = 0;
  bool reported_frequency_ = false;
  bool reported_code_ = false;
};

// The steps of a switch, finer than the tracker's where an event can fall
// between two of its edges.
enum class Step {
  kQuiesce,
  kSrAck,
  kDfi,
  kAccepted,
  kLoad,
  kClkWait,
  kClkAcked,
  kLock,
  kRelease,
  kAckLow,
  kCount,
};

inline const char* step_name(Step step) {
  switch (step) {
    case Step::kQuiesce: return "quiesce";
    case Step::kSrAck: return "first_acknowledge";
    case Step::kDfi: return "dfi_handshake";
    case Step::kAccepted: return "accepted";
    case Step::kLoad: return "load";
    case Step::kClkWait: return "clock_request";
    case Step::kClkAcked: return "clock_acknowledged";
    case Step::kLock: return "lock";
    case Step::kRelease: return "release";
    case Step::kAckLow: return "clock_acknowledge_low";
    default: return "none";
  }
}

// The harness, PHY and clock-source calls of the frequency tests, with the
// register fields that they read.
class FreqBench {
 public:
  explicit FreqBench(TopEnv& env) : env_(env), h_(env.h()), ports_(env.h()) {
    h_.add_observer(&ports_);
    reset_ = h_.io().timing_default();
  }

  Harness& h() { return h_; }
  FreqPortWatch& ports() { return ports_; }
  const Timing& reset_set() const { return reset_; }

  // the knobs of every PHY and of the clock source
  void set_knobs(const SwitchKnobs& knobs) {
    knobs_ = knobs;
    for (int ch = 0; ch < kChannels; ++ch) {
      h_.phy(ch).accept_switch(knobs.accept_delay);
      h_.phy(ch).set_lock_time(knobs.lock_cycles);
    }
    ClockSourceKnobs& source = h_.clock_source().knobs();
    source.take_delay = knobs.take_delay;
    source.ack_delay = knobs.ack_delay;
    source.release_delay = knobs.release_delay;
    source.stop_fs = knobs.stop_ns * 1000000ull;
    source.check = true;
  }
  const SwitchKnobs& knobs() const { return knobs_; }
  void set_release_delay(uint64_t cycles) { h_.clock_source().knobs().release_delay = cycles; }
  // -1 returns the PHY to the accept delay of the knobs
  void set_accept_at(int ch, int cycle) {
    if (cycle < 0) {
      h_.phy(ch).accept_switch(knobs_.accept_delay);
    } else {
      h_.phy(ch).time_out_switch(cycle);
    }
  }
  void set_refuse(int ch, bool refuse) {
    if (refuse) {
      h_.phy(ch).refuse_switch();
    } else {
      h_.phy(ch).accept_switch(knobs_.accept_delay);
    }
  }
  void set_lock_time(int ch, int cycles) { h_.phy(ch).set_lock_time(cycles); }

  // registers
  uint32_t status() { return env_.read_reg(LBN_TSET_STATUS); }
  unsigned active() { return status() & LBN_TSET_STATUS_ACTIVE_MASK ? 1u : 0u; }
  unsigned active_set() const { return h_.tracker().active_set(); }
  unsigned active_code() const { return h_.tracker().active_code(); }
  uint32_t irq_status() { return env_.read_reg(LBN_IRQ_STATUS); }
  void write_freq_ctrl(unsigned accept_max, unsigned lock_max) {
    env_.write_reg(LBN_FREQ_CTRL, regmap::freq_ctrl_value(accept_max, lock_max));
    accept_max_ = accept_max;
    lock_max_ = lock_max;
  }
  unsigned accept_max() const { return accept_max_; }
  unsigned lock_max() const { return lock_max_; }

  // Starts an apply of the inactive set with timing next and code, which is
  // a switch when the code differs from the active one.
  void start(const Timing& next, unsigned code) {
    note_before();
    h_.start_switch(next, code);
  }

  ApplyRecord finish(uint64_t limit = 60000) { return h_.finish_apply(limit); }

  ApplyRecord run(const Timing& next, unsigned code, uint64_t limit = 60000) {
    start(next, code);
    return finish(limit);
  }

  ApplyRecord switch_to(unsigned code, uint64_t limit = 60000) {
    return run(set_for_code(reset_, code), code, limit);
  }

  // An apply of the active set by a TSET_CTRL write alone. The set's values
  // do not change, so the models need not follow it. Returns the steps the
  // tracker saw.
  ApplySteps reapply_active(uint64_t limit = 60000) {
    note_before();
    uint64_t applies = h_.tracker().applies();
    unsigned set = active_set();
    env_.write_reg(LBN_TSET_CTRL, (set << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK);
    uint64_t start = h_.cycle();
    while (status() & LBN_TSET_STATUS_BUSY_MASK) {
      if (h_.cycle() - start > limit) {
        h_.error("time-out waiting for the apply of the active set");
        throw TestFailure(h_.failure());
      }
    }
    if (h_.tracker().applies() == applies) h_.error("the apply of the active set never raised grp_chn_tset_req");
    return h_.tracker().steps();
  }

  // the ports that must not have moved in an apply that changed no clock
  void note_before() {
    before_period_ = h_.clk_period_fs();
    before_code_ = h_.freq_in_force();
    before_rises_ = ports_.clk_req_rises;
    before_starts_ = ports_.init_start_rises;
  }
  bool clock_touched() const { return ports_.clk_req_rises != before_rises_; }
  bool dfi_touched() const { return ports_.init_start_rises != before_starts_; }
  uint64_t before_period() const { return before_period_; }
  unsigned before_code() const { return before_code_; }

  // The steps of a switch in the order of the sequence, each after the one
  // before by at least the registers between them.
  void check_steps(const ApplySteps& s, const std::string& what) {
    struct Pair {
      const char* earlier;
      uint64_t a;
      const char* later;
      uint64_t b;
      uint64_t min_gap;
    };
    const Pair pairs[] = {
        {"all acknowledges high", s.acks_high, "init_start rise", s.init_start_rise, 1},
        {"init_start rise", s.init_start_rise, "every PHY accepting", s.all_accepted, 1},
        {"every PHY accepting", s.all_accepted, "the load", s.load, 1},
        {"the load", s.load, "clk_req rise", s.clk_req_rise, 1},
        {"clk_req rise", s.clk_req_rise, "clk_ack rise", s.clk_ack_rise, 1},
        {"clk_ack rise", s.clk_ack_rise, "clk_req fall", s.clk_req_fall, 2},
        {"clk_req fall", s.clk_req_fall, "init_start fall", s.init_start_fall, 0},
        {"init_start fall", s.init_start_fall, "every PHY locked", s.all_locked, 0},
        {"every PHY locked", s.all_locked, "req fall", s.req_fall, 1},
        {"req fall", s.req_fall, "all acknowledges low", s.acks_low, 1},
        {"all acknowledges low", s.acks_low, "BUSY seen low", s.busy_low, 0},
    };
    for (const Pair& p : pairs) {
      if (!p.a || !p.b || p.b < p.a + p.min_gap) {
        h_.error(what + ": " + p.later + " in cycle " + std::to_string(p.b) + ", " + p.earlier + " in cycle " +
                 std::to_string(p.a));
      }
    }
    if (s.init_start_fall != s.clk_req_fall) {
      h_.error(what + ": init_start fell in cycle " + std::to_string(s.init_start_fall) + ", clk_req in cycle " +
               std::to_string(s.clk_req_fall));
    }
    if (s.all_accepted > s.init_start_rise + accept_max_) {
      h_.error(what + ": the switch went on although the PHYs accepted " +
               std::to_string(s.all_accepted - s.init_start_rise) + " cycles after init_start rose");
    }
  }

  // A switch that completed: the new set and clock in force, the status
  // and the interrupt causes, the update writes and the bound.
  void check_switch(const ApplyRecord& r, unsigned code, const SwitchBound* bound, bool lock_late,
                    const std::string& what) {
    if (!r.switching) h_.error(what + ": the apply ran as an update");
    if (r.refused) h_.error(what + ": the switch was refused");
    if (r.lock_late != lock_late) h_.error(what + (lock_late ? ": no late lock recorded" : ": a late lock recorded"));
    check_steps(r.steps, what);
    if (h_.freq_in_force() != code) h_.error(what + ": code " + std::to_string(h_.freq_in_force()) + " in force");
    if (h_.clk_period_fs() != period_fs(code)) {
      h_.error(what + ": clock period " + std::to_string(h_.clk_period_fs()) + " fs, " +
               std::to_string(period_fs(code)) + " fs expected");
    }
    if (ports_.init_start_code != code) h_.error(what + ": dfi_frequency did not carry the new code at init_start");
    if (ports_.dfi_frequency != code) h_.error(what + ": dfi_frequency does not show the code in force");
    uint32_t st = status();
    uint32_t expected = (r.target ? LBN_TSET_STATUS_ACTIVE_MASK : 0u) | LBN_TSET_STATUS_CLK_READY_MASK |
                        (code << LBN_TSET_STATUS_CLK_FREQ_SHIFT) | (lock_late ? LBN_TSET_STATUS_LOCK_LATE_MASK : 0u);
    uint32_t mask = LBN_TSET_STATUS_ACTIVE_MASK | LBN_TSET_STATUS_BUSY_MASK | LBN_TSET_STATUS_SWITCH_MASK |
                    LBN_TSET_STATUS_REFUSED_MASK | LBN_TSET_STATUS_LOCK_LATE_MASK | LBN_TSET_STATUS_CLK_READY_MASK |
                    LBN_TSET_STATUS_CLK_FREQ_MASK | LBN_TSET_STATUS_CLK_REQ_MASK | LBN_TSET_STATUS_CLK_ACK_MASK;
    if ((st & mask) != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: TSET_STATUS reads 0x%08x, 0x%08x expected in the checked fields",
                    what.c_str(), st, expected);
      h_.error(text);
    }
    if (irq_status() & LBN_IRQ_TSET_REFUSED_MASK) h_.error(what + ": IRQ_STATUS.TSET_REFUSED set by a switch");
    env_.check_apply(r);
    if (bound) {
      double done = r.apply_to_done_ns;
      std::printf("%s: apply to done %.1f ns, bound %.1f ns (old clock %.1f, source %.1f, new clock %.1f, APB %.1f)\n",
                  what.c_str(), done, bound->total_ns(), bound->old_fs / 1e6, bound->source_fs / 1e6,
                  bound->new_fs / 1e6, bound->apb_fs / 1e6);
      if (done > bound->total_ns()) h_.error(what + ": apply to done beyond the bound");
    }
  }

  // An apply of a set with the active code: no clock request, no DFI handshake.
  void check_update(const ApplyRecord& r, const std::string& what) {
    if (r.switching) h_.error(what + ": the apply ran as a switch");
    if (r.refused) h_.error(what + ": the update was refused");
    check_no_clock(what);
    env_.check_apply(r);
  }

  void check_no_clock(const std::string& what) {
    if (clock_touched()) h_.error(what + ": clk_req rose in an apply that changes no clock");
    if (dfi_touched()) h_.error(what + ": dfi_init_start rose in an apply that changes no clock");
    if (h_.clk_period_fs() != before_period_ || h_.freq_in_force() != before_code_) {
      h_.error(what + ": the clock changed in an apply that changes no clock");
    }
  }

  // A refused switch: old set, old clock, REFUSED and its interrupt. The
  // group waits ACCEPT_MAX cycles, counted from the cycle after the rise,
  // and lowers init_start in a cycle or two after it has seen the last one.
  void check_refused(const ApplyRecord& r, unsigned old_active, const std::string& what) {
    if (!r.refused) h_.error(what + ": the switch was not refused");
    if (r.loads) h_.error(what + ": a refused switch loaded the set");
    check_no_clock_change(what);
    const ApplySteps& s = r.steps;
    uint64_t held = s.init_start_fall > s.init_start_rise ? s.init_start_fall - s.init_start_rise : 0;
    if (!s.init_start_rise || held <= accept_max_ || held > accept_max_ + 3) {
      h_.error(what + ": init_start high for " + std::to_string(held) + " cycles, ACCEPT_MAX is " +
               std::to_string(accept_max_));
    }
    if (ports_.dfi_frequency != before_code_) h_.error(what + ": dfi_frequency did not return to the active code");
    uint32_t st = status();
    if (!(st & LBN_TSET_STATUS_REFUSED_MASK)) h_.error(what + ": TSET_STATUS.REFUSED not set");
    if ((st & LBN_TSET_STATUS_ACTIVE_MASK ? 1u : 0u) != old_active) h_.error(what + ": ACTIVE changed");
    if (st & LBN_TSET_STATUS_BUSY_MASK) h_.error(what + ": BUSY still set");
    if (field_of(st, LBN_TSET_STATUS_CLK_FREQ_MASK, LBN_TSET_STATUS_CLK_FREQ_SHIFT) != before_code_) {
      h_.error(what + ": TSET_STATUS.CLK_FREQ changed");
    }
    uint32_t irq = irq_status();
    if (!(irq & LBN_IRQ_TSET_REFUSED_MASK)) h_.error(what + ": IRQ_STATUS.TSET_REFUSED not set");
    if (irq & LBN_IRQ_TSET_DONE_MASK) h_.error(what + ": IRQ_STATUS.TSET_DONE set by a refused switch");
    h_.step(2);
    if (!h_.io().irq()) h_.error(what + ": irq low with TSET_REFUSED set and enabled at reset");
    env_.write_reg(LBN_IRQ_STATUS, LBN_IRQ_TSET_REFUSED_MASK);
    h_.step(2);
    if (h_.io().irq()) h_.error(what + ": irq high after TSET_REFUSED was cleared");
    for (int ch = 0; ch < kChannels; ++ch) {
      if (!r.channel[ch].writes.empty()) h_.error(what + ": ch" + std::to_string(ch) + " wrote mode registers");
    }
  }

  void check_no_clock_change(const std::string& what) {
    if (clock_touched()) h_.error(what + ": clk_req rose");
    if (h_.clk_period_fs() != before_period_ || h_.freq_in_force() != before_code_) {
      h_.error(what + ": the clock changed");
    }
  }

  // the end of a channel's part of an apply: its last update write, or the
  // fall of the request when it wrote none
  static uint64_t channel_end(const ApplyRecord& r, int ch) {
    const UpdateRecord& update = r.channel[ch];
    return update.writes.empty() ? r.steps.req_fall : update.writes.back().cycle;
  }

  // whether the running switch is in a step
  bool at_step(Step step) {
    const SwitchTracker& tracker = h_.tracker();
    const ApplySteps& s = tracker.steps();
    if (!tracker.running()) return false;
    switch (step) {
      case Step::kQuiesce: return !s.first_ack;
      case Step::kSrAck: return s.first_ack && !s.acks_high;
      case Step::kDfi: return s.init_start_rise && !s.all_accepted;
      case Step::kAccepted: return s.all_accepted && !s.load;
      case Step::kLoad: return s.load && !s.clk_req_rise;
      case Step::kClkWait: return s.clk_req_rise && !s.clk_ack_rise;
      case Step::kClkAcked: return s.clk_ack_rise && !s.clk_req_fall;
      case Step::kLock: return s.init_start_fall && !s.all_locked;
      case Step::kRelease: return s.all_locked && !s.acks_low;
      case Step::kAckLow: return s.acks_low != 0;
      default: return false;
    }
  }

  void wait_step(Step step, uint64_t limit) {
    h_.wait_until([&] { return at_step(step); }, limit, std::string("the switch to reach step ") + step_name(step));
  }

 private:
  TopEnv& env_;
  Harness& h_;
  FreqPortWatch ports_;
  Timing reset_{};
  SwitchKnobs knobs_;
  unsigned accept_max_ = 256;
  unsigned lock_max_ = 4096;
  uint64_t before_period_ = 0;
  unsigned before_code_ = 0;
  uint64_t before_rises_ = 0;
  uint64_t before_starts_ = 0;
};

}  // namespace lbn
