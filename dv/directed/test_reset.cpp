#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

// Offers a group through reset and checks that it transfers exactly in the
// first cycle after the first clock edge with reset released.
void first_cycle_request(Bench& b, unsigned cycles) {
  b.clear_queue();
  const unsigned group = b.send({{add(5, 6, 7)}, {fadd_d(1, 2, 3)}});
  b.reset(cycles);
  const uint64_t released = b.now();
  b.run(2);
  if (b.failed()) return;
  std::ostringstream text;
  text << "group offered through reset, released in cycle " << released << ": expected at decode in cycle "
       << released + 1 << ", seen " << b.decode_fire_cycle(group);
  b.check(b.decode_fire_cycle(group) == released + 1, text.str());
  const DispatchRecord d = wait_dispatch(b, group);
  b.check(d.out.row == 0, "the first group after reset does not take row 0");
  b.check(d.out.slot[0].rd.preg == 1 && d.out.slot[1].rd.preg == b.cfg().fp_arch,
          "the first group after reset does not take the head of each list");
}

// TESTS

void reset_first_cycle(Bench& b) {
  // Requests on every port through reset must not transfer
  for (unsigned i = 0; i < 4; i++) {
    b.assert_reset(true);
    b.commit(1);
    b.flush(FlushKind::Mismatch, 0, 0);
    b.resolve(0, 0, 0, true);
    b.send({{add(1, 2, 3)}});
    b.tick();
  }
  first_cycle_request(b, 2);
}

void reset_mid_traffic(Bench& b) {
  const Config& cfg = b.cfg();
  b.auto_commit = true;
  b.auto_resolve = false;
  for (unsigned i = 0; i < 40; i++) b.send(i % 3 ? alu_group(cfg, i) : with_branch(alu_group(cfg, i), 2, i % 2));
  b.run(25);
  if (b.failed()) return;

  // Start a recovery, then reset while it runs
  const RobRow* branch_row = nullptr;
  for (const RobRow& r : b.rob()) {
    if (r.uop.size() > 2 && r.uop[2].branch && !r.uop[2].resolved) branch_row = &r;
  }
  b.check(branch_row != nullptr, "no branch in flight to mispredict");
  if (!branch_row) return;
  b.resolve(0, branch_row->row, 2, true);
  b.tick();
  b.tick();
  first_cycle_request(b, 3);
  if (b.failed()) return;

  b.auto_resolve = true;
  for (unsigned i = 0; i < 20; i++) b.send(i % 3 ? alu_group(cfg, i) : with_branch(alu_group(cfg, i), 2, true));
  b.wait_until([&] { return !b.queued(); }, 400, "traffic after reset");
}

}  // namespace

void add_reset_tests(std::vector<TestCase>& tests) {
  tests.push_back({"reset_first_cycle", reset_first_cycle, false});
  tests.push_back({"reset_mid_traffic", reset_mid_traffic, true});
}

}  // namespace rmr
