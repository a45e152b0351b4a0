#include <set>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

constexpr unsigned kFirstRow = 3;
constexpr unsigned kLastRow = 20;
constexpr unsigned kRowB = 5;  // low-confidence, holds a snapshot
constexpr unsigned kRowN = 9;
constexpr unsigned kSlotN = 2;
constexpr unsigned kRowM = 10;
constexpr unsigned kSlotM = 5;

// Cycles after the acceptance of M
constexpr uint64_t kResolveB = 2;
constexpr uint64_t kFirstCommit = 1;
constexpr uint64_t kSecondRequest = 7;
constexpr unsigned kRowsWalkedByM = kLastRow - kRowM;

bool is_branch(uint32_t word) { return (word & 0x7f) == 0x63; }
unsigned rd_field(uint32_t word) { return (word >> 7) & 0x1f; }

// Rows 0 to 20 renamed in order, so the index of a group is its row
struct Scene {
  std::vector<Group> groups;
  std::vector<DispatchRecord> records;
};

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
}

// Three rows commit first, so rows 3 to 20 are in flight with the commit
// position at (3, 0).
Scene build_scene(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  Scene scene;
  for (unsigned row = 0; row < kFirstRow; row++) scene.groups.push_back(alu_group(cfg, row));
  const auto older = send_all(b, scene.groups);
  commit_everything(b);
  if (b.failed()) return scene;
  scene.records = older;

  std::vector<Group> young;
  for (unsigned row = kFirstRow; row <= kLastRow; row++) {
    Group group = alu_group(cfg, 7 * row);
    if (row == kRowB) group = with_branch(group, 0, true);
    if (row == kRowN) group = with_branch(group, kSlotN, false);
    if (row == kRowM) group = with_branch(group, kSlotM, false);
    young.push_back(group);
    scene.groups.push_back(group);
  }
  const auto records = send_all(b, young);
  scene.records.insert(scene.records.end(), records.begin(), records.end());
  b.run(3);
  if (b.failed()) return scene;

  for (unsigned row = 0; row <= kLastRow; row++) {
    std::ostringstream text;
    text << "group " << row << " took row " << scene.records[row].out.row << ", so the scene is not rows 0 to 20";
    b.check(scene.records[row].out.row == row, text.str());
  }
  const DispatchSlot& branch_b = scene.records[kRowB].out.slot[0];
  b.check(branch_b.snap_valid && branch_b.snap_id == 0, "B did not take snapshot 0");
  b.check(!scene.records[kRowN].out.slot[kSlotN].snap_valid, "N took a snapshot");
  b.check(!scene.records[kRowM].out.slot[kSlotM].snap_valid, "M took a snapshot");
  b.check(b.rob().size() == kLastRow - kFirstRow + 1 && b.rob().front().row == kFirstRow,
          "rows 3 to 20 are not the rows in flight");
  return scene;
}

// M mispredicts in cycle t. B resolves correct and rows 3 to 8 commit during
// the walk that follows.
uint64_t mispredict_m(Bench& b) {
  const uint64_t t = b.now();
  b.resolve(0, kRowM, kSlotM, true);
  return t;
}

void during_walk(Bench& b, uint64_t t, uint64_t cycle) {
  if (cycle == t + kResolveB) b.resolve(1, kRowB, 0, false);
  if (cycle >= t + kFirstCommit && cycle < t + kFirstCommit + (kRowN - kFirstRow)) b.commit(b.cfg().width);
}

void expect_walk_events(Bench& b, uint64_t t) {
  const bool b_resolved_in_walk =
      b.count_events([&](const Cycle& c) { return c.cycle == t + kResolveB && c.status.recovering; }) == 1;
  b.check(b_resolved_in_walk, "B was not resolved while the recovery of M was in progress");
  b.check(b.rob().empty() || b.rob().front().row >= kRowN, "rows 3 to 8 did not commit during the walk");
}

// STATE AFTER THE RECOVERY

// Integer mappings left by every µop before (row, keep)
std::vector<unsigned> map_before(const Bench& b, const Scene& scene, unsigned row, unsigned keep) {
  std::vector<unsigned> map(b.cfg().int_arch, 0);
  for (unsigned r = 0; r <= row; r++) {
    const Group& group = scene.groups[r];
    for (unsigned i = 0; i < group.size() && (r < row || i < keep); i++) {
      if (is_branch(group[i].insn)) continue;
      map[rd_field(group[i].insn)] = scene.records[r].out.slot[i].rd.preg;
    }
  }
  return map;
}

// Registers allocated at or after (row, keep), in allocation order
std::vector<unsigned> squashed_allocations(const Scene& scene, unsigned row, unsigned keep) {
  std::vector<unsigned> order;
  for (unsigned r = row; r <= kLastRow; r++) {
    const Group& group = scene.groups[r];
    for (unsigned i = (r == row ? keep : 0); i < group.size(); i++) {
      if (!is_branch(group[i].insn)) order.push_back(scene.records[r].out.slot[i].rd.preg);
    }
  }
  return order;
}

// Checks the block against the state after a recovery to (row, keep), taken
// when every commit has drained and nothing has been renamed since.
void expect_state_after(Bench& b, const Scene& scene, unsigned row, unsigned keep, const std::string& what) {
  const Config& cfg = b.cfg();
  b.run(4);
  if (b.failed()) return;

  // Free counts, with rows 0 to 8 committed and the kept µops of the point row in flight
  const std::vector<unsigned> architectural = map_before(b, scene, kRowN, 0);
  std::set<unsigned> held(architectural.begin(), architectural.end());
  for (unsigned i = 0; i < keep; i++) {
    if (!is_branch(scene.groups[row][i].insn)) held.insert(scene.records[row].out.slot[i].rd.preg);
  }
  held.erase(0);
  const unsigned int_free = cfg.int_phys - 1 - static_cast<unsigned>(held.size());
  std::ostringstream counts;
  counts << what << ": expected int_free " << int_free << " fp_free " << cfg.fp_phys - cfg.fp_arch << ", seen "
         << b.last().status.int_free << " " << b.last().status.fp_free;
  b.check(b.last().status.int_free == int_free && b.last().status.fp_free == cfg.fp_phys - cfg.fp_arch,
          counts.str());

  // Every source reads the mapping left by the last kept µop
  const std::vector<unsigned> map = map_before(b, scene, row, keep);
  std::vector<unsigned> reads;
  for (unsigned r = 1; r < cfg.int_arch; r++) reads.push_back(r);
  reads.push_back(0);
  std::vector<Group> probes(1);
  for (unsigned j = 0; j + 1 < reads.size(); j += 2) {
    if (probes.back().size() == cfg.width) probes.emplace_back();
    probes.back().push_back({sd(reads[j + 1], reads[j], 0)});
  }
  const auto probed = send_all(b, probes);
  if (b.failed()) return;
  const unsigned next_row = keep > 0 ? row + 1 : row;
  b.check(probed[0].out.row == next_row, what + ": the next group does not take the row the point leaves");
  for (unsigned g = 0; g < probed.size(); g++) {
    for (unsigned i = 0; i < probes[g].size(); i++) {
      const unsigned base = reads[2 * (g * cfg.width + i)];
      const unsigned data = reads[2 * (g * cfg.width + i) + 1];
      const DispatchSlot& s = probed[g].out.slot[i];
      std::ostringstream text;
      text << what << ": x" << base << " and x" << data << " expected p" << map[base] << " and p" << map[data]
           << ", seen p" << s.rs1.preg << " and p" << s.rs2.preg;
      b.check(s.rs1.preg == map[base] && s.rs2.preg == map[data], text.str());
    }
  }

  // Squashed registers come back in their earlier order, and none of rows 5 to 8
  std::set<unsigned> committed_b_to_8;
  for (unsigned r = kRowB; r < kRowN; r++) {
    for (unsigned i = 0; i < scene.groups[r].size(); i++) {
      if (!is_branch(scene.groups[r][i].insn)) committed_b_to_8.insert(scene.records[r].out.slot[i].rd.preg);
    }
  }
  const std::vector<unsigned> squashed = squashed_allocations(scene, row, keep);
  std::vector<Group> fills;
  for (unsigned g = 0; g < 3; g++) fills.push_back(alu_group(cfg, 60 + g));
  const auto filled = send_all(b, fills);
  if (b.failed()) return;
  unsigned index = 0;
  for (const DispatchRecord& record : filled) {
    for (unsigned i = 0; i < cfg.width; i++) {
      const unsigned preg = record.out.slot[i].rd.preg;
      std::ostringstream text;
      text << what << ": allocation " << index << " after the recovery expected p" << squashed.at(index) << ", seen p"
           << preg;
      b.check(preg == squashed.at(index), text.str());
      b.check(committed_b_to_8.count(preg) == 0,
              what + ": p" + std::to_string(preg) + " of a committed row from 5 to 8 was handed out again");
      index++;
    }
  }

  // B's snapshot is free again, so the next low-confidence branch takes it
  const DispatchRecord branch = wait_dispatch(b, b.send(with_branch(alu_group(cfg, 70), 1, true)));
  std::ostringstream snap;
  snap << what << ": expected snapshot 0 for the next branch, seen valid " << branch.out.slot[1].snap_valid << " id "
       << branch.out.slot[1].snap_id;
  b.check(branch.out.slot[1].snap_valid && branch.out.slot[1].snap_id == 0, snap.str());
}

// TESTS

void pr1_retarget_in_walk(Bench& b) {
  const Scene scene = build_scene(b);
  if (b.failed()) return;

  // N mispredicts after rows 3 to 8 have committed, with M's walk still above row 10
  const uint64_t t = mispredict_m(b);
  const uint64_t retarget = t + kSecondRequest;
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    during_walk(b, t, cycle);
    if (cycle == retarget) b.resolve(0, kRowN, kSlotN, true);
  });
  if (b.failed()) return;
  expect_walk_events(b, t);

  const unsigned before = walks_between(b, t, retarget);
  std::ostringstream reached;
  reached << "the walk had undone " << before << " rows by cycle " << retarget << ", so the retarget missed the case";
  b.check(before >= 1 && before < kRowsWalkedByM, reached.str());
  const unsigned rows = kRowsWalkedByM + 2;
  std::ostringstream text;
  text << "retarget to (9, 3) in cycle " << retarget << " after " << before << " walk cycles: expected " << rows
       << " rows walked in all and decode_ready at " << retarget + 2 + (rows - before) << ", seen "
       << timing.walk_cycles << " and " << timing.ready_high;
  b.check(timing.walk_cycles == rows && timing.ready_high == retarget + 2 + (rows - before), text.str());

  expect_state_after(b, scene, kRowN, kSlotN + 1, "after N retargets the walk");
}

void pr1_mispredict_after_walk(Bench& b) {
  const Scene scene = build_scene(b);
  if (b.failed()) return;

  const uint64_t t = mispredict_m(b);
  const uint64_t end_of_m = t + 2 + kRowsWalkedByM;
  b.tick();
  while (b.now() < end_of_m && !b.failed()) {
    during_walk(b, t, b.now());
    b.tick();
  }
  if (b.failed()) return;
  expect_walk_events(b, t);
  const bool low_in_walk = !b.last().decode_ready;

  // N mispredicts in the first cycle after M's recovery, before any group
  b.resolve(0, kRowN, kSlotN, true);
  const RecoveryTiming timing = observe_recovery(b);
  if (b.failed()) return;

  // The events of M's last walk cycle are known only once the next cycle has run
  std::ostringstream walk;
  walk << "walk of M from row 20: expected " << kRowsWalkedByM << " walk cycles and decode_ready low until cycle "
       << end_of_m << ", seen " << walks_between(b, t, end_of_m) << " walk cycles and decode_ready " << !low_in_walk
       << " in cycle " << end_of_m - 1;
  b.check(walks_between(b, t, end_of_m) == kRowsWalkedByM && low_in_walk, walk.str());
  const bool ended = b.count_events([&](const Cycle& c) {
    return c.cycle == end_of_m && c.decode_ready && !c.status.recovering;
  }) == 1;
  b.check(ended, "M's recovery had not ended in the cycle N was resolved");
  expect_ready_at(b, timing, 2, "mispredict of N to (9, 3) after M's recovery");

  expect_state_after(b, scene, kRowN, kSlotN + 1, "after N mispredicts once M's recovery has ended");
}

void pr1_exception_in_walk(Bench& b) {
  const Scene scene = build_scene(b);
  if (b.failed()) return;

  // An exception at the commit position (9, 0) takes over M's walk
  const uint64_t t = mispredict_m(b);
  const uint64_t take_over = t + kSecondRequest;
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    during_walk(b, t, cycle);
    if (cycle == take_over) b.exception();
  });
  if (b.failed()) return;
  expect_walk_events(b, t);
  b.check(b.count_events([&](const Cycle& c) {
            return c.cycle == take_over && c.flush_fire && c.flush.row == kRowN && c.flush.slot == 0;
          }) == 1,
          "the exception was not taken at (9, 0)");

  const unsigned before = walks_between(b, t, take_over);
  std::ostringstream reached;
  reached << "the walk had undone " << before << " rows by cycle " << take_over
          << ", so the exception missed the case";
  b.check(before >= 1 && before < kRowsWalkedByM, reached.str());

  // The copy waits for the last commit to leave C2
  uint64_t copy = 0;
  for (uint64_t cycle = take_over + 1; cycle < timing.ready_high && copy == 0; cycle++) {
    if (b.count_events([&](const Cycle& c) { return c.cycle == cycle && !c.status.commit_busy; }) == 1) copy = cycle;
  }
  std::ostringstream text;
  text << "exception in cycle " << take_over << " during a walk: expected decode_ready at " << copy + 1
       << " after the architectural map is copied in the first cycle without a commit in C1 or C2, seen "
       << timing.ready_high;
  b.check(copy != 0 && timing.ready_high == copy + 1, text.str());
  b.check(walks_between(b, take_over, timing.ready_high) == 0, "the walk went on after the exception took over");

  expect_state_after(b, scene, kRowN, 0, "after the exception at (9, 0)");
}

}  // namespace

void add_review2_tests(std::vector<TestCase>& tests) {
  tests.push_back({"pr1_retarget_in_walk", pr1_retarget_in_walk, true});
  tests.push_back({"pr1_mispredict_after_walk", pr1_mispredict_after_walk, true});
  tests.push_back({"pr1_exception_in_walk", pr1_exception_in_walk, true});
}

}  // namespace rmr
