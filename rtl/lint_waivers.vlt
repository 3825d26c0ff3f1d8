`verilator_config

// The assertion macros name rst_ni in their disable clause, which Verilator counts as a synchronous use of an
// asynchronous reset. The disable clause is simulation-only and never reaches logic.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The package holds the widths and codes of every interface, including those of ports that are tied idle until
// their unit is built, so some of its parameters have no user yet.
lint_off -rule UNUSEDPARAM -file "*rtl/lcr_pkg.sv"

// An output that a unit does not need from another is left open by an empty named connection.
lint_off -rule PINCONNECTEMPTY
