#pragma once

#include <cstdint>

#include "rmr_path.h"

namespace rmr {

class Random;

// A correct path made of random instructions, run on a plain in-order
// interpreter to give the values the harness checks against. Memory starts
// as zeros.
class RandomProgram {
 public:
  static Path generate(Random& random, unsigned length, unsigned int_regs, unsigned fp_regs);
};

}  // namespace rmr
