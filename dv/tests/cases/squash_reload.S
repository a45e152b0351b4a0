  .option norvc

#define ITERATIONS 600

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 8(sp)

  # SEED
  la    s1, slots
  li    s0, ITERATIONS
  li    a0, 41
  li    a2, 977
  li    s2, 0
  li    s3, 0
  li    t0, 0x3ff8000000000000
  fmv.d.x fs1, t0
  fcvt.d.l fa0, a0
  fmv.d.x fs2, zero

  # Each reload follows the overwrite of the register its store read, so a
  # bypass shares a register whose other mapping has already ended. With
  # groups cut only at the taken branch, every store and its reload keep
  # one distance, and each reload is the oldest load of its group.
loop:
  # STORES, THEN THE OVERWRITES OF THEIR DATA REGISTERS
  sd    a0, 0(s1)
  fsd   fa0, 8(s1)
  sd    a2, 16(s1)
  addi  a0, a0, 3
  fadd.d fa0, fa0, fs1
  addi  a2, a2, 5

  # INTEGER RELOAD
  ld    a1, 0(s1)
  add   s2, s2, a1
  xor   t0, a0, s0
  add   s3, s3, t0
  slli  t1, a2, 1
  add   s3, s3, t1

  # FP RELOAD
  fld   fa1, 8(s1)
  fadd.d fs2, fs2, fa1
  andi  a0, a0, 1023
  andi  a2, a2, 2047
  xor   s2, s2, s3
  addi  s0, s0, -1

  # SECOND INTEGER RELOAD
  ld    a3, 16(s1)
  add   s2, s2, a3
  bnez  s0, loop

  # STORE RESULTS
  la    t0, result
  sd    s2, 0(t0)
  sd    s3, 8(t0)
  fsd   fs2, 16(t0)

  ld    ra, 8(sp)
  addi  sp, sp, 16
  ret

  .data
  .balign 64
slots:
  .zero 32
result:
  .zero 24
