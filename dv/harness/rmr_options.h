#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "rmr_txn.h"

namespace rmr {

struct Options {
  enum class Mode { Replay, Throughput, Random };

  // RUN
  std::string elf;
  std::string log;
  uint64_t seed = 1;
  std::string build = "default";
  Mode mode = Mode::Replay;
  uint64_t max_cycles = 2000000;
  uint64_t watchdog = 3000;       // cycles without a commit
  unsigned random_length = 4000;  // correct-path length in random mode
  double random_fp = 0.0;         // extra share of FP arithmetic in random mode
  double random_fsw = 0.0;        // share of random-mode FP loads and stores that are flw and fsw
  bool trace = false;

  // FRONT END
  double mispredict = 0.0;        // per correct-path conditional branch or jalr
  double wrong_mispredict = 0.0;  // per wrong-path branch
  double low_conf = 0.2;          // per branch that resolves correctly
  double low_conf_mispredict = 0.5;
  double low_conf_other = 0.02;   // per µop that is no branch
  double group_end = 0.1;         // per slot, ending a group early
  double decode_gap = 0.0;        // per cycle without a group on offer

  // ROB, SCHEDULER, LOAD-STORE UNIT
  double exception = 0.0;         // per correct-path µop
  double mismatch = 0.0;          // per correct-path load
  double mismatch_send = 0.5;     // per cycle, sending a pending mismatch flush
  double dispatch_stall = 0.0;
  double commit_rate = 0.7;       // per cycle, offering a commit
  double issue_rate = 0.8;        // per ready µop and cycle
  unsigned latency = 3;           // longest execution latency
  unsigned resolve_delay = 4;     // longest extra delay of a resolve
  double noise = 0.3;             // resolves of squashed branches during a recovery

  // RESETS
  unsigned resets = 0;
  uint64_t reset_gap_min = 300;
  uint64_t reset_gap_max = 3000;

  // TARGETS, checked when given
  double target_upc = 0.0;
  int target_recovery = -1;
  double target_move_elim = -1.0;  // percent of eligible moves eliminated
  uint64_t target_moves_eliminated = 0;
  uint64_t target_bypasses = 0;    // loads dispatched with byp_load
  uint64_t target_mismatches = 0;  // mismatch flushes the load-store unit found and sent
  std::vector<std::string> covers;  // cover points that must be reached

  // Derived from the build
  Config config;
  unsigned payload_bits = 16;
  unsigned share_entries = 32;
  unsigned counter_bits = 3;
  unsigned addr_bits = 16;  // commit address bits, from bit 3 up
  unsigned hist_bits = 16;

  // Parses the command line. Arguments starting with '+' belong to the
  // simulator and are skipped.
  bool parse(int argc, char** argv, std::string* error);
};

}  // namespace rmr
