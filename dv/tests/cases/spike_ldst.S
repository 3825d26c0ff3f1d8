#include "spike.h"

  .option norvc
  .text

// Loads and stores of every size at a0, aligned, misaligned within a line, across a line and, at
// a0 + 4094, across a page. a1 to a7 take the loaded values.
.macro access_block
  // Aligned loads of every size and sign
  lb a1, 0(a0)
  lbu a2, 1(a0)
  lh a3, 2(a0)
  lhu a4, 4(a0)
  lw a5, 8(a0)
  lwu a6, 12(a0)
  ld a7, 16(a0)
  lb a1, 7(a0)
  lh a2, 6(a0)
  lw a3, 20(a0)

  // Misaligned within a line
  lh a1, 25(a0)
  lhu a2, 27(a0)
  lw a3, 29(a0)
  lwu a4, 35(a0)
  ld a5, 41(a0)
  ld a6, 50(a0)

  // Across a line
  lh a1, 63(a0)
  lhu a2, 127(a0)
  lw a3, 62(a0)
  lwu a4, 125(a0)
  ld a5, 57(a0)
  ld a6, 121(a0)

  // Across a page, through s5 at the next page
  li t2, 4096
  add s5, a0, t2
  lh a1, -1(s5)
  lw a2, -3(s5)
  ld a3, -7(s5)
  lwu a4, -2(s5)

  // Stores of every size, then loads that overlap them whole, in part and around them
  li s1, 0x8899aabbccddeeff
  li s2, 0x0011223344556677
  sb s1, 128(a0)
  sh s2, 130(a0)
  sw s1, 132(a0)
  sd s2, 136(a0)
  lb a1, 128(a0)
  lbu a2, 128(a0)
  lh a3, 130(a0)
  lhu a4, 129(a0)
  lw a5, 132(a0)
  ld a6, 128(a0)
  ld a7, 136(a0)
  lw a1, 140(a0)
  lh a2, 139(a0)

  // Misaligned stores within a line, across a line and across a page
  sh s1, 145(a0)
  sw s2, 151(a0)
  sd s1, 161(a0)
  sd s2, 188(a0)
  sw s1, 254(a0)
  sh s2, 319(a0)
  sd s1, -4(s5)
  sw s2, -1(s5)
  ld a1, 144(a0)
  ld a2, 152(a0)
  ld a3, 160(a0)
  lw a4, 190(a0)
  ld a5, 184(a0)
  lh a6, 256(a0)
  lbu a7, 320(a0)
  ld a1, -8(s5)
  ld a2, 0(s5)
  lw a3, -2(s5)

  // A store through a loaded value
  add s3, a1, a2
  sd s3, 200(a0)
  ld a4, 200(a0)
  lw a5, 204(a0)
.endm

// A store, a fence of one kind and loads of the stored bytes and of another line, at s6 + offset.
.macro fence_block offset, kind
  li s4, 0x5a5a5a5a00000000 + \offset
  sd s4, \offset(s6)
  \kind
  ld a1, \offset(s6)
  lw a2, \offset + 4(s6)
  ld a3, \offset + 512(s6)
  sw s4, \offset + 512(s6)
  \kind
  lbu a4, \offset + 515(s6)
.endm

.macro fences
  li t2, 1024
  add s6, a0, t2
  fence_block 0, "fence rw, rw"
  fence_block 64, "fence w, w"
  fence_block 128, "fence r, r"
  fence_block 192, "fence w, r"
  fence_block 256, "fence r, w"
  fence_block 320, "fence rw, w"
  fence_block 384, "fence r, rw"
  fence_block 448, "fence.tso"
  fence_block 520, "fence.i"
  fence_block 584, "fence iorw, iorw"
  fence_block 648, "fence w, rw"
.endm

  .globl main
main:
  // M-mode without translation, on two adjacent pages
  li a0, DATA_PA
  access_block
  li a0, DATA_PA + 0x800
  access_block
  fences

  // S-mode through 4 KiB pages whose frames are apart, and through a 2 MiB page
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD
  pte_next TABLE(0), 1, TABLE(1)
  pte_next TABLE(1), 0, TABLE(2)
  pte TABLE(1), 1, BIG_PA, PTE_RWAD
  pte TABLE(2), 0, DATA_PA + 0x3000, PTE_RWAD
  pte TABLE(2), 1, DATA_PA + 0x1000, PTE_RWAD
  pte TABLE(2), 2, DATA_PA + 0x2000, PTE_RWAD
  set_satp SATP_SV39, TABLE(0), 1
  run_in MODE_S, s_code

  // U-mode on the same pages made user pages
  pte TABLE(0), 2, CODE_PA, PTE_RWXAD | PTE_U
  pte TABLE(1), 1, BIG_PA, PTE_RWAD | PTE_U
  pte TABLE(2), 0, DATA_PA + 0x3000, PTE_RWAD | PTE_U
  pte TABLE(2), 1, DATA_PA + 0x1000, PTE_RWAD | PTE_U
  pte TABLE(2), 2, DATA_PA + 0x2000, PTE_RWAD | PTE_U
  set_satp SATP_SV39, TABLE(0), 2
  run_in MODE_U, u_code

  csrw satp, zero
  sfence.vma
  li a0, DATA_PA + 0x1000
  ld a1, 0(a0)
  ld a2, 8(a0)
  pass

s_code:
  li a0, 0x40000000
  access_block
  fences
  li a0, 0x40200000 + 0x1f000
  access_block
  ecall

u_code:
  li a0, 0x40000800
  access_block
  li a0, 0x40200000 + 0x40
  fences
  ecall

  .section .testdata, "aw", @progbits
  random_data 2048, 0x0123456789abcdef

  .section .bigdata, "aw", @progbits
  .skip 0x1f000
  random_data 1024, 0x1badcafe5eed1234
