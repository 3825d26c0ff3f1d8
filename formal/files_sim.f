-f dv/tb/files.f
formal/lcr_csb_props.sv
formal/lcr_csb_bind.sv
formal/lcr_sq_props.sv
formal/lcr_sq_bind.sv
formal/lcr_errlog_props.sv
formal/lcr_errlog_bind.sv
