// =============================================================================
// tsy_ram_1r1w.sv : RAM wrapper, one read and one write port
// =============================================================================

`include "tsy_assert.svh"

module tsy_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              write_en_i,
  input  logic [ADDR_W-1:0] write_addr_i,
  input  logic [WIDTH-1:0]  write_data_i,

  // Read data appears the cycle after the read enable
  input  logic              read_en_i,
  input  logic [ADDR_W-1:0] read_addr_i,
  output logic [WIDTH-1:0]  read_data_o
);

  // Arrays over 4,096 bits map to 1R1W register-file macros in the layout
  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      memory_q[write_addr_i] <= write_data_i;
    end
  end

  // A read of the address being written returns the old word
  always_ff @(posedge clk_i) begin
    if (read_en_i) begin
      read_data_q <= memory_q[read_addr_i];
    end
  end

  assign read_data_o = read_data_q;

  `TSY_ASSERT_IF(a_write_addr_range, write_en_i, 32'(write_addr_i) < DEPTH, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_read_addr_range, read_en_i, 32'(read_addr_i) < DEPTH, clk_i, rst_ni)

endmodule
