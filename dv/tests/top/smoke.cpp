#include <cstdio>

#include "harness.h"
#include "test_registry.h"
#include "traffic.h"

using namespace lbn;

LBN_TEST(smoke) {
  h.bring_up();
  Upstream& up = h.up(0);
  DeviceModel& device = h.device(0);
  uint32_t line = make_line(h.fill_rows() > 1 ? 1 : 0, 3, 2);

  // write, then wait for the response and for the line to reach the device
  UpOp write = write_op(h.rng(), line);
  uint64_t writes_before = device.stats().write_lines;
  up.push(write);
  h.wait_until([&] { return up.idle(); }, 5000, "write response");
  h.wait_until([&] { return device.stats().write_lines > writes_before; }, 5000, "write reaching the device");
  h.step(20);

  LineData stored = device.read_line(line);
  for (int w = 0; w < kLineWords; ++w) {
    if (stored.word[w] != write.data[w]) {
      char text[128];
      std::snprintf(text, sizeof text, "device word %d holds %016llx, written %016llx", w,
                    static_cast<unsigned long long>(stored.word[w]), static_cast<unsigned long long>(write.data[w]));
      h.error(text);
    }
  }

  // read it back from the device
  uint64_t reads_before = device.stats().read_lines;
  ReadDone result;
  bool done = false;
  up.on_read_done = [&](const ReadDone& r) {
    result = r;
    done = true;
  };
  up.push(read_op(line));
  h.wait_until([&] { return done; }, 5000, "read data");
  h.drain(5000, "quiet channel");
  if (device.stats().read_lines == reads_before) h.error("the read did not reach the device");
  if (result.error) h.error("read returned with the error flag");
  if (up.stats().read_done != 1 || up.stats().write_done != 1) h.error("completions do not match requests");
  std::printf("smoke: write and read of line 0x%06x, read latency %llu cycles\n", line,
              static_cast<unsigned long long>(result.first_beat_cycle - result.req_cycle));
}
