  .option norelax
  .text

  # pad counts below are exact, because every instruction is either an
  # explicit c.* form (2 bytes) or assembled under norvc (4 bytes)
  .macro pad count
  .rept \count
  c.addi t1, 1
  .endr
  .endm

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s0, 20
  li t1, 0
1:
  call window_edges
  call page_edge
  addi s0, s0, -1
  bnez s0, 1b

  li a0, 0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  .option rvc
  .balign 32
window_edges:
  c.mv s1, ra
  andi t2, s0, 1
  andi a4, s0, 2
  la a5, leaf_c
  la a6, window_tail
  .balign 32

  # 32-bit alu op across windows 0 and 1
  pad 15
  .option norvc
  addi a2, a1, 3
  .option rvc

  # 32-bit branch across windows 1 and 2
  pad 14
  .option norvc
  beq t2, zero, 2f
  .option rvc
  c.addi a1, 5
  c.addi a1, -2

  # compressed branch in parcel 15 of window 2
  pad 12
  c.beqz a4, 2f
2:
  c.addi a1, 1

  # 32-bit call across windows 3 and 4
  pad 14
  .option norvc
  jal t0, leaf_t0
  .option rvc

  # compressed indirect call, then a compressed jump in parcel 15
  c.jalr a5
  pad 13
  c.j 3f
  c.addi a1, 7
  c.addi a1, 7
  c.addi a1, 7
3:
  # 32-bit indirect jump across windows 5 and 6
  pad 12
  .option norvc
  jalr zero, 0(a6)
  .option rvc
  c.addi a1, 9
window_tail:
  c.mv a3, a1
  .option norvc
  add a3, a3, a2
  .option rvc
  c.slli a3, 2
  c.srli a3, 1
  c.mv ra, s1
  ret

  .balign 32
leaf_c:
  c.addi a1, 1
  c.jr ra

leaf_t0:
  c.addi a1, 2
  .option norvc
  jr t0
  .option rvc

  # page_edge starts 64 bytes before a page boundary
  .balign 4096
  .fill (4096 - 64) / 2, 2, 0x0001
page_edge:

  # 32-bit alu op across the first page boundary
  c.li a2, 0
  pad 30
  .option norvc
  addi a2, a2, 11
  jal zero, 4f
  .option rvc
  .fill (4096 - 6 - 32) / 2, 2, 0x0001
4:
  # 32-bit branch across the second page boundary
  c.addi a2, 1
  pad 14
  .option norvc
  bne t2, zero, 5f
  .option rvc
  c.addi a2, 3
  c.addi a2, 3
  c.addi a2, 3
5:
  c.addi a2, -1
  c.addi a2, -1
  .option norvc
  jal zero, page_return
  .option rvc

  # 32-bit jump across a page boundary
  .balign 4096
  .fill (4096 - 32) / 2, 2, 0x0001
page_return:
  c.addi a2, 2
  pad 14
  .option norvc
  jal zero, 6f
  .option rvc
6:
  c.addi a2, 1
  c.jr ra
