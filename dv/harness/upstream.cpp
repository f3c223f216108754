#include "upstream.h"

#include <algorithm>
#include <cstdio>

namespace lbn {

// nearest-rank percentile
LatencySummary summarize_latency(std::vector<uint32_t> latencies) {
  LatencySummary summary;
  summary.count = latencies.size();
  if (latencies.empty()) return summary;
  std::sort(latencies.begin(), latencies.end());
  uint64_t sum = 0;
  for (uint32_t latency : latencies) sum += latency;
  summary.mean = double(sum) / double(latencies.size());
  size_t rank = (latencies.size() * 99 + 99) / 100;
  summary.p99 = latencies[rank - 1];
  summary.max = latencies.back();
  return summary;
}

ShadowLine Shadow::get(uint32_t line) const {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  return base ? base(line) : ShadowLine{};
}

void Shadow::write(const UpOp& op) {
  auto it = lines_.find(op.addr);
  if (it == lines_.end()) it = lines_.emplace(op.addr, get(op.addr)).first;
  ShadowLine& line = it->second;
  for (int i = 0; i < kLineBytes; ++i) {
    if (!((op.mask[i / 64] >> (i % 64)) & 1)) continue;
    line.byte[i] = static_cast<uint8_t>(op.data[i / 8] >> (8 * (i % 8)));
    line.known[i / 64] |= 1ull << (i % 64);
  }
}

void Shadow::forget_all() {
  for (auto it = lines_.begin(); it != lines_.end();) {
    if (refilled && refilled(it->first)) {
      it = lines_.erase(it);
    } else {
      it->second.known = {0, 0};
      ++it;
    }
  }
}

Upstream::Upstream(int ch, Reporter& reporter, DutIo& io, const std::vector<Observer*>& observers, uint64_t seed)
    : ch_(ch), reporter_(reporter), io_(io), observers_(observers), rng_(seed * 0x9e3779b97f4a7c15ull + ch) {}

void Upstream::error(uint64_t cycle, const std::string& text) {
  reporter_.error("cycle " + std::to_string(cycle) + " ch" + std::to_string(ch_) + ": " + text);
}

bool Upstream::idle() const {
  return pending_.empty() && !offer_valid_ && beats_.empty() && reads_.empty() && writes_.empty();
}

bool Upstream::take_next(UpOp& op) {
  if (pending_.empty()) {
    UpOp next;
    if (!generator || !generator(next)) return false;
    pending_.push_back(next);
  }
  op = pending_.front();
  return true;
}

int Upstream::pick_tag(std::vector<bool>& busy) {
  int start = static_cast<int>(rng_() % kTags);
  for (int i = 0; i < kTags; ++i) {
    int tag = (start + i) % kTags;
    if (!busy[tag]) return tag;
  }
  return -1;
}

void Upstream::drive(uint64_t cycle) {
  (void)cycle;
  if (!busy_ || offer_while_busy) {
    // request
    if (!offer_valid_) {
      UpOp op;
      if (gap_ > 0) {
        --gap_;
      } else if (take_next(op)) {
        bool credit = op.write ? write_credits_ > 0 : read_credits_ > 0;
        int tag = pick_tag(op.write ? write_tag_busy_ : read_tag_busy_);
        if (credit && tag >= 0) {
          pending_.pop_front();
          (op.write ? write_tag_busy_ : read_tag_busy_)[tag] = true;
          --(op.write ? write_credits_ : read_credits_);
          offer_ = op;
          offer_req_ = UpReq{op.write, op.critical, op.addr, static_cast<unsigned>(tag)};
          offer_valid_ = true;
          if (op.write) {
            for (unsigned k = 0; k < 2; ++k) {
              PendingBeat beat;
              for (int w = 0; w < kBeatWords; ++w) beat.data.word[w] = op.data[k * kBeatWords + w];
              beat.mask = op.mask[k];
              beat.tag = static_cast<unsigned>(tag);
              beat.index = k;
              if (op.beat_gap[k] >= 0) {
                beat.gap = op.beat_gap[k];
              } else if (wbeat_gap_percent > 0 && static_cast<int>(rng_() % 100) < wbeat_gap_percent) {
                beat.gap = 1 + static_cast<int>(rng_() % wbeat_gap_max);
              }
              beats_.push_back(beat);
            }
          }
        }
      }
    }
  }

  if (!busy_) {
    // write beats
    if (!beat_valid_ && !beats_.empty()) {
      if (beats_.front().gap > 0) {
        --beats_.front().gap;
      } else {
        beat_valid_ = true;
      }
    }
  }

  io_.set_req(ch_, offer_valid_ && (!busy_ || offer_while_busy), offer_req_);
  if (beat_valid_ && !busy_) {
    io_.set_wdata(ch_, true, beats_.front().data, beats_.front().mask);
  } else {
    Beat junk;
    for (auto& w : junk.word) w = rng_();
    io_.set_wdata(ch_, false, junk, rng_());
  }
  rdata_ready_ = static_cast<int>(rng_() % 100) < rdata_ready_percent;
  wrsp_ready_ = static_cast<int>(rng_() % 100) < wrsp_ready_percent;
  io_.set_rdata_ready(ch_, rdata_ready_);
  io_.set_wrsp_ready(ch_, wrsp_ready_);
}

void Upstream::sample(uint64_t cycle) {
  bool busy = io_.init_busy(ch_);
  if (busy != busy_ || !busy_seen_) {
    for (auto* o : observers_) o->on_init_busy(ch_, cycle, busy);
  }
  busy_seen_ = true;

  // request handshake
  if (io_.req_valid(ch_) && io_.req_ready(ch_)) {
    if (busy) error(cycle, "request accepted while up_init_busy is high");
    for (auto* o : observers_) o->on_up_req(ch_, cycle, offer_req_);
    if (offer_.write) {
      writes_[offer_req_.tag] = OutstandingWrite{offer_.addr, cycle};
      write_order_.push_back(offer_req_.tag);
      shadow.write(offer_);
      ++stats_.writes;
    } else {
      OutstandingRead read;
      read.addr = offer_.addr;
      read.critical = offer_.critical;
      read.req_cycle = cycle;
      read.expected = shadow.get(offer_.addr);
      reads_[offer_req_.tag] = read;
      ++stats_.reads;
    }
    offer_valid_ = false;
    gap_ = offer_.gap;
  }

  // write beat handshake
  if (io_.wdata_valid(ch_) && io_.wdata_ready(ch_) && !beats_.empty()) {
    if (busy) error(cycle, "write beat accepted while up_init_busy is high");
    const PendingBeat& beat = beats_.front();
    for (auto* o : observers_) o->on_up_wbeat(ch_, cycle, beat.tag, beat.index, beat.data, beat.mask);
    beats_.pop_front();
    beat_valid_ = false;
    ++stats_.write_beats;
  }

  // read data and write responses
  bool rdata_valid = io_.rdata_valid(ch_);
  if (rdata_held_ && !busy) {
    UpReadBeat now = io_.rdata(ch_);
    if (!rdata_valid || !(now.data == rdata_last_.data) || now.tag != rdata_last_.tag ||
        now.beat != rdata_last_.beat || now.error != rdata_last_.error) {
      error(cycle, "read beat changed or withdrawn before up_rdata_ready");
    }
  }
  rdata_held_ = false;
  if (rdata_valid) {
    if (busy) error(cycle, "read data valid while up_init_busy is high");
    if (rdata_ready_) {
      read_beat(cycle, io_.rdata(ch_));
    } else {
      rdata_held_ = true;
      rdata_last_ = io_.rdata(ch_);
    }
  }
  bool wrsp_valid = io_.wrsp_valid(ch_);
  if (wrsp_held_ && !busy && (!wrsp_valid || io_.wrsp_tag(ch_) != wrsp_last_)) {
    error(cycle, "write response changed or withdrawn before up_wrsp_ready");
  }
  wrsp_held_ = false;
  if (wrsp_valid) {
    if (busy) error(cycle, "write response valid while up_init_busy is high");
    if (wrsp_ready_) {
      write_response(cycle, io_.wrsp_tag(ch_));
    } else {
      wrsp_held_ = true;
      wrsp_last_ = io_.wrsp_tag(ch_);
    }
  }

  // credits
  unsigned rd = io_.rd_credit(ch_);
  unsigned wr = io_.wr_credit(ch_);
  if (rd || wr) {
    for (auto* o : observers_) o->on_credit(ch_, cycle, rd, wr);
    read_credits_ += static_cast<int>(rd);
    write_credits_ += static_cast<int>(wr);
    if (read_credits_ > kReadCredits) {
      error(cycle, "read credits returned beyond " + std::to_string(kReadCredits));
      read_credits_ = kReadCredits;
    }
    if (write_credits_ > kWriteCredits) {
      error(cycle, "write credits returned beyond " + std::to_string(kWriteCredits));
      write_credits_ = kWriteCredits;
    }
  }

  // time-out of the oldest read
  for (const auto& [tag, read] : reads_) {
    if (cycle - read.req_cycle == read_timeout) {
      error(cycle, "read tag " + std::to_string(tag) + " outstanding for " + std::to_string(read_timeout) + " cycles");
    }
  }

  if (busy) drop_all(cycle);
  busy_ = busy;
}

void Upstream::drop_all(uint64_t cycle) {
  (void)cycle;
  stats_.dropped += reads_.size() + writes_.size();
  reads_.clear();
  writes_.clear();
  write_order_.clear();
  rdata_held_ = false;
  wrsp_held_ = false;
  beats_.clear();
  beat_valid_ = false;
  read_tag_busy_.assign(kTags, false);
  write_tag_busy_.assign(kTags, false);
  read_credits_ = kReadCredits;
  write_credits_ = kWriteCredits;
  if (offer_valid_ && offer_while_busy) {
    (offer_.write ? write_tag_busy_ : read_tag_busy_)[offer_req_.tag] = true;
    --(offer_.write ? write_credits_ : read_credits_);
    if (offer_.write) {
      for (unsigned k = 0; k < 2; ++k) {
        PendingBeat beat;
        for (int w = 0; w < kBeatWords; ++w) beat.data.word[w] = offer_.data[k * kBeatWords + w];
        beat.mask = offer_.mask[k];
        beat.tag = offer_req_.tag;
        beat.index = k;
        beat.gap = std::max(0, offer_.beat_gap[k]);
        beats_.push_back(beat);
      }
    }
  } else if (offer_valid_) {
    pending_.push_front(offer_);
    offer_valid_ = false;
  }
  line_in_progress_ = -1;
  if (!busy_) shadow.forget_all();
}

void Upstream::read_beat(uint64_t cycle, const UpReadBeat& beat) {
  for (auto* o : observers_) o->on_up_rbeat(ch_, cycle, beat);
  ++stats_.read_beats;
  auto it = reads_.find(beat.tag);
  if (it == reads_.end()) {
    error(cycle, "read beat for tag " + std::to_string(beat.tag) + " with no read outstanding");
    return;
  }
  OutstandingRead& read = it->second;

  // beat order
  if (line_in_progress_ >= 0 && line_in_progress_ != static_cast<int>(beat.tag)) {
    error(cycle, "beat of tag " + std::to_string(beat.tag) + " inside the line of tag " +
                     std::to_string(line_in_progress_));
  }
  unsigned expected_beat = read.beat0 ? 1 : 0;
  if (beat.beat != expected_beat) {
    error(cycle, "tag " + std::to_string(beat.tag) + " returned beat " + std::to_string(beat.beat) + " where beat " +
                     std::to_string(expected_beat) + " is next");
  }

  // data against the request-order expectation
  unsigned k = beat.beat & 1;
  bool all_known = true;
  int mismatches = 0;
  int first_bad = -1;
  for (int i = 0; i < 64; ++i) {
    int byte_index = 64 * static_cast<int>(k) + i;
    if (!((read.expected.known[k] >> i) & 1)) {
      all_known = false;
      ++stats_.unchecked_bytes;
      continue;
    }
    ++stats_.checked_bytes;
    uint8_t seen = static_cast<uint8_t>(beat.data.word[i / 8] >> (8 * (i % 8)));
    if (seen != read.expected.byte[byte_index]) {
      if (first_bad < 0) first_bad = i;
      ++mismatches;
    }
  }
  if (beat.error) ++stats_.error_beats;
  if (mismatches && !(beat.error && allow_read_error)) {
    int w = first_bad / 8;
    uint64_t want = 0;
    for (int b = 0; b < 8; ++b) want |= uint64_t(read.expected.byte[64 * k + 8 * w + b]) << (8 * b);
    char text[200];
    std::snprintf(text, sizeof text,
                  "read data mismatch: line 0x%06x tag %u beat %u, %d bytes differ, word %d seen %016llx expected "
                  "%016llx%s",
                  read.addr, beat.tag, k, mismatches, w, static_cast<unsigned long long>(beat.data.word[w]),
                  static_cast<unsigned long long>(want), beat.error ? " (error flag set)" : "");
    error(cycle, text);
  }
  if (beat.error && all_known && !allow_read_error) {
    char text[96];
    std::snprintf(text, sizeof text, "error flag on line 0x%06x tag %u beat %u", read.addr, beat.tag, k);
    error(cycle, text);
  }

  read.error |= beat.error;
  if (!read.beat0) {
    read.beat0 = true;
    read.first_beat_cycle = cycle;
    line_in_progress_ = static_cast<int>(beat.tag);
    return;
  }

  line_in_progress_ = -1;
  ReadDone done{read.addr, beat.tag, read.req_cycle, read.first_beat_cycle, cycle, read.error, read.critical};
  uint64_t latency = read.first_beat_cycle - read.req_cycle;
  stats_.class_latency[read.critical ? 1 : 0].push_back(static_cast<uint32_t>(latency));
  stats_.latency_sum += latency;
  if (latency > stats_.latency_max) stats_.latency_max = latency;
  if (latency < stats_.latency_min) stats_.latency_min = latency;
  ++stats_.read_done;
  read_tag_busy_[beat.tag] = false;
  reads_.erase(it);
  if (on_read_done) on_read_done(done);
}

void Upstream::write_response(uint64_t cycle, unsigned tag) {
  for (auto* o : observers_) o->on_up_wrsp(ch_, cycle, tag);
  auto it = writes_.find(tag);
  if (it == writes_.end()) {
    error(cycle, "write response for tag " + std::to_string(tag) + " with no write outstanding");
    return;
  }
  if (write_order_.empty() || write_order_.front() != tag) {
    error(cycle, "write response for tag " + std::to_string(tag) + " out of request order, tag " +
                     std::to_string(write_order_.empty() ? 0 : write_order_.front()) + " is older");
  }
  for (auto order = write_order_.begin(); order != write_order_.end(); ++order) {
    if (*order == tag) {
      write_order_.erase(order);
      break;
    }
  }
  writes_.erase(it);
  write_tag_busy_[tag] = false;
  ++stats_.write_done;
}

void Upstream::check_quiescent() {
  std::string who = "ch" + std::to_string(ch_) + ": ";
  if (!reads_.empty()) reporter_.error(who + std::to_string(reads_.size()) + " reads never completed");
  if (!writes_.empty()) reporter_.error(who + std::to_string(writes_.size()) + " writes never answered");
  if (read_credits_ != kReadCredits) {
    reporter_.error(who + "read credits " + std::to_string(read_credits_) + " of " + std::to_string(kReadCredits) +
                    " home at the end");
  }
  if (write_credits_ != kWriteCredits) {
    reporter_.error(who + "write credits " + std::to_string(write_credits_) + " of " +
                    std::to_string(kWriteCredits) + " home at the end");
  }
}

}  // namespace lbn
