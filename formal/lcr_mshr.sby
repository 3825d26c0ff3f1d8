[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv rtl/lcr_ecc_pkg.sv formal/lcr_props_pkg.sv rtl/lcr_dc_fill.sv rtl/lcr_dc_hold.sv rtl/lcr_dc_mshr.sv formal/lcr_mshr_props.sv formal/lcr_mshr_top.sv --top lcr_mshr_top
prep -top lcr_mshr_top
# The post-grant hold reaches these properties only through probe_held_o, which is left free.
cutpoint -noscopeinfo w:u_mshr.probe_held_o
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv ../rtl/lcr_ecc_pkg.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_dc_fill.sv ../rtl/lcr_dc_fill.sv
rtl/lcr_dc_hold.sv ../rtl/lcr_dc_hold.sv
rtl/lcr_dc_mshr.sv ../rtl/lcr_dc_mshr.sv
formal/lcr_props_pkg.sv lcr_props_pkg.sv
formal/lcr_mshr_props.sv lcr_mshr_props.sv
formal/lcr_mshr_top.sv lcr_mshr_top.sv
