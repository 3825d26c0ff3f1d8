[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=100000 -D FORMAL -D LCR_SYNTHESIS -D LCR_SMALL -I rtl rtl/lcr_pkg.sv rtl/lcr_sq_fwd.sv rtl/lcr_sq_ring.sv rtl/lcr_sq_move.sv rtl/lcr_sq_commit.sv rtl/lcr_sq.sv formal/lcr_sq_props.sv formal/lcr_sq_top.sv --top lcr_sq_top
prep -top lcr_sq_top
flatten
async2sync
opt -full
opt_clean -purge

[files]
rtl/lcr_pkg.sv ../rtl/lcr_pkg.sv
rtl/lcr_assert.svh ../rtl/lcr_assert.svh
rtl/lcr_sq_fwd.sv ../rtl/lcr_sq_fwd.sv
rtl/lcr_sq_ring.sv ../rtl/lcr_sq_ring.sv
rtl/lcr_sq_move.sv ../rtl/lcr_sq_move.sv
rtl/lcr_sq_commit.sv ../rtl/lcr_sq_commit.sv
rtl/lcr_sq.sv ../rtl/lcr_sq.sv
formal/lcr_sq_props.sv lcr_sq_props.sv
formal/lcr_sq_top.sv lcr_sq_top.sv
