#include "txn_model.h"

#include <algorithm>
#include <cstdio>

namespace lbn {

namespace {

std::string hex_line(uint32_t line) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%06x", line);
  return text;
}

uint8_t beat_byte(const Beat& beat, int index) { return static_cast<uint8_t>(beat.word[index / 8] >> (8 * (index % 8))); }

// data columns: the 56 bytes of weight 3 in ascending order, then 0x1f rotated
const std::array<uint8_t, 64>& ecc_columns() {
  static const std::array<uint8_t, 64> columns = [] {
    std::array<uint8_t, 64> out{};
    int n = 0;
    for (int value = 0; value < 256; ++value) {
      if (__builtin_popcount(static_cast<unsigned>(value)) == 3) out[n++] = static_cast<uint8_t>(value);
    }
    for (int r = 0; r < 8; ++r) out[n++] = static_cast<uint8_t>(((0x1fu << r) | (0x1fu >> (8 - r))) & 0xff);
    return out;
  }();
  return columns;
}

}  // namespace

uint8_t ecc_check_byte(uint64_t data) {
  uint8_t check = 0;
  for (int j = 0; j < 64; ++j) {
    if ((data >> j) & 1) check ^= ecc_columns()[j];
  }
  return check;
}

int ecc_classify(uint64_t data, uint8_t check) {
  uint8_t syndrome = static_cast<uint8_t>(ecc_check_byte(data) ^ check);
  if (!syndrome) return 0;
  if (__builtin_popcount(syndrome) == 1) return 1;
  for (uint8_t column : ecc_columns()) {
    if (column == syndrome) return 1;
  }
  return 2;
}

TxnModel::TxnModel(Reporter& reporter) : reporter_(reporter) {}

void TxnModel::fail(int ch, uint64_t cycle, const std::string& text) {
  reporter_.error("txn model: cycle " + std::to_string(cycle) + " ch" + std::to_string(ch) + ": " + text);
}

void TxnModel::expect_dfi_error(int ch, unsigned word, unsigned bits) {
  channel_[ch].injections.push_back(Injection{word, bits});
}

void TxnModel::apply(LineImage& image, const Write& write) {
  for (unsigned k = 0; k < write.beats; ++k) {
    for (int i = 0; i < 64; ++i) {
      if (!((write.mask[k] >> i) & 1)) continue;
      image.byte[64 * k + i] = beat_byte(write.data[k], i);
      image.known[k] |= 1ull << i;
    }
  }
}

// Writes accepted before seq, applied in request order over the folded image.
LineImage TxnModel::image_before(int ch, uint32_t line, uint64_t seq, unsigned beat, bool* complete) const {
  const Channel& c = channel_[ch];
  LineImage image;
  auto found = c.lines.find(line);
  if (found != c.lines.end() && found->second.has_folded) {
    image = found->second.folded;
  } else if (base) {
    auto disturbed = c.disturbed.find(line);
    image = base(ch, line, disturbed != c.disturbed.end() && disturbed->second);
  }
  if (complete) *complete = true;
  if (found == c.lines.end()) return image;
  for (const auto& write : found->second.writes) {
    if (write->seq >= seq) break;
    if (write->beats <= beat && complete) *complete = false;
    apply(image, *write);
  }
  return image;
}

// A write joins the folded image once every read that is still outstanding
// was accepted after it.
void TxnModel::fold(int ch, uint32_t line) {
  Channel& c = channel_[ch];
  auto found = c.lines.find(line);
  if (found == c.lines.end()) return;
  uint64_t oldest_read = UINT64_MAX;
  for (const auto& [tag, read] : c.reads) oldest_read = std::min(oldest_read, read.seq);
  LineHistory& history = found->second;
  while (!history.writes.empty()) {
    const Write& write = *history.writes.front();
    if (write.beats < 2 || write.seq > oldest_read) break;
    if (!history.has_folded) {
      auto disturbed = c.disturbed.find(line);
      history.folded = base ? base(ch, line, disturbed != c.disturbed.end() && disturbed->second) : LineImage{};
      history.has_folded = true;
    }
    apply(history.folded, write);
    history.writes.pop_front();
  }
}

LineImage TxnModel::expected_now(int ch, uint32_t line) const {
  return image_before(ch, line, UINT64_MAX, 0, nullptr);
}

std::vector<uint32_t> TxnModel::written_lines(int ch) const {
  std::vector<uint32_t> lines;
  for (const auto& [line, history] : channel_[ch].lines) lines.push_back(line);
  std::sort(lines.begin(), lines.end());
  return lines;
}

bool TxnModel::poisoned(int ch, uint32_t line, unsigned beat) const {
  auto found = channel_[ch].poison.find(line);
  return found != channel_[ch].poison.end() && ((found->second >> beat) & 1);
}

void TxnModel::abandon(int ch) {
  Channel& c = channel_[ch];
  c.stats.abandoned += c.reads.size() + c.awaiting_response.size();
  for (const auto& [line, history] : c.lines) {
    if (!history.writes.empty() || history.has_folded) c.disturbed[line] = true;
  }
  c.lines.clear();
  c.reads.clear();
  c.awaiting_beats.clear();
  c.awaiting_response.clear();
  c.line_in_progress = -1;
  c.dfi_reads.clear();
  c.injections.clear();
  c.poison.clear();
  c.last_response_cycle = 0;
  c.read_credits = kReadCredits;
  c.write_credits = kWriteCredits;
}

void TxnModel::on_core_reset(uint64_t cycle, bool asserted) {
  (void)cycle;
  if (!asserted) return;
  for (int ch = 0; ch < kChannels; ++ch) {
    abandon(ch);
    channel_[ch].busy = true;
    clear_ecc_count(ch);
  }
}

void TxnModel::on_init_busy(int ch, uint64_t cycle, bool busy) {
  (void)cycle;
  Channel& c = channel_[ch];
  if (busy && !c.busy) abandon(ch);
  c.busy = busy;
}

void TxnModel::on_up_req(int ch, uint64_t cycle, const UpReq& req) {
  Channel& c = channel_[ch];
  if (c.busy) {
    fail(ch, cycle, "request accepted while up_init_busy is high");
    return;
  }
  uint64_t seq = ++c.seq;
  if (keep_arrivals_) c.arrivals.push_back(Arrival{cycle, req.write, req.addr});
  if (req.write) {
    if (c.write_credits <= 0) fail(ch, cycle, "write accepted with no write credit held");
    --c.write_credits;
    auto write = std::make_shared<Write>();
    write->seq = seq;
    write->addr = req.addr;
    write->tag = req.tag;
    write->req_cycle = cycle;
    c.lines[req.addr].writes.push_back(write);
    c.awaiting_beats.push_back(write);
    c.awaiting_response.push_back(write);
    ++c.stats.writes;
    if (req.critical) ++c.stats.critical_writes;
    return;
  }
  if (c.read_credits <= 0) fail(ch, cycle, "read accepted with no read credit held");
  --c.read_credits;
  if (c.reads.count(req.tag)) {
    fail(ch, cycle, "read tag " + std::to_string(req.tag) + " reused while busy");
    return;
  }
  Read read;
  read.seq = seq;
  read.addr = req.addr;
  read.req_cycle = cycle;
  read.record.addr = req.addr;
  read.record.tag = req.tag;
  read.record.critical = req.critical;
  read.record.req_cycle = cycle;
  c.reads[req.tag] = read;
  ++c.stats.reads;
  if (req.critical) ++c.stats.critical_reads;
}

void TxnModel::on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) {
  Channel& c = channel_[ch];
  if (c.busy) return;
  if (c.awaiting_beats.empty()) {
    fail(ch, cycle, "write beat with no write awaiting data");
    return;
  }
  Write& write = *c.awaiting_beats.front();
  if (write.tag != tag || write.beats != beat) {
    fail(ch, cycle,
         "write beat " + std::to_string(beat) + " of tag " + std::to_string(tag) + " where beat " +
             std::to_string(write.beats) + " of tag " + std::to_string(write.tag) + " is due");
  }
  write.data[write.beats & 1] = data;
  write.mask[write.beats & 1] = mask;
  ++write.beats;
  write.last_beat_cycle = cycle;
  if (write.beats == 2) {
    uint32_t line = write.addr;
    c.awaiting_beats.pop_front();
    fold(ch, line);
  }
}

void TxnModel::on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) {
  Channel& c = channel_[ch];
  if (c.busy) return;
  auto found = c.reads.find(beat.tag);
  if (found == c.reads.end()) {
    fail(ch, cycle, "read beat for tag " + std::to_string(beat.tag) + " with no read outstanding");
    return;
  }
  Read& read = found->second;
  if (c.line_in_progress >= 0 && c.line_in_progress != static_cast<int>(beat.tag)) {
    fail(ch, cycle, "beat of tag " + std::to_string(beat.tag) + " between the beats of tag " +
                        std::to_string(c.line_in_progress));
  }
  unsigned due = read.beat0 ? 1 : 0;
  if (beat.beat != due) {
    fail(ch, cycle, "tag " + std::to_string(beat.tag) + " beat " + std::to_string(beat.beat) + " where beat " +
                        std::to_string(due) + " is due");
  }

  // expected bytes from every write accepted before the read
  unsigned k = due;
  bool complete = true;
  LineImage image = image_before(ch, read.addr, read.seq, k, &complete);
  if (!complete) {
    fail(ch, cycle, "read of line " + hex_line(read.addr) + " returned beat " + std::to_string(k) +
                        " before the data of an earlier write to the line arrived");
  }
  bool all_known = image.known[k] == ~0ull;
  bool flag_allowed = !all_known || poisoned(ch, read.addr, k) || c.any_flag;
  if (line_error_flag_) {
    flag_allowed |= poisoned(ch, read.addr, k ^ 1) || image.known[k ^ 1] != ~0ull;
  }
  if (beat.error) {
    ++c.stats.error_beats;
    read.record.error_mask |= 1u << k;
    if (!flag_allowed) {
      fail(ch, cycle, "error flag on line " + hex_line(read.addr) + " beat " + std::to_string(k) +
                          " with no injected error");
    }
  }
  if (!beat.error) {
    int mismatches = 0;
    int first = -1;
    for (int i = 0; i < 64; ++i) {
      if (!((image.known[k] >> i) & 1)) {
        ++c.stats.bytes_unknown;
        continue;
      }
      ++c.stats.bytes_checked;
      if (beat_byte(beat.data, i) != image.byte[64 * k + i]) {
        if (first < 0) first = i;
        ++mismatches;
      }
    }
    if (mismatches) {
      int w = first / 8;
      uint64_t want = 0;
      for (int b = 0; b < 8; ++b) want |= uint64_t(image.byte[64 * k + 8 * w + b]) << (8 * b);
      char text[200];
      std::snprintf(text, sizeof text,
                    "read of line 0x%06x tag %u beat %u: %d bytes wrong, word %d is %016llx, expected %016llx",
                    read.addr, beat.tag, k, mismatches, w, static_cast<unsigned long long>(beat.data.word[w]),
                    static_cast<unsigned long long>(want));
      fail(ch, cycle, text);
    }
  }

  read.record.data[k] = beat.data;
  if (!read.beat0) {
    read.beat0 = true;
    read.record.first_beat_cycle = cycle;
    c.line_in_progress = static_cast<int>(beat.tag);
    return;
  }
  c.line_in_progress = -1;
  read.record.last_beat_cycle = cycle;
  c.done.push_back(read.record);
  ++c.stats.reads_done;
  if (read.record.critical) ++c.stats.critical_reads_done;
  uint32_t line = read.addr;
  c.reads.erase(found);
  fold(ch, line);
}

void TxnModel::on_up_wrsp(int ch, uint64_t cycle, unsigned tag) {
  Channel& c = channel_[ch];
  if (c.busy) return;
  if (c.awaiting_response.empty()) {
    fail(ch, cycle, "write response for tag " + std::to_string(tag) + " with no write outstanding");
    return;
  }
  auto found = c.awaiting_response.begin();
  if ((*found)->tag != tag) {
    fail(ch, cycle, "write response for tag " + std::to_string(tag) + " where the oldest write has tag " +
                        std::to_string((*found)->tag));
    while (found != c.awaiting_response.end() && (*found)->tag != tag) ++found;
    if (found == c.awaiting_response.end()) return;
  }
  if ((*found)->beats < 2 || (*found)->last_beat_cycle >= cycle) {
    fail(ch, cycle, "write response for tag " + std::to_string(tag) + " before both data beats were taken");
  } else if (response_timing_) {
    uint64_t due = std::max((*found)->last_beat_cycle, c.last_response_cycle) + 1;
    if (cycle != due) {
      fail(ch, cycle, "write response for tag " + std::to_string(tag) + " due in cycle " + std::to_string(due) +
                          " (second beat in cycle " + std::to_string((*found)->last_beat_cycle) + ")");
    }
  }
  c.last_response_cycle = cycle;
  c.awaiting_response.erase(found);
  ++c.stats.write_responses;
}

void TxnModel::on_credit(int ch, uint64_t cycle, unsigned read_credits, unsigned write_credits) {
  Channel& c = channel_[ch];
  if (c.busy) return;
  if (read_credits > 2) fail(ch, cycle, "up_rd_credit above 2");
  c.read_credits += static_cast<int>(read_credits);
  c.write_credits += static_cast<int>(write_credits);
  if (c.read_credits > kReadCredits) {
    fail(ch, cycle, "read credits returned beyond " + std::to_string(kReadCredits));
    c.read_credits = kReadCredits;
  }
  if (c.write_credits > kWriteCredits) {
    fail(ch, cycle, "write credits returned beyond " + std::to_string(kWriteCredits));
    c.write_credits = kWriteCredits;
  }
}

void TxnModel::on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) {
  (void)cycle;
  (void)slot;
  if (cmd.op == RowOp::ACT) ++channel_[ch].stats.dfi_acts;
}

void TxnModel::on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) {
  (void)cycle;
  (void)slot;
  Channel& c = channel_[ch];
  ++c.stats.dfi_atoms;
  bool read = event.cmd.op == ColOp::RD || event.cmd.op == ColOp::RDA;
  if ((event.cmd.col & 3) != 0) return;
  if (read) {
    c.dfi_reads.push_back(DfiRead{event.line, event.line_valid, 0});
    ++c.stats.dfi_read_lines;
  } else {
    ++c.stats.dfi_write_lines;
  }
}

void TxnModel::on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) {
  Channel& c = channel_[ch];
  DfiRead read;
  unsigned beat = 0;
  if (!c.dfi_reads.empty()) {
    DfiRead& line = c.dfi_reads.front();
    for (int w = 0; w < kBeatWords; ++w) {
      int decode = ecc_classify(data.word[w], static_cast<uint8_t>(check >> (8 * w)));
      line.sbe |= decode == 1;
      line.dbe |= decode == 2;
    }
    read = line;
    beat = line.beats++;
    if (line.beats >= 2) {
      if (line.sbe && c.ecc_sbe < 0xffff) ++c.ecc_sbe;
      if (line.dbe && c.ecc_dbe < 0xffff) ++c.ecc_dbe;
      c.stats.sbe_lines += line.sbe;
      c.stats.dbe_lines += line.dbe;
      c.dfi_reads.pop_front();
    }
  }
  if (c.injections.empty()) return;
  Injection injection = c.injections.front();
  c.injections.pop_front();
  if (!read.valid) {
    fail(ch, cycle, "injected read error on a beat with no read command before it");
    return;
  }
  if (injection.bits >= 2) {
    c.poison[read.addr] |= 1u << beat;
    ++c.stats.dbe_injected;
  } else {
    ++c.stats.sbe_injected;
  }
  if (reporter_.verbose()) {
    reporter_.info("txn model: ch" + std::to_string(ch) + " " + std::to_string(injection.bits) +
                   "-bit error injected on line " + hex_line(read.addr) + " beat " + std::to_string(beat) +
                   " word " + std::to_string(injection.word));
  }
}

// A lost beat still takes its place in the line, so that later beats pair up.
void TxnModel::on_dfi_rddata_lost(int ch, uint64_t cycle) {
  (void)cycle;
  Channel& c = channel_[ch];
  if (c.dfi_reads.empty()) return;
  if (++c.dfi_reads.front().beats >= 2) c.dfi_reads.pop_front();
}

uint32_t TxnModel::ecc_count(int ch) const {
  return channel_[ch].ecc_sbe | (channel_[ch].ecc_dbe << 16);
}

bool TxnModel::quiet(int ch) const {
  const Channel& c = channel_[ch];
  return c.reads.empty() && c.awaiting_response.empty() && c.awaiting_beats.empty();
}

void TxnModel::final_check() {
  for (int ch = 0; ch < kChannels; ++ch) {
    const Channel& c = channel_[ch];
    std::string who = "txn model: ch" + std::to_string(ch) + ": ";
    if (!c.reads.empty()) {
      size_t critical = 0;
      for (const auto& [tag, read] : c.reads) critical += read.record.critical;
      reporter_.error(who + std::to_string(c.reads.size() - critical) + " ordinary and " +
                      std::to_string(critical) + " critical reads never completed");
    }
    if (!c.awaiting_response.empty()) {
      reporter_.error(who + std::to_string(c.awaiting_response.size()) + " writes never answered");
    }
    if (!c.awaiting_beats.empty()) {
      reporter_.error(who + std::to_string(c.awaiting_beats.size()) + " writes still missing data beats");
    }
    if (c.busy) continue;
    if (c.read_credits != kReadCredits) {
      reporter_.error(who + "read credits " + std::to_string(c.read_credits) + " of " +
                      std::to_string(kReadCredits) + " home at the end");
    }
    if (c.write_credits != kWriteCredits) {
      reporter_.error(who + "write credits " + std::to_string(c.write_credits) + " of " +
                      std::to_string(kWriteCredits) + " home at the end");
    }
  }
  print_class_counts();
}

// per-class counts, printed only when a request carried the class bit
void TxnModel::print_class_counts() const {
  for (int ch = 0; ch < kChannels; ++ch) {
    const TxnStats& s = channel_[ch].stats;
    if (!s.critical_reads && !s.critical_writes) continue;
    std::printf("txn model ch%d: reads accepted %llu ordinary %llu critical, completed %llu ordinary %llu critical, "
                "writes %llu of which %llu with the class bit\n",
                ch, static_cast<unsigned long long>(s.reads - s.critical_reads),
                static_cast<unsigned long long>(s.critical_reads),
                static_cast<unsigned long long>(s.reads_done - s.critical_reads_done),
                static_cast<unsigned long long>(s.critical_reads_done), static_cast<unsigned long long>(s.writes),
                static_cast<unsigned long long>(s.critical_writes));
  }
}

}  // namespace lbn
