#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "rmr_options.h"
#include "rmr_txn.h"
#include "rmr_uop.h"

namespace rmr {

class Report;

// Checks the stall events against the conditions the harness can see at
// the ports, and byp_mismatch against the mismatch flushes it sent.
//
// A group is in R2 from max(a + 2, u' + 1), with a its decode cycle and u'
// the cycle in which the group before it completed, until the cycle before
// its response first shows. The register stalls are checked only on groups
// that offer no share, because a group with shares takes a number of
// registers that depends on its declines.
class EventCheck {
 public:
  EventCheck(const Options& options, const UopTable& uops, Report& report)
      : options_(options), uops_(uops), report_(report) {}

  void reset();

  // Every cycle out of reset, after the transfers are known.
  // quiet: out of reset, with no recovery accepted or in progress.
  void cycle(const Cycle& cycle, bool quiet, bool mismatch_accepted);
  void accepted(const std::vector<uint64_t>& group, uint64_t cycle);
  void first_shown(const DispatchGroup& response, uint64_t cycle);
  void recovery();

  uint64_t cycles_checked() const { return cycles_checked_; }
  uint64_t register_stalls_checked() const { return register_stalls_checked_; }

 private:
  struct Record {
    bool quiet = false;              // out of reset, no recovery accepted or in progress
    bool clean = false;              // quiet, and so was the cycle before
    unsigned free[2] = {0, 0};
    unsigned rows_used = 0;
    bool dispatch_held = false;      // dispatch register full and not emptied
    bool mismatch = false;           // a mismatch flush was accepted
    bool events_seen = false;
    Events events;                   // counts of this cycle, seen in the next
  };

  struct Group {
    uint64_t accepted = 0;
    bool shares = false;
  };

  void check_group(const Group& group, uint64_t completed, const unsigned taken[2]);
  void check_idle(uint64_t from, uint64_t to);
  void fail(uint64_t cycle, const std::string& message);

  const Options& options_;
  const UopTable& uops_;
  Report& report_;
  std::map<uint64_t, Record> records_;
  std::deque<Group> groups_;         // accepted and not yet shown
  bool have_previous_ = false;
  uint64_t previous_completed_ = 0;
  unsigned previous_taken_[2] = {0, 0};
  uint64_t cycles_checked_ = 0;
  uint64_t register_stalls_checked_ = 0;
};

}  // namespace rmr
