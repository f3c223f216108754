#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "frfcfs.h"
#include "harness.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

std::string hex(unsigned value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%03x", value);
  return text;
}

unsigned signature(const Harness& h, unsigned row) {
  unsigned width = std::min(h.build().row_sig_w, 16u);
  return row & ((1u << width) - 1);
}

// Row commands and line starts of one bank on each channel, every line
// placed under the ACT that opened its row.
class BankHistory : public Observer {
 public:
  struct Opening {
    uint64_t act = 0;
    unsigned row = 0;
    uint64_t close = 0;
    bool closed = false;
  };

  struct Line {
    uint64_t cycle = 0;
    uint32_t line = 0;
    int opening = -1;
  };

  struct Channel {
    unsigned bank = 0;
    std::vector<Opening> openings;
    std::vector<Line> lines;
    std::map<uint32_t, uint64_t> accepted;
    std::vector<std::string> disturbances;
    int open = -1;
    uint64_t other_acts = 0;
  };

  explicit BankHistory(const std::array<unsigned, kChannels>& banks) {
    for (int ch = 0; ch < kChannels; ++ch) channel_[ch].bank = banks[ch];
  }

  const Channel& channel(int ch) const { return channel_[ch]; }
  bool open(int ch) const { return channel_[ch].open >= 0; }

  // forgets the rows opened before the traffic under test
  void begin() {
    for (Channel& c : channel_) {
      c.openings.clear();
      c.lines.clear();
      c.open = -1;
      c.other_acts = 0;
    }
    watch_ = true;
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (!req.write) channel_[ch].accepted[req.addr] = cycle;
  }

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    Channel& c = channel_[ch];
    bool ours = cmd.bank == c.bank;
    switch (cmd.op) {
      case RowOp::ACT:
        if (!ours) {
          ++c.other_acts;
          break;
        }
        c.openings.push_back({cycle, cmd.row});
        c.open = static_cast<int>(c.openings.size()) - 1;
        break;
      case RowOp::PRE:
        if (ours) close(c, cycle);
        break;
      case RowOp::PREA:
        close(c, cycle);
        note(c, cycle, "PREA");
        break;
      case RowOp::REFPB:
      case RowOp::RFMPB:
        if (ours) note(c, cycle, row_cmd_text(cmd));
        break;
      case RowOp::REFAB:
      case RowOp::SRE:
        note(c, cycle, row_cmd_text(cmd));
        break;
      default:
        break;
    }
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    (void)slot;
    Channel& c = channel_[ch];
    if (event.cmd.op == ColOp::NOP || event.cmd.bank != c.bank) return;
    if (event.atom == 0 && event.line_valid) c.lines.push_back({cycle, event.line, c.open});
    bool auto_precharge = event.cmd.op == ColOp::RDA || event.cmd.op == ColOp::WRA;
    if (auto_precharge && event.atom == 3) close(c, cycle);
  }

  // ACTs of a row, in order
  std::vector<int> acts_of(int ch, unsigned row) const {
    std::vector<int> found;
    const Channel& c = channel_[ch];
    for (size_t i = 0; i < c.openings.size(); ++i) {
      if (c.openings[i].row == row) found.push_back(static_cast<int>(i));
    }
    return found;
  }

  const Line* served(int ch, uint32_t line) const {
    for (const Line& l : channel_[ch].lines) {
      if (l.line == line) return &l;
    }
    return nullptr;
  }

  // the bank's ACTs from one ACT to another, each with the lines under it
  std::string timeline(int ch, int first, int last, uint64_t base) const {
    const Channel& c = channel_[ch];
    std::string text;
    for (int i = std::max(first, 0); i <= last && i < static_cast<int>(c.openings.size()); ++i) {
      const Opening& o = c.openings[static_cast<size_t>(i)];
      text += "\n    ACT " + hex(o.row) + " at " + relative(o.act, base) + ", lines:";
      for (const Line& l : c.lines) {
        if (l.opening != i) continue;
        text += " col " + std::to_string(line_col(l.line)) + " at " + relative(l.cycle, base);
        auto accepted = c.accepted.find(l.line);
        if (accepted != c.accepted.end()) text += " (accepted " + relative(accepted->second, base) + ")";
      }
      if (o.closed) text += ", closed at " + relative(o.close, base);
    }
    return text;
  }

  static std::string relative(uint64_t cycle, uint64_t base) {
    if (cycle < base) return "c-" + std::to_string(base - cycle);
    return "c+" + std::to_string(cycle - base);
  }

 private:
  void close(Channel& c, uint64_t cycle) {
    if (c.open >= 0) {
      Opening& o = c.openings[static_cast<size_t>(c.open)];
      o.close = cycle;
      o.closed = true;
    }
    c.open = -1;
  }

  void note(Channel& c, uint64_t cycle, const std::string& what) {
    if (watch_) c.disturbances.push_back(what + " at " + std::to_string(cycle));
  }

  std::array<Channel, kChannels> channel_{};
  bool watch_ = false;
};

// ACTs of a bank that the FR-FCFS model gives for the reads accepted by a
// channel, at the cycles they were accepted
uint64_t reference_acts(Harness& h, TopEnv& env, int ch, unsigned bank, uint64_t from, size_t* lines) {
  std::vector<FrFcfsRequest> stream;
  for (const auto& arrival : env.model().arrivals(ch)) {
    if (arrival.cycle < from || line_bank(arrival.addr) != bank) continue;
    stream.push_back({arrival.cycle, arrival.write, arrival.addr});
  }
  FrFcfsResult result = FrFcfsPolicy(h.timing(), h.cfg()).run(stream);
  *lines = stream.size();
  if (result.read_lines + result.write_lines != stream.size()) {
    h.error("ch" + std::to_string(ch) + ": the FR-FCFS model did not finish the requests");
  }
  return result.acts;
}

}  // namespace

// A false hit granted while the bank queue is empty and hits to the open
// row wait. Every channel takes seven reads to bank 7 in consecutive cycles,
// with refresh off and every other setting at its reset value. Rows 0xBBB
// and 0xBBF share their low two bits, the signature of the default build.
LBN_TEST(guard_false_hit_directed) {
  constexpr unsigned kBank = 7;
  const std::array<std::pair<unsigned, unsigned>, 7> kReads = {
      {{0xBB9, 0}, {0xBB9, 1}, {0xBBB, 1}, {0xBBF, 2}, {0xBBB, 0}, {0xBBB, 2}, {0xBBB, 3}}};
  TopEnv env(h);
  std::array<unsigned, kChannels> banks;
  banks.fill(kBank);
  BankHistory history(banks);
  h.add_observer(&history);
  env.bring_up();
  h.cfg().ref_en = 0;
  env.write_ctrl();

  // The first read line after reset returns alone, so one read to bank 0
  // goes first and the case meets the read path in its usual state.
  for (int ch = 0; ch < kChannels; ++ch) env.push(ch, env.make_read(make_line(1, 0, 0)));
  env.wait_quiet(5000, "the first read");
  h.wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (history.open(ch)) return false;
        }
        return env.quiet();
      },
      2000, "bank 7 to close on every channel");
  history.begin();

  uint64_t start = h.cycle();
  for (int ch = 0; ch < kChannels; ++ch) {
    for (const auto& [row, col] : kReads) env.push(ch, env.make_read(make_line(row, kBank, col)));
  }
  env.finish();
  if (signature(h, 0xBBB) != signature(h, 0xBBF) || signature(h, 0xBBB) == signature(h, 0xBB9)) {
    h.error("rows 0xBBB and 0xBBF must share a signature that 0xBB9 does not, as at ROW_SIG_W 2");
  }

  int wrong = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const BankHistory::Channel& c = history.channel(ch);
    std::string who = "ch" + std::to_string(ch) + " bank 7";

    // seven reads in consecutive cycles
    uint64_t c0 = 0;
    bool consecutive = true;
    for (size_t i = 0; i < kReads.size(); ++i) {
      auto found = c.accepted.find(make_line(kReads[i].first, kBank, kReads[i].second));
      if (found == c.accepted.end() || found->second < start) {
        consecutive = false;
        break;
      }
      if (i == 0) c0 = found->second;
      if (found->second != c0 + i) consecutive = false;
    }
    if (!consecutive) {
      h.error(who + ": the seven reads were not accepted in consecutive cycles");
      continue;
    }
    if (!c.disturbances.empty()) h.error(who + ": " + c.disturbances.front() + " during the case");

    // 0xBBB opens second. (0xBB9, 0) and its hit take entries 0 and 1, and
    // (0xBBB, 1) takes entry 2 because entry 0 frees only at its push, so it
    // is the first miss above the scan pointer once the bank queue empties.
    // Its push gives (0xBBF, 2) a false hit, whose grant is cancelled so that
    // it waits as a miss, and no miss is admitted while the three queued hits
    // of 0xBBB are ready (three, below STREAK_MAX). So 0xBBB takes one ACT for
    // its four lines and 0xBBF opens after them.
    std::vector<int> acts_9 = history.acts_of(ch, 0xBB9);
    std::vector<int> acts_b = history.acts_of(ch, 0xBBB);
    std::vector<int> acts_f = history.acts_of(ch, 0xBBF);
    size_t reference_lines = 0;
    uint64_t reference = reference_acts(h, env, ch, kBank, start, &reference_lines);

    std::vector<std::string> faults;
    if (acts_9.size() != 1 || acts_f.size() != 1) {
      faults.push_back(std::to_string(acts_9.size()) + " ACTs of 0xBB9 and " + std::to_string(acts_f.size()) +
                       " of 0xBBF, one each expected");
    }
    if (acts_b.size() != 1) {
      std::string text = "row 0xBBB took " + std::to_string(acts_b.size()) + " ACTs, one expected";
      const BankHistory::Line* late = history.served(ch, make_line(0xBBB, kBank, 2));
      if (late && acts_b.size() > 1 && late->opening != acts_b.front()) {
        text += ": column 2, accepted at " + BankHistory::relative(c.accepted.at(late->line), c0) +
                ", was served after 0xBBF had been opened on a false hit";
      }
      faults.push_back(text);
    }
    if (acts_b.size() == 1) {
      for (unsigned col = 0; col < 4; ++col) {
        const BankHistory::Line* line = history.served(ch, make_line(0xBBB, kBank, col));
        if (!line || line->opening != acts_b.front()) {
          faults.push_back("column " + std::to_string(col) + " of 0xBBB was not served under its ACT");
        }
      }
    }
    if (!acts_b.empty() && !acts_f.empty() && acts_f.front() < acts_b.front()) {
      faults.push_back("0xBBF opened before 0xBBB, so it never met a false hit");
    }
    if (!acts_b.empty() && !acts_f.empty() && acts_f.front() < acts_b.back()) {
      faults.push_back("the miss to 0xBBF was activated while lines of 0xBBB still waited");
    }
    if (c.openings.size() != reference || reference_lines != kReads.size()) {
      faults.push_back(std::to_string(c.openings.size()) + " ACTs of bank 7, the FR-FCFS model gives " +
                       std::to_string(reference) + " for the same arrivals");
    }

    std::printf("guard_false_hit_directed: %s, reads accepted at c to c+6:%s\n", who.c_str(),
                history.timeline(ch, 0, static_cast<int>(c.openings.size()) - 1, c0).c_str());
    if (faults.empty()) continue;
    ++wrong;
    std::string text = who + ": ";
    for (size_t i = 0; i < faults.size(); ++i) text += (i ? "; " : "") + faults[i];
    h.error(text);
  }
  std::printf("guard_false_hit_directed: %d of %d channels served 0xBBB under more than one ACT or out of order\n",
              wrong, kChannels);
}

// Row runs to one bank of every channel, each sent as its first line, a
// miss to the same bank and the run's three other lines. Every row of the
// stream has the same low ROW_SIG_W bits, so each miss has the signature of
// its own run's row and of the next one, and meets a false hit whenever a
// run's row is at the tail. A miss differs from the run rows in bit
// ROW_SIG_W, so in the narrow build only the one-bit signature joins them.
//
// The guard serves a run under one ACT when all of these hold, and the
// stream is built so that they do:
//   - the run's four lines are queued before its first line starts, so each
//     is a ready hit from the push of the first until it is pushed itself;
//   - at most STREAK_MAX hits follow the first line (three of four);
//   - no refresh, RFM, scrub or quiesce enters the bank queue (REF_EN and
//     RFM_EN 0, scrubber off);
//   - the read queue is never urgent, which holds when every read returns
//     within AGE_MAX cycles of its request (AGE_MAX 1023 here);
//   - only reads are sent, so the read queue is served throughout.
// A false hit granted while the row's lines wait is then cancelled and
// waits as a miss, which the miss rule keeps out until the run is pushed.
// The misses keep one ACT each, and the FR-FCFS model, given the same
// arrivals, counts the bank's ACTs.
LBN_TEST(guard_false_hit_stream) {
  TopEnv env(h);
  std::array<unsigned, kChannels> banks;
  for (int ch = 0; ch < kChannels; ++ch) banks[ch] = static_cast<unsigned>(7 + ch) % kBanks;
  BankHistory history(banks);
  h.add_observer(&history);
  env.bring_up();
  h.cfg().ref_en = 0;
  h.cfg().rfm_en = 0;
  h.cfg().wq_age_max = 1023;
  env.write_ctrl();
  history.begin();

  const unsigned runs = static_cast<unsigned>(h.options().get("runs", 256));
  const unsigned lag = static_cast<unsigned>(h.options().get("lag", 2));
  const unsigned width = std::min(h.build().row_sig_w, 15u);
  const unsigned base = 0x400;
  auto run_row = [&](unsigned k) { return base + 16 * k + 3; };
  auto miss_row = [&](unsigned k) { return run_row(k) ^ (1u << width); };

  struct Source {
    unsigned run = 0;
    unsigned step = 0;
    std::array<unsigned, 4> cols{};
    unsigned miss_col = 0;
    std::vector<uint32_t> misses;
  };
  std::array<Source, kChannels> sources{};
  std::mt19937_64& rng = env.rng();
  uint64_t start = h.cycle();
  for (int ch = 0; ch < kChannels; ++ch) {
    Upstream& up = h.up(ch);
    Source& s = sources[ch];
    unsigned bank = banks[ch];
    up.generator = [&, ch, bank](UpOp& op) {
      if (s.run >= runs) return false;
      if (s.step == 0) {
        // Each run is sent whole once the miss sent lag runs earlier has
        // started, so no miss waits behind more than a few runs.
        if (up.read_credits() < 5) return false;
        if (s.run >= lag && !history.served(ch, s.misses[s.run - lag])) return false;
        s.cols = {0, 1, 2, 3};
        std::shuffle(s.cols.begin(), s.cols.end(), rng);
        s.miss_col = static_cast<unsigned>(rng() % 4);
        s.misses.push_back(make_line(miss_row(s.run), bank, s.miss_col));
      }
      unsigned row = s.step == 1 ? miss_row(s.run) : run_row(s.run);
      unsigned col = s.step == 1 ? s.miss_col : s.cols[s.step == 0 ? 0 : s.step - 1];
      op = env.make_read(make_line(row, bank, col), s.step == 0 ? static_cast<int>(rng() % 4) : 0);
      if (++s.step == 5) {
        s.step = 0;
        ++s.run;
      }
      return true;
    };
  }
  h.wait_until(
      [&] {
        for (const Source& s : sources) {
          if (s.run < runs) return false;
        }
        return env.quiet();
      },
      400ull * runs + 20000, "the row runs to complete");
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).generator = nullptr;
  env.finish();

  uint64_t latency_max = 0;
  for (int ch = 0; ch < kChannels; ++ch) latency_max = std::max(latency_max, h.up(ch).stats().latency_max);
  uint64_t age_max = static_cast<uint64_t>(h.cfg().wq_age_max);
  if (latency_max >= age_max) {
    h.error("a read took " + std::to_string(latency_max) + " cycles, not below AGE_MAX " + std::to_string(age_max) +
            ", so the read queue may have been urgent");
  }

  unsigned total_double = 0;
  for (int ch = 0; ch < kChannels; ++ch) {
    const BankHistory::Channel& c = history.channel(ch);
    std::string who = "ch" + std::to_string(ch) + " bank " + std::to_string(banks[ch]);
    if (!c.disturbances.empty()) h.error(who + ": " + c.disturbances.front() + " during the stream");
    if (c.other_acts) h.error(who + ": ACTs of other banks during the stream");

    unsigned doubled = 0;
    unsigned unmet = 0;
    for (unsigned k = 0; k < runs; ++k) {
      unsigned row = run_row(k);
      std::vector<int> acts = history.acts_of(ch, row);
      uint64_t first_line = ~0ull;
      uint64_t last_accept = 0;
      bool complete = true;
      for (unsigned col = 0; col < 4; ++col) {
        uint32_t line = make_line(row, banks[ch], col);
        const BankHistory::Line* served = history.served(ch, line);
        auto accepted = c.accepted.find(line);
        if (!served || accepted == c.accepted.end()) {
          complete = false;
          continue;
        }
        first_line = std::min(first_line, served->cycle);
        last_accept = std::max(last_accept, accepted->second);
      }
      if (!complete || acts.empty()) {
        h.error(who + ": run " + std::to_string(k) + " (row " + hex(row) + ") was not served");
        continue;
      }
      if (last_accept >= first_line) {
        ++unmet;
        continue;
      }
      std::vector<int> miss_acts = history.acts_of(ch, miss_row(k));
      if (miss_acts.size() != 1) {
        h.error(who + ": the miss of run " + std::to_string(k) + " (row " + hex(miss_row(k)) + ") took " +
                std::to_string(miss_acts.size()) + " ACTs");
      }
      if (acts.size() == 1) continue;
      ++doubled;
      h.error(who + ": run " + std::to_string(k) + ", row " + hex(row) + ", took " + std::to_string(acts.size()) +
              " ACTs although its four lines were queued before its first line started, so a row of the same "
              "signature, a false hit, was pushed while its hits waited:" +
              history.timeline(ch, acts.front(), acts.back(), start));
    }
    if (unmet) {
      h.error(who + ": " + std::to_string(unmet) + " runs were not queued whole before their first line started");
    }

    size_t reference_lines = 0;
    uint64_t reference = reference_acts(h, env, ch, banks[ch], start, &reference_lines);
    std::printf("guard_false_hit_stream: %s, %u runs, %u with more than one ACT, %zu ACTs, FR-FCFS model %llu ACTs "
                "for %zu reads\n",
                who.c_str(), runs, doubled, c.openings.size(), static_cast<unsigned long long>(reference),
                reference_lines);
    if (c.openings.size() != reference) {
      h.error(who + ": " + std::to_string(c.openings.size()) + " ACTs, the FR-FCFS model gives " +
              std::to_string(reference) + " for the same arrivals");
    }
    total_double += doubled;
  }
  std::printf("guard_false_hit_stream: %u of %u runs took more than one ACT at ROW_SIG_W %u, longest read %llu "
              "cycles\n",
              total_double, runs * kChannels, h.build().row_sig_w, static_cast<unsigned long long>(latency_max));
}
