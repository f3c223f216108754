#include <algorithm>
#include <array>
#include <cstdio>
#include <limits>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

enum class FirstKind { kRead, kRmw, kScrub };

struct DfiLine {
  uint32_t line = 0;
  int slot = 0;
  uint64_t rd_cycle = 0;
  int beats = 0;
  std::array<uint64_t, 2> beat_cycle{};
  std::array<bool, 2> lost{};
};

// Read lines of one channel on the DFI in issue order, each with the cycles
// of its two beats and whether the PHY lost them.
class ReturnWatch : public Observer {
 public:
  explicit ReturnWatch(int ch) : ch_(ch) {}

  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    (void)slot;
    if (ch == ch_ && cmd.op == RowOp::ACT && !first_act) first_act = cycle;
  }

  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (ch == ch_ && !req.write) read_accepted.emplace(req.addr, cycle);
  }

  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    if (ch != ch_ || !event.line_valid || event.atom != 0) return;
    if (event.cmd.op != ColOp::RD && event.cmd.op != ColOp::RDA) return;
    DfiLine line;
    line.line = event.line;
    line.slot = slot;
    line.rd_cycle = cycle;
    lines.push_back(line);
  }

  void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) override {
    (void)data;
    (void)check;
    if (ch == ch_) beat(cycle, false);
  }

  void on_dfi_rddata_lost(int ch, uint64_t cycle) override {
    if (ch == ch_) beat(cycle, true);
  }

  // index of the line that owns the beat of a cycle, or -1
  int line_of_beat(uint64_t cycle) const {
    for (size_t i = 0; i < lines.size(); ++i) {
      for (int k = 0; k < lines[i].beats; ++k) {
        if (lines[i].beat_cycle[k] == cycle) return static_cast<int>(i);
      }
    }
    return -1;
  }

  int line_of_rd(uint64_t cycle) const {
    for (size_t i = 0; i < lines.size(); ++i) {
      if (lines[i].rd_cycle == cycle) return static_cast<int>(i);
    }
    return -1;
  }

  std::vector<DfiLine> lines;
  std::map<uint32_t, uint64_t> read_accepted;
  uint64_t first_act = 0;
  int unowned_beats = 0;

 private:
  void beat(uint64_t cycle, bool lost) {
    while (next_ < lines.size() && lines[next_].beats == 2) ++next_;
    if (next_ == lines.size()) {
      ++unowned_beats;
      return;
    }
    DfiLine& line = lines[next_];
    line.beat_cycle[line.beats] = cycle;
    line.lost[line.beats] = lost;
    ++line.beats;
  }

  int ch_;
  size_t next_ = 0;
};

struct Fault {
  int line = -1;
  uint64_t lost_cycle = 0;
};

class FirstLineTest {
 public:
  explicit FirstLineTest(Harness& h)
      : h_(h),
        env_(h),
        ch_(static_cast<int>(h.options().get("channel", 2))),
        watch_(ch_),
        window_(LBN_CHN(ch_)) {
    h_.add_observer(&watch_);
  }

  void run() {
    const int rl = static_cast<int>(h_.options().get("rl", 0));
    const int timeout = static_cast<int>(h_.options().get("rd_timeout", 64));
    const unsigned drop = static_cast<unsigned>(h_.options().get("drop", 1)) & 3;
    const bool recovery = h_.options().get("recovery", 0) != 0;
    const int extra = static_cast<int>(h_.options().get("extra_latency", 0));
    const bool alone = h_.options().get("alone", 0) != 0;
    const std::string first = h_.options().get_string("first", "read");
    kind_ = first == "rmw" ? FirstKind::kRmw : first == "scrub" ? FirstKind::kScrub : FirstKind::kRead;
    if (first != "read" && kind_ == FirstKind::kRead) fail("+first takes read, rmw or scrub");
    if (kind_ != FirstKind::kRead && !h_.build().ecc) fail("read-modify-write and scrub lines need a build with ECC");

    if (rl) {
      bring_up_with_rl(rl);
    } else {
      env_.bring_up();
    }
    h_.cfg().rd_timeout = timeout;
    if (extra > 0) {
      if (extra > timeout) fail("the extra PHY latency must be within rd_timeout");
      h_.phy(ch_).set_extra_read_latency(extra);
      extra_ = extra;
    }

    // The recovery waits T_RDLAT_MAX after the last RD start. It is raised to
    // cover the added PHY latency, and in the recovery cases it also opens a
    // gap in the RDs that marks the first line after the recovery.
    Timing timing = h_.timing();
    timing.dfi_t_rdlat_max = std::min(31, std::max(timing.dfi_t_rdlat_max, 16 + extra));
    if (recovery || alone) timing.dfi_t_rdlat_max = std::max(timing.dfi_t_rdlat_max, gap_ + 4);
    if (timing.dfi_t_rdlat_max != h_.timing().dfi_t_rdlat_max) env_.apply_timing(timing);
    env_.write_ctrl();
    env_.write_reg(window_ + LBN_CHN_LOG_CTRL, 1);
    std::printf("first_line: ch%d RL %d rd_timeout %d T_RDLAT_MAX %d extra latency %d drop mask %u%s\n", ch_,
                h_.timing().t_rl, timeout, h_.timing().dfi_t_rdlat_max, extra, drop, recovery ? " after a recovery" : "");

    make_stream();
    write_stream();

    if (alone) {
      check_alone();
    } else if (extra > 0) {
      latency_stream();
    } else if (kind_ == FirstKind::kRmw) {
      rmw_first(drop);
    } else if (kind_ == FirstKind::kScrub) {
      scrub_first(drop);
    } else {
      read_first(drop, recovery);
    }

    clean_stream("at the end");
    env_.finish();
  }

 private:
  [[noreturn]] void fail(const std::string& text) {
    h_.error(text);
    throw TestFailure(text);
  }

  // A core reset restores the reset timing set, so RL is applied after
  // initialization, and the update writes MR_RL of every device.
  void bring_up_with_rl(int rl) {
    env_.bring_up();
    Timing timing = h_.timing();
    timing.t_rl = rl;
    env_.apply_timing(timing);
  }

  // Distinct lines over every bank, four lines of a row in each bank. Ahead
  // of a patrol read come the other lines of its row, which can hit the row
  // that the patrol read opens and follow it directly.
  void make_stream() {
    const int count = static_cast<int>(h_.options().get("lines", 128));
    const unsigned rows = std::min(64u, env_.data_rows());
    if (kind_ == FirstKind::kScrub) {
      for (unsigned col = 1; col < 4; ++col) stream_.push_back(make_line(0, 0, col));
    }
    for (int i = 0; i < count; ++i) {
      unsigned row = 1 + static_cast<unsigned>(i / 32) % (rows - 1);
      stream_.push_back(make_line(row, static_cast<unsigned>(i % kBanks), static_cast<unsigned>(i / kBanks % 4)));
    }
  }

  // full writes carry no read, so the first read line stays ahead
  void write_stream() {
    uint64_t before = h_.device(ch_).stats().write_lines;
    for (uint32_t line : stream_) env_.push(ch_, env_.make_write(line));
    h_.wait_until(
        [&] {
          return h_.device(ch_).stats().write_lines >= before + stream_.size() && env_.quiet() && env_.credits_home();
        },
        40000, "the stream lines to reach the device");
    if (!watch_.lines.empty()) fail("a read line went out while the stream was written");
  }

  // the transaction model still holds the poisoned lines to their flags
  void allow_flags(bool allow) {
    h_.up(ch_).allow_read_error = allow || !poisoned_.empty();
    env_.model().allow_any_error_flag(ch_, allow);
  }

  uint32_t irq_status() { return env_.read_reg(window_ + LBN_CHN_IRQ_STATUS); }

  void clear_rd_fault() { env_.write_reg(window_ + LBN_CHN_IRQ_STATUS, LBN_CHN_IRQ_RD_FAULT_MASK); }

  void push_reads(const std::vector<uint32_t>& lines) {
    for (uint32_t line : lines) env_.push(ch_, env_.make_read(line));
  }

  // the first line that the PHY lost a beat of, from the cycle it chose the line in
  Fault fault_at_rd(uint64_t rd_cycle) {
    Fault fault;
    fault.line = watch_.line_of_rd(rd_cycle);
    if (fault.line < 0) fail("no read line on the DFI in the cycle the PHY chose");
    const DfiLine& line = watch_.lines[fault.line];
    fault.lost_cycle = line.lost[0] ? line.beat_cycle[0] : line.beat_cycle[1];
    return fault;
  }

  Fault fault_at_beat(uint64_t cycle) {
    Fault fault;
    fault.line = watch_.line_of_beat(cycle);
    if (fault.line < 0) fail("no read line owns the lost beat");
    fault.lost_cycle = cycle;
    return fault;
  }

  void print_fault(const char* what, const Fault& fault) {
    const DfiLine& line = watch_.lines[fault.line];
    std::printf("first_line: %s: line 0x%06x, RD in cycle %llu slot %d, beat lost in cycle %llu, %zu read lines so far\n",
                what, line.line, static_cast<unsigned long long>(line.rd_cycle), line.slot,
                static_cast<unsigned long long>(fault.lost_cycle), watch_.lines.size());
  }

  // Upstream completions since done_from, one per read, by line.
  std::map<uint32_t, unsigned> completions(size_t done_from, const std::vector<uint32_t>& reads) {
    std::map<uint32_t, unsigned> flags;
    std::map<uint32_t, int> count;
    const std::vector<TxnReadRecord>& done = env_.model().reads_done(ch_);
    for (size_t i = done_from; i < done.size(); ++i) {
      ++count[done[i].addr];
      flags[done[i].addr] |= done[i].error_mask;
    }
    for (uint32_t line : reads) {
      if (count[line] != 1) {
        char text[96];
        std::snprintf(text, sizeof text, "read of line 0x%06x completed %d times", line, count[line]);
        h_.error(text);
      }
    }
    return flags;
  }

  // a line issued between a faulted line and the end of its recovery
  bool in_window(const std::vector<Fault>& faults, const DfiLine& line) const {
    for (const Fault& fault : faults) {
      const DfiLine& faulted = watch_.lines[fault.line];
      if (line.rd_cycle >= faulted.rd_cycle &&
          line.rd_cycle <= fault.lost_cycle + static_cast<uint64_t>(h_.cfg().rd_timeout) + 6) {
        return true;
      }
    }
    return false;
  }

  // The faulted line and every line issued behind it before the lost beat
  // carry the flag. A line delivered whole before the lost beat, or issued
  // after the recovery, carries none.
  void check_fault(const std::vector<Fault>& faults, const std::map<uint32_t, unsigned>& flags, size_t lines_from) {
    for (const auto& [line_addr, mask] : flags) {
      if (!mask) continue;
      bool explained = false;
      for (size_t i = lines_from; i < watch_.lines.size(); ++i) {
        if (watch_.lines[i].line == line_addr) explained |= in_window(faults, watch_.lines[i]);
      }
      if (!explained) {
        char text[96];
        std::snprintf(text, sizeof text, "line 0x%06x has the error flag but was issued after every recovery",
                      line_addr);
        h_.error(text);
      }
    }

    for (const Fault& fault : faults) {
      const DfiLine& faulted = watch_.lines[fault.line];
      for (size_t i = lines_from; i < watch_.lines.size(); ++i) {
        const DfiLine& line = watch_.lines[i];
        auto found = flags.find(line.line);
        if (found == flags.end()) continue;
        bool behind = line.rd_cycle >= faulted.rd_cycle && line.rd_cycle < fault.lost_cycle;
        bool whole_before = line.beats == 2 && !line.lost[0] && !line.lost[1] &&
                            line.beat_cycle[1] < fault.lost_cycle && !in_window(faults, line);
        char text[160];
        if ((static_cast<int>(i) == fault.line || behind) && !found->second) {
          std::snprintf(text, sizeof text,
                        "line 0x%06x (RD in cycle %llu) completed without the error flag, the fault lost a beat of "
                        "line 0x%06x in cycle %llu",
                        line.line, static_cast<unsigned long long>(line.rd_cycle), faulted.line,
                        static_cast<unsigned long long>(fault.lost_cycle));
          h_.error(text);
        }
        if (whole_before && found->second) {
          std::snprintf(text, sizeof text,
                        "line 0x%06x returned whole in cycle %llu, before the lost beat, and has the error flag",
                        line.line, static_cast<unsigned long long>(line.beat_cycle[1]));
          h_.error(text);
        }
      }
    }

    if (!(irq_status() & LBN_CHN_IRQ_RD_FAULT_MASK)) h_.error("CHN_IRQ_STATUS.RD_FAULT not set after the fault");
    if (h_.build().ecc) {
      uint32_t count = env_.read_reg(window_ + LBN_CHN_ECC_COUNT);
      if (count) h_.error("CHN_ECC_COUNT moved to " + std::to_string(count) + " with no ECC error in the device");
    }
    if (watch_.unowned_beats) h_.error("read beats arrived with no read line outstanding");
    if (h_.failed()) throw TestFailure(h_.failure());
  }

  // Beats of the first read line after reset are lost with a saturating
  // stream behind it. With recovery set, a beat 0 lost inside the stream
  // comes first, and the drop falls on the first line after its recovery.
  void read_first(unsigned drop, bool recovery) {
    PhyModel& phy = h_.phy(ch_);
    allow_flags(true);
    size_t done_from = env_.model().reads_done(ch_).size();
    size_t lines_from = watch_.lines.size();
    std::vector<Fault> faults;
    if (recovery) {
      phy.drop_read_beat_in_stream(0, 6);
    } else {
      phy.drop_line_after_gap(drop, std::numeric_limits<uint64_t>::max());
    }
    push_reads(stream_);
    if (recovery) {
      h_.wait_until([&] { return phy.stream_drop_cycle() != 0; }, 40000, "a beat to be lost inside the stream");
      phy.drop_line_after_gap(drop, static_cast<uint64_t>(gap_));
    }
    env_.wait_quiet(80000, "the stream with the lost beat");
    if (phy.faults_pending()) fail("the stream ended before the PHY could lose the beat");

    if (recovery) {
      faults.push_back(fault_at_beat(phy.stream_drop_cycle()));
      print_fault("fault inside the stream", faults.back());
    }
    faults.push_back(fault_at_rd(phy.gap_drop_rd_cycle()));
    print_fault(recovery ? "first line after the recovery" : "first line after reset", faults.back());
    if (!recovery && faults.back().line != 0) fail("the drop did not fall on the first read line");
    std::map<uint32_t, unsigned> flags = completions(done_from, stream_);
    report_flags(flags);
    check_fault(faults, flags, lines_from);
    allow_flags(false);
  }

  // The PHY returns every line extra cycles late. The offset is taken from
  // the first line, a clean stream follows, and then a beat 0 lost inside a
  // stream is a fault at its own line. Beyond 15 cycles the late beats of a
  // recovery would outlast the longest T_RDLAT_MAX, so only the clean stream runs.
  void latency_stream() {
    PhyModel& phy = h_.phy(ch_);
    clean_stream("with the late PHY");
    if (extra_ > 15) return;
    allow_flags(true);
    clear_rd_fault();
    size_t done_from = env_.model().reads_done(ch_).size();
    size_t lines_from = watch_.lines.size();
    phy.drop_read_beat_in_stream(0, 6);
    push_reads(stream_);
    env_.wait_quiet(80000, "the late stream with a lost beat");
    if (phy.faults_pending()) fail("the stream ended before the PHY could lose the beat");
    std::vector<Fault> faults = {fault_at_beat(phy.stream_drop_cycle())};
    print_fault("fault inside the late stream", faults.back());
    std::map<uint32_t, unsigned> flags = completions(done_from, stream_);
    report_flags(flags);
    check_fault(faults, flags, lines_from);
    allow_flags(false);
  }

  // The first read line is the read of a partial write. Eight partial writes
  // go first, the reads only once that line is on the DFI.
  void rmw_first(unsigned drop) {
    PhyModel& phy = h_.phy(ch_);
    const uint64_t mask0 = 0x00000000ffffffffull;
    std::vector<uint32_t> partial(stream_.begin(), stream_.begin() + kBanks);
    std::vector<uint32_t> reads(stream_.begin() + kBanks, stream_.end());
    allow_flags(true);
    size_t done_from = env_.model().reads_done(ch_).size();
    phy.drop_line_after_gap(drop, std::numeric_limits<uint64_t>::max());
    for (uint32_t line : partial) env_.push(ch_, env_.make_write(line, mask0, ~0ull));
    h_.wait_until([&] { return !watch_.lines.empty(); }, 20000, "the first read-modify-write read");
    push_reads(reads);
    env_.wait_quiet(80000, "the stream behind the read-modify-write");
    h_.wait_until([&] { return env_.credits_home(); }, 20000, "the merges to reach the device");
    if (phy.faults_pending()) fail("the PHY never lost the beat");

    std::vector<Fault> faults = {fault_at_rd(phy.gap_drop_rd_cycle())};
    print_fault("first line, a read-modify-write", faults.back());
    const DfiLine& faulted = watch_.lines[faults.back().line];
    if (faults.back().line != 0 || std::find(partial.begin(), partial.end(), faulted.line) == partial.end()) {
      fail("the first read line was not the read of a partial write");
    }
    std::map<uint32_t, unsigned> flags = completions(done_from, reads);
    report_flags(flags);

    // a merge on the faulted line, or behind it, is poisoned in beat 0
    std::vector<uint32_t> required;
    for (const DfiLine& line : watch_.lines) {
      if (std::find(partial.begin(), partial.end(), line.line) == partial.end()) continue;
      if (line.rd_cycle <= faults.back().lost_cycle + static_cast<uint64_t>(h_.cfg().rd_timeout) + 6) {
        env_.model().allow_error(ch_, line.line, 3);
        poisoned_.push_back(line.line);
      }
      if (line.rd_cycle < faults.back().lost_cycle) required.push_back(line.line);
    }
    check_fault(faults, flags, 0);
    allow_flags(false);

    size_t back_from = env_.model().reads_done(ch_).size();
    push_reads(partial);
    env_.wait_quiet(40000, "the read-back of the merged lines");
    std::map<uint32_t, unsigned> back = completions(back_from, partial);
    for (uint32_t line : required) {
      if (!back[line]) {
        char text[128];
        std::snprintf(text, sizeof text, "line 0x%06x, merged while its read was faulted, reads back without the flag",
                      line);
        h_.error(text);
      }
    }
    env_.write_reg(window_ + LBN_CHN_LOG_CTRL, 1);
  }

  // The first read line is a patrol-scrub read of line 0. The stream is sent
  // when the scrub's ACT, or its RD, is on the DFI.
  void scrub_first(unsigned drop) {
    PhyModel& phy = h_.phy(ch_);
    const uint32_t patrol = make_line(0, 0, 0);
    allow_flags(true);
    size_t done_from = env_.model().reads_done(ch_).size();
    env_.write_reg(window_ + LBN_CHN_SCRUB_ADDR, patrol);
    watch_.first_act = 0;
    phy.drop_line_after_gap(drop, std::numeric_limits<uint64_t>::max());
    h_.cfg().scrub_en = 1;
    h_.cfg().scrub_interval = 8;
    // The interval runs in power-down, so the patrol ACT comes a few cycles after the interval.
    // Only SCRUB_CTRL is written, because the writes after it would still be running then.
    for (const auto& [addr, value] : regmap::ctrl_writes(h_.cfg())) {
      if (addr == LBN_SCRUB_CTRL) env_.write_reg(addr, value);
    }
    h_.apply_model_settings();
    h_.wait_until([&] { return watch_.first_act || !watch_.lines.empty(); }, 20000, "the first patrol read");
    push_reads(stream_);
    h_.cfg().scrub_en = 0;
    env_.write_ctrl();
    env_.wait_quiet(80000, "the stream behind the patrol read");
    if (phy.faults_pending()) fail("the PHY never lost the beat");

    std::vector<Fault> faults = {fault_at_rd(phy.gap_drop_rd_cycle())};
    print_fault("first line, a patrol read", faults.back());
    if (faults.back().line != 0 || watch_.lines[0].line != patrol) fail("the first read line was not the patrol read");
    if (watch_.lines.size() > 1) {
      std::printf("first_line: next read line %llu cycles after the patrol read\n",
                  static_cast<unsigned long long>(watch_.lines[1].rd_cycle - watch_.lines[0].rd_cycle));
    }
    std::map<uint32_t, unsigned> flags = completions(done_from, stream_);
    report_flags(flags);
    check_behind_patrol(flags);
    check_fault(faults, flags, 0);
    allow_flags(false);
  }

  uint64_t beat0_due(const DfiLine& line) const {
    return line.rd_cycle + 1 + static_cast<uint64_t>((h_.timing().t_rl + line.slot + 2 + 1) / 2 + extra_);
  }

  // The patrol line returns alone, so it is the only read line out when its
  // beat goes missing. Every later line starts after the recovery, which
  // waits until no beat of the patrol line can still arrive, and returns
  // clean. The first stream line hits the patrol's row and is queued before
  // the patrol RD, so without the block it would start right behind it.
  void check_behind_patrol(const std::map<uint32_t, unsigned>& flags) {
    if (watch_.lines.size() < 2) fail("no read line followed the patrol read");
    const DfiLine& patrol = watch_.lines[0];
    const DfiLine& next = watch_.lines[1];
    uint64_t last_beat = beat0_due(patrol) + static_cast<uint64_t>(h_.cfg().rd_timeout) + 1;

    uint32_t behind = stream_.front();
    auto accepted = watch_.read_accepted.find(behind);
    if (accepted == watch_.read_accepted.end()) fail("the first stream line was never accepted");
    std::printf("first_line: line 0x%06x accepted in cycle %llu, patrol RD in cycle %llu, last patrol beat in "
                "cycle %llu, next RD in cycle %llu (line 0x%06x)\n",
                behind, static_cast<unsigned long long>(accepted->second),
                static_cast<unsigned long long>(patrol.rd_cycle), static_cast<unsigned long long>(last_beat),
                static_cast<unsigned long long>(next.rd_cycle), next.line);

    // inserted the cycle after its handshake and ready one cycle later, in
    // time for the grant in the cycle after the patrol line leaves its bank queue
    if (accepted->second + 2 > patrol.rd_cycle) {
      fail("line " + hex(behind) + " was accepted in cycle " + std::to_string(accepted->second) +
           ", too late to be queued directly behind the patrol RD in cycle " + std::to_string(patrol.rd_cycle));
    }

    char text[200];
    if (next.rd_cycle <= last_beat) {
      std::snprintf(text, sizeof text,
                    "line 0x%06x started in cycle %llu, while a beat of the patrol line could still arrive (up to "
                    "cycle %llu), so the patrol line did not return alone",
                    next.line, static_cast<unsigned long long>(next.rd_cycle),
                    static_cast<unsigned long long>(last_beat));
      h_.error(text);
    }
    for (size_t i = 1; i < watch_.lines.size(); ++i) {
      auto found = flags.find(watch_.lines[i].line);
      if (found == flags.end() || !found->second) continue;
      std::snprintf(text, sizeof text,
                    "line 0x%06x (RD in cycle %llu) has the error flag, but only the patrol line was out at the fault",
                    watch_.lines[i].line, static_cast<unsigned long long>(watch_.lines[i].rd_cycle));
      h_.error(text);
      break;
    }
  }

  static std::string hex(uint32_t line) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%06x", line);
    return text;
  }

  // The first line after reset, and the first after a recovery, return
  // alone: the next RD waits for that line's beat 0, late PHY included.
  void check_alone() {
    PhyModel& phy = h_.phy(ch_);
    clean_stream("after reset");
    check_alone_at(0, "the first read line after reset");

    allow_flags(true);
    size_t before = watch_.lines.size();
    phy.drop_read_beat_in_stream(0, 6);
    push_reads(stream_);
    env_.wait_quiet(80000, "the stream with a lost beat");
    if (phy.faults_pending()) fail("the stream ended before the PHY could lose the beat");
    allow_flags(false);
    Fault fault = fault_at_beat(phy.stream_drop_cycle());
    print_fault("fault inside the stream", fault);
    int after = -1;
    for (size_t i = std::max(before, static_cast<size_t>(fault.line)) + 1; i < watch_.lines.size(); ++i) {
      if (watch_.lines[i].rd_cycle >= fault.lost_cycle &&
          watch_.lines[i].rd_cycle - watch_.lines[i - 1].rd_cycle >= static_cast<uint64_t>(gap_)) {
        after = static_cast<int>(i);
        break;
      }
    }
    if (after < 0) fail("no read line after a gap of " + std::to_string(gap_) + " cycles behind the fault");
    check_alone_at(after, "the first read line after the recovery");
    if (h_.failed()) throw TestFailure(h_.failure());
  }

  void check_alone_at(int index, const char* what) {
    const DfiLine& line = watch_.lines[index];
    uint64_t due = beat0_due(line);
    if (static_cast<size_t>(index) + 1 >= watch_.lines.size()) fail(std::string(what) + " has no line behind it");
    const DfiLine& next = watch_.lines[index + 1];
    std::printf("first_line: %s: RD in cycle %llu, beat 0 at the PHY in cycle %llu, next RD in cycle %llu\n", what,
                static_cast<unsigned long long>(line.rd_cycle), static_cast<unsigned long long>(due),
                static_cast<unsigned long long>(next.rd_cycle));
    if (next.rd_cycle < due) {
      char text[160];
      std::snprintf(text, sizeof text, "%s (RD in cycle %llu) did not return alone, the next RD went in cycle %llu",
                    what, static_cast<unsigned long long>(line.rd_cycle),
                    static_cast<unsigned long long>(next.rd_cycle));
      h_.error(text);
    }
  }

  // every read of the stream with correct data and no flag, and no new fault
  void clean_stream(const char* what) {
    clear_rd_fault();
    allow_flags(false);
    size_t done_from = env_.model().reads_done(ch_).size();
    push_reads(stream_);
    env_.wait_quiet(80000, std::string("the clean stream ") + what);
    std::map<uint32_t, unsigned> flags = completions(done_from, stream_);
    for (const auto& [line, mask] : flags) {
      if (mask && std::find(poisoned_.begin(), poisoned_.end(), line) == poisoned_.end()) {
        char text[96];
        std::snprintf(text, sizeof text, "clean stream %s: line 0x%06x has the error flag", what, line);
        h_.error(text);
      }
    }
    if (irq_status() & LBN_CHN_IRQ_RD_FAULT_MASK) h_.error(std::string("read fault in the clean stream ") + what);
    if (h_.failed()) throw TestFailure(h_.failure());
  }

  void report_flags(const std::map<uint32_t, unsigned>& flags) {
    int flagged = 0;
    for (const auto& [line, mask] : flags) flagged += mask != 0;
    std::printf("first_line: %d of %zu lines returned with the error flag\n", flagged, flags.size());
  }

  Harness& h_;
  TopEnv env_;
  int ch_;
  ReturnWatch watch_;
  uint32_t window_;
  FirstKind kind_ = FirstKind::kRead;
  std::vector<uint32_t> stream_;
  std::vector<uint32_t> poisoned_;
  int gap_ = 20;
  int extra_ = 0;
};

}  // namespace

LBN_TEST(first_line) {
  FirstLineTest test(h);
  test.run();
}
