// =============================================================================
// lps_formal.vlt : Verilator waivers of the formal harness run
// =============================================================================
`verilator_config

// The harness reads only the matching part of the package.
lint_off -rule UNUSEDPARAM -file "*/lps_pkg.sv"
