+define+LCR_ASAP7
rtl/asap7/lcr_fakeram_model.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram_64x20.sv
rtl/asap7/fakeram7_256x32.sv
rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv
rtl/lcr_ecc_enc.sv
rtl/lcr_ecc_dec.sv
rtl/lcr_sram_1p.sv
rtl/lcr_lsu.sv
