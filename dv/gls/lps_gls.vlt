// =============================================================================
// lps_gls.vlt : Verilator settings of the gate-level build
// =============================================================================
`verilator_config

// Each RAM of the netlist is verilated on its own, because one pass over the
// whole netlist of about 410,000 cells did not finish within 16 minutes.
hier_block -module "lps_ram_*"
