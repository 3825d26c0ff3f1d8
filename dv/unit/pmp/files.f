+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_pmp_cfg.sv
rtl/lcr_pmp.sv
dv/unit/pmp/tb_lcr_pmp.sv
