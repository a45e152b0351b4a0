#pragma once

#include <cstdint>
#include <vector>

#include "rmr_random.h"
#include "rmr_txn.h"

namespace rmr {

// Physical register file of both classes with a ready bit per register.
class RegisterFile {
 public:
  // Every architectural register reads zero at reset: the integer ones through
  // p0 and fN through FP register N. Every other register holds garbage.
  void reset(const Config& config, Random& random) {
    int_value_.assign(config.int_phys, 0);
    fp_value_.assign(config.fp_phys, 0);
    for (unsigned p = 1; p < config.int_phys; ++p) int_value_[p] = random.next();
    for (unsigned p = config.fp_arch; p < config.fp_phys; ++p) fp_value_[p] = random.next();
    int_ready_.assign(config.int_phys, true);
    fp_ready_.assign(config.fp_phys, true);
  }

  bool valid(bool fp, unsigned preg) const { return preg < (fp ? fp_value_.size() : int_value_.size()); }

  uint64_t read(bool fp, unsigned preg) const { return fp ? fp_value_[preg] : int_value_[preg]; }

  void write(bool fp, unsigned preg, uint64_t value) {
    if (fp) {
      fp_value_[preg] = value;
    } else if (preg != 0) {
      int_value_[preg] = value;
    }
  }

  bool ready(bool fp, unsigned preg) const { return fp ? fp_ready_[preg] : int_ready_[preg]; }

  void set_ready(bool fp, unsigned preg, bool ready) {
    if (fp) {
      fp_ready_[preg] = ready;
    } else if (preg != 0) {
      int_ready_[preg] = ready;
    }
  }

 private:
  std::vector<uint64_t> int_value_;
  std::vector<uint64_t> fp_value_;
  std::vector<bool> int_ready_;
  std::vector<bool> fp_ready_;
};

}  // namespace rmr
