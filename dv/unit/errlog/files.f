+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_sync.sv
rtl/lcr_errlog.sv
dv/unit/errlog/tb_lcr_errlog.sv
