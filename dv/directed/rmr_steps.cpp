#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

Group alu_group(const Config& cfg, unsigned seed, unsigned size) {
  if (size == 0) size = cfg.width;
  const unsigned regs = cfg.int_arch - 1;
  Group group;
  for (unsigned i = 0; i < size; i++) {
    const unsigned rd = 1 + (seed + i) % regs;
    const unsigned rs1 = 1 + (seed + i + 1) % regs;
    const unsigned rs2 = 1 + (seed + i + 2) % regs;
    group.push_back({insn::add(rd, rs1, rs2)});
  }
  return group;
}

Group with_branch(Group group, unsigned slot, bool low_conf) {
  group.at(slot) = {insn::bne(5, 6, 64), low_conf};
  return group;
}

DispatchRecord wait_dispatch(Bench& b, unsigned group) {
  b.wait_until([&] { return b.dispatched(group) != nullptr; }, 400, "dispatch of group " + std::to_string(group));
  const DispatchRecord* record = b.dispatched(group);
  return record ? *record : DispatchRecord{};
}

std::vector<DispatchRecord> send_all(Bench& b, const std::vector<Group>& groups) {
  std::vector<unsigned> ids;
  for (const Group& g : groups) ids.push_back(b.send(g));
  std::vector<DispatchRecord> records;
  for (unsigned id : ids) records.push_back(wait_dispatch(b, id));
  return records;
}

// Lets every µop in flight resolve and commit, then hands control back with
// both policies off.
void commit_everything(Bench& b) {
  b.auto_commit = true;
  b.auto_resolve = true;
  b.wait_until([&] { return b.rob().empty() && !b.queued() && !b.last().dispatch_valid; }, 2000, "commit of every row");
  b.run(4);
  b.auto_commit = false;
  b.auto_resolve = false;
}

namespace steps {

std::string group_name(unsigned group) { return "group " + std::to_string(group); }

uint64_t completed(Bench& b, unsigned group) {
  const DispatchRecord* record = b.dispatched(group);
  b.check(record != nullptr, group_name(group) + " was never dispatched");
  return record ? record->cycle - 1 : 0;
}

const DispatchSlot* slot_of(Bench& b, unsigned group, unsigned slot) {
  const DispatchRecord* record = b.dispatched(group);
  return record ? &record->out.slot[slot] : nullptr;
}

// TRACE CHECKS
unsigned events_at(Bench& b, uint64_t cycle, const std::function<unsigned(const Events&)>& pick) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    if (c.cycle == cycle) total += pick(c.events);
    return false;
  });
  return total;
}

void expect_used(Bench& b, unsigned expected, const std::string& what) {
  std::ostringstream text;
  text << what << ": share_used " << b.last().status.share_used << ", expected " << expected;
  b.check(b.last().status.share_used == expected, text.str());
}

// PREDICTOR TRAINING
Slot op(uint32_t word) { return Slot{word}; }

Group at(uint32_t pc, Group group) {
  for (unsigned i = 0; i < group.size(); i++) group[i].pc = pc + 4 * i;
  return group;
}

bool needs(Bench& b, bool bypass) {
  const bool ok = b.cfg().movelim && (!bypass || b.cfg().membyp);
  b.check(ok, bypass ? "this test needs the default build" : "this test needs a build with move elimination");
  return ok;
}

// The predictor drops every training during its reset sweep (cycles 0 to
// 126 after reset), so a test waits until the sweep has ended.
void prepare_predictor(Bench& b) {
  constexpr unsigned kSweepEnd = 130;
  if (b.since_reset() < kSweepEnd) b.run(static_cast<unsigned>(kSweepEnd - b.since_reset()));
  b.fixed_history = 0;
}

// Each iteration is committed whole before the next is sent, so no training
// write takes the port of a lookup.
void train(Bench& b, const std::vector<Group>& body, unsigned iterations) {
  for (unsigned k = 0; k < iterations && !b.failed(); k++) {
    std::vector<unsigned> ids;
    for (const Group& group : body) ids.push_back(b.send(group));
    wait_dispatch(b, ids.back());
    commit_everything(b);
  }
}

}  // namespace steps

// RECOVERY TIMING
void stand_in_mismatch(Bench& b, unsigned row, unsigned slot) {
  b.tlm().allow_any_mismatch_target(true);
  b.flush(FlushKind::Mismatch, row, slot);
}

unsigned walks_between(Bench& b, uint64_t after, uint64_t upto) {
  return b.count_events([&](const Cycle& c) { return c.events.walk_cycle && c.cycle > after && c.cycle <= upto; });
}

RecoveryTiming observe_recovery(Bench& b, const std::function<void(uint64_t)>& before, unsigned limit) {
  RecoveryTiming timing;
  timing.accepted = b.now();
  b.tick();
  const unsigned walks = b.walk_cycles();
  for (unsigned i = 0; i < limit && !b.failed(); i++) {
    if (before) before(b.now());
    b.tick();
    if (b.last().decode_ready) {
      timing.ready_high = b.last().cycle;
      break;
    }
  }
  b.check(timing.ready_high != 0, "watchdog: decode_ready never rose after the recovery");
  timing.walk_cycles = b.walk_cycles() - walks;
  return timing;
}

void expect_ready_at(Bench& b, const RecoveryTiming& timing, unsigned rows_walked, const std::string& what) {
  std::ostringstream text;
  text << what << ": recovery accepted in cycle " << timing.accepted << " expected decode_ready high at "
       << timing.accepted + 2 + rows_walked << " after " << rows_walked << " walk cycles, seen "
       << timing.ready_high << " after " << timing.walk_cycles;
  b.check(timing.ready_high == timing.accepted + 2 + rows_walked && timing.walk_cycles == rows_walked, text.str());
}

}  // namespace rmr
