// =============================================================================
// tb_plane_errors.vlt : Verilator build of the three-bridge testbench
// =============================================================================

`verilator_config

// The bridge is built once, as for the plane, and shared by the three
// instances. The backdoor of the stored words sits inside the block.
hier_block -module "plane_scb"

// Coverage is counted on the RTL only
coverage_off -file "dv/*"
