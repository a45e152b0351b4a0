  .option norvc

#define ITERATIONS 500

# Six ALU ops into six destinations from three sources. No op is a move or
# a zero idiom, so every one takes a new register.
.macro mix_a d0, d1, d2, d3, d4, d5, x, y, z
  add   \d0, \x, \y
  xor   \d1, \y, \z
  sub   \d2, \z, \x
  slli  \d3, \x, 5
  addiw \d4, \y, 91
  sltu  \d5, \z, \y
.endm

.macro mix_b d0, d1, d2, d3, d4, d5, x, y, z
  or    \d0, \x, \z
  and   \d1, \y, \x
  srli  \d2, \z, 7
  addi  \d3, \x, -45
  subw  \d4, \y, \z
  srai  \d5, \y, 3
.endm

  .text
  .globl main
main:
  # SEED THE WORKING REGISTERS
  li a0, 0x1234
  li a1, 0x2345
  li a2, 0x3456
  li a3, 0x4567
  li a4, 0x5678
  li a5, 0x6789
  li a6, 0x789a
  li a7, 0x89ab
  li t0, 0x9abc
  li t1, 0xabcd
  li t2, 0xbcde
  li t3, 0xcdef
  li s2, 0x1111
  li s3, 0x2222
  li s4, 0x3333
  li s5, 0x4444
  li s6, 0x5555
  li s7, 0x6666
  li s8, 0x7777
  li s9, 0x8888
  li s10, 0x9999
  li s11, 0xaaaa
  li t4, 0xbbbb
  li t5, 0xcccc
  li s0, ITERATIONS

  # MAIN LOOP
loop:
  mix_a a0, a1, a2, a3, a4, a5, s2, s3, s4
  mix_b a6, a7, t0, t1, t2, t3, s5, s6, s7
  blt   s0, zero, done
  mix_a s2, s3, s4, s5, s6, s7, a0, a1, a2
  mix_b s8, s9, s10, s11, t4, t5, a3, a4, a5
  blt   s0, zero, done
  mix_b a0, a1, a2, a3, a4, a5, s8, s9, s10
  mix_a a6, a7, t0, t1, t2, t3, s11, t4, t5
  blt   s0, zero, done
  mix_b s2, s3, s4, s5, s6, s7, a6, a7, t0
  mix_a s8, s9, s10, s11, t4, t5, t1, t2, t3
  blt   s0, zero, done

  # Taken once in 32 iterations
  andi  t6, s0, 31
  beqz  t6, 1f
  addi  gp, s0, 7
  slli  tp, s0, 2
1:
  addi  s0, s0, -1
  bnez  s0, loop

done:
  ret
