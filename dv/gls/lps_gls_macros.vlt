// =============================================================================
// lps_gls_macros.vlt : lint waivers of the wrappers on macro models
// =============================================================================
`verilator_config

// A word narrower than its macro leaves the upper read bits unused.
lint_off -rule UNUSEDSIGNAL -file "*/lps_ram_1r*.sv" -match "*macro_rdata*"
