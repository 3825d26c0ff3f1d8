rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv
rtl/lcr_ecc_enc.sv
rtl/lcr_ecc_dec.sv
rtl/lcr_sram_1p.sv
rtl/lcr_lsu.sv
