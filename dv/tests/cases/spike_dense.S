#include "spike.h"

  .option norvc
  .text

// DENSE RANDOM TRAFFIC
// As in spike_random, but within 128 bytes on either side of s1, so nearly every op overlaps an
// older one in flight and a quarter of them cross the page boundary at s1.
.set random_state, 0x510e527fade682d1

#include "random_ops.h"

.macro random_op
  next_random
  .set pick, (random_state >> 33) & 63
  .set offset, ((random_state >> 20) & 0xff) - 128
  .set kind, (random_state >> 45) & 7
  .if pick < 34
  random_load
  .elseif pick < 62
  .set kind, kind & 3
  random_store
  .else
  .set kind, kind & 3
  random_fence
  .endif
.endm


  .globl main
main:
  // M-mode without translation over two adjacent pages
  li s1, DATA_PA + 0x3000
  li s2, 0x0f1e2d3c4b5a6978
  li a5, 0x1122334455667788
  li a7, -1
  .rept 8
  random_block 64
  .endr

  // S-mode over two pages whose frames lie apart
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(2), 0, DATA_PA + 0x5000, PTE_RWAD | PTE_U
  pte TABLE(2), 1, DATA_PA + 0x2000, PTE_RWAD | PTE_U
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  set_satp SATP_SV39, TABLE(0), 9
  run_in MODE_S, s_code
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD | PTE_U
  set_satp SATP_SV39, TABLE(0), 10
  run_in MODE_U, s_code
  csrw satp, zero
  sfence.vma
  pass

s_code:
  li s1, 0x40001000
  .rept 16
  random_block 64
  .endr
  ecall

  .section .testdata, "aw", @progbits
  random_data 4096, 0x1f83d9abfb41bd6b
