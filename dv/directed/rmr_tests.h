#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "rmr_bench.h"

namespace rmr {

using TestBody = void (*)(Bench&);

struct TestCase {
  const char* name;
  TestBody body;
  bool six_wide;  // scripted for the six-wide builds only
};

void add_rename_tests(std::vector<TestCase>& tests);
void add_recovery_tests(std::vector<TestCase>& tests);
void add_review_tests(std::vector<TestCase>& tests);
void add_review2_tests(std::vector<TestCase>& tests);
void add_review3_tests(std::vector<TestCase>& tests);
void add_review4_tests(std::vector<TestCase>& tests);
void add_review5_tests(std::vector<TestCase>& tests);
void add_resource_tests(std::vector<TestCase>& tests);
void add_reset_tests(std::vector<TestCase>& tests);
void add_share_tests(std::vector<TestCase>& tests);
void add_bypass_tests(std::vector<TestCase>& tests);
void add_decline_tests(std::vector<TestCase>& tests);
void add_port_tests(std::vector<TestCase>& tests);
void add_p0_bypass_tests(std::vector<TestCase>& tests);

// SHARED STEPS
Group alu_group(const Config& cfg, unsigned seed, unsigned size = 0);
Group with_branch(Group group, unsigned slot, bool low_conf);
DispatchRecord wait_dispatch(Bench& b, unsigned group);
std::vector<DispatchRecord> send_all(Bench& b, const std::vector<Group>& groups);
void commit_everything(Bench& b);

// Other test files keep local steps of these names. They are placed in a
// namespace of their own so that argument-dependent lookup of a Bench or a
// Group does not make those calls ambiguous.
namespace steps {

std::string group_name(unsigned group);
uint64_t completed(Bench& b, unsigned group);  // cycle in which the group left rename
const DispatchSlot* slot_of(Bench& b, unsigned group, unsigned slot);

// TRACE CHECKS
// A trace cycle keeps its own event counts, which show at the port a cycle later.
unsigned events_at(Bench& b, uint64_t cycle, const std::function<unsigned(const Events&)>& pick);
void expect_used(Bench& b, unsigned expected, const std::string& what);

// PREDICTOR TRAINING
Slot op(uint32_t word);
Group at(uint32_t pc, Group group);  // fixed PCs, so the predictor sees the group again
bool needs(Bench& b, bool bypass);   // bypass: the default build, else move elimination
void prepare_predictor(Bench& b);
void train(Bench& b, const std::vector<Group>& body, unsigned iterations);

}  // namespace steps

// RECOVERY TIMING
// A mismatch flush at any µop. Only a bypassed load may be named, but this
// reaches the mismatch recovery in builds that never bypass.
void stand_in_mismatch(Bench& b, unsigned row, unsigned slot);
unsigned walks_between(Bench& b, uint64_t after, uint64_t upto);

struct RecoveryTiming {
  uint64_t accepted = 0;    // cycle the request was offered
  uint64_t ready_high = 0;  // first cycle after it with decode_ready high
  unsigned walk_cycles = 0;
};

// Ticks the cycle that carries the requests already set up, then runs until
// decode_ready is high again.
RecoveryTiming observe_recovery(Bench& b, const std::function<void(uint64_t)>& before = {}, unsigned limit = 200);
void expect_ready_at(Bench& b, const RecoveryTiming& timing, unsigned rows_walked, const std::string& what);

}  // namespace rmr
