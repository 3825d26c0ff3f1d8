#include "spike.h"

  .option norvc
  .text

// EVERY OFFSET
// Loads and stores of 2, 4 and 8 bytes at every byte offset of a line and of the last line of a
// page, so every split position is met once, each store followed by a load of its bytes and of
// the two doublewords under it. s1 points at a line, s2 at the line before a page boundary.
.macro offset_loads base
  .set position, 0
  .rept 64
  lh a1, position(\base)
  lwu a2, position(\base)
  ld a3, position(\base)
  .set position, position + 1
  .endr
.endm

.macro offset_stores base
  .set position, 0
  .rept 61
  sh s3, position(\base)
  lhu a1, position(\base)
  sw s4, position + 1(\base)
  lw a2, position + 1(\base)
  sd s5, position + 3(\base)
  ld a3, position + 3(\base)
  ld a4, (position & ~7)(\base)
  ld a5, (position & ~7) + 8(\base)
  addi s3, s3, 0x111
  addi s4, s4, 0x222
  addi s5, s5, 0x333
  .set position, position + 1
  .endr
.endm

.macro offset_block
  offset_loads s1
  offset_loads s2
  offset_stores s1
  offset_stores s2
.endm

  .globl main
main:
  li s3, 0x1357
  li s4, 0x2468ace0
  li s5, 0x0f0e0d0c0b0a0908
  li s1, DATA_PA + 0x140
  li s2, DATA_PA + 0x1fc0
  offset_block

  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(2), 0, DATA_PA + 0x6000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x3000, PTE_RWAD
  set_satp SATP_SV39, TABLE(0), 12
  run_in MODE_S, s_code
  csrw satp, zero
  sfence.vma
  pass

s_code:
  li s1, 0x40000240
  li s2, 0x40000fc0
  offset_block
  ecall

  .section .testdata, "aw", @progbits
  random_data 4096, 0x71374491b5c0fbcf
