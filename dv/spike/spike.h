#ifndef SPIKE_H
#define SPIKE_H

// PHYSICAL MAP
#define CODE_PA 0x80000000
#define TABLE_PA 0x80100000
#define DATA_PA 0x80200000
#define BIG_PA 0x80400000
#define NO_REGION_PA 0x40000000

// PRIVILEGE
#define MODE_U 0
#define MODE_S 1
#define MODE_M 3

// CSR FIELDS
#define MSTATUS_VS (3 << 9)
#define MSTATUS_MPP (3 << 11)
#define MSTATUS_MPRV (1 << 17)
#define MSTATUS_SUM (1 << 18)
#define MSTATUS_MXR (1 << 19)
#define SATP_SV39 (8 << 60)
#define SATP_SV48 (9 << 60)
#define SATP_ASID_SHIFT 44

// PTE FLAGS
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_RWXAD (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE_RWAD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

// PMP
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_NAPOT 0x18
#define PMP_TOR 0x08
#define PMP_L 0x80
#define PMP_NAPOT_ADDR(base, size) (((base) | ((size) / 2 - 1)) >> 2)

#ifdef __ASSEMBLER__

// Table number n sits at TABLE_PA + n * 4 KiB.
#define TABLE(n) (TABLE_PA + (n) * 0x1000)

// Writes one PTE from M-mode: table, entry index, target PA, flags.
.macro pte table, index, pa, flags
  li t0, \table + 8 * (\index)
  li t1, ((\pa) >> 12 << 10) | (\flags)
  sd t1, 0(t0)
.endm

// Points an entry at the next-level table.
.macro pte_next table, index, next
  li t0, \table + 8 * (\index)
  li t1, ((\next) >> 12 << 10) | PTE_V
  sd t1, 0(t0)
.endm

// Sets satp to a root table and fences the old translations.
.macro set_satp mode, root, asid
  li t0, \mode | ((\asid) << SATP_ASID_SHIFT) | ((\root) >> 12)
  csrw satp, t0
  sfence.vma
.endm

// Runs the code at label in the given mode until it executes ecall, then continues here in M-mode.
.macro run_in mode, label
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (\mode) << 11
  csrs mstatus, t0
  la t0, \label
  csrw mepc, t0
  la s11, 1f
  mret
1:
.endm

// Ends the test with a pass code for the host.
.macro pass
  call pass_exit
.endm

// Fills a section with count pseudo-random doublewords.
.macro random_data count, seed
  .set random_value, \seed
  .rept \count
  .dword random_value
  .set random_value, (random_value * 6364136223846793005 + 1442695040888963407)
  .endr
.endm

#endif
#endif
