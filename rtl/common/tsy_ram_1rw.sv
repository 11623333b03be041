// =============================================================================
// tsy_ram_1rw.sv : RAM wrapper, one shared read-write port
// =============================================================================

`include "tsy_assert.svh"

module tsy_ram_1rw #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // One access a cycle; read data appears the next cycle
  input  logic              enable_i,
  input  logic              write_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  write_data_i,
  output logic [WIDTH-1:0]  read_data_o
);

  // Arrays over 4,096 bits map to single-port SRAM macros in the layout
  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[addr_i] <= write_data_i;
      end else begin
        read_data_q <= memory_q[addr_i];
      end
    end
  end

  assign read_data_o = read_data_q;

  `TSY_ASSERT_IF(a_addr_range, enable_i, 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule
