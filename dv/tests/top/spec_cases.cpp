#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <vector>

#include "harness.h"
#include "lbn_regs.h"
#include "power_model.h"
#include "test_registry.h"
#include "top_env.h"

using namespace lbn;

namespace {

// channel register of the patrol scrubber's next line address
constexpr uint32_t kScrubAddr = 0x1Cu;
constexpr uint32_t kScrubAddrMask = 0x001FFFFFu;

void wait_written(TopEnv& env, int ch, uint64_t target, const std::string& what) {
  Harness& h = env.h();
  h.wait_until([&] { return h.device(ch).stats().write_lines >= target && env.quiet() && env.credits_home(); },
               20000, what);
}

// Flips bits of one stored word; bits 64 to 71 are its check bits.
void plant(Harness& h, int ch, uint32_t line, unsigned word, const std::vector<int>& bits) {
  LineData stored = h.device(ch).read_line(line);
  for (int b : bits) {
    if (b < 64) {
      stored.word[word] ^= 1ull << b;
    } else {
      stored.check[word] ^= static_cast<uint8_t>(1u << (b - 64));
    }
  }
  unsigned k = word / kBeatWords;
  Beat beat;
  uint64_t check = 0;
  for (int w = 0; w < kBeatWords; ++w) {
    beat.word[w] = stored.word[k * kBeatWords + w];
    check |= uint64_t(stored.check[k * kBeatWords + w]) << (8 * w);
  }
  h.device(ch).write_beat(line, k, beat, check, 0);
}

unsigned sbe_field(uint32_t count) { return count & 0xffff; }
unsigned dbe_field(uint32_t count) { return count >> 16; }

// Second-beat and response handshakes of every write, in request order.
class ResponseWatch : public Observer {
 public:
  uint64_t min_latency = ~0ull;
  uint64_t max_latency = 0;
  uint64_t responses = 0;

  void on_up_wbeat(int ch, uint64_t cycle, unsigned, unsigned beat, const Beat&, uint64_t) override {
    if (beat == 1) second_beat_[ch].push_back(cycle);
  }
  void on_up_wrsp(int ch, uint64_t cycle, unsigned) override {
    if (second_beat_[ch].empty()) return;
    uint64_t latency = cycle - second_beat_[ch].front();
    second_beat_[ch].pop_front();
    min_latency = std::min(min_latency, latency);
    max_latency = std::max(max_latency, latency);
    ++responses;
  }
  void on_core_reset(uint64_t, bool asserted) override {
    if (asserted) {
      for (auto& queue : second_beat_) queue.clear();
    }
  }

 private:
  std::array<std::deque<uint64_t>, kChannels> second_beat_;
};

// Power commands, first request handshakes and read lines, per channel.
class ChannelWatch : public Observer {
 public:
  std::array<uint64_t, kChannels> srx{};
  std::array<uint64_t, kChannels> sre{};
  std::array<uint64_t, kChannels> pdx{};
  std::array<uint64_t, kChannels> pde{};
  std::array<uint64_t, kChannels> first_exit_cycle{};
  std::array<uint64_t, kChannels> first_request_cycle{};
  std::array<std::vector<uint32_t>, kChannels> reads;

  void on_dfi_row(int ch, uint64_t cycle, int, const RowCmd& cmd) override {
    if (cmd.op == RowOp::SRX) ++srx[ch];
    if (cmd.op == RowOp::SRE) ++sre[ch];
    if (cmd.op == RowOp::PDX) ++pdx[ch];
    if (cmd.op == RowOp::PDE) ++pde[ch];
    if ((cmd.op == RowOp::SRX || cmd.op == RowOp::PDX) && !first_exit_cycle[ch]) first_exit_cycle[ch] = cycle;
  }
  void on_up_req(int ch, uint64_t cycle, const UpReq&) override {
    if (!first_request_cycle[ch]) first_request_cycle[ch] = cycle;
  }
  void on_dfi_col(int ch, uint64_t, int, const DfiColEvent& event) override {
    bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
    if (read && (event.cmd.col & 3) == 0 && event.line_valid) reads[ch].push_back(event.line);
  }
};

}  // namespace

// Write responses against the data beats: with up_wrsp_ready high, each
// response is due in the cycle after the write's second beat is taken or
// after the previous response, whichever is later. Beats come at once or
// late, writes coalesce, wait behind reads of their line and queue up.
LBN_TEST(wrsp_timing) {
  TopEnv env(h);
  env.bring_up();
  ResponseWatch watch;
  h.add_observer(&watch);
  env.model().set_response_timing(true);
  unsigned rows = std::min(64u, env.data_rows());
  const int delays[] = {0, 1, 2, 3, 6, 11};

  int index = 0;
  for (int ch = 0; ch < 2; ++ch) {
    for (int first : delays) {
      for (int second : delays) {
        uint32_t line = make_line(1 + static_cast<unsigned>(index / 32) % (rows - 1),
                                  static_cast<unsigned>(index % kBanks), static_cast<unsigned>(index / 8 % 4));
        UpOp op = env.make_write(line, index % 3 ? ~0ull : 0x00ff00ff00ff00ffull, ~0ull);
        op.beat_gap = {first, second};
        env.push(ch, op);

        // a second write to the line coalesces, a read ahead of a third holds it
        if (index % 4 == 1) env.push(ch, env.make_write(line, 0xffff000000000000ull, 0));
        if (index % 4 == 2) {
          env.push(ch, env.make_read(line));
          UpOp held = env.make_write(line);
          held.beat_gap = {second, first};
          env.push(ch, held);
        }
        if (index % 5 == 0) env.wait_quiet(20000, "writes to be answered");
        ++index;
      }
    }
  }
  env.wait_quiet(40000, "writes to be answered");

  // responses queue up behind backpressure, where only their order and the
  // second beat bound them
  env.model().set_response_timing(false);
  for (int ch = 0; ch < kChannels; ++ch) h.up(ch).wrsp_ready_percent = 30;
  for (int i = 0; i < 48; ++i) {
    uint32_t line = make_line(1 + static_cast<unsigned>(i % (rows - 1)), static_cast<unsigned>(i % kBanks), 3);
    UpOp op = env.make_write(line);
    op.beat_gap = {i % 4, i % 7};
    env.push(0, op);
  }
  env.finish();
  std::printf("wrsp_timing: %llu responses, %llu to %llu cycles after the second data beat\n",
              static_cast<unsigned long long>(watch.responses), static_cast<unsigned long long>(watch.min_latency),
              static_cast<unsigned long long>(watch.max_latency));
  if (watch.responses < static_cast<uint64_t>(index) + 48) h.error("fewer write responses than writes");
}

// CHN_ECC_COUNT counts lines read from the DRAM: SBE by one for a line with a
// corrected word, DBE by one for a line with an uncorrectable word, however
// many words of the line carry the error. Errors are planted in the device
// array, so every read of the line sees them.
LBN_TEST(ecc_count) {
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("ecc_count needs a build with ECC");
    return;
  }
  env.bring_up();
  const int ch = static_cast<int>(h.options().get("channel", 2));
  const uint32_t count_reg = LBN_CHN(ch) + LBN_CHN_ECC_COUNT;
  DeviceModel& device = h.device(ch);
  h.up(ch).allow_read_error = true;

  struct Flip {
    unsigned word;
    std::vector<int> bits;
  };
  struct Case {
    const char* name;
    std::vector<std::vector<Flip>> lines;
    int reads;
    uint64_t partial;
    unsigned sbe;
    unsigned dbe;
  };
  const std::vector<Case> cases = {
      {"one corrected word", {{{3, {7}}}}, 1, 0, 1, 0},
      {"two corrected words in one beat", {{{1, {2}}, {6, {60}}}}, 1, 0, 1, 0},
      {"corrected words in both beats", {{{0, {1}}, {13, {64 + 2}}}}, 1, 0, 1, 0},
      {"one uncorrectable word", {{{4, {3, 40}}}}, 1, 0, 0, 1},
      {"two uncorrectable words", {{{2, {5, 6}}, {9, {10, 11}}}}, 1, 0, 0, 1},
      {"a corrected and an uncorrectable word", {{{1, {8}}, {10, {20, 21}}}}, 1, 0, 1, 1},
      {"one line read twice", {{{5, {33}}}}, 2, 0, 2, 0},
      {"corrected words in two lines", {{{3, {4}}}, {{12, {50}}, {14, {9}}}}, 1, 0, 2, 0},
      {"uncorrectable words in two lines", {{{0, {1, 2}}}, {{15, {64 + 1, 64 + 5}}}}, 1, 0, 0, 2},
      {"corrected words under a partial write", {{{3, {11}}, {11, {12}}}}, 1, 0xffull, 1, 0},
      {"uncorrectable word left partly old by a write", {{{2, {17, 18}}}}, 1, 0xffull, 0, 2},
  };

  unsigned next_row = 2;
  for (const Case& c : cases) {
    std::vector<uint32_t> lines;
    for (size_t i = 0; i < c.lines.size(); ++i) {
      uint32_t line = make_line(next_row, static_cast<unsigned>(next_row % kBanks), 1 + static_cast<unsigned>(i));
      lines.push_back(line);
      uint64_t before = device.stats().write_lines;
      env.push(ch, env.make_write(line));
      wait_written(env, ch, before + 1, "the line to reach the device");
      for (const Flip& flip : c.lines[i]) plant(h, ch, line, flip.word, flip.bits);
      bool uncorrectable = false;
      for (const Flip& flip : c.lines[i]) uncorrectable |= flip.bits.size() >= 2;
      if (uncorrectable) env.model().allow_error(ch, line, 3);
    }
    ++next_row;

    uint32_t before = env.read_reg(count_reg);
    uint32_t model_before = env.model().ecc_count(ch);

    // A partial write runs as a read-modify-write, whose read is counted. It
    // rewrites every word, except that an uncorrectable one is poisoned.
    for (uint32_t line : lines) {
      if (c.partial) {
        uint64_t written = device.stats().write_lines;
        env.push(ch, env.make_write(line, c.partial, 0));
        wait_written(env, ch, written + 1, "the read-modify-write");
      }
      for (int r = 0; r < c.reads; ++r) env.push(ch, env.make_read(line));
    }
    env.wait_quiet(20000, c.name);

    uint32_t after = env.read_reg(count_reg);
    uint32_t model_after = env.model().ecc_count(ch);
    unsigned sbe = (sbe_field(after) - sbe_field(before)) & 0xffff;
    unsigned dbe = (dbe_field(after) - dbe_field(before)) & 0xffff;
    unsigned model_sbe = (sbe_field(model_after) - sbe_field(model_before)) & 0xffff;
    unsigned model_dbe = (dbe_field(model_after) - dbe_field(model_before)) & 0xffff;
    std::printf("ecc_count: %-48s SBE +%u DBE +%u, expected +%u +%u\n", c.name, sbe, dbe, c.sbe, c.dbe);
    if (model_sbe != c.sbe || model_dbe != c.dbe) {
      h.error(std::string(c.name) + ": the model decoded " + std::to_string(model_sbe) + " and " +
              std::to_string(model_dbe) + " lines in error");
    }
    if (sbe != c.sbe || dbe != c.dbe) {
      h.error(std::string(c.name) + ": CHN_ECC_COUNT moved by " + std::to_string(sbe) + " single-bit and " +
              std::to_string(dbe) + " double-bit errors");
    }

    // full writes clear the planted errors before the device check at the end
    uint64_t written = device.stats().write_lines;
    for (uint32_t line : lines) env.push(ch, env.make_write(line));
    wait_written(env, ch, written + lines.size(), "the lines to be rewritten");
  }

  // the log clear zeroes the count
  env.write_reg(LBN_CHN(ch) + LBN_CHN_LOG_CTRL, 1);
  env.model().clear_ecc_count(ch);
  if (uint32_t cleared = env.read_reg(count_reg)) {
    h.error("CHN_ECC_COUNT reads " + std::to_string(cleared) + " after the log clear");
  }
  env.finish();
}

// Requests offered while the group holds self-refresh (or, with +state=pd,
// power-down) wake their channel, which serves them and returns to the state
// once it is idle again. Power-down on idle is off, so that only the held
// request can bring a channel back.
LBN_TEST(sr_requests) {
  TopEnv env(h);
  PowerModel power(h, h.io());
  ChannelWatch watch;
  h.add_observer(&power);
  h.add_observer(&watch);
  env.bring_up();
  h.cfg().pd_en = 0;
  env.write_ctrl();
  power.start(h.cfg());
  unsigned rows = std::min(64u, env.data_rows());
  uint64_t limit = static_cast<uint64_t>(h.options().get("return_limit", 4000));
  const bool power_down = h.options().get_string("state", "sr") == "pd";
  const PwrState held = power_down ? PWR_POWER_DOWN : PWR_SELF_REF;
  const char* name = power_down ? "power-down" : "self-refresh";
  auto in_state = [&](int ch) { return power_down ? h.device(ch).power_down() : h.device(ch).self_refresh(); };

  h.io().set_pwr_req(held);
  h.wait_until([&] { return h.io().pwr_state() == held && h.io().pwr_ack(); }, 40000, std::string(name) + " entry");
  h.step(600);

  const int rounds = static_cast<int>(h.options().get("rounds", 3));
  for (int round = 0; round < rounds; ++round) {
    std::array<uint64_t, kChannels> exits_before = power_down ? watch.pdx : watch.srx;
    std::array<uint64_t, kChannels> entries_before = power_down ? watch.pde : watch.sre;
    int channels = round == 1 ? 1 : kChannels;

    // a channel of power-down may be out for a refresh, so wait until it is back
    h.wait_until(
        [&] {
          for (int ch = 0; ch < channels; ++ch) {
            if (!in_state(ch)) return false;
          }
          return true;
        },
        limit, std::string("every channel in ") + name + " before the round");
    watch.first_request_cycle.fill(0);
    watch.first_exit_cycle.fill(0);
    for (int ch = 0; ch < channels; ++ch) {
      for (int i = 0; i < 12; ++i) {
        uint32_t line = make_line(static_cast<unsigned>(1 + (3 * i + round) % (rows - 1)),
                                  static_cast<unsigned>((i + ch) % kBanks), static_cast<unsigned>(i % 4));
        if (i % 3 == 1) {
          env.push(ch, env.make_write(line, ~0ull, 0x00000000ffffffffull));
        } else {
          env.push(ch, env.make_read(line));
        }
      }
    }
    env.wait_quiet(40000, std::string("requests offered in ") + name);
    uint64_t served = h.cycle();
    h.wait_until(
        [&] {
          for (int ch = 0; ch < kChannels; ++ch) {
            if (!in_state(ch)) return false;
          }
          return h.io().pwr_state() == held && h.io().pwr_ack();
        },
        limit, std::string("every channel to return to ") + name);
    std::printf("sr_requests: round %d, %d channels served and back in %s %llu cycles later\n", round, channels,
                name, static_cast<unsigned long long>(h.cycle() - served));
    const auto& exits = power_down ? watch.pdx : watch.srx;
    const auto& entries = power_down ? watch.pde : watch.sre;
    for (int ch = 0; ch < channels; ++ch) {
      std::string who = "ch" + std::to_string(ch) + ": ";
      if (exits[ch] == exits_before[ch]) h.error(who + "requests served without an exit from " + name);
      if (entries[ch] == entries_before[ch]) h.error(who + "no entry into " + name + " after the requests");
      if (watch.first_request_cycle[ch] > watch.first_exit_cycle[ch]) {
        h.error(who + "no request was taken while the channel was in " + name);
      }
    }

    // power-down is also left for refreshes, self-refresh only for requests
    for (int ch = channels; ch < kChannels && !power_down; ++ch) {
      if (exits[ch] != exits_before[ch]) h.error("ch" + std::to_string(ch) + ": left self-refresh with no request");
    }
    h.step(800);
  }

  h.io().set_pwr_req(PWR_ACTIVE);
  env.finish();
  std::printf("sr_requests: pwr_ack rose %llu times and fell %llu times, %llu cycles checked\n",
              static_cast<unsigned long long>(power.ack_rises()), static_cast<unsigned long long>(power.ack_falls()),
              static_cast<unsigned long long>(power.cycles_checked()));
}

// pwr_ack and pwr_state, checked in every cycle by the power model. Phase
// automatic: power-down and self-refresh entered on idle under an active
// request keep the acknowledge high and set no PSTATE_DONE. Phase requested:
// each requested state raises the acknowledge once every channel is in it,
// and PSTATE_DONE is set by each rise.
LBN_TEST(pwr_ack) {
  TopEnv env(h);
  PowerModel power(h, h.io());
  h.add_observer(&power);
  env.bring_up();
  unsigned rows = std::min(64u, env.data_rows());

  auto all_in = [&](PwrState state) {
    for (int ch = 0; ch < kChannels; ++ch) {
      if (power.channel_state(ch) != state) return false;
    }
    return true;
  };
  auto clear_done = [&] { env.write_reg(LBN_IRQ_STATUS, LBN_IRQ_PSTATE_DONE_MASK); };
  auto check_done = [&](bool expected, const char* step) {
    bool done = (env.read_reg(LBN_IRQ_STATUS) & LBN_IRQ_PSTATE_DONE_MASK) != 0;
    if (done != expected) h.error(std::string(step) + ": PSTATE_DONE " + (done ? "set" : "not set"));
  };
  auto check_status = [&](const char* step) {
    uint32_t status = env.read_reg(LBN_PSTATE_STATUS);
    uint32_t expected = (static_cast<uint32_t>(h.io().pwr_state()) << LBN_PSTATE_STATUS_STATE_SHIFT) |
                        (h.io().pwr_ack() ? LBN_PSTATE_STATUS_ACK_MASK : 0) |
                        (static_cast<uint32_t>(power.target()) << LBN_PSTATE_STATUS_TARGET_SHIFT);
    if (status != expected) {
      char text[128];
      std::snprintf(text, sizeof text, "%s: PSTATE_STATUS reads 0x%08x, the ports give 0x%08x", step, status,
                    expected);
      h.error(text);
    }
  };
  auto traffic = [&](int channels, int count) {
    for (int ch = 0; ch < channels; ++ch) {
      for (int i = 0; i < count; ++i) {
        uint32_t line = make_line(static_cast<unsigned>(1 + (5 * i + ch) % (rows - 1)),
                                  static_cast<unsigned>(i % kBanks), static_cast<unsigned>(ch % 4));
        env.push(ch, i % 4 == 3 ? env.make_write(line) : env.make_read(line));
      }
    }
  };
  auto change_ctrl = [&] {
    power.suspend();
    env.write_ctrl();
    power.resume(h.cfg());
  };

  const std::string phase = h.options().get_string("phase", "requested");
  if (phase == "automatic") {
    // automatic power-down under an active request
    power.start(h.cfg());
    clear_done();
    uint64_t falls = power.ack_falls();
    h.wait_until([&] { return all_in(PWR_POWER_DOWN) && h.io().pwr_state() == PWR_POWER_DOWN; }, 4000,
                 "automatic power-down of every channel");
    check_status("automatic power-down");
    traffic(1, 16);
    env.wait_quiet(20000, "traffic on channel 0");
    h.wait_until([&] { return all_in(PWR_POWER_DOWN); }, 4000, "channel 0 back in power-down");
    if (power.ack_falls() != falls) h.error("pwr_ack fell in automatic power-down under an active request");
    check_done(false, "automatic power-down");

    // automatic self-refresh under an active request, entered through power-down
    h.cfg().sr_en = 1;
    h.cfg().sr_idle = static_cast<int>(h.options().get("sr_idle", 300));
    change_ctrl();
    traffic(kChannels, 4);
    env.wait_quiet(20000, "traffic before automatic self-refresh");
    h.step(2);
    clear_done();
    falls = power.ack_falls();
    h.wait_until([&] { return all_in(PWR_SELF_REF) && h.io().pwr_state() == PWR_SELF_REF; }, 20000,
                 "automatic self-refresh of every channel");
    if (power.ack_falls() != falls) h.error("pwr_ack fell in automatic self-refresh under an active request");
    check_done(false, "automatic self-refresh");
    check_status("automatic self-refresh");
    h.step(900);

    // both automatic states off: the channels wake and the acknowledge follows
    h.cfg().sr_en = 0;
    h.cfg().pd_en = 0;
    change_ctrl();
    h.wait_until([&] { return all_in(PWR_ACTIVE) && h.io().pwr_ack(); }, 6000, "every channel active");
  } else {
    // requested states only, with power-down on idle off before the checks start
    h.cfg().pd_en = 0;
    env.write_ctrl();
    h.wait_until([&] { return all_in(PWR_ACTIVE) && h.io().pwr_ack(); }, 6000, "every channel active");
    h.step(4);
    power.start(h.cfg());

    // requested power-down, entered from traffic
    traffic(kChannels, 8);
    h.step(20);
    clear_done();
    h.io().set_pwr_req(PWR_POWER_DOWN);
    env.wait_quiet(20000, "traffic under a power-down request");
    h.wait_until([&] { return h.io().pwr_ack() && all_in(PWR_POWER_DOWN); }, 6000, "requested power-down");
    check_done(true, "requested power-down");
    check_status("requested power-down");

    // requested self-refresh
    clear_done();
    h.io().set_pwr_req(PWR_SELF_REF);
    h.wait_until([&] { return h.io().pwr_ack() && all_in(PWR_SELF_REF); }, 20000, "requested self-refresh");
    check_done(true, "requested self-refresh");
    check_status("requested self-refresh");
    h.step(1200);

    // back to active: every channel must leave
    clear_done();
    h.io().set_pwr_req(PWR_ACTIVE);
    h.wait_until([&] { return all_in(PWR_ACTIVE) && h.io().pwr_ack(); }, 6000, "return to active");
    check_done(true, "return to active");
    check_status("return to active");
  }
  traffic(kChannels, 4);
  env.finish();
  std::printf("pwr_ack: %llu rises and %llu falls of the expected acknowledge, %llu cycles checked\n",
              static_cast<unsigned long long>(power.ack_rises()), static_cast<unsigned long long>(power.ack_falls()),
              static_cast<unsigned long long>(power.cycles_checked()));
}

// One read beat lost inside a saturating stream of reads on one channel.
// Every beat with wrong data must carry the error flag, every tag comes back
// once, and a second stream afterwards returns clean data. +rd_timeout sets
// the return window.
LBN_TEST(lost_beat) {
  TopEnv env(h);
  env.bring_up();
  if (h.options().has("rd_timeout")) {
    h.cfg().rd_timeout = static_cast<int>(h.options().get("rd_timeout", 64));
    env.write_ctrl();
  }
  const int ch = static_cast<int>(h.options().get("channel", 1));
  const unsigned index = static_cast<unsigned>(h.options().get("beat", 0));
  const int lines = static_cast<int>(h.options().get("lines", 256));
  unsigned rows = std::min(64u, env.data_rows());
  Upstream& up = h.up(ch);
  PhyModel& phy = h.phy(ch);

  // every line of the stream holds its own data
  std::vector<uint32_t> stream;
  for (int i = 0; i < lines; ++i) {
    unsigned row = 1 + static_cast<unsigned>(i / 32) % (rows - 1);
    stream.push_back(make_line(row, static_cast<unsigned>(i % kBanks), static_cast<unsigned>(i / kBanks % 4)));
  }
  uint64_t before = h.device(ch).stats().write_lines;
  for (uint32_t line : stream) env.push(ch, env.make_write(line));
  wait_written(env, ch, before + stream.size(), "the stream lines to reach the device");

  // first stream, with the fault
  up.allow_read_error = true;
  env.model().allow_any_error_flag(ch, true);
  size_t done_before = env.model().reads_done(ch).size();
  for (uint32_t line : stream) env.push(ch, env.make_read(line));
  h.step(40);
  phy.drop_read_beat_in_stream(index, 6);
  env.wait_quiet(40000, "the faulted stream");
  if (phy.faults_pending()) h.error("the read stream never ran long enough to drop a beat");
  int flagged = 0;
  const std::vector<TxnReadRecord>& done = env.model().reads_done(ch);
  for (size_t i = done_before; i < done.size(); ++i) flagged += done[i].error_mask != 0;
  uint32_t status = env.read_reg(LBN_CHN(ch) + LBN_CHN_IRQ_STATUS);
  std::printf("lost_beat: beat %u dropped in cycle %llu, %d of %zu lines flagged, RD_FAULT %s\n", index,
              static_cast<unsigned long long>(phy.stream_drop_cycle()), flagged, done.size() - done_before,
              status & LBN_CHN_IRQ_RD_FAULT_MASK ? "set" : "clear");
  if (!flagged) h.error("no line came back with the error flag after the lost beat");
  if (!(status & LBN_CHN_IRQ_RD_FAULT_MASK)) h.error("CHN_IRQ_STATUS.RD_FAULT not set after the lost beat");

  // second stream, clean
  h.step(200);
  up.allow_read_error = false;
  env.model().allow_any_error_flag(ch, false);
  for (uint32_t line : stream) env.push(ch, env.make_read(line));
  env.finish();
}

// SCRUB_ADDR of each channel window: reset value, the bits kept, and a
// patrol that starts at the written line and goes on upward, wrapping at the
// top of the address space.
LBN_TEST(scrub_addr) {
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("scrub_addr needs a build with ECC");
    return;
  }
  ChannelWatch watch;
  h.add_observer(&watch);
  env.bring_up();

  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t value = env.read_reg(LBN_CHN(ch) + kScrubAddr);
    if (value != 0) h.error("ch" + std::to_string(ch) + ": SCRUB_ADDR reads " + std::to_string(value) + " after reset");
  }
  env.write_reg(LBN_CHN(3) + kScrubAddr, 0xffffffffu);
  if (uint32_t value = env.read_reg(LBN_CHN(3) + kScrubAddr); value != kScrubAddrMask) {
    h.error("SCRUB_ADDR written with ones reads " + std::to_string(value));
  }

  // one start line per channel, the last two just below the wrap
  std::array<uint32_t, kChannels> start{};
  for (int ch = 0; ch < kChannels; ++ch) {
    start[ch] = ch >= 6 ? kScrubAddrMask - 1 - static_cast<uint32_t>(ch - 6)
                        : make_line(static_cast<unsigned>(3 + 5 * ch), static_cast<unsigned>(7 - ch), 2);
    env.write_reg(LBN_CHN(ch) + kScrubAddr, start[ch]);
  }
  for (int ch = 0; ch < kChannels; ++ch) {
    uint32_t value = env.read_reg(LBN_CHN(ch) + kScrubAddr);
    if (value != start[ch]) {
      char text[96];
      std::snprintf(text, sizeof text, "ch%d: SCRUB_ADDR reads 0x%06x, written 0x%06x", ch, value, start[ch]);
      h.error(text);
    }
    watch.reads[ch].clear();
  }

  h.cfg().scrub_en = 1;
  h.cfg().scrub_interval = 8;
  env.write_ctrl();
  h.wait_until(
      [&] {
        for (int ch = 0; ch < kChannels; ++ch) {
          if (watch.reads[ch].size() < 6) return false;
        }
        return true;
      },
      20000, "six patrol reads on every channel");
  h.cfg().scrub_en = 0;
  env.write_ctrl();
  h.step(200);

  // a corrected line is read once more by its correction, which is left out
  for (int ch = 0; ch < kChannels; ++ch) {
    std::vector<uint32_t> patrol;
    for (uint32_t line : watch.reads[ch]) {
      if (std::find(patrol.begin(), patrol.end(), line) == patrol.end()) patrol.push_back(line);
    }
    for (size_t i = 0; i < 6 && i < patrol.size(); ++i) {
      uint32_t expected = (start[ch] + static_cast<uint32_t>(i)) & kScrubAddrMask;
      if (patrol[i] != expected) {
        char text[128];
        std::snprintf(text, sizeof text, "ch%d: patrol read %zu of line 0x%06x, expected 0x%06x", ch, i, patrol[i],
                      expected);
        h.error(text);
        break;
      }
    }
    uint32_t next = env.read_reg(LBN_CHN(ch) + kScrubAddr);
    uint32_t last = patrol.back();
    if (next != ((last + 1) & kScrubAddrMask)) {
      char text[128];
      std::snprintf(text, sizeof text, "ch%d: SCRUB_ADDR reads 0x%06x after a patrol read of 0x%06x", ch, next, last);
      h.error(text);
    }
  }
  env.finish();
}

// Both fields of CHN_ECC_COUNT stop at 0xFFFF: eight lines, each with a
// corrected and an uncorrectable word, are read until both would pass it.
LBN_TEST(ecc_saturate) {
  TopEnv env(h);
  if (!h.build().ecc) {
    h.error("ecc_saturate needs a build with ECC");
    return;
  }
  env.bring_up();
  const int ch = static_cast<int>(h.options().get("channel", 4));
  const uint32_t count_reg = LBN_CHN(ch) + LBN_CHN_ECC_COUNT;
  const uint64_t reads = static_cast<uint64_t>(h.options().get("reads", 0x10000 + 40));
  h.up(ch).allow_read_error = true;

  std::vector<uint32_t> lines;
  for (unsigned b = 0; b < kBanks; ++b) lines.push_back(make_line(3, b, b % 4));
  uint64_t before = h.device(ch).stats().write_lines;
  for (uint32_t line : lines) env.push(ch, env.make_write(line));
  wait_written(env, ch, before + lines.size(), "the lines to reach the device");
  for (uint32_t line : lines) {
    plant(h, ch, line, 1, {6});
    plant(h, ch, line, 12, {30, 31});
    env.model().allow_error(ch, line, 3);
  }
  env.write_reg(LBN_CHN(ch) + LBN_CHN_LOG_CTRL, 1);
  env.model().clear_ecc_count(ch);

  uint64_t sent = 0;
  h.up(ch).generator = [&](UpOp& op) {
    if (sent >= reads) return false;
    op = env.make_read(lines[sent++ % lines.size()]);
    return true;
  };
  h.wait_until([&] { return sent >= reads && env.quiet(); }, 40 * reads, "the reads to complete");
  h.up(ch).generator = nullptr;

  uint32_t count = env.read_reg(count_reg);
  std::printf("ecc_saturate: %llu reads, CHN_ECC_COUNT 0x%08x, the model 0x%08x\n",
              static_cast<unsigned long long>(reads), count, env.model().ecc_count(ch));
  if (env.model().ecc_count(ch) != 0xffffffffu) h.error("the model did not reach saturation");
  if (count != 0xffffffffu) h.error("CHN_ECC_COUNT does not stop at 0xFFFF in both fields");

  for (uint32_t line : lines) env.push(ch, env.make_write(line));
  env.finish();
}
