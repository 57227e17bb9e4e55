  .option norelax
  .option norvc
  .text

  .equ JUMP_PASSES, 40
  .equ CALL_PASSES, 600

  # The site block sets ra by hand and jumps to the leaf, and the leaf returns to the
  # instruction after the jump. Setting the jump's rd to ra turns it into a call of the same
  # offset, so the block keeps its end, target and history bits.
  .macro run_site passes
  li s0, \passes
1:
  jal ra, site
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

  # the site as a plain jump, trained
  run_site JUMP_PASSES

  # jal x0 becomes jal ra
  la t1, site_jump
  lw t0, 0(t1)
  ori t0, t0, 0x80
  sw t0, 0(t1)
  jal ra, far_work
  fence.i
  j phase_call

  # the code after the fence is cold, so its refills are in flight when the fence arrives
  .balign 4096
phase_call:
  run_site CALL_PASSES

  # one per pass
  li t0, JUMP_PASSES + CALL_PASSES
  sub a0, s1, t0
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

  # the block of the site ends at the jump, which goes to the leaf and comes back after it
  .balign 64
site:
  sd ra, 0(sp)
  la ra, site_after
site_jump:
  jal x0, leaf
site_after:
  ld ra, 0(sp)
  ret

  .balign 64
leaf:
  li a0, 1
  ret

  # cold code in a page of its own, so that the fence meets its refills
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
