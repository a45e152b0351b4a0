#pragma once

#include <cstdint>

namespace rmr {

// Double-precision operations on raw register bits, with RISC-V results:
// canonical NaN, fmin and fmax on NaN and signed zero, saturating conversions.
class Fpu {
 public:
  static constexpr uint64_t kCanonicalNan = 0x7ff8000000000000ull;

  static uint64_t add(uint64_t a, uint64_t b);
  static uint64_t sub(uint64_t a, uint64_t b);
  static uint64_t mul(uint64_t a, uint64_t b);
  static uint64_t div(uint64_t a, uint64_t b);
  static uint64_t sqrt(uint64_t a);
  static uint64_t fused(uint64_t a, uint64_t b, uint64_t c, bool negate_product, bool negate_addend);
  static uint64_t sign_inject(uint64_t a, uint64_t b, unsigned funct3);
  static uint64_t min(uint64_t a, uint64_t b);
  static uint64_t max(uint64_t a, uint64_t b);
  static uint64_t compare(uint64_t a, uint64_t b, unsigned funct3);  // 2 feq, 1 flt, 0 fle

  // kind: 0 w, 1 wu, 2 l, 3 lu. rm is the resolved rounding mode.
  static uint64_t to_int(uint64_t a, unsigned rm, unsigned kind);
  static uint64_t from_int(uint64_t a, unsigned kind);
};

}  // namespace rmr
