  .option norvc

#define ITERATIONS 120

# Every pass moves each of 25 integer and 31 FP registers into a0 or f0.
# That makes 56 shares of distinct registers, more than the buffer has
# entries, so moves are declined and pre-declined for a full buffer. A
# chain of moves from a0 then runs one register past its counter limit.
  .text
  .globl main
main:
  .irp r, 5, 6, 7, 9, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  addi  x\r, x0, \r * 37
  .endr
  .irp r, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  addi  a0, x0, \r * 11
  fcvt.d.l f\r, a0
  .endr
  li    s0, ITERATIONS

loop:
  .irp r, 5, 6, 7, 9, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  mv    a0, x\r
  .endr
  .irp r, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fmv.d f0, f\r
  .endr

  # A chain of ten moves from one root, past the counter limit.
  mv    t1, a0
  mv    t2, t1
  mv    s1, t2
  mv    a1, s1
  mv    a2, a1
  mv    a3, a2
  mv    a4, a3
  mv    a5, a4
  mv    a6, a5
  mv    a7, a6
  add   x6, x6, a7

  # Two sources change each pass, so their registers are renewed.
  add   x5, x5, a0
  fadd.d f1, f1, f0
  addi  s0, s0, -1
  bnez  s0, loop
  ret
