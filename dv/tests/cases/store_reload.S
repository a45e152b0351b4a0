  .option norvc

#define ITERATIONS 200
#define RELAY_ITERATIONS 300

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 8(sp)

  li    s0, ITERATIONS
  la    s1, records
  li    s2, 0x0123456789abcdef
  li    s3, 97
  li    t0, 0x3ff8000000000000
  fmv.d.x fs0, t0

  # RELAY: each group of six reloads a doubleword stored a fixed distance
  # before, so every pair keeps its distance from one iteration to the next
  # when groups are cut only at the taken branch.
  li    s4, RELAY_ITERATIONS
  addi  s5, s1, 224
  li    s6, 0
  li    s7, 0
  fmv.d.x fs1, t0
  fmv.d.x fs2, zero
relay:
  # sd to ld, one iteration (five rows) back
  ld    a0, 0(s5)
  addi  a0, a0, 3
  sd    a0, 0(s5)
  xor   t0, a0, s4
  add   s6, s6, t0
  addi  s4, s4, -1
  # fsd to fld, one iteration back
  fld   ft5, 8(s5)
  fadd.d ft5, ft5, fs1
  fsd   ft5, 8(s5)
  fadd.d fs2, fs2, ft5
  addi  t1, s4, 5
  add   s6, s6, t1
  # sd to ld in one group, then ld to ld one row apart
  sd    t1, 16(s5)
  ld    a2, 16(s5)
  add   s7, s7, a2
  slli  a3, a2, 2
  xor   s6, s6, a3
  addi  a4, s7, 1
  ld    a5, 16(s5)
  sub   t2, s7, s6
  sub   s7, s7, a5
  addi  a4, a4, 2
  sd    a4, 24(s5)
  add   s6, s6, t2
  # sd to ld in one group
  sd    s6, 32(s5)
  ld    a6, 32(s5)
  add   s7, s7, a6
  srli  t3, s7, 3
  add   s6, s6, t3
  bnez  s4, relay
  sd    s6, 0(s5)
  sd    s7, 8(s5)
  fsd   fs2, 16(s5)

loop:
  # SPILLS AND FILLS ACROSS A CALL
  mv    a0, s3
  mv    a1, s2
  call  spill_fill
  add   s2, s2, a0
  addi  s3, s3, 13
  andi  s3, s3, 1023

  # STRUCT COPY, THEN A READ OF THE COPY
  andi  t0, s0, 3
  slli  t0, t0, 5
  add   a0, s1, t0
  addi  a1, s1, 128
  ld    t1, 0(a0)
  ld    t2, 8(a0)
  ld    t3, 16(a0)
  ld    t4, 24(a0)
  sd    t1, 0(a1)
  sd    t2, 8(a1)
  sd    t3, 16(a1)
  sd    t4, 24(a1)
  ld    t5, 8(a1)
  ld    t6, 24(a1)
  add   t5, t5, t6
  xor   t5, t5, s2
  sd    t5, 0(a0)

  # FP STORE AND RELOAD
  fcvt.d.l ft0, s3
  fadd.d ft1, ft0, fs0
  fsd   ft1, 160(s1)
  fld   ft2, 160(s1)
  fld   ft3, 160(s1)
  fsub.d ft3, ft3, fs0
  fadd.d fs0, ft2, ft3
  li    t0, 0x4059000000000000
  fmv.d.x ft4, t0
  fdiv.d fs0, fs0, ft4

  # NARROW STORES READ BACK WIDE
  sw    s3, 168(s1)
  ld    a2, 168(s1)
  sb    s0, 176(s1)
  ld    a3, 176(s1)
  sh    s2, 184(s1)
  lh    a4, 184(s1)
  ld    a5, 184(s1)
  add   a2, a2, a3
  add   a2, a2, a4
  add   a2, a2, a5
  sd    a2, 192(s1)

  # LOAD AFTER LOAD
  ld    a6, 192(s1)
  ld    a7, 192(s1)
  sub   a6, a6, a7
  add   s2, s2, a6

  addi  s0, s0, -1
  bnez  s0, loop

  sd    s2, 200(s1)
  fsd   fs0, 208(s1)

  ld    ra, 8(sp)
  addi  sp, sp, 16
  ret

# Saves and restores callee-saved registers as a compiled function would.
spill_fill:
  addi  sp, sp, -48
  sd    s2, 0(sp)
  sd    s3, 8(sp)
  sd    s4, 16(sp)
  sd    s5, 24(sp)
  fsd   fs0, 32(sp)
  fsd   fs1, 40(sp)
  mul   s4, a0, a1
  srli  s5, s4, 11
  xor   s2, s4, s5
  addi  s3, a0, 3
  fcvt.d.l fs0, s3
  fadd.d fs1, fs0, fs0
  fcvt.l.d t0, fs1, rtz
  add   a0, s2, t0
  ld    s2, 0(sp)
  ld    s3, 8(sp)
  ld    s4, 16(sp)
  ld    s5, 24(sp)
  fld   fs0, 32(sp)
  fld   fs1, 40(sp)
  addi  sp, sp, 48
  ret

  .data
  .balign 64
records:
  .dword 0x1111111111111111, 0x2222222222222222, 0x3333333333333333, 0x4444444444444444
  .dword 0x5555555555555555, 0x6666666666666666, 0x7777777777777777, 0x8888888888888888
  .dword 0x9999999999999999, 0xaaaaaaaaaaaaaaaa, 0xbbbbbbbbbbbbbbbb, 0xcccccccccccccccc
  .dword 0xdddddddddddddddd, 0xeeeeeeeeeeeeeeee, 0x0f0f0f0f0f0f0f0f, 0xf0f0f0f0f0f0f0f0
  .zero 96
  .dword 0x0000000000000005, 0x3ff0000000000000, 0, 0, 0
