[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv rtl/lcr_sq_fwd.sv formal/lcr_fwd_props.sv formal/lcr_fwd_top.sv --top lcr_fwd_top
prep -top lcr_fwd_top
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_sq_fwd.sv ../rtl/lcr_sq_fwd.sv
formal/lcr_fwd_props.sv lcr_fwd_props.sv
formal/lcr_fwd_top.sv lcr_fwd_top.sv
