#pragma once

#include <array>
#include <cstdint>

#include "rmr_txn.h"

namespace rmr {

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
};

UopClass classify(const Config& cfg, uint32_t insn);

}  // namespace rmr
