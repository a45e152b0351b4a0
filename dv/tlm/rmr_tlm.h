#pragma once

#include <cstdint>
#include <memory>
#include <string>

#include "rmr_txn.h"

namespace rmr {

class TlmState;

class Tlm {
 public:
  explicit Tlm(const Config& cfg);
  ~Tlm();
  Tlm(const Tlm&) = delete;
  Tlm& operator=(const Tlm&) = delete;

  void reset();
  void step(const Cycle& cycle);
  bool failed() const;
  const std::string& error() const;
  uint64_t groups_checked() const;

 private:
  std::unique_ptr<TlmState> state_;
};

}  // namespace rmr
