#pragma once

#include <cstdint>

namespace rmr {
namespace insn {

// FORMATS
constexpr uint32_t r_type(uint32_t funct7, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t op) {
  return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | op;
}
constexpr uint32_t r4_type(uint32_t rs3, uint32_t fmt, uint32_t rs2, uint32_t rs1, uint32_t rm, uint32_t rd,
                           uint32_t op) {
  return (rs3 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | op;
}
constexpr uint32_t i_type(int32_t imm, uint32_t rs1, uint32_t funct3, uint32_t rd, uint32_t op) {
  return (static_cast<uint32_t>(imm & 0xfff) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | op;
}
constexpr uint32_t s_type(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t funct3, uint32_t op) {
  const uint32_t value = static_cast<uint32_t>(imm & 0xfff);
  return ((value >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | ((value & 0x1f) << 7) | op;
}
constexpr uint32_t b_type(int32_t offset, uint32_t rs2, uint32_t rs1, uint32_t funct3) {
  const uint32_t value = static_cast<uint32_t>(offset & 0x1ffe);
  return (((value >> 12) & 1) << 31) | (((value >> 5) & 0x3f) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) |
         (((value >> 1) & 0xf) << 8) | (((value >> 11) & 1) << 7) | 0x63;
}
constexpr uint32_t u_type(uint32_t imm20, uint32_t rd, uint32_t op) { return (imm20 << 12) | (rd << 7) | op; }
constexpr uint32_t j_type(int32_t offset, uint32_t rd) {
  const uint32_t value = static_cast<uint32_t>(offset & 0x1ffffe);
  return (((value >> 20) & 1) << 31) | (((value >> 1) & 0x3ff) << 21) | (((value >> 11) & 1) << 20) |
         (((value >> 12) & 0xff) << 12) | (rd << 7) | 0x6f;
}

// INTEGER
constexpr uint32_t add(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 0, rd, 0x33); }
constexpr uint32_t sub(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x20, rs2, rs1, 0, rd, 0x33); }
constexpr uint32_t xor_(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 4, rd, 0x33); }
constexpr uint32_t or_(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 6, rd, 0x33); }
constexpr uint32_t and_(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 7, rd, 0x33); }
constexpr uint32_t mul(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x01, rs2, rs1, 0, rd, 0x33); }
constexpr uint32_t addw(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 0, rd, 0x3b); }
constexpr uint32_t subw(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x20, rs2, rs1, 0, rd, 0x3b); }
constexpr uint32_t addi(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 0, rd, 0x13); }
constexpr uint32_t xori(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 4, rd, 0x13); }
constexpr uint32_t ori(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 6, rd, 0x13); }
constexpr uint32_t andi(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 7, rd, 0x13); }
constexpr uint32_t slli(uint32_t rd, uint32_t rs1, uint32_t shamt) { return i_type(shamt, rs1, 1, rd, 0x13); }
constexpr uint32_t addiw(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 0, rd, 0x1b); }
constexpr uint32_t lui(uint32_t rd, uint32_t imm20) { return u_type(imm20, rd, 0x37); }
constexpr uint32_t auipc(uint32_t rd, uint32_t imm20) { return u_type(imm20, rd, 0x17); }

// MEMORY
constexpr uint32_t ld(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 3, rd, 0x03); }
constexpr uint32_t lw(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 2, rd, 0x03); }
constexpr uint32_t sd(uint32_t rs2, uint32_t rs1, int32_t imm) { return s_type(imm, rs2, rs1, 3, 0x23); }
constexpr uint32_t sw(uint32_t rs2, uint32_t rs1, int32_t imm) { return s_type(imm, rs2, rs1, 2, 0x23); }
constexpr uint32_t fld(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 3, rd, 0x07); }
constexpr uint32_t fsd(uint32_t rs2, uint32_t rs1, int32_t imm) { return s_type(imm, rs2, rs1, 3, 0x27); }
constexpr uint32_t flw(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 2, rd, 0x07); }
constexpr uint32_t fsw(uint32_t rs2, uint32_t rs1, int32_t imm) { return s_type(imm, rs2, rs1, 2, 0x27); }
constexpr uint32_t amoadd_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x00, rs2, rs1, 3, rd, 0x2f); }

// CONTROL
constexpr uint32_t beq(uint32_t rs1, uint32_t rs2, int32_t offset) { return b_type(offset, rs2, rs1, 0); }
constexpr uint32_t bne(uint32_t rs1, uint32_t rs2, int32_t offset) { return b_type(offset, rs2, rs1, 1); }
constexpr uint32_t jal(uint32_t rd, int32_t offset) { return j_type(offset, rd); }
constexpr uint32_t jalr(uint32_t rd, uint32_t rs1, int32_t imm) { return i_type(imm, rs1, 0, rd, 0x67); }

// SYSTEM
constexpr uint32_t csrrw(uint32_t rd, uint32_t csr, uint32_t rs1) { return i_type(csr, rs1, 1, rd, 0x73); }
constexpr uint32_t csrrsi(uint32_t rd, uint32_t csr, uint32_t uimm) { return i_type(csr, uimm, 6, rd, 0x73); }
constexpr uint32_t ecall() { return 0x00000073; }
constexpr uint32_t fence() { return 0x0ff0000f; }

// FLOATING POINT (double unless named)
constexpr uint32_t fadd_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x01, rs2, rs1, 7, rd, 0x53); }
constexpr uint32_t fmul_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x09, rs2, rs1, 7, rd, 0x53); }
constexpr uint32_t fsgnj_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x11, rs2, rs1, 0, rd, 0x53); }
constexpr uint32_t fsgnj_s(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x10, rs2, rs1, 0, rd, 0x53); }
constexpr uint32_t fsgnjn_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x11, rs2, rs1, 1, rd, 0x53); }
constexpr uint32_t fsqrt_d(uint32_t rd, uint32_t rs1) { return r_type(0x2d, 0, rs1, 7, rd, 0x53); }
constexpr uint32_t fcvt_s_d(uint32_t rd, uint32_t rs1) { return r_type(0x20, 1, rs1, 7, rd, 0x53); }
constexpr uint32_t feq_d(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0x51, rs2, rs1, 2, rd, 0x53); }
constexpr uint32_t fcvt_l_d(uint32_t rd, uint32_t rs1) { return r_type(0x61, 2, rs1, 7, rd, 0x53); }
constexpr uint32_t fmv_x_d(uint32_t rd, uint32_t rs1) { return r_type(0x71, 0, rs1, 0, rd, 0x53); }
constexpr uint32_t fcvt_d_l(uint32_t rd, uint32_t rs1) { return r_type(0x69, 2, rs1, 7, rd, 0x53); }
constexpr uint32_t fmv_d_x(uint32_t rd, uint32_t rs1) { return r_type(0x79, 0, rs1, 0, rd, 0x53); }
constexpr uint32_t fmadd_d(uint32_t rd, uint32_t rs1, uint32_t rs2, uint32_t rs3) {
  return r4_type(rs3, 1, rs2, rs1, 7, rd, 0x43);
}
constexpr uint32_t fnmsub_d(uint32_t rd, uint32_t rs1, uint32_t rs2, uint32_t rs3) {
  return r4_type(rs3, 1, rs2, rs1, 7, rd, 0x4b);
}

// OTHER ENCODINGS
constexpr uint32_t custom0(uint32_t rd, uint32_t rs1, uint32_t rs2) { return r_type(0, rs2, rs1, 0, rd, 0x0b); }
constexpr uint32_t opfp_reserved(uint32_t rd, uint32_t rs1, uint32_t rs2) {
  return r_type(0x31, rs2, rs1, 0, rd, 0x53);  // funct5 01100 is no OP-FP class
}
constexpr uint32_t nop() { return addi(0, 0, 0); }

}  // namespace insn
}  // namespace rmr
