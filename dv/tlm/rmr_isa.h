#pragma once

#include <array>
#include <cstdint>

#include "rmr_txn.h"

namespace rmr {

// Memory kinds that take part in bypass. Narrower accesses are other loads
// and other stores.
enum class MemKind { None, Ld, Fld, Sd, Fsd, OtherLoad, OtherStore };

struct RegRef {
  bool valid = false;
  bool fp = false;
  unsigned arch = 0;
};

// Register fields and marks of one instruction word, as the block reads them.
struct UopClass {
  RegRef rd;
  std::array<RegRef, 3> src{};  // rs1, rs2, rs3
  bool branch = false;
  bool zero_idiom = false;
  bool move = false;
  MemKind mem = MemKind::None;

  // ld with a destination, or fld
  bool eligible_load() const { return (mem == MemKind::Ld && rd.valid) || mem == MemKind::Fld; }
  bool store() const { return mem == MemKind::Sd || mem == MemKind::Fsd || mem == MemKind::OtherStore; }
};

UopClass classify(const Config& cfg, uint32_t insn);

}  // namespace rmr
