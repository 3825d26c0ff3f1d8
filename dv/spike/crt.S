#include "spike.h"

  .option norvc
  .section .text.start, "ax"
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  csrw satp, zero

  // Entry 15 lets S and U reach every address, so lower entries can restrict.
  csrw pmpcfg0, zero
  li t0, -1
  csrw pmpaddr15, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrw pmpcfg2, t0

  j main

  // TRAP HANDLER
  // t5, t6 and s11 belong to the handler. An ecall from S or U ends a run_in block, a data access
  // fault skips the instruction, which is always four bytes long here, and any other trap ends the
  // run with the cause as exit code.
  .align 4
trap_entry:
  csrr t5, mcause
  csrr t6, mtval
  li t6, 8
  beq t5, t6, 2f
  li t6, 9
  beq t5, t6, 2f
  li t6, 4
  bltu t5, t6, 3f
  li t6, 8
  bltu t5, t6, 1f
  li t6, 13
  beq t5, t6, 1f
  li t6, 15
  beq t5, t6, 1f
3:
  slli t5, t5, 1
  ori t5, t5, 1
  la t6, tohost
  sd t5, 0(t6)
4:
  j 4b
1:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
2:
  jr s11

  .globl pass_exit
pass_exit:
  fence rw, rw
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
5:
  j 5b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
