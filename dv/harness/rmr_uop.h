#pragma once

#include <cstdint>
#include <map>

#include "rmr_executor.h"
#include "rmr_txn.h"

namespace rmr {

// One µop from fetch to commit or squash. Sequence numbers grow in fetch
// order and a refetch takes new ones, so among live µops the sequence number
// is the program order.
struct Uop {
  enum class State { Fetched, Waiting, Executing, Done };

  uint64_t seq = 0;
  int64_t path_index = -1;  // -1 on a wrong path
  uint64_t pc = 0;
  uint32_t insn = 0;
  Decoded decoded;
  bool low_conf = false;
  uint32_t history = 0;           // the group's history at decode

  // Injected events
  bool mispredict = false;        // resolves as mispredicted
  int64_t redirect_index = -1;    // correct-path restart after a mispredict, -1 for another wrong path
  bool fault = false;             // raises an exception when next to commit
  bool mismatch = false;          // gets a bypass-mismatch flush after it executes
  bool loaded_differs = false;    // a bypassed load whose loaded value is not its register's

  // Dispatch
  bool dispatched = false;
  unsigned row = 0;
  unsigned slot = 0;
  DispatchSlot rename;
  bool allocates = false;         // took a new register
  uint64_t dispatch_cycle = 0;

  // Execute
  State state = State::Fetched;
  uint64_t complete_tick = 0;
  uint64_t done_cycle = 0;        // first cycle in which commit or resolve may use it
  uint64_t result = 0;
  uint64_t address = 0;
  bool taken = false;
  uint64_t target = 0;
  unsigned latency = 1;

  // Resolve
  bool resolved = false;
  uint64_t resolve_cycle = 0;
  uint64_t resolve_delay = 0;     // extra cycles before its resolve
};

using UopTable = std::map<uint64_t, Uop>;

}  // namespace rmr
