// =============================================================================
// tb_ctrl_linkup.vlt : Verilator build of the link bring-up testbench
// =============================================================================

`verilator_config

// Tasks marked no_inline_task are built as functions of their own instead
// of being expanded at every call. They use the testbench's variables, which
// the simulator accepts under this warning.
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/ctrl/tb_ctrl_linkup.sv"
coverage_off -file "dv/unit/ctrl/tb_ctrl_pkg.sv"
