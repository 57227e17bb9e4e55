  .section .text.init, "ax"
  .globl _start
_start:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  # floating point on
  li t0, 0x2000
  csrs mstatus, t0
  csrwi fcsr, 0

  # trap vector
  la t0, trap_entry
  csrw mtvec, t0

  # zero bss
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main

  .globl exit
exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
3:
  j 3b

  # unexpected traps end the run with a nonzero code
  .balign 4
  .globl trap_entry
trap_entry:
  csrr a0, mcause
  addi a0, a0, 0x100
  j exit

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
