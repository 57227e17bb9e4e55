  .option norelax
  .option norvc
  .text

  .equ CALLS, 20

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 0
  li s0, CALLS
  la s2, edge_page
1:
  jalr ra, 0(s2)
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b

  # 3 * 9 + 64 per call
  li t0, CALLS * (27 + 64)
  sub a0, s1, t0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  # position independent, so that the page can be mapped at any address; its last
  # parcel is a compressed return, and sequential fetch continues past the page end
  .balign 4096
  .globl edge_page
edge_page:
  li a0, 0
  li t0, 9
2:
  addi a0, a0, 3
  addi t0, t0, -1
  bnez t0, 2b
  j 3f

  .org edge_page + 4096 - 2 * 64 - 2
3:
  .option rvc
  .rept 64
  c.addi a0, 1
  .endr
  c.jr ra
  .option norvc
edge_end:
