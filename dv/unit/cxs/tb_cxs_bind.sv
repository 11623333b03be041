// =============================================================================
// tb_cxs_bind.sv : CXS rule checker bound into every CXS port
// =============================================================================

bind tsy_cxs_port tb_cxs_props u_props (.*);
