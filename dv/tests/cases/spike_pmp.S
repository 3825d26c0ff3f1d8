#include "spike.h"

  .option norvc
  .text

// PMP REGIONS
// Entry 0 is read-only, entry 1 gives nothing, entries 2 and 3 make a TOR region that can only
// execute, entry 4 is a read-only NA4 word and entry 5 a 64-byte read-write region inside the
// no-access page. Entry 15 gives the rest to S and U.
#define READ_ONLY_PA (DATA_PA + 0x4000)
#define NO_ACCESS_PA (DATA_PA + 0x5000)
#define TOR_LOW_PA (DATA_PA + 0x6000)
#define TOR_HIGH_PA (DATA_PA + 0x6800)
#define WORD_PA (DATA_PA + 0x7000)
#define SMALL_PA (NO_ACCESS_PA + 0x800)
#define LOCKED_PA (DATA_PA + 0x9000)

// Loads and stores at each region, in the mode that the run gives
.macro pmp_accesses
  li a0, DATA_PA + 0x100
  ld a1, 0(a0)
  sd a1, 8(a0)
  li a0, READ_ONLY_PA
  ld a1, 16(a0)
  lbu a2, 31(a0)
  sd a1, 16(a0)
  sb a2, 31(a0)
  li a0, READ_ONLY_PA - 4
  ld a3, 0(a0)
  sd a3, 0(a0)
  li a0, NO_ACCESS_PA
  lw a1, 4(a0)
  sw a1, 8(a0)
  li a0, NO_ACCESS_PA - 2
  lw a2, 0(a0)
  li a0, TOR_LOW_PA
  ld a1, 0(a0)
  sh a1, 0x7fe(a0)
  li a0, TOR_HIGH_PA
  ld a2, 0(a0)
  sd a2, 0(a0)
  li a0, TOR_LOW_PA - 8
  ld a3, 0(a0)
  lhu a4, 7(a0)
  li a0, WORD_PA
  lw a1, 0(a0)
  lh a2, 2(a0)
  sw a1, 0(a0)
  ld a3, 0(a0)
  lw a4, 4(a0)
  li a0, SMALL_PA
  ld a1, 0(a0)
  sd a1, 56(a0)
  ld a2, 56(a0)
  lw a3, 60(a0)
  ld a4, 64(a0)
  lw a5, -4(a0)
.endm

  .globl main
main:
  li t0, PMP_NAPOT_ADDR(READ_ONLY_PA, 0x1000)
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT_ADDR(NO_ACCESS_PA, 0x1000)
  csrw pmpaddr1, t0
  li t0, TOR_LOW_PA >> 2
  csrw pmpaddr2, t0
  li t0, TOR_HIGH_PA >> 2
  csrw pmpaddr3, t0
  li t0, WORD_PA >> 2
  csrw pmpaddr4, t0
  li t0, PMP_NAPOT_ADDR(SMALL_PA, 64)
  csrw pmpaddr5, t0
  li t0, (PMP_NAPOT | PMP_R) | (PMP_NAPOT << 8) | (PMP_TOR | PMP_X) << 24 | (0x10 | PMP_R) << 32
  csrw pmpcfg0, t0

  // M-mode is not held by unlocked entries.
  pmp_accesses

  // Entry 5 lies above entry 1, so the no-access page wins over it.
  run_in MODE_S, s_code
  run_in MODE_U, u_code

  // With entry 5 moved below entry 1, the small region is readable and writable.
  li t0, PMP_NAPOT_ADDR(SMALL_PA, 64)
  csrw pmpaddr1, t0
  li t0, PMP_NAPOT_ADDR(NO_ACCESS_PA, 0x1000)
  csrw pmpaddr5, t0
  li t0, (PMP_NAPOT | PMP_R) | (PMP_NAPOT | PMP_R | PMP_W) << 8 | (PMP_TOR | PMP_X) << 24 | (0x10 | PMP_R) << 32 | PMP_NAPOT << 40
  csrw pmpcfg0, t0
  run_in MODE_S, s_code
  run_in MODE_U, u_code

  // M-mode with MPRV takes the S-mode checks.
  li t0, MSTATUS_MPRV | (MODE_S << 11)
  csrs mstatus, t0
  li a0, NO_ACCESS_PA
  ld a1, 0(a0)
  li t0, MSTATUS_MPRV | MSTATUS_MPP
  csrc mstatus, t0

  // A locked entry holds M-mode too.
  li t0, PMP_NAPOT_ADDR(LOCKED_PA, 0x1000)
  csrw pmpaddr6, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_L) << 48
  csrs pmpcfg0, t0
  li a0, LOCKED_PA
  ld a1, 0(a0)
  sd a1, 8(a0)
  lw a2, 12(a0)
  // The store writes back what it read, because Spike writes its first page before the fault.
  li a0, LOCKED_PA - 4
  ld a1, 0(a0)
  sd a1, 0(a0)
  pass

s_code:
  pmp_accesses
  ecall

u_code:
  pmp_accesses
  ecall

  .section .testdata, "aw", @progbits
  random_data 8192, 0xbe5466cf34e90c6c
