[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv rtl/lcr_ecc_pkg.sv rtl/lcr_ecc_enc.sv rtl/lcr_ecc_dec.sv rtl/lcr_dc_ctrl.sv formal/lcr_own_props.sv formal/lcr_own_top.sv --top lcr_own_top
prep -top lcr_own_top
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv ../rtl/lcr_ecc_pkg.sv
rtl/lcr_ecc_enc.sv ../rtl/lcr_ecc_enc.sv
rtl/lcr_ecc_dec.sv ../rtl/lcr_ecc_dec.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_dc_ctrl.sv ../rtl/lcr_dc_ctrl.sv
formal/lcr_own_props.sv lcr_own_props.sv
formal/lcr_own_top.sv lcr_own_top.sv
