// =============================================================================
// lps_gls.vlt : Verilator waivers of the gate-level build
// =============================================================================
`verilator_config
