  .option norelax
  .text

  # every loop below closes with a 32-bit bnez whose second parcel lies in the next window
  .macro pad count
  .rept \count
  c.addi a1, 1
  .endr
  .endm

  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a2, 0
  li s0, 6
1:
  call short_loop
  call long_loop
  call nested_loop
  addi s0, s0, -1
  bnez s0, 1b

  # one count per loop iteration
  li t0, 6 * (40 + 12 + 8 * (1 + 6))
  sub a0, a2, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .option rvc

  # one window of body, branch in parcels 15 and 16
  .balign 32
short_loop:
  c.li t0, 20
  c.addi t0, 20
  .balign 32
2:
  c.addi a2, 1
  pad 13
  c.addi t0, -1
  .option norvc
  bnez t0, 2b
  .option rvc
  ret

  # body across three windows, branch in parcel 47
  .balign 32
long_loop:
  c.li t0, 12
  .balign 32
3:
  c.addi a2, 1
  pad 16
  .option norvc
  addi a3, a1, 7
  .option rvc
  pad 27
  c.addi t0, -1
  .option norvc
  bnez t0, 3b
  .option rvc
  ret

  # inner loop closes across a window end, outer loop across a line end
  .balign 64
nested_loop:
  c.li t1, 8
  .balign 64
4:
  c.li t0, 6
  c.addi a2, 1
5:
  pad 11
  c.addi a2, 1
  c.addi t0, -1
  .option norvc
  bnez t0, 5b
  .option rvc
  pad 13
  c.addi t1, -1
  .option norvc
  bnez t1, 4b
  .option rvc
  ret
