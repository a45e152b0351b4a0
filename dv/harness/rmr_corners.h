#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "rmr_options.h"
#include "rmr_path.h"
#include "rmr_txn.h"
#include "rmr_uop.h"

namespace rmr {

// Corner cases of the requirements, counted from the transfers, events and
// status at the ports and from the harness's own models. The checker counts
// the two that need its mappings and hands them over at the end.
class Corners {
 public:
  static const std::vector<std::string>& names();

  Corners(const Options& options, const Path& path, const UopTable& uops)
      : options_(options), path_(path), uops_(uops) {}

  // Finds, once the path is known, each eligible load's producer by address
  // and the loads whose last store was narrower.
  void prepare();

  // A group whose dispatch took place, with its responses in the µops.
  void dispatched(const std::vector<uint64_t>& group);

  // A group first shown at dispatch, with the events of the cycle in which
  // it completed renaming and the path entries committed before that cycle.
  void completed(const std::vector<uint64_t>& group, const Events& events, int64_t committed_before);

  void exception_accepted(const Status& status);

  void add(const std::string& name, uint64_t amount = 1) { counts_[name] += amount; }
  uint64_t value(const std::string& name) const;

 private:
  const Options& options_;
  const Path& path_;
  const UopTable& uops_;
  std::vector<int64_t> producer_;      // per path index, -1 for none
  std::vector<bool> narrow_before_;    // eligible load whose last store was a narrower one of its class
  std::map<std::string, uint64_t> counts_;
};

}  // namespace rmr
