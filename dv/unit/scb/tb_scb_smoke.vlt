// =============================================================================
// tb_scb_smoke.vlt : Verilator build of the bridge smoke testbench
// =============================================================================

`verilator_config

// Coverage is counted on the RTL only
coverage_off -file "dv/unit/scb/tb_scb_smoke.sv"
coverage_off -file "dv/unit/scb/scb_link_peer.sv"
coverage_off -file "dv/unit/scb/scb_evict.svh"
coverage_off -file "dv/unit/scb/scb_pins.svh"

// Tasks, fail, expect_eq and the functions that no always block calls are
// marked no_inline_task. The other functions that always blocks call pass
// data between the blocks of one clock edge and stay inline, because out of
// line their reads and writes are hidden from Verilator's ordering of those
// blocks, and the evict test then ran six cycles apart from the four-state
// simulator. The marked routines and the register header lookup read the
// testbench's variables or their package's table, which the simulator
// accepts under this warning
lint_off -rule IMPURE
