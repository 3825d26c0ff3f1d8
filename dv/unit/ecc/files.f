+incdir+rtl
rtl/lcr_ecc_pkg.sv
rtl/lcr_ecc_enc.sv
rtl/lcr_ecc_dec.sv
dv/unit/ecc/ecc_code_bench.sv
dv/unit/ecc/tb_lcr_ecc.sv
