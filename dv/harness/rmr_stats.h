#pragma once

#include <cstdint>
#include <map>
#include <ostream>
#include <string>
#include <vector>

#include "rmr_options.h"
#include "rmr_txn.h"

namespace rmr {

struct Recovery;

// Counts and measured figures of a run.
class Stats {
 public:
  void count(const std::string& name, uint64_t amount = 1) { counts_[name] += amount; }
  uint64_t value(const std::string& name) const {
    const auto found = counts_.find(name);
    return found == counts_.end() ? 0 : found->second;
  }

  void cycle(const Cycle& cycle, bool throughput);
  // Eligible moves left as ordinary µops, by cause, from the events of the
  // cycle they count; and the registers a buffer with no limit would hold
  // shared, from the reference model.
  void move_causes(const Cycle& cycle, unsigned ideal_shared);
  // Eligible moves that the reference model eliminates within the buffer's
  // sizes, for the table beside the causes.
  void sized_moves(uint64_t eliminated) { causes_.sized_eliminated = eliminated; }
  void recovery_accepted(uint64_t cycle, const Recovery& recovery, bool while_recovering);
  void decode_fire(uint64_t cycle);
  void cancel_recovery();

  void print(std::ostream& out, const Options& options) const;

  // One line per target given on the command line:
  // TARGET <name> <measured> <relation> <limit> <met|missed>
  void print_targets(std::ostream& out, const Options& options) const;

  // Empty when every target given on the command line is met.
  std::string missed_targets(const Options& options) const;

 private:
  struct Measurement {
    bool active = false;
    bool checkpointed = false;
    uint64_t accepted = 0;
    uint64_t walk_cycles = 0;
  };

  struct Target {
    std::string name;
    std::string measured;  // "none" when it could not be measured
    std::string relation;
    std::string limit;
    bool met = false;
    std::string detail;    // reason given when missed
  };

  bool throughput_window(uint64_t* renamed, uint64_t* cycles) const;
  bool move_share(double* percent) const;
  std::vector<Target> targets(const Options& options) const;
  void print_move_causes(std::ostream& out) const;

  struct MoveCauses {
    uint64_t not_eliminated = 0;
    uint64_t limit = 0;  // counter at its limit
    uint64_t full = 0;   // no entry free at the start of the cycle
    uint64_t ports = 0;  // root past the ports or naming a lower root's register
    uint64_t ideal_peak = 0;
    uint64_t ideal_sum = 0;
    uint64_t ideal_samples = 0;
    uint64_t sized_eliminated = 0;
  };
  MoveCauses causes_;

  std::map<std::string, uint64_t> counts_;
  Measurement pending_;
  std::vector<uint64_t> checkpointed_;  // resolve to first correct-path handshake
  std::vector<uint64_t> walked_;        // the same less the walk cycles
  std::vector<uint8_t> renamed_;        // per cycle, throughput mode only
};

}  // namespace rmr
