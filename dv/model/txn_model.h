#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "lbn_types.h"
#include "observer.h"
#include "report.h"

namespace lbn {

// Hsiao (72,64) code of the specification: the check byte of a word, and the
// decode of a stored word (0 clean, 1 single-bit error, 2 uncorrectable).
uint8_t ecc_check_byte(uint64_t data);
int ecc_classify(uint64_t data, uint8_t check);

// Byte image of one line: value and whether the value is known.
struct LineImage {
  std::array<uint8_t, kLineBytes> byte{};
  std::array<uint64_t, 2> known{};
};

struct TxnReadRecord {
  uint32_t addr = 0;
  unsigned tag = 0;
  bool critical = false;
  uint64_t req_cycle = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  unsigned error_mask = 0;
  std::array<Beat, 2> data{};
};

struct TxnStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t reads_done = 0;
  uint64_t write_responses = 0;
  uint64_t bytes_checked = 0;
  uint64_t bytes_unknown = 0;
  uint64_t error_beats = 0;
  uint64_t abandoned = 0;
  uint64_t dfi_read_lines = 0;
  uint64_t dfi_write_lines = 0;
  uint64_t dfi_atoms = 0;
  uint64_t dfi_acts = 0;
  uint64_t sbe_injected = 0;
  uint64_t dbe_injected = 0;
  uint64_t sbe_lines = 0;
  uint64_t dbe_lines = 0;
  // requests with the class bit set, of the counts above
  uint64_t critical_reads = 0;
  uint64_t critical_reads_done = 0;
  uint64_t critical_writes = 0;
};

// Transaction-level model of one group as seen at its ports. It keeps every
// accepted write in request order and computes the expected bytes of a read
// from the writes accepted before it on the same channel, whenever their data
// beats arrive. It also checks completion, response order and credits.
// The class bit of a request is kept and counted, and every check holds for
// both classes alike, because the class may change only the order in which
// reads complete.
class TxnModel : public Observer {
 public:
  explicit TxnModel(Reporter& reporter);

  // Contents of a line that no accepted write has touched since the last core
  // reset; disturbed is set when writes to the line were accepted before it.
  std::function<LineImage(int ch, uint32_t line, bool disturbed)> base;

  // The next read beat that the PHY of ch delivers has bits flipped in one
  // 64-bit word; a double-bit flip allows the error flag on that line's beat.
  void expect_dfi_error(int ch, unsigned word, unsigned bits);

  // An uncorrectable error planted in the device: the error flag is allowed
  // on the beats of beat_mask of every later read of the line.
  void allow_error(int ch, uint32_t line, unsigned beat_mask) { channel_[ch].poison[line] |= beat_mask; }

  // observer hooks
  void on_core_reset(uint64_t cycle, bool asserted) override;
  void on_init_busy(int ch, uint64_t cycle, bool busy) override;
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override;
  void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) override;
  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override;
  void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override;
  void on_credit(int ch, uint64_t cycle, unsigned read_credits, unsigned write_credits) override;
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override;
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override;
  void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) override;
  void on_dfi_rddata_lost(int ch, uint64_t cycle) override;

  // the expected image of a line after every write accepted so far
  LineImage expected_now(int ch, uint32_t line) const;

  // lines that accepted writes have touched since the last core reset
  std::vector<uint32_t> written_lines(int ch) const;

  // every check that needs a quiet channel: nothing outstanding, credits home
  void final_check();
  void print_class_counts() const;

  bool quiet(int ch) const;
  const TxnStats& stats(int ch) const { return channel_[ch].stats; }
  const std::vector<TxnReadRecord>& reads_done(int ch) const { return channel_[ch].done; }
  int read_credits(int ch) const { return channel_[ch].read_credits; }
  int write_credits(int ch) const { return channel_[ch].write_credits; }
  bool poisoned(int ch, uint32_t line, unsigned beat) const;

  // every accepted request of a channel, for the comparison policy
  struct Arrival {
    uint64_t cycle;
    bool write;
    uint32_t addr;
  };
  const std::vector<Arrival>& arrivals(int ch) const { return channel_[ch].arrivals; }
  void keep_arrivals(bool keep) { keep_arrivals_ = keep; }

  // Accepts the error flag on both beats of a line when either beat may carry
  // it, the reading of the datapath description (see the question on scope).
  void set_line_error_flag(bool line) { line_error_flag_ = line; }

  // Expected CHN_ECC_COUNT: lines read from the DRAM with at least one
  // corrected word and with at least one uncorrectable word, each saturating.
  uint32_t ecc_count(int ch) const;
  void clear_ecc_count(int ch) { channel_[ch].ecc_sbe = channel_[ch].ecc_dbe = 0; }

  // With up_wrsp_ready held high, every write response is due in the cycle
  // after its second data beat or after the previous response, the later one.
  void set_response_timing(bool exact) { response_timing_ = exact; }

  // After a PHY fault the data of a flagged beat is unspecified, so the flag
  // is accepted on any beat of the channel.
  void allow_any_error_flag(int ch, bool allow) { channel_[ch].any_flag = allow; }

 private:
  struct Write {
    uint64_t seq = 0;
    uint32_t addr = 0;
    unsigned tag = 0;
    uint64_t req_cycle = 0;
    unsigned beats = 0;
    uint64_t last_beat_cycle = 0;
    std::array<Beat, 2> data{};
    std::array<uint64_t, 2> mask{};
  };

  struct LineHistory {
    LineImage folded;
    bool has_folded = false;
    std::deque<std::shared_ptr<Write>> writes;
  };

  struct Read {
    uint64_t seq = 0;
    uint32_t addr = 0;
    uint64_t req_cycle = 0;
    bool beat0 = false;
    TxnReadRecord record;
  };

  struct DfiRead {
    uint32_t addr = 0;
    bool valid = false;
    unsigned beats = 0;
    bool sbe = false;
    bool dbe = false;
  };

  struct Injection {
    unsigned word = 0;
    unsigned bits = 0;
  };

  struct Channel {
    uint64_t seq = 0;
    bool busy = true;
    int read_credits = kReadCredits;
    int write_credits = kWriteCredits;
    std::map<unsigned, Read> reads;
    std::deque<std::shared_ptr<Write>> awaiting_beats;
    std::deque<std::shared_ptr<Write>> awaiting_response;
    std::unordered_map<uint32_t, LineHistory> lines;
    int line_in_progress = -1;
    std::deque<DfiRead> dfi_reads;
    std::deque<Injection> injections;
    std::unordered_map<uint32_t, unsigned> poison;
    std::unordered_map<uint32_t, bool> disturbed;
    std::vector<TxnReadRecord> done;
    std::vector<Arrival> arrivals;
    uint64_t last_response_cycle = 0;
    bool any_flag = false;
    uint32_t ecc_sbe = 0;
    uint32_t ecc_dbe = 0;
    TxnStats stats;
  };

  void fail(int ch, uint64_t cycle, const std::string& text);
  void abandon(int ch);
  LineImage image_before(int ch, uint32_t line, uint64_t seq, unsigned beat, bool* complete) const;
  void fold(int ch, uint32_t line);
  static void apply(LineImage& image, const Write& write);

  Reporter& reporter_;
  std::array<Channel, kChannels> channel_;
  bool keep_arrivals_ = true;
  bool line_error_flag_ = true;
  bool response_timing_ = false;
};

}  // namespace lbn
