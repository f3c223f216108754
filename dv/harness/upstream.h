#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <unordered_map>
#include <vector>

#include "dut_io.h"
#include "lbn_types.h"
#include "observer.h"
#include "report.h"

namespace lbn {

// one upstream operation; mask bits enable bytes (1 = written)
struct UpOp {
  bool write = false;
  // latency-critical class, carried by reads
  bool critical = false;
  uint32_t addr = 0;
  std::array<uint64_t, kLineWords> data{};
  std::array<uint64_t, 2> mask{~0ull, ~0ull};
  int gap = 0;
  // idle cycles before each write beat is offered, -1 for the random knobs
  std::array<int, 2> beat_gap{-1, -1};
};

struct ShadowLine {
  std::array<uint8_t, kLineBytes> byte{};
  std::array<uint64_t, 2> known{};
};

// Expected line contents in request order. A line that no accepted write has
// touched since the last core reset takes its contents from base.
class Shadow {
 public:
  std::function<ShadowLine(uint32_t)> base;
  std::function<bool(uint32_t)> refilled;

  ShadowLine get(uint32_t line) const;
  void write(const UpOp& op);
  void forget_all();
  size_t size() const { return lines_.size(); }

 private:
  std::unordered_map<uint32_t, ShadowLine> lines_;
};

struct ReadDone {
  uint32_t addr = 0;
  unsigned tag = 0;
  uint64_t req_cycle = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  bool error = false;
  bool critical = false;
};

// request accepted to first beat, over the reads of one class
struct LatencySummary {
  uint64_t count = 0;
  double mean = 0.0;
  uint64_t p99 = 0;
  uint64_t max = 0;
};

LatencySummary summarize_latency(std::vector<uint32_t> latencies);

struct UpstreamStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t read_done = 0;
  uint64_t write_done = 0;
  uint64_t error_beats = 0;
  uint64_t checked_bytes = 0;
  uint64_t unchecked_bytes = 0;
  uint64_t dropped = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_max = 0;
  uint64_t latency_min = ~0ull;
  // every completed read's latency, by class (0 ordinary, 1 critical)
  std::array<std::vector<uint32_t>, 2> class_latency;
};

class Upstream {
 public:
  Upstream(int ch, Reporter& reporter, DutIo& io, const std::vector<Observer*>& observers, uint64_t seed);

  // traffic
  void push(const UpOp& op) { pending_.push_back(op); }
  std::function<bool(UpOp&)> generator;
  std::function<void(const ReadDone&)> on_read_done;

  // knobs
  int rdata_ready_percent = 100;
  int wrsp_ready_percent = 100;
  int wbeat_gap_percent = 0;
  int wbeat_gap_max = 3;
  bool allow_read_error = false;
  // an offered request stays valid while up_init_busy is high, so it can be
  // taken in the first cycle the port opens
  bool offer_while_busy = true;
  uint64_t read_timeout = 50000;

  Shadow shadow;

  // per cycle
  void sample(uint64_t cycle);
  void drive(uint64_t cycle);

  bool idle() const;
  size_t pending_count() const { return pending_.size(); }
  bool init_busy() const { return busy_; }
  size_t outstanding_reads() const { return reads_.size(); }
  size_t outstanding_writes() const { return writes_.size(); }
  int read_credits() const { return read_credits_; }
  int write_credits() const { return write_credits_; }
  const UpstreamStats& stats() const { return stats_; }

  // credits all home and nothing outstanding
  void check_quiescent();

 private:
  struct OutstandingRead {
    uint32_t addr = 0;
    bool critical = false;
    uint64_t req_cycle = 0;
    uint64_t first_beat_cycle = 0;
    ShadowLine expected;
    bool beat0 = false;
    bool error = false;
  };

  struct OutstandingWrite {
    uint32_t addr = 0;
    uint64_t req_cycle = 0;
  };

  struct PendingBeat {
    Beat data;
    uint64_t mask = 0;
    unsigned tag = 0;
    unsigned index = 0;
    int gap = 0;
  };

  bool take_next(UpOp& op);
  int pick_tag(std::vector<bool>& busy);
  void drop_all(uint64_t cycle);
  void read_beat(uint64_t cycle, const UpReadBeat& beat);
  void write_response(uint64_t cycle, unsigned tag);
  void error(uint64_t cycle, const std::string& text);

  int ch_;
  Reporter& reporter_;
  DutIo& io_;
  const std::vector<Observer*>& observers_;
  std::mt19937_64 rng_;

  std::deque<UpOp> pending_;
  bool offer_valid_ = false;
  UpOp offer_;
  UpReq offer_req_;
  int gap_ = 0;

  std::deque<PendingBeat> beats_;
  bool beat_valid_ = false;

  bool rdata_ready_ = false;
  bool wrsp_ready_ = false;
  bool busy_ = true;
  bool busy_seen_ = false;

  int read_credits_ = kReadCredits;
  int write_credits_ = kWriteCredits;
  std::vector<bool> read_tag_busy_ = std::vector<bool>(kTags, false);
  std::vector<bool> write_tag_busy_ = std::vector<bool>(kTags, false);
  std::map<unsigned, OutstandingRead> reads_;
  std::map<unsigned, OutstandingWrite> writes_;
  std::deque<unsigned> write_order_;
  int line_in_progress_ = -1;

  // valid held against backpressure
  bool rdata_held_ = false;
  UpReadBeat rdata_last_;
  bool wrsp_held_ = false;
  unsigned wrsp_last_ = 0;

  UpstreamStats stats_;
};

}  // namespace lbn
