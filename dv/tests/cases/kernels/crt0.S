  .section .text.init, "ax", @progbits
  .globl _start
_start:
  .option push
  .option norelax
  la sp, __stack_top
  .option pop

  # floating point on, rounding to nearest
  li t0, 0x2000
  csrs mstatus, t0
  csrwi fcsr, 0

  # .bss is not cleared: Spike starts with zeroed memory, and clearing
  # several megabytes would cost millions of traced instructions
  call main

  # exit through HTIF: tohost = (code << 1) | 1
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
