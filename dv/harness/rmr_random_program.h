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
  // fp raises the share of FP arithmetic, and fsw that of flw and fsw among
  // FP loads and stores.
  static Path generate(Random& random, unsigned length, unsigned int_regs, unsigned fp_regs, double fp = 0.0,
                       double fsw = 0.0);
};

}  // namespace rmr
