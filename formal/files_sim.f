-f dv/tb/files.f
formal/lcr_csb_props.sv
formal/lcr_csb_bind.sv
