// =============================================================================
// tb_scb_pins.sv : bridge testbench at small tag arrays
// =============================================================================

module tb_scb_pins;

  localparam int unsigned LINES = 4096;

  tb_scb_smoke #(
    .TC_LINES_TB(LINES),
    .HF_LINES_TB(LINES)
  ) u_tb ();

endmodule
