// =============================================================================
// tb_plane_errors.vlt : Verilator build of the three-bridge testbench
// =============================================================================

`verilator_config

// The bridge is built once, as for the plane, and shared by the three
// instances. The backdoor of the stored words sits inside the block.
hier_block -module "plane_scb"

// Coverage is counted on the RTL only
coverage_off -file "dv/*"

// Test tasks marked no_inline_task are built as functions of their own:
// expanded in place they made one C++ function of 246 MB. They reach the
// testbench's signals, which the simulator accepts under this warning.
lint_off -rule IMPURE
