// =============================================================================
// tb_ptable_bind.sv : property checker bound into the persistent table
// =============================================================================

bind tsy_ptable tb_ptable_props u_props (.*);
