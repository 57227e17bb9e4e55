  .option norelax
  .option norvc
  .text

  .equ PASSES, 24
  .equ PATCH_BYTES, 64

  .macro run_patch
  li s0, PASSES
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

  # two never-taken branches and a taken one in the first window, so the entry of the window's
  # start is cut after the second branch and the block after the cut holds the third
  .macro code_a
  li a0, 0
  addi a0, a0, 1
  bne zero, zero, 9f
  addi a0, a0, 2
  bne zero, zero, 9f
  addi a0, a0, 3
  beq zero, zero, 2f
  addi a0, a0, 100
2:
  addi a0, a0, 4
9:
  ret
  .balign 64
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

  # no transfer left in the first window, and a 32-bit instruction across the old cut
  install version_b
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

  # two windows of one line, rewritten in place
  .balign 64
patch_area:
  code_a

  # templates, never executed in place
version_a:
  code_a

version_b:
  .option rvc
  c.li a0, 0
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  .option norvc
  addi a0, a0, 2
  .option rvc
  c.addi a0, 1
  c.addi a0, 1
  .option norvc
  addi a0, a0, 3
  .option rvc
  c.addi a0, 1
  .option norvc
  addi a0, a0, 4
  addi a0, a0, 5
  addi a0, a0, 6
  ret
  .balign 64

  # compressed branches at other parcels: a loop inside the window, a never-taken branch and a
  # jump to the second window
version_c:
  .option rvc
  c.li a0, 0
  c.li a5, 3
7:
  c.addi a0, 2
  c.addi a5, -1
  c.bnez a5, 7b
  c.addi a0, 1
  c.beqz a0, 8f
  c.addi a0, 1
  c.j 8f
  .rept 7
  c.addi a0, 16
  .endr
8:
  c.jr ra
  .option norvc
  .balign 64

  # cold pages, so that a refill is outstanding when each fence.i retires
  .balign 4096
round_b:
  run_patch
  install version_c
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

  # 10, 27, 8 and 10 per call
  li t0, PASSES * (10 + 27 + 8 + 10)
  sub a0, s1, t0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret
