[tasks]
order_low order
order_high order
progress
cover

[options]
order: mode bmc
order: depth 14
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
order_low: read_slang -D LCR_FORMAL_ORDER -D LCR_FORMAL_BYTE=5 --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv formal/lcr_props_pkg.sv rtl/lcr_csb_search.sv rtl/lcr_csb.sv formal/lcr_csb_props.sv formal/lcr_csb_top.sv --top lcr_csb_top
order_high: read_slang -D LCR_FORMAL_ORDER -D LCR_FORMAL_BYTE=58 --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv formal/lcr_props_pkg.sv rtl/lcr_csb_search.sv rtl/lcr_csb.sv formal/lcr_csb_props.sv formal/lcr_csb_top.sv --top lcr_csb_top
progress: read_slang -D LCR_FORMAL_PROGRESS --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv formal/lcr_props_pkg.sv rtl/lcr_csb_search.sv rtl/lcr_csb.sv formal/lcr_csb_props.sv formal/lcr_csb_top.sv --top lcr_csb_top
cover: read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv formal/lcr_props_pkg.sv rtl/lcr_csb_search.sv rtl/lcr_csb.sv formal/lcr_csb_props.sv formal/lcr_csb_top.sv --top lcr_csb_top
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
formal/lcr_props_pkg.sv lcr_props_pkg.sv
formal/lcr_csb_props.sv lcr_csb_props.sv
formal/lcr_csb_top.sv lcr_csb_top.sv
