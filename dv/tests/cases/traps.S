  .option norelax
  .text

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  la t0, handler
  csrw mtvec, t0
  li s0, 0
  li s1, 40
1:
  .option norvc
  ecall
  ebreak
  .word 0xfe000033
  .option rvc
  c.ebreak
  c.unimp
  addi s1, s1, -1
  bnez s1, 1b

  # five traps per pass
  li t0, 200
  sub a0, s0, t0
  la t0, trap_entry
  csrw mtvec, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # skip the trapping instruction by its own length
  .balign 4
handler:
  csrr t1, mepc
  lhu t2, 0(t1)
  andi t2, t2, 3
  li t3, 3
  addi t1, t1, 2
  bne t2, t3, 2f
  addi t1, t1, 2
2:
  csrw mepc, t1
  addi s0, s0, 1
  mret
