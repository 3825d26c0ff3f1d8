#include "spike.h"

  .option norvc
  .text

// One AMO on a doubleword holding old, with the result in a1 and the doubleword read back into a2.
// s1 moves on by a doubleword each time, so the cases spread over many lines.
.macro amo_case insn, offset, old, operand
  li t0, \old
  sd t0, 0(s1)
  li t1, \operand
  addi t2, s1, \offset
  \insn a1, t1, (t2)
  ld a2, 0(s1)
  addi s1, s1, 8
.endm

// Every operand against one old value, as .w on both words and as .d
.macro amo_operands insn, old
  .irp operand, 0, 1, -1, 0x7fffffff, 0x80000000, 0x8000000000000000, 0x7fffffffffffffff, 0x00000001ffffffff
  amo_case \insn\().w, 0, \old, \operand
  amo_case \insn\().w, 4, \old, \operand
  amo_case \insn\().d, 0, \old, \operand
  .endr
.endm

.macro amo_function insn
  .irp old, 0, -1, 0x7fffffff, 0x80000000, 0x8000000000000000, 0x7fffffff80000000
  amo_operands \insn, \old
  .endr
.endm

  .globl main
main:
  // AMO functions and widths over signed and unsigned extremes
  li s1, DATA_PA
  amo_function amoswap
  amo_function amoadd
  amo_function amoxor
  amo_function amoand
  amo_function amoor
  amo_function amomin
  amo_function amomax
  amo_function amominu
  amo_function amomaxu

  // LR/SC pairs that succeed, with the word read back
  li s1, DATA_PA + 0x8000
  li t0, 0x0123456789abcdef
  sd t0, 0(s1)
  sd t0, 8(s1)
  li t1, -2
  lr.d a1, (s1)
  sc.d a2, t1, (s1)
  ld a3, 0(s1)
  lr.w a1, (s1)
  sc.w a2, t1, (s1)
  ld a3, 0(s1)
  addi t2, s1, 12
  lr.w a1, (t2)
  sc.w a2, t1, (t2)
  ld a3, 8(s1)

  // SC without a reservation, after the SCs above
  sc.d a2, t1, (s1)
  sc.w a2, t1, (t2)
  ld a3, 0(s1)

  // SC to another address than its LR, in the same line and in the next one
  addi t2, s1, 8
  lr.d a1, (s1)
  sc.d a2, t1, (t2)
  addi t2, s1, 64
  lr.d a1, (s1)
  sc.d a2, t1, (t2)
  lr.w a1, (s1)
  addi t2, s1, 4
  sc.w a2, t1, (t2)
  ld a3, 0(s1)
  ld a4, 8(s1)
  ld a5, 64(s1)

  // aq and rl forms
  li t1, 0x5555
  lr.d.aq a1, (s1)
  sc.d.rl a2, t1, (s1)
  lr.d.aqrl a1, (s1)
  sc.d.aqrl a2, t1, (s1)
  lr.w.aq a1, (s1)
  sc.w.rl a2, t1, (s1)
  amoadd.d.aq a1, t1, (s1)
  amoadd.d.rl a1, t1, (s1)
  amoadd.d.aqrl a1, t1, (s1)
  amoor.w.aq a1, t1, (s1)
  amoxor.w.rl a1, t1, (s1)
  amomaxu.w.aqrl a1, t1, (s1)
  amoswap.d.aq a1, t1, (s1)
  ld a3, 0(s1)

  // Plain stores and loads around atomics, on the same word and its neighbours
  li s1, DATA_PA + 0x9000
  li t0, 0x1111111111111111
  li t1, 0x2222222222222222
  sd t0, 0(s1)
  sd t0, 8(s1)
  amoadd.d a1, t1, (s1)
  ld a2, 0(s1)
  lw a3, 4(s1)
  lb a4, 7(s1)
  sw t1, 4(s1)
  addi t2, s1, 4
  amoxor.w a1, t1, (t2)
  lwu a2, 4(s1)
  ld a3, 0(s1)
  sh t0, 2(s1)
  amoand.w a1, t0, (s1)
  ld a2, 0(s1)
  sb t1, 8(s1)
  addi t2, s1, 8
  amoswap.d a1, t0, (t2)
  lbu a2, 8(s1)
  sd t1, 16(s1)
  addi t2, s1, 20
  amomin.w a1, t0, (t2)
  lh a2, 22(s1)
  sd t1, 64(s1)
  addi t2, s1, 56
  amomax.d a1, t0, (t2)
  ld a2, 60(s1)

  // Loads and a store to another line between an LR and its SC, and a store before the LR
  sd t1, 128(s1)
  addi t2, s1, 128
  lr.d a1, (t2)
  ld a2, 136(s1)
  ld a3, 0(s1)
  sd t0, 256(s1)
  sc.d a4, t0, (t2)
  ld a5, 128(s1)
  amoadd.w zero, t0, (t2)
  addi t2, s1, 132
  lr.w zero, (t2)
  sc.w zero, t1, (t2)
  ld a5, 128(s1)

  // Compare-and-swap steps as an LR/SC loop would run them
  li s2, 8
  addi t2, s1, 192
1:
  lr.d a1, (t2)
  addi a2, a1, 3
  sc.d a3, a2, (t2)
  bnez a3, 1b
  addi s2, s2, -1
  bnez s2, 1b
  ld a4, 192(s1)

  pass
