#include "rmr_executor.h"

#include <cstdio>

#include "rmr_fpu.h"

namespace rmr {

namespace {

// FIELDS
unsigned bits(uint32_t insn, unsigned high, unsigned low) {
  return (insn >> low) & ((1u << (high - low + 1)) - 1);
}

int64_t sign_extend(uint64_t value, unsigned width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (width == 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

int64_t imm_i(uint32_t insn) { return sign_extend(insn >> 20, 12); }

int64_t imm_s(uint32_t insn) { return sign_extend((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12); }

int64_t imm_b(uint32_t insn) {
  const uint32_t value = (bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                         (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1);
  return sign_extend(value, 13);
}

int64_t imm_u(uint32_t insn) { return sign_extend(insn & 0xfffff000u, 32); }

int64_t imm_j(uint32_t insn) {
  const uint32_t value = (bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                         (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1);
  return sign_extend(value, 21);
}

uint64_t sext32(uint64_t value) { return static_cast<uint64_t>(sign_extend(value, 32)); }

void set_rd(Decoded& d, uint32_t insn, bool fp) {
  d.rd = bits(insn, 11, 7);
  d.rd_fp = fp;
  d.rd_valid = fp || d.rd != 0;
}

void set_src(Decoded& d, unsigned index, uint32_t insn, bool fp) {
  static constexpr unsigned kLow[3] = {15, 20, 27};
  d.src_valid[index] = true;
  d.src_fp[index] = fp;
  d.src[index] = bits(insn, kLow[index] + 4, kLow[index]);
}

// INTEGER OPERATIONS
uint64_t int_op(unsigned funct3, unsigned funct7, uint64_t a, uint64_t b, bool* ok) {
  const int64_t sa = static_cast<int64_t>(a);
  const int64_t sb = static_cast<int64_t>(b);
  if (funct7 == 0x01) {
    switch (funct3) {
      case 0: return a * b;
      case 1: return static_cast<uint64_t>((static_cast<__int128>(sa) * sb) >> 64);
      case 2: return static_cast<uint64_t>((static_cast<__int128>(sa) * static_cast<unsigned __int128>(b)) >> 64);
      case 3: return static_cast<uint64_t>((static_cast<unsigned __int128>(a) * b) >> 64);
      case 4:
        if (b == 0) return ~uint64_t{0};
        if (sa == INT64_MIN && sb == -1) return a;
        return static_cast<uint64_t>(sa / sb);
      case 5: return b == 0 ? ~uint64_t{0} : a / b;
      case 6:
        if (b == 0) return a;
        if (sa == INT64_MIN && sb == -1) return 0;
        return static_cast<uint64_t>(sa % sb);
      default: return b == 0 ? a : a % b;
    }
  }
  const bool alt = funct7 == 0x20;
  if (funct7 != 0 && !(alt && (funct3 == 0 || funct3 == 5))) {
    *ok = false;
    return 0;
  }
  switch (funct3) {
    case 0: return alt ? a - b : a + b;
    case 1: return a << (b & 63);
    case 2: return sa < sb ? 1 : 0;
    case 3: return a < b ? 1 : 0;
    case 4: return a ^ b;
    case 5: return alt ? static_cast<uint64_t>(sa >> (b & 63)) : a >> (b & 63);
    case 6: return a | b;
    default: return a & b;
  }
}

uint64_t int_op32(unsigned funct3, unsigned funct7, uint64_t a, uint64_t b, bool* ok) {
  const uint32_t ua = static_cast<uint32_t>(a);
  const uint32_t ub = static_cast<uint32_t>(b);
  const int32_t sa = static_cast<int32_t>(ua);
  const int32_t sb = static_cast<int32_t>(ub);
  if (funct7 == 0x01) {
    switch (funct3) {
      case 0: return sext32(ua * ub);
      case 4:
        if (ub == 0) return ~uint64_t{0};
        if (sa == INT32_MIN && sb == -1) return sext32(ua);
        return sext32(static_cast<uint32_t>(sa / sb));
      case 5: return ub == 0 ? ~uint64_t{0} : sext32(ua / ub);
      case 6:
        if (ub == 0) return sext32(ua);
        if (sa == INT32_MIN && sb == -1) return 0;
        return sext32(static_cast<uint32_t>(sa % sb));
      case 7: return ub == 0 ? sext32(ua) : sext32(ua % ub);
      default: *ok = false; return 0;
    }
  }
  const bool alt = funct7 == 0x20;
  if (funct7 != 0 && !(alt && (funct3 == 0 || funct3 == 5))) {
    *ok = false;
    return 0;
  }
  switch (funct3) {
    case 0: return sext32(alt ? ua - ub : ua + ub);
    case 1: return sext32(ua << (ub & 31));
    case 5: return alt ? sext32(static_cast<uint32_t>(sa >> (ub & 31))) : sext32(ua >> (ub & 31));
    default: *ok = false; return 0;
  }
}

bool branch_taken(unsigned funct3, uint64_t a, uint64_t b) {
  const int64_t sa = static_cast<int64_t>(a);
  const int64_t sb = static_cast<int64_t>(b);
  switch (funct3) {
    case 0: return a == b;
    case 1: return a != b;
    case 4: return sa < sb;
    case 5: return sa >= sb;
    case 6: return a < b;
    default: return a >= b;
  }
}

// Moves as the specification lists them. A source of x0 makes a zero idiom
// instead, and fsgnj.s is no move.
int move_source(const Decoded& d, uint32_t insn) {
  if (!d.rd_valid) return -1;
  const unsigned opcode = bits(insn, 6, 0);
  const unsigned funct3 = bits(insn, 14, 12);
  const unsigned funct7 = bits(insn, 31, 25);
  const unsigned rs1 = bits(insn, 19, 15);
  const unsigned rs2 = bits(insn, 24, 20);
  if (opcode == 0x13 && funct3 == 0 && (insn >> 20) == 0) return rs1 != 0 ? 0 : -1;
  if (opcode == 0x33 && funct7 == 0 && (funct3 == 0 || funct3 == 6)) {
    if (rs1 != 0 && rs2 == 0) return 0;
    if (rs1 == 0 && rs2 != 0) return 1;
    return -1;
  }
  if (opcode == 0x53 && funct7 == 0x11 && funct3 == 0 && rs1 == rs2) return 0;
  return -1;
}

// Single-precision sign injection. An input that is not NaN-boxed reads as
// the canonical NaN.
uint64_t sign_inject_single(uint64_t a, uint64_t b, unsigned funct3) {
  auto unbox = [](uint64_t value) -> uint32_t {
    return (value >> 32) == 0xffffffffu ? static_cast<uint32_t>(value) : 0x7fc00000u;
  };
  const uint32_t x = unbox(a);
  const uint32_t y = unbox(b);
  const uint32_t sign = funct3 == 0 ? (y & 0x80000000u) : funct3 == 1 ? (~y & 0x80000000u) : ((x ^ y) & 0x80000000u);
  return 0xffffffff00000000ull | (x & 0x7fffffffu) | sign;
}

// OP-FP, double precision and single-precision sign injection only
bool decode_op_fp(Decoded& d, uint32_t insn) {
  const unsigned funct5 = bits(insn, 31, 27);
  const unsigned fmt = bits(insn, 26, 25);
  const unsigned rs2 = bits(insn, 24, 20);
  const unsigned funct3 = bits(insn, 14, 12);
  if (fmt == 0 && funct5 == 0x04 && funct3 <= 2) {
    set_rd(d, insn, true);
    set_src(d, 0, insn, true);
    set_src(d, 1, insn, true);
    return true;
  }
  if (fmt != 1) return false;
  switch (funct5) {
    case 0x00: case 0x01: case 0x02: case 0x03:
      set_rd(d, insn, true);
      set_src(d, 0, insn, true);
      set_src(d, 1, insn, true);
      return true;
    case 0x04:
      if (funct3 > 2) return false;
      set_rd(d, insn, true);
      set_src(d, 0, insn, true);
      set_src(d, 1, insn, true);
      return true;
    case 0x05:
      if (funct3 > 1) return false;
      set_rd(d, insn, true);
      set_src(d, 0, insn, true);
      set_src(d, 1, insn, true);
      return true;
    case 0x0b:
      if (rs2 != 0) return false;
      set_rd(d, insn, true);
      set_src(d, 0, insn, true);
      return true;
    case 0x14:
      if (funct3 > 2) return false;
      set_rd(d, insn, false);
      set_src(d, 0, insn, true);
      set_src(d, 1, insn, true);
      return true;
    case 0x18:
      if (rs2 > 3) return false;
      set_rd(d, insn, false);
      set_src(d, 0, insn, true);
      return true;
    case 0x1a:
      if (rs2 > 3) return false;
      set_rd(d, insn, true);
      set_src(d, 0, insn, false);
      return true;
    case 0x1c:
      if (rs2 != 0 || funct3 != 0) return false;  // fclass is not executed
      set_rd(d, insn, false);
      set_src(d, 0, insn, true);
      return true;
    case 0x1e:
      if (rs2 != 0 || funct3 != 0) return false;
      set_rd(d, insn, true);
      set_src(d, 0, insn, false);
      return true;
    default:
      return false;
  }
}

uint64_t execute_op_fp(uint32_t insn, const std::array<uint64_t, 3>& s, unsigned frm) {
  const unsigned funct5 = bits(insn, 31, 27);
  const unsigned rs2 = bits(insn, 24, 20);
  const unsigned funct3 = bits(insn, 14, 12);
  const unsigned rm = funct3 == 7 ? frm : funct3;
  switch (funct5) {
    case 0x00: return Fpu::add(s[0], s[1]);
    case 0x01: return Fpu::sub(s[0], s[1]);
    case 0x02: return Fpu::mul(s[0], s[1]);
    case 0x03: return Fpu::div(s[0], s[1]);
    case 0x04:
      return bits(insn, 26, 25) == 0 ? sign_inject_single(s[0], s[1], funct3) : Fpu::sign_inject(s[0], s[1], funct3);
    case 0x05: return funct3 == 0 ? Fpu::min(s[0], s[1]) : Fpu::max(s[0], s[1]);
    case 0x0b: return Fpu::sqrt(s[0]);
    case 0x14: return Fpu::compare(s[0], s[1], funct3);
    case 0x18: return Fpu::to_int(s[0], rm, rs2);
    case 0x1a: return Fpu::from_int(s[0], rs2);
    default: return s[0];  // fmv.x.d and fmv.d.x copy the bits
  }
}

}  // namespace

// DECODE
Decoded Executor::decode(uint32_t insn) {
  Decoded d;
  const unsigned opcode = bits(insn, 6, 0);
  const unsigned funct3 = bits(insn, 14, 12);
  const unsigned funct7 = bits(insn, 31, 25);
  switch (opcode) {
    case 0x37:
      d.kind = InsnKind::Lui;
      set_rd(d, insn, false);
      break;
    case 0x17:
      d.kind = InsnKind::Auipc;
      set_rd(d, insn, false);
      break;
    case 0x6f:
      d.kind = InsnKind::Jal;
      d.jump = true;
      set_rd(d, insn, false);
      break;
    case 0x67:
      if (funct3 != 0) break;
      d.kind = InsnKind::Jalr;
      d.jump = true;
      d.branch = true;
      set_rd(d, insn, false);
      set_src(d, 0, insn, false);
      break;
    case 0x63:
      if (funct3 == 2 || funct3 == 3) break;
      d.kind = InsnKind::Branch;
      d.branch = true;
      set_src(d, 0, insn, false);
      set_src(d, 1, insn, false);
      break;
    case 0x03:
      if (funct3 == 7) break;
      d.kind = InsnKind::Load;
      d.mem_size = 1u << (funct3 & 3);
      d.mem_signed = funct3 < 4;
      set_rd(d, insn, false);
      set_src(d, 0, insn, false);
      break;
    case 0x23:
      if (funct3 > 3) break;
      d.kind = InsnKind::Store;
      d.mem_size = 1u << funct3;
      set_src(d, 0, insn, false);
      set_src(d, 1, insn, false);
      break;
    case 0x13:
      if (funct3 == 1 && (insn >> 26) != 0) break;
      if (funct3 == 5 && (insn >> 26) != 0 && (insn >> 26) != 0x10) break;
      d.kind = InsnKind::IntAlu;
      set_rd(d, insn, false);
      set_src(d, 0, insn, false);
      break;
    case 0x1b:
      if (funct3 != 0 && funct3 != 1 && funct3 != 5) break;
      if (funct3 == 1 && funct7 != 0) break;
      if (funct3 == 5 && funct7 != 0 && funct7 != 0x20) break;
      d.kind = InsnKind::IntAlu;
      set_rd(d, insn, false);
      set_src(d, 0, insn, false);
      break;
    case 0x33:
    case 0x3b: {
      bool ok = true;
      if (opcode == 0x33) {
        int_op(funct3, funct7, 0, 1, &ok);
      } else {
        int_op32(funct3, funct7, 0, 1, &ok);
      }
      if (!ok) break;
      d.kind = InsnKind::IntAlu;
      set_rd(d, insn, false);
      set_src(d, 0, insn, false);
      set_src(d, 1, insn, false);
      break;
    }
    case 0x0f:
      if (funct3 != 0) break;
      d.kind = InsnKind::Fence;
      break;
    case 0x73:
      if (funct3 == 0 || funct3 == 4) break;
      d.kind = InsnKind::Csr;
      set_rd(d, insn, false);
      if (funct3 < 4) set_src(d, 0, insn, false);
      break;
    case 0x07:
      if (funct3 != 3 && funct3 != 2) break;
      d.kind = InsnKind::FpLoad;
      d.mem_size = 1u << funct3;
      set_rd(d, insn, true);
      set_src(d, 0, insn, false);
      break;
    case 0x27:
      if (funct3 != 3 && funct3 != 2) break;
      d.kind = InsnKind::FpStore;
      d.mem_size = 1u << funct3;
      set_src(d, 0, insn, false);
      set_src(d, 1, insn, true);
      break;
    case 0x43:
    case 0x47:
    case 0x4b:
    case 0x4f:
      if (bits(insn, 26, 25) != 1) break;
      d.kind = InsnKind::FpFused;
      set_rd(d, insn, true);
      set_src(d, 0, insn, true);
      set_src(d, 1, insn, true);
      set_src(d, 2, insn, true);
      break;
    case 0x53:
      if (decode_op_fp(d, insn)) d.kind = InsnKind::FpAlu;
      break;
    default:
      break;
  }
  if (!d.supported()) return Decoded{};
  d.move_source = move_source(d, insn);
  return d;
}

// EXECUTE
ExecResult Executor::execute(const Decoded& d, uint32_t insn, uint64_t pc,
                        const std::array<uint64_t, 3>& s, unsigned frm) {
  ExecResult r;
  const unsigned opcode = bits(insn, 6, 0);
  const unsigned funct3 = bits(insn, 14, 12);
  const unsigned funct7 = bits(insn, 31, 25);
  bool ok = true;
  switch (d.kind) {
    case InsnKind::Lui:
      r.value = static_cast<uint64_t>(imm_u(insn));
      break;
    case InsnKind::Auipc:
      r.value = pc + static_cast<uint64_t>(imm_u(insn));
      break;
    case InsnKind::Jal:
      r.value = pc + 4;
      r.taken = true;
      r.target = pc + static_cast<uint64_t>(imm_j(insn));
      break;
    case InsnKind::Jalr:
      r.value = pc + 4;
      r.taken = true;
      r.target = (s[0] + static_cast<uint64_t>(imm_i(insn))) & ~uint64_t{1};
      break;
    case InsnKind::Branch:
      r.taken = branch_taken(funct3, s[0], s[1]);
      r.target = r.taken ? pc + static_cast<uint64_t>(imm_b(insn)) : pc + 4;
      break;
    case InsnKind::Load:
    case InsnKind::FpLoad:
      r.address = s[0] + static_cast<uint64_t>(imm_i(insn));
      break;
    case InsnKind::Store:
    case InsnKind::FpStore:
      r.address = s[0] + static_cast<uint64_t>(imm_s(insn));
      r.store_data = d.mem_size == 8 ? s[1] : s[1] & ((uint64_t{1} << (8 * d.mem_size)) - 1);
      break;
    case InsnKind::IntAlu:
      if (opcode == 0x33) {
        r.value = int_op(funct3, funct7, s[0], s[1], &ok);
      } else if (opcode == 0x3b) {
        r.value = int_op32(funct3, funct7, s[0], s[1], &ok);
      } else {
        const uint64_t imm = static_cast<uint64_t>(imm_i(insn));
        const unsigned shift7 = (funct3 == 1 || funct3 == 5) ? (funct7 & 0x20) : 0;
        if (opcode == 0x13) {
          const uint64_t operand = (funct3 == 1 || funct3 == 5) ? (imm & 63) : imm;
          r.value = int_op(funct3, funct3 == 5 ? ((insn >> 26) == 0x10 ? 0x20 : 0) : 0, s[0], operand, &ok);
        } else {
          const uint64_t operand = (funct3 == 1 || funct3 == 5) ? (imm & 31) : imm;
          r.value = int_op32(funct3, shift7, s[0], operand, &ok);
        }
      }
      break;
    case InsnKind::FpFused: {
      const bool negate_product = opcode == 0x4b || opcode == 0x4f;
      const bool negate_addend = opcode == 0x47 || opcode == 0x4f;
      r.value = Fpu::fused(s[0], s[1], s[2], negate_product, negate_addend);
      break;
    }
    case InsnKind::FpAlu:
      r.value = execute_op_fp(insn, s, frm);
      break;
    default:
      break;
  }
  return r;
}

uint64_t Executor::load_value(const Decoded& d, uint64_t raw) {
  if (d.mem_size == 8) return raw;
  // flw boxes its single in a NaN
  if (d.kind == InsnKind::FpLoad) return (raw & 0xffffffffull) | 0xffffffff00000000ull;
  const uint64_t mask = (uint64_t{1} << (8 * d.mem_size)) - 1;
  return d.mem_signed ? static_cast<uint64_t>(sign_extend(raw, 8 * d.mem_size)) : raw & mask;
}

std::string Executor::describe(uint32_t insn) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", insn);
  return text;
}

}  // namespace rmr
