# Device reads that take an access fault, between device reads that succeed and an atomic
#include "dev.h"

  .text
  .globl main
main:
  mv s7, ra
  li s0, DEV_ABSENT
  li s1, DEV_SCRATCH
  la s2, buffer
  li s3, 0

  # work before the first device access
  li s4, 48
warm:
  add s3, s3, s4
  sd s3, 0(s2)
  addi s2, s2, 8
  addi s4, s4, -1
  bnez s4, warm

  # a device read that succeeds
  li t0, 0x55
  sd t0, 0(s1)
  fence
  ld t1, 0(s1)
  add s3, s3, t1
  jal s6, work

  # a device read that faults. The handler steps over it, so t1 keeps its value.
  ld t1, 0(s0)
  csrr t5, mcause
  add s3, s3, t5
  csrr t5, mtval
  add s3, s3, t5
  add s3, s3, t1
  jal s6, work

  # a device read and an atomic after the fault
  ld t2, 0(s1)
  add s3, s3, t2
  la t3, counter
  li t4, 3
  amoadd.d t5, t4, (t3)
  add s3, s3, t5
  jal s6, work

  # a second fault, on a word read
  lw t1, 8(s0)
  csrr t5, mcause
  add s3, s3, t5
  jal s6, work

  # a last device read
  ld t2, 0(s1)
  add s3, s3, t2

  mv a0, s3
  mv ra, s7
  ret

  # 160 instructions on registers only
work:
  li t1, 40
work_loop:
  add s3, s3, t1
  xor s3, s3, t1
  addi t1, t1, -1
  bnez t1, work_loop
  jr s6

  .data
  .align 4
buffer:
  .zero 384
counter:
  .dword 7
