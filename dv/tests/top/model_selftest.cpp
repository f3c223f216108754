#include <cstdio>
#include <string>
#include <vector>

#include "frfcfs.h"
#include "harness.h"
#include "test_registry.h"
#include "txn_model.h"

using namespace lbn;

namespace {

class CountingReporter : public Reporter {
 public:
  int errors = 0;
  std::string last;
  void violation(int, uint64_t, int, const std::string&, const std::string& rule, const std::string&) override {
    ++errors;
    last = rule;
  }
  void error(const std::string& message) override {
    ++errors;
    last = message;
  }
  void info(const std::string&) override {}
  bool verbose() const override { return false; }
};

Beat pattern(uint64_t seed) {
  Beat beat;
  for (int w = 0; w < kBeatWords; ++w) beat.word[w] = seed * 0x9e3779b97f4a7c15ull + static_cast<uint64_t>(w);
  return beat;
}

Beat merge(const Beat& old, const Beat& data, uint64_t mask) {
  Beat out = old;
  for (int i = 0; i < 64; ++i) {
    if (!((mask >> i) & 1)) continue;
    uint64_t byte = 0xffull << (8 * (i % 8));
    out.word[i / 8] = (out.word[i / 8] & ~byte) | (data.word[i / 8] & byte);
  }
  return out;
}

// A fresh model whose unwritten lines read as zeros, out of init on channel 0.
struct Bench {
  CountingReporter reporter;
  TxnModel model{reporter};
  Bench() {
    model.base = [](int, uint32_t, bool) {
      LineImage image;
      image.known = {~0ull, ~0ull};
      return image;
    };
    model.on_init_busy(0, 0, false);
  }
  void write(uint64_t cycle, unsigned tag, uint32_t line, const Beat& b0, const Beat& b1, uint64_t m0 = ~0ull,
             uint64_t m1 = ~0ull, bool beats = true) {
    model.on_up_req(0, cycle, UpReq{true, false, line, tag});
    if (!beats) return;
    model.on_up_wbeat(0, cycle + 1, tag, 0, b0, m0);
    model.on_up_wbeat(0, cycle + 2, tag, 1, b1, m1);
  }
  void read(uint64_t cycle, unsigned tag, uint32_t line) { model.on_up_req(0, cycle, UpReq{false, false, line, tag}); }
  void beats(uint64_t cycle, unsigned tag, const Beat& b0, const Beat& b1, bool error0 = false) {
    model.on_up_rbeat(0, cycle, UpReadBeat{b0, tag, 0, error0});
    model.on_up_rbeat(0, cycle + 1, UpReadBeat{b1, tag, 1, false});
  }
  void credits(unsigned reads, unsigned writes) { model.on_credit(0, 1000, reads, writes); }
};

struct Check {
  Harness& h;
  int failures = 0;
  void expect(bool ok, const std::string& what) {
    std::printf("model_selftest: %-64s %s\n", what.c_str(), ok ? "ok" : "WRONG");
    if (!ok) {
      ++failures;
      h.error("model self-test: " + what);
    }
  }
};

}  // namespace

// The transaction model and the FR-FCFS policy on hand-made event streams,
// each case either clean or with exactly the fault the model must report.
LBN_TEST(model_selftest) {
  Check check{h};
  const uint32_t line = make_line(3, 2, 1);
  const Beat zero{};
  const Beat a0 = pattern(1);
  const Beat a1 = pattern(2);
  const Beat b0 = pattern(3);
  const Beat b1 = pattern(4);

  {
    Bench bench;
    bench.write(10, 1, line, a0, a1);
    bench.read(11, 5, line);
    bench.beats(30, 5, a0, a1);
    bench.model.on_up_wrsp(0, 31, 1);
    bench.credits(1, 1);
    bench.model.final_check();
    check.expect(bench.reporter.errors == 0, "write then read, data of the write");
  }
  {
    Bench bench;
    bench.write(10, 1, line, a0, a1);
    bench.read(11, 5, line);
    bench.beats(30, 5, zero, a1);
    check.expect(bench.reporter.errors == 1, "read returns stale beat 0");
  }
  {
    Bench bench;
    bench.read(9, 5, line);
    bench.write(10, 1, line, a0, a1);
    bench.beats(30, 5, zero, zero);
    check.expect(bench.reporter.errors == 0, "read accepted before the write sees old data");
  }
  {
    Bench bench;
    uint64_t m0 = 0x00000000ffff00ffull;
    uint64_t m1 = 0xff00000000000000ull;
    bench.write(10, 1, line, a0, a1);
    bench.write(20, 2, line, b0, b1, m0, m1, false);
    bench.read(21, 5, line);
    bench.model.on_up_wbeat(0, 40, 2, 0, b0, m0);
    bench.model.on_up_wbeat(0, 41, 2, 1, b1, m1);
    bench.beats(50, 5, merge(a0, b0, m0), merge(a1, b1, m1));
    check.expect(bench.reporter.errors == 0, "masked write with late beats merged into the read");
    bench.read(60, 6, line);
    bench.beats(70, 6, a0, a1);
    check.expect(bench.reporter.errors == 2, "read that misses the masked bytes");
  }
  {
    Bench bench;
    bench.write(10, 1, line, a0, a1, ~0ull, ~0ull, false);
    bench.read(11, 5, line);
    bench.beats(20, 5, a0, a1);
    check.expect(bench.reporter.errors >= 1, "read returned before the write data arrived");
  }
  {
    Bench bench;
    bench.write(10, 1, line, a0, a1);
    bench.write(13, 2, line, b0, b1);
    bench.model.on_up_wrsp(0, 20, 2);
    check.expect(bench.reporter.errors == 1, "write responses out of request order");
    bench.model.on_up_wrsp(0, 21, 1);
    bench.write(30, 3, line, a0, a1);
    bench.model.on_up_wrsp(0, 32, 3);
    check.expect(bench.reporter.errors == 2, "write response before the second data beat");
  }
  {
    Bench bench;
    bench.read(10, 5, line);
    bench.credits(2, 0);
    check.expect(bench.reporter.errors == 1, "read credits returned beyond 32");
    bench.write(20, 1, line, a0, a1);
    bench.model.on_up_wrsp(0, 30, 1);
    bench.beats(40, 5, zero, zero);
    bench.model.final_check();
    check.expect(bench.reporter.errors == 2, "write credit missing at the end");
  }
  {
    Bench bench;
    bench.read(10, 5, line);
    bench.beats(20, 5, zero, zero);
    bench.beats(30, 5, zero, zero);
    check.expect(bench.reporter.errors >= 1, "second completion of one tag");
    bench.model.on_up_rbeat(0, 40, UpReadBeat{zero, 9, 0, false});
    check.expect(bench.reporter.errors >= 2, "beat for a tag never requested");
  }
  {
    Bench bench;
    bench.read(10, 5, line);
    bench.read(11, 6, line);
    bench.model.on_up_rbeat(0, 20, UpReadBeat{zero, 5, 0, false});
    bench.model.on_up_rbeat(0, 21, UpReadBeat{zero, 6, 0, false});
    check.expect(bench.reporter.errors == 1, "beats of two lines interleaved");
  }
  {
    Bench bench;
    bench.read(10, 5, line);
    bench.beats(20, 5, zero, zero, true);
    check.expect(bench.reporter.errors == 1, "error flag with no injected error");
    bench.read(30, 6, line);
    bench.model.on_dfi_col(0, 32, 0, DfiColEvent{ColCmd{ColOp::RD, 2, 4}, true, line, 0});
    bench.model.expect_dfi_error(0, 3, 2);
    bench.model.on_dfi_rddata(0, 42, zero, 0);
    bench.model.on_dfi_rddata(0, 43, zero, 0);
    bench.beats(45, 6, a0, zero, true);
    check.expect(bench.reporter.errors == 1, "error flag on a beat with a double-bit error");
    bench.read(50, 7, line);
    bench.beats(60, 7, zero, a1);
    check.expect(bench.reporter.errors == 2, "wrong data without the error flag");
  }
  {
    Bench bench;
    bench.model.on_init_busy(0, 5, true);
    bench.read(10, 5, line);
    check.expect(bench.reporter.errors == 1, "request accepted while up_init_busy is high");
  }

  {
    Bench bench;
    bench.model.set_response_timing(true);
    bench.write(10, 1, line, a0, a1);
    bench.model.on_up_wrsp(0, 13, 1);
    check.expect(bench.reporter.errors == 0, "response in the cycle after the second beat");
    bench.write(20, 2, line, a0, a1);
    bench.write(21, 3, line, a0, a1);
    bench.model.on_up_wrsp(0, 23, 2);
    bench.model.on_up_wrsp(0, 24, 3);
    check.expect(bench.reporter.errors == 0, "queued response in the cycle after the previous one");
    bench.write(30, 4, line, a0, a1);
    bench.model.on_up_wrsp(0, 34, 4);
    check.expect(bench.reporter.errors == 1, "response a cycle late with up_wrsp_ready high");
  }
  {
    Bench bench;
    auto read_line = [&](uint64_t cycle, uint32_t addr, Beat first, Beat second, uint64_t check0) {
      bench.model.on_dfi_col(0, cycle, 0, DfiColEvent{ColCmd{ColOp::RD, line_bank(addr), 4 * line_col(addr)}, true,
                                                      addr, 0});
      bench.model.on_dfi_rddata(0, cycle + 10, first, check0);
      bench.model.on_dfi_rddata(0, cycle + 11, second, 0);
    };
    Beat one = zero;
    one.word[1] ^= 1ull << 3;
    Beat other = zero;
    other.word[5] ^= 1ull << 7;
    read_line(10, line, one, other, 0);
    check.expect(bench.model.ecc_count(0) == 1, "corrected words in both beats count one line");
    Beat both = zero;
    both.word[2] ^= 3ull;
    both.word[3] ^= 1ull << 40;
    read_line(30, line, both, zero, 0);
    read_line(50, line, zero, zero, 0xffull << 8);
    check.expect(bench.model.ecc_count(0) == (2u | (2u << 16)), "uncorrectable and poisoned words count per line");
  }

  // FR-FCFS reference cases
  FrFcfsPolicy policy(h.timing(), h.cfg());
  {
    uint32_t a = make_line(5, 3, 0);
    uint32_t m = make_line(9, 3, 1);
    uint32_t hit = make_line(5, 3, 2);
    FrFcfsResult result = policy.run({{0, false, a}, {0, false, m}, {0, false, hit}});
    check.expect(result.acts == 2 && result.read_lines == 3, "A, M, H on one bank takes two ACTs");
    result = policy.run({{0, false, a}, {400, false, m}, {800, false, hit}});
    check.expect(result.acts == 3, "A, M, H far apart takes three ACTs");
  }
  {
    std::vector<FrFcfsRequest> stream;
    for (uint32_t i = 0; i < 512; ++i) stream.push_back({i / 2, false, i});
    FrFcfsResult result = policy.run(stream);
    check.expect(result.acts == 128 && result.utilization() > 0.97, "streaming rows: one ACT per row, full bus");
  }
  {
    std::vector<FrFcfsRequest> stream;
    for (unsigned i = 0; i < 64; ++i) stream.push_back({0, false, make_line(i, 0, 0)});
    FrFcfsResult result = policy.run(stream);
    double slots = static_cast<double>(result.last_slot - result.first_slot);
    check.expect(result.acts == 64 && slots >= 63.0 * h.timing().t_rc, "one bank, new rows: tRC apart");
  }
  std::printf("model_selftest: %d wrong\n", check.failures);
}
