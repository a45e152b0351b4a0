#include "rmr_rob.h"

#include <algorithm>
#include <iterator>
#include <sstream>

#include "rmr_checker.h"
#include "rmr_dut.h"
#include "rmr_lsu.h"
#include "rmr_random.h"
#include "rmr_report.h"
#include "rmr_scheduler.h"

namespace rmr {

Rob::Rob(const Options& options, UopTable& uops, Checker& checker, Scheduler& scheduler, LoadStoreUnit& lsu,
         Random& random, Report& report)
    : options_(options), uops_(uops), checker_(checker), scheduler_(scheduler), lsu_(lsu), random_(random),
      report_(report), throughput_(options.mode == Options::Mode::Throughput) {}

void Rob::reset() {
  rows_.clear();
  next_row_ = 0;
  unresolved_.clear();
  mismatch_pending_.clear();
  snapshot_owner_.clear();
  committed_path_ = 0;
  commit_sent_.clear();
  resolve_sent_[0].reset();
  resolve_sent_[1].reset();
  flush_sent_.reset();
  squashed_branches_.clear();
  recovery_seen_ = false;
}

Resolve Rob::resolve_of(const Uop& uop) const {
  Resolve resolve;
  resolve.row = uop.row;
  resolve.slot = uop.slot;
  resolve.snap_valid = uop.rename.snap_valid;
  resolve.snap_id = uop.rename.snap_valid ? uop.rename.snap_id : 0;
  resolve.mispredict = uop.mispredict;
  return resolve;
}

// DISPATCH
void Rob::dispatch(const std::vector<uint64_t>& group, const DispatchGroup& response, uint64_t cycle) {
  const Config& c = options_.config;
  const uint32_t payload_mask = (1u << options_.payload_bits) - 1;
  if (group.empty()) {
    report_.fail(cycle, "dispatch of a group that was never accepted at decode");
    return;
  }
  for (const Row& row : rows_) {
    if (row.row == response.row) {
      report_.fail(cycle, "dispatch into row " + std::to_string(response.row) + ", which is still in flight");
      return;
    }
  }
  if (response.row != next_row_) {
    report_.fail(cycle, "dispatch into row " + std::to_string(response.row) + ", expected row " +
                            std::to_string(next_row_));
    return;
  }

  bool snapshot_seen = false;
  bool low_conf_branch_seen = false;
  for (unsigned i = 0; i < c.width; ++i) {
    const DispatchSlot& slot = response.slot[i];
    if (slot.valid != (i < group.size())) {
      report_.fail(cycle, "row " + std::to_string(response.row) + " slot " + std::to_string(i) +
                              (slot.valid ? " valid beyond the group" : " not valid within the group"));
      return;
    }
    if (!slot.valid) continue;
    Uop& uop = uops_.at(group[i]);
    if (slot.payload != (uop.seq & payload_mask)) {
      report_.fail(cycle, "row " + std::to_string(response.row) + " slot " + std::to_string(i) + " payload " +
                              std::to_string(slot.payload) + ", expected " + std::to_string(uop.seq & payload_mask));
      return;
    }

    // SNAPSHOT
    const bool first_low_conf_branch = uop.decoded.branch && uop.low_conf && !low_conf_branch_seen;
    if (uop.decoded.branch && uop.low_conf) low_conf_branch_seen = true;
    if (slot.snap_valid && (snapshot_seen || !first_low_conf_branch || slot.snap_id >= c.snapshots)) {
      report_.fail(cycle, "row " + std::to_string(response.row) + " slot " + std::to_string(i) +
                              " takes a snapshot it may not take");
      return;
    }
    snapshot_seen = snapshot_seen || slot.snap_valid;
    if (slot.snap_valid) {
      const auto owner = snapshot_owner_.find(slot.snap_id);
      if (owner != snapshot_owner_.end()) {
        const Uop& holder = uops_.at(owner->second);
        report_.fail(cycle, "row " + std::to_string(response.row) + " slot " + std::to_string(i) + " takes snapshot " +
                                std::to_string(slot.snap_id) + ", which the unresolved branch at row " +
                                std::to_string(holder.row) + " slot " + std::to_string(holder.slot) + " holds");
        return;
      }
      snapshot_owner_[slot.snap_id] = uop.seq;
    }

    uop.rename = slot;
    uop.row = response.row;
    uop.slot = i;
    uop.dispatched = true;
    uop.dispatch_cycle = cycle;
    checker_.dispatched(uop, cycle);
    if (report_.failed()) return;
    scheduler_.dispatched(uop);
    if (uop.decoded.branch) {
      unresolved_.insert(uop.seq);
      uop.resolve_delay = throughput_ ? 0 : random_.below(options_.resolve_delay + 1);
    }
    // An injected mismatch may name only a bypassed load in a build with
    // bypass. Every bypassed load waits here in case its value differs.
    if (c.membyp && !slot.byp_load) uop.mismatch = false;
    if (uop.mismatch || slot.byp_load) mismatch_pending_.insert(uop.seq);
  }
  rows_.push_back(Row{response.row, group, 0});
  next_row_ = (response.row + 1) % c.rob_rows;
}

// REQUESTS
bool Rob::committable(const Uop& uop, uint64_t cycle) const {
  if (uop.state != Uop::State::Done || uop.done_cycle > cycle || uop.fault || uop.mismatch) return false;
  return !uop.decoded.branch || (uop.resolved && uop.resolve_cycle < cycle);
}

void Rob::drive_commit(uint64_t cycle, DutInputs* inputs) {
  commit_sent_.clear();
  flush_sent_.reset();
  if (rows_.empty()) return;
  const unsigned width = options_.config.width;

  // COMMIT
  Row& head = rows_.front();
  size_t count = 0;
  if (throughput_ || random_.chance(options_.commit_rate)) {
    const size_t limit = throughput_ ? width : random_.range(1, width);
    while (head.next + count < head.seqs.size() && count < limit &&
           committable(uops_.at(head.seqs[head.next + count]), cycle)) {
      ++count;
    }
  }
  if (count > 0) {
    inputs->commit_valid = true;
    inputs->commit.count = static_cast<unsigned>(count);
    // The same PC bits and history as at decode, and the doubleword address
    const uint32_t addr_mask = (1u << options_.addr_bits) - 1;
    inputs->commit.history = uops_.at(head.seqs[head.next]).history;
    for (size_t i = 0; i < count; ++i) {
      const Uop& uop = uops_.at(head.seqs[head.next + i]);
      commit_sent_.push_back(uop.seq);
      inputs->commit.pc[i] = static_cast<uint32_t>(uop.pc);
      inputs->commit.addr[i] = uop.decoded.memory() ? static_cast<uint32_t>(uop.address >> 3) & addr_mask : 0;
    }
  }

  // EXCEPTION at the commit position after this cycle's commit
  const Uop* next = nullptr;
  if (head.next + count < head.seqs.size()) {
    next = &uops_.at(head.seqs[head.next + count]);
  } else if (rows_.size() > 1) {
    next = &uops_.at(rows_[1].seqs[rows_[1].next]);
  }
  if (next && next->fault && next->state == Uop::State::Done && next->done_cycle <= cycle) {
    inputs->flush_valid = true;
    inputs->flush.kind = FlushKind::Exception;
    inputs->flush.row = next->row;
    inputs->flush.slot = next->slot;
    flush_sent_ = next->seq;
    return;
  }

  // BYPASS MISMATCH
  for (uint64_t seq : mismatch_pending_) {
    const Uop& uop = uops_.at(seq);
    if (!uop.mismatch) continue;
    if (uop.state != Uop::State::Done || uop.done_cycle > cycle) continue;
    if (random_.chance(options_.mismatch_send)) {
      inputs->flush_valid = true;
      inputs->flush.kind = FlushKind::Mismatch;
      inputs->flush.row = uop.row;
      inputs->flush.slot = uop.slot;
      flush_sent_ = seq;
    }
    break;
  }
}

void Rob::drive_resolves(uint64_t cycle, bool recovering, DutInputs* inputs) {
  resolve_sent_[0].reset();
  resolve_sent_[1].reset();

  std::vector<uint64_t> ready;
  for (uint64_t seq : unresolved_) {
    const Uop& uop = uops_.at(seq);
    if (uop.state == Uop::State::Done && uop.done_cycle + uop.resolve_delay <= cycle) ready.push_back(seq);
  }
  if (!throughput_) {
    for (size_t i = ready.size(); i > 1; --i) std::swap(ready[i - 1], ready[random_.below(i)]);
  }
  unsigned lanes[2] = {0, 1};
  if (!throughput_ && random_.chance(0.5)) std::swap(lanes[0], lanes[1]);

  size_t used = 0;
  for (; used < 2 && used < ready.size(); ++used) {
    const unsigned lane = lanes[used];
    inputs->resolve_valid[lane] = true;
    inputs->resolve[lane] = resolve_of(uops_.at(ready[used]));
    resolve_sent_[lane] = ready[used];
  }

  // Resolves of squashed branches, only while their recovery is in progress.
  const bool in_recovery = recovery_seen_ && (cycle <= last_recovery_cycle_ + 1 || recovering);
  if (!in_recovery) squashed_branches_.clear();
  for (; used < 2 && !squashed_branches_.empty(); ++used) {
    if (!random_.chance(options_.noise)) break;
    const size_t pick = random_.below(squashed_branches_.size());
    const unsigned lane = lanes[used];
    inputs->resolve_valid[lane] = true;
    inputs->resolve[lane] = squashed_branches_[pick];
    inputs->resolve[lane].mispredict = random_.chance(0.5);
    squashed_branches_.erase(squashed_branches_.begin() + static_cast<long>(pick));
    ++noise_sent_;
  }
}

void Rob::drive(uint64_t cycle, bool recovering, DutInputs* inputs) {
  inputs->dispatch_ready = throughput_ || !random_.chance(options_.dispatch_stall);
  drive_commit(cycle, inputs);
  drive_resolves(cycle, recovering, inputs);
}

// TRANSFERS
void Rob::commit(uint64_t cycle) {
  for (uint64_t seq : commit_sent_) {
    const Uop& uop = uops_.at(seq);
    checker_.committed(uop, cycle);
    if (uop.decoded.store() && !lsu_.commit_store(seq)) {
      report_.fail(cycle, "committed store missing from the store buffer");
    }
    if (uop.path_index != committed_path_) {
      report_.fail(cycle, "commit of path index " + std::to_string(uop.path_index) + ", expected " +
                              std::to_string(committed_path_));
    }
    ++committed_path_;
    mismatch_pending_.erase(seq);
    uops_.erase(seq);
    Row& head = rows_.front();
    if (++head.next == head.seqs.size()) rows_.pop_front();
  }
}

std::optional<Recovery> Rob::resolve_and_flush(const Cycle& cycle) {
  std::optional<Recovery> best;
  int best_priority = 0;
  auto offer = [&](const Recovery& recovery, int priority) {
    if (!best || recovery.first_squashed < best->first_squashed ||
        (recovery.first_squashed == best->first_squashed && priority < best_priority)) {
      best = recovery;
      best_priority = priority;
    }
  };

  // FLUSH
  if (flush_sent_ && cycle.flush_fire) {
    const Uop& uop = uops_.at(*flush_sent_);
    Recovery recovery;
    recovery.kind = cycle.flush.kind == FlushKind::Exception ? Recovery::Kind::Exception : Recovery::Kind::Mismatch;
    recovery.first_squashed = uop.seq;
    recovery.redirect.wrong_path = uop.path_index < 0;
    recovery.redirect.path_index = uop.path_index;
    offer(recovery, 0);
    mismatches_found_ += recovery.kind == Recovery::Kind::Mismatch && uop.loaded_differs;
    if (rows_.size() == options_.config.rob_rows) {
      ++flushes_full_;
      if (uop.slot == 0 && rows_.front().seqs.front() == uop.seq) ++head_flushes_full_;
    }
  }

  // RESOLVES
  for (unsigned lane = 0; lane < 2; ++lane) {
    if (!resolve_sent_[lane] || !cycle.resolve_fire[lane]) continue;
    Uop& uop = uops_.at(*resolve_sent_[lane]);
    uop.resolved = true;
    uop.resolve_cycle = cycle.cycle;
    unresolved_.erase(uop.seq);
    if (uop.rename.snap_valid) snapshot_owner_.erase(uop.rename.snap_id);
    if (!uop.mispredict) continue;
    Recovery recovery;
    recovery.kind = Recovery::Kind::Mispredict;
    recovery.first_squashed = uop.seq + 1;
    recovery.checkpointed = uop.rename.snap_valid;
    recovery.redirect.wrong_path = uop.redirect_index < 0;
    recovery.redirect.path_index = uop.redirect_index;
    offer(recovery, 1 + static_cast<int>(lane));
  }
  return best;
}

void Rob::squash(uint64_t first_squashed, uint64_t cycle) {
  // The oldest squashed µop in the ROB sits at the recovery point (r, k).
  const Uop* oldest = nullptr;
  for (auto row = rows_.rbegin(); row != rows_.rend(); ++row) {
    for (auto seq = row->seqs.rbegin(); seq != row->seqs.rend() && *seq >= first_squashed; ++seq) {
      const Uop& uop = uops_.at(*seq);
      checker_.squashed(uop);
      if (uop.decoded.branch && !uop.resolved) squashed_branches_.push_back(resolve_of(uop));
      oldest = &uop;
    }
  }
  if (oldest) next_row_ = oldest->slot > 0 ? (oldest->row + 1) % options_.config.rob_rows : oldest->row;

  while (!rows_.empty()) {
    Row& row = rows_.back();
    while (!row.seqs.empty() && row.seqs.back() >= first_squashed) {
      uops_.erase(row.seqs.back());
      row.seqs.pop_back();
    }
    if (row.seqs.empty() || row.next == row.seqs.size()) {
      rows_.pop_back();
      continue;
    }
    break;
  }
  for (const Row& row : rows_) {
    if (!row.seqs.empty() && row.seqs.back() >= first_squashed) {
      report_.fail(cycle, "harness row list out of order");
    }
  }

  scheduler_.squash(first_squashed);
  lsu_.squash(first_squashed);
  unresolved_.erase(unresolved_.lower_bound(first_squashed), unresolved_.end());
  mismatch_pending_.erase(mismatch_pending_.lower_bound(first_squashed), mismatch_pending_.end());
  for (auto owner = snapshot_owner_.begin(); owner != snapshot_owner_.end();) {
    owner = owner->second >= first_squashed ? snapshot_owner_.erase(owner) : std::next(owner);
  }
  last_recovery_cycle_ = cycle;
  recovery_seen_ = true;
}

}  // namespace rmr
