  .option norvc

#define ITERATIONS 2000

# One group a loop: a move from s0, which is never written again, and five
# other µops. Each pass adds a share of s0's register, so the buffer must
# keep eliminating the move long after its counters would have saturated.
  .text
  .globl main
main:
  li    s0, 0x5a5a1234
  li    s1, ITERATIONS
  li    a2, 0
  li    a3, 0

loop:
  mv    a1, s0
  add   a2, a2, a1
  xor   a3, a3, a2
  addi  s1, s1, -1
  sub   a4, a3, a1
  bnez  s1, loop

  # A second loop moves from a register mapped to int p0.
  li    s1, 200
  li    s2, 0
zero_loop:
  mv    a5, s2
  add   a2, a2, a5
  xor   a3, a3, a2
  addi  s1, s1, -1
  sub   a4, a3, a5
  bnez  s1, zero_loop

  la    t0, result
  sd    a2, 0(t0)
  sd    a3, 8(t0)
  sd    a4, 16(t0)
  ret

  .data
  .balign 8
result:
  .zero 24
