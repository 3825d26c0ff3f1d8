+incdir+rtl
rtl/lcr_pkg.sv
rtl/lcr_vseq_pkg.sv
rtl/lcr_vseq_gst.sv
dv/unit/vseq_gst/tb_lcr_vseq_gst.sv
