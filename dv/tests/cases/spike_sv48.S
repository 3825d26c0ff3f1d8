#include "spike.h"

  .option norvc
  .text

// SV48 MAP OF THE S-MODE RUNS
// Root entry 0 leads to the data and code 1 GiB pages and to 2 MiB and 4 KiB pages at VA
// 0x4000_0000. Root entries 1 to 3 are 512 GiB pages.
#define PAGE(n) (0x40000000 + (n) * 0x1000)
#define MEGA_VA 0x40200000
#define HUGE_VA 0x8000000000
#define HUGE_MISALIGNED_VA 0x10000000000
#define HUGE_READ_ONLY_VA 0x18000000000
#define TABLE_VA(n) (TABLE(n) - CODE_PA)

  .globl main
main:
  pte_next TABLE(0), 0, TABLE(1)
  pte TABLE(0), 1, 0, PTE_RWAD
  pte TABLE(0), 2, CODE_PA, PTE_RWAD
  pte TABLE(0), 3, 0, PTE_V | PTE_R | PTE_A
  pte TABLE(1), 0, CODE_PA, PTE_RWAD
  pte_next TABLE(1), 1, TABLE(2)
  pte TABLE(1), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(2), 0, TABLE(3)
  pte TABLE(2), 1, BIG_PA, PTE_RWAD
  pte TABLE(2), 2, BIG_PA, PTE_V | PTE_R | PTE_W | PTE_A  // D clear
  pte TABLE(3), 0, DATA_PA + 0x3000, PTE_RWAD
  pte TABLE(3), 1, DATA_PA + 0x1000, PTE_RWAD
  pte TABLE(3), 2, DATA_PA + 0x4000, PTE_RWAD | PTE_U
  // Entry 3 stays invalid until a PTE store.
  pte TABLE(3), 4, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_A  // read-only
  pte TABLE(3), 5, NO_REGION_PA, PTE_RWAD  // no memory behind it

  set_satp SATP_SV48, TABLE(0), 7
  run_in MODE_S, s_code
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  run_in MODE_S, s_sum
  li t0, MSTATUS_SUM
  csrc mstatus, t0
  run_in MODE_S, s_pte_store

  csrw satp, zero
  sfence.vma
  pass

s_code:
  // 4 KiB pages whose frames are apart, 2 MiB and 512 GiB pages
  li a0, PAGE(0) + 0x40
  ld a1, 0(a0)
  lw a2, 9(a0)
  sd a1, 16(a0)
  lhu a3, 17(a0)
  li a0, PAGE(1) - 6
  ld a4, 0(a0)
  sd a4, 0(a0)
  ld a5, 0(a0)
  li a0, MEGA_VA + 0x3000
  lb a1, 3(a0)
  sh a1, 6(a0)
  lh a2, 6(a0)
  li a0, HUGE_VA + DATA_PA + 0x200
  ld a1, 0(a0)
  sw a1, 20(a0)
  lwu a2, 20(a0)
  li a0, HUGE_VA + 0x1000000000 + DATA_PA + 0x208
  ld a3, 0(a0)
  li a0, DATA_PA - CODE_PA + 0x500
  ld a4, 0(a0)
  sd a4, 0x3e(a0)
  ld a5, 0x38(a0)
  lw a6, 0x40(a0)

  // Faults: read-only, D clear, invalid, user page, misaligned and read-only 512 GiB pages
  li a0, PAGE(4)
  ld a1, 0(a0)
  sd a1, 0(a0)
  li a0, MEGA_VA + 0x200000
  ld a2, 8(a0)
  sd a2, 8(a0)
  li a0, PAGE(3)
  lw a3, 0(a0)
  li a0, PAGE(2)
  ld a4, 0(a0)
  li a0, HUGE_MISALIGNED_VA + 0x100
  ld a5, 0(a0)
  li a0, HUGE_READ_ONLY_VA + DATA_PA + 0x300
  ld a6, 0(a0)
  sd a6, 0(a0)

  // No memory behind a 512 GiB or a 4 KiB page, and addresses that are not canonical in Sv48
  li a0, HUGE_VA + NO_REGION_PA
  ld a1, 0(a0)
  li a0, PAGE(5)
  lw a2, 4(a0)
  sh a2, 6(a0)
  li a0, 0x0000800000000000
  ld a2, 0(a0)
  li a0, 0xfff0000000000000
  sd a2, 0(a0)
  li a0, 0xffff800000000000
  ld a3, 0(a0)
  ecall

s_sum:
  li a0, PAGE(2)
  ld a4, 0(a0)
  sd a4, 8(a0)
  lw a5, 12(a0)
  ecall

s_pte_store:
  // Make entry 3 valid and use it after SFENCE.VMA by address
  li a2, TABLE_VA(3) + 8 * 3
  li a1, ((DATA_PA + 0x7000) >> 12 << 10) | PTE_RWAD
  li a0, PAGE(3)
  sd a1, 0(a2)
  sfence.vma a0, zero
  ld a3, 0(a0)
  sd a3, 8(a0)
  ld a4, 8(a0)

  // Take two 1 GiB pieces of one 512 GiB page, clear its A bit, fence one piece only, and both
  // pieces must fault.
  li a0, HUGE_VA + DATA_PA
  li a1, HUGE_VA + 0x1000000000 + DATA_PA
  ld a3, 0(a0)
  ld a4, 0(a1)
  li a2, TABLE_VA(0) + 8 * 1
  li a5, PTE_V | PTE_R | PTE_W | PTE_D
  sd a5, 0(a2)
  sfence.vma a0, zero
  ld a3, 8(a0)
  ld a4, 8(a1)
  sd a4, 16(a1)
  ecall

  .section .testdata, "aw", @progbits
  random_data 4096, 0xa4093822299f31d0

  .section .bigdata, "aw", @progbits
  random_data 2048, 0x082efa98ec4e6c89
