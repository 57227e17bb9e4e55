  .option norelax
  .text

  # 64 bytes of straight-line code: 12 32-bit and 8 compressed instructions
  .macro chunk
  .option norvc
  addi a0, a0, 1
  xor a1, a1, a0
  .option rvc
  c.addi a2, 3
  c.mv a3, a1
  .option norvc
  slli a4, a0, 3
  add a5, a5, a4
  sub a1, a1, a2
  .option rvc
  c.srli a4, 1
  c.add a3, a4
  .option norvc
  ori a2, a2, 16
  andi a4, a3, 255
  add a0, a0, a4
  .option rvc
  c.slli a5, 1
  c.srli a5, 1
  .option norvc
  xori a3, a3, 85
  addi a1, a1, -7
  add a5, a5, a3
  .option rvc
  c.addi a0, -1
  c.mv a4, a5
  .option norvc
  sltu a4, a4, a0
  .endm

  # sixteen chunks, then a jump over one chunk that never runs
  .macro group
  .rept 16
  chunk
  .endr
  j 1f
  chunk
1:
  .endm

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li s1, 0
  j big_body

  # 132 KiB of code; the second pass stops after the first 26 KiB
  .balign 64
big_body:
  .rept 24
  group
  .endr
  bnez s1, 2f
  .rept 96
  group
  .endr
  li s1, 1
  la t0, big_body
  jr t0
2:
  li a0, 0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
