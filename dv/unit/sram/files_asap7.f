+incdir+rtl
+define+LCR_ASAP7
rtl/asap7/lcr_fakeram_model.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram_64x20.sv
rtl/asap7/fakeram7_256x32.sv
rtl/lcr_sram_1p.sv
dv/unit/sram/sram_shape_bench.sv
dv/unit/sram/tb_lcr_sram_1p.sv
