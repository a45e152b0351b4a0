#include <algorithm>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kSink = 31;  // destination of the moves that saturate a register
constexpr unsigned kDistinctSinks = 20;  // x20 to x26 when each move needs its own

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
  b.dispatch_ready = true;
}

bool needs_sharing(Bench& b) {
  b.check(b.cfg().movelim, "this test needs a build with move elimination");
  return b.cfg().movelim;
}

std::string group_name(unsigned group) { return "group " + std::to_string(group); }

// TIMING
// Every test keeps dispatch_ready high, so a group completes renaming in the
// cycle before its dispatch.
uint64_t completed(Bench& b, unsigned group) {
  const DispatchRecord* record = b.dispatched(group);
  b.check(record != nullptr, group_name(group) + " was never dispatched");
  return record ? record->cycle - 1 : 0;
}

// A group enters R2 two cycles after its acceptance, and not before the
// cycle after its predecessor completed.
uint64_t r2_entry(Bench& b, unsigned group) {
  uint64_t entry = b.decode_fire_cycle(group) + 2;
  if (group > 0 && b.dispatched(group - 1)) entry = std::max(entry, completed(b, group - 1) + 1);
  return entry;
}

// With registers, a row and the dispatch register at hand, a group completes
// in the cycle it enters R2, whatever the buffer declines.
void expect_prompt(Bench& b, unsigned group, const std::string& what) {
  const uint64_t entry = r2_entry(b, group);
  const uint64_t done = completed(b, group);
  std::ostringstream text;
  text << what << ": " << group_name(group) << " entered R2 in cycle " << entry << " and completed renaming in cycle "
       << done << ", expected the same cycle";
  b.check(done == entry, text.str());
}

unsigned events_at(Bench& b, uint64_t cycle, unsigned Events::*field) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    if (c.cycle == cycle) total += c.events.*field;
    return false;
  });
  return total;
}

unsigned events_between(Bench& b, uint64_t first, uint64_t last, unsigned Events::*field) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    if (c.cycle >= first && c.cycle <= last) total += c.events.*field;
    return false;
  });
  return total;
}

void expect_declines(Bench& b, unsigned group, unsigned saturated, unsigned full, const std::string& what) {
  const uint64_t done = completed(b, group);
  const unsigned seen_saturated = events_at(b, done, &Events::decline_saturated);
  const unsigned seen_full = events_at(b, done, &Events::decline_full);
  std::ostringstream text;
  text << what << ": expected decline_saturated " << saturated << " and decline_full " << full
       << " in the cycle " << group_name(group) << " completed (" << done << "), seen " << seen_saturated << " and "
       << seen_full;
  b.check(seen_saturated == saturated && seen_full == full, text.str());
}

void expect_move(Bench& b, unsigned group, unsigned slot, bool eliminated, const std::string& what) {
  const DispatchRecord* record = b.dispatched(group);
  if (!record) return;
  const DispatchSlot& s = record->out.slot[slot];
  std::ostringstream text;
  text << what << ": " << group_name(group) << " slot " << slot << " expected " << (eliminated ? "" : "not ")
       << "eliminated, seen move_elim " << s.move_elim << " rd p" << s.rd.preg << " rs1 p" << s.rs1.preg;
  const bool ok = s.move_elim == eliminated && (eliminated ? s.rd.preg == s.rs1.preg : s.rd.preg != s.rs1.preg);
  b.check(ok, text.str());
}

void expect_reads(Bench& b, unsigned group, unsigned slot, unsigned preg, const std::string& what) {
  const DispatchRecord* record = b.dispatched(group);
  if (!record) return;
  const DispatchSlot& s = record->out.slot[slot];
  std::ostringstream text;
  text << what << ": " << group_name(group) << " slot " << slot << " expected to read p" << preg << ", seen rs1 p"
       << s.rs1.preg << " rs2 p" << s.rs2.preg;
  b.check(s.rs1.preg == preg && (!s.rs2.valid || s.rs2.preg == preg || s.rs2.preg == 0 || s.rs2.preg == s.rs1.preg),
          text.str());
}

unsigned rd_of(Bench& b, unsigned group, unsigned slot) {
  const DispatchRecord* record = b.dispatched(group);
  return record ? record->out.slot[slot].rd.preg : 0;
}

// With no commit and no recovery since reset, the integer list hands out
// p1, p2, ... in order, so every slot that takes a register, a declined move
// included, has the next one in slot order.
void expect_slot_order(Bench& b, unsigned groups, const std::string& what) {
  unsigned next = 1;
  for (unsigned g = 0; g < groups && !b.failed(); g++) {
    const DispatchRecord* record = b.dispatched(g);
    if (!record) continue;
    for (unsigned i = 0; i < b.cfg().width; i++) {
      const DispatchSlot& s = record->out.slot[i];
      if (!s.valid || !s.rd.valid || s.rd.fp || s.move_elim || s.zero_idiom || s.byp_load) continue;
      std::ostringstream text;
      text << what << ": " << group_name(g) << " slot " << i << " takes p" << s.rd.preg << ", expected p" << next
           << " in slot order";
      b.check(s.rd.preg == next, text.str());
      next++;
    }
  }
}

// SATURATION
// An allocation and seven shares of it, none committed, leave referenced
// at its limit, so the next share of the register is declined.
// With distinct sinks no commit can overwrite a mapping of the register, so
// no trim takes it off the limit.
unsigned saturate(Bench& b, unsigned source, int value, bool distinct_sinks = false) {
  auto sink = [&](unsigned i) { return distinct_sinks ? kDistinctSinks + i : kSink; };
  Group first = {{addi(source, 0, value)}};
  for (unsigned i = 0; i < 5; i++) first.push_back({mv(sink(i), source)});
  const auto records = send_all(b, {first, {{mv(sink(5), source)}, {mv(sink(6), source)}}});
  b.run(2);
  if (b.failed()) return 0;
  const unsigned preg = records[0].out.slot[0].rd.preg;
  for (unsigned i = 1; i < 6; i++) b.check(records[0].out.slot[i].move_elim, "a saturating move was not eliminated");
  b.check(records[1].out.slot[0].move_elim && records[1].out.slot[1].move_elim,
          "a saturating move was not eliminated");
  return preg;
}

Slot filler(unsigned index) { return {add(20 + index % 4, 24, 25)}; }

// TESTS

// One declined move in each slot 0 to 5, read by every younger slot.
void decline_each_slot(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  unsigned groups = 0;
  for (unsigned k = 0; k < b.cfg().width && !b.failed(); k++) {
    const unsigned source = 1 + k;
    const unsigned preg = saturate(b, source, static_cast<int>(k) + 3);
    Group group;
    for (unsigned i = 0; i < b.cfg().width; i++) {
      if (i < k) group.push_back(filler(i));
      if (i == k) group.push_back({mv(30, source)});
      if (i > k) group.push_back({add(20 + i % 4, 30, 30)});
    }
    const unsigned id = b.send(group);
    wait_dispatch(b, id);
    b.run(2);
    groups = id + 1;
    const std::string what = "declined move in slot " + std::to_string(k);
    expect_prompt(b, id, what);
    expect_declines(b, id, 1, 0, what);
    expect_move(b, id, k, false, what);
    expect_reads(b, id, k, preg, what);
    for (unsigned i = k + 1; i < b.cfg().width; i++) expect_reads(b, id, i, rd_of(b, id, k), what);
  }
  expect_slot_order(b, groups, "declines in each slot");
}

// Five shares and then four more moves of the register: the last two are
// declined, a younger suffix of the register's shares.
void decline_suffix(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  Group first = {{addi(1, 0, 9)}};
  for (unsigned i = 0; i < 5; i++) first.push_back({mv(kSink, 1)});
  const auto setup = send_all(b, {first});
  const unsigned preg = setup[0].out.slot[0].rd.preg;
  const unsigned id = b.send({{mv(25, 1)}, {mv(26, 1)}, {mv(27, 1)}, {mv(28, 1)}, {add(29, 27, 28)}, {add(30, 25, 26)}});
  wait_dispatch(b, id);
  b.run(2);
  expect_prompt(b, id, "suffix");
  expect_declines(b, id, 2, 0, "suffix");
  expect_move(b, id, 0, true, "suffix");
  expect_move(b, id, 1, true, "suffix");
  expect_move(b, id, 2, false, "suffix");
  expect_move(b, id, 3, false, "suffix");
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    b.check(d->out.slot[4].rs1.preg == d->out.slot[2].rd.preg && d->out.slot[4].rs2.preg == d->out.slot[3].rd.preg,
            "slot 4 does not read the registers of the two declined moves");
    b.check(d->out.slot[5].rs1.preg == preg && d->out.slot[5].rs2.preg == preg,
            "slot 5 does not read the shared register");
  }
  expect_slot_order(b, id + 1, "suffix");
}

// Two saturated registers declined in one group, and a move through each
// declined move, which is declined with it.
void decline_two_registers(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const unsigned first = saturate(b, 1, 5);
  const unsigned second = saturate(b, 2, 6);
  const unsigned id = b.send({{mv(25, 1)}, {mv(27, 2)}, {add(26, 25, 27)}, {mv(28, 25)}, {mv(29, 27)}, {add(30, 28, 29)}});
  wait_dispatch(b, id);
  b.run(2);
  expect_prompt(b, id, "two registers");
  for (unsigned slot : {0u, 1u, 3u, 4u}) expect_move(b, id, slot, false, "two registers");
  const uint64_t done = completed(b, id);
  const unsigned at_buffer = events_at(b, done, &Events::decline_saturated);
  std::ostringstream text;
  text << "two registers: expected four moves declined at the buffer for saturation, seen " << at_buffer;
  b.check(at_buffer == 4 && events_at(b, done, &Events::decline_full) == 0, text.str());
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    b.check(d->out.slot[0].rs1.preg == first && d->out.slot[1].rs1.preg == second,
            "the declined moves do not read the saturated registers");
    b.check(d->out.slot[3].rs1.preg == d->out.slot[0].rd.preg && d->out.slot[4].rs1.preg == d->out.slot[1].rd.preg,
            "a move through a declined move does not read its register");
    b.check(d->out.slot[5].rs1.preg == d->out.slot[3].rd.preg && d->out.slot[5].rs2.preg == d->out.slot[4].rd.preg,
            "slot 5 does not read the moves declined through the first ones");
  }
  expect_slot_order(b, id + 1, "two registers");
}

// A declined move read by a younger slot and a younger move of its group,
// and by the next group, whose moves of its register are eliminated.
void decline_read_by_next_group(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  saturate(b, 1, 7);
  const unsigned first = b.send({{mv(25, 1)}, {add(26, 25, 25)}, {mv(27, 25)}, filler(3)});
  const unsigned second = b.send({{add(28, 25, 27)}, {mv(29, 25)}, {mv(30, 27)}, {add(24, 29, 30)}});
  wait_dispatch(b, second);
  b.run(2);
  expect_prompt(b, first, "declined group");
  expect_prompt(b, second, "group after the decline");
  expect_declines(b, first, 2, 0, "declined group");
  expect_move(b, first, 0, false, "declined group");
  expect_move(b, first, 2, false, "declined group");
  const unsigned declined = rd_of(b, first, 0);
  const unsigned through = rd_of(b, first, 2);
  expect_reads(b, first, 1, declined, "declined group");
  expect_reads(b, first, 2, declined, "declined group");
  const DispatchRecord* d = b.dispatched(second);
  if (d) {
    b.check(d->out.slot[0].rs1.preg == declined && d->out.slot[0].rs2.preg == through,
            "the next group does not read the declined moves' registers");
  }
  expect_move(b, second, 1, true, "group after the decline");
  expect_move(b, second, 2, true, "group after the decline");
  expect_reads(b, second, 1, declined, "group after the decline");
  expect_reads(b, second, 2, through, "group after the decline");
  expect_slot_order(b, second + 1, "declined move read by the next group");
}

// The list holds one register, and the group has a move that the buffer
// will decline and an add: it waits for two registers, then completes with
// the decline and no further cycle.
void decline_short_list(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const Config& cfg = b.cfg();
  saturate(b, 1, 5, true);
  unsigned allocated = 1;
  std::vector<Group> groups;
  const unsigned target = cfg.int_phys - 2;
  for (unsigned g = 0; allocated < target; g++) {
    Group group;
    for (unsigned i = 0; i < cfg.width && allocated < target; i++, allocated++) {
      group.push_back({add(10 + (g * 6 + i) % 10, 9, 9)});
    }
    groups.push_back(group);
  }
  send_all(b, groups);
  b.run(4);
  if (b.failed()) return;
  std::ostringstream level;
  level << "the integer list holds " << b.last().status.int_free << " registers, expected 1";
  b.check(b.last().status.int_free == 1, level.str());

  const unsigned id = b.send({{mv(2, 1)}, {add(3, 2, 2)}});
  b.run(10);
  b.check(b.dispatched(id) == nullptr, "the group completed with one register for a register and a spare");
  const uint64_t waited = b.now();
  b.auto_commit = true;
  b.auto_resolve = true;
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  unsigned last_stall = 0;
  b.count_events([&](const Cycle& c) {
    if (c.events.stall_int_regs && c.cycle < done) last_stall = static_cast<unsigned>(c.cycle);
    return false;
  });
  std::ostringstream text;
  text << "the group completed in cycle " << done << ", expected the cycle after its last stall_int_regs ("
       << last_stall << ")";
  b.check(last_stall >= waited - 1 && done == last_stall + 1u, text.str());
  const uint64_t entry = r2_entry(b, id);
  const unsigned early = events_between(b, entry, done - 1, &Events::decline_saturated) +
                         events_between(b, entry, done - 1, &Events::decline_full);
  b.check(early == 0, "a decline was counted while the group waited for registers");
  expect_declines(b, id, 1, 0, "short list");
  expect_move(b, id, 0, false, "short list");
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    std::ostringstream order;
    order << "the declined move takes p" << d->out.slot[0].rd.preg << ", expected p" << cfg.int_phys - 1
          << ", the one register left on the list";
    b.check(d->out.slot[0].rd.preg == cfg.int_phys - 1, order.str());
    b.check(d->out.slot[1].rs1.preg == d->out.slot[0].rd.preg, "the add does not read the declined move's register");
  }
}

// A low-confidence branch older or younger than the declined move takes a
// snapshot in the decline cycle, which a mispredict then restores.
void decline_snapshot(Bench& b, bool branch_first) {
  if (!needs_sharing(b)) return;
  scripted(b);
  saturate(b, 1, 5);
  const Slot branch = {bne(5, 6, 64), true};
  const Group group = branch_first ? Group{branch, {mv(25, 1)}, {add(26, 25, 25)}, {add(27, 26, 25)}}
                                   : Group{{mv(25, 1)}, {add(26, 25, 25)}, branch, {add(27, 26, 25)}};
  const unsigned id = b.send(group);
  wait_dispatch(b, id);
  b.run(2);
  const unsigned branch_slot = branch_first ? 0 : 2;
  const unsigned move_slot = branch_first ? 1 : 0;
  expect_prompt(b, id, "decline with a snapshot");
  expect_declines(b, id, 1, 0, "decline with a snapshot");
  expect_move(b, id, move_slot, false, "decline with a snapshot");
  const DispatchRecord* d = b.dispatched(id);
  if (!d) return;
  const DispatchRecord record = *d;
  b.check(record.out.slot[branch_slot].snap_valid, "the branch took no snapshot");
  expect_slot_order(b, id + 1, "decline with a snapshot");

  b.resolve(0, record.out.row, branch_slot, true);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 0, "mispredict restoring a snapshot taken in a decline cycle");
  const unsigned after = b.send({{add(28, 25, 26)}, {addi(29, 0, 1)}});
  wait_dispatch(b, after);
  b.run(2);
  const DispatchRecord* again = b.dispatched(after);
  if (!again) return;
  if (branch_first) {
    b.check(again->out.slot[0].rd.preg == record.out.slot[move_slot].rd.preg,
            "the first allocation after the restore is not the declined move's register");
  } else {
    b.check(again->out.slot[0].rs1.preg == record.out.slot[0].rd.preg &&
                again->out.slot[0].rs2.preg == record.out.slot[1].rd.preg,
            "after the restore x25 and x26 do not read the registers of the declined move and its reader");
    b.check(again->out.slot[0].rd.preg == record.out.slot[3].rd.preg,
            "the first allocation after the restore is not the one after the branch");
  }
}

void decline_snapshot_branch_older(Bench& b) { decline_snapshot(b, true); }
void decline_snapshot_branch_younger(Bench& b) { decline_snapshot(b, false); }

// Sends a group with a declined move and ticks up to the cycle before it
// completes renaming, so that the caller's request meets the decline.
unsigned send_to_decline(Bench& b) {
  const unsigned id = b.send({{mv(25, 1)}, {add(26, 25, 25)}, {mv(27, 25)}});
  const uint64_t start = b.now();
  b.run(2);
  std::ostringstream text;
  text << group_name(id) << " was accepted in cycle " << b.decode_fire_cycle(id) << ", expected " << start;
  b.check(b.decode_fire_cycle(id) == start, text.str());
  return id;
}

// A resolve of an older branch in the cycle the declined group completes.
void decline_resolve(Bench& b, bool mispredict) {
  if (!needs_sharing(b)) return;
  scripted(b);
  saturate(b, 1, 5);
  const auto older = send_all(b, {{{bne(5, 6, 64), true}, {add(20, 21, 22)}}});
  b.run(2);
  const unsigned id = send_to_decline(b);
  const uint64_t meet = b.now();
  b.resolve(0, older[0].out.row, 0, mispredict);
  b.tick();
  b.run(1);
  const unsigned renamed = events_at(b, meet, &Events::renamed);
  const unsigned declined = events_at(b, meet, &Events::decline_saturated);
  std::ostringstream text;
  text << "resolve in the decline cycle " << meet << ": expected the group's 3 µops renamed with 2 declines, seen "
       << renamed << " and " << declined;
  b.check(renamed == 3 && declined == 2, text.str());
  if (mispredict) {
    while (!b.last().decode_ready && !b.failed()) b.tick();
    b.check(b.dispatched(id) == nullptr, "a group renamed in the cycle of a mispredict was dispatched");
    const unsigned after = b.send({{add(28, 25, 27)}, {addi(29, 0, 1)}});
    wait_dispatch(b, after);
    b.run(2);
    const DispatchRecord* again = b.dispatched(after);
    if (again) {
      b.check(again->out.slot[0].rs1.preg == 0 && again->out.slot[0].rs2.preg == 0,
              "x25 and x27 do not read their mappings from before the squashed group");
      b.check(again->out.slot[0].rd.preg == older[0].out.slot[1].rd.preg,
              "the first allocation after the recovery is not the squashed add's register");
    }
  } else {
    wait_dispatch(b, id);
    b.run(2);
    expect_prompt(b, id, "correct resolve in the decline cycle");
    expect_move(b, id, 0, false, "correct resolve in the decline cycle");
    expect_move(b, id, 2, false, "correct resolve in the decline cycle");
    expect_slot_order(b, id + 1, "correct resolve in the decline cycle");
  }
}

void decline_resolve_correct(Bench& b) { decline_resolve(b, false); }
void decline_resolve_mispredict(Bench& b) { decline_resolve(b, true); }

// A mismatch flush of an older µop in the cycle the declined group
// completes. The flush names a store so that no register is given back.
void decline_mismatch_flush(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  saturate(b, 1, 5);
  const auto older = send_all(b, {{{add(20, 21, 22)}, {sd(20, 21, 0)}}});
  b.run(2);
  const unsigned id = send_to_decline(b);
  const uint64_t meet = b.now();
  stand_in_mismatch(b, older[0].out.row, 1);
  b.tick();
  b.run(1);
  b.check(events_at(b, meet, &Events::renamed) == 3 && events_at(b, meet, &Events::decline_saturated) == 2,
          "the group was not renamed with two declines in the cycle of the flush");
  while (!b.last().decode_ready && !b.failed()) b.tick();
  const unsigned after = b.send({{add(28, 25, 27)}, {addi(29, 0, 1)}, {mv(30, 1)}});
  wait_dispatch(b, after);
  b.run(2);
  const DispatchRecord* again = b.dispatched(after);
  if (again) {
    b.check(again->out.slot[0].rs1.preg == 0 && again->out.slot[0].rs2.preg == 0,
            "x25 and x27 do not read their mappings from before the flush");
  }
  expect_slot_order(b, after + 1, "mismatch flush in the decline cycle");
}

// FULL BUFFER
// x8 keeps a mapping written by an accepted share after its entry has been
// trimmed away. The buffer is then filled with 32
// shared registers in flight, three pairs to a group.
struct FullBuffer {
  unsigned x8_register = 0;  // shared once, its entry trimmed away
  unsigned first_fill = 0;  // first group of the fill
};

FullBuffer fill_buffer(Bench& b) {
  FullBuffer full;
  const auto shared = send_all(b, {{{addi(5, 0, 1)}, {mv(8, 5)}, {addi(5, 0, 2)}}});
  full.x8_register = shared[0].out.slot[0].rd.preg;
  b.check(shared[0].out.slot[1].move_elim, "the move that shares x5's register with x8 was not eliminated");
  commit_everything(b);
  b.run(4);
  std::ostringstream trimmed;
  trimmed << "share_used " << b.last().status.share_used << " after the sharer and an overwrite committed, expected 0";
  b.check(b.last().status.share_used == 0, trimmed.str());

  std::vector<Group> groups;
  for (unsigned pair = 0; pair < b.cfg().share_entries; pair++) {
    if (pair % 3 == 0) groups.emplace_back();
    groups.back().push_back({addi(20, 20, 1)});
    groups.back().push_back({mv(21, 20)});
  }
  std::vector<unsigned> ids;
  for (const Group& group : groups) ids.push_back(b.send(group));
  full.first_fill = ids[0];
  wait_dispatch(b, ids.back());
  b.run(4);
  std::ostringstream used;
  used << "share_used " << b.last().status.share_used << " after the fill, expected " << b.cfg().share_entries;
  b.check(b.last().status.share_used == b.cfg().share_entries, used.str());
  return full;
}

// A commit accepted with the group frees two entries at the end of the
// cycle the group completes, too late for it: its move of x8, whose
// register lost its entry to a trim, is declined for a full buffer. The next group's
// move takes a freed entry.
void decline_commit_frees_entry(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const FullBuffer full = fill_buffer(b);
  if (b.failed()) return;
  const unsigned id = b.send({{mv(9, 8)}, {add(10, 9, 9)}});
  const unsigned next = b.send({{mv(19, 8)}, {add(18, 19, 19)}});
  const uint64_t start = b.now();
  b.commit(6);
  wait_dispatch(b, next);
  b.run(2);
  if (b.failed()) return;
  b.check(b.decode_fire_cycle(id) == start && b.commit_log().back().first == start,
          "the group and the commit were not accepted in the same cycle");
  b.check(b.commit_log().back().second == b.dispatched(full.first_fill)->out.row,
          "the commit is not that of the first fill row");
  expect_prompt(b, id, "decline beside a commit that frees entries");
  expect_prompt(b, next, "move after the freeing commit");
  expect_declines(b, id, 0, 1, "decline beside a commit that frees entries");
  expect_move(b, id, 0, false, "decline beside a commit that frees entries");
  expect_reads(b, id, 0, full.x8_register, "decline beside a commit that frees entries");
  expect_reads(b, id, 1, rd_of(b, id, 0), "decline beside a commit that frees entries");
  expect_move(b, next, 0, true, "move after the freeing commit");
  expect_reads(b, next, 0, full.x8_register, "move after the freeing commit");
}

// SHARED LOAD
// Four moves in the store group and four in the load group share x7's
// register, and the load's bypass takes the same register, so its root
// joins that of the moves. The fourth move of the load group and the
// bypass after it are declined together, in the cycle the group completes.
void decline_move_and_bypass(Bench& b) {
  b.check(b.cfg().movelim && b.cfg().membyp, "this test needs the default build");
  if (b.failed()) return;
  constexpr unsigned kBase = 10;
  constexpr uint64_t kBuffer = 0x2000;
  auto at = [](uint32_t pc, Group group) {
    for (unsigned i = 0; i < group.size(); i++) group[i].pc = pc + 4 * i;
    return group;
  };
  const Group store = at(0xe00, {{addi(7, 7, 1)}, {sd(7, kBase, 0), false, -1, kBuffer}, {mv(11, 7)}, {mv(12, 7)},
                                 {mv(13, 7)}, {mv(14, 7)}});
  const Group load = at(0xe20, {{mv(15, 7)}, {mv(16, 7)}, {mv(17, 7)}, {mv(18, 7)},
                                {ld(6, kBase, 0), false, -1, kBuffer}, {add(19, 6, 6)}});
  b.run(130);  // the predictor's reset sweep
  b.fixed_history = 0;
  b.auto_commit = true;
  b.auto_resolve = true;
  b.commit_delay = 6;
  unsigned both = 0;
  unsigned late = 0;
  for (unsigned k = 0; k < 40 && !b.failed(); k++) {
    b.send(store);
    const unsigned id = b.send(load);
    wait_dispatch(b, id);
    b.run(1);
    const uint64_t done = completed(b, id);
    const bool bypass_declined =
        b.count_events([&](const Cycle& c) { return c.cycle == done && c.events.byp_declined; }) > 0;
    const unsigned declines = events_at(b, done, &Events::decline_saturated);
    const DispatchRecord* d = b.dispatched(id);
    if (bypass_declined && declines >= 2 && d && !d->out.slot[3].move_elim && !d->out.slot[4].byp_load) {
      both++;
      late += done != r2_entry(b, id);
    }
  }
  b.run(20);
  std::ostringstream text;
  text << both << " load groups had a declined move and a declined bypass, expected at least 1; " << late
       << " of them completed after the cycle they entered R2";
  b.check(both > 0 && late == 0, text.str());
}

}  // namespace

void add_decline_tests(std::vector<TestCase>& tests) {
  tests.push_back({"decline_each_slot", decline_each_slot, true});
  tests.push_back({"decline_suffix", decline_suffix, true});
  tests.push_back({"decline_two_registers", decline_two_registers, true});
  tests.push_back({"decline_read_by_next_group", decline_read_by_next_group, true});
  tests.push_back({"decline_short_list", decline_short_list, true});
  tests.push_back({"decline_snapshot_branch_older", decline_snapshot_branch_older, true});
  tests.push_back({"decline_snapshot_branch_younger", decline_snapshot_branch_younger, true});
  tests.push_back({"decline_resolve_correct", decline_resolve_correct, true});
  tests.push_back({"decline_resolve_mispredict", decline_resolve_mispredict, true});
  tests.push_back({"decline_mismatch_flush", decline_mismatch_flush, true});
  tests.push_back({"decline_commit_frees_entry", decline_commit_frees_entry, true});
  tests.push_back({"decline_move_and_bypass", decline_move_and_bypass, true});
}

}  // namespace rmr
