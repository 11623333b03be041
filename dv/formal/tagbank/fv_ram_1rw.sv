// =============================================================================
// fv_ram_1rw.sv : RAM wrapper model with read upsets for proofs
// =============================================================================

// Takes the place of the RAM wrapper in the tag bank proof. Storage and timing
// are those of the wrapper. Each read may flip one bit of the word, or two
// with FV_DOUBLE_UPSET, so that correction, replay and fencing are reached.
// The proof harness drives upset_free of each instance by a hierarchical
// assignment from its own free inputs.
module tsy_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // Words are held in flops, so that no memory is inferred for the proof
  logic [DEPTH-1:0][WIDTH-1:0] memory_q;
  logic [WIDTH-1:0] read_data_q;

  wire  [WIDTH-1:0] upset_free;
  logic [WIDTH-1:0] upset;
  logic [WIDTH-1:0] upset_rest;

  // Keep the lowest set bit, and with double upsets the next one too
  assign upset_rest = upset_free & (upset_free - 1'b1);
`ifdef FV_DOUBLE_UPSET
  assign upset = upset_free & ~(upset_rest & (upset_rest - 1'b1));
`else
  assign upset = upset_free & ~upset_rest;
`endif

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[addr_i] <= write_data_i;
      end else begin
        read_data_q <= memory_q[addr_i] ^ upset;
      end
    end
  end

  assign read_data_o = read_data_q;

  logic unused_rst;
  assign unused_rst = rst_ni;

endmodule
