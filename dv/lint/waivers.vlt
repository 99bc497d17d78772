`verilator_config

// The package holds the types and constants of every unit and build, and a
// single top uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/lve_pkg.sv"

// Assertions sample the asynchronous reset in their disable iff clause. No
// logic uses it as a synchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*syn/lve_top_layout.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*dv/lint/lve_top_smoke.sv" -match "*'rst_ni'*"
