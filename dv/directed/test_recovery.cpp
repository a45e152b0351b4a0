#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

unsigned next_row(const Bench& b, unsigned row, unsigned step = 1) { return (row + step) % b.cfg().rob_rows; }

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
}

// TESTS

void recovery_checkpointed(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {alu_group(cfg, 0), with_branch(alu_group(cfg, 1), 2, true), alu_group(cfg, 2),
                              alu_group(cfg, 3)});
  if (b.failed()) return;
  const DispatchSlot& branch = d[1].out.slot[2];
  b.check(branch.snap_valid, "a low-confidence branch took no snapshot");

  const uint64_t t = b.now();
  const unsigned walks = b.walk_cycles();
  b.resolve(0, d[1].out.row, 2, true);
  b.tick();
  const unsigned correct = b.send(alu_group(cfg, 7));
  const DispatchRecord dc = wait_dispatch(b, correct);
  if (b.failed()) return;

  std::ostringstream text;
  text << "checkpointed mispredict in cycle " << t << ": correct path expected at decode in cycle " << t + 2
       << ", seen " << b.decode_fire_cycle(correct);
  b.check(b.decode_fire_cycle(correct) == t + 2, text.str());
  b.check(b.walk_cycles() == walks, "a checkpointed mispredict walked a row");
  b.check(dc.out.row == next_row(b, d[1].out.row), "the correct path does not take the row after the branch");
  b.check(dc.out.slot[0].rd.preg == d[1].out.slot[3].rd.preg,
          "the correct path does not reuse the first register of the squashed µops");
}

void recovery_walked(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 2, false), alu_group(cfg, 1), alu_group(cfg, 2),
                              alu_group(cfg, 3), alu_group(cfg, 4), alu_group(cfg, 5)});
  if (b.failed()) return;
  b.check(!d[0].out.slot[2].snap_valid, "a branch without low_conf took a snapshot");

  b.resolve(0, d[0].out.row, 2, true);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 6, "mispredict walking six rows");

  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 9)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the branch");
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[3].rd.preg,
          "the correct path does not reuse the first register of the squashed µops");
}

void recovery_last_slot(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();

  // Branch in the last slot of a full row
  auto d = send_all(b, {with_branch(alu_group(cfg, 0), 5, false), alu_group(cfg, 1), alu_group(cfg, 2),
                        alu_group(cfg, 3)});
  if (b.failed()) return;
  b.resolve(0, d[0].out.row, 5, true);
  RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 3, "branch in slot 5 with three younger rows");
  DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 4)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the branch");
  b.check(dc.out.slot[0].rd.preg == d[1].out.slot[0].rd.preg,
          "the correct path does not reuse the first register of the squashed rows");
  commit_everything(b);

  // Branch in the last slot of a short row
  d = send_all(b, {with_branch(alu_group(cfg, 5, 3), 2, false), alu_group(cfg, 6), alu_group(cfg, 7)});
  if (b.failed()) return;
  b.resolve(1, d[0].out.row, 2, true);
  timing = observe_recovery(b);
  expect_ready_at(b, timing, 2, "branch in the last slot of a three-µop row with two younger rows");
  dc = wait_dispatch(b, b.send(alu_group(cfg, 8)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the short row");
}

struct R2Recovery {
  uint64_t accepted = 0;
  DispatchRecord branch;
  unsigned younger_rows = 0;  // dispatched after the branch, up to the cycle of acceptance
  unsigned r2_group = 0;
  RecoveryTiming timing;
};

// Mispredicts a branch while decode still streams groups, so that the next
// group completes renaming in the cycle the recovery is accepted.
R2Recovery mispredict_with_r2_group(Bench& b, const std::vector<Group>& groups, unsigned branch_index,
                                    unsigned branch_slot) {
  R2Recovery out;
  std::vector<unsigned> ids;
  for (const Group& g : groups) ids.push_back(b.send(g));
  out.branch = wait_dispatch(b, ids[branch_index]);
  b.run(2);
  if (b.failed()) return out;

  out.accepted = b.now();
  b.resolve(0, out.branch.out.row, branch_slot, true);
  out.timing = observe_recovery(b);
  if (b.failed()) return out;

  // Younger rows dispatched by then, and the oldest group left at decode
  unsigned index = branch_index + 1;
  for (; index < ids.size(); index++) {
    const DispatchRecord* record = b.dispatched(ids[index]);
    if (!record || record->cycle > out.accepted) break;
    out.younger_rows++;
  }
  b.check(index < ids.size(), "every group was dispatched before the mispredict");
  if (b.failed()) return out;
  out.r2_group = ids[index];

  const uint64_t t = out.accepted;
  const unsigned size = static_cast<unsigned>(groups[index].size());
  const unsigned renamed_at_t = b.count_events([&](const Cycle& c) { return c.cycle == t && c.events.renamed > 0; });
  const unsigned size_at_t = b.count_events([&](const Cycle& c) { return c.cycle == t && c.events.renamed == size; });
  std::ostringstream text;
  text << "no group completed renaming in cycle " << t << " of the mispredict, so the stimulus missed the case";
  b.check(renamed_at_t == 1, text.str());
  b.check(size_at_t == 1, "the group renamed in the cycle of the mispredict is not the oldest one left at decode");
  b.check(b.decode_fire_cycle(out.r2_group) < t, "the group renamed with the mispredict was not yet decoded");
  return out;
}

void recovery_undoes_r2_group(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();

  // Walked: the row of the group in R2 costs one walk cycle
  std::vector<Group> groups;
  for (unsigned i = 0; i < 12; i++) {
    groups.push_back(i == 2 ? with_branch(alu_group(cfg, i), 2, false) : alu_group(cfg, i, 2 + i % 5));
  }
  R2Recovery r = mispredict_with_r2_group(b, groups, 2, 2);
  if (b.failed()) return;
  const unsigned rows = 1 + r.younger_rows + 1;
  std::ostringstream text;
  text << "walked mispredict in cycle " << r.accepted << " with " << r.younger_rows << " younger rows dispatched and "
       << "one renamed in R2: expected " << rows << " walk cycles and decode_ready at " << r.accepted + 2 + rows
       << ", seen " << r.timing.walk_cycles << " and " << r.timing.ready_high;
  b.check(r.timing.walk_cycles == rows && r.timing.ready_high == r.accepted + 2 + rows, text.str());

  DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 20)));
  b.check(dc.out.row == next_row(b, r.branch.out.row), "the correct path does not take the row after the branch");
  b.check(dc.out.slot[0].rd.preg == r.branch.out.slot[3].rd.preg,
          "the correct path does not reuse the first register of the squashed µops");
  b.check(b.dispatched(r.r2_group) == nullptr, "the group renamed with the mispredict was dispatched");
  commit_everything(b);
  if (b.failed()) return;

  // Checkpointed: the branch snapshot covers the R2 row, whose own snapshot is freed
  groups = {alu_group(cfg, 30), with_branch(alu_group(cfg, 31), 2, true)};
  for (unsigned i = 0; i < 8; i++) groups.push_back(with_branch(alu_group(cfg, 32 + i, 2 + i % 5), 1, true));
  r = mispredict_with_r2_group(b, groups, 1, 2);
  if (b.failed()) return;
  b.check(r.branch.out.slot[2].snap_valid && r.branch.out.slot[2].snap_id == 0,
          "the mispredicted branch did not take snapshot 0");
  const uint64_t t = r.accepted;
  b.check(b.count_events([&](const Cycle& c) { return c.cycle == t && c.events.snap_taken; }) == 1,
          "the group renamed with the mispredict raised no snap_taken");
  expect_ready_at(b, r.timing, 0, "checkpointed mispredict with a group in R2");

  const unsigned count = cfg.snapshots;
  std::vector<unsigned> ids;
  for (unsigned i = 0; i < count; i++) ids.push_back(b.send(with_branch(alu_group(cfg, 40 + i), 0, true)));
  for (unsigned i = 0; i < count && !b.failed(); i++) {
    const DispatchRecord d = wait_dispatch(b, ids[i]);
    if (b.failed()) return;
    if (i == 0) {
      b.check(d.out.row == next_row(b, r.branch.out.row), "the correct path does not take the row after the branch");
    }
    std::ostringstream snap;
    snap << "correct-path group " << i << ": expected snapshot " << i << ", seen valid " << d.out.slot[0].snap_valid
         << " id " << d.out.slot[0].snap_id;
    b.check(d.out.slot[0].snap_valid && d.out.slot[0].snap_id == i, snap.str());
  }
  b.check(b.dispatched(r.r2_group) == nullptr, "the group renamed with the mispredict was dispatched");
}

void snapshots_exhausted(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const unsigned count = cfg.snapshots;
  std::vector<Group> groups;
  for (unsigned i = 0; i < count; i++) groups.push_back(with_branch(alu_group(cfg, i), 0, true));
  groups.push_back(with_branch(alu_group(cfg, count), 1, true));
  const auto d = send_all(b, groups);
  b.run(2);
  if (b.failed()) return;

  for (unsigned i = 0; i < count; i++) {
    std::ostringstream text;
    text << "group " << i << ": expected snapshot " << i << ", seen valid " << d[i].out.slot[0].snap_valid << " id "
         << d[i].out.slot[0].snap_id;
    b.check(d[i].out.slot[0].snap_valid && d[i].out.slot[0].snap_id == i, text.str());
  }
  const DispatchRecord& last = d[count];
  b.check(!last.out.slot[1].snap_valid, "a branch took a snapshot with every snapshot in use");
  const unsigned unavailable = b.count_events([](const Cycle& c) { return c.events.snap_unavailable; });
  const unsigned taken = b.count_events([](const Cycle& c) { return c.events.snap_taken; });
  b.check(unavailable == 1 && taken == count, "snap_taken or snap_unavailable events do not match the groups");

  // A correct resolve frees its snapshot for the next branch
  b.resolve(0, d[4].out.row, 0, false);
  b.tick();
  const DispatchRecord again = wait_dispatch(b, b.send(with_branch(alu_group(cfg, 20), 0, true)));
  b.check(again.out.slot[0].snap_valid && again.out.slot[0].snap_id == 4, "a freed snapshot is not taken again");
  send_all(b, {alu_group(cfg, 21), alu_group(cfg, 22)});
  if (b.failed()) return;

  // The branch without a snapshot restores the younger one and walks both rows
  b.resolve(0, last.out.row, 1, true);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 2, "branch without a snapshot, restored from a younger snapshot");
  const DispatchRecord after = wait_dispatch(b, b.send(with_branch(alu_group(cfg, 23), 0, true)));
  b.check(after.out.slot[0].snap_valid && after.out.slot[0].snap_id == 4,
          "the snapshot of a squashed branch is not free after the recovery");
}

void resolve_squashed_ignored(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, false), alu_group(cfg, 1),
                              with_branch(alu_group(cfg, 2), 3, false), with_branch(alu_group(cfg, 3), 0, false),
                              alu_group(cfg, 4)});
  if (b.failed()) return;

  const uint64_t t = b.now();
  b.resolve(0, d[0].out.row, 1, true);
  b.resolve(1, d[2].out.row, 3, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == t + 2) b.resolve(0, d[3].out.row, 0, true);
  });
  expect_ready_at(b, timing, 5, "older mispredict with squashed branches resolved beside and during it");
  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 5)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the oldest branch");
}

void retarget_no_snapshot(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, false), alu_group(cfg, 1), alu_group(cfg, 2),
                              with_branch(alu_group(cfg, 3), 2, false), alu_group(cfg, 4), alu_group(cfg, 5),
                              alu_group(cfg, 6)});
  if (b.failed()) return;

  const uint64_t t = b.now();
  const uint64_t retarget = t + 2;
  b.resolve(0, d[3].out.row, 2, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == retarget) b.resolve(1, d[0].out.row, 1, true);
  });
  const unsigned before = walks_between(b, t, retarget);
  std::ostringstream text;
  text << "retarget in cycle " << retarget << " after " << before << " walk cycles: expected seven rows walked once "
       << "and decode_ready at " << retarget + 2 + (7 - before) << ", seen " << timing.walk_cycles
       << " walk cycles and "
       << timing.ready_high;
  b.check(timing.walk_cycles == 7 && timing.ready_high == retarget + 2 + (7 - before), text.str());
  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 7)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the older branch");
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[2].rd.preg,
          "the correct path does not reuse the first register squashed by the older branch");
}

void retarget_snapshot(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, false), alu_group(cfg, 1),
                              with_branch(alu_group(cfg, 2), 4, true), alu_group(cfg, 3),
                              with_branch(alu_group(cfg, 4), 2, false), alu_group(cfg, 5), alu_group(cfg, 6),
                              alu_group(cfg, 7)});
  if (b.failed()) return;
  b.check(d[2].out.slot[4].snap_valid, "the middle branch took no snapshot");

  const uint64_t t = b.now();
  const uint64_t retarget = t + 2;
  b.resolve(0, d[4].out.row, 2, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == retarget) b.resolve(0, d[0].out.row, 1, true);
  });
  const unsigned after = walks_between(b, retarget, timing.ready_high);
  std::ostringstream text;
  text << "retarget in cycle " << retarget << " restoring the middle snapshot: expected three rows walked after it "
       << "and decode_ready at " << retarget + 5 << ", seen " << after << " and " << timing.ready_high;
  b.check(after == 3 && timing.ready_high == retarget + 5, text.str());
  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 8)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the older branch");
}

void recovery_oldest_wins(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  auto d = send_all(b, {alu_group(cfg, 0), with_branch(alu_group(cfg, 1), 2, true), alu_group(cfg, 2),
                        with_branch(alu_group(cfg, 3), 0, false), alu_group(cfg, 4)});
  if (b.failed()) return;
  b.check(d[1].out.slot[2].snap_valid && d[1].out.slot[2].snap_id == 0, "the only branch snapshot is not id 0");

  // Two mispredicts and a flush, the lane 1 branch oldest
  b.resolve(0, d[3].out.row, 0, true);
  b.resolve(1, d[1].out.row, 2, true);
  stand_in_mismatch(b, d[2].out.row, 0);
  RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 0, "oldest of two mispredicts and a flush, checkpointed");
  DispatchRecord dc = wait_dispatch(b, b.send(with_branch(alu_group(cfg, 5), 3, true)));
  b.check(dc.out.row == next_row(b, d[1].out.row), "the oldest point did not win");
  b.check(dc.out.slot[0].rd.preg == d[1].out.slot[3].rd.preg, "the oldest point did not win the list head");
  b.check(dc.out.slot[3].snap_valid && dc.out.slot[3].snap_id == 0, "the winning branch kept its snapshot");
  commit_everything(b);

  // A flush and a mispredict at the same point
  d = send_all(b, {with_branch(alu_group(cfg, 10), 1, true), alu_group(cfg, 11)});
  if (b.failed()) return;
  b.check(d[0].out.slot[1].snap_valid && d[0].out.slot[1].snap_id == 0, "the branch snapshot is not id 0");
  stand_in_mismatch(b, d[0].out.row, 2);
  b.resolve(0, d[0].out.row, 1, true);
  timing = observe_recovery(b);
  expect_ready_at(b, timing, 0, "flush and mispredict at one point");
  dc = wait_dispatch(b, b.send(with_branch(alu_group(cfg, 12), 3, true)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "the tied point did not keep the branch row");
  b.check(dc.out.slot[3].snap_valid && dc.out.slot[3].snap_id == 0,
          "the snapshot of a branch resolved at a tied point is not free after the recovery");
}

void exception_restore(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  auto d = send_all(b, {{{add(5, 1, 2)}, {add(6, 1, 2)}, {add(7, 1, 2)}, {add(8, 1, 2)}, {add(9, 1, 2)},
                         {add(10, 1, 2)}},
                        {{add(5, 6, 7)}, {add(11, 1, 2)}, {add(12, 1, 2)}, {add(6, 5, 5)}, {add(13, 1, 2)},
                         {add(14, 1, 2)}},
                        alu_group(cfg, 3)});
  if (b.failed()) return;

  // Exception on slot 3 in the cycle that commits slots 0 to 2
  b.commit(6);
  b.tick();
  b.commit(3);
  b.exception();
  RecoveryTiming timing = observe_recovery(b);
  std::ostringstream text;
  text << "exception in cycle " << timing.accepted << ": decode_ready expected high by " << timing.accepted + 4
       << ", seen " << timing.ready_high;
  b.check(timing.ready_high >= timing.accepted + 2 && timing.ready_high <= timing.accepted + 4, text.str());
  b.check(timing.walk_cycles == 0, "an exception walked rows in a build without sharing");
  DispatchRecord dc = wait_dispatch(b, b.send({{add(20, 5, 6)}}));
  b.check(dc.out.row == next_row(b, d[1].out.row), "the next group does not take the row after the excepting one");
  b.check(dc.out.slot[0].rs1.preg == d[1].out.slot[0].rd.preg, "x5 does not read the committed mapping");
  b.check(dc.out.slot[0].rs2.preg == d[0].out.slot[1].rd.preg, "x6 does not read the architectural mapping");
  b.check(dc.out.slot[0].rd.preg == d[1].out.slot[3].rd.preg, "the list head is not the committed head");
  commit_everything(b);

  // Exception on slot 0, nothing committed in its row
  d = send_all(b, {alu_group(cfg, 4), alu_group(cfg, 5)});
  if (b.failed()) return;
  b.exception();
  timing = observe_recovery(b);
  b.check(timing.ready_high >= timing.accepted + 2 && timing.ready_high <= timing.accepted + 4,
          "decode_ready not high within four cycles of an exception");
  dc = wait_dispatch(b, b.send(alu_group(cfg, 6)));
  b.check(dc.out.row == d[0].out.row, "an exception on slot 0 does not give its row to the next group");
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[0].rd.preg, "the list head is not the committed head");
}

}  // namespace

void add_recovery_tests(std::vector<TestCase>& tests) {
  tests.push_back({"recovery_checkpointed", recovery_checkpointed, true});
  tests.push_back({"recovery_walked", recovery_walked, true});
  tests.push_back({"recovery_last_slot", recovery_last_slot, true});
  tests.push_back({"recovery_undoes_r2_group", recovery_undoes_r2_group, true});
  tests.push_back({"snapshots_exhausted", snapshots_exhausted, true});
  tests.push_back({"resolve_squashed_ignored", resolve_squashed_ignored, true});
  tests.push_back({"retarget_no_snapshot", retarget_no_snapshot, true});
  tests.push_back({"retarget_snapshot", retarget_snapshot, true});
  tests.push_back({"recovery_oldest_wins", recovery_oldest_wins, true});
  tests.push_back({"exception_restore", exception_restore, true});
}

}  // namespace rmr
