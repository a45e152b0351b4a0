#pragma once

#include <cstdint>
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

  const Options& options_;
  UopTable& uops_;
  RegisterFile& registers_;
  LoadStoreUnit& lsu_;
  const Path& path_;
  Random& random_;
  Report& report_;
  std::set<uint64_t> waiting_;
  std::set<uint64_t> executing_;
};

}  // namespace rmr
