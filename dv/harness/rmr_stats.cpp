#include "rmr_stats.h"

#include <algorithm>
#include <iomanip>
#include <numeric>
#include <set>
#include <sstream>

#include "rmr_rob.h"

namespace rmr {

namespace {

// Cycles left out at each end of the throughput window: pipeline fill at
// the start and the last partial group at the end.
constexpr uint64_t kWindowMargin = 64;
constexpr uint64_t kWindowMinimum = 100;

// Counts reported as figures. The others are printed as plain counts.
const std::set<std::string> kFigures = {
    "cycles",
    "exceptions",
    "groups_dispatched",
    "mismatch_flushes",
    "mispredicts_checkpointed",
    "mispredicts_walked",
    "resets",
    "uops_committed",
    "uops_dispatched",
};

double mean(const std::vector<uint64_t>& samples) {
  if (samples.empty()) return 0.0;
  return static_cast<double>(std::accumulate(samples.begin(), samples.end(), uint64_t{0})) /
         static_cast<double>(samples.size());
}

uint64_t largest(const std::vector<uint64_t>& samples) {
  return samples.empty() ? 0 : *std::max_element(samples.begin(), samples.end());
}

}  // namespace

void Stats::cycle(const Cycle& cycle, bool throughput) {
  const Events& e = cycle.events;
  if (e.walk_cycle) {
    count("walk_cycles");
    if (pending_.active && cycle.cycle > pending_.accepted) ++pending_.walk_cycles;
  }
  if (e.snap_taken) count("snapshots_taken");
  if (e.snap_unavailable) count("snapshots_unavailable");
  if (e.stall_recovery) count("stall_recovery_cycles");
  if (e.stall_int_regs) count("stall_int_regs_cycles");
  if (e.stall_fp_regs) count("stall_fp_regs_cycles");
  if (e.stall_row) count("stall_row_cycles");
  if (e.stall_dispatch) count("stall_dispatch_cycles");
  if (throughput) renamed_.push_back(static_cast<uint8_t>(e.renamed));
}

void Stats::recovery_accepted(uint64_t cycle, const Recovery& recovery, bool while_recovering) {
  if (pending_.active) count("recovery_samples_superseded");
  pending_ = Measurement{};
  if (while_recovering) count("retargets");
  switch (recovery.kind) {
    case Recovery::Kind::Exception:
      count("exceptions");
      return;
    case Recovery::Kind::Mismatch:
      count("mismatch_flushes");
      return;
    case Recovery::Kind::Mispredict:
      break;
  }
  count(recovery.checkpointed ? "mispredicts_checkpointed" : "mispredicts_walked");
  if (recovery.redirect.wrong_path) count("mispredicts_on_wrong_path");
  pending_.active = true;
  pending_.checkpointed = recovery.checkpointed;
  pending_.accepted = cycle;
}

void Stats::decode_fire(uint64_t cycle) {
  if (!pending_.active || cycle <= pending_.accepted) return;
  const uint64_t latency = cycle - pending_.accepted;
  if (pending_.checkpointed) {
    checkpointed_.push_back(latency);
  } else {
    walked_.push_back(latency - std::min(latency, pending_.walk_cycles));
  }
  pending_.active = false;
}

void Stats::cancel_recovery() { pending_.active = false; }

bool Stats::throughput_window(uint64_t* renamed, uint64_t* cycles) const {
  size_t first = 0;
  while (first < renamed_.size() && renamed_[first] == 0) ++first;
  size_t last = renamed_.size();
  while (last > first && renamed_[last - 1] == 0) --last;
  if (last < first + 2 * kWindowMargin + kWindowMinimum) return false;
  first += kWindowMargin;
  last -= kWindowMargin;
  *renamed = std::accumulate(renamed_.begin() + static_cast<long>(first), renamed_.begin() + static_cast<long>(last),
                             uint64_t{0});
  *cycles = last - first;
  return true;
}

void Stats::print(std::ostream& out) const {
  uint64_t renamed = 0;
  uint64_t cycles = 0;
  if (throughput_window(&renamed, &cycles)) {
    out << "FIGURE rename_upc " << std::fixed << std::setprecision(3)
        << static_cast<double>(renamed) / static_cast<double>(cycles) << "\n";
    out << "count rename_window_cycles " << cycles << "\n";
  }
  if (!checkpointed_.empty()) {
    out << "FIGURE recovery_checkpointed_max " << largest(checkpointed_) << "\n";
    out << "FIGURE recovery_checkpointed_mean " << std::fixed << std::setprecision(2) << mean(checkpointed_) << "\n";
    out << "count recovery_checkpointed_samples " << checkpointed_.size() << "\n";
  }
  if (!walked_.empty()) {
    out << "FIGURE recovery_walked_max " << largest(walked_) << "\n";
    out << "FIGURE recovery_walked_mean " << std::fixed << std::setprecision(2) << mean(walked_) << "\n";
    out << "count recovery_walked_samples " << walked_.size() << "\n";
  }
  for (const auto& [name, value] : counts_) {
    out << (kFigures.count(name) ? "FIGURE " : "count ") << name << " " << value << "\n";
  }
}

std::string Stats::missed_targets(const Options& options) const {
  std::ostringstream text;
  if (options.target_upc > 0) {
    uint64_t renamed = 0;
    uint64_t cycles = 0;
    if (!throughput_window(&renamed, &cycles)) {
      text << "throughput not measurable: fewer than " << kWindowMinimum << " cycles of steady renaming";
    } else if (static_cast<double>(renamed) < options.target_upc * static_cast<double>(cycles)) {
      text << "renamed " << renamed << " µops in " << cycles << " cycles, below the target of "
           << options.target_upc << " a cycle";
    }
  }
  if (text.str().empty() && options.target_recovery >= 0) {
    const uint64_t target = static_cast<uint64_t>(options.target_recovery);
    if (checkpointed_.empty() || walked_.empty()) {
      text << "recovery latency not measured for both kinds (" << checkpointed_.size() << " checkpointed, "
           << walked_.size() << " walked samples)";
    } else if (largest(checkpointed_) > target) {
      text << "checkpointed recovery took " << largest(checkpointed_) << " cycles, target " << target;
    } else if (largest(walked_) > target) {
      text << "walked recovery took " << largest(walked_) << " cycles beyond its walk, target " << target;
    }
  }
  return text.str();
}

}  // namespace rmr
