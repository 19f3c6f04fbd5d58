# Spin lock with LR/SC and shared counters with AMOs
  .text
  .globl main
main:
  la s0, lock
  la s1, counters
  li s2, 48
  li s3, 0

outer:
  # acquire
1:
  lr.w t0, (s0)
  bnez t0, 1b
  li t1, 1
  sc.w t2, t1, (s0)
  bnez t2, 1b
  fence r, rw

  # critical section
  ld t3, 0(s1)
  addi t3, t3, 3
  sd t3, 0(s1)
  addi s3, s3, 1

  # release
  fence rw, w
  sw zero, 0(s0)

  # counters
  li t4, 5
  addi s4, s1, 8
  amoadd.d t5, t4, (s4)
  addi s4, s1, 16
  amoxor.d t6, s3, (s4)
  addi s4, s1, 24
  amomax.w a1, s3, (s4)
  addi s4, s1, 28
  amominu.w a2, s3, (s4)
  addi s4, s1, 32
  amoswap.d a3, t3, (s4)
  addi s4, s1, 40
  amoor.w a4, t4, (s4)
  addi s4, s1, 48
  amoand.d a5, t6, (s4)
  addi s4, s1, 56
  amomin.d a6, t5, (s4)
  addi s4, s1, 64
  amomaxu.d a7, a3, (s4)

  # double-word LR/SC increment
  addi s4, s1, 72
2:
  lr.d t0, (s4)
  addi t0, t0, 7
  sc.d t1, t0, (s4)
  bnez t1, 2b

  addi s2, s2, -1
  bnez s2, outer

  # a lone SC with no reservation fails
  addi s4, s1, 80
  sc.d t1, s3, (s4)

  ld a0, 0(s1)
  ld t0, 8(s1)
  add a0, a0, t0
  ld t0, 72(s1)
  add a0, a0, t0
  add a0, a0, t1
  ret

  .data
  .align 6
lock:
  .word 0
  .align 6
counters:
  .dword 0, 100, 0x55, 0, 0, 0, -1, 1000, 0, 0, 0
  .word 0xffffffff
