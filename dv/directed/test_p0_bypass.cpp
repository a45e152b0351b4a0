#include <algorithm>
#include <cstdio>
#include <functional>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;
using namespace steps;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kBaseReg = 20;  // x20 holds the buffer address
constexpr uint64_t kBuffer = 0x4000;

Slot access(uint32_t word) { return Slot{word, false, -1, kBuffer}; }

struct Pass {
  std::vector<unsigned> ids;
};

struct Phase {
  std::vector<Group> body;
  unsigned passes = 0;
};

Events events_of(Bench& b, unsigned group) {
  const uint64_t done = completed(b, group);
  Events found;
  b.count_events([&](const Cycle& c) {
    if (c.cycle == done) found = c.events;
    return false;
  });
  return found;
}

std::string events_text(const Events& e) {
  std::ostringstream text;
  text << "renamed " << e.renamed << " move_eligible " << e.move_eligible << " move_eliminated "
       << e.move_eliminated << " zero_idiom " << e.zero_idiom << " decline_saturated " << e.decline_saturated
       << " decline_full " << e.decline_full << " decline_ports " << e.decline_ports << " byp_predicted "
       << e.byp_predicted << " byp_made " << e.byp_made << " byp_declined " << e.byp_declined;
  return text.str();
}

std::string slot_text(const DispatchSlot& s) {
  std::ostringstream text;
  text << "rd " << (s.rd.valid ? "" : "none ") << "p" << s.rd.preg << " rs1 p" << s.rs1.preg << " move_elim "
       << s.move_elim << " byp_load " << s.byp_load;
  return text.str();
}

// Offers every group of every phase back to back, so one is accepted each
// cycle, and commits each row whole commit_delay + 1 cycles after it
// completes renaming. Returns the group numbers by phase and pass. With two
// rows the formal build takes a group only when a row frees, so the rate
// is checked on the six-wide builds alone.
std::vector<std::vector<Pass>> flow(Bench& b, const std::vector<Phase>& phases, unsigned commit_delay) {
  prepare_predictor(b);
  b.auto_commit = true;
  b.auto_resolve = true;
  b.dispatch_ready = true;
  b.commit_delay = commit_delay;
  std::vector<std::vector<Pass>> sent;
  unsigned last = 0;
  for (const Phase& phase : phases) {
    std::vector<Pass> passes;
    for (unsigned k = 0; k < phase.passes; k++) {
      Pass pass;
      for (const Group& group : phase.body) pass.ids.push_back(last = b.send(group));
      passes.push_back(pass);
    }
    sent.push_back(passes);
  }
  const unsigned first = sent.front().front().ids.front();
  b.wait_until([&] { return b.dispatched(last) != nullptr; }, 8 * (last - first + 1) + 200,
               "dispatch of the last group");
  b.run(4);
  if (b.failed()) return sent;

  // One group accepted every cycle
  const bool every_cycle = b.cfg().rob_rows > 2;
  for (unsigned g = first + 1; every_cycle && g <= last && !b.failed(); g++) {
    std::ostringstream text;
    text << group_name(g) << " accepted at decode in cycle " << b.decode_fire_cycle(g) << ", "
         << group_name(g - 1) << " in " << b.decode_fire_cycle(g - 1)
         << ", expected one group every cycle with no stall";
    b.check(b.decode_fire_cycle(g) == b.decode_fire_cycle(g - 1) + 1, text.str());
  }
  return sent;
}

// The load group of a loop, and what the specification gives for it
struct LoadGroup {
  std::vector<unsigned> move_slots;  // moves of distinct registers ahead of the load, each a root
  unsigned load_slot = 0;
  int reader_slot = -1;  // a move that reads the load
  unsigned renamed = 0;
  unsigned moves = 0;  // move_eligible
  bool value_p0 = false;  // the producer's value register is p0
};

struct Tally {
  unsigned checked = 0;
  unsigned predicted = 0;
  unsigned wrong = 0;
  unsigned wrong_predicted = 0;
  std::string first_wrong;
};

// A predicted load from a p0 value takes p0 without a share, and so does the
// move that reads it, wherever the load's root would be numbered. A
// predicted load from any other register whose root is past K is declined
// once for the ports, and its reader makes no share. An unpredicted load
// takes a register, and its reader shares that register on the load's root,
// which is declined for the ports when it is past K.
void expect_load_group(Bench& b, unsigned id, const std::vector<unsigned>& move_sources, const LoadGroup& shape,
                       Tally& tally, const std::string& what) {
  const DispatchRecord* record = b.dispatched(id);
  b.check(record != nullptr, what + ": " + group_name(id) + " was never dispatched");
  if (!record || b.failed()) return;
  const Events e = events_of(b, id);
  const auto& slot = record->out.slot;
  const unsigned ports = std::min(b.cfg().share_ports, b.cfg().width);
  const unsigned load_root = static_cast<unsigned>(shape.move_slots.size()) + 1;
  const bool past_ports = load_root > ports;
  const bool reader = shape.reader_slot >= 0;
  tally.checked++;
  tally.predicted += e.byp_predicted;

  unsigned eliminated = static_cast<unsigned>(shape.move_slots.size());
  unsigned ports_declined = 0;
  bool made = false;
  bool declined = false;
  std::string expected;
  if (e.byp_predicted && shape.value_p0) {
    made = true;
    eliminated += reader;
    expected = "the load and its reader on p0 without a share, whether or not the load holds a root number";
  } else if (e.byp_predicted && past_ports) {
    declined = true;
    ports_declined = 1;
    expected = "the bypass declined once for the ports, the load and its reader on new registers";
  } else if (e.byp_predicted) {
    made = true;
    eliminated += reader;
    expected = "the load and its reader sharing the producer's value register";
  } else {
    const bool reader_past = reader && past_ports;
    eliminated += reader && !reader_past;
    ports_declined = reader_past;
    expected = reader_past ? "an unpredicted load on a new register, its reader declined for the ports"
                           : "an unpredicted load on a new register, its reader sharing it";
  }

  std::ostringstream text;
  text << what << ", " << group_name(id) << " (row " << record->out.row << "): expected " << expected << ", with "
       << "renamed " << shape.renamed << " move_eligible " << shape.moves << " move_eliminated " << eliminated
       << " decline_ports " << ports_declined << " and no other decline, byp_made " << made << " byp_declined "
       << declined << "; seen " << events_text(e);
  for (unsigned i = 0; i < shape.renamed; i++) text << "; slot " << i << " " << slot_text(slot[i]);

  // Events
  bool ok = e.renamed == shape.renamed && e.move_eligible == shape.moves && e.move_eliminated == eliminated &&
            e.zero_idiom == 0 && e.decline_saturated == 0 && e.decline_full == 0 &&
            e.decline_ports == ports_declined && e.byp_made == made && e.byp_declined == declined;

  // Moves of other registers, each on its source's register
  for (size_t k = 0; k < shape.move_slots.size(); k++) {
    const DispatchSlot& s = slot[shape.move_slots[k]];
    ok = ok && s.move_elim && !s.byp_load && s.rs1.preg == move_sources[k] && s.rd.preg == move_sources[k] &&
         s.rd.preg != 0;
  }

  // The load and the move that reads it
  const DispatchSlot& load = slot[shape.load_slot];
  const bool load_valid = load.rd.valid && !load.rd.fp && !load.move_elim;
  if (e.byp_predicted && shape.value_p0) {
    ok = ok && load_valid && load.byp_load && load.rd.preg == 0;
  } else if (made) {
    ok = ok && load_valid && load.byp_load && load.rd.preg != 0;
  } else {
    ok = ok && load_valid && !load.byp_load && load.rd.preg != 0;
  }
  if (reader) {
    const DispatchSlot& move = slot[shape.reader_slot];
    const bool shares = eliminated > shape.move_slots.size();
    ok = ok && move.rd.valid && !move.byp_load && move.rs1.preg == load.rd.preg && move.move_elim == shares;
    ok = ok && (shares ? move.rd.preg == load.rd.preg : move.rd.preg != load.rd.preg && move.rd.preg != 0);
  }
  if (ok) return;
  tally.wrong++;
  tally.wrong_predicted += e.byp_predicted;
  if (tally.first_wrong.empty()) tally.first_wrong = text.str();
}

// Registers that the counter group gives x10, x11 and on, which the moves of
// the load group read in that order.
std::vector<unsigned> sources_from(Bench& b, unsigned group, unsigned count) {
  std::vector<unsigned> pregs;
  const DispatchRecord* record = b.dispatched(group);
  for (unsigned slot = 0; slot < count; slot++) pregs.push_back(record ? record->out.slot[slot].rd.preg : ~0u);
  return pregs;
}

void expect_predicted(Bench& b, const Tally& tally, const std::string& what) {
  std::ostringstream text;
  text << what << ": " << tally.predicted << " of " << tally.checked
       << " load groups had a confident prediction, expected at least three quarters";
  std::printf("%s\n", text.str().c_str());
  b.check(tally.checked > 0 && 4 * tally.predicted >= 3 * tally.checked, text.str());
}

Slot at_pc(uint32_t pc, unsigned slot, Slot s) {
  s.pc = pc + 4 * slot;
  return s;
}

Group at_pcs(uint32_t pc, Group group) {
  for (unsigned i = 0; i < group.size(); i++) group[i] = at_pc(pc, i, group[i]);
  return group;
}

Group counters(uint32_t pc, const Slot& last) {
  return at_pcs(pc, {op(addi(10, 10, 1)), op(addi(11, 11, 1)), op(addi(12, 12, 1)), op(addi(13, 13, 1)), last});
}

Group load_group(uint32_t pc, bool fourth_move) {
  return at_pcs(pc, {op(mv(1, 10)), op(mv(2, 11)), op(mv(3, 12)), op(fourth_move ? mv(4, 13) : addi(4, 13, 1)),
                     access(ld(6, kBaseReg, 0)), op(mv(7, 6))});
}

// Checks the load group of every pass of a phase, its moves reading the
// registers that sources_of gives for the pass.
Tally check_loads(Bench& b, const std::vector<Pass>& passes, unsigned load_index, const LoadGroup& shape,
                  const std::string& what, const std::function<std::vector<unsigned>(size_t)>& sources_of) {
  Tally tally;
  for (size_t k = 0; k < passes.size() && !b.failed(); k++) {
    const std::vector<unsigned> sources = sources_of(k);
    std::ostringstream where;
    where << what << ", pass " << k;
    expect_load_group(b, passes[k].ids[load_index], sources, shape, tally, where.str());
  }
  std::ostringstream text;
  text << what << ": " << tally.wrong << " of " << tally.checked << " load groups differ, " << tally.wrong_predicted
       << " of them predicted; the first: " << tally.first_wrong;
  b.check(tally.wrong == 0, text.str());
  return tally;
}

// The moves of the load group read, in order, the registers that the first
// slots of the counter group of the same pass allocated.
Tally check_phase(Bench& b, const std::vector<Pass>& passes, unsigned counter_index, unsigned load_index,
                  const LoadGroup& shape, const std::string& what) {
  const auto sources_of = [&](size_t k) {
    return sources_from(b, passes[k].ids[counter_index], static_cast<unsigned>(shape.move_slots.size()));
  };
  return check_loads(b, passes, load_index, shape, what, sources_of);
}

LoadGroup past_ports_shape(bool value_p0) {
  LoadGroup shape;
  shape.move_slots = {0, 1, 2, 3};
  shape.load_slot = 4;
  shape.reader_slot = 5;
  shape.renamed = 6;
  shape.moves = 5;
  shape.value_p0 = value_p0;
  return shape;
}

void expect_store_data(Bench& b, unsigned group, unsigned slot, bool p0, const std::string& what) {
  const DispatchSlot* store = slot_of(b, group, slot);
  std::ostringstream text;
  text << what << ": the store's data register is p" << (store ? store->rs2.preg : 0) << ", expected "
       << (p0 ? "p0" : "a register other than p0");
  b.check(store && store->rs2.valid && (store->rs2.preg == 0) == p0, text.str());
}

// TESTS

// The store of x0 ends the group just ahead of the load group. First the
// load's root is the fourth, then the fifth, past the four ports.
void bypass_p0_last_group_past_ports(Bench& b) {
  if (!needs(b, true)) return;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 4, "this test is scripted for four ports");
  const Group store = counters(0x1200, access(sd(0, kBaseReg, 0)));
  const auto sent = flow(b, {{{store, load_group(0x1220, false)}, 200}, {{store, load_group(0x1220, true)}, 400}}, 1);
  if (b.failed()) return;

  LoadGroup fourth;
  fourth.move_slots = {0, 1, 2};
  fourth.load_slot = 4;
  fourth.reader_slot = 5;
  fourth.renamed = 6;
  fourth.moves = 4;
  fourth.value_p0 = true;
  expect_store_data(b, sent[0].back().ids[0], 4, true, "sd x0");
  const Tally first = check_phase(b, sent[0], 0, 1, fourth, "load's root fourth");
  expect_predicted(b, first, "load's root fourth");
  const Tally second = check_phase(b, sent[1], 0, 1, past_ports_shape(true), "load's root fifth");
  expect_predicted(b, second, "load's root fifth");
}

// The group ahead writes p0 to x5 with a zero idiom and stores x5, so the
// store's data register is p0 without x0 in the store itself.
void bypass_p0_zero_idiom_last_group(Bench& b) {
  if (!needs(b, true)) return;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 4, "this test is scripted for four ports");
  Group store = counters(0x1300, op(addi(5, 0, 0)));
  store.push_back(at_pc(0x1300, 5, access(sd(5, kBaseReg, 0))));
  const auto sent = flow(b, {{{store, load_group(0x1320, true)}, 400}}, 1);
  if (b.failed()) return;
  expect_store_data(b, sent[0].back().ids[0], 5, true, "sd x5 after addi x5, x0, 0");
  const Tally tally = check_phase(b, sent[0], 0, 1, past_ports_shape(true), "store data from a zero idiom");
  expect_predicted(b, tally, "store data from a zero idiom");
}

// The store of x0 is two rows ahead of the load, so the producer is read
// from the rename log. Commit waits long enough that it is in flight.
void bypass_p0_log_producer_past_ports(Bench& b) {
  if (!needs(b, true)) return;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 4, "this test is scripted for four ports");
  const Group store = counters(0x1400, access(sd(0, kBaseReg, 0)));
  const Group between = at_pcs(0x1420, {op(addi(14, 14, 1)), op(add(15, 15, 14))});
  const auto sent = flow(b, {{{store, between, load_group(0x1440, true)}, 300}}, 3);
  if (b.failed()) return;
  expect_store_data(b, sent[0].back().ids[0], 4, true, "sd x0");
  const Tally tally = check_phase(b, sent[0], 0, 2, past_ports_shape(true), "producer two rows back");
  expect_predicted(b, tally, "producer two rows back");
}

// The store of x0 sits in the load's own group, after four moves, so the
// load's root is the fifth. With six slots no move of the load fits in the
// group, so the next group moves x6 and must find it on the load's register.
void bypass_p0_same_group_past_ports(Bench& b) {
  if (!needs(b, true)) return;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 4, "this test is scripted for four ports");
  const Group counter = counters(0x1500, op(mv(8, 6)));
  const Group load = at_pcs(0x1520, {op(mv(1, 10)), op(mv(2, 11)), op(mv(3, 12)), op(mv(4, 13)),
                                     access(sd(0, kBaseReg, 0)), access(ld(6, kBaseReg, 0))});
  const auto sent = flow(b, {{{counter, load}, 400}}, 1);
  if (b.failed()) return;

  LoadGroup shape;
  shape.move_slots = {0, 1, 2, 3};
  shape.load_slot = 5;
  shape.renamed = 6;
  shape.moves = 4;
  shape.value_p0 = true;
  expect_store_data(b, sent[0].back().ids[1], 4, true, "sd x0");
  const Tally tally = check_phase(b, sent[0], 0, 1, shape, "store in the load's group");
  expect_predicted(b, tally, "store in the load's group");

  // The next pass's move of x6
  for (size_t k = 0; k + 1 < sent[0].size() && !b.failed(); k++) {
    const DispatchSlot* loaded = slot_of(b, sent[0][k].ids[1], 5);
    const DispatchSlot* move = slot_of(b, sent[0][k + 1].ids[0], 4);
    if (!loaded || !move) continue;
    std::ostringstream text;
    text << "pass " << k + 1 << ": the move of x6 reads p" << move->rs1.preg << " with move_elim " << move->move_elim
         << " onto p" << move->rd.preg << ", expected the load's p" << loaded->rd.preg << " and an eliminated move";
    b.check(move->rs1.preg == loaded->rd.preg && move->move_elim && move->rd.preg == loaded->rd.preg, text.str());
  }
}

// Control: the group ahead stores x21, which holds a register of its own,
// so the bypass is a share of that register on the fifth root and is
// declined for the ports.
void bypass_register_last_group_past_ports(Bench& b) {
  if (!needs(b, true)) return;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 4, "this test is scripted for four ports");
  send_all(b, {{op(addi(21, 0, 7))}});
  const Group store = counters(0x1600, access(sd(21, kBaseReg, 0)));
  const auto sent = flow(b, {{{store, load_group(0x1620, true)}, 400}}, 1);
  if (b.failed()) return;
  expect_store_data(b, sent[0].back().ids[0], 4, false, "sd x21");
  const Tally tally = check_phase(b, sent[0], 0, 1, past_ports_shape(false), "store of a register");
  expect_predicted(b, tally, "store of a register");
}

// FORMAL BUILD
// With one port a single move ahead of the load makes the load's root the
// second, past K. Register fields reach x0 to x3 only, so the buffer is
// addressed from x0.
constexpr int32_t kLowBuffer = 0x400;
constexpr unsigned kOnePortCommitDelay = 1;

Slot low_access(uint32_t word) { return Slot{word, false, -1, kLowBuffer}; }

bool one_port(Bench& b) {
  if (!needs(b, true)) return false;
  b.check(std::min(b.cfg().share_ports, b.cfg().width) == 1 && b.cfg().int_arch == 4,
          "this test is scripted for one port and four architectural registers");
  return !b.failed();
}

LoadGroup behind_move_shape(bool value_p0) {
  LoadGroup shape;
  shape.move_slots = {0};
  shape.load_slot = 1;
  shape.renamed = 2;
  shape.moves = 1;
  shape.value_p0 = value_p0;
  return shape;
}

// Group A counts x1 and stores x0, group B moves x1 to x2 and loads x3.
void bypass_p0_one_port_behind_move(Bench& b) {
  if (!one_port(b)) return;
  const Group store = at_pcs(0x1700, {op(addi(1, 1, 1)), low_access(sd(0, 0, kLowBuffer))});
  const Group load = at_pcs(0x1708, {op(mv(2, 1)), low_access(ld(3, 0, kLowBuffer))});
  const auto sent = flow(b, {{{store, load}, 300}}, kOnePortCommitDelay);
  if (b.failed()) return;
  expect_store_data(b, sent[0].back().ids[0], 1, true, "sd x0");
  const Tally tally = check_phase(b, sent[0], 0, 1, behind_move_shape(true), "one port, load's root second");
  expect_predicted(b, tally, "one port, load's root second");
}

// Group A moves x3 to x2 and stores x0, and group B moves x1, which holds a
// register that the loop never writes, to x2 and loads x3. The move of the
// next pass's group A must be eliminated onto the load's register, which
// is p0 when the load was bypassed.
void bypass_p0_one_port_read_next_group(Bench& b) {
  if (!one_port(b)) return;
  const unsigned setup = b.send({op(addi(1, 0, 5))});
  const Group store = at_pcs(0x1800, {op(mv(2, 3)), low_access(sd(0, 0, kLowBuffer))});
  const Group load = at_pcs(0x1808, {op(mv(2, 1)), low_access(ld(3, 0, kLowBuffer))});
  const auto sent = flow(b, {{{store, load}, 300}}, kOnePortCommitDelay);
  if (b.failed()) return;
  const DispatchSlot* defined = slot_of(b, setup, 0);
  const unsigned held = defined ? defined->rd.preg : ~0u;
  expect_store_data(b, sent[0].back().ids[0], 1, true, "sd x0");
  const Tally tally = check_loads(b, sent[0], 1, behind_move_shape(true), "one port, load read in the next group",
                                  [&](size_t) { return std::vector<unsigned>{held}; });
  expect_predicted(b, tally, "one port, load read in the next group");

  // The next pass's move of x3
  unsigned wrong = 0;
  unsigned on_p0 = 0;
  std::string first_wrong;
  for (size_t k = 0; k + 1 < sent[0].size() && !b.failed(); k++) {
    const DispatchSlot* loaded = slot_of(b, sent[0][k].ids[1], 1);
    const unsigned reader = sent[0][k + 1].ids[0];
    const DispatchSlot* move = slot_of(b, reader, 0);
    if (!loaded || !move) continue;
    const Events e = events_of(b, reader);
    on_p0 += loaded->byp_load && loaded->rd.preg == 0;
    const bool ok = move->rs1.preg == loaded->rd.preg && move->move_elim && move->rd.preg == loaded->rd.preg &&
                    e.renamed == 2 && e.move_eligible == 1 && e.move_eliminated == 1 && e.zero_idiom == 0 &&
                    e.decline_saturated == 0 && e.decline_full == 0 && e.decline_ports == 0 &&
                    e.byp_predicted == 0 && e.byp_made == 0 && e.byp_declined == 0;
    if (ok) continue;
    wrong++;
    if (!first_wrong.empty()) continue;
    std::ostringstream text;
    text << "pass " << k + 1 << ", " << group_name(reader) << ": expected the move of x3 eliminated onto the load's p"
         << loaded->rd.preg << " with renamed 2 move_eligible 1 move_eliminated 1 and no decline; seen "
         << slot_text(*move) << "; " << events_text(e);
    first_wrong = text.str();
  }
  std::ostringstream text;
  text << "moves of the loaded x3: " << wrong << " differ, " << on_p0
       << " of the loads they read were bypassed from p0; the first: " << first_wrong;
  b.check(wrong == 0 && on_p0 > 0, text.str());
}

// Control: the group ahead stores x3, which holds the register of the last
// load, so the bypass is a share on the second root and is declined once
// for the port.
void bypass_register_one_port_behind_move(Bench& b) {
  if (!one_port(b)) return;
  send_all(b, {{op(addi(3, 0, 7))}});
  const Group store = at_pcs(0x1900, {op(addi(1, 1, 1)), low_access(sd(3, 0, kLowBuffer))});
  const Group load = at_pcs(0x1908, {op(mv(2, 1)), low_access(ld(3, 0, kLowBuffer))});
  const auto sent = flow(b, {{{store, load}, 300}}, kOnePortCommitDelay);
  if (b.failed()) return;
  expect_store_data(b, sent[0].back().ids[0], 1, false, "sd x3");
  const Tally tally = check_phase(b, sent[0], 0, 1, behind_move_shape(false), "one port, store of a register");
  expect_predicted(b, tally, "one port, store of a register");
}

}  // namespace

void add_p0_bypass_tests(std::vector<TestCase>& tests) {
  tests.push_back({"bypass_p0_last_group_past_ports", bypass_p0_last_group_past_ports, true});
  tests.push_back({"bypass_p0_zero_idiom_last_group", bypass_p0_zero_idiom_last_group, true});
  tests.push_back({"bypass_p0_log_producer_past_ports", bypass_p0_log_producer_past_ports, true});
  tests.push_back({"bypass_p0_same_group_past_ports", bypass_p0_same_group_past_ports, true});
  tests.push_back({"bypass_register_last_group_past_ports", bypass_register_last_group_past_ports, true});
  tests.push_back({"bypass_p0_one_port_behind_move", bypass_p0_one_port_behind_move, false});
  tests.push_back({"bypass_p0_one_port_read_next_group", bypass_p0_one_port_read_next_group, false});
  tests.push_back({"bypass_register_one_port_behind_move", bypass_register_one_port_behind_move, false});
}

}  // namespace rmr
