  .option norelax
  .option norvc
  .text

  .equ CALLS, 3

  .macro run_body
  li s0, CALLS
1:
  jal ra, body
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  .endm

  # one parcel of the body replaced by a template parcel, then fence.i; the code after the fence
  # starts a line of its own, so its refill is likely outstanding when the fence is taken
  .macro patch site, template
  la t0, \site
  la t1, \template
  lhu t2, 0(t1)
  sh t2, 0(t0)
  fence.i
  j 8f
  .balign 128
8:
  .endm

  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 0

  run_body

  # the jump that ends the first block becomes a c.nop, so the first two blocks merge
  patch site_jump, tmpl_nop
  run_body

  # same shape, another immediate
  patch site_add, tmpl_add7
  run_body

  # an addi becomes a jump over the next two instructions
  patch site_skip, tmpl_skip
  run_body

  # the original body again
  patch site_jump, tmpl_jump
  patch site_add, tmpl_add3
  patch site_skip, tmpl_add1
  run_body

  mv a0, s1
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  li a0, 0
  ret

  # blocks of one to three instructions, each ended by a taken jump, in two windows
  .balign 16
body:
  li a0, 0
  li a5, 40
  .option rvc
  .balign 16
head:
  c.addi a0, 1
site_jump:
  c.j second
second:
  c.addi a1, 2
site_add:
  c.addi a2, 3
  c.j third
  .balign 16
third:
  c.addi a3, 1
site_skip:
  c.addi a4, 1
  c.addi a4, 2
  c.addi a4, 4
  c.addi a5, -1
  c.bnez a5, head
  c.jr ra

  # templates, never executed
  .balign 16
tmpl_nop:
  c.nop
tmpl_add7:
  c.addi a2, 7
tmpl_add3:
  c.addi a2, 3
tmpl_add1:
  c.addi a4, 1
tmpl_jump:
  c.j tmpl_jump + 2
tmpl_skip:
  c.j tmpl_skip + 6
  .option norvc
