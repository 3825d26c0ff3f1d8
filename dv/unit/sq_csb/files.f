+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_sq_fwd.sv
rtl/lcr_sq_ring.sv
rtl/lcr_sq_move.sv
rtl/lcr_sq_commit.sv
rtl/lcr_sq.sv
rtl/lcr_csb_search.sv
rtl/lcr_csb.sv
dv/unit/sq_csb/tb_lcr_sq_csb.sv
