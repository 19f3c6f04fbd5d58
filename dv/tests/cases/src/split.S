# Checker core's program in split mode. It starts at the split start address with whatever
# state the switch restored, so it writes every restorable entry itself before it runs.
#include "dev.h"

  .section .text.init
  .globl _start
_start:
  # FP on, MPP = M, interrupts off
  li t0, 0x7800
  csrw mstatus, t0
  csrwi fcsr, 0

  # restorable CSRs, with values of its own
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  la t0, split_trap
  csrw mtvec, t0
  li t0, 3
  csrw mcounteren, t0
  li t0, 0x3c3c00003c3c0000
  csrw mscratch, t0
  la t0, _start
  csrw mepc, t0
  csrw mcause, zero
  csrw mtval, zero
  csrw mip, zero
  la t0, split_trap
  csrw stvec, t0
  li t0, 6
  csrw scounteren, t0
  li t0, 0x0fedcba987654321
  csrw sscratch, t0
  la t0, _start
  csrw sepc, t0
  csrw scause, zero
  csrw stval, zero
  csrw satp, zero
  csrw menvcfg, zero
  csrw senvcfg, zero
  li t0, 0x1f
  csrw pmpcfg0, t0
  csrw pmpcfg2, zero
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x20000800
  csrw pmpaddr1, t0
  li t0, 0x20000880
  csrw pmpaddr2, t0
  li t0, 0x20000900
  csrw pmpaddr3, t0
  li t0, 0x20000980
  csrw pmpaddr4, t0
  li t0, 0x20000a00
  csrw pmpaddr5, t0
  li t0, 0x20000a80
  csrw pmpaddr6, t0
  li t0, 0x20000b00
  csrw pmpaddr7, t0

  # integer registers
  li x1, 0x201
  li x2, 0x202
  li x3, 0x203
  li x4, 0x204
  li x5, 0x205
  li x6, 0x206
  li x7, 0x207
  li x8, 0x208
  li x9, 0x209
  li x10, 0x20a
  li x11, 0x20b
  li x12, 0x20c
  li x13, 0x20d
  li x14, 0x20e
  li x15, 0x20f
  li x16, 0x210
  li x17, 0x211
  li x18, 0x212
  li x19, 0x213
  li x20, 0x214
  li x21, 0x215
  li x22, 0x216
  li x23, 0x217
  li x24, 0x218
  li x25, 0x219
  li x26, 0x21a
  li x27, 0x21b
  li x28, 0x21c
  li x29, 0x21d
  li x30, 0x21e
  li x31, 0x21f

  # FP registers
  fmv.d.x f0, x1
  fmv.d.x f1, x2
  fmv.d.x f2, x3
  fmv.d.x f3, x4
  fmv.d.x f4, x5
  fmv.d.x f5, x6
  fmv.d.x f6, x7
  fmv.d.x f7, x8
  fmv.d.x f8, x9
  fmv.d.x f9, x10
  fmv.d.x f10, x11
  fmv.d.x f11, x12
  fmv.d.x f12, x13
  fmv.d.x f13, x14
  fmv.d.x f14, x15
  fmv.d.x f15, x16
  fmv.d.x f16, x17
  fmv.d.x f17, x18
  fmv.d.x f18, x19
  fmv.d.x f19, x20
  fmv.d.x f20, x21
  fmv.d.x f21, x22
  fmv.d.x f22, x23
  fmv.d.x f23, x24
  fmv.d.x f24, x25
  fmv.d.x f25, x26
  fmv.d.x f26, x27
  fmv.d.x f27, x28
  fmv.d.x f28, x29
  fmv.d.x f29, x30
  fmv.d.x f30, x31
  fmv.d.x f31, x1

  # a table from an xorshift, then its sum read back from the lines just stored
  la sp, _stack_top
  la s0, table
  li s1, 96
  li t0, 0x2545f4914f6cdd1d
fill:
  slli t1, t0, 13
  xor t0, t0, t1
  srli t1, t0, 7
  xor t0, t0, t1
  slli t1, t0, 17
  xor t0, t0, t1
  sd t0, 0(s0)
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, fill
  la s0, table
  li s1, 96
  li s2, 0
sum:
  ld t1, 0(s0)
  add s2, s2, t1
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, sum

  # byte stores that run through three granules, then words over half of the table
  la s0, bytes
  li s1, 48
  mv t0, s2
byte_loop:
  sb t0, 0(s0)
  srli t0, t0, 1
  addi t0, t0, 7
  addi s0, s0, 1
  addi s1, s1, -1
  bnez s1, byte_loop
  la s0, table
  li s1, 48
word_loop:
  sw s1, 4(s0)
  lwu t1, 0(s0)
  add s2, s2, t1
  addi s0, s0, 8
  addi s1, s1, -1
  bnez s1, word_loop

  # a store, a fence and a load of the same line
  la s3, handshake
  sd s2, 0(s3)
  fence
  ld t2, 0(s3)
  add s2, s2, t2

  # a store to one line, then a load loop on another
  la s4, mark
  sd s2, 0(s4)
  la s5, other
  li t3, 400
  li s6, 0
spin:
  ld t4, 0(s5)
  add s6, s6, t4
  addi t3, t3, -1
  bnez t3, spin
  add s2, s2, s6
#ifdef SPLIT_DEVICE

  # device stores and reads of the checker's own scratch registers, then an atomic and an
  # LR/SC increment, so every kind of special request leaves the checker
  li s7, DEV_SCRATCH + 0x800
  li s8, 12
dev_loop:
  sd s2, 0(s7)
  fence
  ld t5, 0(s7)
  add s2, s2, t5
  sw s8, 8(s7)
  lw t6, 8(s7)
  add s2, s2, t6
  addi s7, s7, 16
  addi s8, s8, -1
  bnez s8, dev_loop
  la s9, counter
  sd zero, 0(s9)
  li t0, 5
  amoadd.d t1, t0, (s9)
  add s2, s2, t1
retry:
  lr.d t2, (s9)
  addi t2, t2, 3
  sc.d t3, t2, (s9)
  bnez t3, retry
  ld t4, 0(s9)
  add s2, s2, t4
#endif

  # results, then the parked flag as the last store before the core waits for good
  la t0, result
  sd s2, 0(t0)
  fence
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
  la t0, parked
  li t1, 1
  sd t1, 0(t0)
  .globl _halt
_halt:
  wfi
  j _halt

  .align 4
split_trap:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  .data
  .align 3
  .globl result
result:
  .dword 0

  .bss
  .align 6
table:
  .zero 768
bytes:
  .zero 64
handshake:
  .zero 64
counter:
  .zero 64

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  # Lines the testbench watches: the store before the load loop, the loop's line and the
  # parked flag
  .section .flags, "aw", @nobits
  .align 6
  .globl mark
mark:
  .zero 64
other:
  .zero 64
  .globl parked
parked:
  .zero 64
