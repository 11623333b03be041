// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Package constants are shared by units that are not all built in every file list
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/tsy_pkg.sv"
