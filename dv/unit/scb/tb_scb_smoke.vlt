// =============================================================================
// tb_scb_smoke.vlt : Verilator build of the bridge smoke testbench
// =============================================================================

`verilator_config

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/scb/tb_scb_smoke.sv"
coverage_off -file "dv/unit/scb/scb_link_peer.sv"
coverage_off -file "dv/unit/scb/scb_evict.svh"
coverage_off -file "dv/unit/scb/scb_pins.svh"

// The register header lookup is built as a function of its own and reads
// its package's table, which the simulator accepts under this warning
lint_off -rule IMPURE
