#include "rmr_fpu.h"

#include <cmath>
#include <cstring>

namespace rmr {

namespace {

double as_double(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint64_t as_bits(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint64_t canonical(double value) { return std::isnan(value) ? Fpu::kCanonicalNan : as_bits(value); }

double round_to_integer(double value, unsigned rm) {
  switch (rm) {
    case 1: return std::trunc(value);
    case 2: return std::floor(value);
    case 3: return std::ceil(value);
    case 4: return std::round(value);
    default: return std::nearbyint(value);  // the host runs round to nearest even
  }
}

}  // namespace

uint64_t Fpu::add(uint64_t a, uint64_t b) { return canonical(as_double(a) + as_double(b)); }

uint64_t Fpu::sub(uint64_t a, uint64_t b) { return canonical(as_double(a) - as_double(b)); }

uint64_t Fpu::mul(uint64_t a, uint64_t b) { return canonical(as_double(a) * as_double(b)); }

uint64_t Fpu::div(uint64_t a, uint64_t b) { return canonical(as_double(a) / as_double(b)); }

uint64_t Fpu::sqrt(uint64_t a) { return canonical(std::sqrt(as_double(a))); }

uint64_t Fpu::fused(uint64_t a, uint64_t b, uint64_t c, bool negate_product, bool negate_addend) {
  const double product_sign = negate_product ? -as_double(a) : as_double(a);
  const double addend = negate_addend ? -as_double(c) : as_double(c);
  return canonical(std::fma(product_sign, as_double(b), addend));
}

uint64_t Fpu::sign_inject(uint64_t a, uint64_t b, unsigned funct3) {
  constexpr uint64_t kSign = uint64_t{1} << 63;
  uint64_t sign = b & kSign;
  if (funct3 == 1) sign ^= kSign;
  if (funct3 == 2) sign = (a ^ b) & kSign;
  return (a & ~kSign) | sign;
}

uint64_t Fpu::min(uint64_t a, uint64_t b) {
  const double x = as_double(a);
  const double y = as_double(b);
  if (std::isnan(x) && std::isnan(y)) return kCanonicalNan;
  if (std::isnan(x)) return b;
  if (std::isnan(y)) return a;
  if (x == y) return (a >> 63) ? a : b;  // -0 is below +0
  return x < y ? a : b;
}

uint64_t Fpu::max(uint64_t a, uint64_t b) {
  const double x = as_double(a);
  const double y = as_double(b);
  if (std::isnan(x) && std::isnan(y)) return kCanonicalNan;
  if (std::isnan(x)) return b;
  if (std::isnan(y)) return a;
  if (x == y) return (a >> 63) ? b : a;
  return x > y ? a : b;
}

uint64_t Fpu::compare(uint64_t a, uint64_t b, unsigned funct3) {
  const double x = as_double(a);
  const double y = as_double(b);
  switch (funct3) {
    case 2: return x == y ? 1 : 0;
    case 1: return x < y ? 1 : 0;
    default: return x <= y ? 1 : 0;
  }
}

uint64_t Fpu::to_int(uint64_t a, unsigned rm, unsigned kind) {
  const double value = as_double(a);
  const bool nan = std::isnan(value);
  const double rounded = nan ? 0.0 : round_to_integer(value, rm);
  switch (kind) {
    case 0: {
      int32_t result;
      if (nan || rounded > 2147483647.0) {
        result = INT32_MAX;
      } else if (rounded < -2147483648.0) {
        result = INT32_MIN;
      } else {
        result = static_cast<int32_t>(rounded);
      }
      return static_cast<uint64_t>(static_cast<int64_t>(result));
    }
    case 1: {
      uint32_t result;
      if (nan || rounded > 4294967295.0) {
        result = UINT32_MAX;
      } else if (rounded < 0.0) {
        result = 0;
      } else {
        result = static_cast<uint32_t>(rounded);
      }
      return static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(result)));
    }
    case 2:
      if (nan || rounded >= 9223372036854775808.0) return static_cast<uint64_t>(INT64_MAX);
      if (rounded < -9223372036854775808.0) return static_cast<uint64_t>(INT64_MIN);
      return static_cast<uint64_t>(static_cast<int64_t>(rounded));
    default:
      if (nan || rounded >= 18446744073709551616.0) return UINT64_MAX;
      if (rounded < 0.0) return 0;
      return static_cast<uint64_t>(rounded);
  }
}

uint64_t Fpu::from_int(uint64_t a, unsigned kind) {
  switch (kind) {
    case 0: return as_bits(static_cast<double>(static_cast<int32_t>(a)));
    case 1: return as_bits(static_cast<double>(static_cast<uint32_t>(a)));
    case 2: return as_bits(static_cast<double>(static_cast<int64_t>(a)));
    default: return as_bits(static_cast<double>(a));
  }
}

}  // namespace rmr
