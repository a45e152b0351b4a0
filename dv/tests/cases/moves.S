  .option norvc

#define ITERATIONS 300

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 8(sp)

  # SEED
  li    s2, 3
  li    s3, 5
  li    s4, 7
  li    s5, 11
  li    s6, 13
  li    s7, 17
  li    s8, 19
  fcvt.d.l fs0, s2
  fcvt.d.l fs1, s3
  fcvt.d.l fs2, s4
  li    t0, 0x3fb999999999999a
  fmv.d.x fs3, t0
  li    s9, 23
  li    s10, 0
  li    s0, ITERATIONS

loop:
  # ARGUMENT MOVES AROUND CALLS
  mv    a0, s2
  mv    a1, s3
  call  scale
  mv    s4, a0
  add   a0, s5, zero
  or    a1, zero, s6
  call  combine
  mv    s5, a0
  add   a0, zero, s4
  or    a1, s7, zero
  mv    a2, s8
  call  combine3
  mv    s6, a0

  # REGISTER ROTATION
  mv    t0, s2
  mv    s2, s3
  mv    s3, s4
  mv    s4, t0
  andi  s4, s4, 1023

  # FP ROTATION
  fmv.d ft0, fs0
  fmv.d fs0, fs1
  fmv.d fs1, fs2
  fmv.d fs2, ft0
  fmul.d ft1, fs0, fs3
  fadd.d fs2, fs2, ft1
  fmv.d fa0, fs2
  fmv.d fa1, fs1
  call  fblend
  fmv.d fs1, fa0

  # FAN-OUT OF ONE SOURCE
  mv    t1, s7
  mv    t2, s7
  mv    t3, s7
  mv    t4, s7
  mv    t5, s7
  mv    t6, s7
  mv    a3, s7
  mv    a4, s7
  mv    a5, s7
  add   s7, t1, t2
  add   s7, s7, t3
  sub   s7, s7, t4
  xor   s7, s7, t5
  add   s7, s7, t6
  add   s7, s7, a3
  add   s7, s7, a4
  sub   s7, s7, a5
  andi  s7, s7, 2047

  # CHAINS INSIDE A GROUP
  mv    a3, s8
  mv    a4, a3
  mv    a5, a4
  mv    a5, a5
  addi  s8, a5, 3
  mv    a6, s8
  addi  s8, s8, 1
  add   s8, s8, a6
  andi  s8, s8, 511

  # SOURCES THAT ARE NEVER WRITTEN AGAIN
  # s9 keeps one register for the whole loop and s10 stays mapped to int p0.
  mv    a6, s9
  add   s8, s8, a6
  mv    a7, s10
  add   s8, s8, a7
  andi  s8, s8, 511

  addi  s0, s0, -1
  bnez  s0, loop

  # STORE RESULTS
  la    t0, result
  sd    s2, 0(t0)
  sd    s5, 8(t0)
  sd    s6, 16(t0)
  sd    s7, 24(t0)
  fsd   fs1, 32(t0)

  ld    ra, 8(sp)
  addi  sp, sp, 16
  ret

# a0 = 3 * a0 + a1
scale:
  slli  t0, a0, 1
  add   t0, t0, a0
  add   t0, t0, a1
  andi  a0, t0, 2047
  ret

# a0 = (a0 ^ a1) + 1
combine:
  xor   t0, a0, a1
  addi  t0, t0, 1
  mv    a0, t0
  ret

# a0 = a0 + a1 - a2, with the operands moved into temporaries first
combine3:
  mv    t0, a0
  mv    t1, a1
  mv    t2, a2
  add   t0, t0, t1
  sub   a0, t0, t2
  andi  a0, a0, 2047
  ret

# fa0 = 0.5 * (fa0 + fa1)
fblend:
  fadd.d ft0, fa0, fa1
  li    t0, 0x3fe0000000000000
  fmv.d.x ft1, t0
  fmul.d fa0, ft0, ft1
  ret

  .data
  .balign 8
result:
  .zero 40
