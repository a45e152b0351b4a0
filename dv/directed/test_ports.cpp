#include <algorithm>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;
using namespace steps;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kBase = 10;  // x10 holds the buffer address
constexpr uint64_t kBuffer = 0x2800;

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
  b.dispatch_ready = true;
}

bool flag_at(Bench& b, uint64_t cycle, bool Events::*field) {
  return b.count_events([&](const Cycle& c) { return c.cycle == cycle && c.events.*field; }) > 0;
}

void expect_elim(Bench& b, unsigned group, unsigned slot, bool eliminated, const std::string& what) {
  const DispatchRecord* record = b.dispatched(group);
  if (!record) return;
  const DispatchSlot& s = record->out.slot[slot];
  std::ostringstream text;
  text << what << ": " << group_name(group) << " slot " << slot << " expected " << (eliminated ? "" : "not ")
       << "eliminated, seen move_elim " << s.move_elim << " rd p" << s.rd.preg << " rs1 p" << s.rs1.preg;
  const bool ok = s.move_elim == eliminated && (eliminated ? s.rd.preg == s.rs1.preg : s.rd.preg != s.rs1.preg);
  b.check(ok, text.str());
}

Slot access(uint32_t word) { return Slot{word, false, -1, kBuffer}; }

// Trains a store group and a load group a row apart, committing each
// iteration whole so that no lookup meets a training write. Returns the
// group numbers of the last iteration.
std::pair<unsigned, unsigned> train_pair(Bench& b, const Group& store, const Group& load, unsigned iterations) {
  prepare_predictor(b);
  b.commit_delay = 1;
  std::pair<unsigned, unsigned> last{0, 0};
  for (unsigned k = 0; k < iterations && !b.failed(); k++) {
    last = {b.send(store), b.send(load)};
    wait_dispatch(b, last.second);
    commit_everything(b);
  }
  return last;
}

unsigned ports_of(Bench& b) { return std::min(b.cfg().share_ports, b.cfg().width); }

struct Declines {
  unsigned saturated = 0;
  unsigned full = 0;
  unsigned ports = 0;
};

void expect_declines(Bench& b, unsigned group, const Declines& wanted, const std::string& what) {
  const uint64_t done = completed(b, group);
  const Declines seen{events_at(b, done, &Events::decline_saturated), events_at(b, done, &Events::decline_full),
                      events_at(b, done, &Events::decline_ports)};
  std::ostringstream text;
  text << what << ": expected decline_saturated, decline_full and decline_ports " << wanted.saturated << ", "
       << wanted.full << " and " << wanted.ports << " in the cycle " << group_name(group) << " completed, seen "
       << seen.saturated << ", " << seen.full << " and " << seen.ports;
  b.check(seen.saturated == wanted.saturated && seen.full == wanted.full && seen.ports == wanted.ports, text.str());
}

// Gives x1 to x6 registers of their own, with no entry.
void define_sources(Bench& b) {
  send_all(b, {{{addi(1, 0, 11)}, {addi(2, 0, 12)}, {addi(3, 0, 13)}, {addi(4, 0, 14)}, {addi(5, 0, 15)},
                {addi(6, 0, 16)}}});
  b.run(2);
}

unsigned rd_of(Bench& b, unsigned group, unsigned slot) {
  const DispatchRecord* record = b.dispatched(group);
  return record ? record->out.slot[slot].rd.preg : 0;
}

// TESTS

// Six moves from six registers without entries. The roots past K are
// declined whole, the others take one new entry each, and the declined
// moves take registers in slot order in the same cycle.
void ports_roots_past_limit(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  const unsigned ports = ports_of(b);
  b.check(ports < b.cfg().width, "this test needs fewer ports than slots");
  define_sources(b);
  if (b.failed()) return;
  const unsigned id = b.send({{mv(20, 1)}, {mv(21, 2)}, {mv(22, 3)}, {mv(23, 4)}, {mv(24, 5)}, {mv(25, 6)}});
  const unsigned reader = b.send({{add(26, 24, 25)}, {add(27, 20, 23)}});
  wait_dispatch(b, reader);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "six roots";
  for (unsigned slot = 0; slot < 6; slot++) expect_elim(b, id, slot, slot < ports, what);
  expect_declines(b, id, {0, 0, 6 - ports}, what);
  expect_used(b, ports, what);
  const DispatchRecord* d = b.dispatched(reader);
  if (d) {
    b.check(d->out.slot[0].rs1.preg == rd_of(b, id, 4) && d->out.slot[0].rs2.preg == rd_of(b, id, 5),
            what + ": the next group does not read the registers of the declined moves");
  }
  for (unsigned slot = ports + 1; slot < 6; slot++) {
    b.check(rd_of(b, id, slot) == rd_of(b, id, slot - 1) + 1, what + ": the declined moves do not take registers in "
                                                                      "slot order");
  }
}

// A root past the ports read by younger moves of its group: a move through
// the declined move has its root and a later rank, so it is declined too and
// reads the declined move's register, as does an add.
void ports_root_past_limit_read_by_move(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  const unsigned ports = ports_of(b);
  b.check(ports + 2 <= b.cfg().width, "this test needs two slots past the ports");
  define_sources(b);
  if (b.failed()) return;
  Group group;
  for (unsigned k = 0; k < ports; k++) group.push_back({mv(20 + k, 1 + k)});
  group.push_back({mv(28, 5)});
  group.push_back({mv(29, 28)});
  const unsigned id = b.send(group);
  const unsigned reader = b.send({{add(26, 28, 29)}});
  wait_dispatch(b, reader);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "root past the ports read by a younger move";
  for (unsigned slot = 0; slot < ports; slot++) expect_elim(b, id, slot, true, what);
  expect_elim(b, id, ports, false, what);
  expect_elim(b, id, ports + 1, false, what);
  expect_declines(b, id, {0, 0, 2}, what);
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    const DispatchSlot& through = d->out.slot[ports + 1];
    b.check(through.rs1.preg == d->out.slot[ports].rd.preg && through.rd.preg == d->out.slot[ports].rd.preg + 1,
            what + ": the move through the declined move does not read its register or take the next one");
  }
  const DispatchRecord* r = b.dispatched(reader);
  if (r && d) {
    b.check(r->out.slot[0].rs1.preg == d->out.slot[ports].rd.preg &&
                r->out.slot[0].rs2.preg == d->out.slot[ports + 1].rd.preg,
            what + ": the next group does not read the declined moves' registers");
  }
}

// One root shared from five slots of a group while its entry has room for
// three, beside a second root. The shares of the first root are accepted in
// slot order up to the limit and the last two declined for saturation.
void ports_shares_past_counter_limit(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  define_sources(b);
  const auto setup = send_all(b, {{{mv(20, 1)}, {mv(21, 1)}, {mv(22, 1)}, {mv(23, 1)}}});
  b.run(2);
  if (b.failed()) return;
  expect_used(b, 1, "x1 shared four times");
  const unsigned id = b.send({{mv(24, 1)}, {mv(25, 1)}, {mv(26, 2)}, {mv(27, 1)}, {mv(28, 1)}, {mv(29, 1)}});
  const unsigned reader = b.send({{add(30, 28, 29)}});
  wait_dispatch(b, reader);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "five shares of one root with room for three";
  for (unsigned slot : {0u, 1u, 2u, 3u}) expect_elim(b, id, slot, true, what);
  expect_elim(b, id, 4, false, what);
  expect_elim(b, id, 5, false, what);
  expect_declines(b, id, {2, 0, 0}, what);
  expect_used(b, 2, what);
  const DispatchRecord* r = b.dispatched(reader);
  if (r) {
    b.check(r->out.slot[0].rs1.preg == rd_of(b, id, 4) && r->out.slot[0].rs2.preg == rd_of(b, id, 5),
            what + ": the next group does not read the declined moves' registers");
  }
  (void)setup;
}

// x1 and x5 name one register with an entry, through an earlier accepted
// share. A group moves from x1, x5 and x1 again, three shares where the
// counter has room for two. The two roots join, with the shares of x1 first
// because its root has the lower number, so the move of x5 is the one
// declined although it sits in an older slot than the second move of x1.
void ports_one_register_two_names(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  const auto setup = send_all(b, {{{addi(1, 0, 5)}, {mv(5, 1)}},
                                  {{mv(21, 1)}, {mv(22, 1)}, {mv(23, 1)}, {mv(24, 1)}}});
  b.run(2);
  if (b.failed()) return;
  const unsigned preg = setup[0].out.slot[0].rd.preg;
  for (unsigned slot = 0; slot < 4; slot++) expect_elim(b, 1, slot, true, "moves to referenced 5");
  expect_used(b, 1, "one register shared by six names");

  const unsigned id = b.send({{mv(25, 1)}, {mv(26, 5)}, {mv(27, 1)}, {add(28, 27, 26)}});
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "two names of one register";
  expect_elim(b, id, 0, true, what);
  expect_elim(b, id, 1, false, what);
  expect_elim(b, id, 2, true, what);
  expect_declines(b, id, {1, 0, 0}, what);
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    b.check(d->out.slot[1].rs1.preg == preg && d->out.slot[2].rd.preg == preg,
            what + ": the moves do not read the register that x1 and x5 name");
    b.check(d->out.slot[3].rs1.preg == preg && d->out.slot[3].rs2.preg == d->out.slot[1].rd.preg,
            what + ": the add does not read the shared register and the declined move's register");
  }
  expect_used(b, 1, what);
}

// A trained load takes its store's data register, which a move of the same
// group also shares while the register has no entry. The two roots join in
// either order, and the register takes one entry for both shares.
void ports_bypass_and_move_one_register(Bench& b) {
  if (!needs(b, true)) return;
  for (const bool load_first : {false, true}) {
    const uint32_t pc = load_first ? 0xf40 : 0xf00;
    const Group store = at(pc, {{addi(5, 5, 1)}, access(sd(5, kBase, 0))});
    const Group load = load_first ? at(pc + 0x20, {access(ld(6, kBase, 0)), {mv(20, 5)}, {add(21, 6, 20)}})
                                  : at(pc + 0x20, {{mv(20, 5)}, access(ld(6, kBase, 0)), {add(21, 6, 20)}});
    const unsigned load_slot = load_first ? 0 : 1;
    const unsigned move_slot = load_first ? 1 : 0;
    const std::string what = load_first ? "load before the move" : "move before the load";
    unsigned predicted = 0;
    for (unsigned k = 0; k < 12 && !b.failed(); k++) {
      const auto ids = train_pair(b, store, load, 1);
      const DispatchRecord* s = b.dispatched(ids.first);
      const DispatchRecord* l = b.dispatched(ids.second);
      if (!s || !l) continue;
      const uint64_t done = l->cycle - 1;
      if (!flag_at(b, done, &Events::byp_predicted)) continue;
      predicted++;
      const unsigned value = s->out.slot[1].rs2.preg;
      const DispatchSlot& mover = l->out.slot[move_slot];
      const DispatchSlot& loader = l->out.slot[load_slot];
      const unsigned declines = events_at(b, done, &Events::decline_saturated) +
                                events_at(b, done, &Events::decline_full) + events_at(b, done, &Events::decline_ports);
      std::ostringstream text;
      text << what << ", iteration " << k << ": move_elim " << mover.move_elim << " on p" << mover.rd.preg
           << ", byp_load " << loader.byp_load << " on p" << loader.rd.preg << ", declines " << declines
           << "; expected both on the store's data register p" << value << " with no decline";
      const bool move_shares = mover.move_elim && mover.rd.preg == value;
      const bool load_shares = loader.byp_load && loader.rd.preg == value;
      b.check(move_shares && load_shares && declines == 0, text.str());
    }
    std::ostringstream text;
    text << what << ": " << predicted << " load groups predicted, expected at least 6";
    b.check(predicted >= 6, text.str());
  }
}

// A trained load among the roots: the load in slot 4 after moves of four
// other roots, so that its root is the fifth, and then in slot 0 with four
// moves after it, so that the last move's root is the fifth.
void ports_bypass_among_roots(Bench& b) {
  if (!needs(b, true)) return;
  const unsigned ports = ports_of(b);
  b.check(ports == 4, "this test is scripted for four ports");
  if (b.failed()) return;
  define_sources(b);
  commit_everything(b);
  for (const bool load_first : {false, true}) {
    const uint32_t pc = load_first ? 0xfc0 : 0xf80;
    const Group store = at(pc, {{addi(7, 7, 1)}, access(sd(7, kBase, 0))});
    const Group load =
        load_first
            ? at(pc + 0x20, {access(ld(8, kBase, 0)), {mv(20, 1)}, {mv(21, 2)}, {mv(22, 3)}, {mv(23, 4)}, {mv(24, 8)}})
            : at(pc + 0x20, {{mv(20, 1)}, {mv(21, 2)}, {mv(22, 3)}, {mv(23, 4)}, access(ld(8, kBase, 0)), {mv(24, 8)}});
    const std::string what = load_first ? "bypass as the first root" : "bypass as the fifth root";
    unsigned predicted = 0;
    for (unsigned k = 0; k < 12 && !b.failed(); k++) {
      const auto ids = train_pair(b, store, load, 1);
      const DispatchRecord* s = b.dispatched(ids.first);
      const DispatchRecord* l = b.dispatched(ids.second);
      if (!s || !l) continue;
      const uint64_t done = l->cycle - 1;
      if (!flag_at(b, done, &Events::byp_predicted)) continue;
      predicted++;
      const unsigned value = s->out.slot[1].rs2.preg;
      const DispatchSlot* slot = l->out.slot.data();
      std::ostringstream text;
      text << what << ", iteration " << k << ": ";
      if (load_first) {
        // Roots: the load with the move of x8, then x1 to x4, of which x4 is fifth
        const bool ok = slot[0].byp_load && slot[0].rd.preg == value && slot[5].move_elim &&
                        slot[5].rd.preg == value && slot[1].move_elim && slot[2].move_elim && slot[3].move_elim &&
                        !slot[4].move_elim && events_at(b, done, &Events::decline_ports) == 1;
        text << "expected the load bypassed with the move of x8 and the moves of x1 to x3 eliminated, the move of "
             << "x4 declined for the ports; seen byp_load " << slot[0].byp_load << ", move_elim " << slot[1].move_elim
             << slot[2].move_elim << slot[3].move_elim << slot[4].move_elim << slot[5].move_elim << ", decline_ports "
             << events_at(b, done, &Events::decline_ports);
        b.check(ok, text.str());
      } else {
        // Roots: x1 to x4, then the load, which is fifth. The load is declined for the ports, and the
        // move of x8 reads an unbypassed load, so it is an ordinary µop without a share.
        const bool ok = slot[0].move_elim && slot[1].move_elim && slot[2].move_elim && slot[3].move_elim &&
                        !slot[4].byp_load && !slot[5].move_elim && slot[5].rs1.preg == slot[4].rd.preg &&
                        flag_at(b, done, &Events::byp_declined) && events_at(b, done, &Events::decline_ports) == 1;
        text << "expected the moves of x1 to x4 eliminated, the load declined for the ports and the move reading "
             << "it renamed without a share; seen move_elim " << slot[0].move_elim << slot[1].move_elim << slot[2].move_elim
             << slot[3].move_elim << ", byp_load " << slot[4].byp_load << ", move_elim " << slot[5].move_elim
             << ", decline_ports " << events_at(b, done, &Events::decline_ports);
        b.check(ok, text.str());
      }
    }
    std::ostringstream text;
    text << what << ": " << predicted << " load groups predicted, expected at least 6";
    b.check(predicted >= 6, text.str());
  }
}

// A row with shares of four registers, two of them shared twice, is walked
// by a mispredict without a snapshot, and again by the exception share
// walk. Each register is given back on its own port with its count, and
// every entry is freed.
void ports_walk_four_roots(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  define_sources(b);
  commit_everything(b);
  const Group moves = {{mv(20, 1)}, {mv(21, 2)}, {mv(22, 1)}, {mv(23, 3)}, {mv(24, 4)}, {mv(25, 2)}};
  for (const bool exception : {false, true}) {
    const std::string what = exception ? "exception share walk" : "branch walk";
    commit_everything(b);
    const auto d = send_all(b, {{{addi(9, 9, 1)}, {bne(5, 6, 64), false}}, moves, {{add(26, 20, 21)}}});
    b.run(2);
    if (b.failed()) return;
    for (unsigned slot = 0; slot < 6; slot++) expect_elim(b, d[1].group, slot, true, what);
    expect_used(b, 4, what + ", before the recovery");
    if (exception) {
      b.exception();
    } else {
      b.resolve(0, d[0].out.row, 1, true);
    }
    const RecoveryTiming timing = observe_recovery(b);
    if (!exception) expect_ready_at(b, timing, 2, what);
    b.run(3);
    expect_used(b, 0, what + ", after the recovery");
    b.clear_queue();
  }
}

// A snapshot taken mid-group keeps, for each root, the accepted shares at
// or before its branch. With room for one, two shares before the branch
// leave the snapshot at the limit, not past it, so after the restore the
// next move is declined. With room for two, one share before the branch and
// one after leave the restored count one below the limit. The setup moves
// are never overwritten, so no trim takes the count down.
void ports_snapshot_capture_counts(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  const Slot branch = {bne(5, 6, 64), true};
  for (const bool split : {false, true}) {
    const std::string what = split ? "one share on each side of the branch" : "two shares before the branch";
    commit_everything(b);
    Group setup = {{addi(1, 0, 7)}};
    for (unsigned i = 0; i < 5; i++) setup.push_back({mv(20 + i, 1)});
    if (!split) send_all(b, {setup, {{mv(19, 1)}}});
    if (split) send_all(b, {setup});
    const Group group = split ? Group{{mv(25, 1)}, branch, {mv(26, 1)}} : Group{{mv(25, 1)}, {mv(26, 1)}, branch};
    const auto d = send_all(b, {group});
    b.run(2);
    if (b.failed()) return;
    const unsigned id = d[0].group;
    const unsigned branch_slot = split ? 1 : 2;
    expect_elim(b, id, 0, true, what);
    expect_elim(b, id, split ? 2 : 1, split, what);
    b.check(d[0].out.slot[branch_slot].snap_valid, what + ": the branch took no snapshot");
    b.resolve(0, d[0].out.row, branch_slot, true);
    const RecoveryTiming timing = observe_recovery(b);
    expect_ready_at(b, timing, 0, what);

    // Referenced is 7 after the first case and 6 after the second
    const unsigned probe = b.send({{mv(27, 1)}, {mv(28, 1)}});
    wait_dispatch(b, probe);
    b.run(2);
    expect_elim(b, probe, 0, split, what + ", after the restore");
    expect_elim(b, probe, 1, false, what + ", after the restore");
    expect_declines(b, probe, {split ? 1u : 2u, 0, 0}, what + ", after the restore");
  }
}

// A trained load whose store has committed before the load's group
// completes is predicted and fails the flight test, so its bypass is not
// offered. The load and the move that reads it are renamed as ordinary µops.
void ports_load_leaves_flight_read_by_move(Bench& b) {
  if (!needs(b, true)) return;
  const Group store = at(0xb80, {access(sd(5, kBase, 32)), {addi(5, 5, 1)}});
  const Group first = at(0xba0, {{add(24, 25, 26)}});
  const Group second = at(0xbc0, {{add(27, 25, 26)}});
  const Group load = at(0xbe0, {access(ld(6, kBase, 32)), {mv(7, 6)}});
  prepare_predictor(b);
  b.commit_delay = 1;
  unsigned bypassed = 0;
  for (unsigned k = 0; k < 10 && !b.failed(); k++) {
    const auto d = send_all(b, {store, first, second, load});
    bypassed += d[3].out.slot[0].byp_load;
    commit_everything(b);
  }
  b.check(bypassed >= 4, "the trained load was bypassed in fewer than four of ten iterations");

  send_all(b, {store, first, second});
  commit_everything(b);
  const unsigned id = b.send(load);
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = completed(b, id);
  const DispatchRecord* d = b.dispatched(id);
  std::ostringstream text;
  text << "load after its committed store: expected byp_predicted and byp_declined, the load and the move "
       << "renamed as ordinary µops; seen " << flag_at(b, done, &Events::byp_predicted) << ", "
       << flag_at(b, done, &Events::byp_declined);
  if (d) text << ", byp_load " << d->out.slot[0].byp_load << ", move_elim " << d->out.slot[1].move_elim;
  b.check(d && flag_at(b, done, &Events::byp_predicted) && flag_at(b, done, &Events::byp_declined) &&
              !d->out.slot[0].byp_load && !d->out.slot[1].move_elim,
          text.str());
}

// REVIEW CASES

// LS-1. A store of the group whose data register slot 0 allocates is the
// producer of the group's load, and a move of the group reads the same
// register. The load's root and slot 0's root join, so the register takes
// one entry with both shares, and the walk after a mismatch flush of the
// load gives both back.
void review_ls1_store_data_allocated(Bench& b) {
  if (!needs(b, true)) return;
  const Group group = at(0xe40, {{add(5, 3, 4)}, access(sd(5, kBase, 8)), access(ld(6, kBase, 8)), {mv(7, 5)}});
  unsigned predicted = 0;
  for (unsigned k = 0; k < 12 && !b.failed(); k++) {
    const auto ids = train_pair(b, {{addi(3, 3, 1)}}, group, 1);
    const DispatchRecord* d = b.dispatched(ids.second);
    if (!d) continue;
    const uint64_t done = d->cycle - 1;
    if (!flag_at(b, done, &Events::byp_predicted)) continue;
    predicted++;
    const DispatchSlot* slot = d->out.slot.data();
    std::ostringstream text;
    text << "iteration " << k << ": expected the load and the move on slot 0's p" << slot[0].rd.preg
         << "; seen byp_load " << slot[2].byp_load << " on p" << slot[2].rd.preg << ", move_elim "
         << slot[3].move_elim << " on p" << slot[3].rd.preg;
    b.check(slot[2].byp_load && slot[2].rd.preg == slot[0].rd.preg && slot[3].move_elim &&
                slot[3].rd.preg == slot[0].rd.preg,
            text.str());
  }
  std::ostringstream text;
  text << predicted << " load groups predicted, expected at least 6";
  b.check(predicted >= 6, text.str());

  // One more iteration held in flight, then a mismatch flush of its load.
  // The register of the iteration before keeps its entry, because x5 and x6
  // still name it in the architectural map.
  scripted(b);
  const auto held = send_all(b, {{{addi(3, 3, 1)}}, group});
  b.run(3);
  if (b.failed() || !held[1].out.slot[2].byp_load) return;
  expect_used(b, 2, "store data register allocated by the group");
  b.flush(FlushKind::Mismatch, held[1].out.row, 2);
  const RecoveryTiming timing = observe_recovery(b);
  expect_ready_at(b, timing, 1, "mismatch flush of the load");
  b.run(3);
  expect_used(b, 1, "after the walk undid the load's share");
}

// LS-5. A bypass offered to an entry at the limit is declined, and must not
// set the entry's bypass bit. The entry then trims on committed alone: six
// committed overwrites give six trims although only two commits retired a
// share.
void review_ls5_bypass_declined_at_limit(Bench& b) {
  if (!needs(b, true)) return;
  const Group store = at(0xd80, {access(sd(1, kBase, 16))});
  const Group load = at(0xda0, {access(ld(6, kBase, 16))});
  unsigned predicted = 0;
  for (unsigned k = 0; k < 10 && !b.failed(); k++) {
    const auto ids = train_pair(b, store, load, 1);
    const DispatchRecord* l = b.dispatched(ids.second);
    predicted += l && flag_at(b, l->cycle - 1, &Events::byp_predicted);
  }
  b.check(predicted >= 4, "the load was predicted in fewer than four of ten iterations");
  scripted(b);
  send_all(b, {{{addi(6, 0, 0)}, {addi(1, 0, 3)}}});
  commit_everything(b);
  b.run(8);
  expect_used(b, 0, "before the shares of x1");
  if (b.failed()) return;

  // Seven shares, then the store and the load of the trained pair
  const auto d = send_all(b, {{{mv(20, 1)}, {mv(21, 1)}, {mv(22, 1)}, {mv(23, 1)}, {mv(24, 1)}, {mv(25, 1)}},
                              {{mv(26, 1)}},
                              store,
                              load});
  b.run(2);
  if (b.failed()) return;
  const uint64_t done = d[3].cycle - 1;
  std::ostringstream declined;
  declined << "load at the limit: expected byp_predicted and byp_declined with one decline for saturation, seen "
           << flag_at(b, done, &Events::byp_predicted) << ", " << flag_at(b, done, &Events::byp_declined) << " and "
           << events_at(b, done, &Events::decline_saturated);
  b.check(flag_at(b, done, &Events::byp_predicted) && flag_at(b, done, &Events::byp_declined) &&
              events_at(b, done, &Events::decline_saturated) == 1 && !d[3].out.slot[0].byp_load,
          declined.str());

  // Six overwrites committed in one request
  const auto c = send_all(b, {{{addi(20, 0, 1)}, {addi(21, 0, 1)}, {addi(22, 0, 1)}, {addi(23, 0, 1)},
                               {addi(24, 0, 1)}, {addi(25, 0, 1)}}});
  (void)c;
  commit_everything(b);
  b.run(20);
  if (b.failed()) return;
  uint64_t last_commit = 0;
  for (const auto& [cycle, row] : b.commit_log()) last_commit = std::max(last_commit, cycle);
  const unsigned trims =
      b.count_events([&](const Cycle& cycle) { return cycle.events.trim && cycle.cycle >= last_commit; });
  std::ostringstream text;
  text << trims << " trims after the six overwrites committed, expected 6";
  b.check(trims == 6, text.str());
}

// LS-6. A load bypassed from a store of x0 takes p0, and whether it holds
// a root number is left open, so the fourth move after it is either the
// fourth or the fifth root. A move that reads the load is mapped to p0.
void review_ls6_p0_bypass_numbering(Bench& b) {
  if (!needs(b, true)) return;
  define_sources(b);
  commit_everything(b);
  const Group store = at(0xe80, {access(sd(0, kBase, 24))});
  const Group load = at(0xea0, {access(ld(6, kBase, 24)), {mv(20, 1)}, {mv(21, 2)}, {mv(22, 3)}, {mv(23, 4)},
                                {mv(24, 6)}});
  unsigned bypassed = 0;
  for (unsigned k = 0; k < 12 && !b.failed(); k++) {
    const auto ids = train_pair(b, store, load, 1);
    const DispatchRecord* l = b.dispatched(ids.second);
    if (!l || !l->out.slot[0].byp_load) continue;
    bypassed++;
    const DispatchSlot* slot = l->out.slot.data();
    const uint64_t done = l->cycle - 1;
    const unsigned ports = events_at(b, done, &Events::decline_ports);
    std::ostringstream text;
    text << "iteration " << k << ": expected the load and the move of x6 on p0, the moves of x1 to x3 eliminated, "
         << "and the move of x4 either eliminated or declined for the ports; seen load p" << slot[0].rd.preg
         << ", move_elim " << slot[1].move_elim << slot[2].move_elim << slot[3].move_elim << slot[4].move_elim
         << slot[5].move_elim << ", move of x6 on p" << slot[5].rd.preg << ", decline_ports " << ports;
    b.check(slot[0].rd.preg == 0 && slot[5].move_elim && slot[5].rd.preg == 0 && slot[1].move_elim &&
                slot[2].move_elim && slot[3].move_elim && slot[4].move_elim == (ports == 0) && ports <= 1,
            text.str());
  }
  std::ostringstream text;
  text << bypassed << " loads bypassed from p0, expected at least 6";
  b.check(bypassed >= 6, text.str());
}

// LS-8. The formal build has one share port, so a group of two moves from
// two registers declines the second root.
void review_ls8_one_port(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  send_all(b, {{{addi(1, 0, 5)}, {addi(2, 0, 6)}}});
  b.run(2);
  const unsigned id = b.send({{mv(3, 1)}, {mv(1, 2)}});
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "two roots and " + std::to_string(ports_of(b)) + " port";
  expect_elim(b, id, 0, true, what);
  expect_elim(b, id, 1, ports_of(b) >= 2, what);
  expect_declines(b, id, {0, 0, ports_of(b) >= 2 ? 0u : 1u}, what);
}

// Two moves in one group from two registers that the group allocates in
// older slots. Each new register is a root of its own, so each takes an
// entry, and each move reads its own root.
void ports_two_new_roots(Bench& b) {
  if (!needs(b, false)) return;
  scripted(b);
  b.check(ports_of(b) >= 2, "this test needs two share ports");
  const unsigned id = b.send({{addi(11, 0, 1)}, {addi(12, 0, 2)}, {mv(13, 11)}, {mv(14, 12)}});
  const unsigned reader = b.send({{add(15, 13, 14)}, {add(16, 14, 13)}});
  wait_dispatch(b, reader);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "moves from two new registers of their group";
  expect_elim(b, id, 2, true, what);
  expect_elim(b, id, 3, true, what);
  expect_declines(b, id, {0, 0, 0}, what);
  expect_used(b, 2, what);
  const DispatchRecord* d = b.dispatched(reader);
  if (d) {
    b.check(d->out.slot[0].rs1.preg == rd_of(b, id, 0) && d->out.slot[0].rs2.preg == rd_of(b, id, 1)
                && d->out.slot[1].rs1.preg == rd_of(b, id, 1) && d->out.slot[1].rs2.preg == rd_of(b, id, 0),
            what + ": the next group does not read each move's own root");
  }
}

}  // namespace

void add_port_tests(std::vector<TestCase>& tests) {
  tests.push_back({"ports_roots_past_limit", ports_roots_past_limit, true});
  tests.push_back({"ports_root_past_limit_read_by_move", ports_root_past_limit_read_by_move, true});
  tests.push_back({"ports_shares_past_counter_limit", ports_shares_past_counter_limit, true});
  tests.push_back({"ports_one_register_two_names", ports_one_register_two_names, true});
  tests.push_back({"ports_bypass_and_move_one_register", ports_bypass_and_move_one_register, true});
  tests.push_back({"ports_bypass_among_roots", ports_bypass_among_roots, true});
  tests.push_back({"ports_walk_four_roots", ports_walk_four_roots, true});
  tests.push_back({"ports_snapshot_capture_counts", ports_snapshot_capture_counts, true});
  tests.push_back({"ports_load_leaves_flight_read_by_move", ports_load_leaves_flight_read_by_move, true});
  tests.push_back({"review_ls1_store_data_allocated", review_ls1_store_data_allocated, true});
  tests.push_back({"review_ls5_bypass_declined_at_limit", review_ls5_bypass_declined_at_limit, true});
  tests.push_back({"review_ls6_p0_bypass_numbering", review_ls6_p0_bypass_numbering, true});
  tests.push_back({"review_ls8_one_port", review_ls8_one_port, false});
  tests.push_back({"ports_two_new_roots", ports_two_new_roots, true});
}

}  // namespace rmr
