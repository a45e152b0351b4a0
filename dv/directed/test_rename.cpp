#include <sstream>

#include "rmr_insn.h"
#include "rmr_tests.h"

namespace rmr {

namespace {

using namespace insn;

void expect_operand(Bench& b, const DispatchRecord& d, unsigned slot, const char* field, const Operand& seen,
                    bool valid, bool fp, unsigned preg) {
  std::ostringstream text;
  text << "row " << d.out.row << " slot " << slot << " " << field << ": expected " << (valid ? "" : "no operand ")
       << (fp ? "fp" : "int") << " p" << preg << ", seen valid " << seen.valid << " fp " << seen.fp << " p"
       << seen.preg;
  b.check(seen.valid == valid && (!valid || (seen.fp == fp && seen.preg == preg)), text.str());
}

void int_rd(Bench& b, const DispatchRecord& d, unsigned slot, unsigned preg) {
  expect_operand(b, d, slot, "rd", d.out.slot[slot].rd, true, false, preg);
}
void int_rs(Bench& b, const DispatchRecord& d, unsigned slot, unsigned index, unsigned preg) {
  const Operand* source[3] = {&d.out.slot[slot].rs1, &d.out.slot[slot].rs2, &d.out.slot[slot].rs3};
  expect_operand(b, d, slot, index == 0 ? "rs1" : index == 1 ? "rs2" : "rs3", *source[index], true, false, preg);
}
void fp_rd(Bench& b, const DispatchRecord& d, unsigned slot, unsigned preg) {
  expect_operand(b, d, slot, "rd", d.out.slot[slot].rd, true, true, preg);
}
void fp_rs(Bench& b, const DispatchRecord& d, unsigned slot, unsigned index, unsigned preg) {
  const Operand* source[3] = {&d.out.slot[slot].rs1, &d.out.slot[slot].rs2, &d.out.slot[slot].rs3};
  expect_operand(b, d, slot, index == 0 ? "rs1" : index == 1 ? "rs2" : "rs3", *source[index], true, true, preg);
}

// Operand shape per slot: rd, rs1, rs2, rs3 as I (integer), F (FP) or '.'.
void expect_shape(Bench& b, const DispatchRecord& d, unsigned slot, const char* shape) {
  const DispatchSlot& s = d.out.slot[slot];
  const Operand* operand[4] = {&s.rd, &s.rs1, &s.rs2, &s.rs3};
  for (unsigned i = 0; i < 4; i++) {
    const bool valid = shape[i] != '.';
    const bool fp = shape[i] == 'F';
    std::ostringstream text;
    text << "row " << d.out.row << " slot " << slot << " operand " << i << ": expected " << shape[i] << ", seen valid "
         << operand[i]->valid << " fp " << operand[i]->fp;
    b.check(operand[i]->valid == valid && (!valid || operand[i]->fp == fp), text.str());
  }
}

unsigned sum_events(Bench& b, unsigned Events::*field) {
  unsigned total = 0;
  b.count_events([&](const Cycle& c) {
    total += c.events.*field;
    return false;
  });
  return total;
}

// TESTS

void rename_dependences(Bench& b) {
  const unsigned g1 = b.send({{add(5, 1, 2)}, {add(6, 5, 5)}, {addi(5, 6, 3)}, {sub(7, 5, 6)}, {add(8, 7, 5)},
                              {addi(5, 5, 1)}});
  const unsigned g2 = b.send({{add(9, 5, 6)}, {add(5, 9, 7)}, {add(10, 8, 5)}, {fadd_d(1, 2, 3)}, {fadd_d(2, 1, 1)},
                              {fmadd_d(3, 1, 2, 3)}});
  const unsigned g3 = b.send({{add(11, 5, 10)}, {fadd_d(4, 3, 2)}, {sd(5, 9, 0)}, {ld(5, 5, 8)}, {add(12, 5, 5)},
                              {fsd(3, 5, 0)}});
  const DispatchRecord d1 = wait_dispatch(b, g1);
  const DispatchRecord d2 = wait_dispatch(b, g2);
  const DispatchRecord d3 = wait_dispatch(b, g3);
  if (b.failed()) return;

  // RAW and WAW inside the first group, from the reset lists
  b.check(d1.out.row == 0 && d2.out.row == 1 && d3.out.row == 2, "rows after reset are not 0, 1, 2");
  int_rd(b, d1, 0, 1);
  int_rs(b, d1, 0, 0, 0);
  int_rs(b, d1, 0, 1, 0);
  int_rd(b, d1, 1, 2);
  int_rs(b, d1, 1, 0, 1);
  int_rs(b, d1, 1, 1, 1);
  int_rd(b, d1, 2, 3);
  int_rs(b, d1, 2, 0, 2);
  int_rd(b, d1, 3, 4);
  int_rs(b, d1, 3, 0, 3);
  int_rs(b, d1, 3, 1, 2);
  int_rd(b, d1, 4, 5);
  int_rs(b, d1, 4, 0, 4);
  int_rs(b, d1, 4, 1, 3);
  int_rd(b, d1, 5, 6);
  int_rs(b, d1, 5, 0, 3);

  // Across back-to-back groups
  int_rd(b, d2, 0, 7);
  int_rs(b, d2, 0, 0, 6);
  int_rs(b, d2, 0, 1, 2);
  int_rd(b, d2, 1, 8);
  int_rs(b, d2, 1, 0, 7);
  int_rs(b, d2, 1, 1, 4);
  int_rd(b, d2, 2, 9);
  int_rs(b, d2, 2, 0, 5);
  int_rs(b, d2, 2, 1, 8);
  fp_rd(b, d2, 3, 32);
  fp_rs(b, d2, 3, 0, 2);
  fp_rs(b, d2, 3, 1, 3);
  fp_rd(b, d2, 4, 33);
  fp_rs(b, d2, 4, 0, 32);
  fp_rs(b, d2, 4, 1, 32);
  fp_rd(b, d2, 5, 34);
  fp_rs(b, d2, 5, 0, 32);
  fp_rs(b, d2, 5, 1, 33);
  fp_rs(b, d2, 5, 2, 3);

  int_rd(b, d3, 0, 10);
  int_rs(b, d3, 0, 0, 8);
  int_rs(b, d3, 0, 1, 9);
  fp_rd(b, d3, 1, 35);
  fp_rs(b, d3, 1, 0, 34);
  fp_rs(b, d3, 1, 1, 33);
  expect_shape(b, d3, 2, ".II.");
  int_rs(b, d3, 2, 0, 7);
  int_rs(b, d3, 2, 1, 8);
  int_rd(b, d3, 3, 11);
  int_rs(b, d3, 3, 0, 8);
  int_rd(b, d3, 4, 12);
  int_rs(b, d3, 4, 0, 11);
  int_rs(b, d3, 4, 1, 11);
  expect_shape(b, d3, 5, ".IF.");
  int_rs(b, d3, 5, 0, 11);
  fp_rs(b, d3, 5, 1, 34);

  b.check(d2.cycle == d1.cycle + 1 && d3.cycle == d2.cycle + 1,
          "back-to-back groups were not dispatched on consecutive cycles");
}

void rename_x0_zero_idiom(Bench& b) {
  const unsigned ga = b.send({{add(0, 5, 6)}, {addi(5, 0, 7)}, {xor_(6, 7, 7)}, {sub(8, 0, 0)}, {and_(9, 5, 0)},
                              {lui(10, 0)}});
  const unsigned gb = b.send({{addi(11, 0, 0)}, {andi(12, 5, 0)}, {andi(13, 0, 5)}, {ori(14, 0, 0)}, {xori(15, 0, 0)},
                              {addiw(16, 0, 0)}});
  const unsigned gc = b.send({{addw(17, 0, 0)}, {subw(18, 3, 3)}, {or_(19, 0, 0)}, {add(20, 0, 0)}, {xor_(21, 0, 0)},
                              {add(22, 6, 8)}});
  const unsigned gd = b.send({{addi(5, 0, 1)}, {andi(6, 7, 1)}, {sub(7, 0, 6)}, {or_(8, 9, 10)}, {and_(9, 5, 6)},
                              {lui(10, 1)}});
  const unsigned ge = b.send({{xor_(0, 5, 5)}, {lui(0, 0)}, {nop()}, {sub(0, 3, 3)}, {add(23, 0, 5)},
                              {and_(24, 0, 0)}});
  const DispatchRecord da = wait_dispatch(b, ga);
  const DispatchRecord db = wait_dispatch(b, gb);
  const DispatchRecord dc = wait_dispatch(b, gc);
  const DispatchRecord dd = wait_dispatch(b, gd);
  const DispatchRecord de = wait_dispatch(b, ge);
  b.run(3);
  if (b.failed()) return;

  auto idiom = [&](const DispatchRecord& d, unsigned slot, bool expected) {
    std::ostringstream text;
    text << "row " << d.out.row << " slot " << slot << " zero_idiom: expected " << expected;
    b.check(d.out.slot[slot].zero_idiom == expected, text.str());
    if (expected) int_rd(b, d, slot, 0);
  };

  // x0 destination and x0 source
  expect_shape(b, da, 0, ".II.");
  int_rs(b, da, 0, 0, 0);
  idiom(da, 0, false);
  idiom(da, 1, false);
  int_rd(b, da, 1, 1);
  int_rs(b, da, 1, 0, 0);
  idiom(da, 2, true);
  idiom(da, 3, true);
  idiom(da, 4, true);
  int_rs(b, da, 4, 0, 1);
  idiom(da, 5, true);
  for (unsigned i = 0; i < 6; i++) idiom(db, i, true);
  int_rs(b, db, 1, 0, 1);
  for (unsigned i = 0; i < 5; i++) idiom(dc, i, true);

  // A consumer of idiom results reads p0 and allocates the next register
  idiom(dc, 5, false);
  int_rd(b, dc, 5, 2);
  int_rs(b, dc, 5, 0, 0);
  int_rs(b, dc, 5, 1, 0);

  // Look-alikes that are no idioms
  for (unsigned i = 0; i < 6; i++) {
    idiom(dd, i, false);
    int_rd(b, dd, i, 3 + i);
  }

  // Idiom forms without a destination
  for (unsigned i = 0; i < 4; i++) {
    idiom(de, i, false);
    b.check(!de.out.slot[i].rd.valid, "an x0 destination is renamed");
  }
  int_rd(b, de, 4, 9);
  int_rs(b, de, 4, 1, 3);
  idiom(de, 5, true);

  const unsigned counted = sum_events(b, &Events::zero_idiom);
  b.check(counted == 16, "zero_idiom events: expected 16, seen " + std::to_string(counted));
}

void rename_moves(Bench& b) {
  const unsigned gm = b.send({{addi(5, 6, 0)}, {add(7, 8, 0)}, {add(9, 0, 10)}, {or_(11, 12, 0)}, {or_(13, 0, 14)},
                              {fsgnj_d(1, 2, 2)}});
  const unsigned gn = b.send({{addiw(5, 6, 0)}, {fsgnj_s(3, 4, 4)}, {fsgnj_d(5, 6, 7)}, {fsgnjn_d(6, 7, 7)},
                              {add(8, 6, 7)}, {or_(9, 0, 0)}});
  const unsigned go = b.send({{add(20, 5, 7)}, {addi(6, 5, 0)}, {fsgnj_d(7, 1, 1)}, {add(21, 6, 0)}, {mul(22, 5, 0)},
                              {addi(0, 5, 0)}});
  const DispatchRecord dm = wait_dispatch(b, gm);
  const DispatchRecord dn = wait_dispatch(b, gn);
  const DispatchRecord dO = wait_dispatch(b, go);
  b.run(3);
  if (b.failed()) return;

  // Moves take a register of their own in this release
  for (unsigned i = 0; i < 5; i++) {
    int_rd(b, dm, i, 1 + i);
    b.check(!dm.out.slot[i].move_elim, "move_elim is set in a release without move elimination");
  }
  fp_rd(b, dm, 5, 32);
  fp_rs(b, dm, 5, 0, 2);
  fp_rs(b, dm, 5, 1, 2);

  // Consumers read the move's own register
  int_rs(b, dO, 0, 0, dn.out.slot[0].rd.preg);
  int_rs(b, dO, 0, 1, 2);
  int_rs(b, dO, 1, 0, dn.out.slot[0].rd.preg);
  fp_rs(b, dO, 2, 0, 32);
  int_rs(b, dO, 3, 0, dO.out.slot[1].rd.preg);
  b.check(!dO.out.slot[5].rd.valid, "an x0 destination is renamed");

  const unsigned moves = sum_events(b, &Events::move_eligible);
  b.check(moves == 9, "move_eligible events: expected 9, seen " + std::to_string(moves));
  const unsigned eliminated = sum_events(b, &Events::move_eliminated);
  b.check(eliminated == 0, "move_eliminated events in a release without move elimination");
}

void rename_classes(Bench& b) {
  const unsigned g1 = b.send({{lui(5, 0x12)}, {auipc(6, 1)}, {jal(1, 8)}, {jalr(7, 5, 0)}, {beq(5, 6, 8)},
                              {lw(8, 5, 0)}});
  const unsigned g2 = b.send({{sw(8, 5, 4)}, {sd(8, 6, 8)}, {ld(9, 8, 0)}, {amoadd_d(10, 9, 8)},
                              {csrrw(11, 0x300, 10)}, {csrrsi(12, 0x300, 5)}});
  const unsigned g3 = b.send({{fld(1, 9, 0)}, {fsd(1, 9, 8)}, {fadd_d(2, 1, 3)}, {fmadd_d(4, 2, 1, 5)},
                              {fnmsub_d(6, 4, 4, 4)}, {fsqrt_d(7, 6)}});
  const unsigned g4 = b.send({{fcvt_s_d(8, 7)}, {feq_d(13, 7, 8)}, {fcvt_l_d(14, 8)}, {fmv_x_d(15, 2)},
                              {fcvt_d_l(9, 14)}, {fmv_d_x(10, 15)}});
  const unsigned g5 = b.send({{custom0(16, 1, 2)}, {opfp_reserved(11, 1, 2)}, {ecall()}, {fence()},
                              {mul(17, 13, 14)}, {fmul_d(12, 9, 10)}});
  const DispatchRecord d1 = wait_dispatch(b, g1);
  const DispatchRecord d2 = wait_dispatch(b, g2);
  const DispatchRecord d3 = wait_dispatch(b, g3);
  const DispatchRecord d4 = wait_dispatch(b, g4);
  const DispatchRecord d5 = wait_dispatch(b, g5);
  b.run(3);
  if (b.failed()) return;

  const char* shape1[] = {"I...", "I...", "I...", "II..", ".II.", "II.."};
  const char* shape2[] = {".II.", ".II.", "II..", "III.", "II..", "I..."};
  const char* shape3[] = {"FI..", ".IF.", "FFF.", "FFFF", "FFFF", "FF.."};
  const char* shape4[] = {"FF..", "IFF.", "IF..", "IF..", "FI..", "FI.."};
  const char* shape5[] = {"....", "....", "....", "....", "III.", "FFF."};
  for (unsigned i = 0; i < 6; i++) {
    expect_shape(b, d1, i, shape1[i]);
    expect_shape(b, d2, i, shape2[i]);
    expect_shape(b, d3, i, shape3[i]);
    expect_shape(b, d4, i, shape4[i]);
    expect_shape(b, d5, i, shape5[i]);
  }

  // A few registers across classes
  int_rs(b, d2, 0, 1, d1.out.slot[5].rd.preg);
  int_rs(b, d3, 0, 0, d2.out.slot[2].rd.preg);
  fp_rs(b, d3, 2, 0, d3.out.slot[0].rd.preg);
  fp_rs(b, d3, 3, 2, 5);
  int_rs(b, d4, 4, 0, d4.out.slot[2].rd.preg);
  for (unsigned i = 0; i < 4; i++) b.check(!d5.out.slot[i].rd.valid, "an unknown encoding has a destination");
}

void rename_system(Bench& b) {
  auto csr = [](uint32_t funct3, uint32_t rd, uint32_t source) { return i_type(0x300, source, funct3, rd, 0x73); };
  const uint32_t ebreak = i_type(1, 0, 0, 0, 0x73);
  const uint32_t funct3_100 = csr(4, 14, 15);

  // Every CSR form with a destination, register sources read from the group
  const unsigned g1 = b.send({{csr(1, 5, 6)}, {csr(2, 7, 5)}, {csr(3, 8, 0)}, {csr(5, 9, 3)}, {csr(6, 10, 0)},
                              {csr(7, 11, 7)}});
  const unsigned g2 = b.send({{csr(1, 0, 7)}, {csr(2, 0, 0)}, {csr(5, 0, 4)}, {ecall()}, {ebreak}, {funct3_100}});
  const unsigned g3 = b.send({{add(12, 5, 9)}, {add(13, 11, 8)}, {add(14, 10, 15)}});
  const DispatchRecord d1 = wait_dispatch(b, g1);
  const DispatchRecord d2 = wait_dispatch(b, g2);
  const DispatchRecord d3 = wait_dispatch(b, g3);
  b.run(3);
  if (b.failed()) return;

  const char* shape1[] = {"II..", "II..", "II..", "I...", "I...", "I..."};
  for (unsigned i = 0; i < 6; i++) {
    expect_shape(b, d1, i, shape1[i]);
    int_rd(b, d1, i, 1 + i);
    b.check(!d1.out.slot[i].zero_idiom, "a CSR access is marked as a zero idiom");
  }
  int_rs(b, d1, 0, 0, 0);
  int_rs(b, d1, 1, 0, 1);
  int_rs(b, d1, 2, 0, 0);

  // An x0 destination and the encodings without registers
  const char* shape2[] = {".I..", ".I..", "....", "....", "....", "...."};
  for (unsigned i = 0; i < 6; i++) expect_shape(b, d2, i, shape2[i]);
  int_rs(b, d2, 0, 0, 2);
  int_rs(b, d2, 1, 0, 0);

  // Consumers of the CSR results
  int_rd(b, d3, 0, 7);
  int_rs(b, d3, 0, 0, 1);
  int_rs(b, d3, 0, 1, 4);
  int_rd(b, d3, 1, 8);
  int_rs(b, d3, 1, 0, 6);
  int_rs(b, d3, 1, 1, 3);
  int_rd(b, d3, 2, 9);
  int_rs(b, d3, 2, 0, 5);
  int_rs(b, d3, 2, 1, 0);
}

}  // namespace

void add_rename_tests(std::vector<TestCase>& tests) {
  tests.push_back({"rename_dependences", rename_dependences, true});
  tests.push_back({"rename_x0_zero_idiom", rename_x0_zero_idiom, true});
  tests.push_back({"rename_moves", rename_moves, true});
  tests.push_back({"rename_classes", rename_classes, true});
  tests.push_back({"rename_system", rename_system, true});
}

}  // namespace rmr
