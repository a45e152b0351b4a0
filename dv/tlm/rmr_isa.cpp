#include "rmr_isa.h"

namespace rmr {

namespace {

// OPCODES
constexpr unsigned kLui = 0x37;
constexpr unsigned kAuipc = 0x17;
constexpr unsigned kJal = 0x6f;
constexpr unsigned kJalr = 0x67;
constexpr unsigned kBranch = 0x63;
constexpr unsigned kLoad = 0x03;
constexpr unsigned kStore = 0x23;
constexpr unsigned kOpImm = 0x13;
constexpr unsigned kOpImm32 = 0x1b;
constexpr unsigned kOp = 0x33;
constexpr unsigned kOp32 = 0x3b;
constexpr unsigned kAmo = 0x2f;
constexpr unsigned kSystem = 0x73;
constexpr unsigned kLoadFp = 0x07;
constexpr unsigned kStoreFp = 0x27;
constexpr unsigned kMadd = 0x43;
constexpr unsigned kMsub = 0x47;
constexpr unsigned kNmsub = 0x4b;
constexpr unsigned kNmadd = 0x4f;
constexpr unsigned kOpFp = 0x53;

constexpr unsigned kFunct7Sub = 0x20;
constexpr unsigned kFunct7FsgnjD = 0x11;

}  // namespace

UopClass classify(const Config& cfg, uint32_t insn) {
  UopClass u;
  const unsigned opcode = insn & 0x7f;
  const unsigned funct3 = (insn >> 12) & 7;
  const unsigned funct7 = insn >> 25;
  const unsigned funct5 = insn >> 27;
  const uint32_t imm12 = insn >> 20;

  // The formal build keeps only the low bits of every register field.
  const unsigned rd_int = ((insn >> 7) & 31) % cfg.int_arch;
  const unsigned rs1_int = ((insn >> 15) & 31) % cfg.int_arch;
  const unsigned rs2_int = ((insn >> 20) & 31) % cfg.int_arch;
  const unsigned rd_fp = ((insn >> 7) & 31) % cfg.fp_arch;
  const unsigned rs1_fp = ((insn >> 15) & 31) % cfg.fp_arch;
  const unsigned rs2_fp = ((insn >> 20) & 31) % cfg.fp_arch;
  const unsigned rs3_fp = ((insn >> 27) & 31) % cfg.fp_arch;

  auto int_rd = [&] {
    if (rd_int != 0) u.rd = {true, false, rd_int};
  };
  auto fp_rd = [&] { u.rd = {true, true, rd_fp}; };
  auto int_src = [&](unsigned index, unsigned arch) { u.src[index] = {true, false, arch}; };
  auto fp_src = [&](unsigned index, unsigned arch) { u.src[index] = {true, true, arch}; };

  switch (opcode) {
    case kLui:
      int_rd();
      u.zero_idiom = (insn >> 12) == 0;
      break;
    case kAuipc:
    case kJal:
      int_rd();
      break;
    case kJalr:
      int_rd();
      int_src(0, rs1_int);
      u.branch = true;
      break;
    case kBranch:
      int_src(0, rs1_int);
      int_src(1, rs2_int);
      u.branch = true;
      break;
    case kLoad:
      int_rd();
      int_src(0, rs1_int);
      u.mem = funct3 == 3 ? MemKind::Ld : MemKind::OtherLoad;
      break;
    case kStore:
      int_src(0, rs1_int);
      int_src(1, rs2_int);
      u.mem = funct3 == 3 ? MemKind::Sd : MemKind::OtherStore;
      break;
    case kOpImm:
      int_rd();
      int_src(0, rs1_int);
      switch (funct3) {
        case 0:  // addi
          u.zero_idiom = rs1_int == 0 && imm12 == 0;
          u.move = rs1_int != 0 && imm12 == 0;
          break;
        case 4:  // xori
        case 6:  // ori
          u.zero_idiom = rs1_int == 0 && imm12 == 0;
          break;
        case 7:  // andi
          u.zero_idiom = rs1_int == 0 || imm12 == 0;
          break;
        default:
          break;
      }
      break;
    case kOpImm32:
      int_rd();
      int_src(0, rs1_int);
      u.zero_idiom = funct3 == 0 && rs1_int == 0 && imm12 == 0;  // addiw
      break;
    case kOp:
      int_rd();
      int_src(0, rs1_int);
      int_src(1, rs2_int);
      if (funct7 == 0 && (funct3 == 0 || funct3 == 6)) {  // add, or
        u.zero_idiom = rs1_int == 0 && rs2_int == 0;
        u.move = (rs1_int == 0) != (rs2_int == 0);
      } else if ((funct7 == kFunct7Sub && funct3 == 0) || (funct7 == 0 && funct3 == 4)) {  // sub, xor
        u.zero_idiom = rs1_int == rs2_int;
      } else if (funct7 == 0 && funct3 == 7) {  // and
        u.zero_idiom = rs1_int == 0 || rs2_int == 0;
      }
      break;
    case kOp32:
      int_rd();
      int_src(0, rs1_int);
      int_src(1, rs2_int);
      if (funct7 == 0 && funct3 == 0) {  // addw
        u.zero_idiom = rs1_int == 0 && rs2_int == 0;
      } else if (funct7 == kFunct7Sub && funct3 == 0) {  // subw
        u.zero_idiom = rs1_int == rs2_int;
      }
      break;
    case kAmo:
      int_rd();
      int_src(0, rs1_int);
      int_src(1, rs2_int);
      break;
    case kSystem:
      if (funct3 >= 1 && funct3 <= 3) {
        int_rd();
        int_src(0, rs1_int);
      } else if (funct3 >= 5) {
        int_rd();
      }
      break;
    case kLoadFp:
      fp_rd();
      int_src(0, rs1_int);
      u.mem = funct3 == 3 ? MemKind::Fld : MemKind::OtherLoad;
      break;
    case kStoreFp:
      int_src(0, rs1_int);
      fp_src(1, rs2_fp);
      u.mem = funct3 == 3 ? MemKind::Fsd : MemKind::OtherStore;
      break;
    case kMadd:
    case kMsub:
    case kNmsub:
    case kNmadd:
      fp_rd();
      fp_src(0, rs1_fp);
      fp_src(1, rs2_fp);
      fp_src(2, rs3_fp);
      break;
    case kOpFp:
      switch (funct5) {
        case 0x00:
        case 0x01:
        case 0x02:
        case 0x03:
        case 0x04:
        case 0x05:
          fp_rd();
          fp_src(0, rs1_fp);
          fp_src(1, rs2_fp);
          u.move = funct7 == kFunct7FsgnjD && funct3 == 0 && rs1_fp == rs2_fp;
          break;
        case 0x0b:
        case 0x08:
          fp_rd();
          fp_src(0, rs1_fp);
          break;
        case 0x14:
          int_rd();
          fp_src(0, rs1_fp);
          fp_src(1, rs2_fp);
          break;
        case 0x18:
        case 0x1c:
          int_rd();
          fp_src(0, rs1_fp);
          break;
        case 0x1a:
        case 0x1e:
          fp_rd();
          int_src(0, rs1_int);
          break;
        default:
          break;
      }
      break;
    default:
      break;
  }

  // Both marks need a destination to act on.
  u.zero_idiom = u.zero_idiom && u.rd.valid && !u.rd.fp;
  u.move = u.move && u.rd.valid;
  return u;
}

}  // namespace rmr
