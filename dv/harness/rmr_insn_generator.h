#pragma once

#include <cstdint>

#include "rmr_random.h"

namespace rmr {

// Random legal instructions of the executed subset, on the registers that the
// build has. Loads and stores addressed from x0 fall in [0, kScratchBytes).
// Moves often read the destination of the last move or zero idiom, so the
// stream holds move chains and moves from registers mapped to int p0.
class InsnGenerator {
 public:
  static constexpr unsigned kScratchBytes = 2048;

  struct Mix {
    bool stores = false;
    bool jumps = false;
    bool csrs = false;   // CSR reads and writes of the FP status, for wrong paths only
    double fp = 0.0;     // extra share of FP arithmetic
    double fsw = 0.0;    // share of FP loads and stores that are flw and fsw
  };

  InsnGenerator(unsigned int_regs, unsigned fp_regs) : int_regs_(int_regs), fp_regs_(fp_regs) {}

  uint32_t next(Random& random, const Mix& mix);

  // ENCODERS
  static uint32_t r_type(unsigned funct7, unsigned rs2, unsigned rs1, unsigned funct3, unsigned rd, unsigned opcode);
  static uint32_t i_type(int32_t imm, unsigned rs1, unsigned funct3, unsigned rd, unsigned opcode);
  static uint32_t s_type(int32_t imm, unsigned rs2, unsigned rs1, unsigned funct3, unsigned opcode);
  static uint32_t b_type(int32_t imm, unsigned rs2, unsigned rs1, unsigned funct3);
  static uint32_t u_type(uint32_t imm, unsigned rd, unsigned opcode);
  static uint32_t j_type(int32_t imm, unsigned rd);
  static uint32_t r4_type(unsigned rs3, unsigned rs2, unsigned rs1, unsigned rm, unsigned rd, unsigned opcode);

 private:
  unsigned int_reg(Random& random) const { return static_cast<unsigned>(random.below(int_regs_)); }
  unsigned fp_reg(Random& random) const { return static_cast<unsigned>(random.below(fp_regs_)); }
  uint32_t integer_op(Random& random) const;
  uint32_t idiom(Random& random);
  unsigned move_source(Random& random) const;
  uint32_t fp_op(Random& random) const;
  uint32_t memory_op(Random& random, bool store, const Mix& mix) const;
  uint32_t csr_op(Random& random) const;

  unsigned int_regs_;
  unsigned fp_regs_;
  unsigned last_move_ = 0;     // integer destination of the last move
  unsigned last_zero_ = 0;     // destination of the last zero idiom
  unsigned last_fp_move_ = 0;
};

}  // namespace rmr
