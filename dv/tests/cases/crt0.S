  .section .text.init, "ax", @progbits
  .option norvc
  .option arch, +zicsr
  .globl _start
_start:
  # Clear every integer register, because Spike's boot code leaves values
  # in a few of them that the harness does not model.
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0

  # FP unit on, initial state
  li t0, 0x2000
  csrs mstatus, t0
  li t0, 0

  la sp, _stack_top
  call main

  # Report completion to the host, then wait.
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
