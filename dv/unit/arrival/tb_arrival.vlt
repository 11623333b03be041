// =============================================================================
// tb_arrival.vlt : Verilator build of the token arrival testbench
// =============================================================================

`verilator_config

// Tasks and functions marked no_inline_task use the testbench's variables,
// which the simulator accepts under this warning
lint_off -rule IMPURE

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/arrival/tb_arrival.sv"
