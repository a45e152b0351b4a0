#include "rmr_event_check.h"

#include <sstream>

#include "rmr_report.h"

namespace rmr {

namespace {

const char* const kClass[2] = {"integer", "FP"};

}  // namespace

void EventCheck::reset() {
  records_.clear();
  groups_.clear();
  have_previous_ = false;
}

void EventCheck::fail(uint64_t cycle, const std::string& message) { report_.fail(cycle, message); }

// RECORDS
void EventCheck::cycle(const Cycle& cycle, bool quiet, bool mismatch_accepted) {
  const uint64_t c = cycle.cycle;
  auto before = records_.find(c - 1);
  if (before != records_.end()) {
    Record& record = before->second;
    record.events = cycle.events;
    record.events_seen = true;
    if (record.events.byp_mismatch != record.mismatch) {
      fail(c, std::string("byp_mismatch ") + (record.events.byp_mismatch ? "raised" : "not raised") +
                  " for cycle " + std::to_string(c - 1) + ", in which " +
                  (record.mismatch ? "a mismatch flush was accepted" : "no mismatch flush was accepted"));
    }
  }

  Record record;
  record.quiet = quiet;
  record.clean = quiet && before != records_.end() && before->second.quiet;
  record.free[0] = cycle.status.int_free;
  record.free[1] = cycle.status.fp_free;
  record.rows_used = cycle.status.rows_used;
  record.dispatch_held = cycle.dispatch_valid && !cycle.dispatch_fire;
  // Builds without bypass keep every bypass event at zero, mismatch included
  record.mismatch = mismatch_accepted && options_.config.membyp;
  records_[c] = record;

  // Records older than any group that can still be checked are dropped
  uint64_t keep = have_previous_ ? previous_completed_ : c;
  if (!groups_.empty() && groups_.front().accepted < keep) keep = groups_.front().accepted;
  while (!records_.empty() && records_.begin()->first + 4 < keep) records_.erase(records_.begin());
}

void EventCheck::accepted(const std::vector<uint64_t>& group, uint64_t cycle) {
  Group entry;
  entry.accepted = cycle;
  for (uint64_t seq : group) {
    const Decoded& d = uops_.at(seq).decoded;
    const bool move = d.move_source >= 0;
    const bool load = d.mem_size == 8 && ((d.kind == InsnKind::Load && d.rd_valid) || d.kind == InsnKind::FpLoad);
    if ((options_.config.movelim && move) || (options_.config.membyp && load)) entry.shares = true;
  }
  groups_.push_back(entry);
}

// A recovery discards every group not yet shown, and the group completing
// in its cycle is never shown, so the next group starts a new chain.
void EventCheck::recovery() {
  groups_.clear();
  have_previous_ = false;
}

void EventCheck::first_shown(const DispatchGroup& response, uint64_t cycle) {
  if (groups_.empty()) {
    fail(cycle, "a group shows at dispatch that the stall check never saw accepted");
    return;
  }
  const Group group = groups_.front();
  groups_.pop_front();
  unsigned taken[2] = {0, 0};
  for (unsigned i = 0; i < options_.config.width; ++i) {
    const DispatchSlot& slot = response.slot[i];
    if (slot.valid && slot.rd.valid && !slot.zero_idiom && !slot.move_elim && !slot.byp_load) ++taken[slot.rd.fp];
  }
  const uint64_t completed = cycle - 1;
  check_group(group, completed, taken);
  have_previous_ = true;
  previous_completed_ = completed;
  previous_taken_[0] = taken[0];
  previous_taken_[1] = taken[1];
}

// R2 CYCLES OF ONE GROUP
void EventCheck::check_group(const Group& group, uint64_t completed, const unsigned taken[2]) {
  uint64_t enter = group.accepted + 2;
  if (have_previous_ && previous_completed_ + 1 > enter) enter = previous_completed_ + 1;
  if (have_previous_) check_idle(previous_completed_ + 1, enter);
  if (completed < enter) {
    fail(completed + 1, "a group shows at dispatch before it can have passed R2 (accepted in cycle " +
                            std::to_string(group.accepted) + ")");
    return;
  }

  for (uint64_t n = enter; n <= completed; ++n) {
    const auto found = records_.find(n);
    const auto before = records_.find(n - 1);
    if (found == records_.end() || before == records_.end()) continue;
    const Record& record = found->second;
    if (!record.clean || !record.events_seen) continue;
    const Events& e = record.events;

    // The registers a group completing in n can take are those on the list
    // at the start of n - 1, less those the group completing then took.
    bool short_of[2];
    unsigned available[2];
    for (unsigned fp = 0; fp < 2; ++fp) {
      const unsigned taken_before = (have_previous_ && previous_completed_ == n - 1) ? previous_taken_[fp] : 0;
      const unsigned on_list = before->second.free[fp];
      available[fp] = on_list > taken_before ? on_list - taken_before : 0;
      short_of[fp] = taken[fp] > available[fp];
    }
    const bool row_short = record.rows_used >= options_.config.rob_rows;
    const bool held = record.dispatch_held;
    const bool stall[2] = {e.stall_int_regs, e.stall_fp_regs};

    std::ostringstream text;
    if (e.stall_row != row_short) {
      text << "stall_row " << e.stall_row << " with " << record.rows_used << " rows in flight and a group in R2";
    } else if (e.stall_dispatch != held) {
      text << "stall_dispatch " << e.stall_dispatch << " with a group in R2 and the dispatch register "
           << (held ? "full and held" : "free or emptied");
    } else if (!group.shares) {
      for (unsigned fp = 0; fp < 2 && text.str().empty(); ++fp) {
        if (stall[fp] != short_of[fp]) {
          text << (fp ? "stall_fp_regs " : "stall_int_regs ") << stall[fp] << " for a group without shares that takes "
               << taken[fp] << " " << kClass[fp] << " registers with " << available[fp] << " available";
        }
      }
      const bool waits = row_short || held || short_of[0] || short_of[1];
      if (text.str().empty() && waits != (n < completed)) {
        text << "a group without shares " << (waits ? "completed while it had to wait" : "waited with no cause")
             << " (int " << taken[0] << " of " << available[0] << ", FP " << taken[1] << " of " << available[1]
             << ", rows " << record.rows_used << ", dispatch " << (held ? "held" : "free") << ")";
      }
      ++register_stalls_checked_;
    }
    if (!text.str().empty()) {
      fail(n + 1, "events of cycle " + std::to_string(n) + ": " + text.str());
      return;
    }
    ++cycles_checked_;
  }
}

// Cycles with no group in R2 raise none of the four stalls
void EventCheck::check_idle(uint64_t from, uint64_t to) {
  for (uint64_t n = from; n < to; ++n) {
    const auto found = records_.find(n);
    if (found == records_.end() || !found->second.clean || !found->second.events_seen) continue;
    const Events& e = found->second.events;
    if (e.stall_int_regs || e.stall_fp_regs || e.stall_row || e.stall_dispatch) {
      fail(n + 1, "events of cycle " + std::to_string(n) + ": a stall is raised with no group in R2");
      return;
    }
    ++cycles_checked_;
  }
}

}  // namespace rmr
