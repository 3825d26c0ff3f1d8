#include "spike.h"

  .option norvc
  .text

// SV39 MAP
// Root entry 1 leads through a second table to 4 KiB pages at VA 0x4000_0000 and entry 2 maps the code.
#define PAGE(n) (0x40000000 + (n) * 0x1000)

// Every kind of atomic at address a0 with the operand in t1. The first SC follows an LR of its address and
// the second has no reservation.
.macro atomic_block
  lr.w a1, (a0)
  lr.d a2, (a0)
  sc.d a3, t1, (a0)
  sc.w a3, t1, (a0)
  amoadd.w a4, t1, (a0)
  amoswap.d a5, t1, (a0)
  amomaxu.d.aqrl a6, t1, (a0)
  amoand.w.aq a7, t1, (a0)
  ld a1, 0(a0)
.endm

// Misaligned atomics at every offset that breaks their size, on a page where the aligned ones complete
.macro misaligned_block
  .irp offset, 1, 2, 3, 5, 6, 7
  addi t2, a0, \offset
  lr.d a1, (t2)
  sc.d a2, t1, (t2)
  amoadd.d a3, t1, (t2)
  .endr
  .irp offset, 1, 2, 3, 62
  addi t2, a0, \offset
  lr.w a1, (t2)
  sc.w a2, t1, (t2)
  amoor.w a3, t1, (t2)
  .endr
  ld a1, 0(a0)
.endm

  .globl main
main:
  li s1, DATA_PA + 0x3000
  li t0, 0x0f0f0f0f0f0f0f0f
  sd t0, 0(s1)
  li t1, 0x0123456789abcdef

  // M-mode, without translation
  li a0, DATA_PA + 0x3000
  misaligned_block

  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte TABLE(2), 0, DATA_PA + 0x3000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_A  // read-only
  // Entry 2 stays invalid.
  pte TABLE(2), 3, NO_REGION_PA, PTE_RWAD  // no memory behind it
  pte TABLE(2), 4, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_W | PTE_A  // D clear
  pte TABLE(2), 5, DATA_PA + 0x4000, PTE_RWAD | PTE_U  // user page
  pte TABLE(2), 6, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_W | PTE_D  // A clear
  set_satp SATP_SV39, TABLE(0), 5
  run_in MODE_S, s_atomics
  pass

s_atomics:
  li t1, 0x0123456789abcdef
  li a0, PAGE(0)
  atomic_block
  li a0, PAGE(0) + 0x40
  misaligned_block
  li a0, PAGE(1)
  atomic_block
  li a0, PAGE(2)
  atomic_block
  li a0, PAGE(3)
  atomic_block
  li a0, PAGE(4)
  atomic_block
  li a0, PAGE(5) + 0x80
  atomic_block
  li a0, PAGE(6) + 0x100
  atomic_block
  li a0, PAGE(0) + 0x80
  atomic_block
  ecall
