  .option norelax
  .text

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s0, 24
  li s1, 0
1:
  call page_a
  call page_b
  mv a0, s0
  call cross_loop
  add s1, s1, a0
  call page_c
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  # sum of cross_loop results is fixed by the iteration counts
  li t0, 0
  li t1, 24
2:
  slli t2, t1, 3
  add t0, t0, t2
  addi t0, t0, 7
  addi t1, t1, -1
  bnez t1, 2b
  sub a0, s1, t0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  .balign 4096
page_a:
  li a0, 0
  li t0, 5
1:
  addi a0, a0, 3
  xori a0, a0, 0x55
  addi t0, t0, -1
  bnez t0, 1b
  j page_a_tail

  .balign 4096
  .fill 0x800 / 2, 2, 0x0001
page_b:
  li a0, 1
  slli a0, a0, 7
  addi a0, a0, -1
  ret

  # the loop body starts 8 bytes before a page boundary
  .balign 4096
  .fill (4096 - 16) / 2, 2, 0x0001
cross_loop:
  slli a1, a0, 3
  li a0, 0
  li t0, 8
1:
  addi a0, a0, 1
  addi a2, a0, 5
  addi a3, a2, -4
  add a4, a3, a2
  addi t0, t0, -1
  bnez t0, 1b
  add a0, a0, a1
  addi a0, a0, -1
  ret

  .balign 4096
page_a_tail:
  andi a0, a0, 0xff
  ret

  .balign 4096
  .fill 0x400 / 2, 2, 0x0001
page_c:
  li a0, 0
  j page_d

  .balign 4096
page_d:
  addi a0, a0, 0
  ret
