#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

struct Step {
  bool absolute = false;
  bool swept = false;
  uint64_t when = 0;
  char op = 'R';
  uint32_t line = 0;
  uint64_t mask[2] = {0, 0};
  int data = 0;
  std::string expect;
  int number = 0;
};

struct Case {
  std::string name;
  int sweep_from = 0;
  int sweep_to = -1;
  std::vector<Step> steps;
};

// channel register of the patrol scrubber's next line address
constexpr uint32_t kScrubAddr = 0x1Cu;

uint64_t parse_hex64(const std::string& text) { return std::strtoull(text.c_str(), nullptr, 16); }

// the step file of the ordering section of doc/interface.rst, format in its header
std::vector<Case> parse_cases(const std::string& path, std::string& error) {
  std::vector<Case> cases;
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return cases;
  }
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    size_t hash = text.find('#');
    if (hash != std::string::npos) text.resize(hash);
    std::istringstream fields(text);
    std::vector<std::string> f;
    std::string word;
    while (fields >> word) f.push_back(word);
    if (f.empty()) continue;
    std::string where = path + ":" + std::to_string(number) + ": ";
    if (f[0] == "test") {
      Case c;
      c.name = f.size() > 1 ? f[1] : "";
      if (f.size() == 4 && f[2] == "sweep") {
        size_t dots = f[3].find("..");
        c.sweep_from = std::atoi(f[3].substr(0, dots).c_str());
        c.sweep_to = dots == std::string::npos ? -1 : std::atoi(f[3].substr(dots + 2).c_str());
      } else if (f.size() != 2) {
        error = where + "bad test header";
        return {};
      }
      cases.push_back(c);
      continue;
    }
    if (cases.empty() || f.size() != 6 || f[0].size() < 2 || (f[0][0] != '@' && f[0][0] != '+') ||
        f[1].size() != 1 || std::string("RWSEHC").find(f[1][0]) == std::string::npos) {
      error = where + "cannot read \"" + text + "\"";
      return {};
    }
    Step step;
    step.number = number;
    step.absolute = f[0][0] == '@';
    step.swept = f[0][1] == '$';
    step.when = step.swept ? 0 : std::strtoull(f[0].c_str() + 1, nullptr, 10);
    step.op = f[1][0];
    step.line = static_cast<uint32_t>(std::strtoul(f[2].c_str(), nullptr, 16));
    if (f[3] != "-") {
      if (f[3].size() != 32) {
        error = where + "mask needs 32 hex digits";
        return {};
      }
      step.mask[1] = parse_hex64(f[3].substr(0, 16));
      step.mask[0] = parse_hex64(f[3].substr(16, 16));
    }
    step.data = f[4] == "-" ? 0 : std::atoi(f[4].c_str());
    step.expect = f[5] == "-" ? "" : f[5];
    if ((step.op == 'R' || step.op == 'C') && step.expect.size() != kLineWords) {
      error = where + "expectation needs 16 characters";
      return {};
    }
    cases.back().steps.push_back(step);
  }
  if (cases.empty()) error = path + " holds no test";
  return cases;
}

uint8_t pattern_byte(uint32_t line, int i) { return static_cast<uint8_t>((line + static_cast<uint32_t>(i)) & 0xff); }
uint8_t write_byte(int label, int i) { return static_cast<uint8_t>((0x10 * label + i) & 0xff); }

uint64_t expected_word(uint32_t line, char source, int word) {
  uint64_t value = 0;
  for (int b = 0; b < 8; ++b) {
    int i = 8 * word + b;
    uint8_t byte = source == '0' ? pattern_byte(line, i) : write_byte(source - '0', i);
    value |= uint64_t(byte) << (8 * b);
  }
  return value;
}

// Counts write beats taken and remembers the lines that DFI reads named.
class PortWatch : public Observer {
 public:
  uint64_t beats = 0;
  std::vector<std::pair<uint64_t, uint32_t>> reads;
  uint64_t last_column = 0;

  void on_up_wbeat(int ch, uint64_t, unsigned, unsigned, const Beat&, uint64_t) override {
    if (ch == 0) ++beats;
  }
  void on_dfi_col(int ch, uint64_t cycle, int, const DfiColEvent& event) override {
    if (ch != 0) return;
    last_column = cycle;
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    if (read && (event.cmd.col & 3) == 0 && event.line_valid) reads.push_back({cycle, event.line});
  }
};

class Runner {
 public:
  Runner(Harness& h, TopEnv& env, PortWatch& watch) : h_(h), env_(env), watch_(watch) {}

  void run(const Case& c, int value) {
    name_ = c.name + (c.sweep_to >= 0 ? " sweep " + std::to_string(value) : "");
    failures_ = 0;
    env_.bring_up();
    preload(c);
    // The scrubber only moves up through the addresses by itself. A case
    // that needs a lower address sets each one through SCRUB_ADDR.
    std::vector<uint32_t> scrubbed;
    steer_ = false;
    for (const Step& s : c.steps) {
      if (s.op != 'S') continue;
      if (!scrubbed.empty() && s.line <= scrubbed.back()) steer_ = true;
      scrubbed.push_back(s.line);
    }
    if (!scrubbed.empty() && !steer_) position_scrubber(scrubbed.front());

    uint64_t start = h_.cycle();
    uint64_t accepted = start;
    reads_.clear();
    for (const Step& s : c.steps) {
      uint64_t offset = s.swept ? static_cast<uint64_t>(value) : s.when;
      uint64_t due = s.absolute ? start + offset : accepted + offset;
      while (h_.cycle() < due) tick();
      accepted = perform(s);
    }
    while (hold_active()) tick();
    env_.finish();
    check_reads();
    std::printf("order_directed: %-40s %s\n", name_.c_str(), failures_ ? "FAILED" : "ok");
  }

  int failed_cases = 0;

 private:
  void fail(const Step* s, const std::string& text) {
    ++failures_;
    if (failures_ == 1) ++failed_cases;
    h_.error(name_ + (s ? ", line " + std::to_string(s->number) : "") + ": " + text);
  }

  // Lines of the case get pattern 0 with good check bytes, written straight
  // into the device after initialization.
  void preload(const Case& c) {
    preloaded_.clear();
    for (const Step& s : c.steps) preloaded_.insert(s.line);
    for (uint32_t line : preloaded_) {
      for (unsigned k = 0; k < 2; ++k) {
        Beat beat;
        uint64_t check = 0;
        for (int w = 0; w < kBeatWords; ++w) {
          beat.word[w] = expected_word(line, '0', static_cast<int>(k) * kBeatWords + w);
          check |= uint64_t(ecc_check_byte(beat.word[w])) << (8 * w);
        }
        h_.device(0).write_beat(line, k, beat, check, 0);
      }
    }
  }

 public:
  bool preloaded(uint32_t line) const { return preloaded_.count(line) != 0; }

 private:
  // flips bits of stored words, leaving their check bytes
  void plant(uint32_t line, unsigned word, uint64_t flips) {
    LineData stored = h_.device(0).read_line(line);
    stored.word[word] ^= flips;
    unsigned k = word / kBeatWords;
    Beat beat;
    uint64_t check = 0;
    for (int w = 0; w < kBeatWords; ++w) {
      beat.word[w] = stored.word[k * kBeatWords + w];
      check |= uint64_t(stored.check[k * kBeatWords + w]) << (8 * w);
    }
    h_.device(0).write_beat(line, k, beat, check, 0);
  }

  void set_scrub(bool enable, int interval) {
    h_.cfg().scrub_en = enable;
    h_.cfg().scrub_interval = interval;
    scrub_op_ = h_.apb().write(LBN_SCRUB_CTRL, (enable ? LBN_SCRUB_CTRL_SCRUB_EN_MASK : 0) |
                                                   (static_cast<uint32_t>(interval) << LBN_SCRUB_CTRL_INTERVAL_SHIFT));
  }

  // The scrubber visits lines in address order from 0 after reset. It runs
  // slowly until it is a few lines short of the target and is then stopped.
  void position_scrubber(uint32_t target) {
    size_t seen = watch_.reads.size();
    set_scrub(true, 16);
    uint64_t limit = h_.cycle() + 40 * static_cast<uint64_t>(target) + 20000;
    uint32_t last = 0;
    while (h_.cycle() < limit) {
      tick();
      if (watch_.reads.size() > seen) last = watch_.reads.back().second;
      if (watch_.reads.size() > seen && last + 8 >= target) break;
    }
    set_scrub(false, 16);
    while (!scrub_op_->done) tick();
    for (int i = 0; i < 64; ++i) tick();
    if (watch_.reads.size() > seen) last = watch_.reads.back().second;
    if (watch_.reads.size() <= seen || last >= target) {
      fail(nullptr, "the scrubber could not be stopped short of line " + std::to_string(target));
    }
  }

  // The register holds the next patrol line, so the scrubber is stopped
  // before the write and reads the line back as written.
  void steer_scrubber(const Step& s) {
    if (scrub_op_) {
      while (!scrub_op_->done) tick();
    }
    auto write = h_.apb().write(LBN_CHN(0) + kScrubAddr, s.line);
    while (!write->done) tick();
    auto read = h_.apb().read(LBN_CHN(0) + kScrubAddr);
    while (!read->done) tick();
    if (write->slverr || read->slverr) {
      fail(&s, "SCRUB_ADDR access answered with PSLVERR");
      throw TestFailure(h_.failure());
    }
    if (read->rdata != s.line) {
      char text[96];
      std::snprintf(text, sizeof text, "SCRUB_ADDR reads 0x%06x after a write of 0x%06x", read->rdata, s.line);
      fail(&s, text);
    }
  }

  uint64_t perform(const Step& s) {
    Upstream& up = h_.up(0);
    switch (s.op) {
      case 'R':
      case 'W': {
        if (s.op == 'R') {
          env_.push(0, env_.make_read(s.line));
        } else {
          UpOp op = env_.make_write(s.line, s.mask[0], s.mask[1]);
          for (int w = 0; w < kLineWords; ++w) op.data[w] = expected_word(s.line, static_cast<char>('0' + s.data), w);
          if (hold_cycles_ > 0) {
            hold_beats_ = 2 * env_.model().stats(0).writes;
            hold_from_ = 0;
            hold_armed_ = true;
          }
          env_.push(0, op);
        }
        uint64_t before = up.stats().reads + up.stats().writes;
        uint64_t limit = h_.cycle() + 20000;
        while (up.stats().reads + up.stats().writes == before) {
          tick();
          if (h_.cycle() > limit) {
            fail(&s, "request not accepted");
            break;
          }
        }
        if (s.op == 'R') reads_.push_back({h_.cycle() - 1, &s});
        if (s.op == 'W' && hold_armed_) {
          hold_from_ = h_.cycle() - 1;
          hold_until_ = hold_from_ + static_cast<uint64_t>(hold_cycles_);
          hold_cycles_ = 0;
        }
        return h_.cycle() - 1;
      }
      case 'H':
        hold_cycles_ = s.data;
        return h_.cycle();
      case 'E': {
        unsigned beats = 0;
        for (int w = 0; w < kLineWords; ++w) {
          uint64_t bytes = (s.mask[w / kBeatWords] >> (8 * (w % kBeatWords))) & 0xff;
          if (!bytes) continue;
          plant(s.line, static_cast<unsigned>(w), (1ull << 5) | (1ull << 38));
          beats |= 1u << (w / kBeatWords);
        }
        env_.model().allow_error(0, s.line, beats);
        up.allow_read_error = true;
        return h_.cycle();
      }
      case 'S': {
        // The correction reaches the ingress after the scrub read's data is
        // decoded, so the step counts as accepted 16 cycles after the read.
        plant(s.line, 0, 1ull << 9);
        if (steer_) steer_scrubber(s);
        size_t seen = watch_.reads.size();
        set_scrub(true, 1);
        uint64_t limit = h_.cycle() + 20000;
        uint64_t read_cycle = 0;
        while (!read_cycle || h_.cycle() < read_cycle + 16) {
          tick();
          for (size_t i = seen; i < watch_.reads.size() && !read_cycle; ++i) {
            if (watch_.reads[i].second == s.line) read_cycle = watch_.reads[i].first;
          }
          if (h_.cycle() > limit) {
            fail(&s, "the scrubber did not reach the line");
            break;
          }
        }
        set_scrub(false, 1);
        return h_.cycle();
      }
      case 'C':
        check_device(s);
        return h_.cycle();
    }
    return h_.cycle();
  }

  void check_device(const Step& s) {
    uint64_t limit = h_.cycle() + 20000;
    while (!(env_.quiet() && env_.credits_home() && !hold_active() && h_.cycle() > watch_.last_column + 200)) {
      tick();
      if (h_.cycle() > limit) {
        fail(&s, "the channel did not become idle");
        return;
      }
    }
    LineData stored = h_.device(0).read_line(s.line);
    for (int w = 0; w < kLineWords; ++w) {
      char source = s.expect[w];
      int decode = ecc_classify(stored.word[w], stored.check[w]);
      char text[160];
      if (source == 'p') {
        if (decode != 2) {
          std::snprintf(text, sizeof text, "device word %d of line 0x%06x decodes as %s, expected uncorrectable", w,
                        s.line, decode ? "a single-bit error" : "clean");
          fail(&s, text);
        }
        continue;
      }
      uint64_t want = expected_word(s.line, source, w);
      if (stored.word[w] != want || decode != 0) {
        std::snprintf(text, sizeof text, "device word %d of line 0x%06x is %016llx (decode %d), expected %016llx", w,
                      s.line, static_cast<unsigned long long>(stored.word[w]), decode,
                      static_cast<unsigned long long>(want));
        fail(&s, text);
      }
    }
  }

  // every read against the expectation of its step, by request cycle
  void check_reads() {
    const std::vector<TxnReadRecord>& done = env_.model().reads_done(0);
    for (const auto& [cycle, step] : reads_) {
      const TxnReadRecord* record = nullptr;
      for (const TxnReadRecord& r : done) {
        if (r.req_cycle == cycle && r.addr == step->line) record = &r;
      }
      if (!record) {
        fail(step, "no completion found for the read");
        continue;
      }
      // the error flag belongs to the line, so both beats carry it
      bool poisoned = false;
      for (int w = 0; w < 2 * kBeatWords; ++w) poisoned |= step->expect[w] == 'p';
      for (unsigned k = 0; k < 2; ++k) {
        bool flagged = (record->error_mask >> k) & 1;
        if (flagged != poisoned) {
          fail(step, "beat " + std::to_string(k) + (flagged ? " has" : " lacks") + " the error flag");
        }
        for (int w = 0; w < kBeatWords; ++w) {
          char source = step->expect[k * kBeatWords + w];
          if (source == 'p') continue;
          uint64_t want = expected_word(step->line, source, static_cast<int>(k) * kBeatWords + w);
          uint64_t seen = record->data[k].word[w];
          if (seen != want) {
            char text[128];
            std::snprintf(text, sizeof text, "read word %d is %016llx, expected %016llx (source %c)",
                          static_cast<int>(k) * kBeatWords + w, static_cast<unsigned long long>(seen),
                          static_cast<unsigned long long>(want), source);
            fail(step, text);
          }
        }
      }
    }
  }

  bool hold_active() const { return hold_armed_ && (hold_from_ == 0 || h_.cycle() < hold_until_); }

  // One cycle. While a hold is active and the held write's first beat is the
  // next to go, the slice's write-data valid is overridden to low. The held
  // beat is never offered before, so no valid is withdrawn.
  void tick() {
    h_.step();
    if (!hold_armed_) return;
    if (hold_from_ && h_.cycle() >= hold_until_) {
      hold_armed_ = false;
      return;
    }
    if (watch_.beats == hold_beats_) h_.io().set_wdata(0, false, Beat{}, 0);
  }

  Harness& h_;
  TopEnv& env_;
  PortWatch& watch_;
  std::string name_;
  int failures_ = 0;
  std::set<uint32_t> preloaded_;
  std::vector<std::pair<uint64_t, const Step*>> reads_;
  std::shared_ptr<ApbOp> scrub_op_;
  bool steer_ = false;
  int hold_cycles_ = 0;
  bool hold_armed_ = false;
  uint64_t hold_beats_ = 0;
  uint64_t hold_from_ = 0;
  uint64_t hold_until_ = 0;
};

}  // namespace

// The ordering cases of dv/tests/cases/order_directed.txt on channel 0, each
// from a fresh reset and initialization; +only=NAME runs one case.
LBN_TEST(order_directed) {
  if (!h.options().has("fill_rows")) h.set_fill_rows(16);
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("order_directed needs a build with ECC, because it preloads check bytes");
    return;
  }
  std::string error;
  std::string path = h.options().get_string("cases", "dv/tests/cases") + "/order_directed.txt";
  std::vector<Case> cases = parse_cases(path, error);
  if (!error.empty()) {
    h.error(error);
    return;
  }
  PortWatch watch;
  h.add_observer(&watch);
  Runner runner(h, env, watch);

  // preloaded lines read as pattern 0 in the model and in the slice
  auto fill_base = env.model().base;
  env.model().base = [&](int ch, uint32_t line, bool disturbed) {
    if (ch != 0 || !runner.preloaded(line)) return fill_base(ch, line, disturbed);
    LineImage image;
    for (int i = 0; i < kLineBytes; ++i) image.byte[i] = pattern_byte(line, i);
    image.known = {~0ull, ~0ull};
    return image;
  };
  auto slice_base = h.up(0).shadow.base;
  h.up(0).shadow.base = [&, slice_base](uint32_t line) {
    if (!runner.preloaded(line)) return slice_base(line);
    ShadowLine known;
    for (int i = 0; i < kLineBytes; ++i) known.byte[i] = pattern_byte(line, i);
    known.known = {~0ull, ~0ull};
    return known;
  };

  std::string only = h.options().get_string("only", "");
  int runs = 0;
  for (const Case& c : cases) {
    if (!only.empty() && c.name != only) continue;
    int last = c.sweep_to >= 0 ? c.sweep_to : c.sweep_from;
    for (int value = c.sweep_from; value <= last; ++value) {
      try {
        runner.run(c, value);
      } catch (const TestFailure&) {
        std::printf("order_directed: %s stopped: %s\n", c.name.c_str(), h.failure().c_str());
        throw;
      }
      ++runs;
    }
  }
  std::printf("order_directed: %d runs, %d failed\n", runs, runner.failed_cases);
  if (!runs) h.error("no case of " + path + " was run");
}
