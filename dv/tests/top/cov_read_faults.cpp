#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct FaultCase {
  const char* name;
  std::function<void(PhyModel&)> inject;
  int lines;
  bool partial_write;
};

}  // namespace

// PHY read faults at the top: a lost beat and a late beat on one line, a lost
// beat inside a burst of lines and on the read of a read-modify-write, and a
// stray beat.
// With rd_timeout at 0 and the default odd RL a fault is found at the first
// line it touches, so the lines in flight complete with the error flag and
// every later read of the channel returns correct data.
LBN_TEST(cov_read_faults) {
  TopEnv env(h);
  env.bring_up();
  h.cfg().rd_timeout = 0;
  env.write_ctrl();
  if (h.timing().t_rl % 2 == 0) h.error("cov_read_faults needs an odd RL");

  const std::vector<FaultCase> cases = {
      {"lost beat on one line", [](PhyModel& phy) { phy.drop_read_beat(); }, 1, false},
      {"late beat on one line", [](PhyModel& phy) { phy.delay_read_beat(3); }, 1, false},
      {"lost beat in a burst", [](PhyModel& phy) { phy.drop_read_beat(); }, 6, false},
      {"lost beat of a read-modify-write", [](PhyModel& phy) { phy.drop_read_beat(); }, 1, true},
  };

  int index = 0;
  for (const FaultCase& c : cases) {
    // without ECC a partial write is masked on the DFI and reads nothing
    if (c.partial_write && !h.build().ecc) continue;
    const int ch = index % kChannels;
    const uint32_t window = LBN_CHN(ch);
    Upstream& up = h.up(ch);
    PhyModel& phy = h.phy(ch);
    up.allow_read_error = true;
    env.write_reg(window + LBN_CHN_IRQ_ENABLE, LBN_CHN_IRQ_RD_FAULT_MASK);
    std::printf("cov_read_faults: %s on ch%d\n", c.name, ch);

    // known contents in the device first
    std::vector<uint32_t> lines;
    for (int i = 0; i < c.lines; ++i) {
      lines.push_back(make_line(5 + static_cast<unsigned>(index), static_cast<unsigned>(i) % kBanks,
                                static_cast<unsigned>(i / kBanks) % 4));
      env.push(ch, env.make_write(lines.back()));
    }
    env.wait_quiet(20000, "writes before the fault");
    h.wait_until([&] { return env.credits_home(); }, 4000, "writes to reach the device");

    // the error flag is allowed on every line in flight, and required on the first
    for (uint32_t line : lines) env.model().allow_error(ch, line, 3);
    std::vector<ReadDone> done;
    up.on_read_done = [&](const ReadDone& r) { done.push_back(r); };
    c.inject(phy);
    if (c.partial_write) {
      env.push(ch, env.make_write(lines[0], 0x00000000ffffffffull, ~0ull));
      h.wait_until([&] { return !phy.faults_pending(); }, 10000, "the fault to meet the read-modify-write");
      env.wait_quiet(20000, "read-modify-write after the fault");
      h.wait_until([&] { return env.credits_home(); }, 4000, "merge to reach the device");
      env.push(ch, env.make_read(lines[0]));
    } else {
      for (uint32_t line : lines) env.push(ch, env.make_read(line));
    }
    env.wait_quiet(20000, "reads after the fault");
    up.on_read_done = nullptr;

    if (phy.faults_pending()) h.error(std::string(c.name) + ": the fault was never applied");
    if (done.empty() || !done.front().error) {
      h.error(std::string(c.name) + ": the first line read after the fault has no error flag");
    }
    uint32_t status = env.read_reg(window + LBN_CHN_IRQ_STATUS);
    if (!(status & LBN_CHN_IRQ_RD_FAULT_MASK)) h.error(std::string(c.name) + ": RD_FAULT not set");
    h.step(4);
    if (!h.io().irq()) h.error(std::string(c.name) + ": irq low with RD_FAULT set and enabled");
    env.write_reg(window + LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_RD_FAULT_MASK);
    env.write_reg(window + LBN_CHN_IRQ_ENABLE, 0);
    h.step(4);
    if (h.io().irq()) h.error(std::string(c.name) + ": irq high after RD_FAULT was cleared");

    // fresh lines read clean afterwards
    for (int i = 0; i < 4; ++i) {
      uint32_t line = make_line(40 + static_cast<unsigned>(index), static_cast<unsigned>(i), 1);
      env.push(ch, env.make_write(line));
      env.push(ch, env.make_read(line));
    }
    env.wait_quiet(20000, "clean traffic after the fault");
    up.allow_read_error = false;
    ++index;
  }

  // A stray beat with no read outstanding is a fault with nothing to complete.
  const int ch = 7;
  env.write_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_RD_FAULT_MASK);
  h.phy(ch).stray_read_beat();
  h.wait_until([&] { return !h.phy(ch).faults_pending(); }, 20000, "stray beat");
  h.step(200);
  if (!(env.read_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS) & LBN_CHN_IRQ_RD_FAULT_MASK)) {
    h.error("stray beat: RD_FAULT not set");
  }
  env.push(ch, env.make_read(make_line(9, 2, 3)));
  env.wait_quiet(20000, "a read after the stray beat");

  h.cfg().rd_timeout = 64;
  env.write_ctrl();
  env.finish();
}
