#include "spike.h"

  .option norvc
  .text

// REMAPPING UNDER TRAFFIC
// S-mode code moves four 4 KiB pages among eight frames by PTE stores through a 1 GiB page over
// the tables. Each round changes one PTE, sometimes to a read-only or an A-clear one, fences by
// address, by ASID or all, and then runs random loads and stores over the four pages.
#define PAGES_VA 0x40000000
#define TABLE_VA (TABLE(2) - CODE_PA)
#define ASID 11

.set random_state, 0x9b05688c2b3e6c1f

.macro next_random
  .set random_state, (random_state * 6364136223846793005 + 1442695040888963407)
.endm

.macro random_access
  next_random
  .set offset, ((random_state >> 20) & 0x3ff8) | ((random_state >> 50) & 7)
  .set kind, (random_state >> 40) & 7
  li a0, PAGES_VA + offset
  .if kind == 0
  lb a1, 0(a0)
  .elseif kind == 1
  lhu a2, 0(a0)
  .elseif kind == 2
  lw a3, 0(a0)
  .elseif kind == 3
  ld a4, 0(a0)
  .elseif kind == 4
  sb a4, 0(a0)
  .elseif kind == 5
  sh a3, 0(a0)
  .elseif kind == 6
  sw a4, 0(a0)
  .else
  sd a4, 0(a0)
  .endif
.endm

.macro remap_round
  next_random
  .set page, (random_state >> 33) & 3
  .set frame, (random_state >> 36) & 7
  .set style, (random_state >> 40) & 7
  .set fence_kind, (random_state >> 44) & 3
  .if style == 0
  .set flags, PTE_V | PTE_R | PTE_A
  .elseif style == 1
  .set flags, PTE_V | PTE_R | PTE_W | PTE_D
  .else
  .set flags, PTE_RWAD
  .endif
  li a5, TABLE_VA + 8 * page
  li a6, ((DATA_PA + 0x8000 + frame * 0x1000) >> 12 << 10) | flags
  sd a6, 0(a5)
  li a5, PAGES_VA + page * 0x1000
  li a6, ASID
  .if fence_kind == 0
  sfence.vma a5, zero
  .elseif fence_kind == 1
  sfence.vma zero, a6
  .elseif fence_kind == 2
  sfence.vma a5, a6
  .else
  sfence.vma
  .endif
  .rept 12
  random_access
  .endr
.endm

  .globl main
main:
  pte TABLE(0), 0, CODE_PA, PTE_RWAD
  pte_next TABLE(0), 1, TABLE(1)
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(2), 0, DATA_PA + 0x8000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x9000, PTE_RWAD
  pte TABLE(2), 2, DATA_PA + 0xa000, PTE_RWAD
  pte TABLE(2), 3, DATA_PA + 0xb000, PTE_RWAD
  set_satp SATP_SV39, TABLE(0), ASID
  run_in MODE_S, s_code
  csrw satp, zero
  sfence.vma
  pass

s_code:
  li a4, 0x0123456789abcdef
  li a3, 0x76543210
  .rept 60
  remap_round
  .endr
  ecall

  .section .testdata, "aw", @progbits
  .skip 0x8000
  random_data 4096, 0x5be0cd19137e2179
