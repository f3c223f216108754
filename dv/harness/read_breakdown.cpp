#include "read_breakdown.h"

#include <algorithm>
#include <cstdio>

#include "harness.h"

namespace lbn {

void ReadBreakdown::Shares::add(const Shares& other) {
  reads += other.reads;
  queue += other.queue;
  queue_busy += other.queue_busy;
  queue_full += other.queue_full;
  queue_writes += other.queue_writes;
  queue_reads += other.queue_reads;
  bank += other.bank;
  head += other.head;
  after_act += other.after_act;
  ret += other.ret;
  opened += other.opened;
}

std::string ReadBreakdown::text(const Shares& shares) {
  if (!shares.reads) return "no reads from DRAM";
  double reads = static_cast<double>(shares.reads);
  char line[360];
  std::snprintf(line, sizeof line,
                "%llu reads from DRAM, queue %.1f (%.1f lines in its bank queue, %.1f of them with it full, then "
                "%.1f writes pushed, %.1f other reads pushed), bank %.1f, head %.1f (%.1f after the ACT, %.0f%% "
                "opened as head), return %.1f",
                static_cast<unsigned long long>(shares.reads), double(shares.queue) / reads,
                double(shares.queue_busy) / reads, double(shares.queue_full) / reads, double(shares.queue_writes) / reads,
                double(shares.queue_reads) / reads, double(shares.bank) / reads, double(shares.head) / reads, double(shares.after_act) / reads,
                100.0 * double(shares.opened) / reads, double(shares.ret) / reads);
  return line;
}

void ReadBreakdown::start() {
  running_ = true;
  shares_ = {};
  forwarded_ = {};
}

void ReadBreakdown::fail(int ch, uint64_t cycle, const std::string& what) {
  h_.error("ch" + std::to_string(ch) + " cycle " + std::to_string(cycle) + ": read breakdown: " + what);
}

void ReadBreakdown::on_core_reset(uint64_t cycle, bool asserted) {
  (void)cycle;
  reset_ = asserted;
  for (Channel& c : channel_) c = Channel{};
}

void ReadBreakdown::on_up_req(int ch, uint64_t cycle, const UpReq& req) {
  if (req.write || !running_) return;
  Read read;
  read.critical = req.critical;
  read.bank = line_bank(req.addr);
  read.request = cycle;
  channel_[ch].reads[req.tag] = read;
}

void ReadBreakdown::on_dfi_row(int ch, uint64_t cycle, int slot, const RowCmd& cmd) {
  (void)slot;
  if (cmd.op != RowOp::ACT) return;
  channel_[ch].act[cmd.bank] = cycle;
  channel_[ch].act_seen[cmd.bank] = true;
}

void ReadBreakdown::on_dfi_col(int ch, uint64_t cycle, int slot, const DfiColEvent& event) {
  (void)slot;
  if (event.atom != 0 || (event.cmd.op != ColOp::RD && event.cmd.op != ColOp::RDA)) return;
  channel_[ch].first_rd[event.cmd.bank] = cycle;
  channel_[ch].first_rd_seen[event.cmd.bank] = true;
}

void ReadBreakdown::became_head(int ch, const Entry& entry, uint64_t cycle) {
  if (!entry.read) return;
  auto it = channel_[ch].reads.find(entry.tag);
  if (it == channel_[ch].reads.end()) return;
  it->second.head = cycle;
  it->second.headed = true;
}

void ReadBreakdown::on_cycle_end(uint64_t cycle) {
  if (reset_) return;
  for (int ch = 0; ch < kChannels; ++ch) sample(ch, cycle);
}

void ReadBreakdown::sample(int ch, uint64_t cycle) {
  Channel& c = channel_[ch];
  unsigned empty = h_.io().bq_empty(ch);
  unsigned full = h_.io().bq_full(ch);

  // pops and admissions of the last cycle, from the occupancy they left
  for (int bank = 0; bank < kBanks; ++bank) {
    bool is_empty = (empty >> bank) & 1;
    bool is_full = (full >> bank) & 1;
    size_t occupancy = is_empty ? 0 : (is_full ? 2 : 1);
    std::deque<Entry>& queue = c.queue[bank];
    if (is_empty && is_full) {
      fail(ch, cycle, "bank " + std::to_string(bank) + " queue shows empty and full");
    } else if (occupancy == queue.size() + 1 && queue.empty()) {
      queue.push_back(Entry{});
    } else if (occupancy + 1 == queue.size()) {
      Entry popped = queue.front();
      queue.pop_front();
      if (popped.read) {
        auto it = c.reads.find(popped.tag);
        if (it != c.reads.end()) it->second.pop = cycle - 1;
      }
      if (!queue.empty()) became_head(ch, queue.front(), cycle - 1);
    } else if (occupancy != queue.size()) {
      fail(ch, cycle,
           "bank " + std::to_string(bank) + " queue holds " + std::to_string(occupancy) + " lines where the pushes and "
           "starts seen leave " + std::to_string(queue.size()));
      queue.resize(occupancy);
    }
  }

  // what holds the reads still waiting for their push
  BankQueuePush push = h_.io().bq_push(ch);
  for (auto& entry : c.reads) {
    Read& read = entry.second;
    if (read.pushed || (push.valid && push.read && push.tag == entry.first)) continue;
    if (!c.queue[read.bank].empty()) {
      ++read.busy;
      if (c.queue[read.bank].size() >= 2) ++read.full;
    } else if (push.valid) {
      ++(push.read ? read.reads : read.writes);
    }
  }

  // push of this cycle
  if (push.valid) {
    std::deque<Entry>& queue = c.queue[push.bank];
    if (queue.size() >= 2) fail(ch, cycle, "push into the full queue of bank " + std::to_string(push.bank));
    Entry entry{push.read, push.tag};
    queue.push_back(entry);
    if (push.read) {
      auto it = c.reads.find(push.tag);
      if (it != c.reads.end()) {
        it->second.push = cycle;
        it->second.pushed = true;
      }
    }
    if (queue.size() == 1) became_head(ch, entry, cycle);
  }

  // line start of a read, one cycle after its pop
  ReadLineStart start = h_.io().rd_start(ch);
  if (!start.valid) return;
  auto it = c.reads.find(start.tag);
  if (it == c.reads.end()) return;
  Read& read = it->second;
  std::string who = "tag " + std::to_string(start.tag) + " bank " + std::to_string(start.bank);
  if (!read.headed || read.pop + 1 != cycle) fail(ch, cycle, who + " started a line without leaving the head");
  if (!c.first_rd_seen[start.bank] || c.first_rd[start.bank] != cycle) {
    fail(ch, cycle, who + " started a line with no first RD of its bank on the DFI");
  }
  read.start = cycle;
  read.started = true;
  read.act = c.act_seen[start.bank] ? c.act[start.bank] : 0;
}

void ReadBreakdown::on_up_rbeat(int ch, uint64_t cycle, const UpReadBeat& beat) {
  if (beat.beat != 0) return;
  Channel& c = channel_[ch];
  auto it = c.reads.find(beat.tag);
  if (it == c.reads.end()) return;
  Read read = it->second;
  c.reads.erase(it);
  if (!read.pushed) {
    ++forwarded_[ch];
    return;
  }
  if (!read.started) {
    fail(ch, cycle, "tag " + std::to_string(beat.tag) + " returned data from a line that never started");
    return;
  }

  Shares shares;
  shares.reads = 1;
  shares.queue = read.push - read.request;
  shares.queue_busy = read.busy;
  shares.queue_full = read.full;
  shares.queue_writes = read.writes;
  shares.queue_reads = read.reads;
  shares.bank = read.head - read.push;
  shares.head = read.start - read.head;
  shares.after_act = read.start - std::max(read.head, read.act);
  shares.opened = read.act > read.head ? 1 : 0;
  shares.ret = cycle - read.start;
  shares_[ch][read.critical ? 1 : 0].add(shares);
}

}  // namespace lbn
