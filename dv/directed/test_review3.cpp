#include <algorithm>
#include <set>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;
using namespace steps;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kBaseReg = 10;  // x10 holds the buffer address
constexpr uint64_t kBuffer = 0x2000;
constexpr unsigned kTraining = 10;
constexpr unsigned kFirstSink = 20;  // x20 to x26 take the saturating shares
constexpr unsigned kSettle = 5;      // a commit's release is on the list three cycles after it

Slot access(uint32_t word, uint64_t offset) { return Slot{word, false, -1, kBuffer + offset}; }

// Commits, one request a cycle, every µop older than the given row.
void commit_rows_before(Bench& b, unsigned row) {
  while (!b.failed() && !b.rob().empty() && b.rob().front().row != row) {
    const RobRow& front = b.rob().front();
    b.commit(static_cast<unsigned>(front.uop.size()) - front.committed);
    b.tick();
  }
  b.run(kSettle);
}

// Commits the next µop and checks the integer list a few cycles later.
void commit_one_and_expect(Bench& b, unsigned expected_free, const std::string& what) {
  b.commit(1);
  b.tick();
  b.run(kSettle);
  std::ostringstream text;
  text << what << ": int_free " << b.last().status.int_free << ", expected " << expected_free;
  b.check(b.last().status.int_free == expected_free, text.str());
}

// An allocation and seven shares on distinct sinks leave referenced at its
// limit. No commit can overwrite one of these mappings, so no trim lowers it.
unsigned saturate(Bench& b, unsigned source, int value) {
  Group first = {op(addi(source, 0, value))};
  for (unsigned i = 0; i < 5; i++) first.push_back(op(mv(kFirstSink + i, source)));
  const auto records = send_all(b, {first, {op(mv(kFirstSink + 5, source))}, {op(mv(kFirstSink + 6, source))}});
  b.run(2);
  if (b.failed()) return 0;
  for (unsigned i = 1; i < 6; i++) b.check(records[0].out.slot[i].move_elim, "a saturating move was not eliminated");
  b.check(records[1].out.slot[0].move_elim && records[2].out.slot[0].move_elim, "a saturating move was not eliminated");
  return records[0].out.slot[0].rd.preg;
}

// F1. P0 BYPASS THAT LEAVES FLIGHT
// S holds `sd x0` in slot 3, and G, 37 rows later, loads from it. In the
// last iteration the rows between take all but two integer registers, so G
// waits in R2 for the load and the move as well as its two adds. The store
// commits while G waits, so G's bypass fails the flight test and the load and
// the move take registers.
constexpr unsigned kFillRows = 36;

Group s_group() { return at(0xb00, {op(nop()), op(nop()), op(nop()), access(sd(0, kBaseReg, 0), 0)}); }

Group g_group() {
  return at(0xb00 + 32 * (kFillRows + 1),
            {access(ld(5, kBaseReg, 0), 0), op(mv(6, 5)), op(add(7, 9, 9)), op(add(8, 9, 9)), op(bne(7, 8, 64)),
             access(sw(8, kBaseReg, 64), 64)});
}

Group fill_group(unsigned row, unsigned allocations) {
  Group group;
  for (unsigned i = 0; i < 6; i++) {
    group.push_back(op(i < allocations ? add(11 + (row * 6 + i) % 10, 9, 9) : nop()));
  }
  return at(0xb20 + 32 * row, group);
}

void review_p0_bypass_leaves_flight(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.auto_commit = true;
  b.auto_resolve = true;
  std::vector<Group> body = {s_group()};
  for (unsigned r = 0; r < kFillRows; r++) body.push_back(fill_group(r, 0));
  body.push_back(g_group());
  train(b, body, kTraining);

  // x11 to x16 get registers of their own, which the first fill row releases
  send_all(b, {{op(addi(11, 0, 1)), op(addi(12, 0, 2)), op(addi(13, 0, 3)), op(addi(14, 0, 4)), op(addi(15, 0, 5)),
                op(addi(16, 0, 6))}});
  commit_everything(b);
  b.auto_resolve = true;
  if (b.failed()) return;

  const unsigned start_free = b.last().status.int_free;
  unsigned left = start_free - 2;
  b.check(left <= 6 * kFillRows, "the fill rows cannot take all but two registers");
  const unsigned s = b.send(s_group());
  std::vector<unsigned> fill;
  for (unsigned r = 0; r < kFillRows; r++) {
    const unsigned take = std::min(6u, left);
    left -= take;
    fill.push_back(b.send(fill_group(r, take)));
  }
  const unsigned g = b.send(g_group());
  const unsigned next = b.send({op(mv(21, 5)), op(add(22, 21, 6))});
  wait_dispatch(b, fill.back());
  b.run(8);
  if (b.failed()) return;

  std::ostringstream level;
  level << "int_free " << b.last().status.int_free << " with G in R2, expected 2";
  b.check(b.last().status.int_free == 2, level.str());
  b.check(b.dispatched(g) == nullptr,
          "G completed with two registers, so its stall did not count the p0 bypass and the move through it");
  const unsigned stalls = b.count_events([](const Cycle& c) { return c.events.stall_int_regs; });
  b.check(stalls > 0, "no stall_int_regs while G waited");

  // The store leaves flight, and no register comes back with it
  const DispatchRecord* store = b.dispatched(s);
  b.check(store && b.rob().front().row == store->out.row, "S is not the oldest row in flight");
  commit_one_and_expect(b, 2, "after the commit of S's first µop");
  b.commit(3);
  b.tick();
  b.run(kSettle);
  b.check(b.dispatched(g) == nullptr, "G completed with two registers after its producer left flight");

  commit_one_and_expect(b, 3, "after the first release");
  b.check(b.dispatched(g) == nullptr, "G completed with three registers for its four allocations");
  const uint64_t second = b.now();
  b.commit(1);
  wait_dispatch(b, g);
  b.auto_commit = true;
  wait_dispatch(b, next);
  b.run(2);
  if (b.failed()) return;

  const uint64_t done = completed(b, g);
  std::ostringstream when;
  when << "G completed in cycle " << done << ", expected " << second + 4
       << ", the first cycle in which the second release can be allocated";
  b.check(done == second + 4, when.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          "G's load was not predicted, so the case does not arise");
  const DispatchSlot* load = slot_of(b, g, 0);
  const DispatchSlot* move = slot_of(b, g, 1);
  if (!load || !move) return;
  b.check(!load->byp_load && load->rd.preg != 0, "the load whose producer left flight was bypassed");
  b.check(!move->move_elim && move->rs1.preg == load->rd.preg && move->rd.preg != load->rd.preg,
          "the move through the load is not an ordinary µop reading the load's register");
  std::set<unsigned> taken;
  for (unsigned i : {0u, 1u, 2u, 3u}) taken.insert(slot_of(b, g, i)->rd.preg);
  b.check(taken.size() == 4 && !taken.count(0), "G's four allocations are not four distinct registers");
  const DispatchSlot* forwarded = slot_of(b, next, 0);
  b.check(forwarded && forwarded->rs1.preg == load->rd.preg,
          "the next group's move does not read the load's new register");
}

// F2. A DECLINE SHIFTS THE ALLOCATIONS OF ITS GROUP
// Slot 0 is declined at the limit and takes w0, so the add takes w1, and the
// move, the store's value and the bypassed load all name w1.
Group f2_group() {
  return at(0xc00, {op(mv(9, 3)), op(add(5, 1, 2)), op(mv(6, 5)), access(sd(5, kBaseReg, 0), 0),
                    access(ld(7, kBaseReg, 0), 0)});
}

void review_decline_shifts_allocation(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.auto_commit = true;
  b.auto_resolve = true;
  train(b, {f2_group()}, kTraining);
  commit_everything(b);
  if (b.failed()) return;

  const unsigned shared = saturate(b, 3, 5);
  const unsigned id = b.send(f2_group());
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  std::ostringstream prompt;
  prompt << group_name(id) << " completed in cycle " << done << ", accepted in " << b.decode_fire_cycle(id)
         << ", expected two cycles after acceptance";
  b.check(done == b.decode_fire_cycle(id) + 2, prompt.str());
  b.check(events_at(b, done, [](const Events& e) { return e.decline_saturated; }) == 1,
          "expected one decline for saturation in the cycle the group completed");
  b.check(events_at(b, done, [](const Events& e) { return e.byp_made; }) == 1,
          "the load was not bypassed, so the case does not arise");

  const DispatchRecord* record = b.dispatched(id);
  if (!record) return;
  const auto& s = record->out.slot;
  const unsigned w0 = s[0].rd.preg;
  const unsigned w1 = s[1].rd.preg;
  std::ostringstream text;
  text << "slot 0 mv rd p" << w0 << " rs1 p" << s[0].rs1.preg << " elim " << s[0].move_elim << ", slot 1 add rd p"
       << w1 << ", slot 2 mv rd p" << s[2].rd.preg << " rs1 p" << s[2].rs1.preg << " elim " << s[2].move_elim
       << ", slot 3 sd rs2 p" << s[3].rs2.preg << ", slot 4 ld rd p" << s[4].rd.preg << " byp " << s[4].byp_load
       << "; the saturated register is p" << shared;
  b.check(!s[0].move_elim && s[0].rs1.preg == shared && w0 != shared && w0 != 0, "declined move: " + text.str());
  b.check(w1 != w0 && w1 != shared && w1 != 0, "add: " + text.str());
  b.check(s[2].move_elim && s[2].rs1.preg == w1 && s[2].rd.preg == w1, "move of the add: " + text.str());
  b.check(s[3].rs2.preg == w1, "store value: " + text.str());
  b.check(s[4].byp_load && s[4].rd.preg == w1, "bypassed load: " + text.str());
  const unsigned after = b.send({op(addi(5, 0, 11)), op(addi(6, 0, 12)), op(addi(7, 0, 13)), op(add(8, 9, 9))});
  wait_dispatch(b, after);
  b.run(2);
  const DispatchSlot* first = slot_of(b, after, 0);
  b.check(first && first->rd.preg != w0 && first->rd.preg != w1, "a register of the group was handed out again");
  if (b.failed()) return;

  // x5, x6 and x7 name w1. Only the third overwrite may release it.
  commit_rows_before(b, b.dispatched(after)->out.row);
  const unsigned base = b.last().status.int_free;
  commit_one_and_expect(b, base, "after the overwrite of x5");
  commit_one_and_expect(b, base, "after the overwrite of x6");
  commit_one_and_expect(b, base + 1, "after the overwrite of x7, the last mapping of the add's register");
}

// F3. SNAPSHOT AFTER A DECLINE
// A declined move of a register at referenced 7 must not reach the
// snapshot's counter, which would wrap to 0 and free the entry on restore.
void snapshot_after_decline(Bench& b, bool branch_first) {
  if (!needs(b, false)) return;
  b.auto_commit = false;
  b.auto_resolve = false;
  const unsigned shared = saturate(b, 3, 5);
  const Slot branch = {beq(8, 9, 64), true};
  const Group group = branch_first ? Group{branch, op(mv(5, 3)), op(add(27, 5, 5))}
                                   : Group{op(mv(5, 3)), branch, op(add(27, 5, 5))};
  const unsigned branch_slot = branch_first ? 0 : 1;
  const unsigned move_slot = branch_first ? 1 : 0;
  const unsigned id = b.send(group);
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  b.check(events_at(b, done, [](const Events& e) { return e.decline_saturated; }) == 1,
          "expected the move to be declined at the limit");
  const DispatchRecord record = *b.dispatched(id);
  b.check(!record.out.slot[move_slot].move_elim && record.out.slot[move_slot].rs1.preg == shared,
          "the move of the saturated register was eliminated");
  b.check(record.out.slot[branch_slot].snap_valid, "the branch took no snapshot");

  b.resolve(0, record.out.row, branch_slot, true);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 0, "mispredict restoring the snapshot");
  b.run(2);
  if (b.failed()) return;

  // The register keeps x3 and the seven sinks, and only the commit of the
  // eighth overwrite may release it.
  Group first = {op(addi(3, 0, 1))};
  Group second;
  for (unsigned i = 0; i < 7; i++) (i < 5 ? first : second).push_back(op(addi(kFirstSink + i, 0, 1)));
  const auto overwrites = send_all(b, {first, second});
  b.run(2);
  if (b.failed()) return;
  for (const DispatchRecord& r : overwrites) {
    for (unsigned i = 0; i < b.cfg().width; i++) {
      b.check(!r.out.slot[i].valid || r.out.slot[i].rd.preg != shared,
              "the shared register was handed out while its mappings live");
    }
  }
  commit_rows_before(b, overwrites[0].out.row);
  const unsigned base = b.last().status.int_free;
  for (unsigned k = 1; k <= 8 && !b.failed(); k++) {
    const std::string what = "after overwrite " + std::to_string(k) + " of the shared register's eight mappings";
    commit_one_and_expect(b, base + (k == 8), what);
  }
}

void review_snapshot_after_decline(Bench& b) {
  snapshot_after_decline(b, false);
  snapshot_after_decline(b, true);
}

// F4. RETIRED FLOOR
// Q is shared by three moves, which retire, and then overwritten by B and
// O1. A bypass of Q then shares it again, and its store and the other two
// overwrites commit before the load mismatches. Q must come back as a
// zombie.
Group f4_a() { return at(0xd00, {op(addi(3, 0, 5)), op(mv(5, 3)), op(mv(6, 3)), op(mv(7, 3))}); }
Group f4_b() { return at(0xd20, {op(addi(3, 0, 6))}); }
Group f4_o1() { return at(0xd40, {op(addi(5, 0, 7))}); }
Group f4_load() {
  return at(0xd60, {access(sd(6, kBaseReg, 0), 0), op(addi(6, 0, 8)), op(addi(7, 0, 9)),
                    access(ld(8, kBaseReg, 0), 0)});
}

void review_retired_floor(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.auto_commit = true;
  b.auto_resolve = true;
  train(b, {f4_a(), f4_b(), f4_o1(), f4_load()}, kTraining);

  // The last trained load leaves an entry on x8's register until x8 is rewritten
  send_all(b, {{op(addi(8, 0, 1))}});
  commit_everything(b);
  if (b.failed()) return;
  std::ostringstream clean;
  clean << "share_used " << b.last().status.share_used << " before step 1, expected 0";
  b.check(b.last().status.share_used == 0, clean.str());

  // Steps 1 and 2: the moves share Q and commit in one commit
  const auto a = send_all(b, {f4_a()});
  const unsigned q = a[0].out.slot[0].rd.preg;
  for (unsigned i = 1; i < 4; i++) b.check(a[0].out.slot[i].move_elim && a[0].out.slot[i].rd.preg == q,
                                           "a move of step 1 was not eliminated onto Q");
  commit_rows_before(b, 0xffffffffu);

  // Steps 3 and 4: B and O1 overwrite x3 and x5 and commit
  for (const Group& g : {f4_b(), f4_o1()}) {
    send_all(b, {g});
    commit_rows_before(b, 0xffffffffu);
  }

  // Step 5: S stores x6 (Q), O2 and O3 overwrite x6 and x7, L is bypassed
  const auto load = send_all(b, {f4_load()});
  b.run(2);
  if (b.failed()) return;
  const DispatchSlot& l = load[0].out.slot[3];
  std::ostringstream bypass;
  bypass << "L byp_load " << l.byp_load << " rd p" << l.rd.preg << ", S rs2 p" << load[0].out.slot[0].rs2.preg
         << ", Q is p" << q << "; without the bypass the case does not arise";
  b.check(l.byp_load && l.rd.preg == q && load[0].out.slot[0].rs2.preg == q, bypass.str());

  // Step 6: S, O2 and O3 commit, L does not
  b.commit(3);
  b.tick();
  b.run(kSettle);
  const unsigned before = b.last().status.int_free;

  // Step 7: L mismatches, its share is undone and Q goes out as a zombie
  b.flush(FlushKind::Mismatch, load[0].out.row, 3);
  b.tick();
  b.wait_until([&] { return !b.last().status.recovering && b.last().decode_ready; }, 50, "end of the recovery");
  b.run(kSettle);
  std::ostringstream text;
  text << "int_free " << b.last().status.int_free << " after L's mismatch, expected " << before + 1
       << " with Q released as a zombie";
  b.check(b.last().status.int_free == before + 1, text.str());
  std::ostringstream used;
  used << "share_used " << b.last().status.share_used << " after the recovery, expected 0";
  b.check(b.last().status.share_used == 0, used.str());
}

}  // namespace

void add_review3_tests(std::vector<TestCase>& tests) {
  tests.push_back({"review_p0_bypass_leaves_flight", review_p0_bypass_leaves_flight, true});
  tests.push_back({"review_decline_shifts_allocation", review_decline_shifts_allocation, true});
  tests.push_back({"review_snapshot_after_decline", review_snapshot_after_decline, true});
  tests.push_back({"review_retired_floor", review_retired_floor, true});
}

}  // namespace rmr
