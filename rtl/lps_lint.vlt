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

// An ITM build uses few of the scheduler's constants, and the ITM package
// carries the constants and phases of every ITM build and of the cell format
// that the egress blocks share.
lint_off -rule UNUSEDPARAM -file "*/lps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lps_itm_pkg.sv"
