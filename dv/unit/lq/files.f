+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_replay.sv
rtl/lcr_ord.sv
rtl/lcr_lq_ring.sv
rtl/lcr_lq.sv
rtl/lcr_fault.sv
dv/unit/lq/tb_lcr_lq.sv
