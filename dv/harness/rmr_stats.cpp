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
    "moves_eligible",
    "moves_eliminated",
    "bypasses_dispatched",
    "mismatches_found",
    "resets",
    "uops_committed",
    "uops_dispatched",
};

// Bypass figures, printed in every build with bypass even when zero
const char* const kBypassFigures[] = {"byp_predicted", "byp_made", "byp_declined", "byp_mismatch", "train_dropped"};

bool bypass_figure(const std::string& name) {
  for (const char* figure : kBypassFigures) {
    if (name == figure) return true;
  }
  return false;
}

double mean(const std::vector<uint64_t>& samples) {
  if (samples.empty()) return 0.0;
  return static_cast<double>(std::accumulate(samples.begin(), samples.end(), uint64_t{0})) /
         static_cast<double>(samples.size());
}

uint64_t largest(const std::vector<uint64_t>& samples) {
  return samples.empty() ? 0 : *std::max_element(samples.begin(), samples.end());
}

}  // namespace

// The events at the port in cycle n are the counts of cycle n - 1.
void Stats::cycle(const Cycle& cycle, bool throughput) {
  const Events& e = cycle.events;
  if (e.walk_cycle) {
    count("walk_cycles");
    // A walk shown in the cycle after an acceptance still belongs to the
    // recovery that the acceptance retargets.
    if (pending_.active && cycle.cycle > pending_.accepted + 1) ++pending_.walk_cycles;
  }
  if (e.renamed) count("event_renamed", e.renamed);
  if (e.zero_idiom) count("event_zero_idiom", e.zero_idiom);
  if (e.move_eligible) count("moves_eligible", e.move_eligible);
  if (e.move_eliminated) count("moves_eliminated", e.move_eliminated);
  if (e.decline_saturated) count("decline_saturated", e.decline_saturated);
  if (e.decline_full) count("decline_full", e.decline_full);
  if (e.decline_ports) count("decline_ports", e.decline_ports);
  if (e.trim) count("trims");
  if (e.byp_predicted) count("byp_predicted");
  if (e.byp_made) count("byp_made");
  if (e.byp_declined) count("byp_declined");
  if (e.byp_mismatch) count("byp_mismatch");
  if (e.train_dropped) count("train_dropped", e.train_dropped);
  if (e.snap_taken) count("snapshots_taken");
  if (e.snap_unavailable) count("snapshots_unavailable");
  if (e.stall_recovery) count("stall_recovery_cycles");
  if (e.stall_int_regs) count("stall_int_regs_cycles");
  if (e.stall_fp_regs) count("stall_fp_regs_cycles");
  if (e.stall_row) count("stall_row_cycles");
  if (e.stall_dispatch) count("stall_dispatch_cycles");
  if (throughput) renamed_.push_back(static_cast<uint8_t>(e.renamed));
}

// The events at the port in cycle n count cycle n - 1.
void Stats::move_causes(const Cycle& cycle, unsigned ideal_shared) {
  const Events& e = cycle.events;
  MoveCauses& m = causes_;
  m.not_eliminated += e.move_eligible - std::min(e.move_eligible, e.move_eliminated);
  m.limit += e.decline_saturated;
  m.full += e.decline_full;
  m.ports += e.decline_ports;
  m.ideal_peak = std::max<uint64_t>(m.ideal_peak, ideal_shared);
  m.ideal_sum += ideal_shared;
  m.ideal_samples++;
}

// Declines of bypasses count in the same events, so "other" can go below
// zero in a build with bypass.
void Stats::print_move_causes(std::ostream& out) const {
  const MoveCauses& m = causes_;
  const int64_t named = static_cast<int64_t>(m.limit + m.full + m.ports);
  out << "FIGURE move_cause_not_eliminated " << m.not_eliminated << "\n";
  out << "FIGURE move_cause_limit " << m.limit << "\n";
  out << "FIGURE move_cause_full " << m.full << "\n";
  out << "FIGURE move_cause_ports " << m.ports << "\n";
  out << "FIGURE move_cause_other " << static_cast<int64_t>(m.not_eliminated) - named << "\n";
  out << "FIGURE ideal_shared_peak " << m.ideal_peak << "\n";
  out << "FIGURE ideal_shared_mean " << std::fixed << std::setprecision(2)
      << (m.ideal_samples ? static_cast<double>(m.ideal_sum) / static_cast<double>(m.ideal_samples) : 0.0) << "\n";
  const uint64_t eligible = value("moves_eligible");
  out << "FIGURE sized_moves_eliminated " << m.sized_eliminated << "\n";
  out << "FIGURE sized_move_elim_percent " << std::fixed << std::setprecision(2)
      << (eligible ? 100.0 * static_cast<double>(m.sized_eliminated) / static_cast<double>(eligible) : 0.0) << "\n";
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

bool Stats::move_share(double* percent) const {
  const uint64_t eligible = value("moves_eligible");
  if (eligible == 0) return false;
  *percent = 100.0 * static_cast<double>(value("moves_eliminated")) / static_cast<double>(eligible);
  return true;
}

void Stats::print(std::ostream& out, const Options& options) const {
  uint64_t renamed = 0;
  uint64_t cycles = 0;
  if (throughput_window(&renamed, &cycles)) {
    out << "FIGURE rename_upc " << std::fixed << std::setprecision(3)
        << static_cast<double>(renamed) / static_cast<double>(cycles) << "\n";
    out << "count rename_window_cycles " << cycles << "\n";
  }
  double percent = 0.0;
  if (options.config.movelim && move_share(&percent)) {
    out << "FIGURE move_elim_percent " << std::fixed << std::setprecision(2) << percent << "\n";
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
  if (options.config.movelim) print_move_causes(out);
  if (options.config.membyp) {
    for (const char* name : kBypassFigures) out << "FIGURE " << name << " " << value(name) << "\n";
  }
  for (const auto& [name, value] : counts_) {
    if (options.config.membyp && bypass_figure(name)) continue;
    out << (kFigures.count(name) ? "FIGURE " : "count ") << name << " " << value << "\n";
  }
}

std::vector<Stats::Target> Stats::targets(const Options& options) const {
  std::vector<Target> list;
  auto fixed = [](double value, int digits) {
    std::ostringstream text;
    text << std::fixed << std::setprecision(digits) << value;
    return text.str();
  };

  // THROUGHPUT
  if (options.target_upc > 0) {
    Target target{"rename_upc", "none", ">=", fixed(options.target_upc, 3), false, ""};
    uint64_t renamed = 0;
    uint64_t cycles = 0;
    if (!throughput_window(&renamed, &cycles)) {
      target.detail = "throughput not measurable: fewer than " + std::to_string(kWindowMinimum) +
                      " cycles of steady renaming";
    } else {
      target.measured = fixed(static_cast<double>(renamed) / static_cast<double>(cycles), 3);
      target.met = static_cast<double>(renamed) >= options.target_upc * static_cast<double>(cycles);
      target.detail = "renamed " + std::to_string(renamed) + " µops in " + std::to_string(cycles) +
                      " cycles, below the target of " + fixed(options.target_upc, 3) + " a cycle";
    }
    list.push_back(target);
  }

  // RECOVERY LATENCY
  if (options.target_recovery >= 0) {
    const uint64_t limit = static_cast<uint64_t>(options.target_recovery);
    Target checkpointed{"recovery_checkpointed_max", "none", "<=", std::to_string(limit), false, ""};
    Target walked{"recovery_walked_max", "none", "<=", std::to_string(limit), false, ""};
    if (checkpointed_.empty() || walked_.empty()) {
      const std::string detail = "recovery latency not measured for both kinds (" +
                                 std::to_string(checkpointed_.size()) + " checkpointed, " +
                                 std::to_string(walked_.size()) + " walked samples)";
      checkpointed.detail = detail;
      walked.detail = detail;
    }
    if (!checkpointed_.empty()) {
      checkpointed.measured = std::to_string(largest(checkpointed_));
      checkpointed.met = !walked_.empty() && largest(checkpointed_) <= limit;
      if (!walked_.empty()) {
        checkpointed.detail = "checkpointed recovery took " + checkpointed.measured + " cycles, target " +
                              std::to_string(limit);
      }
    }
    if (!walked_.empty()) {
      walked.measured = std::to_string(largest(walked_));
      walked.met = !checkpointed_.empty() && largest(walked_) <= limit;
      if (!checkpointed_.empty()) {
        walked.detail = "walked recovery took " + walked.measured + " cycles beyond its walk, target " +
                        std::to_string(limit);
      }
    }
    list.push_back(checkpointed);
    list.push_back(walked);
  }

  // MOVE ELIMINATION
  if (options.target_move_elim >= 0) {
    Target target{"move_elim_percent", "none", ">=", fixed(options.target_move_elim, 2), false, ""};
    double percent = 0.0;
    if (!move_share(&percent)) {
      target.detail = "move elimination not measurable: the events show no eligible move";
    } else {
      target.measured = fixed(percent, 2);
      // Compared on the counts, so rounding of the printed figure cannot pass a miss.
      target.met = 100.0 * static_cast<double>(value("moves_eliminated")) >=
                   options.target_move_elim * static_cast<double>(value("moves_eligible"));
      target.detail = std::to_string(value("moves_eliminated")) + " of " + std::to_string(value("moves_eligible")) +
                      " eligible moves eliminated, below the target of " + fixed(options.target_move_elim, 2) + "%";
    }
    list.push_back(target);
  }
  if (options.target_moves_eliminated > 0) {
    Target target{"moves_eliminated", std::to_string(value("moves_eliminated")), ">=",
                  std::to_string(options.target_moves_eliminated), false, ""};
    target.met = value("moves_eliminated") >= options.target_moves_eliminated;
    target.detail = "only " + target.measured + " moves eliminated, target " + target.limit;
    list.push_back(target);
  }

  // MEMORY BYPASS
  if (options.target_bypasses > 0) {
    Target target{"bypasses_dispatched", std::to_string(value("bypasses_dispatched")), ">=",
                  std::to_string(options.target_bypasses), false, ""};
    target.met = value("bypasses_dispatched") >= options.target_bypasses;
    target.detail = "only " + target.measured + " loads dispatched with byp_load, target " + target.limit;
    list.push_back(target);
  }
  if (options.target_mismatches > 0) {
    Target target{"mismatches_found", std::to_string(value("mismatches_found")), ">=",
                  std::to_string(options.target_mismatches), false, ""};
    target.met = value("mismatches_found") >= options.target_mismatches;
    target.detail = "only " + target.measured + " mismatch flushes of loads whose value differed, target " +
                    target.limit;
    list.push_back(target);
  }

  // COVER POINTS
  for (const std::string& name : options.covers) {
    const uint64_t reached = value("cover_" + name);
    Target target{"cover_" + name, std::to_string(reached), ">=", "1", reached >= 1, ""};
    target.detail = "cover point " + name + " not reached";
    list.push_back(target);
  }
  return list;
}

void Stats::print_targets(std::ostream& out, const Options& options) const {
  for (const Target& target : targets(options)) {
    out << "TARGET " << target.name << " " << target.measured << " " << target.relation << " " << target.limit << " "
        << (target.met ? "met" : "missed") << "\n";
  }
}

std::string Stats::missed_targets(const Options& options) const {
  for (const Target& target : targets(options)) {
    if (!target.met) return target.detail;
  }
  return "";
}

}  // namespace rmr
