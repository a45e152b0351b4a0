#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_isa.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

constexpr uint32_t mv(uint32_t rd, uint32_t rs) { return addi(rd, rs, 0); }
constexpr uint32_t fmv(uint32_t rd, uint32_t rs) { return fsgnj_d(rd, rs, rs); }

void scripted(Bench& b) {
  b.auto_commit = false;
  b.auto_resolve = false;
}

bool needs_sharing(Bench& b) {
  b.check(b.cfg().movelim, "this test needs a build with move elimination");
  return b.cfg().movelim;
}

unsigned sum_between(const Bench& b, unsigned Events::*field, uint64_t after, uint64_t upto) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    if (c.cycle > after && c.cycle <= upto) total += c.events.*field;
    return false;
  });
  return total;
}

unsigned sum_all(const Bench& b, unsigned Events::*field) { return sum_between(b, field, 0, UINT64_MAX); }

std::string slot_name(const DispatchRecord& d, unsigned slot) {
  return "row " + std::to_string(d.out.row) + " slot " + std::to_string(slot);
}

void expect_rd(Bench& b, const DispatchRecord& d, unsigned slot, bool eliminated, unsigned preg) {
  const DispatchSlot& s = d.out.slot[slot];
  std::ostringstream text;
  text << slot_name(d, slot) << ": expected " << (eliminated ? "an eliminated move onto" : "rd") << " p" << preg
       << ", seen move_elim " << s.move_elim << " rd p" << s.rd.preg;
  b.check(s.rd.valid && s.move_elim == eliminated && s.rd.preg == preg, text.str());
}

void expect_share_used(Bench& b, unsigned used, const std::string& what) {
  std::ostringstream text;
  text << what << ": expected share_used " << used << ", seen " << b.last().status.share_used;
  b.check(b.last().status.share_used == used, text.str());
}

// Allocation order, kept beside the model: each slot's sources and
// destination follow from the map the test keeps, and a destination that is
// not an eliminated move takes the next register of a list the test keeps in
// step from reset.
class ExpectedRename {
 public:
  explicit ExpectedRename(const Config& cfg) : cfg_(cfg) {
    for (unsigned i = 0; i < 32; i++) fp_map_[i] = i;
  }

  void follow(Bench& b, const Group& group, const DispatchRecord& d) {
    for (unsigned i = 0; i < group.size(); i++) {
      const UopClass u = classify(cfg_, group[i].insn);
      const DispatchSlot& s = d.out.slot[i];
      const Operand* source[3] = {&s.rs1, &s.rs2, &s.rs3};
      for (unsigned j = 0; j < 3; j++) {
        if (!u.src[j].valid) continue;
        const unsigned want = u.src[j].fp ? fp_map_[u.src[j].arch] : int_map_[u.src[j].arch];
        std::ostringstream text;
        text << slot_name(d, i) << " source " << j << ": expected p" << want << ", seen p" << source[j]->preg;
        b.check(source[j]->preg == want, text.str());
      }
      if (!u.rd.valid) continue;
      unsigned preg = 0;
      const bool eliminated = cfg_.movelim && u.move;
      if (eliminated) {
        const bool second = u.src[0].valid && !u.src[0].fp && u.src[0].arch == 0;
        const RegRef& from = u.src[second ? 1 : 0];
        preg = from.fp ? fp_map_[from.arch] : int_map_[from.arch];
      } else if (!u.zero_idiom) {
        preg = u.rd.fp ? next_fp_++ : next_int_++;
      }
      expect_rd(b, d, i, eliminated, preg);
      (u.rd.fp ? fp_map_ : int_map_)[u.rd.arch] = preg;
    }
  }

  unsigned int_reg(unsigned arch) const { return int_map_[arch]; }
  unsigned fp_reg(unsigned arch) const { return fp_map_[arch]; }

 private:
  Config cfg_;
  std::array<unsigned, 32> int_map_{};
  std::array<unsigned, 32> fp_map_{};
  unsigned next_int_ = 1;
  unsigned next_fp_ = 32;
};

// After a drain each list holds exactly its free registers, so the next
// allocations of the class hand each of them out once, before any register
// released later.
void expect_released_once(Bench& b, bool fp, const std::vector<unsigned>& registers, const std::string& what) {
  const Config& cfg = b.cfg();
  b.drain();
  if (b.failed()) return;
  const unsigned free = fp ? cfg.fp_phys - cfg.fp_arch : cfg.int_phys - cfg.int_arch;
  std::vector<Group> groups;
  for (unsigned n = 0; n < free; n++) {
    if (n % cfg.width == 0) groups.emplace_back();
    const unsigned rd = fp ? n % cfg.fp_arch : 1 + n % (cfg.int_arch - 1);
    groups.back().push_back({fp ? fadd_d(rd, rd, rd) : addi(rd, rd, 1)});
  }
  const auto records = send_all(b, groups);
  if (b.failed()) return;
  std::map<unsigned, unsigned> seen;
  for (const DispatchRecord& d : records) {
    for (unsigned i = 0; i < cfg.width; i++) {
      if (d.out.slot[i].valid) seen[d.out.slot[i].rd.preg]++;
    }
  }
  std::ostringstream text;
  text << what << ": " << free << " allocations after the drain handed out " << seen.size() << " registers";
  b.check(seen.size() == free, text.str());
  for (unsigned preg : registers) {
    std::ostringstream once;
    once << what << ": " << (fp ? "FP" : "integer") << " p" << preg << " was handed out " << seen[preg]
         << " times by the allocations after the drain, expected once";
    b.check(seen[preg] == 1, once.str());
  }
}

// Waits until every group sent has been dispatched.
void settle(Bench& b) {
  b.wait_until([&] { return !b.queued() && !b.last().dispatch_valid; }, 400, "dispatch of every group");
  b.run(3);
}

// TESTS

void share_chain_past_saturation(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const unsigned limit = (1u << b.cfg().counter_bits) - 1;
  const Group g0 = {{addi(1, 0, 5)}};
  const Group g1 = {{mv(2, 1)}, {mv(3, 1)}, {mv(4, 1)}, {mv(5, 1)}, {mv(6, 1)}, {mv(7, 1)}};
  const Group g2 = {{mv(8, 1)}, {mv(9, 1)}, {add(20, 21, 22)}, {mv(25, 20)}};
  const Group g3 = {{mv(10, 1)}, {add(23, 1, 1)}};
  const Group g4 = {{add(24, 2, 3)}, {mv(11, 1)}};
  const Group g5 = {{mv(26, 1)}};
  const auto d = send_all(b, {g0, g1, g2, g3, g4, g5});
  settle(b);
  if (b.failed()) return;
  const unsigned p = d[0].out.slot[0].rd.preg;

  // Moves 1 to 7 share p, the 8th is declined and takes the list head. The
  // decline moves the add to the next register in the same cycle, and the
  // move after it must share that register, not the one its offer named.
  for (unsigned i = 0; i < 6; i++) expect_rd(b, d[1], i, true, p);
  expect_rd(b, d[2], 0, true, p);
  b.check(limit == 7, "the counter limit of this build is not 7");
  expect_rd(b, d[2], 1, false, p + 1);
  expect_rd(b, d[2], 2, false, p + 2);
  expect_rd(b, d[2], 3, true, p + 2);
  std::ostringstream no_cost;
  no_cost << "the declined group was dispatched in cycle " << d[2].cycle << ", expected back to back at "
          << d[1].cycle + 1;
  b.check(d[2].cycle == d[1].cycle + 1, no_cost.str());

  // Every later move from p finds the entry at the limit and is declined by
  // the buffer in the cycle its group completes.
  expect_rd(b, d[3], 0, false, p + 3);
  expect_rd(b, d[4], 1, false, p + 6);
  expect_rd(b, d[5], 0, false, p + 7);
  const unsigned declined = sum_all(b, &Events::decline_saturated);
  std::ostringstream decline;
  decline << "expected four declines for saturation, seen " << declined << " and "
          << sum_all(b, &Events::decline_full) << " for a full buffer";
  b.check(declined == 4 && sum_all(b, &Events::decline_full) == 0, decline.str());
  b.check(d[3].cycle == d[2].cycle + 1, "the decline of the move from p at the limit cost a cycle");
  b.check(d[4].cycle == d[3].cycle + 1 && d[5].cycle == d[4].cycle + 1,
          "the groups after the declines were not dispatched back to back");
  b.check(sum_all(b, &Events::move_eliminated) == 8, "expected eight eliminated moves");
  expect_share_used(b, 2, "with p and the add's register shared");

  // Eight mappings stay live after every commit, so p stays at the limit
  commit_everything(b);
  DispatchRecord after = wait_dispatch(b, b.send({{mv(12, 1)}}));
  settle(b);
  b.check(!after.out.slot[0].move_elim, "a ninth live mapping of p was made");

  // An overwrite of x2 commits and a trim brings p below the limit
  wait_dispatch(b, b.send({{addi(2, 2, 1)}}));
  commit_everything(b);
  b.run(4);
  const unsigned trims = b.count_events([](const Cycle& c) { return c.events.trim; });
  b.check(trims >= 1, "no trim after a mapping of p was overwritten and committed");
  after = wait_dispatch(b, b.send({{mv(13, 1)}}));
  settle(b);
  expect_rd(b, after, 0, true, p);
}

void share_restore_between_move_and_redefinition(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const bool sharing = cfg.movelim;

  // Snapshot between the move and the redefinition of its source
  const DispatchRecord define = wait_dispatch(b, b.send({{addi(1, 0, 5)}}));
  commit_everything(b);
  auto d = send_all(b, {{{mv(2, 1)}}, {{bne(5, 6, 64), true}}, {{addi(1, 1, 1)}, {mv(3, 1)}, {mv(4, 2)}}});
  settle(b);
  if (b.failed()) return;
  const unsigned p = define.out.slot[0].rd.preg;
  b.check(d[1].out.slot[0].snap_valid, "the branch took no snapshot");
  if (sharing) expect_rd(b, d[0], 0, true, p);
  b.resolve(0, d[1].out.row, 0, true);
  observe_recovery(b);
  auto probe = wait_dispatch(b, b.send({{add(20, 1, 2)}, {add(21, 3, 4)}}));
  settle(b);
  b.check(probe.out.slot[0].rs1.preg == p && probe.out.slot[0].rs2.preg == d[0].out.slot[0].rd.preg,
          "x1 and x2 do not read their mappings from before the branch");
  b.check(probe.out.slot[0].rs2.preg == (sharing ? p : d[0].out.slot[0].rd.preg), "x2 does not read the move");
  b.check(probe.out.slot[1].rs1.preg == 0 && probe.out.slot[1].rs2.preg == 0,
          "x3 and x4 do not read p0 after the restore");
  if (sharing) {
    b.run(2);
    expect_share_used(b, 1, "after the restore with the move kept");
  }
  std::vector<unsigned> check = {p};
  if (!sharing) check.push_back(d[0].out.slot[0].rd.preg);
  expect_released_once(b, false, check, "move kept by a restore, committed nothing");
  if (b.failed()) return;

  // The redefinition is older than the snapshot and reaches C2 in the cycle
  // the mispredict is accepted, so the restore leaves committed equal to
  // referenced before any trim
  scripted(b);
  const DispatchRecord source = wait_dispatch(b, b.send({{addi(1, 0, 9)}, {add(21, 3, 4)}}));
  commit_everything(b);
  d = send_all(b, {{{mv(2, 1)}}, {{addi(1, 1, 1)}}, {{bne(5, 6, 64), true}}, {{mv(3, 2)}, {mv(4, 2)}, {add(5, 2, 2)}}});
  settle(b);
  if (b.failed()) return;
  const unsigned q = source.out.slot[0].rd.preg;
  const unsigned move_reg = d[0].out.slot[0].rd.preg;
  if (sharing) {
    expect_rd(b, d[0], 0, true, q);
    expect_rd(b, d[3], 0, true, q);
    expect_rd(b, d[3], 1, true, q);
  }
  b.commit(1);
  b.tick();
  const uint64_t t = b.now();
  b.commit(1);
  b.tick();
  b.tick();
  b.resolve(0, d[2].out.row, 0, true);
  observe_recovery(b);
  b.check(b.count_events([&](const Cycle& c) { return c.cycle == t + 2 && c.resolve_fire[0]; }) == 1,
          "the mispredict was not accepted in the C2 cycle of the redefinition");
  probe = wait_dispatch(b, b.send({{add(20, 2, 2)}, {add(21, 3, 4)}}));
  settle(b);
  b.check(probe.out.slot[0].rs1.preg == move_reg, "x2 does not read the committed move after the restore");
  b.check(probe.out.slot[1].rs1.preg == source.out.slot[1].rs1.preg &&
              probe.out.slot[1].rs2.preg == source.out.slot[1].rs2.preg,
          "x3 and x4 do not read their mappings from before the branch");

  // Trims then take the entry down to referenced zero, with x2 still on q
  if (sharing) expect_share_used(b, 0, "after the restore to committed equal to referenced and the trim");
  check = {q};
  if (!sharing) check.push_back(move_reg);
  expect_released_once(b, false, check, "restore to committed equal to referenced");
}

void share_exception_buffer_full(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const Config& cfg = b.cfg();
  const unsigned entries = cfg.share_entries;
  const unsigned rows = (entries + 3) / 3;
  std::vector<Group> groups;
  for (unsigned g = 0; g < rows; g++) {
    groups.push_back({{addi(1, 1, 1)}, {mv(2, 1)}, {addi(1, 1, 1)}, {mv(3, 1)}, {addi(1, 1, 1)}, {mv(4, 1)}});
  }
  const auto d = send_all(b, groups);
  settle(b);
  if (b.failed()) return;

  // Every move until the buffer is full shares its own register
  unsigned eliminated = 0;
  for (unsigned g = 0; g < rows; g++) {
    for (unsigned i = 1; i < 6; i += 2) {
      const bool expected = eliminated < entries;
      expect_rd(b, d[g], i, expected, expected ? d[g].out.slot[i - 1].rd.preg : d[g].out.slot[i].rd.preg);
      eliminated += expected;
    }
  }
  expect_share_used(b, entries, "with the buffer full");
  const unsigned full = sum_all(b, &Events::decline_full);
  b.check(full == rows * 3 - entries, "the moves past a full buffer were not declined for a full buffer");

  // Exception on the oldest µop, with every entry in use
  const uint64_t t = b.now();
  b.exception();
  const RecoveryTiming timing = observe_recovery(b);
  std::ostringstream text;
  text << "exception in cycle " << t << " over " << rows << " rows of shares: expected decode_ready at "
       << t + 2 + rows << ", seen " << timing.ready_high;
  b.check(timing.ready_high == t + 2 + rows, text.str());
  b.run(2);
  expect_share_used(b, 0, "after the exception");
  b.check(b.last().status.int_free == cfg.int_phys - 1, "the exception did not give back every integer register");

  const auto next = send_all(b, {{{addi(1, 0, 3)}, {mv(2, 1)}}});
  settle(b);
  expect_rd(b, next[0], 1, true, next[0].out.slot[0].rd.preg);
}

void share_fsgnj_s_no_move(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const Group group = {{fsgnj_s(3, 4, 4)}, {fmv(5, 6)},        {fsgnj_d(7, 8, 9)},
                       {fsgnjn_d(10, 11, 11)}, {fmv(12, 0)}, {fadd_d(13, 5, 12)}};
  ExpectedRename expected(cfg);
  const DispatchRecord d = wait_dispatch(b, b.send(group));
  settle(b);
  if (b.failed()) return;
  expected.follow(b, group, d);
  b.check(!d.out.slot[0].move_elim, "fsgnj.s was eliminated");
  const unsigned eligible = sum_all(b, &Events::move_eligible);
  b.check(eligible == 2, "expected two eligible moves (fsgnj.d with equal sources), seen " + std::to_string(eligible));
  const unsigned eliminated = sum_all(b, &Events::move_eliminated);
  b.check(eliminated == (cfg.movelim ? 2u : 0u), "move_eliminated does not count the two fsgnj.d moves");

  // FP p0 is an ordinary register, shared like any other
  if (cfg.movelim) expect_share_used(b, 2, "with FP p6 and FP p0 shared");
  std::vector<unsigned> check = {0, 6};
  if (!cfg.movelim) check = {d.out.slot[1].rd.preg, d.out.slot[4].rd.preg};
  expect_released_once(b, true, check, "shared FP registers");
}

void share_chains(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  ExpectedRename expected(cfg);
  const std::vector<Group> groups = {
      {{addi(1, 0, 9)}},
      {{mv(2, 1)}, {mv(3, 2)}, {mv(4, 3)}, {add(5, 4, 4)}, {mv(6, 5)}, {or_(7, 0, 6)}},
      {{mv(8, 7)}, {add(9, 0, 4)}, {add(10, 9, 8)}, {or_(11, 10, 0)}, {mv(12, 11)}, {addi(13, 12, 1)}},
      {{add(14, 12, 9)}, {fmv(1, 2)}, {fmv(3, 1)}, {fadd_d(4, 3, 1)}, {fmv(5, 4)}},
      {{fmv(6, 5)}, {fmv(7, 3)}, {mv(15, 13)}, {add(16, 15, 8)}}};

  // Back to back, so each group reads through the one completing before it
  const auto d = send_all(b, groups);
  settle(b);
  if (b.failed()) return;
  for (unsigned g = 1; g < groups.size(); g++) {
    b.check(d[g].cycle == d[g - 1].cycle + 1, "the chained groups were not renamed back to back");
  }
  for (unsigned g = 0; g < groups.size(); g++) expected.follow(b, groups[g], d[g]);
  if (cfg.movelim) {
    const unsigned p = d[0].out.slot[0].rd.preg;
    b.check(expected.int_reg(9) == p && expected.int_reg(4) == p, "the chain from x1 does not end on its register");
    expect_share_used(b, 6, "with six registers shared by the chains");
  }
  const unsigned eliminated = sum_all(b, &Events::move_eliminated);
  b.check(eliminated == (cfg.movelim ? 15u : 0u), "expected 15 eliminated moves, seen " + std::to_string(eliminated));
  b.check(sum_all(b, &Events::move_eligible) == 15, "expected 15 eligible moves");
}

void share_move_from_p0(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  ExpectedRename expected(cfg);
  std::vector<Group> groups = {{{mv(6, 5)}, {addi(7, 0, 0)}, {mv(8, 7)}, {add(9, 0, 0)}, {or_(10, 9, 0)}, {mv(11, 6)}}};
  for (unsigned g = 0; g < 3; g++) {
    Group group;
    for (unsigned i = 0; i < 6; i++) group.push_back({mv(12 + (g * 6 + i) % 19, 5)});
    groups.push_back(group);
  }
  groups.push_back({{add(20, 6, 11)}, {mv(21, 20)}, {mv(22, 10)}});
  const auto d = send_all(b, groups);
  settle(b);
  if (b.failed()) return;
  for (unsigned g = 0; g < groups.size(); g++) expected.follow(b, groups[g], d[g]);

  // Past any counter limit, with no entry and no decline
  const unsigned moves = 4 + 18 + 2;
  const unsigned eliminated = sum_all(b, &Events::move_eliminated);
  b.check(eliminated == (cfg.movelim ? moves : 0u),
          "expected " + std::to_string(moves) + " eliminated moves, seen " + std::to_string(eliminated));
  const unsigned declines = sum_all(b, &Events::decline_saturated) + sum_all(b, &Events::decline_full) +
                            sum_all(b, &Events::decline_ports);
  b.check(declines == 0, "a move from p0 was declined");
  if (cfg.movelim) expect_share_used(b, 1, "with only the register of x20 shared");
}

void share_decline_replay(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const Config& cfg = b.cfg();

  // Seven shares of x1, then fill the integer list to a single register
  std::vector<Group> groups = {{{addi(1, 0, 5)}},
                               {{mv(2, 1)}, {mv(3, 1)}, {mv(4, 1)}, {mv(5, 1)}, {mv(6, 1)}, {mv(7, 1)}},
                               {{mv(8, 1)}, alu_group(cfg, 30, 1)[0]}};
  unsigned allocated = 2;
  const unsigned target = cfg.int_phys - 2;
  for (unsigned g = 0; allocated < target; g++) {
    Group group;
    for (unsigned i = 0; i < cfg.width && allocated < target; i++, allocated++) {
      group.push_back({add(10 + (g * 6 + i) % 22, 9, 9)});
    }
    groups.push_back(group);
  }
  const auto filled = send_all(b, groups);
  settle(b);
  if (b.failed()) return;
  b.check(b.last().status.int_free == 1, "the integer list was not filled to one register");

  // A group waits in the dispatch register while the one with the 8th move waits in R2
  b.dispatch_ready = false;
  const unsigned held = b.send({{sd(1, 2, 0)}});
  const unsigned declined = b.send({{mv(9, 1)}, {add(11, 9, 9)}});
  b.run(8);
  const uint64_t release = b.now();
  b.check(b.dispatched(declined) == nullptr, "the group behind a full dispatch register was dispatched");
  b.check(b.count_events([&](const Cycle& c) { return c.events.stall_dispatch && c.cycle > release - 4; }) > 0,
          "stall_dispatch was not raised with the dispatch register full");

  // Dispatch frees the register, and the group needs a register for its add
  // and a spare for its offered share, one more than the list holds
  b.dispatch_ready = true;
  b.run(8);
  if (b.failed()) return;
  b.check(b.dispatched(held) && b.dispatched(held)->cycle == release, "the held group was not dispatched");
  b.check(b.dispatched(declined) == nullptr, "the group completed without a spare for its offered share");
  std::ostringstream seen;
  b.count_events([&](const Cycle& c) {
    if (c.events.decline_saturated || c.events.decline_full || c.events.decline_ports) {
      seen << " cycle " << c.cycle << " decline " << c.events.decline_saturated << "/" << c.events.decline_full
           << "/" << c.events.decline_ports << ";";
    }
    return false;
  });
  // Offers made while the group waits have no effect
  b.check(b.count_events([&](const Cycle& c) { return c.events.decline_saturated > 0; }) == 0,
          "a share was declined while its group waited in R2; seen" + seen.str());
  b.check(b.count_events([&](const Cycle& c) { return c.events.stall_int_regs && c.cycle > release + 1; }) > 0,
          "stall_int_regs was not raised for the spare of the offered share");

  // Commits release registers and the replay goes through
  b.auto_commit = true;
  const DispatchRecord d = wait_dispatch(b, b.send({{add(12, 1, 1)}}));
  settle(b);
  const DispatchRecord* replay = b.dispatched(declined);
  b.check(replay != nullptr, "the declined group was never dispatched");
  if (!replay) return;
  expect_rd(b, *replay, 0, false, cfg.int_phys - 1);
  b.check(replay->out.slot[1].rs1.preg == cfg.int_phys - 1, "the consumer does not read the declined move's register");
  b.check(sum_all(b, &Events::decline_saturated) == 1, "not exactly one decline");
  b.check(b.count_events([&](const Cycle& c) { return c.events.decline_saturated == 1 && c.cycle == replay->cycle - 1; }) == 1,
          "the decline was not counted in the cycle the group completed");
  b.check(d.out.slot[0].rd.preg != cfg.int_phys - 1, "the last register was handed out twice");
  b.check(filled[2].out.slot[0].move_elim, "the seventh move was not eliminated");
}

void share_capture_beside_free(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);

  // x1 and x2 share p with committed 0, so no trim can take the entry, and
  // one commit then overwrites both mappings
  auto d = send_all(b, {{{addi(1, 0, 5)}}, {{mv(2, 1)}}});
  commit_everything(b);
  const unsigned p = d[0].out.slot[0].rd.preg;
  expect_rd(b, d[1], 0, true, p);
  wait_dispatch(b, b.send({{addi(1, 1, 1)}, {addi(2, 2, 1)}}));
  settle(b);
  expect_share_used(b, 1, "with x1 and x2 sharing p");

  // A filler waits in the dispatch register and the branch group in R2
  b.dispatch_ready = false;
  const unsigned filler = b.send({{sd(5, 6, 0)}});
  const unsigned branch = b.send({{bne(5, 6, 64), true}, {add(7, 8, 9)}});
  b.run(6);
  if (b.failed()) return;
  b.check(b.dispatched(branch) == nullptr && b.last().dispatch_valid, "the branch group is not waiting in R2");

  // The commit that frees p's entry reaches C2 in the cycle the snapshot is taken
  const uint64_t t = b.now();
  b.commit(2);
  b.tick();
  b.tick();
  b.dispatch_ready = true;
  b.tick();
  const DispatchRecord taken = wait_dispatch(b, branch);
  b.run(2);
  if (b.failed()) return;
  std::ostringstream text;
  text << "commit in cycle " << t << ": expected the snapshot taken in cycle " << t + 2 << ", seen the group dispatched"
       << " in " << taken.cycle;
  b.check(taken.cycle == t + 3 && taken.out.slot[0].snap_valid, text.str());
  b.check(b.count_events([&](const Cycle& c) { return c.cycle == t + 2 && c.events.snap_taken; }) == 1,
          "no snap_taken in the cycle of the free");
  b.check(b.dispatched(filler) != nullptr, "the filler was not dispatched");

  // A younger share takes the freed entry, and the restore must not revive it
  d = send_all(b, {{{addi(3, 0, 7)}, {mv(4, 3)}}});
  settle(b);
  expect_rd(b, d[0], 1, true, d[0].out.slot[0].rd.preg);
  expect_share_used(b, 1, "with the younger share");
  b.resolve(0, taken.out.row, 0, true);
  observe_recovery(b);
  b.run(3);
  expect_share_used(b, 0, "after restoring the snapshot taken beside the free");

  // A stale entry for the younger share's register would keep it from being
  // released once the drain reallocates and overwrites it, which the drain
  // at the end of the test shows
  expect_released_once(b, false, {p}, "entry freed beside a snapshot capture");
}

void share_exception_mid_walk(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const DispatchRecord define = wait_dispatch(b, b.send({{addi(1, 0, 5)}}));
  commit_everything(b);
  if (b.failed()) return;
  const unsigned p = define.out.slot[0].rd.preg;

  // Row A shares p and faults, branch row B walks back over two rows of shares
  const auto d = send_all(b, {{{mv(2, 1)}, {ld(5, 6, 0)}, {add(7, 8, 9)}},
                              {{bne(5, 6, 64)}, {add(10, 11, 12)}},
                              alu_group(cfg, 3),
                              {{mv(3, 1)}, {add(13, 14, 15)}},
                              {{mv(4, 1)}, {add(16, 17, 18)}}});
  settle(b);
  if (b.failed()) return;
  if (cfg.movelim) {
    for (unsigned g : {0u, 3u, 4u}) expect_rd(b, d[g], 0, true, p);
  }

  // The move commits during the walk, and the load faults after it
  const uint64_t t = b.now();
  const uint64_t take_over = t + 2;
  b.resolve(0, d[1].out.row, 0, true);
  const RecoveryTiming timing = observe_recovery(b, [&](uint64_t cycle) {
    if (cycle == t + 1) b.commit(1);
    if (cycle == take_over) b.exception();
  });
  if (b.failed()) return;
  b.check(b.count_events([&](const Cycle& c) {
            return c.cycle == take_over && c.flush_fire && c.flush.row == d[0].out.row && c.flush.slot == 1;
          }) == 1,
          "the exception was not taken at the load");

  // Rows the walk has not undone and whose group shared p are walked once
  const unsigned walked = walks_between(b, t, take_over);
  b.check(walked >= 1 && walked < 4, "the exception did not arrive in mid-walk, after " + std::to_string(walked) +
                                         " walk cycles");
  unsigned rows = 0;
  if (cfg.movelim) rows = 1 + (walked < 2) + (walked < 1);
  const uint64_t copy = take_over + 2;
  std::ostringstream text;
  text << "exception in cycle " << take_over << " after " << walked << " walk cycles, commit in flight: expected "
       << "decode_ready at " << copy + 1 + rows << " after " << rows << " rows of shares, seen " << timing.ready_high;
  b.check(timing.ready_high == copy + 1 + rows, text.str());

  // x1 and x2 still share p, and x3 and x4 read their architectural p0
  const DispatchRecord probe = wait_dispatch(b, b.send({{add(20, 1, 2)}, {add(21, 3, 4)}}));
  settle(b);
  b.check(probe.out.slot[0].rs1.preg == p && probe.out.slot[0].rs2.preg == d[0].out.slot[0].rd.preg,
          "x1 and x2 do not read their architectural mappings");
  b.check(probe.out.slot[1].rs1.preg == 0 && probe.out.slot[1].rs2.preg == 0, "x3 and x4 do not read p0");
  if (cfg.movelim) expect_share_used(b, 1, "after the exception, with x1 and x2 sharing p");
  std::vector<unsigned> check = {p};
  if (!cfg.movelim) check.push_back(d[0].out.slot[0].rd.preg);
  expect_released_once(b, false, check, "register shared across an exception in mid-walk");
}

void share_exception_walk_timing(Bench& b) {
  scripted(b);
  const Config& cfg = b.cfg();
  const DispatchRecord define = wait_dispatch(b, b.send({{addi(1, 0, 5)}}));
  commit_everything(b);
  if (b.failed()) return;

  struct Case {
    const char* what;
    std::vector<Group> groups;
    unsigned share_rows;
    bool commit_with_exception;
  };
  const std::vector<Case> cases = {
      {"rows without shares", {alu_group(cfg, 1), alu_group(cfg, 2), alu_group(cfg, 3)}, 0, false},
      {"two rows of shares among four",
       {{{mv(2, 1)}, {add(9, 9, 9)}}, alu_group(cfg, 20), {{add(10, 10, 10)}, {mv(3, 1)}}, {{mv(4, 5)}}},
       2,
       false},
      {"rows of moves from p0 only", {{{mv(2, 5)}, {mv(3, 0)}}, {{or_(4, 0, 6)}}}, 0, false},
      {"three rows of shares with a commit in flight",
       {{{add(11, 11, 11)}, {mv(2, 1)}}, {{mv(3, 1)}}, {{fmv(1, 2)}}, alu_group(cfg, 5)},
       3,
       true},
  };
  for (const Case& k : cases) {
    send_all(b, k.groups);
    settle(b);
    if (b.failed()) return;
    const uint64_t t = b.now();
    if (k.commit_with_exception) b.commit(1);
    b.exception();
    const RecoveryTiming timing = observe_recovery(b);
    const unsigned rows = cfg.movelim ? k.share_rows : 0;
    const uint64_t copy = k.commit_with_exception ? t + 3 : t + 1;
    std::ostringstream text;
    text << k.what << ": exception in cycle " << t << ", expected decode_ready at " << copy + 1 + rows << " after "
         << rows << " rows of shares, seen " << timing.ready_high << " (walk_cycle " << timing.walk_cycles << ")";
    b.check(timing.ready_high == copy + 1 + rows, text.str());
    std::printf("%s: %u walk_cycle events for %u rows of shares\n", k.what, timing.walk_cycles, rows);
    b.run(2);
    expect_share_used(b, 0, std::string(k.what) + ", after the exception");
    commit_everything(b);
  }
  const DispatchRecord probe = wait_dispatch(b, b.send({{add(20, 1, 2)}}));
  settle(b);
  b.check(probe.out.slot[0].rs1.preg == define.out.slot[0].rd.preg && probe.out.slot[0].rs2.preg == 0,
          "the exceptions changed the architectural map");
}

void share_reset_mid_traffic(Bench& b) {
  const Config& cfg = b.cfg();
  b.auto_commit = true;
  b.auto_resolve = false;
  for (unsigned i = 0; i < 30; i++) {
    Group group = alu_group(cfg, i, 3);
    group.push_back({mv(1 + i % 7, 8 + i % 5)});
    group.push_back({mv(20 + i % 5, 1 + (i + 3) % 7)});
    group.push_back({i % 3 ? add(9, 9, 1) : bne(5, 6, 64), i % 2 == 0});
    b.send(group);
  }
  b.run(20);
  if (b.failed()) return;
  if (cfg.movelim) {
    b.check(b.last().status.share_used > 0, "no share in flight before the reset");
    b.check(sum_all(b, &Events::move_eliminated) > 0, "no move eliminated before the reset");
  }

  // A group offered through reset transfers in the first cycle after it
  b.clear_queue();
  const unsigned first = b.send({{mv(6, 5)}, {addi(1, 0, 1)}, {mv(2, 1)}, {fmv(3, 4)}, {mv(7, 2)}});
  b.reset(3);
  const uint64_t released = b.now();
  b.run(2);
  if (b.failed()) return;
  std::ostringstream text;
  text << "group offered through reset, released in cycle " << released << ": expected at decode in cycle "
       << released + 1 << ", seen " << b.decode_fire_cycle(first);
  b.check(b.decode_fire_cycle(first) == released + 1, text.str());
  expect_share_used(b, 0, "in the first cycles after reset");
  b.check(b.last().status.int_free == cfg.int_phys - 1, "the integer list is not full after reset");
  const DispatchRecord d = wait_dispatch(b, first);
  b.check(d.out.row == 0, "the first group after reset does not take row 0");
  expect_rd(b, d, 0, cfg.movelim, cfg.movelim ? 0 : 1);
  const unsigned x1 = cfg.movelim ? 1 : 2;
  expect_rd(b, d, 1, false, x1);
  expect_rd(b, d, 2, cfg.movelim, cfg.movelim ? x1 : 3);
  if (cfg.movelim) {
    expect_rd(b, d, 3, true, 4);
    expect_rd(b, d, 4, true, x1);
  }

  b.auto_resolve = true;
  for (unsigned i = 0; i < 20; i++) {
    Group group = alu_group(cfg, i, 4);
    group.push_back({mv(1 + i % 7, 2 + i % 9)});
    group.push_back({bne(5, 6, 64), true});
    b.send(group);
  }
  b.wait_until([&] { return !b.queued(); }, 600, "traffic after reset");
}

void share_trim_then_squash(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);

  // x1 is overwritten and committed after one share, with a second share in flight
  const auto d = send_all(b, {{{addi(1, 0, 5)}}, {{mv(2, 1)}}, {{addi(1, 1, 1)}}, {{bne(5, 6, 64), true}},
                              {{mv(3, 2)}, {add(4, 3, 3)}}});
  settle(b);
  if (b.failed()) return;
  const unsigned p = d[0].out.slot[0].rd.preg;
  expect_rd(b, d[1], 0, true, p);
  expect_rd(b, d[4], 0, true, p);
  b.check(d[3].out.slot[0].snap_valid, "the branch took no snapshot");
  const uint64_t before = b.now();
  for (unsigned i = 0; i < 3; i++) {
    b.commit(1);
    b.tick();
  }
  b.run(6);
  const unsigned trims = b.count_events([&](const Cycle& c) { return c.events.trim && c.cycle >= before; });
  b.check(trims == 1, "expected one trim once the overwrite and the first share committed, seen " +
                          std::to_string(trims));

  // The squash of the second share takes the last reference, and x2 keeps p
  b.resolve(0, d[3].out.row, 0, true);
  observe_recovery(b);
  b.run(2);
  expect_share_used(b, 0, "after the trimmed entry lost its squashed share");
  const DispatchRecord probe = wait_dispatch(b, b.send({{add(20, 2, 3)}}));
  settle(b);
  b.check(probe.out.slot[0].rs1.preg == p && probe.out.slot[0].rs2.preg == 0,
          "x2 and x3 do not read p and p0 after the squash");
  expect_released_once(b, false, {p}, "register trimmed and then squashed");
}

// One group a loop iteration, whose move source is never rewritten
void share_loop_source_never_rewritten(Bench& b) {
  if (!needs_sharing(b)) return;
  const Config& cfg = b.cfg();
  b.auto_commit = true;
  b.auto_resolve = true;
  b.commit_delay = 1;
  b.send({{addi(8, 0, 17)}});
  for (unsigned i = 0; i < 500; i++) {
    b.send({{mv(11, 8)}, {add(12, 11, 13)}, {xor_(13, 12, 11)}, {addi(14, 14, 1)}, {sub(15, 12, 14)},
            {bne(14, 15, -20)}});
  }
  b.run(100);
  const uint64_t start = b.now();
  const uint64_t renamed = b.renamed_uops();
  const unsigned window = 256;
  b.run(window);
  if (b.failed()) return;
  const double rate = static_cast<double>(b.renamed_uops() - renamed) / window;
  const unsigned eligible = sum_between(b, &Events::move_eligible, start, start + window - 1);
  const unsigned eliminated = sum_between(b, &Events::move_eliminated, start, start + window - 1);
  const unsigned trims = b.count_events([&](const Cycle& c) { return c.events.trim && c.cycle > start; });
  std::printf("FIGURE move_loop_rate %.2f\n", rate);
  std::printf("FIGURE move_loop_eliminated %u/%u\n", eliminated, eligible);
  std::printf("FIGURE move_loop_trims %u\n", trims);
  std::printf("FIGURE move_loop_declines %u\n", sum_between(b, &Events::decline_saturated, start, start + window - 1) +
                                                     sum_between(b, &Events::decline_full, start, start + window - 1) +
                                                     sum_between(b, &Events::decline_ports, start, start + window - 1));
  std::ostringstream text;
  text << "move loop after " << start << " cycles: expected " << cfg.width << " µops a cycle and elimination going "
       << "on past seven moves, seen " << rate << " and " << eliminated << " of " << eligible << " moves eliminated";
  b.check(rate >= cfg.width && eliminated > 7, text.str());
  b.check(trims > 0, "no trim in a loop that shares one register again and again");
  b.clear_queue();
}

// Four entries left, then two back-to-back groups of three new roots each.
// The first group takes three entries in the cycle it completes, and the
// second, completing in the next cycle, finds one free entry, so the buffer
// declines its last two roots for a full buffer.
void share_full_counts_group_in_r2(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);
  const Config& cfg = b.cfg();
  const unsigned entries = cfg.share_entries;
  b.check(entries >= 4, "this test needs at least four buffer entries");
  if (b.failed()) return;

  // Fill to four free entries
  std::vector<Group> fill;
  for (unsigned n = 0; n < entries - 4; n++) {
    if (n % 3 == 0) fill.emplace_back();
    fill.back().push_back({addi(1, 1, 1)});
    fill.back().push_back({mv(2 + n % 3, 1)});
  }
  send_all(b, fill);
  settle(b);
  if (b.failed()) return;
  expect_share_used(b, entries - 4, "before the two groups");
  const uint64_t start = b.now();

  // Two groups, each with three moves of distinct new roots
  const Group three = {{addi(1, 1, 1)}, {mv(2, 1)}, {addi(5, 5, 1)}, {mv(3, 5)}, {addi(6, 6, 1)}, {mv(4, 6)}};
  const auto d = send_all(b, {three, three});
  settle(b);
  if (b.failed()) return;
  std::ostringstream spacing;
  spacing << "the second group was dispatched in cycle " << d[1].cycle << ", expected the cycle after the first ("
          << d[0].cycle + 1 << ")";
  b.check(d[1].cycle == d[0].cycle + 1, spacing.str());

  for (unsigned i = 1; i < 6; i += 2) expect_rd(b, d[0], i, true, d[0].out.slot[i - 1].rd.preg);
  expect_rd(b, d[1], 1, true, d[1].out.slot[0].rd.preg);
  expect_rd(b, d[1], 3, false, d[1].out.slot[3].rd.preg);
  expect_rd(b, d[1], 5, false, d[1].out.slot[5].rd.preg);
  b.check(d[1].out.slot[3].rd.preg != d[1].out.slot[2].rd.preg && d[1].out.slot[5].rd.preg != d[1].out.slot[4].rd.preg,
          "a declined move shares its source's register");

  const unsigned full = sum_between(b, &Events::decline_full, start, b.now());
  const unsigned other = sum_between(b, &Events::decline_saturated, start, b.now()) +
                         sum_between(b, &Events::decline_ports, start, b.now());
  std::ostringstream counts;
  counts << "expected decline_full 2 and no other decline for the second group, seen " << full << " and " << other;
  b.check(full == 2 && other == 0, counts.str());
  expect_share_used(b, entries, "after the two groups");
}

// A move from rs2 (add rd, x0, rs2) shares a register that its group
// allocates after a move the buffer declines. The decline shifts that
// register by one place on the list, so the entry must hold the final
// register and not the one ranked in R1. Each register is then released
// once when its mappings end by commits.
void share_rs2_move_after_decline(Bench& b) {
  if (!needs_sharing(b)) return;
  scripted(b);

  // Seven shares of x1 bring its register to the limit
  Group first = {{addi(1, 0, 3)}};
  for (unsigned i = 0; i < 5; i++) first.push_back({mv(20 + i, 1)});
  const auto setup = send_all(b, {first, {{mv(25, 1)}, {mv(26, 1)}}});
  settle(b);
  if (b.failed()) return;
  const unsigned limit = setup[0].out.slot[0].rd.preg;

  const uint64_t start = b.now();
  const auto d = send_all(b, {{{mv(30, 1)}, {addi(5, 0, 7)}, {add(6, 0, 5)}, {add(7, 6, 30)}}});
  settle(b);
  if (b.failed()) return;
  const unsigned declined = d[0].out.slot[0].rd.preg;
  const unsigned allocated = d[0].out.slot[1].rd.preg;
  expect_rd(b, d[0], 0, false, declined);
  expect_rd(b, d[0], 2, true, allocated);
  b.check(declined != limit && declined != allocated, "the declined move did not take a register of its own");
  const unsigned saturated = sum_between(b, &Events::decline_saturated, start, b.now());
  std::ostringstream count;
  count << "expected one move declined at the buffer for saturation, seen " << saturated;
  b.check(saturated == 1, count.str());
  if (b.failed()) return;

  // Mappings of both registers end by commits, x5 and x6 in separate rows
  send_all(b, {{{addi(5, 0, 1)}, {addi(30, 0, 2)}}, {{addi(6, 0, 3)}, {addi(7, 0, 4)}}});
  commit_everything(b);
  if (b.failed()) return;
  expect_share_used(b, 1, "after the commits");
  expect_released_once(b, false, {allocated, declined}, "rs2 move after a decline");
}

}  // namespace

void add_share_tests(std::vector<TestCase>& tests) {
  tests.push_back({"share_chain_past_saturation", share_chain_past_saturation, true});
  tests.push_back({"share_restore_between_move_and_redefinition", share_restore_between_move_and_redefinition, true});
  tests.push_back({"share_exception_buffer_full", share_exception_buffer_full, true});
  tests.push_back({"share_fsgnj_s_no_move", share_fsgnj_s_no_move, true});
  tests.push_back({"share_chains", share_chains, true});
  tests.push_back({"share_move_from_p0", share_move_from_p0, true});
  tests.push_back({"share_decline_replay", share_decline_replay, true});
  tests.push_back({"share_capture_beside_free", share_capture_beside_free, true});
  tests.push_back({"share_exception_mid_walk", share_exception_mid_walk, true});
  tests.push_back({"share_exception_walk_timing", share_exception_walk_timing, true});
  tests.push_back({"share_reset_mid_traffic", share_reset_mid_traffic, true});
  tests.push_back({"share_trim_then_squash", share_trim_then_squash, true});
  tests.push_back({"share_loop_source_never_rewritten", share_loop_source_never_rewritten, true});
  tests.push_back({"share_full_counts_group_in_r2", share_full_counts_group_in_r2, true});
  tests.push_back({"share_rs2_move_after_decline", share_rs2_move_after_decline, true});
}

}  // namespace rmr