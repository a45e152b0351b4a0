#include <algorithm>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr unsigned kBase = 10;  // x10 holds the buffer address
constexpr uint64_t kBuffer = 0x2800;

std::string group_name(unsigned group) { return "group " + std::to_string(group); }

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
  b.dispatch_ready = true;
}

bool needs_moves(Bench& b) {
  b.check(b.cfg().movelim, "this test needs a build with move elimination");
  return b.cfg().movelim;
}

bool needs_both(Bench& b) {
  b.check(b.cfg().movelim && b.cfg().membyp, "this test needs the default build");
  return b.cfg().movelim && b.cfg().membyp;
}

// The events of a cycle show at the port in the next one, and the trace
// keeps each cycle with its own counts.
unsigned events_at(Bench& b, uint64_t cycle, unsigned Events::*field) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    if (c.cycle == cycle) total += c.events.*field;
    return false;
  });
  return total;
}

bool flag_at(Bench& b, uint64_t cycle, bool Events::*field) {
  return b.count_events([&](const Cycle& c) { return c.cycle == cycle && c.events.*field; }) > 0;
}

uint64_t completed(Bench& b, unsigned group) {
  const DispatchRecord* record = b.dispatched(group);
  b.check(record != nullptr, group_name(group) + " was never dispatched");
  return record ? record->cycle - 1 : 0;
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

void expect_used(Bench& b, unsigned expected, const std::string& what) {
  std::ostringstream text;
  text << what << ": share_used " << b.last().status.share_used << ", expected " << expected;
  b.check(b.last().status.share_used == expected, text.str());
}

// Fixed PCs and history, so the predictor sees each iteration's load again.
Group at(uint32_t pc, Group group) {
  for (unsigned i = 0; i < group.size(); i++) group[i].pc = pc + 4 * i;
  return group;
}

Slot access(uint32_t word) { return Slot{word, false, -1, kBuffer}; }

// Trains a store group and a load group a row apart, committing each
// iteration whole so that no lookup meets a training write. Returns the
// group numbers of the last iteration.
std::pair<unsigned, unsigned> train(Bench& b, const Group& store, const Group& load, unsigned iterations) {
  constexpr unsigned kSweepEnd = 130;  // the predictor drops every training before this
  if (b.since_reset() < kSweepEnd) b.run(static_cast<unsigned>(kSweepEnd - b.since_reset()));
  b.fixed_history = 0;
  b.commit_delay = 1;
  std::pair<unsigned, unsigned> last{0, 0};
  for (unsigned k = 0; k < iterations && !b.failed(); k++) {
    last = {b.send(store), b.send(load)};
    wait_dispatch(b, last.second);
    commit_everything(b);
  }
  return last;
}

// TESTS

// x1 and x5 name one register with an entry, through an earlier accepted
// share. A group moves from both, three shares where the counter has room
// for two, so the shares of the register are declined in slot order
// whichever architectural register each one reads.
void ports_one_register_two_names(Bench& b) {
  if (!needs_moves(b)) return;
  scripted(b);
  const auto setup = send_all(b, {{{addi(1, 0, 5)}, {mv(5, 1)}},
                                  {{mv(21, 1)}, {mv(22, 1)}, {mv(23, 5)}, {mv(24, 5)}}});
  b.run(2);
  if (b.failed()) return;
  const unsigned preg = setup[0].out.slot[0].rd.preg;
  for (unsigned slot = 0; slot < 4; slot++) expect_elim(b, 1, slot, true, "moves to referenced 5");
  expect_used(b, 1, "one register shared by six names");

  const unsigned id = b.send({{mv(25, 1)}, {mv(26, 5)}, {mv(27, 1)}, {add(28, 27, 26)}});
  wait_dispatch(b, id);
  b.run(2);
  if (b.failed()) return;
  const std::string what = "two names of one register past the limit";
  expect_elim(b, id, 0, true, what);
  expect_elim(b, id, 1, true, what);
  expect_elim(b, id, 2, false, what);
  const uint64_t done = completed(b, id);
  std::ostringstream text;
  text << what << ": decline_saturated " << events_at(b, done, &Events::decline_saturated) << ", expected 1";
  b.check(events_at(b, done, &Events::decline_saturated) == 1, text.str());
  const DispatchRecord* d = b.dispatched(id);
  if (d) {
    b.check(d->out.slot[1].rd.preg == preg && d->out.slot[2].rs1.preg == preg,
            what + ": the moves do not read the register that x1 and x5 name");
    b.check(d->out.slot[3].rs1.preg == d->out.slot[2].rd.preg && d->out.slot[3].rs2.preg == preg,
            what + ": the add does not read the declined move's register and the shared one");
  }
  expect_used(b, 1, what);
}

// A trained load takes its store's data register, which a move of the same
// group also shares, while the register has no entry. Both shares meet on
// one register, which takes one entry with both counted.
void ports_bypass_and_move_one_register(Bench& b) {
  if (!needs_both(b)) return;
  const Group store = at(0xf00, {{addi(5, 5, 1)}, access(sd(5, kBase, 0))});
  const Group load = at(0xf20, {{mv(20, 5)}, access(ld(6, kBase, 0)), {add(21, 6, 20)}});
  unsigned both = 0;
  for (unsigned k = 0; k < 12 && !b.failed(); k++) {
    const auto ids = train(b, store, load, 1);
    const DispatchRecord* s = b.dispatched(ids.first);
    const DispatchRecord* l = b.dispatched(ids.second);
    if (!s || !l || !l->out.slot[1].byp_load) continue;
    const unsigned value = s->out.slot[1].rs2.preg;
    std::ostringstream text;
    text << "iteration " << k << ": the move takes p" << l->out.slot[0].rd.preg << " and the load p"
         << l->out.slot[1].rd.preg << ", expected both on the store's data register p" << value;
    b.check(l->out.slot[0].move_elim && l->out.slot[0].rd.preg == value && l->out.slot[1].rd.preg == value,
            text.str());
    both++;
  }
  std::ostringstream text;
  text << both << " load groups bypassed beside a move of the same register, expected at least 6";
  b.check(both >= 6, text.str());

  // One more iteration with no commit. The register of the iteration
  // before keeps its entry, because x20 and x6 still name it.
  scripted(b);
  const auto held = send_all(b, {store, load});
  b.run(3);
  if (b.failed()) return;
  if (held[1].out.slot[1].byp_load) expect_used(b, 2, "a move and a bypass of one register in flight");
}

}  // namespace

void add_port_tests(std::vector<TestCase>& tests) {
  tests.push_back({"ports_one_register_two_names", ports_one_register_two_names, true});
  tests.push_back({"ports_bypass_and_move_one_register", ports_bypass_and_move_one_register, true});
}

}  // namespace rmr
