# Program of the reduced builds: it writes x1 to x7 only, no FP register and no CSR
#include "dev.h"

  .section .text.init
  .globl _start
_start:
  # every entry of the reduced build
  li x1, 0x101
  li x2, 0x102
  li x3, 0x103
  li x4, 0x104
  li x5, 0x105
  li x6, 0x106
  li x7, 0x107

  # copy with a running sum, one doubleword and one byte store an element
  la x5, source
  la x6, copy
  la x4, bytes
  li x7, 96
fill:
  ld x1, 0(x5)
  add x2, x2, x1
  xor x3, x1, x2
  sd x3, 0(x6)
  sb x2, 0(x4)
  addi x5, x5, 8
  addi x6, x6, 8
  addi x4, x4, 1
  addi x7, x7, -1
  bnez x7, fill

  # sum the copy back, with a word store every third element into a second area
  la x5, copy
  la x6, words
  li x7, 96
  li x3, 0
sum:
  ld x1, 0(x5)
  add x3, x3, x1
  srli x4, x3, 7
  add x2, x2, x4
  andi x1, x7, 3
  bnez x1, 1f
  sw x3, 0(x6)
  addi x6, x6, 4
1:
  addi x5, x5, 8
  addi x7, x7, -1
  bnez x7, sum

  # doorbell pattern on the scratch page, then read back
  li x5, DEV_SCRATCH
  la x6, copy
  li x7, 12
doorbell:
  sd x2, 0(x6)
  fence
  sd x7, 0x10(x5)
  fence
  sw x3, 0x18(x5)
  ld x1, 0x10(x5)
  lw x4, 0x18(x5)
  add x2, x2, x1
  xor x3, x3, x4
  addi x6, x6, 16
  addi x7, x7, -1
  bnez x7, doorbell

  # shared counters: atomics and one LR/SC increment
  la x5, counters
  li x7, 8
count:
  amoadd.d x1, x7, (x5)
  add x2, x2, x1
  addi x6, x5, 8
  amoxor.d x4, x2, (x6)
  add x3, x3, x4
2:
  lr.d x1, (x6)
  addi x1, x1, 1
  sc.d x4, x1, (x6)
  bnez x4, 2b
  addi x7, x7, -1
  bnez x7, count

  # byte checksum with a store to every granule of the copy
  la x4, bytes
  la x6, copy
  li x7, 96
bytesum:
  lbu x1, 0(x4)
  add x2, x2, x1
  slli x1, x1, 3
  xor x3, x3, x1
  sh x3, 6(x6)
  addi x4, x4, 1
  addi x6, x6, 8
  addi x7, x7, -1
  bnez x7, bytesum

  # groups of four stores to four granules, each after a fence and before 32 instructions
  # that write no register. The fence's boundary record closes the interval before the group
  # and the fourth store makes a store-watermark close, and no record here needs a pool slot.
  la x5, groups
  addi x6, x5, 1536
  .set group, 0
  .rept 48
  fence
  .if group < 24
  sd x1, (group * 64)(x5)
  sd x2, (group * 64 + 16)(x5)
  sd x3, (group * 64 + 32)(x5)
  sd x4, (group * 64 + 48)(x5)
  .else
  sd x1, ((group - 24) * 64)(x6)
  sd x2, ((group - 24) * 64 + 16)(x6)
  sd x3, ((group - 24) * 64 + 32)(x6)
  sd x4, ((group - 24) * 64 + 48)(x6)
  .endif
  .rept 32
  nop
  .endr
  .set group, group + 1
  .endr

  # result and stop
  la x5, result
  sd x2, 0(x5)
  sd x3, 8(x5)
  fence
  la x5, tohost
  li x6, 1
  sd x6, 0(x5)
  .globl _halt
_halt:
  j _halt

  .data
  .align 3
source:
  .set value, 0x0123456789abcdef
  .rept 96
  .dword value
  .set value, (value * 5 + 0x9e3779b97f4a7c15) & 0xffffffffffffffff
  .endr
copy:
  .zero 768
words:
  .zero 128
bytes:
  .zero 96
groups:
  .zero 3072
  .align 3
counters:
  .dword 0
  .dword 0
  .globl result
result:
  .dword 0
  .dword 0

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
