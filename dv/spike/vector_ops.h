// Random vector memory traffic for the Spike programs, on top of random_ops.h.
// s3 is the vector base, s4 the index tables, and t0 to t4 are scratch.
// Data groups lie in v8 to v23, index groups in v24 to v31, and the mask in v0.

// The emitters read the symbols vd, vwidth (bits), nf, vm and vst. Register numbers and widths reach the
// mnemonics through .irp, which is the assembler's only way to turn a value into text.
.macro put insn, operands:vararg
  .if vm
  \insn \operands
  .else
  \insn \operands, v0.t
  .endif
.endm

.macro emit form
  .irp r, 0, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24
  .if vd == \r
  .irp w, 8, 16, 32, 64
  .if vwidth == \w
  .irp n, 1, 2, 3, 4, 5, 8
  .if nf == \n
  \form\()_form \r, \w, \n
  .endif
  .endr
  .endif
  .endr
  .endif
  .endr
.endm

.macro unit_form r, w, n
  .if vst && \n == 1
  put vse\w\().v, v\r, (t3)
  .elseif vst
  put vsseg\n\()e\w\().v, v\r, (t3)
  .elseif \n == 1
  put vle\w\().v, v\r, (t3)
  .else
  put vlseg\n\()e\w\().v, v\r, (t3)
  .endif
.endm

.macro ff_form r, w, n
  put vle\w\()ff.v, v\r, (t3)
.endm

.macro strided_form r, w, n
  .if vst && \n == 1
  put vsse\w\().v, v\r, (t3), t2
  .elseif vst
  put vssseg\n\()e\w\().v, v\r, (t3), t2
  .elseif \n == 1
  put vlse\w\().v, v\r, (t3), t2
  .else
  put vlsseg\n\()e\w\().v, v\r, (t3), t2
  .endif
.endm

.macro unordered_form r, w, n
  .if vst && \n == 1
  put vsuxei\w\().v, v\r, (t3), v24
  .elseif vst
  put vsuxseg\n\()ei\w\().v, v\r, (t3), v24
  .elseif \n == 1
  put vluxei\w\().v, v\r, (t3), v24
  .else
  put vluxseg\n\()ei\w\().v, v\r, (t3), v24
  .endif
.endm

.macro ordered_form r, w, n
  .if vst && \n == 1
  put vsoxei\w\().v, v\r, (t3), v24
  .elseif vst
  put vsoxseg\n\()ei\w\().v, v\r, (t3), v24
  .elseif \n == 1
  put vloxei\w\().v, v\r, (t3), v24
  .else
  put vloxseg\n\()ei\w\().v, v\r, (t3), v24
  .endif
.endm

// Whole registers: nf is the register count
.macro whole_form r, w, n
  .if vst
  vs\n\()r.v v\r, (t3)
  .else
  vl\n\()re\w\().v v\r, (t3)
  .endif
.endm

.macro mask_form r, w, n
  .if vst
  vsm.v v\r, (t3)
  .else
  vlm.v v\r, (t3)
  .endif
.endm

// VTYPE
// SEW, LMUL and vl for the next ops: tail and mask undisturbed, AVL at most VLMAX
.macro random_vtype
  next_random
  .set vsew, (random_state >> 40) & 3
  .set lmul_log2, ((random_state >> 42) & 7) - 3
  .if lmul_log2 > 3
  .set lmul_log2, 0
  .endif
  .if lmul_log2 < vsew - 3
  .set lmul_log2, vsew - 3
  .endif
  .if lmul_log2 >= 0
  .set vlmax, (32 >> vsew) << lmul_log2
  .else
  .set vlmax, (32 >> vsew) >> (0 - lmul_log2)
  .endif
  .if ((random_state >> 46) & 3) == 0
  .set vl_now, vlmax
  .else
  .set vl_now, (((random_state >> 48) & 0x7fff) % vlmax) + 1
  .endif
  li t0, vl_now
  li t1, (lmul_log2 & 7) | (vsew << 3)
  vsetvl t1, t0, t1
.endm

// A vstart above 0 before the next op, sometimes
.macro maybe_vstart limit
  .if (((random_state >> 58) & 7) == 0) && (\limit > 1)
  li t4, ((random_state >> 12) & 0xff) % (\limit)
  csrw vstart, t4
  .endif
.endm

// SHAPES
// Data EMUL of EEW veew under the current vtype, falling back to EEW = SEW when it is out of range
.macro data_shape
  .set emul, veew - vsew + lmul_log2
  .if emul > 3 || emul < -3
  .set veew, vsew
  .set emul, lmul_log2
  .endif
  .set regs, 1
  .if emul > 0
  .set regs, 1 << emul
  .endif
.endm

// Fields: mostly one, sometimes two to five, within eight registers
.macro pick_fields allow
  .set nf, 1
  .if \allow && (((random_state >> 23) & 3) == 0)
  .set nf, 2 + ((random_state >> 25) & 3)
  .endif
  .if nf * regs > 8
  .set nf, 8 / regs
  .endif
.endm

// A group of nf x regs registers in v8 to v23, aligned to regs
.macro pick_vd
  .set vd, 8 + ((((random_state >> 27) & 0xff) % ((16 - nf * regs) / regs + 1)) * regs)
.endm

// An offset from s3, a multiple of valign within +-vspan
.macro pick_offset
  .set voff, ((((random_state >> 30) & 0xffff) % (2 * vspan / valign)) * valign) - vspan
  li t2, voff
  add t3, s3, t2
.endm

// The index table of index EEW vieew into v24 to v31, unmasked
.macro index_table
  .set vd_keep, vd
  .set vst_keep, vst
  .set nf_keep, nf
  .set vd, 24
  .set vst, 0
  .set nf, 8
  .set vwidth, 8 << vieew
  emit whole
  .set vd, vd_keep
  .set vst, vst_keep
  .set nf, nf_keep
.endm

// RANDOM OPS
// Unit-stride, segment and fault-only-first forms
.macro vec_unit ff, span
  .set veew, (random_state >> 20) & 3
  data_shape
  .if \ff
  pick_fields 0
  .else
  pick_fields 1
  .endif
  pick_vd
  .set vst, ((random_state >> 50) & 1) && !\ff
  .set vm, ((random_state >> 51) & 3) != 0
  .set valign, 1 << veew
  .set vspan, \span
  pick_offset
  maybe_vstart vl_now
  .set vwidth, 8 << veew
  .if \ff
  emit ff
  .else
  emit unit
  .endif
.endm

// Strides of zero, negative and overlapping segments included
.macro vec_strided span:vararg
  .set veew, (random_state >> 20) & 3
  data_shape
  pick_fields 1
  pick_vd
  .set vst, (random_state >> 50) & 1
  .set vm, ((random_state >> 51) & 3) != 0
  .set vpick, (random_state >> 53) & 3
  .if vpick == 0
  .set vstride, 0
  .elseif vpick == 1
  .set vstride, 0 - ((1 << veew) * nf * (1 + ((random_state >> 55) & 3)))
  .elseif vpick == 2
  .set vstride, (1 << veew) * (1 + ((random_state >> 55) & 3))
  .else
  .set vstride, (1 << veew) * nf * (1 + ((random_state >> 55) & 3))
  .endif
  .set valign, 1 << veew
  .set vspan, \span
  pick_offset
  li t2, vstride
  maybe_vstart vl_now
  .set vwidth, 8 << veew
  emit strided
.endm

// Indexed, with the index table of the chosen index EEW loaded into v24 to v31 first
.macro vec_indexed ordered, span
  .set vieew, (random_state >> 20) & 3
  .set iemul, vieew - vsew + lmul_log2
  .if iemul > 3 || iemul < -3
  .set vieew, vsew
  .endif
  .set veew, vsew
  data_shape
  pick_fields 1
  pick_vd
  .set vst, (random_state >> 50) & 1
  .set vm, ((random_state >> 51) & 3) != 0
  addi t3, s4, 256 * vieew
  index_table
  .set valign, 8
  .set vspan, \span
  pick_offset
  maybe_vstart vl_now
  .set vwidth, 8 << vieew
  .if \ordered
  emit ordered
  .else
  emit unordered
  .endif
.endm

// Whole-register loads and stores of 1, 2, 4 or 8 registers
.macro vec_whole span
  .set veew, (random_state >> 20) & 3
  .set vcount, 1 << ((random_state >> 23) & 3)
  .set vd, 8 + ((((random_state >> 27) & 0xff) % (16 / vcount)) * vcount)
  .set vst, (random_state >> 50) & 1
  .if vst
  .set veew, 0
  .endif
  .set valign, 1 << veew
  .set vspan, \span
  pick_offset
  .set vwidth, 8 << veew
  .set nf, vcount
  emit whole
.endm

// Mask loads and stores, and a new mask in v0 from a mask load now and then
.macro vec_mask span
  .set vd, 8 + ((random_state >> 27) & 15)
  .if ((random_state >> 52) & 3) == 0
  .set vd, 0
  .endif
  .set vst, ((random_state >> 50) & 1) && vd != 0
  .set valign, 1
  .set vspan, \span
  pick_offset
  .set vmask_bytes, (vl_now + 7) / 8
  maybe_vstart vmask_bytes
  .set vwidth, 8
  .set nf, 1
  emit mask
.endm

// One random vector op, or a scalar load or store from random_ops.h against s1
.macro random_vop span
  next_random
  .set vclass, (random_state >> 33) & 15
  .if vclass < 4
  vec_unit 0, \span
  .elseif vclass < 6
  vec_strided \span / 2
  .elseif vclass == 6
  vec_indexed 0, \span
  .elseif vclass == 7
  vec_indexed 1, \span
  .elseif vclass == 8
  vec_whole \span
  .elseif vclass == 9
  vec_mask \span
  .elseif vclass == 10
  vec_unit 1, \span
  .else
  .set offset, ((random_state >> 20) & 0xff) - 128
  .set kind, (random_state >> 45) & 7
  .if vclass < 14
  random_load
  .else
  .set kind, kind & 3
  random_store
  .endif
  .endif
.endm

// A new vtype and count ops under it
.macro random_vblock count, span
  random_vtype
  .rept \count
  random_vop \span
  .endr
.endm

// Index tables for index EEW 8, 16, 32 and 64, 256 bytes each, of offsets that are multiples of 8
.macro index_table_data
index_tables:
  .rept 256
  next_random
  .byte ((random_state >> 40) & 31) * 8
  .endr
  .rept 128
  next_random
  .hword ((random_state >> 40) & 511) * 8
  .endr
  .rept 64
  next_random
  .word ((random_state >> 40) & 511) * 8
  .endr
  .rept 32
  next_random
  .dword ((random_state >> 40) & 511) * 8
  .endr
.endm
