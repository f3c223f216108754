#include "frfcfs.h"

#include <algorithm>
#include <array>
#include <deque>

namespace lbn {

namespace {

using Time = int64_t;
constexpr Time kNever = INT64_MIN / 4;

struct Bank {
  bool open = false;
  unsigned row = 0;
  Time act = kNever;
  Time pre = kNever;
  Time last_rd = kNever;
  Time last_wr = kNever;
  Time ref = kNever;
  int debt = 0;
};

struct Pending {
  bool write;
  unsigned bank;
  unsigned row;
};

bool after(Time now, Time last, int interval) { return last == kNever || now - last >= interval; }

}  // namespace

FrFcfsResult FrFcfsPolicy::run(const std::vector<FrFcfsRequest>& requests) const {
  FrFcfsResult result;
  if (requests.empty()) return result;
  const Timing& t = timing_;
  const int rl = t.t_rl;
  const int wl = t.t_wl;
  const bool refresh = cfg_.ref_en != 0;
  const int postpone = std::max(1, cfg_.ref_postpone_max);
  const int refi_pb = std::max(1, t.t_refi_pb);

  std::array<Bank, kBanks> bank{};
  std::deque<Time> act_window;
  Time last_act = kNever;
  Time last_rd = kNever;
  Time last_wr = kNever;
  Time last_ref = kNever;
  unsigned last_ref_bank = kBanks;
  Time col_free = 0;
  unsigned next_refresh_bank = 0;

  std::vector<Pending> pending;
  size_t next = 0;
  Time start = 2 * static_cast<Time>(requests.front().arrival);
  Time now = start;
  result.first_slot = static_cast<uint64_t>(start);
  uint64_t served = 0;

  // a stuck schedule ends the run; the caller sees fewer lines than requests
  Time limit = 2 * static_cast<Time>(requests.back().arrival) + 64 * static_cast<Time>(requests.size()) + 100000;
  while (served < requests.size() && now < limit) {
    // arrivals
    while (next < requests.size() && 2 * static_cast<Time>(requests[next].arrival) <= now) {
      const FrFcfsRequest& r = requests[next++];
      pending.push_back(Pending{r.write, line_bank(r.line), line_row(r.line)});
    }

    // one refresh falls due every tREFIpb, the banks in turn
    if (refresh && now > start && (now - start) % refi_pb == 0) {
      ++bank[next_refresh_bank].debt;
      next_refresh_bank = (next_refresh_bank + 1) % kBanks;
    }

    std::array<bool, kBanks> queued{};
    std::array<bool, kBanks> hit_queued{};
    for (const Pending& p : pending) {
      queued[p.bank] = true;
      if (bank[p.bank].open && bank[p.bank].row == p.row) hit_queued[p.bank] = true;
    }

    // column bus: the oldest ready row hit
    if (now >= col_free) {
      for (size_t i = 0; i < pending.size(); ++i) {
        const Pending& p = pending[i];
        const Bank& k = bank[p.bank];
        if (!k.open || k.row != p.row) continue;
        if (p.write) {
          if (!after(now, k.act, t.t_rcd_wr) || !after(now, last_rd, rl + 1 + t.t_rtrs - wl)) continue;
        } else {
          if (!after(now, k.act, t.t_rcd_rd) || !after(now, last_wr, wl + 1 + t.t_wtr)) continue;
        }
        Time last_atom = now + 3;
        if (p.write) {
          bank[p.bank].last_wr = last_atom;
          last_wr = last_atom;
          ++result.write_lines;
        } else {
          bank[p.bank].last_rd = last_atom;
          last_rd = last_atom;
          ++result.read_lines;
        }
        col_free = now + 4;
        result.last_slot = static_cast<uint64_t>(last_atom);
        pending.erase(pending.begin() + static_cast<long>(i));
        ++served;
        break;
      }
    }

    // row bus: refresh first, then ACT or PRE in arrival order
    auto can_pre = [&](const Bank& k) {
      return after(now, k.act, t.t_ras) && after(now, k.last_rd, t.t_rtp) && after(now, k.last_wr, wl + 1 + t.t_wr);
    };
    auto can_refresh = [&](unsigned b) {
      const Bank& k = bank[b];
      return !k.open && after(now, k.pre, t.t_rp) && after(now, k.ref, t.t_rfc_pb) &&
             (last_ref_bank == b || after(now, last_ref, t.t_rrefd));
    };
    bool row_used = false;
    for (unsigned b = 0; b < kBanks && !row_used; ++b) {
      Bank& k = bank[b];
      bool forced = k.debt >= postpone;
      if (k.debt <= 0 || (!forced && queued[b]) || (forced && hit_queued[b])) continue;
      if (k.open) {
        if (can_pre(k)) {
          k.open = false;
          k.pre = now;
          row_used = true;
        }
      } else if (can_refresh(b)) {
        --k.debt;
        k.ref = now;
        last_ref = now;
        last_ref_bank = b;
        ++result.refreshes;
        row_used = true;
      }
    }
    std::array<bool, kBanks> seen{};
    for (size_t i = 0; i < pending.size() && !row_used; ++i) {
      const Pending& p = pending[i];
      if (seen[p.bank]) continue;
      seen[p.bank] = true;
      Bank& k = bank[p.bank];
      if (k.debt >= postpone || !after(now, k.ref, t.t_rfc_pb)) continue;
      if (!k.open) {
        bool ok = after(now, k.pre, t.t_rp) && after(now, k.act, t.t_rc) && after(now, last_act, t.t_rrd) &&
                  (last_ref_bank == p.bank || after(now, last_ref, t.t_rrefd));
        if (act_window.size() >= 4) ok = ok && after(now, act_window[act_window.size() - 4], t.t_faw);
        if (!ok) continue;
        k.open = true;
        k.row = p.row;
        k.act = now;
        last_act = now;
        act_window.push_back(now);
        if (act_window.size() > 4) act_window.pop_front();
        ++result.acts;
        row_used = true;
      } else if (k.row != p.row && !hit_queued[p.bank] && can_pre(k)) {
        k.open = false;
        k.pre = now;
        row_used = true;
      }
    }

    ++now;
  }
  return result;
}

}  // namespace lbn
