#include <cstdio>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

constexpr unsigned kBaseReg = 10;  // x10 holds the buffer address
constexpr uint64_t kBuffer = 0x2000;
constexpr unsigned kSweepEnd = 130;  // the predictor's reset sweep
constexpr unsigned kTraining = 12;

Slot op(uint32_t word) { return Slot{word}; }
Slot access(uint32_t word, uint64_t offset) { return Slot{word, false, -1, kBuffer + offset}; }

Slot filler(unsigned index) {
  const unsigned rd = 24 + index % 6;
  return op(add(rd, rd, 1 + index % 4));
}

Group at(uint32_t pc, Group group) {
  for (unsigned i = static_cast<unsigned>(group.size()); i < 6; i++) group.push_back(filler(i + pc / 32));
  for (unsigned i = 0; i < group.size(); i++) group[i].pc = pc + 4 * i;
  return group;
}

Group fillers(uint32_t pc) { return at(pc, {}); }

unsigned distance_index(uint64_t byte_address) {
  const unsigned bits = static_cast<unsigned>(byte_address >> 3) & 0xffff;
  return (bits & 0x3ff) ^ (bits >> 10);
}

unsigned bank(uint64_t offset) { return distance_index(kBuffer + offset) & 1; }

void prepare(Bench& b, unsigned commit_delay) {
  if (b.since_reset() < kSweepEnd) b.run(static_cast<unsigned>(kSweepEnd - b.since_reset()));
  b.fixed_history = 0;
  b.auto_commit = true;
  b.auto_resolve = true;
  b.commit_delay = commit_delay;
}

unsigned predictions(Bench& b) {
  return b.count_events([](const Cycle& c) { return c.events.byp_predicted; });
}

// Confident predictions counted in the cycles in which the named groups
// completed renaming.
unsigned predicted_in(Bench& b, const std::vector<unsigned>& groups) {
  unsigned hits = 0;
  for (unsigned group : groups) {
    const DispatchRecord* record = b.dispatched(group);
    if (!record) continue;
    const uint64_t done = record->cycle - 1;
    hits += b.count_events([&](const Cycle& c) { return c.cycle == done && c.events.byp_predicted; });
  }
  return hits;
}

unsigned dropped_trainings(Bench& b) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    total += c.events.train_dropped;
    return false;
  });
  return total;
}

// Sends the body once per iteration, waits for its dispatch, and commits it
// whole before the next, so no lookup meets a training write.
std::vector<std::vector<unsigned>> run_committed(Bench& b, const std::vector<Group>& body, unsigned iterations) {
  std::vector<std::vector<unsigned>> ids;
  for (unsigned k = 0; k < iterations && !b.failed(); k++) {
    std::vector<unsigned> row;
    for (const Group& group : body) row.push_back(b.send(group));
    ids.push_back(row);
    wait_dispatch(b, row.back());
    commit_everything(b);
    b.run(4);
  }
  b.auto_commit = true;
  b.auto_resolve = true;
  return ids;
}

std::vector<std::vector<unsigned>> run_flowing(Bench& b, const std::vector<Group>& body, unsigned iterations) {
  std::vector<std::vector<unsigned>> ids;
  for (unsigned k = 0; k < iterations && !b.failed(); k++) {
    std::vector<unsigned> row;
    for (const Group& group : body) row.push_back(b.send(group));
    ids.push_back(row);
    wait_dispatch(b, row.back());
  }
  return ids;
}

const DispatchSlot* slot_of(Bench& b, unsigned group, unsigned slot) {
  const DispatchRecord* record = b.dispatched(group);
  return record ? &record->out.slot[slot] : nullptr;
}

// TESTS

// Row 0 holds sd X, ld X, sd Y and sd Z. Commit trains sd Z and drops sd X
// and sd Y, so the youngest dropped store (sd Y) is younger than the load
// and the load takes the barrier register, which the older sd X never set.
// Row 1 holds ld X, which writes X. The next row 0 load then reads row 1's
// entry, one row back, while its true producer is the sd X in its own row.
// No distance is valid for either load, so neither may become confident.
void review5_barrier_older_dropped_store(Bench& b) {
  prepare(b, 12);
  const uint64_t x = 0, y = 16, z = 8;
  b.check(bank(x) != bank(z), "the scripted addresses must put X and Z in different banks");
  const std::vector<Group> body = {
      at(0x1100, {access(sd(5, kBaseReg, 0), x), access(ld(6, kBaseReg, 0), x), access(sd(7, kBaseReg, 16), y),
                  access(sd(8, kBaseReg, 8), z), op(addi(5, 5, 1))}),
      at(0x1120, {access(ld(9, kBaseReg, 0), x), op(add(11, 9, 9))}),
  };
  const unsigned before = predictions(b);
  const auto ids = run_committed(b, body, kTraining);
  b.run(4);
  const unsigned made = predictions(b) - before;
  std::vector<unsigned> first_loads;
  for (const auto& row : ids) first_loads.push_back(row[0]);
  const unsigned row0 = predicted_in(b, first_loads);
  std::ostringstream text;
  text << made << " confident predictions (" << row0 << " of them for the row 0 load) for loads whose every "
       << "actual distance is barred by a dropped sd X older than the load";
  b.check(made == 0, text.str());
  b.drain();
}

// A dropped store sets the barrier at row b. Row b + 37 trains sd X. Row
// b + 42 holds a dropped sd X and a trained sd U, so its request is R rows
// past the barrier and also sets it again. Row b + 43 loads X and reads the
// entry of row b + 37, six rows back, which is older than the new barrier.
// A control loop first runs the same rows without the dropped sd X, where
// the distance of six rows is valid and must be learned.
std::vector<Group> retire_body(uint32_t base, bool dropped) {
  std::vector<Group> body;
  body.push_back(at(base, {access(sd(5, kBaseReg, 40), 40), access(sd(6, kBaseReg, 48), 48)}));
  for (unsigned g = 1; g < 37; g++) body.push_back(fillers(base + 32 * g));
  body.push_back(at(base + 32 * 37, {access(sd(7, kBaseReg, 0), 0), op(addi(7, 7, 1))}));
  for (unsigned g = 38; g < 42; g++) body.push_back(fillers(base + 32 * g));
  if (dropped) {
    body.push_back(at(base + 32 * 42, {access(sd(8, kBaseReg, 0), 0), access(sd(9, kBaseReg, 56), 56),
                                       op(addi(8, 8, 1))}));
  } else {
    body.push_back(at(base + 32 * 42, {op(addi(8, 8, 1)), access(sd(9, kBaseReg, 56), 56)}));
  }
  body.push_back(at(base + 32 * 43, {access(ld(12, kBaseReg, 0), 0), op(add(13, 12, 12))}));
  return body;
}

void review5_barrier_retire_and_set(Bench& b) {
  prepare(b, 10);
  unsigned before = predictions(b);
  run_flowing(b, retire_body(0x2000, false), 8);
  commit_everything(b);
  const unsigned control = predictions(b) - before;
  b.check(control > 0, "the control loop never learned the six-row distance, so the case is not reached");
  b.auto_commit = true;
  b.auto_resolve = true;

  before = predictions(b);
  run_flowing(b, retire_body(0x1200, true), 8);
  commit_everything(b);
  const unsigned made = predictions(b) - before;
  std::ostringstream text;
  text << made << " confident predictions for a load whose only distance is older than a barrier set by the "
       << "request that is R rows past the previous one";
  b.check(made == 0, text.str());
  b.drain();
}

// Row 0 holds sd X and sd Y, so commit trains sd Y and drops sd X. ld Y a
// row later learns its store, and ld X two rows later never learns one.
void review5_youngest_store_trained(Bench& b) {
  prepare(b, 12);
  const std::vector<Group> body = {
      at(0x1300, {access(sd(5, kBaseReg, 0), 0), access(sd(6, kBaseReg, 8), 8), op(addi(5, 5, 1)),
                  op(addi(6, 6, 1))}),
      at(0x1320, {access(ld(7, kBaseReg, 8), 8), op(add(11, 7, 7))}),
      at(0x1340, {access(ld(8, kBaseReg, 0), 0), op(add(12, 8, 8))}),
  };
  const auto ids = run_flowing(b, body, kTraining + 6);
  unsigned from_youngest = 0;
  unsigned dropped_bypassed = 0;
  for (unsigned k = kTraining; k < ids.size(); k++) {
    const DispatchSlot* store = slot_of(b, ids[k][0], 1);
    const DispatchSlot* load_y = slot_of(b, ids[k][1], 0);
    const DispatchSlot* load_x = slot_of(b, ids[k][2], 0);
    if (store && load_y && load_y->byp_load && load_y->rd.preg == store->rs2.preg) from_youngest++;
    if (load_x && load_x->byp_load) dropped_bypassed++;
  }
  std::ostringstream text;
  text << "ld Y bypassed from the trained sd Y in " << from_youngest << " of 6 checked iterations";
  b.check(from_youngest >= 4, text.str());
  b.check(dropped_bypassed == 0, "ld X was bypassed although commit drops its store in every iteration");
  b.drain();
}

// Commits one row in two requests on consecutive cycles: sd X alone, then
// ld X with the rest. The second request's load is the row's oldest
// eligible load, reads the entry the first request wrote a cycle before, and
// learns the store of its own group.
void review5_split_commit_same_row(Bench& b) {
  prepare(b, 1);
  const Group pair = at(0x1400, {op(addi(5, 5, 1)), access(sd(5, kBaseReg, 0), 0), access(ld(6, kBaseReg, 0), 0),
                                 op(add(7, 6, 6))});
  unsigned bypassed = 0;
  for (unsigned k = 0; k < kTraining + 6 && !b.failed(); k++) {
    b.auto_commit = false;
    b.auto_resolve = true;
    const unsigned group = b.send(pair);
    const DispatchRecord record = wait_dispatch(b, group);
    b.run(2);
    b.commit(2);
    b.tick();
    b.commit(4);
    b.tick();
    b.run(8);
    if (k >= kTraining) {
      const DispatchSlot& store = record.out.slot[1];
      const DispatchSlot& load = record.out.slot[2];
      bypassed += load.byp_load && load.rd.preg == store.rs2.preg;
    }
  }
  std::ostringstream text;
  text << "ld X bypassed from the sd X of its group in " << bypassed << " of 6 checked iterations";
  b.check(bypassed >= 4, text.str());
  b.auto_commit = true;
  b.drain();
}

// Row 0 holds sd X and sd Y, so commit drops sd X, and row 1 loads X. The
// two rows commit on consecutive cycles, so the load's request reaches the
// predictor a cycle after the request that moves the barrier.
void review5_barrier_next_request(Bench& b) {
  prepare(b, 12);
  const std::vector<Group> body = {
      at(0x1500, {access(sd(5, kBaseReg, 0), 0), access(sd(6, kBaseReg, 8), 8), op(addi(5, 5, 1))}),
      at(0x1520, {access(ld(7, kBaseReg, 0), 0), op(add(11, 7, 7))}),
  };
  const unsigned before = predictions(b);
  const auto ids = run_flowing(b, body, kTraining + 6);
  commit_everything(b);
  const unsigned made = predictions(b) - before;
  bool back_to_back = false;
  const auto& log = b.commit_log();
  const DispatchRecord* first = b.dispatched(ids.back()[0]);
  for (unsigned i = 1; i < log.size() && first; i++) {
    back_to_back |= log[i - 1].second == first->out.row && log[i].first == log[i - 1].first + 1;
  }
  b.check(back_to_back, "the two rows of the last iteration did not commit on consecutive cycles");
  std::ostringstream text;
  text << made << " confident predictions for ld X, whose store commit drops in the row before";
  b.check(made == 0, text.str());
  b.drain();
}

// Gap rows that store and load other doublewords, so training requests
// arrive in every cycle and the age sweep runs at its slowest.
Group gap_row(unsigned index, unsigned avoid) {
  uint64_t store = 8 * (1 + index % 180);
  uint64_t load = 8 * (1 + (index + 90) % 180);
  while (distance_index(kBuffer + store) == avoid) store += 8;
  while (distance_index(kBuffer + load) == avoid) load += 8;
  const uint32_t pc = 0x4000 + 32 * (index % 4);
  return at(pc, {access(sd(5, kBaseReg, static_cast<int32_t>(store)), store),
                 access(ld(6, kBaseReg, static_cast<int32_t>(load)), load), op(addi(5, 5, 1))});
}

// sd X, then a gap of rows without any access to X's entry, then a load of
// X in slot 1 of a row whose sequence row is 1,023, 1,024 or 1,025 rows past
// the store's. At 1,024 and 1,025 rows an entry left in the table would
// alias to a distance of (0, 0) or (1, 0). The short gap is the control, whose
// true distance of three rows must be learned.
void review5_wrap_gaps(Bench& b) {
  prepare(b, 12);
  const unsigned x_index = distance_index(kBuffer);
  const unsigned gaps[] = {3, 1023, 1024, 1025};
  for (unsigned i = 0; i < 4; i++) {
    if (b.failed()) return;
    const unsigned gap = gaps[i];
    const uint32_t load_pc = 0x3060 + 0x48 * i;  // no table index of the gap rows' loads
    std::vector<unsigned> loads;
    for (unsigned k = 0; k < 8 && !b.failed(); k++) {
      b.send(at(0x2f00, {access(sd(7, kBaseReg, 0), 0), op(addi(7, 7, 1))}));
      for (unsigned g = 1; g < gap; g++) {
        b.send(gap_row(g, x_index));
        if (b.queued() > 8) b.wait_until([&] { return b.queued() <= 4; }, 400, "decode of the gap rows");
      }
      const unsigned load = b.send(at(load_pc, {op(addi(8, 8, 1)), access(ld(9, kBaseReg, 0), 0)}));
      loads.push_back(load);
      wait_dispatch(b, load);
    }
    commit_everything(b);
    b.auto_commit = true;
    b.auto_resolve = true;
    const unsigned made = predicted_in(b, loads);
    std::ostringstream text;
    text << made << " confident predictions for the load of X " << gap << " rows after its store";
    if (gap == 3) {
      b.check(made > 0, "the control load three rows after its store was never predicted");
    } else {
      b.check(made == 0, text.str());
    }
  }
  b.drain();
}

// Ten-row iterations: sd X in row 0, ld X in row 8, and a store in every
// other row. With the other stores going to a few fixed doublewords the
// load learns its distance of eight rows. With every other store going to a
// scattered fresh doubleword, the table fills with entries that the age
// sweep must clear, its clears take the bank write port from store writes,
// and each lost store moves the barrier past the producer of ld X. The
// train_dropped figures count 400 stores and 40 loads in each pass.
void review5_sweep_clears_store_stream(Bench& b) {
  prepare(b, 12);
  const unsigned x_index = distance_index(kBuffer);
  unsigned step = 0;
  auto next_offset = [&](bool stream, unsigned row) {
    if (!stream) return static_cast<uint64_t>(8 * (1 + row));
    uint64_t offset = 8 * (1 + (++step * 613) % 4000);
    while (distance_index(kBuffer + offset) == x_index) offset += 8;
    return offset;
  };
  auto iteration = [&](bool stream, uint32_t base) {
    std::vector<unsigned> loads;
    b.send(at(base, {access(sd(7, kBaseReg, 0), 0), op(addi(7, 7, 1))}));
    for (unsigned row = 1; row < 10; row++) {
      const uint64_t offset = next_offset(stream, row);
      Group group = {access(sd(5, kBaseReg, static_cast<int32_t>(offset & 0x7ff)), offset), op(addi(5, 5, 1))};
      if (row == 8) group.push_back(access(ld(9, kBaseReg, 0), 0));
      const unsigned id = b.send(at(base + 32 * row, group));
      if (row == 8) loads.push_back(id);
    }
    if (b.queued() > 8) b.wait_until([&] { return b.queued() <= 4; }, 400, "decode of the iteration");
    return loads;
  };

  unsigned results[2] = {0, 0};
  for (unsigned pass = 0; pass < 2 && !b.failed(); pass++) {
    const bool stream = pass == 1;
    const uint32_t base = stream ? 0x5000 : 0x6000;
    for (unsigned k = 0; k < 80 && !b.failed(); k++) iteration(stream, base);
    const unsigned dropped_before = dropped_trainings(b);
    std::vector<unsigned> loads;
    for (unsigned k = 0; k < 40 && !b.failed(); k++) {
      const auto ids = iteration(stream, base);
      loads.insert(loads.end(), ids.begin(), ids.end());
    }
    commit_everything(b);
    b.auto_commit = true;
    b.auto_resolve = true;
    results[pass] = predicted_in(b, loads);
    std::printf("FIGURE review5_%s_train_dropped %u\n", stream ? "stream" : "fixed",
                dropped_trainings(b) - dropped_before);
    std::printf("FIGURE review5_%s_predicted_of_40 %u\n", stream ? "stream" : "fixed", results[pass]);
  }
  std::ostringstream text;
  text << "ld X eight rows after sd X was predicted in " << results[0] << " of 40 iterations among stores to fixed "
       << "doublewords and in " << results[1] << " of 40 among stores to fresh ones";
  b.check(results[0] >= 30, text.str() + ", so the control did not learn");
  b.check(results[1] >= 30, text.str());
  b.drain();
}

// Ten-row iterations among stores to fresh doublewords: sd X in row 0, a
// narrower sw X in row 5, which writes X's entry invalid, and ld X in row 8.
// The load never has a valid distance. When the age sweep's clear takes the
// write port from sw X, the lost store must move the barrier past sd X, or
// ld X reads sd X's entry and learns a distance of eight rows.
void displaced_write_barrier(Bench& b, bool forwarded) {
  prepare(b, 12);
  const unsigned x_index = distance_index(kBuffer);
  unsigned step = 0;
  auto next_offset = [&]() {
    // Scattered doublewords, so old entries lie in every word of the table
    uint64_t offset = 8 * (1 + (++step * 613) % 4000);
    while (distance_index(kBuffer + offset) == x_index) offset += 8;
    return offset;
  };
  std::vector<unsigned> loads;
  const unsigned warm = 80;
  const unsigned dropped_before = dropped_trainings(b);
  for (unsigned k = 0; k < warm + 400 && !b.failed(); k++) {
    for (unsigned row = 0; row < 10; row++) {
      const uint32_t pc = 0x7000 + 32 * row;
      if (row == 0) {
        b.send(at(pc, {access(sd(7, kBaseReg, 0), 0), op(addi(7, 7, 1))}));
      } else if (row == 5 && forwarded) {
        b.send(at(pc, {access(fsd(1, kBaseReg, 0), 0), access(fld(2, kBaseReg, 0), 0), op(fadd_d(1, 1, 2))}));
      } else if (row == 5) {
        b.send(at(pc, {access(sw(8, kBaseReg, 0), 0), op(addi(8, 8, 1))}));
      } else if (row == 8) {
        const unsigned id = b.send(at(pc, {access(ld(9, kBaseReg, 0), 0), op(add(11, 9, 9))}));
        if (k >= warm) loads.push_back(id);
      } else {
        const uint64_t offset = next_offset();
        b.send(at(pc, {access(sd(5, kBaseReg, static_cast<int32_t>(offset & 0x7ff)), offset), op(addi(5, 5, 1))}));
      }
    }
    if (b.queued() > 8) b.wait_until([&] { return b.queued() <= 4; }, 400, "decode of the iteration");
  }
  commit_everything(b);
  b.auto_commit = true;
  b.auto_resolve = true;
  const unsigned made = predicted_in(b, loads);
  std::printf("FIGURE review5_displaced_%s_train_dropped %u\n", forwarded ? "forwarded" : "narrow",
              dropped_trainings(b) - dropped_before);
  std::ostringstream text;
  text << made << " confident predictions of ld X in 400 iterations, although "
       << (forwarded ? "fsd X and fld X" : "sw X") << " between it and sd X leave no valid distance";
  b.check(made == 0, text.str());
  b.drain();
}

void review5_displaced_store_barrier(Bench& b) { displaced_write_barrier(b, false); }

// As above with fsd X and fld X in row 5. The fld is forwarded from its own
// fsd, so only the fld writes X, with the FP class, and ld X finds no valid
// distance. When the sweep takes the write port from that fld, the store it
// stands for is lost as well, and the barrier must move past sd X.
void review5_displaced_forwarded_load(Bench& b) { displaced_write_barrier(b, true); }

// One row with ld A, ld B, sd C and sd D, committed whole and alone, with
// A and D in different banks. Commit trains ld A and sd D and drops ld B and
// sd C, so each row adds exactly two to train_dropped.
void review5_row_training_choice(Bench& b) {
  prepare(b, 4);
  b.check(bank(0) != bank(8), "the scripted addresses must put A and D in different banks");
  const Group row = at(0x1600, {access(ld(6, kBaseReg, 0), 0), access(ld(7, kBaseReg, 16), 16),
                                access(sd(8, kBaseReg, 24), 24), access(sd(9, kBaseReg, 8), 8), op(addi(8, 8, 1))});
  const unsigned before = dropped_trainings(b);
  run_committed(b, {row}, 10);
  b.run(8);
  const unsigned dropped = dropped_trainings(b) - before;
  std::ostringstream text;
  text << "train_dropped rose by " << dropped << " over ten rows that each drop one load and one store";
  b.check(dropped == 20, text.str());
  b.drain();
}

}  // namespace

void add_review5_tests(std::vector<TestCase>& tests) {
  tests.push_back({"review5_barrier_older_dropped_store", review5_barrier_older_dropped_store, true});
  tests.push_back({"review5_barrier_retire_and_set", review5_barrier_retire_and_set, true});
  tests.push_back({"review5_youngest_store_trained", review5_youngest_store_trained, true});
  tests.push_back({"review5_split_commit_same_row", review5_split_commit_same_row, true});
  tests.push_back({"review5_barrier_next_request", review5_barrier_next_request, true});
  tests.push_back({"review5_wrap_gaps", review5_wrap_gaps, true});
  tests.push_back({"review5_sweep_clears_store_stream", review5_sweep_clears_store_stream, true});
  tests.push_back({"review5_displaced_store_barrier", review5_displaced_store_barrier, true});
  tests.push_back({"review5_displaced_forwarded_load", review5_displaced_forwarded_load, true});
  tests.push_back({"review5_row_training_choice", review5_row_training_choice, true});
}

}  // namespace rmr
