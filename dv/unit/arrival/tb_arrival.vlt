// =============================================================================
// tb_arrival.vlt : Verilator build of the token arrival testbench
// =============================================================================

`verilator_config

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/arrival/tb_arrival.sv"
