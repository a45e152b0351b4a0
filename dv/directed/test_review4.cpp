#include <algorithm>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;
using namespace steps;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kBaseReg = 10;  // x10 holds the buffer address
constexpr uint64_t kBuffer = 0x3000;
constexpr unsigned kTraining = 10;
constexpr unsigned kFirstSink = 20;  // x20 to x26 take the saturating shares
constexpr unsigned kSettle = 5;

Slot access(uint32_t word, uint64_t offset) { return Slot{word, false, -1, kBuffer + offset}; }

std::string declines_at(Bench& b, uint64_t cycle) {
  std::ostringstream text;
  text << "decline_saturated " << events_at(b, cycle, [](const Events& e) { return e.decline_saturated; })
       << " decline_full " << events_at(b, cycle, [](const Events& e) { return e.decline_full; }) << " decline_ports "
       << events_at(b, cycle, [](const Events& e) { return e.decline_ports; });
  return text.str();
}

// An allocation and up to seven shares on distinct sinks. Seven leave
// referenced at its limit. Nothing overwrites these mappings, so no trim
// lowers it.
unsigned share_count(Bench& b, unsigned source, int value, unsigned shares) {
  Group first = {op(addi(source, 0, value))};
  std::vector<Group> groups;
  for (unsigned i = 0; i < shares; i++) {
    if (i < 5) {
      first.push_back(op(mv(kFirstSink + i, source)));
    } else {
      groups.push_back({op(mv(kFirstSink + i, source))});
    }
  }
  groups.insert(groups.begin(), first);
  const auto records = send_all(b, groups);
  b.run(2);
  if (b.failed()) return 0;
  for (const DispatchRecord& record : records) {
    for (unsigned i = &record == &records[0] ? 1 : 0; i < b.cfg().width; i++) {
      if (record.out.slot[i].valid) b.check(record.out.slot[i].move_elim, "a sharing move was not eliminated");
    }
  }
  return records[0].out.slot[0].rd.preg;
}

unsigned saturate(Bench& b, unsigned source, int value) { return share_count(b, source, value, 7); }

// BYPASS DECLINED BY THE BUFFER WITH A READER
// x1's register P is at referenced 6 and S stores x1. G moves x1, loads
// from S and moves the load. The roots of the move and of the load join on
// P, which has room for one share, so the move is accepted and the bypass
// is declined at the limit. The move of the load ranks after the bypass and
// is declined with it, so two shares count as saturated.
Group reader_store() { return at(0x1a00, {access(sd(1, kBaseReg, 48), 48)}); }

Group reader_group() {
  return at(0x1a20, {op(mv(2, 1)), access(ld(3, kBaseReg, 48), 48), op(mv(4, 3))});
}

void review_bypass_declined_with_reader(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  send_all(b, {{op(addi(1, 0, 4))}});
  train(b, {reader_store(), reader_group()}, kTraining);
  commit_everything(b);
  if (b.failed()) return;

  b.auto_commit = true;
  b.auto_resolve = true;
  const unsigned p = share_count(b, 1, 5, 6);
  const auto d = send_all(b, {reader_store(), reader_group()});
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = d[1].cycle - 1;
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          "the load was not predicted, so the case does not arise");
  const auto& s = d[1].out.slot;
  std::ostringstream text;
  text << "P is p" << p << "; mv x2, x1 elim " << s[0].move_elim << " rd p" << s[0].rd.preg << ", ld byp "
       << s[1].byp_load << " rd p" << s[1].rd.preg << ", mv x4, x3 elim " << s[2].move_elim << " rs1 p"
       << s[2].rs1.preg << ", " << declines_at(b, done) << ", byp_declined "
       << events_at(b, done, [](const Events& e) { return e.byp_declined; })
       << ". Expected the move of x1 on P, the load and its move declined, and two declines for saturation";
  b.check(s[0].move_elim && s[0].rd.preg == p, text.str());
  b.check(!s[1].byp_load && s[1].rd.preg != p && s[1].rd.preg != 0, text.str());
  b.check(!s[2].move_elim && s[2].rs1.preg == s[1].rd.preg && s[2].rd.preg != s[1].rd.preg, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.decline_saturated; }) == 2, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_declined; }) == 1, text.str());
}

// STORE DATA THROUGH A DECLINED MOVE
// x3's register Q is at the limit. Slot 0 moves x3 to x5 and is declined, so
// it takes a new register w, which the store of x5 in slot 1 holds as its
// data register. The bypass of the trained load in slot 2 takes the move's
// root Q and ranks after the move, so Q's limit declines the load and the
// move of the load in slot 3 as well. All three count as saturated.
Group data_group() {
  return at(0x1400, {op(mv(5, 3)), access(sd(5, kBaseReg, 0), 0), access(ld(7, kBaseReg, 0), 0), op(mv(8, 7))});
}

void review_store_data_through_declined_move(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  send_all(b, {{op(addi(3, 0, 4))}});
  train(b, {data_group()}, kTraining);
  commit_everything(b);
  if (b.failed()) return;

  b.auto_commit = true;
  b.auto_resolve = true;
  const unsigned shared = saturate(b, 3, 5);
  const unsigned id = b.send(data_group());
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          "the load was not predicted, so the case does not arise");

  const DispatchRecord* record = b.dispatched(id);
  if (!record) return;
  const auto& s = record->out.slot;
  const unsigned w = s[0].rd.preg;
  std::ostringstream text;
  text << "slot 0 mv rd p" << w << " rs1 p" << s[0].rs1.preg << " elim " << s[0].move_elim << ", slot 1 sd rs2 p"
       << s[1].rs2.preg << ", slot 2 ld rd p" << s[2].rd.preg << " byp " << s[2].byp_load << ", slot 3 mv rd p"
       << s[3].rd.preg << " rs1 p" << s[3].rs1.preg << " elim " << s[3].move_elim << ", " << declines_at(b, done)
       << "; Q is p" << shared
       << ". Expected slot 0 declined onto a new register w that the store holds, the load and its move declined "
       << "as ordinary µops, and three declines for saturation";
  b.check(!s[0].move_elim && s[0].rs1.preg == shared && w != shared && w != 0, text.str());
  b.check(s[1].rs2.preg == w, text.str());
  const unsigned load = s[2].rd.preg;
  b.check(!s[2].byp_load && load != w && load != shared && load != 0, text.str());
  b.check(!s[3].move_elim && s[3].rs1.preg == load && s[3].rd.preg != load && s[3].rd.preg != w, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.decline_saturated; }) == 3, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_made; }) == 0, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_declined; }) == 1, text.str());
}

// JOINED BYPASS THAT LEAVES FLIGHT IN R2
// S stores x1, H is a filler row, and G moves x1 and loads from S, so the
// move's root and the bypass's root join on x1's register P, which has no
// entry. H waits in the dispatch register, so G waits in R2 while S commits.
// G's bypass then fails the flight test: the load and the move that reads it
// are renamed as ordinary µops, and the move of x1 alone takes a new entry
// for P with one share. The group after G, in R1 when G completes, moves
// x3 and x1 and must read the load's new register and P. G is run with the
// move of x1 first and with the load first, and a third G without the move
// of x1 checks the case without a join.
Group s_group(uint32_t pc) { return at(pc, {access(sd(1, kBaseReg, 16), 16)}); }
Group h_group(uint32_t pc) { return at(pc + 0x20, {op(add(24, 25, 26))}); }
enum class Order { MoveFirst, LoadFirst, LoadAlone };

Group g_group(uint32_t pc, Order order) {
  switch (order) {
    case Order::MoveFirst:
      return at(pc + 0x40, {op(mv(2, 1)), access(ld(3, kBaseReg, 16), 16), op(mv(4, 3))});
    case Order::LoadFirst:
      return at(pc + 0x40, {access(ld(3, kBaseReg, 16), 16), op(mv(4, 3)), op(mv(2, 1))});
    default:
      return at(pc + 0x40, {access(ld(3, kBaseReg, 16), 16), op(mv(4, 3)), op(add(2, 1, 1))});
  }
}

void bypass_leaves_flight(Bench& b, Order order) {
  const bool load_first = order != Order::MoveFirst;
  const bool alone = order == Order::LoadAlone;
  const uint32_t pc = order == Order::MoveFirst ? 0x1500 : order == Order::LoadFirst ? 0x1600 : 0x1700;
  const unsigned load_slot = load_first ? 0 : 1;
  const unsigned reader_slot = load_first ? 1 : 2;
  const unsigned move_slot = load_first ? 2 : 0;
  const std::string what = alone       ? "load without a move of x1"
                           : load_first ? "load before the move of x1"
                                        : "move of x1 before the load";

  send_all(b, {{op(addi(1, 0, 9))}});
  train(b, {s_group(pc), h_group(pc), g_group(pc, order)}, kTraining);

  // x1 takes a fresh register, and the trained mappings are overwritten
  send_all(b, {{op(addi(1, 0, 21)), op(addi(2, 0, 22)), op(addi(3, 0, 23)), op(addi(4, 0, 24))}});
  commit_everything(b);
  b.run(kSettle);
  if (b.failed()) return;
  const unsigned base_used = b.last().status.share_used;

  b.auto_commit = false;
  b.auto_resolve = false;
  const unsigned s = b.send(s_group(pc));
  wait_dispatch(b, s);
  const unsigned p = b.dispatched(s)->out.slot[0].rs2.preg;
  b.dispatch_ready = false;
  b.send(h_group(pc));
  const unsigned g = b.send(g_group(pc, order));
  const unsigned next = b.send({op(mv(12, 3)), op(mv(13, 1))});
  b.run(8);
  b.check(b.dispatched(g) == nullptr, what + ": G completed although H held the dispatch register");
  b.commit(1);
  b.tick();
  b.run(3);
  b.dispatch_ready = true;
  wait_dispatch(b, next);
  b.run(2);
  if (b.failed()) return;

  const uint64_t done = completed(b, g);
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          what + ": the load was not predicted, so the case does not arise");
  const auto& slot = b.dispatched(g)->out.slot;
  std::ostringstream text;
  text << what << ": load byp " << slot[load_slot].byp_load << " rd p" << slot[load_slot].rd.preg
       << ", move of the load elim " << slot[reader_slot].move_elim << " rd p" << slot[reader_slot].rd.preg
       << " rs1 p" << slot[reader_slot].rs1.preg << ", move of x1 elim " << slot[move_slot].move_elim << " rd p"
       << slot[move_slot].rd.preg << ", " << declines_at(b, done) << ", byp_declined "
       << events_at(b, done, [](const Events& e) { return e.byp_declined; }) << "; P is p" << p
       << ". Expected the load and its move ordinary, the move of x1 on P, no decline";
  b.check(!slot[load_slot].byp_load && slot[load_slot].rd.preg != p && slot[load_slot].rd.preg != 0, text.str());
  b.check(!slot[reader_slot].move_elim && slot[reader_slot].rs1.preg == slot[load_slot].rd.preg, text.str());
  if (!alone) b.check(slot[move_slot].move_elim && slot[move_slot].rd.preg == p, text.str());
  const unsigned declines = events_at(b, done, [](const Events& e) { return e.decline_saturated; }) +
                            events_at(b, done, [](const Events& e) { return e.decline_full; }) +
                            events_at(b, done, [](const Events& e) { return e.decline_ports; });
  b.check(declines == 0, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_declined; }) == 1, text.str());

  // The next group was in R1 when G completed, and reads G's final registers
  const auto& after = b.dispatched(next)->out.slot;
  std::ostringstream reads;
  reads << what << ": next group mv x12, x3 elim " << after[0].move_elim << " rd p" << after[0].rd.preg
        << ", mv x13, x1 elim " << after[1].move_elim << " rd p" << after[1].rd.preg << "; expected p"
        << slot[load_slot].rd.preg << " and p" << p;
  b.check(after[0].move_elim && after[0].rd.preg == slot[load_slot].rd.preg, reads.str());
  b.check(after[1].move_elim && after[1].rd.preg == p, reads.str());
  expect_used(b, base_used + 2, what + ", after G and the next group");

  // Overwrites end every mapping of P and of the load's register
  commit_everything(b);
  const auto overwrite = send_all(
      b, {{op(addi(1, 0, 31)), op(addi(2, 0, 32)), op(addi(3, 0, 33))}, {op(addi(12, 0, 34)), op(addi(13, 0, 35))}});
  commit_everything(b);
  b.run(kSettle);
  for (const DispatchRecord& r : overwrite) {
    for (unsigned i = 0; i < b.cfg().width; i++) {
      b.check(!r.out.slot[i].valid || r.out.slot[i].rd.preg != p, what + ": P was handed out while mapped");
    }
  }
  expect_used(b, base_used, what + ", after the overwrites");
}

void review_joined_bypass_leaves_flight(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  bypass_leaves_flight(b, Order::MoveFirst);
  if (!b.failed()) bypass_leaves_flight(b, Order::LoadFirst);
}

// The same case without a stall: the commit of S comes at each cycle
// around G's R1 and R2 in turn. Each round overwrites every mapping of P,
// after which P must have no entry and be back on the list.
void review_joined_bypass_commit_in_r1(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  const uint32_t pc = 0x1500;
  send_all(b, {{op(addi(1, 0, 9))}});
  train(b, {s_group(pc), h_group(pc), g_group(pc, Order::MoveFirst)}, kTraining);
  for (unsigned delay = 0; delay < 5 && !b.failed(); delay++) {
    send_all(b, {{op(addi(1, 0, 21)), op(addi(2, 0, 22)), op(addi(3, 0, 23)), op(addi(4, 0, 24))}});
    commit_everything(b);
    b.run(kSettle);
    const unsigned base_used = b.last().status.share_used;
    const unsigned base_free = b.last().status.int_free;

    const unsigned s = b.send(s_group(pc));
    wait_dispatch(b, s);
    b.send(h_group(pc));
    const unsigned g = b.send(g_group(pc, Order::MoveFirst));
    b.run(delay);
    b.commit(1);
    b.tick();
    wait_dispatch(b, g);
    commit_everything(b);
    send_all(b, {{op(addi(1, 0, 31)), op(addi(2, 0, 32)), op(addi(3, 0, 33)), op(addi(4, 0, 34))}});
    commit_everything(b);
    b.run(kSettle);
    if (b.failed()) return;

    std::ostringstream text;
    text << "commit of S " << delay << " cycles after G was sent: share_used " << b.last().status.share_used
         << " int_free " << b.last().status.int_free << " after every mapping of P was overwritten, expected "
         << base_used << " and " << base_free;
    b.check(b.last().status.share_used == base_used && b.last().status.int_free == base_free, text.str());
  }
}

void review_bypass_leaves_flight_in_r2(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  bypass_leaves_flight(b, Order::LoadAlone);
}

// LOAD DROPPED IN R1 FOR ITS PRODUCER'S KIND
// The load of G is trained on the sd of S, and then S holds an sw at the
// same PC, so the prediction names a narrower store and the load is not
// bypassed. The move that reads the load makes no share, so it holds no
// root number, and the four moves after it are roots 1 to 4, which all
// take a port.
Group kind_store(bool wide) { return at(0x1800, {access(wide ? sd(5, kBaseReg, 24) : sw(5, kBaseReg, 24), 24)}); }

Group kind_load() {
  return at(0x1820, {access(ld(3, kBaseReg, 24), 24), op(mv(4, 3)), op(mv(20, 11)), op(mv(21, 12)), op(mv(22, 13)),
                     op(mv(23, 14))});
}

Group fresh_sources() {
  return {op(addi(11, 0, 1)), op(addi(12, 0, 2)), op(addi(13, 0, 3)), op(addi(14, 0, 4)), op(addi(5, 0, 5))};
}

void review_dropped_load_numbering(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  send_all(b, {fresh_sources()});
  train(b, {kind_store(true), kind_load()}, kTraining);
  send_all(b, {fresh_sources(), {op(addi(20, 0, 6)), op(addi(21, 0, 7)), op(addi(22, 0, 8)), op(addi(23, 0, 9))}});
  commit_everything(b);
  b.run(kSettle);
  if (b.failed()) return;

  const auto d = send_all(b, {kind_store(false), kind_load()});
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = d[1].cycle - 1;
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          "the load was not predicted, so the case does not arise");
  const auto& slot = d[1].out.slot;
  std::ostringstream text;
  text << "load byp " << slot[0].byp_load << ", move of the load elim " << slot[1].move_elim
       << ", moves of x11 to x14 elim " << slot[2].move_elim << slot[3].move_elim << slot[4].move_elim
       << slot[5].move_elim << ", " << declines_at(b, done) << ", byp_declined "
       << events_at(b, done, [](const Events& e) { return e.byp_declined; })
       << ". Expected the load and its move ordinary and the four other moves eliminated with no decline";
  b.check(!slot[0].byp_load && !slot[1].move_elim && slot[1].rs1.preg == slot[0].rd.preg, text.str());
  for (unsigned i = 2; i < 6; i++) b.check(slot[i].move_elim && slot[i].rd.preg == slot[i].rs1.preg, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.decline_ports; }) == 0, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.byp_declined; }) == 1, text.str());
}

// JOINED NEW REGISTER WITH TWO FREE ENTRIES
// Slot 0 allocates A, which the move in slot 1 and the trained load in slot
// 3 (from the store in slot 2) share, so roots 1 and 2 join on A. Roots 3
// and 4 are moves of x9 and x13, whose registers have no entry. With two
// entries free, A takes the first and x9's register the second, and only
// the move of x13 is declined for want of an entry.
Group entry_group() {
  return at(0x1900, {op(add(5, 3, 4)), op(mv(6, 5)), access(sd(5, kBaseReg, 40), 40), access(ld(7, kBaseReg, 40), 40),
                     op(mv(8, 9)), op(mv(14, 13))});
}

void review_joined_new_register_free_entries(Bench& b) {
  if (!needs(b, true)) return;
  prepare_predictor(b);
  b.commit_delay = 1;
  train(b, {entry_group()}, kTraining);
  send_all(b, {{op(addi(5, 0, 1)), op(addi(6, 0, 2)), op(addi(7, 0, 3)), op(addi(8, 0, 4)), op(addi(14, 0, 5))},
               {op(addi(9, 0, 6)), op(addi(13, 0, 7))}});
  commit_everything(b);
  b.run(8);
  expect_used(b, 0, "before the fill");
  if (b.failed()) return;

  // Shared registers in flight leave two entries free
  const unsigned pairs = b.cfg().share_entries - 2;
  std::vector<Group> fill;
  for (unsigned pair = 0; pair < pairs; pair++) {
    if (pair % 3 == 0) fill.emplace_back();
    fill.back().push_back(op(addi(20, 20, 1)));
    fill.back().push_back(op(mv(21, 20)));
  }
  send_all(b, fill);
  b.run(4);
  expect_used(b, pairs, "after the fill");
  if (b.failed()) return;

  const unsigned id = b.send(entry_group());
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  b.check(events_at(b, done, [](const Events& e) { return e.byp_predicted; }) == 1,
          "the load was not predicted, so the case does not arise");
  const auto& s = b.dispatched(id)->out.slot;
  const unsigned a = s[0].rd.preg;
  std::ostringstream text;
  text << "A is p" << a << "; mv x6, x5 elim " << s[1].move_elim << " rd p" << s[1].rd.preg << ", ld byp "
       << s[3].byp_load << " rd p" << s[3].rd.preg << ", mv x8, x9 elim " << s[4].move_elim << ", mv x14, x13 elim "
       << s[5].move_elim << ", " << declines_at(b, done)
       << ". Expected A's two shares and the move of x9 accepted, and the move of x13 declined for a full buffer";
  b.check(s[1].move_elim && s[1].rd.preg == a && s[3].byp_load && s[3].rd.preg == a, text.str());
  b.check(s[4].move_elim && s[4].rd.preg == s[4].rs1.preg, text.str());
  b.check(!s[5].move_elim && s[5].rd.preg != s[5].rs1.preg, text.str());
  b.check(events_at(b, done, [](const Events& e) { return e.decline_full; }) == 1, text.str());
  expect_used(b, pairs + 2, "after the group");
}

// JOINED SNAPSHOT CAPTURE
// x1 and x5 name P at referenced 5, so two more shares fit. Slot 0 moves x1
// (rank 1), slot 1 moves x5 (rank 3, its root joins x1's), slot 2 is a
// low-confidence branch and slot 3 moves x1 again (rank 2). Slots 0 and 3
// are accepted and slot 1 is declined, so the snapshot holds referenced 6,
// and after the restore exactly one more move of x1 is accepted.
void review_joined_snapshot_capture(Bench& b) {
  if (!needs(b, false)) return;
  b.auto_commit = false;
  b.auto_resolve = false;
  Group setup = {op(addi(1, 0, 7)), op(mv(5, 1))};
  for (unsigned i = 0; i < 4; i++) setup.push_back(op(mv(kFirstSink + i, 1)));
  const auto first = send_all(b, {setup});
  const unsigned p = first[0].out.slot[0].rd.preg;
  const Slot branch = {bne(8, 9, 64), true};
  const auto d = send_all(b, {{op(mv(6, 1)), op(mv(7, 5)), branch, op(mv(11, 1))}});
  b.run(2);
  if (b.failed()) return;
  const auto& s = d[0].out.slot;
  std::ostringstream text;
  text << "P is p" << p << "; mv x6, x1 elim " << s[0].move_elim << ", mv x7, x5 elim " << s[1].move_elim
       << ", mv x11, x1 elim " << s[3].move_elim << ", snapshot " << s[2].snap_valid
       << ". Expected the two moves of x1 eliminated and the move of x5 declined";
  b.check(s[0].move_elim && s[0].rd.preg == p && !s[1].move_elim && s[3].move_elim && s[3].rd.preg == p,
          text.str());
  b.check(s[2].snap_valid, text.str());
  if (b.failed()) return;

  b.resolve(0, d[0].out.row, 2, true);
  observe_recovery(b);
  b.run(2);
  const auto probe = send_all(b, {{op(mv(12, 1)), op(mv(13, 1))}});
  b.run(2);
  if (b.failed()) return;
  const auto& q = probe[0].out.slot;
  std::ostringstream after;
  after << "after the restore: mv x12, x1 elim " << q[0].move_elim << ", mv x13, x1 elim " << q[1].move_elim
        << ". Expected the first eliminated and the second declined, from referenced 6";
  b.check(q[0].move_elim && q[0].rd.preg == p && !q[1].move_elim, after.str());
}

// DECLINED MOVE READ FROM THE NEXT GROUP
// x1's register Q is at the limit. G1 moves x1 to x2 and is declined, so x2
// takes a new register w. G2, in R1 while G1 completes, moves x2 and x1.
// Its root through G1's slot names w, which has no entry, so that move is
// accepted, and only the move of x1 is declined.
void review_declined_move_next_group(Bench& b) {
  if (!needs(b, false)) return;
  b.auto_commit = true;
  b.auto_resolve = true;
  const unsigned q = saturate(b, 1, 3);
  const unsigned g1 = b.send({op(mv(2, 1))});
  const unsigned g2 = b.send({op(mv(3, 2)), op(mv(4, 1))});
  wait_dispatch(b, g2);
  b.run(2);
  if (b.failed()) return;
  const uint64_t first = completed(b, g1);
  const uint64_t second = completed(b, g2);
  const auto& s1 = b.dispatched(g1)->out.slot;
  const auto& s2 = b.dispatched(g2)->out.slot;
  const unsigned w = s1[0].rd.preg;
  std::ostringstream text;
  text << "Q is p" << q << "; G1 mv x2, x1 elim " << s1[0].move_elim << " rd p" << w << ", G2 mv x3, x2 elim "
       << s2[0].move_elim << " rd p" << s2[0].rd.preg << " rs1 p" << s2[0].rs1.preg << ", mv x4, x1 elim "
       << s2[1].move_elim << ", G2 completed " << second - first << " cycles after G1, G2 " << declines_at(b, second)
       << ". Expected G1 declined, G2's move of x2 eliminated onto w and its move of x1 declined";
  b.check(second == first + 1, text.str());
  b.check(!s1[0].move_elim && w != q && w != 0, text.str());
  b.check(s2[0].move_elim && s2[0].rs1.preg == w && s2[0].rd.preg == w, text.str());
  b.check(!s2[1].move_elim && s2[1].rs1.preg == q, text.str());
  b.check(events_at(b, second, [](const Events& e) { return e.decline_saturated; }) == 1, text.str());
}

// INTEGER AND FP REGISTERS OF ONE NUMBER
// x1 and fN name integer pN and FP pN. A group that moves both has two roots
// of different classes, which must take two entries, and a walk and an
// exception share walk must give each its own share back.
void review_classes_one_number(Bench& b) {
  if (!needs(b, false)) return;
  const auto first = send_all(b, {{op(addi(1, 0, 5))}});
  commit_everything(b);
  const unsigned n = first[0].out.slot[0].rd.preg;
  std::ostringstream number;
  number << "x1's register p" << n << " is not below 32, so no FP register at reset has its number";
  b.check(n != 0 && n < 32, number.str());
  if (b.failed()) return;
  const unsigned f = n;  // fN maps to FP pN since reset
  const unsigned fd = n == 30 ? 28 : 30;
  const unsigned fe = n == 31 ? 29 : 31;

  const auto pair = send_all(b, {{op(mv(2, 1)), op(fsgnj_d(fd, f, f))}});
  commit_everything(b);
  if (b.failed()) return;
  const auto& s = pair[0].out.slot;
  std::ostringstream text;
  text << "int mv rd p" << s[0].rd.preg << " elim " << s[0].move_elim << ", fsgnj.d rd fp p" << s[1].rd.preg
       << " elim " << s[1].move_elim << ", expected both eliminated onto p" << n;
  b.check(s[0].move_elim && s[0].rd.preg == n && s[1].move_elim && s[1].rd.preg == n, text.str());
  expect_used(b, 2, "integer and FP register of one number");

  // Walk of a row with both shares, behind a branch without a snapshot
  const auto walked = send_all(b, {{op(beq(8, 9, 64)), op(mv(5, 1)), op(fsgnj_d(fe, f, f))}});
  b.run(2);
  if (b.failed()) return;
  expect_used(b, 2, "before the walk");
  b.resolve(0, walked[0].out.row, 0, true);
  observe_recovery(b);
  b.run(kSettle);
  expect_used(b, 2, "after the walk undid one share of each class");
  commit_everything(b);

  // Exception share walk of a row with both shares
  send_all(b, {{op(mv(6, 1)), op(fsgnj_d(fe, f, f))}});
  b.run(2);
  if (b.failed()) return;
  expect_used(b, 2, "before the exception");
  b.exception();
  observe_recovery(b);
  b.run(kSettle);
  expect_used(b, 2, "after the exception share walk");

  // x2 and fd hold the last shares, and their overwrites free both entries
  send_all(b, {{op(addi(2, 0, 7)), op(fadd_d(fd, 0, 0))}});
  commit_everything(b);
  b.run(kSettle);
  expect_used(b, 0, "after the overwrites of x2 and the FP copy");
}

}  // namespace

void add_review4_tests(std::vector<TestCase>& tests) {
  tests.push_back({"review_store_data_through_declined_move", review_store_data_through_declined_move, true});
  tests.push_back({"review_bypass_declined_with_reader", review_bypass_declined_with_reader, true});
  tests.push_back({"review_joined_bypass_leaves_flight", review_joined_bypass_leaves_flight, true});
  tests.push_back({"review_joined_bypass_commit_in_r1", review_joined_bypass_commit_in_r1, true});
  tests.push_back({"review_bypass_leaves_flight_in_r2", review_bypass_leaves_flight_in_r2, true});
  tests.push_back({"review_dropped_load_numbering", review_dropped_load_numbering, true});
  tests.push_back({"review_joined_new_register_free_entries", review_joined_new_register_free_entries, true});
  tests.push_back({"review_joined_snapshot_capture", review_joined_snapshot_capture, true});
  tests.push_back({"review_declined_move_next_group", review_declined_move_next_group, true});
  tests.push_back({"review_classes_one_number", review_classes_one_number, true});
}

}  // namespace rmr
