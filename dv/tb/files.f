-f rtl/lcr_lsu.f
+incdir+dv/tb
+incdir+dv/model
dv/model/lcr_ref_pkg.sv
dv/tb/lsu_tb_pkg.sv
dv/tb/lsu_vec_pkg.sv
dv/tb/lsu_hs_check.sv
dv/tb/lsu_rob.sv
dv/tb/lsu_walker.sv
dv/tb/lsu_l2.sv
dv/tb/lsu_vrf.sv
dv/tb/lsu_apb.sv
dv/tb/lsu_ram_access.sv
dv/tb/lsu_cover.sv
dv/tb/lsu_order_tap.sv
formal/lcr_props_pkg.sv
formal/lcr_csb_props.sv
formal/lcr_sq_props.sv
formal/lcr_errlog_props.sv
dv/tb/lsu_props_csb.sv
dv/tb/lsu_props_sq.sv
dv/tb/lsu_props_mshr.sv
dv/tb/lsu_props_errlog.sv
dv/tb/tb_lsu.sv
dv/perf/lsu_perf_probe.sv
