# Device polling and MMIO writes in the device region
#include "dev.h"

  .text
  .globl main
main:
  li s0, DEV_MTIME
  li s1, DEV_SCRATCH
  la s2, buffer
  li s3, 0

  # wait for the timer to move, one fenced read per poll with some work between
  ld s4, 0(s0)
  addi s4, s4, 4
poll:
  li t1, 12
spin:
  add s3, s3, t1
  addi t1, t1, -1
  bnez t1, spin
  fence
  ld t0, 0(s0)
  addi s3, s3, 1
  bltu t0, s4, poll

  # doorbell pattern: fence, device store, fence, device store
  li s5, 16
doorbell:
  sd s3, 0(s2)
  sw s5, 4(s2)
  fence
  sd s5, 0x10(s1)
  fence
  sw s3, 0x18(s1)
  ld t1, 0x10(s1)
  lw t2, 0x18(s1)
  add s3, s3, t1
  add s3, s3, t2
  addi s2, s2, 8
  addi s5, s5, -1
  bnez s5, doorbell

  # back-to-back device stores with no fence between
  sd s3, 0x20(s1)
  sh s3, 0x28(s1)
  sb s3, 0x2a(s1)
  lbu t3, 0x2a(s1)
  lh t4, 0x28(s1)
  add s3, s3, t3
  add s3, s3, t4

  # one trap
  ecall
  csrr t5, mcause
  add s3, s3, t5

  # status poll on the scratch register, already set
  li t0, 1
  sw t0, 0x30(s1)
poll_status:
  fence
  lw t1, 0x30(s1)
  beqz t1, poll_status

  mv a0, s3
  ret

  .data
  .align 4
buffer:
  .zero 160
