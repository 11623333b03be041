// =============================================================================
// tb_plane_errors.vlt : Verilator build of the three-bridge testbench
// =============================================================================

`verilator_config

// The large coherence and link units are built once and shared by the three
// bridges. The tag arrays stay flat, because the testbench flips bits in
// their RAM wrappers by hierarchical reference.
hier_block -module "tsy_req_tracker"
hier_block -module "tsy_req_engine"
hier_block -module "tsy_link_agent"
