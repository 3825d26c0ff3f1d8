#include "spike.h"

  .option norvc
  .text

// DENSE RANDOM TRAFFIC WITH FAULTS
// As in spike_dense, but the page above s1 is read-only in S-mode and a supervisor page in U-mode,
// so stores there and every U-mode access there trap, also as the high half of a crossing load.
.set random_state, 0x6a09e667bb67ae85

#include "random_ops.h"

.macro random_op
  next_random
  .set pick, (random_state >> 33) & 63
  .set offset, ((random_state >> 20) & 0xff) - 128
  .set kind, (random_state >> 45) & 7
  .if pick < 34
  random_load
  .elseif pick < 62
  // A store that crosses into the faulting page becomes a load, because Spike would write its first
  // page before the fault and the LSU writes nothing.
  .set kind, kind & 3
  .set crossing, 0
  .if offset < 0
  .if offset + (1 << kind) > 0
  .set crossing, 1
  .endif
  .endif
  .if crossing
  random_load
  .else
  random_store
  .endif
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
  .rept 2
  random_block 64
  .endr

  // S-mode over two pages whose frames lie apart
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(2), 0, DATA_PA + 0x5000, PTE_RWAD | PTE_U
  pte TABLE(2), 1, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_A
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
  random_data 4096, 0x3c6ef372a54ff53a
