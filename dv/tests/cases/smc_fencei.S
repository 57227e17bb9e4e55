  .option norelax
  .option norvc
  .text

  .equ PATCH_BYTES, 192
  .equ CALLS, 8

  .macro run_patch
  li s0, CALLS
1:
  jal ra, patch_area
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  .endm

  .macro install source
  la a0, patch_area
  la a1, \source
  li a2, PATCH_BYTES / 4
  jal ra, copy_words
  .endm

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 0

  # original code, trained
  run_patch

  # the taken beq becomes an addi; other code runs before fence.i
  install version_b
  jal ra, far_work
  fence.i
  j round_b

  .balign 4
copy_words:
  lw t0, 0(a1)
  sw t0, 0(a0)
  addi a0, a0, 4
  addi a1, a1, 4
  addi a2, a2, -1
  bnez a2, copy_words
  ret

  # three lines of code, rewritten in place
  .balign 64
patch_area:
  li a0, 0
  li t0, 10
2:
  .rept 20
  addi a0, a0, 1
  .endr
  beq zero, zero, 3f
  addi a0, a0, 100
3:
  .rept 20
  addi a0, a0, 1
  .endr
  addi t0, t0, -1
  bnez t0, 2b
  ret
  .balign 64

  # templates, never executed in place
version_a:
  li a0, 0
  li t0, 10
4:
  .rept 20
  addi a0, a0, 1
  .endr
  beq zero, zero, 5f
  addi a0, a0, 100
5:
  .rept 20
  addi a0, a0, 1
  .endr
  addi t0, t0, -1
  bnez t0, 4b
  ret
  .balign 64

version_b:
  li a0, 0
  li t0, 10
6:
  .rept 20
  addi a0, a0, 2
  .endr
  addi a0, a0, 3
  addi a0, a0, 100
  .rept 20
  addi a0, a0, 1
  .endr
  addi t0, t0, -1
  bnez t0, 6b
  ret
  .balign 64

  # compressed, so every instruction boundary moves
version_c:
  .option rvc
  c.li a0, 0
  c.li a5, 10
7:
  .rept 30
  c.addi a0, 2
  .endr
  c.addi a5, -1
  c.bnez a5, 7b
  c.jr ra
  .option norvc
  .balign 64
  .skip PATCH_BYTES - 64

  # cold code in pages of its own
  .balign 4096
far_work:
  li t1, 16
8:
  .rept 48
  xori t2, t1, 5
  .endr
  addi t1, t1, -1
  bnez t1, 8b
  ret

  .balign 4096
round_b:
  run_patch
  install version_c
  jal ra, far_work
  fence.i
  j round_c

  .balign 4096
round_c:
  run_patch
  install version_a
  fence.i
  j round_a

  .balign 4096
round_a:
  run_patch

  # 400, 1630, 600 and 400 per call
  li t0, CALLS * (400 + 1630 + 600 + 400)
  sub a0, s1, t0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret
