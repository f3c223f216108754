#include <algorithm>
#include <cstdio>
#include <initializer_list>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "counters.h"
#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"
#include "traffic.h"

using namespace lbn;

namespace {

struct Traffic {
  std::vector<std::unique_ptr<MixedSource>> sources;
  std::vector<std::unique_ptr<ClassSource>> classes;

  bool done() const {
    for (const auto& source : sources) {
      if (!source->done()) return false;
    }
    return true;
  }
};

// +critical_percent sets the class bit on that share of the requests, of the
// writes alone with +critical_writes_only
int critical_percent(Harness& h) {
  int percent = static_cast<int>(h.options().get("critical_percent", 0));
  if (percent < 0 || percent > 100) {
    h.error("+critical_percent=" + std::to_string(percent) + " is outside 0 to 100");
    throw TestFailure(h.failure());
  }
  return percent;
}

// random traffic on every channel, with backpressure and late write beats
void start_traffic(TopEnv& env, Traffic& traffic, uint64_t ops) {
  Harness& h = env.h();
  const Options& options = h.options();
  int backpressure = static_cast<int>(options.get("backpressure", 30));
  int critical = critical_percent(h);
  bool writes_only = options.has("critical_writes_only");
  for (int ch = 0; ch < kChannels; ++ch) {
    traffic.sources.push_back(
        std::make_unique<MixedSource>(env, options.seed * 104729 + static_cast<uint64_t>(ch), ops,
                                      static_cast<unsigned>(options.get("rows", std::min(64u, env.data_rows())))));
    MixedSource* source = traffic.sources.back().get();
    source->read_percent = static_cast<int>(options.get("read_percent", 55));
    source->partial_percent = static_cast<int>(options.get("partial_percent", 25));
    source->empty_percent = static_cast<int>(options.get("empty_percent", 3));
    source->reuse_percent = static_cast<int>(options.get("reuse_percent", 25));
    source->gap_max = static_cast<int>(options.get("gap_max", 2));
    Upstream& up = h.up(ch);
    up.rdata_ready_percent = 100 - backpressure;
    up.wrsp_ready_percent = 100 - backpressure;
    up.wbeat_gap_percent = static_cast<int>(options.get("wbeat_gap_percent", 30));
    up.wbeat_gap_max = static_cast<int>(options.get("wbeat_gap_max", 6));
    traffic.classes.push_back(std::make_unique<ClassSource>(options.seed * 7907 + static_cast<uint64_t>(ch)));
    ClassSource* classes = traffic.classes.back().get();
    classes->critical_percent = critical;
    up.generator = [source, classes, writes_only](UpOp& op) {
      if (!source->next(op)) return false;
      bool critical = classes->next();
      op.critical = critical && (op.write || !writes_only);
      return true;
    };
  }
}

void run_to_end(TopEnv& env, Traffic& traffic, uint64_t ops) {
  Harness& h = env.h();
  h.wait_until([&] { return traffic.done() && env.quiet(); },
               static_cast<uint64_t>(h.options().get("limit", 120 * ops + 40000)), "random traffic to complete");
  env.finish();
}

// Both classes must show as the share asks, and a share of 100 must leave no
// ordinary read.
void check_classes(TopEnv& env, const char* name) {
  Harness& h = env.h();
  int percent = critical_percent(h);
  bool writes_only = h.options().has("critical_writes_only");
  if (!percent) return;
  uint64_t critical_reads = 0;
  uint64_t ordinary_reads = 0;
  uint64_t critical_writes = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const TxnStats& stats = env.model().stats(ch);
    critical_reads += stats.critical_reads_done;
    ordinary_reads += stats.reads_done - stats.critical_reads_done;
    critical_writes += stats.critical_writes;
  }
  std::printf("%s: %llu critical and %llu ordinary reads completed, %llu writes with the class bit\n", name,
              static_cast<unsigned long long>(critical_reads), static_cast<unsigned long long>(ordinary_reads),
              static_cast<unsigned long long>(critical_writes));
  std::string who = std::string(name) + ": ";
  if (!critical_writes) h.error(who + "no write carried the class bit");
  if (writes_only) {
    if (critical_reads) h.error(who + "critical reads completed with +critical_writes_only");
    if (!ordinary_reads) h.error(who + "no ordinary read completed");
    return;
  }
  if (!critical_reads) h.error(who + "no critical read completed");
  if (percent < 100 && !ordinary_reads) h.error(who + "no ordinary read completed");
  if (percent == 100 && ordinary_reads) h.error(who + "ordinary reads completed at +critical_percent=100");
}

// Hash of every DFI command and upstream read beat with its cycle. Two runs
// whose class bits may not change the schedule must give the same line, which
// +schedule_out writes and +schedule_same_as compares.
class ScheduleDigest : public Observer {
 public:
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (cmd.op == RowOp::NOP) return;
    ++commands_;
    mix({1, static_cast<uint64_t>(ch), cycle, static_cast<uint64_t>(slot), static_cast<uint64_t>(cmd.op), cmd.bank,
         cmd.row});
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    ++commands_;
    mix({2, static_cast<uint64_t>(ch), cycle, static_cast<uint64_t>(slot), static_cast<uint64_t>(event.cmd.op),
         event.cmd.bank, event.cmd.col});
  }

  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    ++beats_;
    mix({3, static_cast<uint64_t>(ch), cycle, beat.tag, beat.beat});
  }

  std::string line() const {
    char text[120];
    std::snprintf(text, sizeof text, "schedule digest %016llx over %llu DFI commands and %llu read beats",
                  static_cast<unsigned long long>(hash_), static_cast<unsigned long long>(commands_),
                  static_cast<unsigned long long>(beats_));
    return text;
  }

  void report(Harness& h) const {
    std::printf("%s\n", line().c_str());
    std::string out = h.options().get_string("schedule_out", "");
    if (!out.empty()) {
      FILE* file = std::fopen(out.c_str(), "w");
      if (!file) {
        h.error("cannot write " + out);
        return;
      }
      std::fprintf(file, "%s\n", line().c_str());
      std::fclose(file);
    }
    std::string other = h.options().get_string("schedule_same_as", "");
    if (other.empty()) return;
    FILE* file = std::fopen(other.c_str(), "r");
    char text[160] = {};
    bool read = file && std::fgets(text, sizeof text, file);
    if (file) std::fclose(file);
    if (!read) {
      h.error("no schedule digest in " + other);
      return;
    }
    std::string expected(text);
    if (!expected.empty() && expected.back() == '\n') expected.pop_back();
    if (expected != line()) h.error("the schedule differs from the run of " + other + ": " + expected);
  }

 private:
  // FNV-1a over the bytes of each field
  void mix(std::initializer_list<uint64_t> fields) {
    for (uint64_t field : fields) {
      for (int byte = 0; byte < 8; ++byte) {
        hash_ ^= (field >> (8 * byte)) & 0xff;
        hash_ *= 0x100000001b3ull;
      }
    }
  }

  uint64_t hash_ = 0xcbf29ce484222325ull;
  uint64_t commands_ = 0;
  uint64_t beats_ = 0;
};

void print_totals(TopEnv& env, const char* name) {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t checked = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    reads += env.model().stats(ch).reads_done;
    writes += env.model().stats(ch).write_responses;
    checked += env.model().stats(ch).bytes_checked;
  }
  std::printf("%s: %llu reads and %llu writes completed, %llu bytes checked\n", name,
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes),
              static_cast<unsigned long long>(checked));
  if (!reads || !checked) env.h().error(std::string(name) + ": no read data was checked");
  check_classes(env, name);
}

// Counts rises of up_init_busy after initialization.
class BusyWatch : public Observer {
 public:
  bool armed = false;
  int rises = 0;
  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    (void)ch;
    (void)cycle;
    if (armed && busy) ++rises;
  }
};

// TURN_MAX of each SCHED_CTRL write: both ends of the field first, then from the seed
class TurnMaxSource {
 public:
  explicit TurnMaxSource(uint64_t seed) : rng_(seed) {}

  uint32_t next() {
    uint32_t value = written_ == 0 ? 0u : written_ == 1 ? 31u : static_cast<uint32_t>(rng_() % 32);
    ++written_;
    return value;
  }

 private:
  std::mt19937_64 rng_;
  int written_ = 0;
};

uint32_t sched_value(int idle_close, uint32_t turn_max) {
  return (static_cast<uint32_t>(idle_close) << LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_SHIFT) |
         (4u << LBN_SCHED_CTRL_STREAK_MAX_SHIFT) | (16u << LBN_SCHED_CTRL_DRAIN_MAX_SHIFT) |
         ((turn_max << LBN_SCHED_CTRL_TURN_MAX_SHIFT) & LBN_SCHED_CTRL_TURN_MAX_MASK);
}

}  // namespace

// The build options in ID, and the performance counters over the whole run.
// +rfm_threshold and +rfm_decrement lower the RFM settings, and +expect_rfm
// requires RFMpb commands to be seen, so that the same traffic shows RFM at
// work in a build with it and absent from one without it.
LBN_TEST(rand_mixed) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1500));
  env.bring_up();
  const Build& build = h.build();
  uint32_t id_expected = (LBN_NUM_CHANNELS << LBN_ID_CHANNELS_SHIFT) | (build.ecc ? LBN_ID_ECC_EN_MASK : 0) |
                         (build.guard ? LBN_ID_GUARD_EN_MASK : 0) | (build.rfm ? LBN_ID_RFM_EN_MASK : 0) |
                         (build.counters ? LBN_ID_COUNTERS_EN_MASK : 0);
  uint32_t id = env.read_reg(LBN_ID);
  if ((id & ~LBN_ID_VERSION_MASK) != id_expected) {
    char text[80];
    std::snprintf(text, sizeof text, "ID reads 0x%08x for build %s", id, build.name().c_str());
    h.error(text);
  }
  if (h.options().has("rfm_threshold") || h.options().has("rfm_decrement")) {
    h.cfg().rfm_threshold = static_cast<int>(h.options().get("rfm_threshold", h.cfg().rfm_threshold));
    h.cfg().rfm_ref_decrement = static_cast<int>(h.options().get("rfm_decrement", h.cfg().rfm_ref_decrement));
    env.write_ctrl();
  }

  CounterCheck counters(env);
  counters.start();
  ScheduleDigest digest;
  h.add_observer(&digest);
  Traffic traffic;
  start_traffic(env, traffic, ops);
  run_to_end(env, traffic, ops);
  counters.stop_and_check("rand_mixed");
  print_totals(env, "rand_mixed");
  digest.report(h);

  uint64_t rfm = 0;
  for (int ch = 0; ch < kChannels; ++ch) rfm += h.device(ch).stats().rfm;
  std::printf("rand_mixed: %llu RFMpb commands\n", static_cast<unsigned long long>(rfm));
  if (h.options().get("expect_rfm", 0) && !rfm) h.error("no RFMpb was issued at the lowered RFM settings");
}

// Random traffic with single- and double-bit errors flipped into read beats.
LBN_TEST(rand_errors) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1200));
  uint64_t interval = static_cast<uint64_t>(h.options().get("interval", 50));
  if (!h.build().ecc) {
    h.error("rand_errors needs a build with ECC");
    return;
  }
  env.bring_up();
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).allow_read_error = true;
  std::array<uint32_t, kChannels> count_before{};
  std::array<uint32_t, kChannels> model_before{};
  for (int ch = 0; ch < kChannels; ++ch) {
    count_before[ch] = env.read_reg(LBN_CHN(ch) + LBN_CHN_ECC_COUNT);
    model_before[ch] = env.model().ecc_count(ch);
  }

  Traffic traffic;
  start_traffic(env, traffic, ops);
  std::mt19937_64 rng(h.options().seed * 6151 + 3);
  uint64_t limit = static_cast<uint64_t>(h.options().get("limit", 120 * ops + 40000));
  uint64_t start = h.cycle();
  while (!(traffic.done() && env.quiet())) {
    if (h.cycle() - start > limit) {
      h.error("time-out waiting for random traffic with errors to complete");
      break;
    }
    h.step(1 + rng() % (2 * interval));
    int ch = static_cast<int>(rng() % kChannels);
    PhyModel& phy = h.phy(ch);
    if (!phy.reads_in_flight() || phy.faults_pending()) continue;
    unsigned word = static_cast<unsigned>(rng() % kBeatWords);
    std::vector<int> bits = {static_cast<int>(rng() % 72)};
    if (rng() % 2) {
      int second;
      do {
        second = static_cast<int>(rng() % 72);
      } while (second == bits[0]);
      bits.push_back(second);
    }
    phy.flip_read_bits(static_cast<int>(word), bits);
    env.model().expect_dfi_error(ch, word, static_cast<unsigned>(bits.size()));
  }
  env.finish();
  print_totals(env, "rand_errors");

  // the counts move once per line read with a corrected or an uncorrectable word
  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t after = env.read_reg(LBN_CHN(ch) + LBN_CHN_ECC_COUNT);
    uint32_t model_after = env.model().ecc_count(ch);
    unsigned sbe = ((after & LBN_CHN_ECC_COUNT_SBE_MASK) - (count_before[ch] & LBN_CHN_ECC_COUNT_SBE_MASK)) & 0xffff;
    unsigned dbe = ((after >> LBN_CHN_ECC_COUNT_DBE_SHIFT) - (count_before[ch] >> LBN_CHN_ECC_COUNT_DBE_SHIFT)) &
                   0xffff;
    unsigned model_sbe = ((model_after & 0xffff) - (model_before[ch] & 0xffff)) & 0xffff;
    unsigned model_dbe = ((model_after >> 16) - (model_before[ch] >> 16)) & 0xffff;
    const TxnStats& stats = env.model().stats(ch);
    std::printf("rand_errors ch%d: injected %llu single-bit and %llu double-bit errors, logged %u and %u lines, "
                "expected %u and %u, %llu beats flagged\n",
                ch, static_cast<unsigned long long>(stats.sbe_injected),
                static_cast<unsigned long long>(stats.dbe_injected), sbe, dbe, model_sbe, model_dbe,
                static_cast<unsigned long long>(stats.error_beats));
    if (sbe != model_sbe || dbe != model_dbe) {
      h.error("ch" + std::to_string(ch) + ": ECC error counts do not match the lines read in error");
    }
  }
}

// A core reset alone in mid-traffic, after an odd number of APB writes, with
// an APB access and upstream requests offered from the first cycle after it.
LBN_TEST(rand_core_reset) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1500));
  int resets = static_cast<int>(h.options().get("resets", 2));
  env.bring_up();
  Traffic traffic;
  start_traffic(env, traffic, ops);
  std::mt19937_64 rng(h.options().seed * 4241 + 9);
  TurnMaxSource turn_max(h.options().seed * 389 + 7);

  for (int round = 0; round < resets; ++round) {
    h.step(600 + rng() % 1500);
    for (int i = 0; i < 3; ++i) env.write_reg(LBN_SCHED_CTRL, sched_value(12 + 4 * i + round, turn_max.next()));

    // Nothing may be taken or presented while the core is in reset or
    // initializing. Readies are checked rather than forcing a request, because
    // a request withdrawn without a handshake would break the port protocol.
    auto check_closed = [&](int ch) {
      if (h.io().req_ready(ch) || h.io().wdata_ready(ch)) {
        h.error("ch" + std::to_string(ch) + ": upstream ready in reset or while up_init_busy is high");
      }
      if (h.io().rdata_valid(ch) || h.io().wrsp_valid(ch)) {
        h.error("ch" + std::to_string(ch) + ": read data or write response valid in reset or initialization");
      }
    };
    h.set_core_reset(true);
    uint64_t hold = 3 + rng() % 20;
    for (uint64_t i = 0; i < hold; ++i) {
      h.step();
      for (int ch = 0; ch < kChannels; ++ch) check_closed(ch);
    }
    h.set_core_reset(false);
    auto id = h.apb().read(LBN_ID);
    auto fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());

    // the slice offers its next request from the first cycle after initialization
    uint64_t start = h.cycle();
    bool busy = true;
    while (busy) {
      h.step();
      busy = false;
      for (int ch = 0; ch < kChannels; ++ch) {
        if (!h.io().init_busy(ch)) continue;
        busy = true;
        check_closed(ch);
      }
      if (fill->done && (fill->slverr || fill->abandoned)) fill = h.apb().write(LBN_FILL_ROWS, h.fill_rows());
      if (h.cycle() - start > 200000) {
        h.error("initialization after the core reset did not end");
        break;
      }
    }
    if (!fill->done || fill->slverr) h.error("fill-row register could not be written after the core reset");
    const Build& build = h.build();
    uint32_t id_mask = LBN_ID_CHANNELS_MASK | LBN_ID_ECC_EN_MASK | LBN_ID_GUARD_EN_MASK | LBN_ID_RFM_EN_MASK |
                       LBN_ID_COUNTERS_EN_MASK;
    uint32_t id_expected = (LBN_NUM_CHANNELS << LBN_ID_CHANNELS_SHIFT) | (build.ecc ? LBN_ID_ECC_EN_MASK : 0) |
                           (build.guard ? LBN_ID_GUARD_EN_MASK : 0) | (build.rfm ? LBN_ID_RFM_EN_MASK : 0) |
                           (build.counters ? LBN_ID_COUNTERS_EN_MASK : 0);
    if (id->done && !id->slverr && !id->abandoned && (id->rdata & id_mask) != id_expected) {
      char text[96];
      std::snprintf(text, sizeof text, "ID read in the first cycle after the reset returned 0x%08x", id->rdata);
      h.error(text);
    }

    // no write from before the reset is replayed
    uint32_t sched = env.read_reg(LBN_SCHED_CTRL);
    if (sched != LBN_SCHED_CTRL_RESET) {
      char text[96];
      std::snprintf(text, sizeof text, "SCHED_CTRL reads 0x%08x after the core reset, reset value 0x%08x", sched,
                    LBN_SCHED_CTRL_RESET);
      h.error(text);
    }
  }
  run_to_end(env, traffic, ops);
  print_totals(env, "rand_core_reset");
  uint64_t abandoned = 0;
  for (int ch = 0; ch < kChannels; ++ch) abandoned += env.model().stats(ch).abandoned;
  std::printf("rand_core_reset: %d resets, %llu requests abandoned\n", resets,
              static_cast<unsigned long long>(abandoned));
  if (!abandoned) h.error("no core reset fell on outstanding requests");
}

// An APB reset alone during an APB write and under traffic, after an odd
// number of transfers, with an access in the first pclk cycle after it.
LBN_TEST(rand_apb_reset) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 1200));
  int resets = static_cast<int>(h.options().get("resets", 3));
  env.bring_up();
  BusyWatch busy;
  busy.armed = true;
  h.add_observer(&busy);
  Traffic traffic;
  start_traffic(env, traffic, ops);
  std::mt19937_64 rng(h.options().seed * 7001 + 5);
  TurnMaxSource turn_max(h.options().seed * 389 + 11);

  for (int round = 0; round < resets; ++round) {
    h.step(400 + rng() % 800);
    uint32_t settled = 0;
    for (int i = 0; i < 3; ++i) {
      settled = sched_value(10 + 2 * i + 8 * round, turn_max.next());
      env.write_reg(LBN_SCHED_CTRL, settled);
    }
    uint32_t in_flight = sched_value(40 + round, turn_max.next());

    // reset in the middle of a write
    auto abandoned = h.apb().write(LBN_SCHED_CTRL, in_flight);
    h.wait_pclk(1 + rng() % 3);
    h.set_apb_reset(true);
    h.wait_pclk(2 + rng() % 4);
    h.set_apb_reset(false);
    uint32_t first_value = sched_value(60 + round, turn_max.next());
    auto first_read = h.apb().read(LBN_SCHED_CTRL);
    auto first_write = h.apb().write(LBN_SCHED_CTRL, first_value);
    h.wait_until([&] { return first_write->done; }, 20000, "APB access after the APB reset");
    (void)abandoned;

    // The write in flight is performed whole or not at all, and the first
    // transfers after the reset wait for the clear handshake instead of failing.
    if (first_read->slverr || first_write->slverr) h.error("APB transfer after an APB reset alone answered PSLVERR");
    if (first_read->rdata != settled && first_read->rdata != in_flight) {
      char text[120];
      std::snprintf(text, sizeof text, "SCHED_CTRL reads 0x%08x after the APB reset, expected 0x%08x or 0x%08x",
                    first_read->rdata, settled, in_flight);
      h.error(text);
    }
    uint32_t now = env.read_reg(LBN_SCHED_CTRL);
    if (now != first_value) {
      char text[120];
      std::snprintf(text, sizeof text, "SCHED_CTRL reads 0x%08x after the first write 0x%08x", now, first_value);
      h.error(text);
    }
  }
  env.write_reg(LBN_SCHED_CTRL, LBN_SCHED_CTRL_RESET);
  run_to_end(env, traffic, ops);
  print_totals(env, "rand_apb_reset");
  if (busy.rises) h.error("up_init_busy rose after an APB reset alone");
}

// The particle trace on every channel with backpressure and late beats.
LBN_TEST(trace_particle) {
  TopEnv env(h);
  env.bring_up();
  for (int ch = 0; ch < kChannels; ++ch) {
    Upstream& up = h.up(ch);
    up.rdata_ready_percent = 80;
    up.wrsp_ready_percent = 80;
    up.wbeat_gap_percent = 20;
  }
  std::vector<TraceRequest> trace = env.trace("particle");
  env.meter().start();
  env.feed(trace, kChannels);
  h.wait_until([&] { return env.fed(kChannels) && env.quiet(); },
               static_cast<uint64_t>(h.options().get("limit", 80 * trace.size() + 40000)),
               "particle trace to complete");
  env.finish();
  for (int ch = 0; ch < kChannels; ++ch) {
    std::printf("trace_particle ch%d: utilization %s, %.1f B per ACT\n", ch,
                percent(env.meter().utilization(ch)).c_str(), env.meter().bytes_per_act(ch));
  }
  print_totals(env, "trace_particle");
}
