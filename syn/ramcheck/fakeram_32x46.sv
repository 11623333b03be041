// =============================================================================
// fakeram_32x46.sv : simulation model of the 32 x 46 SRAM macro
// =============================================================================

// Pins follow the macro's Liberty file. Read data changes only on a read and
// holds otherwise, which the Liberty file does not state.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  logic [45:0] memory_q[32];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

endmodule
