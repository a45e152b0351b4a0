// Transactions seen at the ports of rmr_rat, shared by the harness and the reference model.
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace rmr {

constexpr unsigned kMaxWidth = 8;

struct Config {
  unsigned width = 6;
  unsigned int_arch = 32;   // x0 included
  unsigned fp_arch = 32;
  unsigned int_phys = 224;  // p0 included
  unsigned fp_phys = 192;
  unsigned rob_rows = 42;
  unsigned snapshots = 12;
  unsigned share_entries = 32;
  unsigned counter_bits = 3;
  unsigned share_ports = 4;  // used as min(share_ports, width)
  bool movelim = false;
  bool membyp = false;
};

// DECODE
struct DecodeSlot {
  bool valid = false;
  uint32_t insn = 0;
  uint32_t pc = 0;
  bool low_conf = false;
  uint32_t payload = 0;
};

struct DecodeGroup {
  std::array<DecodeSlot, kMaxWidth> slot{};
  uint32_t history = 0;
};

// DISPATCH
struct Operand {
  bool valid = false;
  bool fp = false;
  unsigned preg = 0;
};

struct DispatchSlot {
  bool valid = false;
  Operand rd, rs1, rs2, rs3;
  bool move_elim = false;
  bool zero_idiom = false;
  bool byp_load = false;
  bool snap_valid = false;
  unsigned snap_id = 0;
  uint32_t payload = 0;
};

struct DispatchGroup {
  unsigned row = 0;
  std::array<DispatchSlot, kMaxWidth> slot{};
};

// RESOLVE, COMMIT, FLUSH
struct Resolve {
  unsigned row = 0;
  unsigned slot = 0;
  bool snap_valid = false;
  unsigned snap_id = 0;
  bool mispredict = false;
};

struct Commit {
  unsigned count = 0;
  std::array<uint32_t, kMaxWidth> pc{};
  std::array<uint32_t, kMaxWidth> addr{};
  uint32_t history = 0;
};

enum class FlushKind : unsigned { Exception = 0, Mismatch = 1 };

struct Flush {
  FlushKind kind = FlushKind::Exception;
  unsigned row = 0;
  unsigned slot = 0;
};

// EVENTS AND STATUS
struct Events {
  unsigned renamed = 0;
  unsigned move_eligible = 0;
  unsigned move_eliminated = 0;
  unsigned zero_idiom = 0;
  unsigned decline_saturated = 0;
  unsigned decline_full = 0;
  unsigned decline_ports = 0;
  bool trim = false;
  bool byp_predicted = false;
  bool byp_made = false;
  bool byp_declined = false;
  bool byp_mismatch = false;
  bool snap_taken = false;
  bool snap_unavailable = false;
  bool walk_cycle = false;
  bool stall_int_regs = false;
  bool stall_fp_regs = false;
  bool stall_row = false;
  bool stall_dispatch = false;
  bool stall_recovery = false;
  unsigned train_dropped = 0;
};

struct Status {
  unsigned int_free = 0;
  unsigned fp_free = 0;
  unsigned rows_used = 0;
  unsigned share_used = 0;
  bool recovering = false;
  bool commit_busy = false;
};

// One clock cycle as seen at the ports. Transfers are those that took place
// on the rising edge that ends the cycle; levels are sampled before that edge.
struct Cycle {
  uint64_t cycle = 0;
  bool in_reset = false;

  bool decode_fire = false;
  DecodeGroup decode;

  bool dispatch_valid = false;  // level, with the response below
  bool dispatch_fire = false;
  DispatchGroup dispatch;

  std::array<bool, 2> resolve_fire{};
  std::array<Resolve, 2> resolve{};

  bool commit_fire = false;
  Commit commit;

  bool flush_fire = false;
  Flush flush;

  bool decode_ready = false;  // level
  Events events;
  Status status;
};

}  // namespace rmr
