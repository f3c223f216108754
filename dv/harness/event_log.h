#pragma once

#include <cstdint>
#include <cstdio>

#include "observer.h"

namespace lbn {

// Prints every upstream and DFI event of the selected channels from a given
// cycle on (+log=MASK, +log_from=CYCLE).
class EventLog : public Observer {
 public:
  EventLog(unsigned mask, uint64_t from) : mask_(mask), from_(from) {}

  void on_core_reset(uint64_t cycle, bool asserted) override {
    std::printf("%8llu core reset %s\n", u(cycle), asserted ? "asserted" : "released");
  }
  void on_init_busy(int ch, uint64_t cycle, bool busy) override {
    if (show(ch, cycle)) std::printf("%8llu ch%d up_init_busy %d\n", u(cycle), ch, busy);
  }
  void on_up_req(int ch, uint64_t cycle, const UpReq& req) override {
    if (show(ch, cycle)) {
      std::printf("%8llu ch%d req %s line 0x%06x tag %u\n", u(cycle), ch, req.write ? "WR" : "RD", req.addr, req.tag);
    }
  }
  void on_up_wbeat(int ch, uint64_t cycle, unsigned tag, unsigned beat, const Beat& data, uint64_t mask) override {
    if (show(ch, cycle)) {
      std::printf("%8llu ch%d wbeat tag %u beat %u mask %016llx data %016llx..\n", u(cycle), ch, tag, beat, u(mask),
                  u(data.word[0]));
    }
  }
  void on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) override {
    if (show(ch, cycle)) {
      std::printf("%8llu ch%d rbeat tag %u beat %u error %d data %016llx..\n", u(cycle), ch, beat.tag, beat.beat,
                  beat.error, u(beat.data.word[0]));
    }
  }
  void on_up_wrsp(int ch, uint64_t cycle, unsigned tag) override {
    if (show(ch, cycle)) std::printf("%8llu ch%d wrsp tag %u\n", u(cycle), ch, tag);
  }
  void on_credit(int ch, uint64_t cycle, unsigned rd, unsigned wr) override {
    if (show(ch, cycle)) std::printf("%8llu ch%d credits rd %u wr %u\n", u(cycle), ch, rd, wr);
  }
  void on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) override {
    if (show(ch, cycle)) std::printf("%8llu.%d ch%d %s\n", u(cycle), slot, ch, row_cmd_text(cmd).c_str());
  }
  void on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) override {
    if (show(ch, cycle)) {
      std::printf("%8llu.%d ch%d %s line 0x%06x atom %u\n", u(cycle), slot, ch, col_cmd_text(event.cmd).c_str(),
                  event.line, event.atom);
    }
  }
  void on_dfi_wrdata(int ch, uint64_t cycle, uint32_t line, unsigned beat, const Beat& data, uint64_t check,
                     uint64_t mask) override {
    if (show(ch, cycle)) {
      std::printf("%8llu ch%d dfi write line 0x%06x beat %u data %016llx.. check %016llx mask %016llx\n", u(cycle), ch,
                  line, beat, u(data.word[0]), u(check), u(mask));
    }
  }
  void on_dfi_rddata(int ch, uint64_t cycle, const Beat& data, uint64_t check) override {
    if (show(ch, cycle)) {
      std::printf("%8llu ch%d dfi read data %016llx.. check %016llx\n", u(cycle), ch, u(data.word[0]), u(check));
    }
  }
  void on_phymstr(int ch, uint64_t cycle, bool req, bool ack) override {
    if (show(ch, cycle)) std::printf("%8llu ch%d phymstr req %d ack %d\n", u(cycle), ch, req, ack);
  }

 private:
  static unsigned long long u(uint64_t value) { return static_cast<unsigned long long>(value); }
  bool show(int ch, uint64_t cycle) const { return ((mask_ >> ch) & 1) && cycle >= from_; }

  unsigned mask_;
  uint64_t from_;
};

}  // namespace lbn
