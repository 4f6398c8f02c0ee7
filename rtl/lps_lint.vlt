// =============================================================================
// lps_lint.vlt : Verilator lint waivers
// =============================================================================
`verilator_config

// Assertions use rst_n in disable iff, which Verilator reports as a second,
// synchronous use of the asynchronous reset. No logic is involved.
lint_off -rule SYNCASYNCNET

// The package carries every configuration and the formal one, while a build
// uses only its own.
lint_off -rule UNUSEDPARAM -file "*/lps_pkg.sv" -match "*LPS_CFG_*"
