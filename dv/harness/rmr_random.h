#pragma once

#include <cstdint>
#include <random>

namespace rmr {

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t next() { return engine_(); }

  // Uniform in [0, bound); bound 0 gives 0.
  uint64_t below(uint64_t bound) { return bound == 0 ? 0 : engine_() % bound; }

  // Uniform in [low, high].
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }

  bool chance(double probability) {
    if (probability <= 0.0) return false;
    if (probability >= 1.0) return true;
    return static_cast<double>(engine_() >> 11) * 0x1.0p-53 < probability;
  }

 private:
  std::mt19937_64 engine_;
};

}  // namespace rmr
