#include "rmr_insn_generator.h"

namespace rmr {

namespace {

constexpr unsigned kOp = 0x33;
constexpr unsigned kOp32 = 0x3b;
constexpr unsigned kOpImm = 0x13;
constexpr unsigned kOpImm32 = 0x1b;
constexpr unsigned kOpFp = 0x53;
constexpr unsigned kDouble = 1;  // fmt field of double precision

}  // namespace

// ENCODERS
uint32_t InsnGenerator::r_type(unsigned funct7, unsigned rs2, unsigned rs1, unsigned funct3, unsigned rd,
                               unsigned opcode) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t InsnGenerator::i_type(int32_t imm, unsigned rs1, unsigned funct3, unsigned rd, unsigned opcode) {
  return (static_cast<uint32_t>(imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode;
}

uint32_t InsnGenerator::s_type(int32_t imm, unsigned rs2, unsigned rs1, unsigned funct3, unsigned opcode) {
  const uint32_t value = static_cast<uint32_t>(imm) & 0xfff;
  return ((value >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((value & 0x1f) << 7) | opcode;
}

uint32_t InsnGenerator::b_type(int32_t imm, unsigned rs2, unsigned rs1, unsigned funct3) {
  const uint32_t value = static_cast<uint32_t>(imm) & 0x1fff;
  return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3f) << 25) | (rs2 << 20) | (rs1 << 15) |
         (funct3 << 12) | (((value >> 1) & 0xf) << 8) | (((value >> 11) & 1) << 7) | 0x63;
}

uint32_t InsnGenerator::u_type(uint32_t imm, unsigned rd, unsigned opcode) {
  return (imm & 0xfffff000u) | (rd << 7) | opcode;
}

uint32_t InsnGenerator::j_type(int32_t imm, unsigned rd) {
  const uint32_t value = static_cast<uint32_t>(imm) & 0x1fffff;
  return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3ff) << 21) | (((value >> 11) & 1) << 20) |
         (((value >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}

uint32_t InsnGenerator::r4_type(unsigned rs3, unsigned rs2, unsigned rs1, unsigned rm, unsigned rd,
                                unsigned opcode) {
  return (rs3 << 27) | (kDouble << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | opcode;
}

// GROUPS OF INSTRUCTIONS
uint32_t InsnGenerator::integer_op(Random& random) const {
  const unsigned rd = int_reg(random);
  const unsigned rs1 = int_reg(random);
  const unsigned rs2 = int_reg(random);
  switch (random.below(6)) {
    case 0: {
      static constexpr unsigned kFunct3[] = {0, 1, 2, 3, 4, 5, 6, 7};
      const unsigned funct3 = kFunct3[random.below(8)];
      const bool alt = (funct3 == 0 || funct3 == 5) && random.chance(0.4);
      return r_type(alt ? 0x20 : 0, rs2, rs1, funct3, rd, kOp);
    }
    case 1: {
      static constexpr unsigned kFunct3[] = {0, 1, 5};
      const unsigned funct3 = kFunct3[random.below(3)];
      const bool alt = funct3 != 1 && random.chance(0.4);
      return r_type(alt ? 0x20 : 0, rs2, rs1, funct3, rd, kOp32);
    }
    case 2:
      if (random.chance(0.5)) return r_type(1, rs2, rs1, static_cast<unsigned>(random.below(8)), rd, kOp);
      {
        static constexpr unsigned kFunct3[] = {0, 4, 5, 6, 7};
        return r_type(1, rs2, rs1, kFunct3[random.below(5)], rd, kOp32);
      }
    case 3: {
      const unsigned funct3 = static_cast<unsigned>(random.below(8));
      const int32_t imm = static_cast<int32_t>(random.below(4096)) - 2048;
      if (funct3 == 1) return i_type(imm & 63, rs1, 1, rd, kOpImm);
      if (funct3 == 5) return i_type((imm & 63) | (random.chance(0.5) ? 0x400 : 0), rs1, 5, rd, kOpImm);
      return i_type(imm, rs1, funct3, rd, kOpImm);
    }
    case 4: {
      static constexpr unsigned kFunct3[] = {0, 1, 5};
      const unsigned funct3 = kFunct3[random.below(3)];
      const int32_t imm = static_cast<int32_t>(random.below(4096)) - 2048;
      if (funct3 == 0) return i_type(imm, rs1, 0, rd, kOpImm32);
      return i_type((imm & 31) | (funct3 == 5 && random.chance(0.5) ? 0x400 : 0), rs1, funct3, rd, kOpImm32);
    }
    default:
      return u_type(static_cast<uint32_t>(random.next()), rd, random.chance(0.5) ? 0x37 : 0x17);
  }
}

unsigned InsnGenerator::move_source(Random& random) const {
  const unsigned roll = static_cast<unsigned>(random.below(10));
  if (roll < 4 && last_move_ != 0) return last_move_;
  if (roll < 6 && last_zero_ != 0) return last_zero_;
  return int_reg(random);
}

// Moves, zero idioms and x0 destinations, which the decoder singles out.
uint32_t InsnGenerator::idiom(Random& random) {
  const unsigned rd = int_reg(random);
  const unsigned rs = move_source(random);
  const unsigned roll = static_cast<unsigned>(random.below(16));
  if (roll < 6) {
    if (rd != 0 && rs != 0) last_move_ = rd;
    switch (roll) {
      case 1: return r_type(0, 0, rs, 0, rd, kOp);            // add rd, rs, x0
      case 2: return r_type(0, rs, 0, 0, rd, kOp);            // add rd, x0, rs
      case 3: return r_type(0, rs, 0, 6, rd, kOp);            // or rd, x0, rs
      case 4: return r_type(0, 0, rs, 6, rd, kOp);            // or rd, rs, x0
      default: return i_type(0, rs, 0, rd, kOpImm);           // addi rd, rs, 0
    }
  }
  if (roll < 9) {
    const unsigned fd = fp_reg(random);
    const unsigned fs = random.chance(0.4) ? last_fp_move_ : fp_reg(random);
    if (roll == 8) return r_type(0x10, fs, fs, 0, fd, kOpFp);  // fsgnj.s fd, fs, fs, no move
    last_fp_move_ = fd;
    return r_type(0x11, fs, fs, 0, fd, kOpFp);                 // fsgnj.d fd, fs, fs
  }
  if (rd != 0 && roll < 14) last_zero_ = rd;
  switch (roll) {
    case 9: return r_type(0, rs, rs, 4, rd, kOp);              // xor rd, rs, rs
    case 10: return r_type(0x20, rs, rs, 0, rd, kOp32);        // subw rd, rs, rs
    case 11: return i_type(0, 0, 7, rd, kOpImm);               // andi rd, x0, 0
    case 12: return u_type(0, rd, 0x37);                       // lui rd, 0
    case 13: return i_type(0, 0, 0, rd, kOpImm);               // addi rd, x0, 0
    default: return i_type(static_cast<int32_t>(random.below(64)), rs, 0, 0, kOpImm);  // addi x0, rs, imm
  }
}

uint32_t InsnGenerator::fp_op(Random& random) const {
  const unsigned fd = fp_reg(random);
  const unsigned fs1 = fp_reg(random);
  const unsigned fs2 = fp_reg(random);
  const unsigned fs3 = fp_reg(random);
  const unsigned rd = int_reg(random);
  const unsigned rs1 = int_reg(random);
  const unsigned rm = random.chance(0.5) ? 0 : 7;
  switch (random.below(12)) {
    case 0: return r_type((static_cast<unsigned>(random.below(4)) << 2) | kDouble, fs2, fs1, rm, fd, kOpFp);
    case 1: return r_type(0x2d, 0, fs1, rm, fd, kOpFp);                                    // fsqrt.d
    case 2: return r_type(0x11, fs2, fs1, static_cast<unsigned>(random.below(3)), fd, kOpFp);
    case 3: return r_type(0x15, fs2, fs1, static_cast<unsigned>(random.below(2)), fd, kOpFp);
    case 4: return r_type(0x51, fs2, fs1, static_cast<unsigned>(random.below(3)), rd, kOpFp);
    case 5: {
      static constexpr unsigned kRm[] = {0, 1, 2, 3, 4, 7};
      return r_type(0x61, static_cast<unsigned>(random.below(4)), fs1, kRm[random.below(6)], rd, kOpFp);
    }
    case 6: return r_type(0x69, static_cast<unsigned>(random.below(4)), rs1, rm, fd, kOpFp);
    case 7: return r_type(0x71, 0, fs1, 0, rd, kOpFp);                                     // fmv.x.d
    case 8: return r_type(0x79, 0, rs1, 0, fd, kOpFp);                                     // fmv.d.x
    default: {
      static constexpr unsigned kOpcode[] = {0x43, 0x47, 0x4b, 0x4f};
      return r4_type(fs3, fs2, fs1, rm, fd, kOpcode[random.below(4)]);
    }
  }
}

uint32_t InsnGenerator::memory_op(Random& random, bool store, const Mix& mix) const {
  // ld, lw, lh, lbu, lwu, fld (or flw) or sd, sw, sh, sb, fsd (or fsw)
  static constexpr unsigned kLoadFunct3[] = {3, 2, 1, 4, 6, 3};
  static constexpr unsigned kStoreFunct3[] = {3, 2, 1, 0, 3};
  const unsigned choice = static_cast<unsigned>(random.below(store ? 5 : 6));
  const bool fp = choice == (store ? 4u : 5u);
  unsigned funct3 = store ? kStoreFunct3[choice] : kLoadFunct3[choice];
  if (fp && mix.fsw > 0 && random.chance(mix.fsw)) funct3 = 2;
  const unsigned size = 1u << (funct3 & 3);
  const bool from_zero = store || random.chance(0.7);
  const unsigned base = from_zero ? 0 : int_reg(random);
  const int32_t imm = from_zero
                          ? static_cast<int32_t>(random.below(kScratchBytes / size) * size)
                          : static_cast<int32_t>(random.below(4096)) - 2048;
  if (store) {
    const unsigned data = fp ? fp_reg(random) : int_reg(random);
    return s_type(imm, data, base, funct3, fp ? 0x27 : 0x23);
  }
  const unsigned rd = fp ? fp_reg(random) : int_reg(random);
  return i_type(imm, base, funct3, rd, fp ? 0x07 : 0x03);
}

// csrrs, csrrc or csrrw and their immediate forms on fflags, frm or fcsr
uint32_t InsnGenerator::csr_op(Random& random) const {
  static constexpr unsigned kFunct3[] = {1, 2, 3, 5, 6, 7};
  const unsigned csr = static_cast<unsigned>(random.range(1, 3));
  const unsigned funct3 = kFunct3[random.below(6)];
  const unsigned source = funct3 < 4 ? int_reg(random) : static_cast<unsigned>(random.below(32));
  return i_type(static_cast<int32_t>(csr), source, funct3, int_reg(random), 0x73);
}

uint32_t InsnGenerator::next(Random& random, const Mix& mix) {
  if (mix.csrs && random.chance(0.03)) return csr_op(random);
  if (mix.fp > 0 && random.chance(mix.fp)) return fp_op(random);
  const unsigned roll = static_cast<unsigned>(random.below(100));
  if (roll < 32) return integer_op(random);
  if (roll < 50) return idiom(random);
  if (roll < 65) return fp_op(random);
  if (roll < 75) {
    const int32_t offset = static_cast<int32_t>(random.range(1, 16)) * 4 * (random.chance(0.3) ? -1 : 1);
    static constexpr unsigned kFunct3[] = {0, 1, 4, 5, 6, 7};
    return b_type(offset, int_reg(random), int_reg(random), kFunct3[random.below(6)]);
  }
  if (roll < 86) return memory_op(random, false, mix);
  if (mix.stores && roll < 96) return memory_op(random, true, mix);
  if (mix.jumps && roll < 98) {
    return j_type(static_cast<int32_t>(random.range(1, 16)) * 4, int_reg(random));
  }
  if (mix.jumps) {
    // jalr from x0 jumps to an absolute word address below the scratch area's end
    return i_type(static_cast<int32_t>(random.below(kScratchBytes / 4) * 4), 0, 0, int_reg(random), 0x67);
  }
  return integer_op(random);
}

}  // namespace rmr
