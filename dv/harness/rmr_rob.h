#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <set>
#include <vector>

#include "rmr_front_end.h"
#include "rmr_options.h"
#include "rmr_uop.h"

namespace rmr {

class Checker;
class LoadStoreUnit;
class Random;
class Report;
class Scheduler;
struct DutInputs;

// A recovery that the block takes, as the harness predicts it from the
// acceptance rule of the specification.
struct Recovery {
  enum class Kind { Mispredict, Exception, Mismatch };
  Kind kind = Kind::Mispredict;
  uint64_t first_squashed = 0;  // sequence number of the oldest squashed µop
  bool checkpointed = false;    // a mispredict whose branch holds a snapshot
  Redirect redirect;
};

// Follows the rows that the block assigns, commits in order, resolves
// branches on two lanes and raises exceptions and bypass-mismatch flushes.
class Rob {
 public:
  Rob(const Options& options, UopTable& uops, Checker& checker, Scheduler& scheduler, LoadStoreUnit& lsu,
      Random& random, Report& report);

  void reset();

  // Requests for the cycle. recovering is the block's level for the cycle.
  void drive(uint64_t cycle, bool recovering, DutInputs* inputs);

  void dispatch(const std::vector<uint64_t>& group, const DispatchGroup& response, uint64_t cycle);
  void commit(uint64_t cycle);

  // Marks the resolves that took place and returns the recovery accepted in
  // the cycle, if any.
  std::optional<Recovery> resolve_and_flush(const Cycle& cycle);
  void squash(uint64_t first_squashed, uint64_t cycle);

  bool empty() const { return rows_.empty(); }
  unsigned rows() const { return static_cast<unsigned>(rows_.size()); }
  int64_t committed_path() const { return committed_path_; }  // path entries committed in order
  uint64_t noise_sent() const { return noise_sent_; }
  // Flushes taken with every row in flight, and those of them at slot 0 of the oldest row
  uint64_t flushes_full() const { return flushes_full_; }
  uint64_t head_flushes_full() const { return head_flushes_full_; }
  uint64_t mismatches_found() const { return mismatches_found_; }  // flushes of loads whose value differed

 private:
  struct Row {
    unsigned row;
    std::vector<uint64_t> seqs;  // kept µops in slot order
    size_t next = 0;             // next to commit
  };

  bool committable(const Uop& uop, uint64_t cycle) const;
  void drive_commit(uint64_t cycle, DutInputs* inputs);
  void drive_resolves(uint64_t cycle, bool recovering, DutInputs* inputs);
  Resolve resolve_of(const Uop& uop) const;

  const Options& options_;
  UopTable& uops_;
  Checker& checker_;
  Scheduler& scheduler_;
  LoadStoreUnit& lsu_;
  Random& random_;
  Report& report_;
  bool throughput_;

  std::deque<Row> rows_;
  unsigned next_row_ = 0;
  std::set<uint64_t> unresolved_;        // dispatched branches not yet resolved
  std::set<uint64_t> mismatch_pending_;  // loads that will get a mismatch flush
  std::map<unsigned, uint64_t> snapshot_owner_;  // snapshot id to the unresolved branch holding it
  int64_t committed_path_ = 0;

  // Requests of the current cycle
  std::vector<uint64_t> commit_sent_;
  std::optional<uint64_t> resolve_sent_[2];  // empty for a squashed branch's resolve
  std::optional<uint64_t> flush_sent_;

  std::vector<Resolve> squashed_branches_;  // unresolved branches of the recovery in progress
  uint64_t last_recovery_cycle_ = 0;
  bool recovery_seen_ = false;
  uint64_t noise_sent_ = 0;
  uint64_t flushes_full_ = 0;
  uint64_t head_flushes_full_ = 0;
  uint64_t mismatches_found_ = 0;
};

}  // namespace rmr
