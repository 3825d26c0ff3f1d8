#include "spike.h"

  .option norvc
  .text

// RANDOM VECTOR TRAFFIC
// Vector loads and stores of every class over random SEW, LMUL and vl, mixed with scalar loads and
// stores on the same bytes, first in M-mode and then in S-mode under Sv39 with the data pages in
// shuffled frames.
.set random_state, 0x510e527fade682d1

#include "random_ops.h"
#include "vector_ops.h"

#define VEC_VA 0x40000000

// Frame of each data page under Sv39
.macro data_pages
  .irp page, 0, 1, 2, 3, 4, 5, 6, 7
  pte TABLE(2), \page, DATA_PA + ((\page * 5 + 3) & 7) * 0x1000, PTE_RWAD
  .endr
.endm

// Starting registers: a mask in v0 and data in the groups
.macro fill_vregs
  vl1re8.v v0, (s3)
  addi t3, s3, 512
  vl8re64.v v8, (t3)
  addi t3, s3, -1024
  vl8re32.v v16, (t3)
.endm

  .globl main
main:
  li t0, MSTATUS_VS
  csrs mstatus, t0
  li s1, DATA_PA + 0x4000
  li s3, DATA_PA + 0x4000
  la s4, index_tables
  li s2, 0x0f1e2d3c4b5a6978
  li a5, 0x1122334455667788
  li a7, -1
  fill_vregs
  .rept 24
  random_vblock 10, 0x1000
  .endr

  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  data_pages
  set_satp SATP_SV39, TABLE(0), 3
  run_in MODE_S, s_code
  csrw satp, zero
  sfence.vma
  pass

s_code:
  li s1, VEC_VA + 0x4000
  li s3, VEC_VA + 0x4000
  fill_vregs
  .rept 24
  random_vblock 10, 0x1000
  .endr
  ecall

  .data
  .align 6
index_table_data

  .section .testdata, "aw", @progbits
  random_data 4096, 0x9b05688c2b3e6c1f
