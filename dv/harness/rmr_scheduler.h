#pragma once

#include <cstdint>
#include <map>
#include <set>

#include "rmr_options.h"
#include "rmr_path.h"
#include "rmr_uop.h"

namespace rmr {

class LoadStoreUnit;
class Random;
class RegisterFile;
class Report;

// Issues dispatched µops out of order once their source registers are
// ready, executes them on real values and writes the register file.
// Eliminated moves are not executed.
class Scheduler {
 public:
  Scheduler(const Options& options, UopTable& uops, RegisterFile& registers, LoadStoreUnit& lsu,
            const Path& path, Random& random, Report& report)
      : options_(options), uops_(uops), registers_(registers), lsu_(lsu), path_(path), random_(random),
        report_(report) {}

  void reset();
  void dispatched(Uop& uop);
  void squash(uint64_t first_squashed);

  // Execution in the cycle after the given one.
  void tick(uint64_t cycle);

 private:
  bool sources_ready(const Uop& uop) const;
  void issue(Uop& uop, uint64_t cycle);
  void check_against_path(const Uop& uop, uint64_t cycle, uint64_t store_data);
  void check_deferred(uint64_t cycle);
  bool behind_unvalidated(uint64_t seq) const;

  const Options& options_;
  UopTable& uops_;
  RegisterFile& registers_;
  LoadStoreUnit& lsu_;
  const Path& path_;
  Random& random_;
  Report& report_;
  std::set<uint64_t> waiting_;
  std::set<uint64_t> executing_;

  // Bypassed loads not yet found equal to their register. A younger µop may
  // have read a wrong value through one of them, so its address, store data
  // and branch outcome are checked once every older one is found equal, and
  // dropped if the mismatch flush squashes it.
  struct Deferred {
    Uop uop;
    uint64_t store_data = 0;
  };
  std::set<uint64_t> unvalidated_;
  std::map<uint64_t, Deferred> deferred_;  // by sequence number
};

}  // namespace rmr
