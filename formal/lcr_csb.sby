# Committed store buffer at full size (16 entries), tracked line and byte free, bounded at 8 cycles from reset
[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -I rtl rtl/lcr_pkg.sv rtl/lcr_csb_search.sv rtl/lcr_csb.sv formal/lcr_csb_props.sv formal/lcr_csb_top.sv --top lcr_csb_top
prep -top lcr_csb_top
flatten
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_csb_search.sv ../rtl/lcr_csb_search.sv
rtl/lcr_csb.sv ../rtl/lcr_csb.sv
formal/lcr_csb_props.sv lcr_csb_props.sv
formal/lcr_csb_top.sv lcr_csb_top.sv
