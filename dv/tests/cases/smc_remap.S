  .option norelax
  .option norvc
  .text

  .equ CALLS, 16

  .macro run_page
  li s0, CALLS
1:
  jal ra, remap_page
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  .endm

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 0
  run_page

  # the alternate page is copied over remap_page, then translations and code are fenced
  la a0, remap_page
  la a1, remap_alt
  li a2, 4096 / 8
2:
  ld t0, 0(a1)
  sd t0, 0(a0)
  addi a0, a0, 8
  addi a1, a1, 8
  addi a2, a2, -1
  bnez a2, 2b
  sfence.vma zero, zero
  fence.i
  j remap_cold

  # cold code, so that a refill is outstanding when the fences retire
  .balign 4096
remap_cold:
  run_page

  # 60 per call before the copy, 490 after
  li t0, CALLS * (60 + 490)
  sub a0, s1, t0
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  # one page each, position independent
  .balign 4096
  .globl remap_page
remap_page:
  li a0, 0
  li t0, 12
3:
  addi a0, a0, 5
  addi t0, t0, -1
  bnez t0, 3b
  ret

  .balign 4096
  .globl remap_alt
remap_alt:
  .option rvc
  c.li a0, 0
  c.li a5, 7
4:
  c.addi a0, 31
  c.addi a0, 31
  c.addi a0, 8
  c.addi a5, -1
  c.bnez a5, 4b
  c.jr ra
  .option norvc
  .balign 4096
