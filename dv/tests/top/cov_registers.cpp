#include <array>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct Register {
  const char* name;
  uint32_t addr;
  uint32_t reset;
  uint32_t writable;
};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// every field mask of the header, per register
uint32_t timing_mask(unsigned index) {
  switch (index) {
    case 4:
      return LBN_TIM4_T_XP_MASK | LBN_TIM4_T_RDDATA_EN_MASK | LBN_TIM4_T_WRDATA_MASK | LBN_TIM4_T_RDLAT_MAX_MASK;
    case 5:
      return LBN_TIM5_T_RFC_PB_MASK | LBN_TIM5_T_RFC_AB_MASK;
    case 6:
      return LBN_TIM6_T_RFM_PB_MASK | LBN_TIM6_T_XS_MASK;
    case 7:
      return LBN_TIM7_T_REFI_PB_MASK | LBN_TIM7_T_REFI_MASK;
    case 8:
      return LBN_TIM8_FREQ_MASK;
    default:
      return ~0u;
  }
}

constexpr unsigned kTimingRegs = 9;
const uint32_t kTimingReset[kTimingRegs] = {LBN_TIM0_RESET, LBN_TIM1_RESET, LBN_TIM2_RESET,
                                            LBN_TIM3_RESET, LBN_TIM4_RESET, LBN_TIM5_RESET,
                                            LBN_TIM6_RESET, LBN_TIM7_RESET, LBN_TIM8_RESET};

// The post-reset clock handshake has ended once the channels are up, and with the
// harness clock source the reset code stays in force.
constexpr uint32_t kTsetStatusIdle = LBN_TSET_STATUS_RESET | LBN_TSET_STATUS_CLK_READY_MASK;

constexpr uint32_t kIrqEnableWritable = LBN_IRQ_TSET_DONE_MASK | LBN_IRQ_PSTATE_DONE_MASK |
                                        LBN_IRQ_TSET_REFUSED_MASK | LBN_IRQ_TSET_LOCK_LATE_MASK |
                                        LBN_IRQ_CHANNEL_MASK;

class RegisterCheck {
 public:
  explicit RegisterCheck(Harness& h) : h_(h) {}

  uint32_t read(uint32_t addr, bool want_error = false) {
    bool slverr = false;
    uint32_t value = h_.apb_read(addr, &slverr);
    if (slverr != want_error) {
      h_.error("read of " + hex(addr) + (want_error ? " was answered OKAY" : " was answered PSLVERR"));
    }
    ++reads_;
    return value;
  }

  void write(uint32_t addr, uint32_t value, bool want_error = false) {
    bool okay = h_.apb_write(addr, value);
    if (okay == want_error) {
      h_.error("write of " + hex(value) + " to " + hex(addr) +
               (want_error ? " was answered OKAY" : " was answered PSLVERR"));
    }
    ++writes_;
  }

  void expect(uint32_t addr, uint32_t want, const std::string& what) {
    uint32_t seen = read(addr);
    if (seen != want) h_.error(what + " reads " + hex(seen) + ", expected " + hex(want));
  }

  int reads() const { return reads_; }
  int writes() const { return writes_; }

 private:
  Harness& h_;
  int reads_ = 0;
  int writes_ = 0;
};

uint32_t id_value(const Build& build) {
  return (LBN_ID_RESET & (LBN_ID_VERSION_MASK | LBN_ID_CHANNELS_MASK)) | (build.ecc ? LBN_ID_ECC_EN_MASK : 0) |
         (build.guard ? LBN_ID_GUARD_EN_MASK : 0) | (build.rfm ? LBN_ID_RFM_EN_MASK : 0) |
         (build.counters ? LBN_ID_COUNTERS_EN_MASK : 0);
}

}  // namespace

// Reset values, writable fields, reserved bits, unmapped and read-only
// addresses, timing-set writes and applies, interrupts and the channel
// counters against the device model's command counts.
LBN_TEST(cov_registers) {
  TopEnv env(h);
  env.bring_up();
  RegisterCheck regs(h);
  const Build& build = h.build();

  // group registers after reset
  const std::vector<Register> group = {
      {"REF_CTRL", LBN_REF_CTRL, LBN_REF_CTRL_RESET,
       LBN_REF_CTRL_REF_EN_MASK | LBN_REF_CTRL_REF_PB_EN_MASK | LBN_REF_CTRL_POSTPONE_MAX_MASK |
           LBN_REF_CTRL_PULLIN_MAX_MASK | LBN_REF_CTRL_EARLY_DEBT_MASK},
      {"RFM_CTRL", LBN_RFM_CTRL, LBN_RFM_CTRL_RESET,
       LBN_RFM_CTRL_RFM_EN_MASK | LBN_RFM_CTRL_THRESHOLD_MASK | LBN_RFM_CTRL_REF_DECREMENT_MASK},
      {"SCHED_CTRL", LBN_SCHED_CTRL, LBN_SCHED_CTRL_RESET,
       LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_MASK | LBN_SCHED_CTRL_STREAK_MAX_MASK | LBN_SCHED_CTRL_DRAIN_MAX_MASK |
           LBN_SCHED_CTRL_TURN_MAX_MASK},
      {"WQ_CTRL", LBN_WQ_CTRL, LBN_WQ_CTRL_RESET,
       LBN_WQ_CTRL_HIGH_MARK_MASK | LBN_WQ_CTRL_LOW_MARK_MASK | LBN_WQ_CTRL_AGE_MAX_MASK},
      {"PD_CTRL", LBN_PD_CTRL, LBN_PD_CTRL_RESET,
       LBN_PD_CTRL_PD_EN_MASK | LBN_PD_CTRL_SR_EN_MASK | LBN_PD_CTRL_PD_IDLE_MASK},
      {"SR_IDLE", LBN_SR_IDLE, LBN_SR_IDLE_RESET, LBN_SR_IDLE_SR_IDLE_MASK},
      {"SCRUB_CTRL", LBN_SCRUB_CTRL, LBN_SCRUB_CTRL_RESET,
       LBN_SCRUB_CTRL_SCRUB_EN_MASK | LBN_SCRUB_CTRL_INTERVAL_MASK},
      {"DFI_CTRL", LBN_DFI_CTRL, LBN_DFI_CTRL_RESET, LBN_DFI_CTRL_RD_TIMEOUT_MASK},
      {"QOS_CTRL", LBN_QOS_CTRL, LBN_QOS_CTRL_RESET, LBN_QOS_CTRL_PRIO_EN_MASK | LBN_QOS_CTRL_RUN_MAX_MASK},
      {"TSET_CTRL", LBN_TSET_CTRL, LBN_TSET_CTRL_RESET, LBN_TSET_CTRL_SELECT_MASK},
      {"FREQ_CTRL", LBN_FREQ_CTRL, LBN_FREQ_CTRL_RESET,
       LBN_FREQ_CTRL_ACCEPT_MAX_MASK | LBN_FREQ_CTRL_LOCK_MAX_MASK},
      {"PSTATE_REQ", LBN_PSTATE_REQ, LBN_PSTATE_REQ_RESET, LBN_PSTATE_REQ_STATE_MASK},
      {"IRQ_ENABLE", LBN_IRQ_ENABLE, LBN_IRQ_ENABLE_RESET, kIrqEnableWritable},
  };
  regs.expect(LBN_ID, id_value(build), "ID");
  regs.expect(LBN_FILL_ROWS, h.fill_rows(), "FILL_ROWS after the harness wrote it");
  for (const Register& r : group) regs.expect(r.addr, r.reset, std::string(r.name) + " after reset");
  regs.expect(LBN_TSET_STATUS, kTsetStatusIdle, "TSET_STATUS after reset");
  regs.expect(LBN_IRQ_STATUS, LBN_IRQ_STATUS_RESET, "IRQ_STATUS after reset");
  uint32_t pstate = regs.read(LBN_PSTATE_STATUS);
  if ((pstate & LBN_PSTATE_STATUS_TARGET_MASK) != 0) h.error("PSTATE_STATUS target is not active after reset");
  for (unsigned set = 0; set < 2; ++set) {
    for (unsigned index = 0; index < kTimingRegs; ++index) {
      regs.expect(LBN_TSET(set) + 4 * index, kTimingReset[index],
                  std::string("timing set ") + char('A' + set) + " TIM" + std::to_string(index) + " after reset");
    }
  }

  // Reserved bits are written as ones around the reset value, which must
  // read back unchanged, so the controller keeps its settings.
  for (const Register& r : group) {
    if (r.addr == LBN_TSET_CTRL || r.addr == LBN_PSTATE_REQ) continue;
    regs.write(r.addr, r.reset | ~r.writable);
    regs.expect(r.addr, r.reset, std::string(r.name) + " with its reserved bits written");
  }

  // fields that change no timing of the device, each written all ones and all zeros
  const std::vector<Register> free_fields = {
      {"SCHED_CTRL", LBN_SCHED_CTRL, LBN_SCHED_CTRL_RESET,
       LBN_SCHED_CTRL_PAGE_IDLE_CLOSE_MASK | LBN_SCHED_CTRL_STREAK_MAX_MASK | LBN_SCHED_CTRL_DRAIN_MAX_MASK |
           LBN_SCHED_CTRL_TURN_MAX_MASK},
      {"SR_IDLE", LBN_SR_IDLE, LBN_SR_IDLE_RESET, LBN_SR_IDLE_SR_IDLE_MASK},
      {"SCRUB_CTRL", LBN_SCRUB_CTRL, LBN_SCRUB_CTRL_RESET, LBN_SCRUB_CTRL_INTERVAL_MASK},
      {"IRQ_ENABLE", LBN_IRQ_ENABLE, LBN_IRQ_ENABLE_RESET, kIrqEnableWritable},
      {"FREQ_CTRL", LBN_FREQ_CTRL, LBN_FREQ_CTRL_RESET,
       LBN_FREQ_CTRL_ACCEPT_MAX_MASK | LBN_FREQ_CTRL_LOCK_MAX_MASK},
      {"FILL_ROWS", LBN_FILL_ROWS, h.fill_rows(), LBN_FILL_ROWS_ROWS_MASK},
      {"QOS_CTRL", LBN_QOS_CTRL, LBN_QOS_CTRL_RESET, LBN_QOS_CTRL_PRIO_EN_MASK | LBN_QOS_CTRL_RUN_MAX_MASK},
  };
  for (const Register& r : free_fields) {
    regs.write(r.addr, r.writable);
    regs.expect(r.addr, r.writable, std::string(r.name) + " written with ones");
    regs.write(r.addr, 0);
    regs.expect(r.addr, 0, std::string(r.name) + " written with zeros");
    regs.write(r.addr, r.reset);
  }

  // read-only registers take writes without effect
  regs.write(LBN_ID, 0);
  regs.expect(LBN_ID, id_value(build), "ID after a write");
  regs.write(LBN_TSET_STATUS, ~0u);
  regs.expect(LBN_TSET_STATUS, kTsetStatusIdle, "TSET_STATUS after a write");
  regs.write(LBN_PSTATE_STATUS, 0);

  // unmapped addresses
  const std::vector<uint32_t> unmapped = {0x0004, 0x0038, 0x004C, 0x0058, 0x0068, 0x00A4, 0x00FC, 0x0100, 0x0FFC,
                                          LBN_CHN(3) + 0x50, LBN_CHN(7) + 0xFC,
                                          0x1800, 0x4000, 0xFFFC};
  for (uint32_t addr : unmapped) {
    uint32_t value = regs.read(addr, true);
    if (value) h.error("read of unmapped " + hex(addr) + " returned " + hex(value));
    regs.write(addr, ~0u, true);
  }

  // Address bits 1:0 are ignored.
  regs.expect(LBN_SCHED_CTRL + 2, LBN_SCHED_CTRL_RESET, "SCHED_CTRL at a byte offset");

  // timing sets: the active one refuses writes, the other one takes them
  regs.write(LBN_TSET(0) + LBN_TIM4, 9, true);
  regs.expect(LBN_TSET(0) + LBN_TIM4, LBN_TIM4_RESET, "active set A TIM4 after a refused write");
  for (unsigned index = 0; index < kTimingRegs; ++index) {
    regs.write(LBN_TSET(1) + 4 * index, kTimingReset[index] | ~timing_mask(index));
    regs.expect(LBN_TSET(1) + 4 * index, kTimingReset[index], "set B TIM" + std::to_string(index));
  }

  // apply set B with the done interrupt enabled, then apply A again
  regs.write(LBN_IRQ_ENABLE, LBN_IRQ_TSET_DONE_MASK);
  for (unsigned target : {1u, 0u}) {
    regs.write(LBN_TSET_CTRL, (target << LBN_TSET_CTRL_SELECT_SHIFT) | LBN_TSET_CTRL_APPLY_MASK);
    auto refused = h.apb().write(LBN_TSET(target ^ 1) + LBN_TIM4, LBN_TIM4_RESET);
    auto status = h.apb().read(LBN_TSET_STATUS);
    h.wait_until([&] { return status->done; }, 20000, "TSET_STATUS read during the apply");
    if ((status->rdata & LBN_TSET_STATUS_BUSY_MASK) && !refused->slverr) {
      h.error("a timing-set write was accepted while the apply ran");
    }
    h.wait_until([&] { return !(h.apb_read(LBN_TSET_STATUS) & LBN_TSET_STATUS_BUSY_MASK); }, 50000,
                 "timing-set apply");
    regs.expect(LBN_TSET_STATUS, kTsetStatusIdle | target, "TSET_STATUS after the apply");
    regs.expect(LBN_TSET_CTRL, target, "TSET_CTRL after the apply");
    if (!(regs.read(LBN_IRQ_STATUS) & LBN_IRQ_TSET_DONE_MASK)) h.error("TSET_DONE not set after the apply");
    h.step(4);
    if (!h.io().irq()) h.error("irq low with TSET_DONE set and enabled");
    regs.write(LBN_IRQ_STATUS, LBN_IRQ_TSET_DONE_MASK);
    if (regs.read(LBN_IRQ_STATUS) & LBN_IRQ_TSET_DONE_MASK) h.error("TSET_DONE not cleared by its W1C write");
    h.step(4);
    if (h.io().irq()) h.error("irq high after the only cause was cleared");
  }
  regs.write(LBN_IRQ_ENABLE, LBN_IRQ_ENABLE_RESET);

  // channel windows after reset
  uint32_t irq_bits = LBN_CHN_IRQ_RD_FAULT_MASK | LBN_CHN_IRQ_PROTO_ERR_MASK;
  if (build.ecc) irq_bits |= LBN_CHN_IRQ_ECC_SBE_MASK | LBN_CHN_IRQ_ECC_DBE_MASK | LBN_CHN_IRQ_SCRUB_FIX_MASK;
  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t window = LBN_CHN(ch);
    std::string who = "ch" + std::to_string(ch) + " ";
    regs.expect(window + LBN_CHN_IRQ_STATUS, 0, who + "CHN_IRQ_STATUS");
    regs.expect(window + LBN_CHN_IRQ_ENABLE, 0, who + "CHN_IRQ_ENABLE");
    regs.expect(window + LBN_CHN_ECC_FIRST, 0, who + "CHN_ECC_FIRST");
    regs.expect(window + LBN_CHN_ECC_LAST, 0, who + "CHN_ECC_LAST");
    regs.expect(window + LBN_CHN_ECC_COUNT, 0, who + "CHN_ECC_COUNT");
    regs.expect(window + LBN_CHN_PROTO_LOG, 0, who + "CHN_PROTO_LOG");
    regs.expect(window + LBN_CHN_LOG_CTRL, 0, who + "CHN_LOG_CTRL");
    regs.expect(window + LBN_CHN_CNT_CTRL, build.counters ? LBN_CHN_CNT_CTRL_RESET : 0, who + "CHN_CNT_CTRL");
    regs.write(window + LBN_CHN_IRQ_ENABLE, ~0u);
    regs.expect(window + LBN_CHN_IRQ_ENABLE, irq_bits, who + "CHN_IRQ_ENABLE written with ones");
    regs.write(window + LBN_CHN_IRQ_ENABLE, 0);
    regs.write(window + LBN_CHN_IRQ_STATUS, ~0u);
    regs.expect(window + LBN_CHN_IRQ_STATUS, 0, who + "CHN_IRQ_STATUS after a W1C write of ones");
    regs.write(window + LBN_CHN_LOG_CTRL, LBN_CHN_LOG_CTRL_CLEAR_MASK);
  }

  // Counters run over random traffic on every channel with refresh off, so
  // that each count equals the device model's own count of the window.
  h.cfg().ref_en = 0;
  env.write_ctrl();
  for (int ch = 0; ch < kChannels; ++ch) {
    regs.write(LBN_CHN(ch) + LBN_CHN_CNT_CTRL, LBN_CHN_CNT_CTRL_ENABLE_MASK | LBN_CHN_CNT_CTRL_CLEAR_MASK);
  }
  std::array<DeviceStats, kChannels> before;
  for (int ch = 0; ch < kChannels; ++ch) before[ch] = h.device(ch).stats();
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int ch = 0; ch < kChannels; ++ch) {
    sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 31 + ch, 150, 16));
    MixedSource* source = sources.back().get();
    h.up(ch).generator = [source](UpOp& op) { return source->next(op); };
  }
  env.wait_quiet(100000, "counter traffic");
  h.wait_until([&] { return env.credits_home(); }, 4 * static_cast<uint64_t>(h.cfg().wq_age_max) + 1000,
               "every write to reach the device");
  for (int ch = 0; ch < kChannels; ++ch) regs.write(LBN_CHN(ch) + LBN_CHN_CNT_CTRL, 0);
  std::array<DeviceStats, kChannels> stopped;
  for (int ch = 0; ch < kChannels; ++ch) stopped[ch] = h.device(ch).stats();
  h.cfg().ref_en = 1;
  env.write_ctrl();

  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t window = LBN_CHN(ch);
    const DeviceStats& after = stopped[ch];
    std::string who = "ch" + std::to_string(ch) + " ";
    uint32_t act = build.counters ? static_cast<uint32_t>(after.act - before[ch].act) : 0;
    uint32_t reads = build.counters ? static_cast<uint32_t>(after.read_lines - before[ch].read_lines) : 0;
    uint32_t writes = build.counters ? static_cast<uint32_t>(after.write_lines - before[ch].write_lines) : 0;
    uint32_t refreshes = build.counters ? static_cast<uint32_t>(after.ref_pb + after.ref_ab - before[ch].ref_pb -
                                                                before[ch].ref_ab)
                                        : 0;
    uint32_t rfms = build.counters ? static_cast<uint32_t>(after.rfm - before[ch].rfm) : 0;
    regs.expect(window + LBN_CHN_CNT_ACT, act, who + "CHN_CNT_ACT");
    regs.expect(window + LBN_CHN_CNT_RD_LINE, reads, who + "CHN_CNT_RD_LINE");
    regs.expect(window + LBN_CHN_CNT_WR_LINE, writes, who + "CHN_CNT_WR_LINE");
    regs.expect(window + LBN_CHN_CNT_RD_BEAT, 2 * reads, who + "CHN_CNT_RD_BEAT");
    regs.expect(window + LBN_CHN_CNT_WR_BEAT, 2 * writes, who + "CHN_CNT_WR_BEAT");
    regs.expect(window + LBN_CHN_CNT_REF, refreshes, who + "CHN_CNT_REF");
    regs.expect(window + LBN_CHN_CNT_RFM, rfms, who + "CHN_CNT_RFM");
    uint32_t occupancy = regs.read(window + LBN_CHN_CNT_OCC_LO) | regs.read(window + LBN_CHN_CNT_OCC_HI);
    if (build.counters && !occupancy) h.error(who + "CHN_CNT_OCC stayed zero under traffic");
    if (!build.counters && occupancy) h.error(who + "CHN_CNT_OCC is not zero in a build without counters");
    regs.write(window + LBN_CHN_CNT_CTRL, LBN_CHN_CNT_CTRL_CLEAR_MASK);
    h.step(4);
    regs.expect(window + LBN_CHN_CNT_ACT, 0, who + "CHN_CNT_ACT after CLEAR");
    regs.write(window + LBN_CHN_CNT_CTRL, build.counters ? LBN_CHN_CNT_CTRL_RESET : 0);
  }

  env.finish();
  std::printf("cov_registers: %d register reads and %d writes checked\n", regs.reads(), regs.writes());
}
