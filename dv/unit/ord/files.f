+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_ord.sv
dv/unit/ord/tb_lcr_ord.sv
