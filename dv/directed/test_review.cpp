#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

unsigned next_row(const Bench& b, unsigned row) { return (row + 1) % b.cfg().rob_rows; }

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
}

void expect_free_after(Bench& b, unsigned rows, const std::string& what) {
  b.run(3);
  std::ostringstream text;
  text << what << ": expected rows_used " << rows << ", seen " << b.last().status.rows_used;
  b.check(b.last().status.rows_used == rows, text.str());
}

// TESTS

void dr1_mismatch_cut_row(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {{{add(1, 2, 3)}, {add(2, 3, 4)}, {ld(5, 6, 0)}, {add(3, 4, 5)}, {add(4, 5, 6)},
                               {add(6, 7, 8)}},
                              alu_group(cfg, 1), alu_group(cfg, 2)});
  if (b.failed()) return;

  // Slots 0 and 1 retire, then the load in slot 2 mismatches
  b.commit(2);
  b.tick();
  b.run(3);
  stand_in_mismatch(b, d[0].out.row, 2);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 3, "mismatch at slot 2 of a row with two slots retired");
  expect_free_after(b, 0, "the cut row is not freed");

  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 3)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "rename does not continue from the row after the cut one");
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[2].rd.preg, "the list head is not after the kept µops");
  b.auto_commit = true;
  b.wait_until([&] { return b.rob().empty(); }, 200, "commit from the row after the cut one");
  expect_free_after(b, 0, "commit does not go on from the next row");
}

void dr1_branch_commits_in_walk(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, false), alu_group(cfg, 1), alu_group(cfg, 2)});
  if (b.failed()) return;

  // The branch in slot 1 mispredicts and commits during its own walk
  const uint64_t t = b.now();
  b.resolve(0, d[0].out.row, 1, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == t + 1) b.commit(2);
  });
  expect_ready_at(b, timing, 3, "branch in slot 1 committing during its walk");
  expect_free_after(b, 0, "the branch row is not freed after its last kept µop commits");

  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 3)));
  b.check(dc.out.row == next_row(b, d[0].out.row), "rename does not continue from the row after the branch");
  b.auto_commit = true;
  b.wait_until([&] { return b.rob().empty(); }, 200, "commit from the row after the branch");
  expect_free_after(b, 0, "commit does not go on from the next row");
}

void dr5_exception_in_walk(Bench& b) {
  const Config& cfg = b.cfg();
  const DispatchRecord older = wait_dispatch(b, b.send({{add(5, 1, 2)}, {add(6, 1, 2)}}));
  commit_everything(b);
  if (b.failed()) return;

  const auto d = send_all(b, {{{add(5, 6, 7)}, {add(7, 5, 5)}, {add(8, 7, 6)}, {ld(9, 5, 0)}, {add(10, 9, 9)},
                               {add(11, 5, 10)}},
                              with_branch(alu_group(cfg, 1), 0, false), alu_group(cfg, 2), alu_group(cfg, 3),
                              alu_group(cfg, 4)});
  if (b.failed()) return;

  // Walk from the branch, then an exception on the first row takes over
  const uint64_t t = b.now();
  const uint64_t take_over = t + 2;
  b.resolve(0, d[1].out.row, 0, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == take_over) b.exception();
  });
  std::ostringstream text;
  text << "exception in cycle " << take_over << " during a walk: decode_ready expected high by " << take_over + 4
       << ", seen " << timing.ready_high;
  b.check(timing.ready_high <= take_over + 4, text.str());
  b.check(walks_between(b, take_over, timing.ready_high) == 0, "the walk went on after the exception took over");

  const DispatchRecord dc = wait_dispatch(b, b.send({{add(20, 5, 6)}, {add(21, 7, 0)}}));
  b.check(dc.out.row == d[0].out.row, "the excepting row is not given to the next group");
  b.check(dc.out.slot[0].rs1.preg == older.out.slot[0].rd.preg, "x5 does not read the architectural map");
  b.check(dc.out.slot[0].rs2.preg == older.out.slot[1].rd.preg, "x6 does not read the architectural map");
  b.check(dc.out.slot[1].rs1.preg == 0, "x7 was never committed and must read p0");
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[0].rd.preg, "the list head is not the committed head");
}

void review_mismatch_all_rows(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  for (unsigned i = 0; i < cfg.rob_rows; i++) {
    b.send({{add(1 + i % 8, 9, 10)}, {add(11, 1, 2)}, {add(12, 2, 3)}, {fadd_d(1, 2, 3)}, {fmul_d(4, 1, 1)},
            {sd(11, 12, 0)}});
  }
  b.wait_until([&] { return b.rob().size() == cfg.rob_rows; }, 400, "every row in flight");
  b.run(2);
  if (b.failed()) return;
  b.check(b.last().status.rows_used == cfg.rob_rows, "rows_used is not every row");
  const unsigned oldest = b.rob().front().row;

  stand_in_mismatch(b, oldest, 0);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, cfg.rob_rows, "mismatch at slot 0 of the oldest row with every row in flight");
  b.run(2);
  std::ostringstream text;
  text << "after undoing every row: expected int_free " << cfg.int_phys - 1 << " fp_free " << cfg.fp_phys - cfg.fp_arch
       << " rows_used 0, seen " << b.last().status.int_free << " " << b.last().status.fp_free << " "
       << b.last().status.rows_used;
  b.check(b.last().status.int_free == cfg.int_phys - 1 && b.last().status.fp_free == cfg.fp_phys - cfg.fp_arch &&
              b.last().status.rows_used == 0,
          text.str());

  const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 5)));
  b.check(dc.out.row == oldest, "rename does not continue from the squashed oldest row");
  b.check(dc.out.slot[0].rd.preg == 1, "the integer list does not start again from p1");
}

void review_mismatch_after_branch(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, true), alu_group(cfg, 1), alu_group(cfg, 2)});
  if (b.failed()) return;
  b.check(d[0].out.slot[1].snap_valid, "the branch took no snapshot");

  // Mismatch on the µop after the branch, which mispredicts during that recovery
  const uint64_t t = b.now();
  stand_in_mismatch(b, d[0].out.row, 2);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == t + 1) b.resolve(0, d[0].out.row, 1, true);
  });
  expect_ready_at(b, timing, 0, "mismatch after a checkpointed branch that mispredicts during it");

  // Every snapshot, the branch's included, must be free for the next branches
  std::vector<Group> groups;
  for (unsigned i = 0; i < cfg.snapshots; i++) groups.push_back(with_branch(alu_group(cfg, 3 + i), 0, true));
  const auto next = send_all(b, groups);
  for (unsigned i = 0; i < next.size(); i++) {
    std::ostringstream text;
    text << "branch " << i << " after the recovery: expected snapshot " << i << ", seen valid "
         << next[i].out.slot[0].snap_valid << " id " << next[i].out.slot[0].snap_id;
    b.check(next[i].out.slot[0].snap_valid && next[i].out.slot[0].snap_id == i, text.str());
  }
}

void review_retarget_cross_row(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  for (unsigned delay = 4; delay >= 3 && !b.failed(); delay--) {
    const auto d = send_all(b, {with_branch(alu_group(cfg, 0), 1, false), alu_group(cfg, 1),
                                with_branch(alu_group(cfg, 2), 3, false), alu_group(cfg, 3), alu_group(cfg, 4)});
    if (b.failed()) return;

    // The older branch arrives while the walk is at or past the first branch's row
    const uint64_t t = b.now();
    b.resolve(0, d[2].out.row, 3, true);
    const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
      if (cycle == t + delay) b.resolve(1, d[0].out.row, 1, true);
    });
    if (b.failed()) return;
    const uint64_t retarget = t + delay;
    std::ostringstream text;
    text << "retarget in cycle " << retarget << ": expected three rows walked after it and decode_ready at "
         << retarget + 5 << ", seen " << walks_between(b, retarget, timing.ready_high) << " and "
         << timing.ready_high;
    b.check(walks_between(b, retarget, timing.ready_high) == 3 && timing.ready_high == retarget + 5, text.str());
    const DispatchRecord dc = wait_dispatch(b, b.send(alu_group(cfg, 5)));
    b.check(dc.out.row == next_row(b, d[0].out.row), "the correct path does not take the row after the older branch");
    b.check(dc.out.slot[0].rd.preg == d[0].out.slot[2].rd.preg, "a register squashed by the older branch is lost");
    commit_everything(b);
  }
}

void review_restore_then_walk(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();

  // The uncheckpointed branch sits before the snapshot in the same row
  auto d = send_all(b, {alu_group(cfg, 0),
                        {{add(5, 6, 7)}, {bne(5, 6, 64)}, {add(6, 5, 5)}, {bne(6, 5, 64), true}, {add(5, 6, 6)},
                         {add(7, 5, 6)}},
                        alu_group(cfg, 1), alu_group(cfg, 2)});
  if (b.failed()) return;
  b.check(d[1].out.slot[3].snap_valid, "the younger branch took no snapshot");
  b.resolve(0, d[1].out.row, 1, true);
  RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 1, "restore of a younger snapshot, then a walk through its own row");
  DispatchRecord dc = wait_dispatch(b, b.send({{add(8, 5, 6)}}));
  b.check(dc.out.slot[0].rd.preg == d[1].out.slot[2].rd.preg, "the list head is not after the branch");
  b.check(dc.out.slot[0].rs1.preg == d[1].out.slot[0].rd.preg, "x5 does not read the kept write");
  b.check(dc.out.slot[0].rs2.preg == d[0].out.slot[5].rd.preg, "x6 does not read the mapping before the branch");
  commit_everything(b);

  // The uncheckpointed branch is a row older than the snapshot
  d = send_all(b, {with_branch(alu_group(cfg, 3), 4, false), with_branch(alu_group(cfg, 4), 2, true),
                   alu_group(cfg, 5), alu_group(cfg, 6)});
  if (b.failed()) return;
  b.resolve(0, d[0].out.row, 4, true);
  timing = observe_recovery(b);
  expect_ready_at(b, timing, 2, "restore of a younger snapshot, then a walk through two rows");
  dc = wait_dispatch(b, b.send(alu_group(cfg, 7)));
  b.check(dc.out.slot[0].rd.preg == d[0].out.slot[5].rd.preg, "the list head is not after the branch");
}

}  // namespace

void add_review_tests(std::vector<TestCase>& tests) {
  tests.push_back({"dr1_mismatch_cut_row", dr1_mismatch_cut_row, true});
  tests.push_back({"dr1_branch_commits_in_walk", dr1_branch_commits_in_walk, true});
  tests.push_back({"dr5_exception_in_walk", dr5_exception_in_walk, true});
  tests.push_back({"review_mismatch_all_rows", review_mismatch_all_rows, true});
  tests.push_back({"review_mismatch_after_branch", review_mismatch_after_branch, true});
  tests.push_back({"review_retarget_cross_row", review_retarget_cross_row, true});
  tests.push_back({"review_restore_then_walk", review_restore_then_walk, true});
}

}  // namespace rmr
