#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "harness.h"
#include "upstream.h"

namespace lbn {

inline UpOp read_op(uint32_t line, int gap = 0) {
  UpOp op;
  op.write = false;
  op.addr = line;
  op.gap = gap;
  return op;
}

inline UpOp write_op(std::mt19937_64& rng, uint32_t line, bool partial = false, int gap = 0) {
  UpOp op;
  op.write = true;
  op.addr = line;
  op.gap = gap;
  for (auto& w : op.data) w = rng();
  if (partial) {
    op.mask = {rng() & rng(), rng() | rng()};
    if (rng() % 4 == 0) op.mask[rng() % 2] = 0;
  }
  return op;
}

// Class bit of each request. It has a generator of its own and draws nothing
// at a share of 0, so that the addresses and data of a source stay the same
// whatever the share.
class ClassSource {
 public:
  explicit ClassSource(uint64_t seed) : rng_(seed) {}

  int critical_percent = 0;

  bool next() { return critical_percent > 0 && static_cast<int>(rng_() % 100) < critical_percent; }

 private:
  std::mt19937_64 rng_;
};

// Random reads and writes over rows [0, rows) of every bank. A share of the
// requests reuse a recent line, so that requests meet on one line.
class RandomTraffic {
 public:
  RandomTraffic(uint64_t seed, uint64_t count, unsigned rows)
      : rng_(seed), classes_(seed * 7919 + 13), remaining_(count), rows_(rows ? rows : 1) {}

  int read_percent = 60;
  int partial_percent = 20;
  int reuse_percent = 20;
  int gap_max = 2;
  // share of requests, reads and writes alike, with the class bit set
  int critical_percent = 0;

  bool next(UpOp& op) {
    if (!remaining_) return false;
    --remaining_;
    uint32_t line;
    if (!recent_.empty() && static_cast<int>(rng_() % 100) < reuse_percent) {
      line = recent_[rng_() % recent_.size()];
    } else {
      line = make_line(static_cast<unsigned>(rng_() % rows_), static_cast<unsigned>(rng_() % kBanks),
                       static_cast<unsigned>(rng_() % 4));
      if (recent_.size() < 16) {
        recent_.push_back(line);
      } else {
        recent_[rng_() % recent_.size()] = line;
      }
    }
    int gap = gap_max ? static_cast<int>(rng_() % (gap_max + 1)) : 0;
    if (static_cast<int>(rng_() % 100) < read_percent) {
      op = read_op(line, gap);
    } else {
      op = write_op(rng_, line, static_cast<int>(rng_() % 100) < partial_percent, gap);
    }
    classes_.critical_percent = critical_percent;
    op.critical = classes_.next();
    return true;
  }

  bool done() const { return remaining_ == 0; }

 private:
  std::mt19937_64 rng_;
  ClassSource classes_;
  uint64_t remaining_;
  unsigned rows_;
  std::vector<uint32_t> recent_;
};

}  // namespace lbn
