// ============================================================================
// lint.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// Package constants are shared by every unit; not every unit uses every one
lint_off -rule UNUSEDPARAM -file "*/chb_pkg.sv"
