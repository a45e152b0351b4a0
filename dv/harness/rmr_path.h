#pragma once

#include <cstdint>
#include <vector>

namespace rmr {

// One instruction of the correct path with what the reference recorded for it.
struct PathEntry {
  uint64_t pc = 0;
  uint32_t insn = 0;
  bool writes = false;  // a register write was recorded
  bool write_fp = false;
  unsigned write_reg = 0;
  uint64_t write_value = 0;
  bool memory = false;  // a memory access was recorded
  bool store = false;
  uint64_t address = 0;
  uint64_t store_value = 0;
  unsigned frm = 0;     // dynamic rounding mode in force
};

using Path = std::vector<PathEntry>;

}  // namespace rmr
