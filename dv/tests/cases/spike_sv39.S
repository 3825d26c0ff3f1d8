#include "spike.h"

  .option norvc
  .text

// SV39 MAP OF THE S-MODE RUNS
// Root entry 0 is a 1 GiB page over the data, entry 1 leads to 2 MiB and 4 KiB pages at VA
// 0x4000_0000, entry 2 maps the code and entry 3 is a 1 GiB page with no memory behind it.
#define PAGE(n) (0x40000000 + (n) * 0x1000)
#define GIGA_VA 0x00000000
#define MEGA_VA 0x40200000
#define NO_MEMORY_VA 0xc0000000
#define TABLE_VA (TABLE(2) - CODE_PA)

  .globl main
main:
  pte TABLE(0), 0, CODE_PA, PTE_RWAD
  pte_next TABLE(0), 1, TABLE(1)
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte TABLE(0), 3, NO_REGION_PA, PTE_RWAD
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(1), 1, BIG_PA, PTE_RWAD
  pte TABLE(1), 2, BIG_PA, PTE_V | PTE_R | PTE_W | PTE_D  // A clear
  pte TABLE(1), 3, BIG_PA + 0x1000, PTE_RWAD  // misaligned superpage

  pte TABLE(2), 0, DATA_PA + 0x3000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x1000, PTE_RWAD
  pte TABLE(2), 2, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_A  // read-only
  pte TABLE(2), 3, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_W | PTE_A  // D clear
  pte TABLE(2), 4, DATA_PA + 0x2000, PTE_V | PTE_R | PTE_W | PTE_D  // A clear
  pte TABLE(2), 5, DATA_PA + 0x4000, PTE_RWAD | PTE_U  // user page
  pte TABLE(2), 6, DATA_PA + 0x5000, PTE_V | PTE_X | PTE_A  // execute only
  // Entry 7 stays invalid until a PTE store.
  pte TABLE(2), 8, DATA_PA + 0x2000, PTE_V | PTE_W | PTE_A | PTE_D  // reserved W without R
  pte TABLE(2), 9, NO_REGION_PA, PTE_RWAD  // no memory behind it
  pte TABLE(2), 10, DATA_PA + 0x1000, PTE_RWAD  // remapped by a PTE store
  pte TABLE(2), 11, DATA_PA + 0x6000, PTE_RWXAD | PTE_U  // user, executable

  set_satp SATP_SV39, TABLE(0), 3
  run_in MODE_S, s_plain

  // SUM lets S-mode reach user pages, MXR makes execute-only pages readable.
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  run_in MODE_S, s_sum
  li t0, MSTATUS_SUM
  csrc mstatus, t0
  li t0, MSTATUS_MXR
  csrs mstatus, t0
  run_in MODE_S, s_mxr
  li t0, MSTATUS_MXR
  csrc mstatus, t0

  // PTE stores from S-mode through the 1 GiB page, each followed by SFENCE.VMA
  run_in MODE_S, s_pte_store

  // U-mode: a new root whose code and data are user pages, beside the same 4 KiB table
  pte TABLE(3), 0, CODE_PA, PTE_RWAD | PTE_U
  pte_next TABLE(3), 1, TABLE(1)
  pte TABLE(3), 2, CODE_PA, PTE_RWXAD | PTE_U
  set_satp SATP_SV39, TABLE(3), 4
  run_in MODE_U, u_code
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  run_in MODE_U, u_code

  // M-mode with MPRV takes the S-mode view of the data.
  set_satp SATP_SV39, TABLE(0), 3
  li t0, MSTATUS_MPRV | (MODE_S << 11)
  csrs mstatus, t0
  li a0, PAGE(0)
  ld a1, 8(a0)
  li a0, PAGE(2)
  sd a1, 8(a0)
  li a0, PAGE(5)
  ld a2, 0(a0)
  li t0, MSTATUS_MPRV | MSTATUS_MPP
  csrc mstatus, t0

  csrw satp, zero
  sfence.vma
  pass

s_plain:
  // 1 GiB, 2 MiB and 4 KiB pages
  li a0, GIGA_VA + 0x80200000 - 0x80000000 + 0x100
  ld a1, 0(a0)
  lw a2, 12(a0)
  sd a1, 64(a0)
  ld a3, 64(a0)
  li a0, MEGA_VA + 0x1000
  lh a4, 2(a0)
  sw a4, 132(a0)
  lwu a5, 132(a0)
  li a0, PAGE(0)
  ld a1, 0(a0)
  sd a1, 24(a0)
  li a0, PAGE(1)
  lbu a2, 5(a0)
  sb a2, 77(a0)

  // Read-only, D clear and A clear pages
  li a0, PAGE(2)
  ld a1, 16(a0)
  sd a1, 16(a0)
  sb a1, 17(a0)
  li a0, PAGE(3)
  lw a2, 20(a0)
  sw a2, 20(a0)
  li a0, PAGE(4)
  ld a3, 0(a0)
  sh a3, 2(a0)
  li a0, MEGA_VA + 0x200000
  ld a1, 0(a0)
  sd a1, 0(a0)
  li a0, MEGA_VA + 0x400000
  ld a1, 8(a0)

  // User page without SUM, execute-only page without MXR, invalid and reserved PTEs
  li a0, PAGE(5)
  ld a1, 0(a0)
  sd a1, 8(a0)
  li a0, PAGE(6)
  lw a2, 4(a0)
  li a0, PAGE(7)
  ld a3, 0(a0)
  sd a3, 0(a0)
  li a0, PAGE(8)
  ld a4, 0(a0)
  sd a4, 8(a0)

  // Access faults from a page with no memory behind it
  li a0, PAGE(9)
  ld a1, 0(a0)
  sw a1, 8(a0)
  li a0, NO_MEMORY_VA + 0x40
  lb a2, 0(a0)
  sb a2, 1(a0)

  // Crossing into a faulting page: the high half faults, with tval at the page boundary
  li a0, PAGE(2) - 4
  ld a1, 0(a0)
  sd a1, 0(a0)
  li a0, PAGE(7) - 2
  lw a2, 0(a0)
  li a0, PAGE(10) - 8
  ld a3, 4(a0)

  // Addresses that are not canonical
  li a0, 0x0000004000000000
  ld a1, 0(a0)
  li a0, 0xffffff0000000000
  sd a1, 0(a0)
  ecall

s_sum:
  li a0, PAGE(5)
  ld a1, 0(a0)
  sd a1, 16(a0)
  ld a2, 16(a0)
  lhu a3, 62(a0)
  li a0, PAGE(6)
  lw a2, 4(a0)
  ecall

s_mxr:
  li a0, PAGE(6)
  lw a2, 4(a0)
  ld a3, 64(a0)
  sd a3, 64(a0)
  li a0, PAGE(5)
  ld a1, 0(a0)
  ecall

s_pte_store:
  // Make entry 7 valid, then remap entry 10 by a PTE store and an SFENCE.VMA by address
  li a2, TABLE_VA + 8 * 7
  li a1, ((DATA_PA + 0x7000) >> 12 << 10) | PTE_RWAD
  sd a1, 0(a2)
  sfence.vma
  li a0, PAGE(7)
  ld a3, 0(a0)
  sd a3, 8(a0)
  ld a4, 8(a0)

  li a0, PAGE(10)
  ld a3, 32(a0)
  li a2, TABLE_VA + 8 * 10
  li a1, ((DATA_PA + 0x3000) >> 12 << 10) | PTE_RWAD
  sd a1, 0(a2)
  sfence.vma a0, zero
  ld a3, 32(a0)
  sd a3, 40(a0)

  // Clear A of the read-only page, fence by ASID, then set it again and fence all
  li a2, TABLE_VA + 8 * 2
  li a1, ((DATA_PA + 0x2000) >> 12 << 10) | PTE_V | PTE_R
  sd a1, 0(a2)
  li t2, 3
  sfence.vma zero, t2
  li a0, PAGE(2)
  ld a3, 0(a0)
  li a1, ((DATA_PA + 0x2000) >> 12 << 10) | PTE_V | PTE_R | PTE_A
  sd a1, 0(a2)
  sfence.vma a0, t2
  ld a3, 0(a0)
  ecall

u_code:
  // User pages load and store, supervisor pages fault.
  li a0, PAGE(11)
  ld a1, 0(a0)
  sd a1, 8(a0)
  lw a2, 9(a0)
  li a0, PAGE(5)
  lh a3, 2(a0)
  sb a3, 3(a0)
  li a0, PAGE(0)
  ld a4, 0(a0)
  sd a4, 0(a0)
  li a0, PAGE(11) + 0xffc
  ld a5, 0(a0)
  ecall

  .section .testdata, "aw", @progbits
  random_data 4096, 0x243f6a8885a308d3

  .section .bigdata, "aw", @progbits
  random_data 1024, 0x13198a2e03707344
