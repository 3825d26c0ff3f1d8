#include "spike.h"

  .option norvc
  .text

// RANDOM TRAFFIC
// The assembler draws every op from a linear congruential sequence: loads of every size and sign,
// stores of loaded values, and now and then a fence, all within 2 KiB on either side of s1, so the
// ops alias often and many cross lines and the page boundary at s1.
.set random_state, 0x3c6ef372fe94f82b

#include "random_ops.h"

.macro random_op
  next_random
  .set pick, (random_state >> 33) & 63
  .set offset, ((random_state >> 20) & 0xfff) - 2048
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
  li s1, DATA_PA + 0x1000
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
  pte TABLE(2), 0, DATA_PA + 0x5000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x2000, PTE_RWAD
  set_satp SATP_SV39, TABLE(0), 9
  run_in MODE_S, s_code
  csrw satp, zero
  sfence.vma
  pass

s_code:
  li s1, 0x40001000
  .rept 24
  random_block 64
  .endr
  ecall

  .section .testdata, "aw", @progbits
  random_data 4096, 0x9e3779b97f4a7c15
