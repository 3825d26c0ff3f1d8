+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_dtlb_walk.sv
rtl/lcr_dtlb.sv
dv/unit/dtlb/tb_lcr_dtlb.sv
