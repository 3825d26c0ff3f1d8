+define+LCR_GATES
+incdir+rtl
+incdir+dv/tb
+incdir+dv/model
rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv
rtl/lcr_vseq_pkg.sv
rtl/asap7/lcr_fakeram_model.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram_64x20.sv
rtl/asap7/fakeram7_256x32.sv
dv/model/lcr_ref_pkg.sv
dv/tb/lsu_tb_pkg.sv
dv/tb/lsu_vec_pkg.sv
dv/tb/lsu_hs_check.sv
dv/tb/lsu_vec_legal.sv
dv/tb/lsu_rob.sv
dv/tb/lsu_walker.sv
dv/tb/lsu_l2.sv
dv/tb/lsu_vrf.sv
dv/tb/lsu_apb.sv
dv/tb/lsu_ram_access.sv
dv/tb/lsu_cover.sv
dv/tb/lsu_order_tap.sv
dv/tb/tb_lsu.sv
