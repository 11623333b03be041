// =============================================================================
// tb_plane_top_full.sv : plane testbench with full-size tag arrays
// =============================================================================

module tb_plane_top_full;

  tb_plane_top #(
    .TC_LINES_INST (tsy_pkg::TC_LINES),
    .HF_LINES_INST (tsy_pkg::HF_LINES)
  ) u_plane ();

endmodule
