# Boot code shared by every test program: write every restorable entry, run main, stop
#include "dev.h"

  .section .text.init
  .globl _start
_start:
  # FP on, MPP = M, interrupts off
  li t0, 0x7800
  csrw mstatus, t0
  csrwi fcsr, 0

  # restorable CSRs
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  la t0, trap_entry
  csrw mtvec, t0
  li t0, 7
  csrw mcounteren, t0
  li t0, 0x5a5a00005a5a0000
  csrw mscratch, t0
  la t0, _start
  csrw mepc, t0
  csrw mcause, zero
  csrw mtval, zero
  csrw mip, zero
  la t0, trap_entry
  csrw stvec, t0
  li t0, 5
  csrw scounteren, t0
  li t0, 0x0123456789abcdef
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
  li t0, 0x20000000
  csrw pmpaddr1, t0
  li t0, 0x20000100
  csrw pmpaddr2, t0
  li t0, 0x20000200
  csrw pmpaddr3, t0
  li t0, 0x20000300
  csrw pmpaddr4, t0
  li t0, 0x20000400
  csrw pmpaddr5, t0
  li t0, 0x20000500
  csrw pmpaddr6, t0
  li t0, 0x20000600
  csrw pmpaddr7, t0

  # integer registers
  li x1, 0x101
  li x2, 0x102
  li x3, 0x103
  li x4, 0x104
  li x5, 0x105
  li x6, 0x106
  li x7, 0x107
  li x8, 0x108
  li x9, 0x109
  li x10, 0x10a
  li x11, 0x10b
  li x12, 0x10c
  li x13, 0x10d
  li x14, 0x10e
  li x15, 0x10f
  li x16, 0x110
  li x17, 0x111
  li x18, 0x112
  li x19, 0x113
  li x20, 0x114
  li x21, 0x115
  li x22, 0x116
  li x23, 0x117
  li x24, 0x118
  li x25, 0x119
  li x26, 0x11a
  li x27, 0x11b
  li x28, 0x11c
  li x29, 0x11d
  li x30, 0x11e
  li x31, 0x11f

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

  # run
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, _stack_top
  call main
  la t0, result
  sd a0, 0(t0)
  fence
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
  .globl _halt
_halt:
  j _halt

  # Ecalls and access faults come here. Step over the instruction and keep M-mode on return.
  .align 4
trap_entry:
  csrrw t0, mscratch, t0
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  li t0, 0x1800
  csrs mstatus, t0
  csrrw t0, mscratch, t0
  mret

  .data
  .align 3
  .globl result
result:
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
