#include <cstdio>
#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

// TESTS

void free_list_short(Bench& b) {
  b.auto_commit = false;
  const Config& cfg = b.cfg();
  const unsigned registers = cfg.int_phys - 1;
  const unsigned fitting = registers / cfg.width;
  for (unsigned i = 0; i < fitting + 3; i++) b.send(alu_group(cfg, i));
  b.wait_until([&] { return b.rob().size() == fitting; }, 400, "groups that fit the integer list");
  const uint64_t full = b.now();
  b.run(20);
  if (b.failed()) return;

  std::ostringstream text;
  text << "with the integer list short: expected " << fitting << " groups in flight and int_free "
       << registers % cfg.width << ", seen " << b.rob().size() << " and " << b.last().status.int_free;
  b.check(b.rob().size() == fitting && b.last().status.int_free == registers % cfg.width, text.str());
  b.check(b.last().status.fp_free == cfg.fp_phys - cfg.fp_arch, "the FP list changed");
  const unsigned stalls = b.count_events([&](const Cycle& c) { return c.events.stall_int_regs && c.cycle > full; });
  b.check(stalls > 0, "stall_int_regs was never raised while the integer list was short");

  // Release the commits and let the waiting groups through
  b.auto_commit = true;
  b.wait_until([&] { return !b.queued() && b.rob().empty(); }, 600, "groups after the list refilled");
}

void rows_full(Bench& b) {
  b.auto_commit = false;
  const Config& cfg = b.cfg();
  for (unsigned i = 0; i <= cfg.rob_rows; i++) b.send({{sd(1 + i % 8, 2, 0)}});
  b.wait_until([&] { return b.rob().size() == cfg.rob_rows; }, 400, "every row in flight");
  const uint64_t full = b.now();
  b.run(20);
  if (b.failed()) return;

  std::ostringstream text;
  text << "with every row in flight: expected " << cfg.rob_rows << " rows and one group waiting, seen "
       << b.rob().size() << " rows dispatched, rows_used " << b.last().status.rows_used;
  b.check(b.rob().size() == cfg.rob_rows && b.last().status.rows_used == cfg.rob_rows && b.queued() == 0, text.str());
  const unsigned stalls = b.count_events([&](const Cycle& c) { return c.events.stall_row && c.cycle > full; });
  b.check(stalls > 0, "stall_row was never raised with every row in flight");

  // One commit frees the oldest row for the waiting group
  const unsigned oldest = b.rob().front().row;
  const uint64_t t = b.now();
  b.commit(1);
  b.tick();
  b.wait_until([&] { return b.rob().size() == cfg.rob_rows; }, 100, "the waiting group");
  if (b.failed()) return;
  const RobRow& last = b.rob().back();
  b.check(last.row == oldest, "the waiting group does not take the freed row");
  b.check(last.dispatched >= t + 2, "the waiting group was dispatched before the freed row could be renamed into");
}

void throughput_alu(Bench& b) {
  const Config& cfg = b.cfg();
  b.auto_commit = true;
  b.commit_delay = 1;
  for (unsigned i = 0; i < 600; i++) b.send(alu_group(cfg, i));
  b.run(40);
  const uint64_t start = b.renamed_uops();
  const unsigned window = 256;
  b.run(window);
  if (b.failed()) return;
  const double rate = static_cast<double>(b.renamed_uops() - start) / window;
  std::printf("FIGURE throughput_directed %.2f\n", rate);
  std::ostringstream text;
  text << "ALU groups with fast commit: expected " << cfg.width << " µops a cycle, seen " << rate;
  b.check(rate >= cfg.width, text.str());
  b.clear_queue();
}

// RANDOM TRAFFIC

Slot random_slot(Bench& b) {
  std::mt19937_64& rng = b.rng();
  auto reg = [&] { return static_cast<uint32_t>(rng() % 32); };
  auto small = [&] { return static_cast<uint32_t>(rng() % 8); };
  switch (rng() % 16) {
    case 0:
      return {add(reg(), reg(), reg())};
    case 1:
      return {addi(reg(), reg(), static_cast<int32_t>(rng() % 3))};
    case 2:
      return {xor_(small(), small(), small())};
    case 3:
      return {sub(reg(), small(), small())};
    case 4:
      return {or_(reg(), rng() % 2 ? 0 : reg(), rng() % 2 ? 0 : reg())};
    case 5:
      return {ld(reg(), reg(), 8)};
    case 6:
      return {sd(reg(), reg(), 16)};
    case 7:
      return {fld(reg(), reg(), 0)};
    case 8:
      return {fsd(reg(), reg(), 8)};
    case 9:
      return {fadd_d(reg(), reg(), reg())};
    case 10:
      return {fmadd_d(reg(), reg(), reg(), reg())};
    case 11:
      return {fsgnj_d(reg(), small(), small())};
    case 12:
      return {feq_d(reg(), reg(), reg())};
    case 13:
      return {bne(reg(), reg(), 32), rng() % 2 == 0};
    case 14:
      return {jalr(reg(), reg(), 0), rng() % 2 == 0};
    default:
      return {rng() % 4 ? lui(reg(), static_cast<uint32_t>(rng() % 2)) : custom0(reg(), reg(), reg())};
  }
}

void mixed_random(Bench& b) {
  const Config& cfg = b.cfg();
  std::mt19937_64& rng = b.rng();
  b.auto_resolve = false;
  b.auto_commit = true;
  for (unsigned cycle = 0; cycle < 3000 && !b.failed(); cycle++) {
    while (b.queued() < 2) {
      Group group;
      const unsigned size = 1 + static_cast<unsigned>(rng() % cfg.width);
      for (unsigned i = 0; i < size; i++) group.push_back(random_slot(b));
      b.send(group);
    }
    b.dispatch_ready = rng() % 8 != 0;
    b.commit_delay = 1 + static_cast<unsigned>(rng() % 4);

    // Resolves of branches in flight, some mispredicted
    std::vector<std::pair<unsigned, unsigned>> open;
    for (const RobRow& r : b.rob()) {
      for (const RobUop& u : r.uop) {
        if (u.branch && !u.resolved) open.push_back({r.row, u.slot});
      }
    }
    for (unsigned lane = 0; lane < 2 && !open.empty(); lane++) {
      if (rng() % 3 == 0) continue;
      const size_t pick = rng() % open.size();
      b.resolve(lane, open[pick].first, open[pick].second, rng() % 6 == 0);
      open.erase(open.begin() + static_cast<long>(pick));
    }

    // Mismatch flushes and exceptions
    if (b.rob().size() > 1 && rng() % 120 == 0) {
      const RobRow& r = b.rob()[1 + rng() % (b.rob().size() - 1)];
      stand_in_mismatch(b, r.row, r.uop[rng() % r.uop.size()].slot);
    } else if (b.rob().size() > 1 && rng() % 300 == 0) {
      b.exception();
    }
    b.tick();
  }
  b.dispatch_ready = true;
  b.clear_queue();
  commit_everything(b);
}

}  // namespace

void add_resource_tests(std::vector<TestCase>& tests) {
  tests.push_back({"free_list_short", free_list_short, true});
  tests.push_back({"rows_full", rows_full, true});
  tests.push_back({"throughput_alu", throughput_alu, true});
  tests.push_back({"mixed_random", mixed_random, false});
}

}  // namespace rmr
