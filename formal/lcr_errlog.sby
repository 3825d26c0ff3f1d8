# Error log at full size, bounded at 24 cycles from reset
[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D LCR_SYNTHESIS -I rtl rtl/lcr_pkg.sv rtl/lcr_sync.sv rtl/lcr_errlog.sv formal/lcr_errlog_props.sv formal/lcr_errlog_top.sv --top lcr_errlog_top
prep -top lcr_errlog_top
flatten
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_sync.sv ../rtl/lcr_sync.sv
rtl/lcr_errlog.sv ../rtl/lcr_errlog.sv
formal/lcr_errlog_props.sv lcr_errlog_props.sv
formal/lcr_errlog_top.sv lcr_errlog_top.sv
