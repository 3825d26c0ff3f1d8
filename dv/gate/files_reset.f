+incdir+rtl
rtl/lcr_pkg.sv
rtl/asap7/lcr_fakeram_model.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram_64x20.sv
rtl/asap7/fakeram7_256x32.sv
dv/gate/tb_lsu_reset_x.sv
