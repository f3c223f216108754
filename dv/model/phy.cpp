#include "phy.h"

#include <algorithm>
#include <cstdio>
#include <string>

namespace lbn {

constexpr uint64_t kResetLowCycles = 451;

PhyModel::PhyModel(int ch, Reporter& reporter, DeviceModel& device, DutIo& io,
                   const std::vector<Observer*>& observers, uint64_t seed)
    : ch_(ch),
      reporter_(reporter),
      device_(device),
      io_(io),
      observers_(observers),
      random_state_(seed * 0x2545f4914f6cdd1dull + 0x1234567ull * (ch + 1)) {}

uint64_t PhyModel::next_random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

void PhyModel::violation(uint64_t cycle, int slot, const std::string& what, const char* rule,
                         const std::string& detail) {
  reporter_.violation(ch_, cycle, slot, what, rule, detail);
}

bool PhyModel::faults_pending() const {
  return fault_drop_ || fault_delay_ > 0 || fault_stray_ || fault_flip_word_ >= 0 || stream_drop_index_ >= 0 ||
         gap_drop_mask_ != 0;
}

void PhyModel::request_training(int window_cycles) {
  if (train_state_ != Train::kIdle) {
    reporter_.error("training requested while a window is open on channel " + std::to_string(ch_));
    return;
  }
  train_state_ = Train::kRequest;
  train_window_ = window_cycles;
  train_count_ = 0;
  train_current_ = TrainingResult{};
  train_current_.window = window_cycles;
}

// dfi_frequency may change with a rise of dfi_init_start, at a core reset,
// and once at a refusal, where it returns to the code in force a cycle
// before dfi_init_start falls.
void PhyModel::check_frequency(uint64_t cycle, bool init_start, bool rise, bool reset_fall, unsigned frequency) {
  unsigned before = last_frequency_;
  bool changed = frequency_known_ && frequency != before;
  frequency_known_ = true;
  last_frequency_ = frequency;
  bool handshake = state_ == State::kRequest || state_ == State::kAccepted;
  FreqHandshake* current = handshake ? &freq_handshakes_.back() : nullptr;

  if (current && current->return_cycle && current->return_cycle < cycle && init_start && !reset_fall) {
    violation(cycle, -1, "dfi_init_start", "frequency",
              "still high in the cycle after dfi_frequency returned to " + std::to_string(current->from));
  }
  if (!changed || rise || reset_fall) return;
  if (current && init_start && frequency == current->from && !current->clock_cycle && !current->return_cycle) {
    current->return_cycle = cycle;
    return;
  }
  std::string when = init_start           ? "while dfi_init_start is high"
                     : last_init_start_   ? "in the cycle dfi_init_start fell"
                                          : "while dfi_init_start is low";
  violation(cycle, -1, "dfi_frequency", "frequency",
            "changed from " + std::to_string(before) + " to " + std::to_string(frequency) + " " + when);
}

// A core reset holds dfi_init_start high, also inside a frequency handshake,
// and initialization starts over.
void PhyModel::start_init(uint64_t cycle) {
  if (state_ != State::kInit) end_freq(true);
  state_ = State::kInit;
  initialized_ = false;
  relock_handshake_ = false;
  drop_complete_ = true;
  complete_due_ = 0;
  if (init_knobs_.answer != PhyInitKnobs::Answer::kAfterFall) {
    complete_due_ = cycle + static_cast<uint64_t>(std::max(init_knobs_.delay, 1));
  }
  init_start_cycle_ = cycle;
  init_fall_cycle_ = 0;
  init_taken_cycle_ = 0;
  reset_release_cycle_ = 0;
}

// The PHY locks for the code on dfi_frequency, which must be the clock's.
void PhyModel::end_init(uint64_t cycle, unsigned frequency) {
  initialized_ = true;
  init_fall_cycle_ = cycle;
  lock_code_ = frequency;
  if (frequency != code_) {
    violation(cycle, -1, "dfi_init_start", "init",
              "fell with dfi_frequency " + std::to_string(frequency) + " at clock code " + std::to_string(code_));
  }
  uint64_t lock = cycle + static_cast<uint64_t>(std::max(freq_knobs_.lock_time, 1));
  switch (init_knobs_.answer) {
    case PhyInitKnobs::Answer::kBeforeFall:
      if (!complete_due_ && init_complete_) {
        state_ = State::kIdle;
        return;
      }
      relock_cycle_ = std::max(complete_due_, cycle + 1);
      break;
    case PhyInitKnobs::Answer::kAfterFall:
      relock_cycle_ = std::max(complete_due_, lock);
      break;
    case PhyInitKnobs::Answer::kRelockAtFall:
      drop_complete_ = true;
      relock_cycle_ = std::max(complete_due_, lock);
      break;
  }
  complete_due_ = 0;
  state_ = State::kRelock;
}

void PhyModel::init_handshake(uint64_t cycle, bool init_start, bool reset_n) {
  bool rise = init_start && !last_init_start_;
  bool fall = !init_start && last_init_start_;
  bool reset_fall = !reset_n && last_reset_n_;
  unsigned frequency = io_.dfi_frequency(ch_);
  check_frequency(cycle, init_start, rise, reset_fall, frequency);

  if (clock_change_cycle_ == cycle && !init_start &&
      (clock_change_state_ == State::kInit || clock_change_state_ == State::kAccepted)) {
    violation(cycle, -1, "clock", "frequency", "changed in a cycle with dfi_init_start low");
  }
  last_init_start_ = init_start;

  if ((reset_fall && init_start) || (rise && !reset_n)) {
    start_init(cycle);
    return;
  }
  if (rise) {
    if (state_ == State::kInit) return;
    FreqHandshake handshake;
    handshake.code = frequency;
    handshake.from = lock_code_;
    handshake.start_cycle = cycle;
    if (state_ == State::kRelock) {
      violation(cycle, -1, "dfi_init_start", "frequency", "raised again before the PHY locked");
      handshake.accept_cycle = cycle;
      state_ = State::kAccepted;
    } else {
      state_ = State::kRequest;
    }
    relock_handshake_ = false;
    freq_handshakes_.push_back(handshake);
    return;
  }
  if (!fall) return;

  switch (state_) {
    case State::kInit:
      end_init(cycle, frequency);
      break;
    case State::kRequest:
      freq_handshakes_.back().end_cycle = cycle;
      freq_handshakes_.back().lock_code = lock_code_;
      state_ = State::kIdle;
      if (frequency != lock_code_) {
        violation(cycle, -1, "dfi_init_start", "frequency",
                  "fell with dfi_frequency " + std::to_string(frequency) + " at a PHY that stays at code " +
                      std::to_string(lock_code_));
      }
      break;
    case State::kAccepted:
      freq_handshakes_.back().end_cycle = cycle;
      freq_handshakes_.back().lock_code = frequency;
      lock_code_ = frequency;
      relock_cycle_ = cycle + static_cast<uint64_t>(std::max(freq_knobs_.lock_time, 1));
      relock_handshake_ = true;
      state_ = State::kRelock;
      break;
    case State::kIdle:
    case State::kRelock:
      break;
  }
}

void PhyModel::end_freq(bool abandoned) {
  bool running = state_ == State::kRequest || state_ == State::kAccepted || (state_ == State::kRelock && relock_handshake_);
  if (running && !freq_handshakes_.empty()) freq_handshakes_.back().abandoned = abandoned;
}

// Accept and lock, ahead of the cycle's dfi_init_complete.
void PhyModel::handshake_drive(uint64_t cycle) {
  if (state_ == State::kRequest) {
    FreqHandshake& handshake = freq_handshakes_.back();
    int delay = -1;
    switch (freq_knobs_.answer) {
      case PhyFreqKnobs::Answer::kAccept:
        delay = freq_knobs_.accept_delay;
        break;
      case PhyFreqKnobs::Answer::kTimeOut:
        delay = freq_knobs_.timeout_cycle;
        break;
      case PhyFreqKnobs::Answer::kAtRefusal:
        if (handshake.return_cycle) delay = 0;
        break;
      case PhyFreqKnobs::Answer::kRefuse:
        break;
    }
    if (delay >= 0 && cycle >= handshake.start_cycle + static_cast<uint64_t>(std::max(delay, 1))) {
      init_complete_ = false;
      handshake.accept_cycle = cycle;
      state_ = State::kAccepted;
    }
    return;
  }
  if (state_ == State::kInit && complete_due_ && cycle >= complete_due_) {
    init_complete_ = true;
    init_complete_cycle_ = cycle;
    complete_due_ = 0;
    return;
  }
  if (state_ != State::kRelock || cycle < relock_cycle_) return;
  init_complete_ = true;
  state_ = State::kIdle;
  if (relock_handshake_) {
    freq_handshakes_.back().lock_cycle = cycle;
    relock_handshake_ = false;
  } else {
    init_complete_cycle_ = cycle;
  }
  if (lock_code_ != code_) {
    violation(cycle, -1, "dfi_init_complete", "frequency",
              "PHY locked for code " + std::to_string(lock_code_) + " at clock code " + std::to_string(code_));
  }
}

void PhyModel::set_clock(uint64_t cycle, uint64_t cycle_start_fs, uint64_t tck_fs, unsigned code) {
  cycle_start_fs_ = cycle_start_fs;
  tck_fs_ = tck_fs;
  if (!clock_known_) {
    clock_known_ = true;
    code_ = code;
    lock_code_ = code;
    return;
  }
  if (code == code_) return;
  std::string change = "from code " + std::to_string(code_) + " to code " + std::to_string(code);
  code_ = code;
  clock_change_cycle_ = cycle;
  clock_change_state_ = state_;
  switch (state_) {
    case State::kAccepted:
      freq_handshakes_.back().clock_cycle = cycle;
      break;
    case State::kRequest:
      violation(cycle, -1, "clock", "frequency", "changed " + change + " before the PHY accepted the handshake");
      init_complete_ = false;
      freq_handshakes_.back().accept_cycle = cycle;
      freq_handshakes_.back().clock_cycle = cycle;
      state_ = State::kAccepted;
      break;
    case State::kInit:
      init_complete_ = false;
      if (init_knobs_.answer != PhyInitKnobs::Answer::kAfterFall) {
        complete_due_ = std::max(complete_due_, cycle + static_cast<uint64_t>(std::max(freq_knobs_.lock_time, 1)));
      }
      break;
    case State::kIdle:
    case State::kRelock:
      violation(cycle, -1, "clock", "frequency", "changed " + change + " while dfi_init_start is low");
      break;
  }
}

// Step 1 of initialization ends at the first dfi_init_complete high from the
// second cycle after dfi_init_start fell, and dfi_reset_n stays low for the
// 451 cycles of step 2 after it.
void PhyModel::check_reset_release(uint64_t cycle) {
  reset_release_cycle_ = cycle;
  if (!init_fall_cycle_) {
    violation(cycle, -1, "dfi_reset_n", "init", "released before dfi_init_start fell");
  } else if (!init_taken_cycle_ || cycle < init_taken_cycle_ + kResetLowCycles) {
    violation(cycle, -1, "dfi_reset_n", "init",
              "released in cycle " + std::to_string(cycle) + ", dfi_init_start fell in cycle " +
                  std::to_string(init_fall_cycle_) + " and dfi_init_complete may be taken from cycle " +
                  (init_taken_cycle_ ? std::to_string(init_taken_cycle_) : std::string("(none yet)")) + ", " +
                  std::to_string(kResetLowCycles) + " cycles before the release");
  }
}

void PhyModel::check_command(uint64_t cycle, int slot, const std::string& what, bool init_start, bool reset_n) {
  if (!driven_complete_) {
    violation(cycle, slot, what, "frequency", "command while dfi_init_complete is low");
  } else if (init_start && reset_n && initialized_) {
    violation(cycle, slot, what, "frequency", "command while dfi_init_start is high after initialization");
  }
  unsigned frequency = io_.dfi_frequency(ch_);
  if (frequency != code_) {
    violation(cycle, slot, what, "frequency",
              "command at clock code " + std::to_string(code_) + " with dfi_frequency " + std::to_string(frequency));
  }
}

void PhyModel::put_read_beat(uint64_t cycle, const ReadBeat& beat) {
  if (read_beats_.count(cycle)) {
    violation(cycle, -1, "read data", "read_collision", "two read beats due in one cycle");
    while (read_beats_.count(cycle)) ++cycle;
  }
  read_beats_[cycle] = beat;
}

void PhyModel::schedule_read(uint64_t cycle, int slot, uint32_t line) {
  int rl = device_.read_latency();
  uint64_t first = cycle + 1 + static_cast<uint64_t>((rl + slot + 2 + 1) / 2 + extra_read_latency_);
  LineData data = device_.read_line(line);
  unsigned drop_mask = 0;
  if (gap_drop_mask_ && (!read_line_seen_ || cycle - last_read_line_cycle_ >= gap_drop_gap_)) {
    drop_mask = gap_drop_mask_;
    gap_drop_mask_ = 0;
    gap_drop_rd_cycle_ = cycle;
  }
  read_line_seen_ = true;
  last_read_line_cycle_ = cycle;
  for (unsigned k = 0; k < 2; ++k) {
    ReadBeat beat;
    for (int w = 0; w < kBeatWords; ++w) {
      beat.data.word[w] = data.word[k * kBeatWords + w];
      beat.check |= uint64_t(data.check[k * kBeatWords + w]) << (8 * w);
    }
    beat.index = k;
    beat.drop = (drop_mask >> k) & 1;
    put_read_beat(first + k, beat);
  }
  if (drop_mask & 4) {
    ReadBeat stray;
    stray.stray = true;
    for (auto& w : stray.data.word) w = next_random();
    stray.check = next_random();
    put_read_beat(first - 1, stray);
  }
  rddata_en_expected_.insert(cycle + timing_.dfi_t_rddata_en);
  rddata_en_expected_.insert(cycle + timing_.dfi_t_rddata_en + 1);
}

void PhyModel::schedule_write(uint64_t cycle, uint32_t line) {
  for (unsigned k = 0; k < 2; ++k) {
    uint64_t due = cycle + timing_.dfi_t_wrdata + k;
    if (write_beats_.count(due)) violation(cycle, -1, "write data", "write_collision", "two write beats due in one cycle");
    write_beats_[due] = WriteBeat{line, k};
  }
}

void PhyModel::sample(uint64_t cycle) {
  bool reset_n = io_.reset_n(ch_);
  bool init_start = io_.init_start(ch_);
  bool ack = io_.phymstr_ack(ch_);

  init_handshake(cycle, init_start, reset_n);
  if (reset_n && !last_reset_n_) check_reset_release(cycle);

  // a device reset ends every transfer in flight
  if (!reset_n && last_reset_n_) {
    rddata_en_expected_.clear();
    write_beats_.clear();
    read_beats_.clear();
  }
  last_reset_n_ = reset_n;

  // commands
  device_.set_clock(cycle_start_fs_, tck_fs_);
  device_.begin_cycle(cycle, reset_n, driven_complete_, rate_);
  for (int slot = 0; slot < 2; ++slot) {
    RowCmd row = io_.row_cmd(ch_, slot);
    if (row.op != RowOp::NOP) {
      if (ack) violation(cycle, slot, row_cmd_text(row), "training", "command while dfi_phymstr_ack is high");
      check_command(cycle, slot, row_cmd_text(row), init_start, reset_n);
      device_.row_command(slot, row);
      for (auto* o : observers_) o->on_dfi_row(ch_, cycle, slot, row);
    }
    ColCmd col = io_.col_cmd(ch_, slot);
    if (col.op != ColOp::NOP && ack) {
      violation(cycle, slot, col_cmd_text(col), "training", "command while dfi_phymstr_ack is high");
    }
    if (col.op != ColOp::NOP) check_command(cycle, slot, col_cmd_text(col), init_start, reset_n);
    DfiColEvent event = device_.col_command(slot, col);
    if (col.op == ColOp::NOP) continue;
    for (auto* o : observers_) o->on_dfi_col(ch_, cycle, slot, event);
    if (!event.line_valid || event.atom != 0) continue;
    if (col.op == ColOp::RD || col.op == ColOp::RDA) {
      schedule_read(cycle, slot, event.line);
    } else {
      schedule_write(cycle, event.line);
    }
  }
  device_.end_cycle();

  // read enable window
  bool rd_en = io_.rddata_en(ch_);
  bool rd_en_due = rddata_en_expected_.count(cycle) != 0;
  if (rd_en != rd_en_due) {
    violation(cycle, -1, "dfi_rddata_en", "rddata_en",
              rd_en ? "asserted outside every read window" : "low inside a read window");
  }
  while (!rddata_en_expected_.empty() && *rddata_en_expected_.begin() <= cycle) {
    rddata_en_expected_.erase(rddata_en_expected_.begin());
  }

  // write data capture
  bool wr_en = io_.wrdata_en(ch_);
  auto due = write_beats_.find(cycle);
  if (due != write_beats_.end()) {
    if (!wr_en) {
      char text[96];
      std::snprintf(text, sizeof text, "low when beat %u of line 0x%06x is due", due->second.beat, due->second.line);
      violation(cycle, -1, "dfi_wrdata_en", "wrdata_en", text);
    } else {
      Beat data = io_.wrdata(ch_);
      uint64_t check = io_.wrdata_ecc(ch_);
      uint64_t mask = io_.wrdata_mask(ch_);
      if (device_.mode_register(MR_DATA) >= 0 && !(device_.mode_register(MR_DATA) & MR_DATA_DM) && mask != 0) {
        violation(cycle, -1, "dfi_wrdata_mask", "wrdata_mask", "byte mask driven while the data mask is disabled");
      }
      device_.write_beat(due->second.line, due->second.beat, data, check, mask);
      ++write_beats_taken_;
      for (auto* o : observers_) o->on_dfi_wrdata(ch_, cycle, due->second.line, due->second.beat, data, check, mask);
    }
    write_beats_.erase(due);
  } else if (wr_en) {
    violation(cycle, -1, "dfi_wrdata_en", "wrdata_en", "asserted with no write beat due");
  }
  while (!write_beats_.empty() && write_beats_.begin()->first < cycle) write_beats_.erase(write_beats_.begin());

  // training window
  bool req = train_state_ == Train::kRequest || train_state_ == Train::kWindow;
  switch (train_state_) {
    case Train::kIdle:
      if (ack) violation(cycle, -1, "dfi_phymstr_ack", "training", "acknowledge without a request");
      break;
    case Train::kRequest:
      if (ack) {
        train_state_ = Train::kWindow;
        train_current_.ack_cycle = cycle;
        train_count_ = 0;
        for (auto* o : observers_) o->on_phymstr(ch_, cycle, req, ack);
      }
      break;
    case Train::kWindow:
      if (!ack) violation(cycle, -1, "dfi_phymstr_ack", "training", "acknowledge dropped inside the window");
      if (rd_en || wr_en) {
        violation(cycle, -1, "dfi data", "training",
                  "data transfer inside a training window (requested in cycle " +
                      std::to_string(train_current_.request_cycle) + ", acknowledged in cycle " +
                      std::to_string(train_current_.ack_cycle) + ")");
      }
      if (++train_count_ >= train_window_) {
        train_state_ = Train::kRelease;
        train_current_.release_cycle = cycle + 1;
        if (!train_latencies_.empty()) {
          extra_read_latency_ = train_latencies_[train_latency_next_];
          train_latency_next_ = (train_latency_next_ + 1) % train_latencies_.size();
        }
      }
      break;
    case Train::kRelease:
      if (ack && cycle > train_current_.release_cycle) {
        violation(cycle, -1, "dfi_phymstr_ack", "training", "acknowledge still high a cycle after the request fell");
      }
      if (!ack) {
        train_current_.ack_drop_cycle = cycle;
        training_results_.push_back(train_current_);
        train_state_ = Train::kIdle;
        for (auto* o : observers_) o->on_phymstr(ch_, cycle, false, ack);
      }
      break;
  }
}

void PhyModel::drive(uint64_t cycle) {
  if (drop_complete_) init_complete_ = false;
  drop_complete_ = false;
  handshake_drive(cycle);
  io_.set_init_complete(ch_, init_complete_);
  driven_complete_ = init_complete_;
  if (init_fall_cycle_ && !init_taken_cycle_ && cycle >= init_fall_cycle_ + 2 && init_complete_) {
    init_taken_cycle_ = cycle;
  }

  // read data
  bool valid = false;
  ReadBeat beat;
  auto it = read_beats_.find(cycle);
  if (it != read_beats_.end()) {
    beat = it->second;
    read_beats_.erase(it);
    valid = true;
    bool stream_drop = false;
    if (stream_drop_index_ == static_cast<int>(beat.index) && valid_run_ >= stream_drop_run_) {
      stream_drop = true;
      for (int i = 1; i <= stream_drop_run_; ++i) stream_drop &= read_beats_.count(cycle + i) != 0;
    }
    if (fault_drop_ || stream_drop || beat.drop) {
      if (!beat.drop) fault_drop_ = false;
      if (stream_drop) {
        stream_drop_index_ = -1;
        stream_drop_cycle_ = cycle;
      }
      valid = false;
      reporter_.info("phy ch" + std::to_string(ch_) + ": read beat dropped at cycle " + std::to_string(cycle));
      for (auto* o : observers_) o->on_dfi_rddata_lost(ch_, cycle);
    } else if (fault_delay_ > 0) {
      reporter_.info("phy ch" + std::to_string(ch_) + ": read beat delayed at cycle " + std::to_string(cycle));
      put_read_beat(cycle + fault_delay_, beat);
      fault_delay_ = 0;
      valid = false;
    }
  } else if (fault_stray_ && read_beats_.empty() && train_state_ == Train::kIdle) {
    fault_stray_ = false;
    valid = true;
    beat.stray = true;
    for (auto& w : beat.data.word) w = next_random();
    beat.check = next_random();
    reporter_.info("phy ch" + std::to_string(ch_) + ": stray read beat at cycle " + std::to_string(cycle));
  }
  if (valid && fault_flip_word_ >= 0) {
    for (int b : fault_flip_bits_) {
      if (b < 64) {
        beat.data.word[fault_flip_word_] ^= 1ull << b;
      } else {
        beat.check ^= 1ull << (8 * fault_flip_word_ + (b - 64));
      }
    }
    reporter_.info("phy ch" + std::to_string(ch_) + ": read word bits flipped at cycle " + std::to_string(cycle));
    fault_flip_word_ = -1;
    fault_flip_bits_.clear();
  }
  if (!valid) {
    for (auto& w : beat.data.word) w = next_random();
    beat.check = next_random();
  }
  valid_run_ = valid ? valid_run_ + 1 : 0;
  io_.set_rddata(ch_, valid, beat.data, beat.check);
  if (valid) {
    ++read_beats_delivered_;
    for (auto* o : observers_) o->on_dfi_rddata(ch_, cycle, beat.data, beat.check);
  }

  io_.set_phymstr_req(ch_, train_state_ == Train::kRequest || train_state_ == Train::kWindow);
  if (train_state_ == Train::kRequest && train_current_.request_cycle == 0) {
    train_current_.request_cycle = cycle;
    for (auto* o : observers_) o->on_phymstr(ch_, cycle, true, false);
  }
  io_.set_temp_rate(ch_, rate_);
}

}  // namespace lbn
