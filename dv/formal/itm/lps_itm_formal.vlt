// =============================================================================
// lps_itm_formal.vlt : Verilator waivers of the ITM proof harness run
// =============================================================================
`verilator_config

// The head cache model keeps the module name of the unit it replaces.
lint_off -rule DECLFILENAME -file "*/lps_itm_fetch_cache_model.sv"
