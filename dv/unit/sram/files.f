+incdir+rtl
rtl/lcr_sram_1p.sv
dv/unit/sram/sram_shape_bench.sv
dv/unit/sram/tb_lcr_sram_1p.sv
