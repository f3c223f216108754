#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

// The patrol scrubber over the first row with single-bit errors that it must
// write back corrected, an uncorrectable word that it only logs, and writes
// to the row while it runs; then a single-bit error corrected on an upstream
// read, and the error log and its clear.
LBN_TEST(cov_scrub) {
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("cov_scrub needs a build with ECC");
    return;
  }
  env.bring_up();
  const std::vector<int> channels = {0, 3, 6};
  const uint32_t fixed_a = make_line(0, 1, 1);
  const uint32_t fixed_b = make_line(0, 4, 1);
  const uint32_t broken = make_line(0, 6, 2);
  const uint32_t read_fixed = make_line(60, 2, 0);

  // known contents, then errors planted behind the controller
  for (int ch : channels) {
    for (uint32_t line : {fixed_a, fixed_b, broken, read_fixed}) env.push(ch, env.make_write(line));
  }
  env.wait_quiet(20000, "writes before the errors");
  h.wait_until([&] { return env.credits_home(); }, 4000, "writes to reach the device");
  for (int ch : channels) {
    DeviceModel& device = h.device(ch);
    plant_error(device, fixed_a, 3, {17});
    plant_error(device, fixed_b, 12, {60});
    plant_error(device, broken, 9, {2, 40});
    plant_error(device, read_fixed, 5, {33});
    env.model().allow_error(ch, broken, 2);
    uint32_t window = LBN_CHN(ch);
    env.write_reg(window + LBN_CHN_IRQ_ENABLE,
                  LBN_CHN_IRQ_ECC_SBE_MASK | LBN_CHN_IRQ_ECC_DBE_MASK | LBN_CHN_IRQ_SCRUB_FIX_MASK);
  }

  // scrubbing with writes and reads to other lines of the row
  h.cfg().scrub_en = 1;
  h.cfg().scrub_interval = 24;
  env.write_ctrl();
  for (int i = 0; i < 40; ++i) {
    uint32_t line = make_line(0, static_cast<unsigned>(i) % kBanks, static_cast<unsigned>(i / kBanks) % 4);
    if (line == fixed_a || line == fixed_b || line == broken) continue;
    for (int ch : channels) {
      env.push(ch, i % 3 ? env.make_write(line, ~0ull, i % 2 ? ~0ull : 0x00ff00ff00ff00ffull) : env.make_read(line));
    }
  }
  uint64_t start = h.cycle();
  h.wait_until(
      [&] {
        if ((h.cycle() - start) % 256) return false;
        for (int ch : channels) {
          uint32_t status = h.apb_read(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS);
          uint32_t want = LBN_CHN_IRQ_SCRUB_FIX_MASK | LBN_CHN_IRQ_ECC_DBE_MASK;
          if ((status & want) != want) return false;
        }
        return true;
      },
      60000, "scrub corrections and the uncorrectable log");
  env.wait_quiet(20000, "traffic during the scrub");
  h.step(2000);
  h.wait_until([&] { return env.credits_home(); }, 4000, "corrections to reach the device");
  h.cfg().scrub_en = 0;
  env.write_ctrl();

  for (int ch : channels) {
    DeviceModel& device = h.device(ch);
    std::string who = "ch" + std::to_string(ch) + ": ";
    for (uint32_t line : {fixed_a, fixed_b}) {
      LineData stored = device.read_line(line);
      for (int w = 0; w < kLineWords; ++w) {
        if (ecc_classify(stored.word[w], stored.check[w]) != 0) {
          h.error(who + "line " + hex(line) + " word " + std::to_string(w) + " still has an error after the scrub");
        }
      }
    }
    uint32_t window = LBN_CHN(ch);
    uint32_t count = env.read_reg(window + LBN_CHN_ECC_COUNT);
    if ((count & LBN_CHN_ECC_COUNT_SBE_MASK) < 2 || (count >> LBN_CHN_ECC_COUNT_DBE_SHIFT) < 1) {
      h.error(who + "ECC_COUNT reads " + hex(count) + " after two single-bit errors and one uncorrectable word");
    }
    uint32_t first = env.read_reg(window + LBN_CHN_ECC_FIRST);
    if (!(first & LBN_CHN_ECC_VALID_MASK) || (first & LBN_CHN_ECC_ADDR_MASK) != fixed_a ||
        (first & LBN_CHN_ECC_DBE_MASK)) {
      h.error(who + "ECC_FIRST reads " + hex(first) + ", expected the single-bit error of " + hex(fixed_a));
    }
    uint32_t status = env.read_reg(window + LBN_CHN_IRQ_STATUS);
    if (!(status & LBN_CHN_IRQ_ECC_SBE_MASK)) h.error(who + "ECC_SBE not set");
    if (!h.io().irq()) h.error(who + "irq low with scrub causes set and enabled");

    // a single-bit error corrected on the way upstream
    env.write_reg(window + LBN_CHN_LOG_CTRL, LBN_CHN_LOG_CTRL_CLEAR_MASK);
    env.write_reg(window + LBN_CHN_IRQ_STATUS, ~0u);
    bool flagged = true;
    h.up(ch).on_read_done = [&](const ReadDone& done) { flagged = done.error; };
    env.push(ch, env.make_read(read_fixed));
    env.wait_quiet(20000, "read of a line with a single-bit error");
    h.up(ch).on_read_done = nullptr;
    if (flagged) h.error(who + "a corrected single-bit error returned with the error flag");
    uint32_t last = env.read_reg(window + LBN_CHN_ECC_LAST);
    if (!(last & LBN_CHN_ECC_VALID_MASK) || (last & LBN_CHN_ECC_ADDR_MASK) != read_fixed) {
      h.error(who + "ECC_LAST reads " + hex(last) + " after the upstream read of " + hex(read_fixed));
    }
    if (!(env.read_reg(window + LBN_CHN_IRQ_STATUS) & LBN_CHN_IRQ_ECC_SBE_MASK)) {
      h.error(who + "ECC_SBE not set by the upstream read");
    }

    // A read corrects only what it returns, so the line is written again.
    env.push(ch, env.make_write(read_fixed));
    env.wait_quiet(20000, "rewrite of the line with a single-bit error");

    // clear
    env.write_reg(window + LBN_CHN_LOG_CTRL, LBN_CHN_LOG_CTRL_CLEAR_MASK);
    env.write_reg(window + LBN_CHN_IRQ_STATUS, ~0u);
    env.write_reg(window + LBN_CHN_IRQ_ENABLE, 0);
    for (uint32_t offset : {LBN_CHN_ECC_FIRST, LBN_CHN_ECC_LAST, LBN_CHN_ECC_COUNT, LBN_CHN_IRQ_STATUS}) {
      uint32_t value = env.read_reg(window + offset);
      if (value) h.error(who + "offset " + hex(offset) + " reads " + hex(value) + " after the clear");
    }
  }
  h.step(4);
  if (h.io().irq()) h.error("irq high after every cause was cleared");
  env.finish();
}
