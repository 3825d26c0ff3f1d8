`verilator_config

// At the small configuration every queue depth is a power of two, so range checks of an index against its depth
// are constant, and the six-bit wake tag of a replayed load is wider than any tag it carries.
lint_off -rule CMPCONST -file "*rtl/lcr_sq_fwd.sv" -match "*SQ_IDX_W'(e) >= head_i*"
lint_off -rule CMPCONST -file "*rtl/lcr_*.sv" -match "*_IDX_W'(LQ_DEPTH - 1)*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcr_replay.sv" -match "*'tag'*"
