#include <cstdio>
#include <functional>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

namespace {

// one write and one read of a line on channel 0, with a fault armed on the read
ReadDone write_then_read(Harness& h, uint32_t line, const std::function<void()>& arm) {
  Upstream& up = h.up(0);
  DeviceModel& device = h.device(0);
  uint64_t writes_before = device.stats().write_lines;
  up.push(write_op(h.rng(), line));
  h.wait_until([&] { return up.idle() && device.stats().write_lines > writes_before; }, 5000, "write to the device");
  h.step(20);
  ReadDone result;
  bool done = false;
  up.on_read_done = [&](const ReadDone& r) {
    result = r;
    done = true;
  };
  arm();
  up.push(read_op(line));
  h.wait_until([&] { return done; }, 5000, "read data");
  up.on_read_done = nullptr;
  h.drain(5000, "quiet channel");
  return result;
}

}  // namespace

// The harness checks must fire: a corrupted read word is reported, a
// corrected one is not.
LBN_TEST(harness_selftest) {
  h.bring_up();
  bool ecc = h.build().ecc;

  // one flipped data bit: corrected with ECC, a mismatch without
  h.expect_error("read data mismatch");
  h.expect_error("error flag on line");
  write_then_read(h, make_line(2, 1, 0), [&] { h.phy(0).flip_read_bits(3, {17}); });
  uint64_t single = h.expected_error_count("read data mismatch") + h.expected_error_count("error flag on line");
  if (ecc && single) h.error("single-bit error was not corrected");
  if (!ecc && !single) h.error("flipped data bit not caught by the harness");

  // two flipped bits of one word: flagged with ECC, a mismatch without
  write_then_read(h, make_line(3, 2, 1), [&] { h.phy(0).flip_read_bits(5, {2, 40}); });
  uint64_t after_double = h.expected_error_count("read data mismatch") + h.expected_error_count("error flag on line");
  if (after_double == single) h.error("double-bit error not caught by the harness");

  std::printf("harness_selftest: single-bit %s, double-bit caught (%llu reports)\n",
              ecc ? "corrected" : "caught", static_cast<unsigned long long>(after_double - single));
}
