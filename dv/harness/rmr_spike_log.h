#pragma once

#include <cstdint>
#include <string>

#include "rmr_path.h"

namespace rmr {

// Reads the commit log of a reference run. Lines before the program's entry
// point come from the boot ROM and are skipped. The path ends with the first
// store to the tohost symbol.
class SpikeLog {
 public:
  static bool read(const std::string& file, uint64_t entry, uint64_t tohost, Path* path, std::string* error);
};

}  // namespace rmr
