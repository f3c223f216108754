#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <random>

#include "Vlbn_tb_top.h"
#include "cover_points.h"
#include "event_log.h"
#include "regmap.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace lbn {

int64_t Options::get(const std::string& name, int64_t fallback) const {
  std::string key = "+" + name + "=";
  for (const auto& arg : args) {
    if (arg.compare(0, key.size(), key) == 0) return std::stoll(arg.substr(key.size()), nullptr, 0);
  }
  return fallback;
}

std::string Options::get_string(const std::string& name, const std::string& fallback) const {
  std::string key = "+" + name + "=";
  for (const auto& arg : args) {
    if (arg.compare(0, key.size(), key) == 0) return arg.substr(key.size());
  }
  return fallback;
}

bool Options::has(const std::string& name) const {
  std::string flag = "+" + name;
  for (const auto& arg : args) {
    if (arg == flag || arg.compare(0, flag.size() + 1, flag + "=") == 0) return true;
  }
  return false;
}

Harness::Harness(const Options& options) : options_(options), rng_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<const char*> argv;
  argv.push_back("lbn_harness");
  for (const auto& arg : options_.args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->randSeed(static_cast<int>(options_.seed & 0x7fffffff));
  context_->fatalOnError(false);
  context_->errorLimit(1 << 30);
  top_ = std::make_unique<Vlbn_tb_top>(context_.get(), "top");
  io_ = std::make_unique<DutIo>(top_.get());

#if VM_TRACE
  if (!options_.vcd.empty()) {
    context_->traceEverOn(true);
    vcd_ = new VerilatedVcdC;
    top_->trace(vcd_, 99);
    vcd_->open(options_.vcd.c_str());
  }
#endif

  // Both resets are asserted from time zero with a falling edge, because an
  // input that starts low gives the asynchronous resets no event.
  io_->set_clk(false);
  io_->set_pclk(false);
  io_->set_rst_n(true);
  io_->set_presetn(true);
  io_->set_apb(false, false, false, 0, 0);
  io_->set_pwr_req(PWR_ACTIVE);
  // +clk_code sets the code in force at time zero
  clk_code_ = static_cast<unsigned>(options_.get("clk_code", 0));
  clk_period_fs_ = clk_period_of(clk_code_);
  if (!clk_period_fs_) {
    error("+clk_code=" + std::to_string(clk_code_) + " has no clock");
    clk_code_ = 0;
    clk_period_fs_ = clk_period_of(0);
  }
  io_->set_clk_ack(false);
  io_->set_clk_freq(clk_code_);
  top_->eval();
  io_->set_rst_n(false);
  io_->set_presetn(false);
  top_->eval();

  build_ = io_->build();
  timing_ = io_->timing_default();
  cfg_ = io_->ctrl_default();
  fill_rows_ = static_cast<unsigned>(options_.get("fill_rows", 16));
  reset_grace_ = static_cast<uint64_t>(options_.get("reset_grace", 1));

  for (int ch = 0; ch < kChannels; ++ch) {
    device_[ch] = std::make_unique<DeviceModel>(ch, *this, options_.seed, build_);
    phy_[ch] = std::make_unique<PhyModel>(ch, *this, *device_[ch], *io_, observers_, options_.seed);
    up_[ch] = std::make_unique<Upstream>(ch, *this, *io_, observers_, options_.seed);
  }
  clock_source_ = std::make_unique<ClockSource>(*this, *io_, *this);
  tracker_ = std::make_unique<SwitchTracker>(*io_);
  observers_.push_back(tracker_.get());
  set_model_knobs();

  // +train_read_latency=7,0,12 gives the extra read latency of the PHY after
  // each training window, in turn
  if (options_.has("train_read_latency")) {
    std::vector<int> latencies;
    std::string list = options_.get_string("train_read_latency", "") + ",";
    for (size_t start = 0, comma; (comma = list.find(',', start)) != std::string::npos; start = comma + 1) {
      std::string item = list.substr(start, comma - start);
      if (item.empty() || item.find_first_not_of("0123456789") != std::string::npos) {
        error("+train_read_latency takes a comma-separated list of cycle counts");
        latencies.clear();
        break;
      }
      latencies.push_back(std::stoi(item));
    }
    for (int ch = 0; ch < kChannels; ++ch) phy_[ch]->set_training_read_latencies(latencies);
  }
  apb_ = std::make_unique<ApbDriver>(*io_, observers_);
  if (options_.has("log")) {
    event_log_ = std::make_unique<EventLog>(static_cast<unsigned>(options_.get("log", 0xff)),
                                            static_cast<uint64_t>(options_.get("log_from", 0)));
    observers_.push_back(event_log_.get());
  }
  apply_model_settings();
  shadow_bases();
  attach_cover_points(*this);

  next_clk_edge_fs_ = clk_period_fs_ / 2;
  next_pclk_edge_fs_ = options_.pclk_ps * 1000 / 2 + 137000;
  start_cycle_clock();
  drive_core();
  top_->eval();
}

Harness::~Harness() {
#if VM_TRACE
  if (vcd_) {
    vcd_->close();
    delete vcd_;
  }
#endif
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write(context_->coverageFilename());
#endif
}

// Clock source: +clk_reaction, +clk_take_delay, +clk_ack_delay and
// +clk_release_delay in cycles, +clk_stop_ns, +clk_phase_fs and +clk_check=0.
// PHY initialization: +phy_init=before_fall|after_fall|relock_at_fall and
// +phy_init_delay. PHY frequency handshake: +phy_accept_delay,
// +phy_lock_time, +phy_refuse=<channel mask>, +phy_accept_at_refusal=<channel
// mask> and +phy_timeout=<cycle> for the channels of +phy_timeout_mask.
void Harness::set_model_knobs() {
  ClockSourceKnobs& source = clock_source_->knobs();
  source.reaction = static_cast<uint64_t>(options_.get("clk_reaction", static_cast<int64_t>(source.reaction)));
  source.take_delay = static_cast<uint64_t>(options_.get("clk_take_delay", static_cast<int64_t>(source.take_delay)));
  source.ack_delay = static_cast<uint64_t>(options_.get("clk_ack_delay", static_cast<int64_t>(source.ack_delay)));
  source.release_delay =
      static_cast<uint64_t>(options_.get("clk_release_delay", static_cast<int64_t>(source.release_delay)));
  source.stop_fs = static_cast<uint64_t>(options_.get("clk_stop_ns", static_cast<int64_t>(source.stop_fs / 1000000))) *
                   1000000;
  source.phase_fs = static_cast<uint64_t>(options_.get("clk_phase_fs", 0));
  source.check = options_.get("clk_check", 1) != 0;

  PhyInitKnobs::Answer init = PhyInitKnobs::Answer::kBeforeFall;
  std::string init_name = options_.get_string("phy_init", "before_fall");
  if (init_name == "after_fall") {
    init = PhyInitKnobs::Answer::kAfterFall;
  } else if (init_name == "relock_at_fall") {
    init = PhyInitKnobs::Answer::kRelockAtFall;
  } else if (init_name != "before_fall") {
    error("+phy_init takes before_fall, after_fall or relock_at_fall");
  }
  unsigned refuse = static_cast<unsigned>(options_.get("phy_refuse", 0));
  unsigned at_refusal = static_cast<unsigned>(options_.get("phy_accept_at_refusal", 0));
  unsigned timeout_mask = static_cast<unsigned>(options_.get("phy_timeout_mask", 0xff));
  for (int ch = 0; ch < kChannels; ++ch) {
    PhyInitKnobs& init_knobs = phy_[ch]->init_knobs();
    init_knobs.answer = init;
    init_knobs.delay = static_cast<int>(options_.get("phy_init_delay", init_knobs.delay));
    PhyFreqKnobs& knobs = phy_[ch]->freq_knobs();
    knobs.accept_delay = static_cast<int>(options_.get("phy_accept_delay", knobs.accept_delay));
    knobs.lock_time = static_cast<int>(options_.get("phy_lock_time", knobs.lock_time));
    if (options_.has("phy_timeout") && ((timeout_mask >> ch) & 1)) {
      phy_[ch]->time_out_switch(static_cast<int>(options_.get("phy_timeout", 0)));
    }
    if ((refuse >> ch) & 1) phy_[ch]->refuse_switch();
    if ((at_refusal >> ch) & 1) phy_[ch]->accept_at_refusal();
  }
}

void Harness::apply_model_settings() {
  for (int ch = 0; ch < kChannels; ++ch) {
    device_[ch]->set_timing(timing_);
    device_[ch]->set_cfg(cfg_);
    phy_[ch]->set_timing(timing_);
  }
}

void Harness::shadow_bases() {
  for (int ch = 0; ch < kChannels; ++ch) {
    DeviceModel* device = device_[ch].get();
    Shadow& shadow = up_[ch]->shadow;
    if (build_.ecc) {
      shadow.base = [this](uint32_t line) {
        ShadowLine known;
        if (line_row(line) < fill_rows_) known.known = {~0ull, ~0ull};
        return known;
      };
      shadow.refilled = [this](uint32_t line) { return line_row(line) < fill_rows_; };
    } else {
      shadow.base = [device](uint32_t line) {
        LineData data = device->initial_line(line);
        ShadowLine known;
        for (int i = 0; i < kLineBytes; ++i) known.byte[i] = static_cast<uint8_t>(data.word[i / 8] >> (8 * (i % 8)));
        known.known = {~0ull, ~0ull};
        return known;
      };
      shadow.refilled = [](uint32_t) { return false; };
    }
  }
}

void Harness::violation(int ch, uint64_t cycle, int slot, const std::string& cmd, const std::string& rule,
                        const std::string& detail) {
  ++violations_;
  if (violations_ <= static_cast<uint64_t>(options_.max_violations)) {
    std::printf("VIOLATION cycle %llu slot %d ch%d %s: %s: %s\n", static_cast<unsigned long long>(cycle), slot, ch,
                cmd.c_str(), rule.c_str(), detail.c_str());
  }
  if (failure_.empty()) {
    failure_ = "device or PHY rule " + rule + " broken on ch" + std::to_string(ch) + " at cycle " +
               std::to_string(cycle) + " (" + cmd + ")";
  }
}

void Harness::expect_error(const std::string& text) { expected_errors_.push_back({text, 0}); }

uint64_t Harness::expected_error_count(const std::string& text) const {
  for (const auto& expected : expected_errors_) {
    if (expected.first == text) return expected.second;
  }
  return 0;
}

void Harness::error(const std::string& message) {
  for (auto& expected : expected_errors_) {
    if (message.find(expected.first) == std::string::npos) continue;
    ++expected.second;
    std::printf("EXPECTED %s\n", message.c_str());
    return;
  }
  ++errors_;
  if (errors_ <= static_cast<uint64_t>(options_.max_violations)) std::printf("ERROR %s\n", message.c_str());
  if (failure_.empty()) failure_ = message;
}

void Harness::info(const std::string& message) {
  if (options_.verbose) std::printf("INFO %s\n", message.c_str());
}

void Harness::fail_now() { throw TestFailure(failure_); }

void Harness::sample_core() {
  // Flops reset by an internal synchronized reset that starts low see no
  // edge, so outputs are defined only after the first clock edge in reset.
  if (cycle_ < reset_grace_) return;
  for (int ch = 0; ch < kChannels; ++ch) {
    phy_[ch]->sample(cycle_);
    up_[ch]->sample(cycle_);
  }
  if (forced_clk_req_) {
    clock_source_->sample(cycle_, forced_req_, forced_code_);
  } else {
    clock_source_->sample(cycle_, io_->clk_req(), io_->clk_req_freq());
  }
  tracker_->sample(cycle_);
  if (io_->tset_load()) take_load();
  for (auto* o : observers_) o->on_cycle_end(cycle_);
}

// The models switch after the commands of the load cycle, which the old set
// still governs. A load outside an apply of start_apply() is left to the test
// that wrote TSET_CTRL itself.
void Harness::take_load() {
  if (!apply_running_) {
    info("timing-set load in cycle " + std::to_string(cycle_) + " outside a harness apply");
    return;
  }
  if (++apply_.loads > 1) {
    error("second timing-set load of one apply in cycle " + std::to_string(cycle_));
    return;
  }
  apply_.load_cycle = cycle_;
  for (int ch = 0; ch < kChannels; ++ch) {
    device_[ch]->load(cycle_);
    phy_[ch]->set_timing(apply_.after);
  }
}

void Harness::drive_core() {
  for (int ch = 0; ch < kChannels; ++ch) {
    phy_[ch]->drive(cycle_);
    up_[ch]->drive(cycle_);
  }
}

// The clock source changes clk_ack and clk_freq between edges. An output
// change due exactly at a clk edge is moved one femtosecond later.
void Harness::advance_edge() {
  uint64_t source = clock_source_->next_event_fs();
  if (source == next_clk_edge_fs_) {
    clock_source_->postpone(1);
    source += 1;
  }
  if (source < next_clk_edge_fs_ && source < next_pclk_edge_fs_) {
    time_fs_ = std::max(time_fs_, source);
    context_->time(time_fs_ / 1000);
    clock_source_->fire();
    top_->eval();
    check_assertions();
    dump_trace();
    return;
  }

  uint64_t t = std::min(next_clk_edge_fs_, next_pclk_edge_fs_);
  bool clk_edge = t == next_clk_edge_fs_;
  bool pclk_edge = t == next_pclk_edge_fs_;
  bool clk_rise = clk_edge && !io_->clk();
  bool pclk_rise = pclk_edge && !io_->pclk();
  time_fs_ = t;

  if (clk_rise) sample_core();
  if (pclk_rise && !apb_reset_) apb_->sample();

  context_->time(t / 1000);
  if (clk_edge) io_->set_clk(!io_->clk());
  if (pclk_edge) io_->set_pclk(!io_->pclk());
  top_->eval();
  check_assertions();

  if (clk_rise) {
    ++cycle_;
    start_cycle_clock();
    drive_core();
  }
  if (pclk_rise) ++pclk_cycle_;
  if (pclk_rise && !apb_reset_) apb_->drive();
  if (clk_rise || pclk_rise) {
    top_->eval();
    check_assertions();
  }
  dump_trace();

  if (clk_rise) next_clk_edge_fs_ = t + clk_period_fs_ / 2;
  if (clk_edge && !clk_rise) {
    last_fall_fs_ = t;
    next_clk_edge_fs_ = change_pending_ ? pending_rise_fs_ : t + clk_period_fs_ / 2;
  }
  if (pclk_edge) next_pclk_edge_fs_ += options_.pclk_ps * 1000 / 2;
}

// Trace time is kept in picoseconds, so a change within the picosecond of the
// last dump shows at the next one.
void Harness::dump_trace() {
#if VM_TRACE
  uint64_t ps = time_fs_ / 1000;
  if (vcd_ && (!dumped_ || ps > last_dump_ps_)) {
    vcd_->dump(ps);
    last_dump_ps_ = ps;
    dumped_ = true;
  }
#endif
}

// A rising edge that ends a clock change starts the first cycle at the new
// period. The models see the stop between the last cycle of the old clock,
// sampled at this edge, and the first of the new one.
void Harness::start_cycle_clock() {
  if (change_pending_ && time_fs_ == pending_rise_fs_) {
    FreqChange change;
    change.cycle = cycle_;
    change.time_fs = time_fs_;
    change.from = clk_code_;
    change.to = pending_code_;
    change.stopped_fs = pending_rise_fs_ - nominal_rise_fs_;
    freq_log_.push_back(change);
    std::printf("clock code %u -> %u in cycle %llu at %.3f ns, stopped %.3f ns\n", change.from, change.to,
                static_cast<unsigned long long>(change.cycle), double(change.time_fs) / 1e6,
                double(change.stopped_fs) / 1e6);
    if (change.stopped_fs) {
      for (int ch = 0; ch < kChannels; ++ch) phy_[ch]->clock_stopped(nominal_rise_fs_, pending_rise_fs_);
    }
    clk_code_ = pending_code_;
    clk_period_fs_ = clk_period_of(clk_code_);
    change_pending_ = false;
  }
  for (int ch = 0; ch < kChannels; ++ch) phy_[ch]->set_clock(cycle_, time_fs_, clk_period_fs_ / 2, clk_code_);
}

uint64_t Harness::change_clock(unsigned code, uint64_t stop_fs) {
  uint64_t period = clk_period_of(code);
  if (!period) {
    error("clock change to code " + std::to_string(code) + ", which has no clock");
    return next_clk_edge_fs_;
  }
  if (change_pending_) {
    error("clock change to code " + std::to_string(code) + " while another is pending");
    return pending_rise_fs_;
  }
  uint64_t half = clk_period_fs_ / 2;
  uint64_t fall = io_->clk() ? next_clk_edge_fs_ : last_fall_fs_;
  nominal_rise_fs_ = fall + half;
  pending_rise_fs_ = fall + std::max(half, period / 2) + stop_fs;
  pending_code_ = code;
  change_pending_ = true;
  if (!io_->clk()) next_clk_edge_fs_ = pending_rise_fs_;
  return pending_rise_fs_;
}

void Harness::check_assertions() {
  int count = context_->errorCount();
  if (count == assertion_errors_) return;
  int fresh = count - assertion_errors_;
  assertion_errors_ = count;
  if (cycle_ < reset_grace_) {
    std::printf("NOTE %d assertion failures before the first clock edge in reset are not counted\n", fresh);
    return;
  }
  error("cycle " + std::to_string(cycle_) + ": " + std::to_string(fresh) + " assertion failures in the design");
}

void Harness::step(uint64_t cycles) {
  uint64_t target = cycle_ + cycles;
  while (cycle_ < target) {
    advance_edge();
    if (!failure_.empty()) fail_now();
    if (cycle_ >= options_.max_cycles) {
      failure_ = "watchdog: " + std::to_string(options_.max_cycles) + " cycles";
      fail_now();
    }
  }
}

void Harness::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= limit) {
      error("time-out after " + std::to_string(limit) + " cycles waiting for " + what);
      fail_now();
    }
    step();
  }
}

void Harness::wait_pclk(uint64_t cycles) {
  uint64_t target = pclk_cycle_ + cycles;
  while (pclk_cycle_ < target) step();
}

// A core reset abandons the apply in progress, and the device models end
// their update at the device reset that follows.
void Harness::set_core_reset(bool asserted) {
  core_reset_ = asserted;
  io_->set_rst_n(!asserted);
  top_->eval();
  clock_source_->core_reset(asserted);
  if (asserted && apply_running_) {
    apply_.core_reset = true;
    apply_.end_cycle = cycle_;
    apply_.end_fs = time_fs_;
    apply_.steps = tracker_->steps();
    apply_running_ = false;
  }
  for (auto* o : observers_) o->on_core_reset(cycle_, asserted);
}

void Harness::set_apb_reset(bool asserted) {
  apb_reset_ = asserted;
  if (asserted) apb_->reset();
  io_->set_presetn(!asserted);
  top_->eval();
  for (auto* o : observers_) o->on_apb_reset(cycle_, asserted);
}

void Harness::reset_both(uint64_t cycles) {
  set_core_reset(true);
  set_apb_reset(true);
  step(cycles);
  wait_pclk(2);
  set_apb_reset(false);
  set_core_reset(false);
}

bool Harness::apb_write(uint32_t addr, uint32_t data, uint64_t limit) {
  auto op = apb_->write(addr, data);
  char what[64];
  std::snprintf(what, sizeof what, "APB write 0x%04x", addr);
  wait_until([&] { return op->done; }, limit, what);
  return !op->slverr && !op->abandoned;
}

uint32_t Harness::apb_read(uint32_t addr, bool* slverr, uint64_t limit) {
  auto op = apb_->read(addr);
  char what[64];
  std::snprintf(what, sizeof what, "APB read 0x%04x", addr);
  wait_until([&] { return op->done; }, limit, what);
  if (slverr) *slverr = op->slverr || op->abandoned;
  return op->rdata;
}

void Harness::program_ctrl() {
  for (const auto& [addr, value] : regmap::ctrl_writes(cfg_)) {
    if (!apb_write(addr, value)) error("APB write to a control register answered with PSLVERR");
  }
  apply_model_settings();
}

void Harness::write_timing_set(unsigned set, const Timing& timing) {
  for (const auto& [addr, value] : regmap::timing_writes(set, timing)) {
    if (!apb_write(addr, value)) error("APB write to a timing-set register answered with PSLVERR");
  }
}

void Harness::write_freq(unsigned set, unsigned code) {
  auto [addr, value] = regmap::freq_write(set, code);
  if (!apb_write(addr, value)) error("APB write to TIM8 of a timing set answered with PSLVERR");
}

void Harness::start_apply(const Timing& next) { begin_apply(next, tracker_->active_code()); }

void Harness::start_switch(const Timing& next, unsigned code) { begin_apply(next, code); }

// TIM8 is written only where it holds another code, so that an update runs
// on a group without the register.
void Harness::begin_apply(const Timing& next, unsigned code) {
  if (apply_running_) error("timing-set apply started while another runs");
  apply_ = ApplyRecord{};
  apply_.target = (apb_read(LBN_TSET_STATUS) & LBN_TSET_STATUS_ACTIVE_MASK) ? 0 : 1;
  apply_.before = timing_;
  apply_.after = next;
  apply_.code_before = tracker_->active_code();
  apply_.code_after = code;
  apply_.switching = code != apply_.code_before;
  write_timing_set(apply_.target, next);
  if (tracker_->set_code(apply_.target) != code) write_freq(apply_.target, code);

  apply_.apply_cycle = cycle_;
  apply_.apply_fs = time_fs_;
  for (int ch = 0; ch < kChannels; ++ch) device_[ch]->begin_update(next);
  apply_running_ = true;
  if (!apb_write(LBN_TSET_CTRL, (apply_.target << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK)) {
    error("timing-set apply refused");
  }
}

ApplyRecord Harness::finish_apply(uint64_t limit) {
  if (!apply_running_) {
    error("no timing-set apply to finish");
    return apply_;
  }
  uint64_t start = cycle_;
  uint32_t status = 0;
  while (true) {
    status = apb_read(LBN_TSET_STATUS);
    bool busy = (status & LBN_TSET_STATUS_BUSY_MASK) != 0;
    bool active = (status & LBN_TSET_STATUS_ACTIVE_MASK) != 0;
    bool refused = (status & LBN_TSET_STATUS_REFUSED_MASK) != 0;
    apply_.busy_seen |= busy;
    if (!busy && (active == (apply_.target == 1) || refused)) break;
    if (cycle_ - start >= limit) {
      error("time-out after " + std::to_string(limit) + " cycles waiting for the timing-set apply");
      fail_now();
    }
  }
  apply_.end_cycle = cycle_;
  apply_.end_fs = time_fs_;
  apply_.apply_to_done_ns = double(apply_.end_fs - apply_.apply_fs) / 1e6;
  apply_.refused = (status & LBN_TSET_STATUS_REFUSED_MASK) != 0;
  apply_.lock_late = (status & LBN_TSET_STATUS_LOCK_LATE_MASK) != 0;
  if (tracker_->steps().req_rise > apply_.apply_cycle) apply_.steps = tracker_->steps();
  apply_.steps.busy_low = cycle_;

  std::string span = "between the APPLY write in cycle " + std::to_string(apply_.apply_cycle) +
                     " and BUSY seen low in cycle " + std::to_string(cycle_);
  if (apply_.refused && !apply_.switching) error("timing-set update refused " + span);
  if (apply_.refused && apply_.loads) error("timing-set load in a refused switch " + span);
  if (!apply_.refused && apply_.loads == 0) error("no timing-set load " + span);
  // A clock change of the post-reset handshake may come before the request.
  uint64_t request = std::max(apply_.apply_cycle, apply_.steps.req_rise);
  for (const auto& change : freq_log_) {
    if (change.cycle <= request || change.from == change.to) continue;
    if (!apply_.switching || apply_.refused) {
      error("clock changed from code " + std::to_string(change.from) + " to " + std::to_string(change.to) +
            " in cycle " + std::to_string(change.cycle) + " in a timing-set " +
            (apply_.refused ? "switch that was refused" : "update"));
    }
  }
  if (apply_.switching && !apply_.refused && clk_code_ != apply_.code_after) {
    error("clock code " + std::to_string(clk_code_) + " in force after the switch to code " +
          std::to_string(apply_.code_after) + " " + span);
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    apply_.channel[ch] = apply_.refused ? device_[ch]->cancel_update() : device_[ch]->end_update();
  }
  apply_running_ = false;
  if (!apply_.refused) timing_ = apply_.after;
  apply_model_settings();
  return apply_;
}

ApplyRecord Harness::apply_timing_set(const Timing& next, uint64_t limit) {
  start_apply(next);
  return finish_apply(limit);
}

ApplyRecord Harness::switch_timing_set(const Timing& next, unsigned code, uint64_t limit) {
  start_switch(next, code);
  return finish_apply(limit);
}

void Harness::check_apply_writes(const ApplyRecord& record) {
  for (int ch = 0; ch < kChannels; ++ch) {
    for (unsigned addr : record.channel[ch].missing) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "ch%d: mode register 0x%02x not written by the timing-set update before BUSY fell in cycle %llu",
                    ch, addr, static_cast<unsigned long long>(record.end_cycle));
      error(text);
    }
  }
}

void Harness::start_init() {
  reset_both();
  program_fill_rows();
}

namespace {

int pick(std::mt19937_64& rng, int low, int high) { return low + static_cast<int>(rng() % (high - low + 1)); }

// A legal set no shorter than the device table. RL, WL and tWR stay, because
// the device keeps its mode registers until the next initialization.
Timing random_timing(std::mt19937_64& rng, const Timing& base) {
  Timing t = base;
  t.t_rcd_rd = pick(rng, base.t_rcd_rd, base.t_rcd_rd + 5);
  t.t_rcd_wr = pick(rng, base.t_rcd_wr, base.t_rcd_wr + 6);
  t.t_rp = pick(rng, base.t_rp, base.t_rp + 5);
  t.t_ras = pick(rng, base.t_ras, base.t_ras + 7);
  t.t_rc = std::max(base.t_rc, t.t_ras + t.t_rp) + pick(rng, 0, 4);
  t.t_rrd = pick(rng, base.t_rrd, base.t_rrd + 3);
  t.t_faw = std::max(base.t_faw, 4 * t.t_rrd) + pick(rng, 0, 8);
  t.t_wtr = pick(rng, base.t_wtr, base.t_wtr + 3);
  t.t_rtp = pick(rng, base.t_rtp, base.t_rtp + 3);
  t.t_rtrs = pick(rng, base.t_rtrs, base.t_rtrs + 2);
  t.t_rrefd = pick(rng, base.t_rrefd, base.t_rrefd + 4);
  t.t_mrd = pick(rng, base.t_mrd, base.t_mrd + 3);
  t.t_xp = pick(rng, base.t_xp, base.t_xp + 3);
  t.t_rfc_pb = pick(rng, base.t_rfc_pb, base.t_rfc_pb + 40);
  t.t_rfc_ab = pick(rng, base.t_rfc_ab, base.t_rfc_ab + 40);
  t.t_rfm_pb = pick(rng, base.t_rfm_pb, base.t_rfm_pb + 40);
  t.t_xs = pick(rng, base.t_xs, base.t_xs + 40);
  t.t_refi_pb = pick(rng, base.t_refi_pb - 60, base.t_refi_pb);
  t.t_refi = 8 * t.t_refi_pb + pick(rng, 0, 6);
  return t;
}

}  // namespace

// +random_timing picks a set from the seed and +tim_<field>=N sets one
// field. The set is applied once the channels are idle after initialization.
void Harness::apply_timing_overrides() {
  Timing timing = timing_;
  if (options_.has("random_timing")) {
    std::mt19937_64 rng(options_.seed * 7919 + 11);
    timing = random_timing(rng, timing_);
  }
  for (const auto& f : timing_fields()) {
    std::string name = std::string("tim_") + f.name;
    if (options_.has(name)) timing.*(f.timing) = static_cast<int>(options_.get(name, timing.*(f.timing)));
  }
  bool changed = false;
  for (const auto& f : timing_fields()) changed |= timing.*(f.timing) != timing_.*(f.timing);
  if (!changed) return;

  ApplyRecord record = apply_timing_set(timing, 50000);
  std::printf("timing set %c applied at cycle %llu: %s\n", record.target ? 'B' : 'A',
              static_cast<unsigned long long>(cycle_), timing_text(timing).c_str());
  check_apply_writes(record);
  if (!failure_.empty()) fail_now();
}

// +cfg_<field>=N sets one controller field once the channels are idle, and
// +random_ctrl picks the queue and page settings from the seed.
void Harness::apply_ctrl_overrides() {
  CtrlCfg cfg = cfg_;
  if (options_.has("random_ctrl")) {
    std::mt19937_64 rng(options_.seed * 6007 + 5);
    cfg.page_idle_close = pick(rng, 0, 255);
    cfg.streak_max = pick(rng, 0, 15);
    cfg.drain_max = pick(rng, 1, 63);
    cfg.wq_high_mark = pick(rng, 2, 32);
    cfg.wq_low_mark = pick(rng, 0, cfg.wq_high_mark - 1);
    cfg.wq_age_max = pick(rng, 16, 1023);
    cfg.turn_max = pick(rng, 0, 31);
    cfg.qos_en = pick(rng, 0, 1);
    cfg.qos_run_max = pick(rng, 0, 15);
  }
  for (const auto& f : ctrl_fields()) {
    std::string name = std::string("cfg_") + f.name;
    if (options_.has(name)) cfg.*(f.ctrl) = static_cast<int>(options_.get(name, cfg.*(f.ctrl)));
  }
  bool changed = false;
  for (const auto& f : ctrl_fields()) changed |= cfg.*(f.ctrl) != cfg_.*(f.ctrl);
  if (!changed) return;
  std::printf("controller settings:");
  for (const auto& f : ctrl_fields()) std::printf(" %s=%d", f.name, cfg.*(f.ctrl));
  std::printf("\n");
  cfg_ = cfg;
  program_ctrl();
}

void Harness::program_fill_rows() {
  // the APB side answers PSLVERR until it has seen the core leave reset
  bool written = false;
  for (int attempt = 0; attempt < 8 && !written; ++attempt) {
    written = apb_write(LBN_FILL_ROWS, fill_rows_);
    if (!written) wait_pclk(4);
  }
  if (!written) error("fill-row register write answered with PSLVERR after the resets");
}

void Harness::bring_up(uint64_t limit) {
  start_init();
  finish_init(limit);
  apply_timing_overrides();
  apply_ctrl_overrides();
  if (options_.has("temp")) {
    auto rate = static_cast<TempRate>(options_.get("temp", TEMP_1X));
    for (int ch = 0; ch < kChannels; ++ch) phy_[ch]->set_temp_rate(rate);
  }
}

void Harness::finish_init(uint64_t limit) {
  wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (up_[ch]->init_busy()) return false;
        }
        return true;
      },
      limit, "up_init_busy to fall on every channel");
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!device_[ch]->initialized()) error("ch" + std::to_string(ch) + ": upstream opened before device init ended");
  }

  // Fill writes still on their way to the device land within a few cycles,
  // or after a refresh of their bank, which at TEMP_RATE_4X often falls here.
  step(32);
  uint64_t fill_limit = cycle_ + 1024;
  auto fill_landed = [&] {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (!device_[ch]->fill_check(std::min(fill_rows_, 64u)).empty()) return false;
    }
    return true;
  };
  while (build_.ecc && cycle_ < fill_limit && !fill_landed()) step(16);
  for (int ch = 0; ch < kChannels; ++ch) {
    if (build_.ecc) {
      std::string fill = device_[ch]->fill_check(std::min(fill_rows_, 64u));
      if (!fill.empty()) error("ch" + std::to_string(ch) + ": initialization fill: " + fill);
    }
  }
  if (!failure_.empty()) fail_now();
}

bool Harness::training_idle() const {
  for (int ch = 0; ch < kChannels; ++ch) {
    if (phy_[ch]->training_busy()) return false;
  }
  return true;
}

bool Harness::all_idle() const {
  for (int ch = 0; ch < kChannels; ++ch) {
    if (!up_[ch]->idle() || phy_[ch]->reads_in_flight()) return false;
  }
  return true;
}

void Harness::drain(uint64_t limit, const std::string& what) {
  wait_until([&] { return all_idle(); }, limit, what);
  step(64);
}

void Harness::final_checks() {
  for (int ch = 0; ch < kChannels; ++ch) up_[ch]->check_quiescent();
  if (!failure_.empty()) fail_now();
}

void Harness::print_summary() {
  for (int ch = 0; ch < kChannels; ++ch) {
    const UpstreamStats& u = up_[ch]->stats();
    const DeviceStats& d = device_[ch]->stats();
    if (!u.reads && !u.writes && !d.act) continue;
    std::printf(
        "ch%d reads %llu writes %llu latency min %llu avg %.1f max %llu | ACT %llu RD lines %llu WR lines %llu "
        "REFpb %llu REFab %llu RFMpb %llu max refresh debt %d max RFM count %d | bytes checked %llu unchecked %llu\n",
        ch, static_cast<unsigned long long>(u.read_done), static_cast<unsigned long long>(u.write_done),
        static_cast<unsigned long long>(u.read_done ? u.latency_min : 0),
        u.read_done ? double(u.latency_sum) / double(u.read_done) : 0.0,
        static_cast<unsigned long long>(u.latency_max), static_cast<unsigned long long>(d.act),
        static_cast<unsigned long long>(d.read_lines), static_cast<unsigned long long>(d.write_lines),
        static_cast<unsigned long long>(d.ref_pb), static_cast<unsigned long long>(d.ref_ab),
        static_cast<unsigned long long>(d.rfm), d.max_refresh_debt, d.max_rfm_count,
        static_cast<unsigned long long>(u.checked_bytes), static_cast<unsigned long long>(u.unchecked_bytes));
    if (u.class_latency[1].empty()) continue;
    for (int cls = 0; cls < 2; ++cls) {
      LatencySummary l = summarize_latency(u.class_latency[cls]);
      std::printf("ch%d %s reads %llu latency mean %.1f p99 %llu max %llu\n", ch, cls ? "critical" : "ordinary",
                  static_cast<unsigned long long>(l.count), l.mean, static_cast<unsigned long long>(l.p99),
                  static_cast<unsigned long long>(l.max));
    }
  }
}

}  // namespace lbn
