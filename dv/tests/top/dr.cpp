#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// reads to the other banks, so that reads stay eligible and writes wait
void push_background(TopEnv& env, int ch, unsigned bank, unsigned row, int count) {
  for (int i = 0; i < count; ++i) {
    unsigned other = (bank + 1 + static_cast<unsigned>(i) % (kBanks - 1)) % kBanks;
    env.push(ch, env.make_read(make_line(row, other, static_cast<unsigned>(i) % 4)));
  }
}

void check_all_checked(Harness& h, TopEnv& env, int ch, const char* name) {
  const TxnStats& stats = env.model().stats(ch);
  std::printf("%s: %llu reads, %llu writes, %llu bytes checked, %llu unknown\n", name,
              static_cast<unsigned long long>(stats.reads_done), static_cast<unsigned long long>(stats.writes),
              static_cast<unsigned long long>(stats.bytes_checked),
              static_cast<unsigned long long>(stats.bytes_unknown));
  if (!stats.bytes_checked || stats.bytes_unknown) h.error(std::string(name) + ": returned bytes left unchecked");
}

}  // namespace

// A partial write to the line of write W, sent 0 to 15 cycles after W, so
// that its insert falls in every cycle around W's grant; then a read linked to
// it and a third write to the line.
LBN_TEST(dr1_insert_grant) {
  TopEnv env(h);
  env.bring_up();
  const int ch = 0;
  unsigned rows = std::min(64u, env.data_rows());
  int sequences = 0;
  for (int loaded = 0; loaded < 2; ++loaded) {
    for (int gap = 0; gap < 16; ++gap) {
      for (int partial_first = 0; partial_first < 2; ++partial_first) {
        unsigned bank = static_cast<unsigned>(sequences % kBanks);
        unsigned row = 1 + static_cast<unsigned>(sequences / kBanks) % (rows - 1);
        uint32_t line = make_line(row, bank, static_cast<unsigned>(gap % 4));
        if (loaded) push_background(env, ch, bank, row, 6);
        env.push(ch, partial_first ? env.make_write(line, 0xffffffff00000000ull, 0x00000000ffffffffull, gap)
                                   : env.make_write(line, ~0ull, ~0ull, gap));
        env.push(ch, env.make_write(line, 0x00ff00ff00ff00ffull, 0));
        env.push(ch, env.make_read(line));
        env.push(ch, env.make_write(line));
        env.push(ch, env.make_read(line));
        env.wait_quiet(10000, "insert-at-grant sequence to complete");
        ++sequences;
      }
    }
  }
  env.finish();
  check_all_checked(h, env, ch, "dr1_insert_grant");
}

// Full W1, a read forwarded from it, full W2, then reads and writes that must
// all see the newest write; then a random stress on a few lines.
LBN_TEST(dr2_newest_write) {
  TopEnv env(h);
  uint64_t ops = static_cast<uint64_t>(h.options().get("ops", 2000));
  env.bring_up();
  const int ch = 0;
  unsigned rows = std::min(64u, env.data_rows());
  for (int i = 0; i < 24; ++i) {
    unsigned bank = static_cast<unsigned>(i % kBanks);
    unsigned row = 2 + static_cast<unsigned>(i) % (rows - 2);
    uint32_t line = make_line(row, bank, static_cast<unsigned>(i % 4));
    if (i % 2) push_background(env, ch, bank, row, 8);
    env.push(ch, env.make_write(line));
    env.push(ch, env.make_read(line));
    env.push(ch, env.make_write(line));
    env.push(ch, env.make_read(line));
    env.push(ch, env.make_write(line, 0x0000ffff0000ffffull, 0xff00000000000000ull));
    env.push(ch, env.make_read(line));
    env.push(ch, env.make_write(line));
    env.push(ch, env.make_read(line));
    env.wait_quiet(10000, "newest-write sequence to complete");
  }

  // same-line stress with backpressure on every channel
  std::vector<std::unique_ptr<MixedSource>> sources;
  for (int c = 0; c < kChannels; ++c) {
    sources.push_back(std::make_unique<MixedSource>(env, h.options().seed * 7919 + c, ops, 2));
    MixedSource* source = sources.back().get();
    source->reuse_percent = 85;
    source->hot_lines = 4;
    source->read_percent = 50;
    source->gap_max = 1;
    Upstream& up = h.up(c);
    up.rdata_ready_percent = 70;
    up.wrsp_ready_percent = 70;
    up.wbeat_gap_percent = 25;
    up.generator = [source](UpOp& op) { return source->next(op); };
  }
  h.wait_until(
      [&] {
        for (auto& source : sources) {
          if (!source->done()) return false;
        }
        return env.quiet();
      },
      static_cast<uint64_t>(h.options().get("limit", 150 * ops + 20000)), "same-line stress to complete");
  env.finish();
  check_all_checked(h, env, ch, "dr2_newest_write");
}

// A write whose data beats come late while the write it coalesces with, or
// the earlier write it depends on, is otherwise free to drain.
LBN_TEST(dr3_late_beats) {
  TopEnv env(h);
  env.bring_up();
  const int ch = 0;
  unsigned rows = std::min(64u, env.data_rows());
  const int count = static_cast<int>(h.options().get("sequences", 32));
  for (int i = 0; i < count; ++i) {
    unsigned bank = static_cast<unsigned>(i % kBanks);
    uint32_t line = make_line(3 + static_cast<unsigned>(i) % (rows - 3), bank, static_cast<unsigned>(i / 8) % 4);
    int delay = 8 + (i * 13) % 57;
    UpOp late;
    switch (i % 3) {
      case 0: late = env.make_write(line); break;
      case 1: late = env.make_write(line, 0x00000000ffff0000ull, 0xffffffff00000000ull); break;
      default: late = env.make_write(line, 0, 0); break;
    }
    if (i % 4 == 3) {
      // the first write is the late one
      env.push_late(ch, env.make_write(line, 0xff00ff00ff00ff00ull, ~0ull), delay);
      env.push(ch, late);
    } else {
      env.push(ch, env.make_write(line));
      env.push_late(ch, late, delay);
    }
    env.push(ch, env.make_read(line));
    if (i % 2) env.push(ch, env.make_write(line, 0x1, 0x8000000000000000ull));
    env.push(ch, env.make_read(line));
    env.wait_quiet(20000, "late-beat sequence to complete");
  }
  env.finish();
  check_all_checked(h, env, ch, "dr3_late_beats");
}
