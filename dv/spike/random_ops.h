.macro next_random
  .set random_state, (random_state * 6364136223846793005 + 1442695040888963407)
.endm

.macro random_load
  .if kind == 0
  lb a1, offset(s1)
  .elseif kind == 1
  lbu a2, offset(s1)
  .elseif kind == 2
  lh a3, offset(s1)
  .elseif kind == 3
  lhu a4, offset(s1)
  .elseif kind == 4
  lw a5, offset(s1)
  .elseif kind == 5
  lwu a6, offset(s1)
  .else
  ld a7, offset(s1)
  .endif
.endm

.macro random_store
  .if kind == 0
  sb a7, offset(s1)
  .elseif kind == 1
  sh a5, offset(s1)
  .elseif kind == 2
  sw s2, offset(s1)
  .else
  sd a7, offset(s1)
  .endif
.endm

.macro random_fence
  .if kind == 0
  fence rw, rw
  .elseif kind == 1
  fence w, r
  .elseif kind == 2
  fence.tso
  .else
  fence r, r
  .endif
.endm

.macro random_block count
  .rept \count
  random_op
  .endr
  xor s2, s2, a7
  addi s2, s2, 0x5a5
.endm
