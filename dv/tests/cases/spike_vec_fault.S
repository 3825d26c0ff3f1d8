#include "spike.h"

  .option norvc
  .text

// VECTOR PAGE FAULTS AND RESTART
// Random vector traffic in S-mode under Sv39 over eight data pages, two or three of which are made invalid
// before each block. Each block starts with ops that cross the page boundary at s3 into an invalid page at a
// random element, and its first random ops start within 64 bytes of that boundary. A page fault maps the page from a shadow table and returns to the same instruction, so a
// vector op restarts from vstart, and a fault-only-first load that meets the page past element 0 trims vl.
.set random_state, 0x1f83d9ab5be0cd19

#include "random_ops.h"
#include "vector_ops.h"

#define VEC_VA 0x40000000
#define SHADOW TABLE(3)

// Valid PTE of every data page, kept apart for the handler
.macro shadow_pages
  .irp page, 0, 1, 2, 3, 4, 5, 6, 7
  pte SHADOW, \page, DATA_PA + ((\page * 3 + 1) & 7) * 0x1000, PTE_RWAD
  pte TABLE(2), \page, DATA_PA + ((\page * 3 + 1) & 7) * 0x1000, PTE_RWAD
  .endr
.endm

// Makes page 3 or 4, on either side of s3, and one or two more pages invalid.
.macro unmap_pages first
  next_random
  pte TABLE(2), \first, 0, 0
  .set gone, 2 + ((random_state >> 44) & 3)
  pte TABLE(2), gone, 0, 0
  .if (random_state >> 48) & 1
  .set gone, 2 + ((random_state >> 52) & 3)
  pte TABLE(2), gone, 0, 0
  .endif
  sfence.vma
.endm

.macro block label, k
  unmap_pages 3 + (\k & 1)
  run_in MODE_S, \label
.endm

// A unit-stride, strided or fault-only-first op whose element k is the first in the invalid page on either
// side of s3: upwards into page 4, or downwards with a negative stride into page 3
.macro crossing_vop first
  random_vtype
  next_random
  .set veew, (random_state >> 20) & 3
  data_shape
  .set vform, (random_state >> 56) & 3
  .set vst, ((random_state >> 50) & 1) && vform != 2
  .set vm, ((random_state >> 51) & 3) != 0
  .if vform == 2
  pick_fields 0
  .else
  pick_fields 1
  .endif
  pick_vd
  .set vwidth, 8 << veew
  .set vstep, (1 << veew) * nf
  .set k, ((random_state >> 12) & 0xff) % vl_now
  .if \first == 4
  li t2, 0 - k * vstep
  add t3, s3, t2
  li t2, vstep
  .else
  li t2, (k - 1) * vstep
  add t3, s3, t2
  li t2, 0 - vstep
  .set vform, 1
  .endif
  maybe_vstart vl_now
  .if vform == 1
  emit strided
  .elseif vform == 2
  emit ff
  .else
  emit unit
  .endif
.endm

.macro s_block label, k
\label:
  crossing_vop 3 + (\k & 1)
  random_vblock 4, 0x40
  crossing_vop 3 + (\k & 1)
  random_vblock 10, 0x1000
  ecall
.endm

  .globl main
main:
  la t0, vec_trap
  csrw mtvec, t0
  li t0, MSTATUS_VS
  csrs mstatus, t0
  la s4, index_tables
  li s2, 0x0f1e2d3c4b5a6978
  li a5, 0x1122334455667788
  li a7, -1

  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  shadow_pages
  set_satp SATP_SV39, TABLE(0), 5
  run_in MODE_S, s_start
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  block s_block_\k, \k
  .endr
  csrw satp, zero
  sfence.vma
  pass

// Scalar ops stay inside page 4, so no scalar store crosses into an invalid page.
s_start:
  li s1, VEC_VA + 0x4800
  li s3, VEC_VA + 0x4000
  vl1re8.v v0, (s3)
  addi t3, s3, 512
  vl8re64.v v8, (t3)
  addi t3, s3, -1024
  vl8re32.v v16, (t3)
  ecall

  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  s_block s_block_\k, \k
  .endr

// TRAP HANDLER
// A page fault maps the page of mtval and returns to the faulting instruction. An ecall from S-mode returns
// to the M-mode program, and any other trap ends the run with the cause as exit code.
  .align 4
vec_trap:
  csrr t5, mcause
  li t6, 13
  beq t5, t6, 1f
  li t6, 15
  beq t5, t6, 1f
  li t6, 9
  beq t5, t6, 2f
  slli t5, t5, 1
  ori t5, t5, 1
  la t6, tohost
  sd t5, 0(t6)
3:
  j 3b
1:
  csrw mscratch, t4
  csrr t5, mtval
  srli t5, t5, 12
  andi t5, t5, 511
  slli t5, t5, 3
  li t6, SHADOW
  add t6, t6, t5
  ld t4, 0(t6)
  li t6, TABLE(2)
  add t6, t6, t5
  sd t4, 0(t6)
  sfence.vma
  csrr t4, mscratch
  mret
2:
  jr s11

  .data
  .align 6
index_table_data

  .section .testdata, "aw", @progbits
  random_data 4096, 0x5be0cd19137e2179
