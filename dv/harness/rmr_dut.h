#pragma once

#include <array>
#include <memory>

#include "rmr_txn.h"

class VerilatedContext;
class Vrmr_tb_top;

namespace rmr {

// Inputs of the block for one cycle.
struct DutInputs {
  bool rst_n = true;
  bool decode_valid = false;
  DecodeGroup decode;
  bool dispatch_ready = false;
  std::array<bool, 2> resolve_valid{};
  std::array<Resolve, 2> resolve{};
  bool commit_valid = false;
  Commit commit;
  bool flush_valid = false;
  Flush flush;
};

// Ready and valid levels of the block's outputs.
struct Readies {
  bool decode = false;
  bool dispatch_valid = false;
  std::array<bool, 2> resolve{};
  bool commit = false;
  bool flush = false;
};

// The testbench shell around the block, driven one clock at a time.
class Dut {
 public:
  Dut(VerilatedContext* context, const Config& config);
  ~Dut();

  // Drives the inputs with the clock low and evaluates, so the outputs show
  // the levels of the cycle.
  void drive(const DutInputs& inputs);
  void sample(const DutInputs& inputs, Cycle* cycle) const;
  void rising_edge();

  Readies readies() const;
  bool recovering() const;       // level after the last edge
  bool design_error() const;     // an assertion or $error fired

 private:
  VerilatedContext* context_;
  Config config_;
  std::unique_ptr<Vrmr_tb_top> top_;
};

}  // namespace rmr
