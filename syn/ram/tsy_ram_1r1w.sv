// =============================================================================
// tsy_ram_1r1w.sv : two-port RAM wrapper on ASAP7 register files
// =============================================================================

`include "tsy_assert.svh"

module tsy_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              write_en_i,
    input logic [ADDR_W-1:0] write_addr_i,
    input logic [ WIDTH-1:0] write_data_i,

    input  logic              read_en_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // ===========================================================================
  // Macro tiling
  // ===========================================================================

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_en_i) begin
        memory_q[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_en_i) begin
        read_data_q <= memory_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0]               write_macro_addr;
    logic [MACRO_ADDR_W-1:0]               read_macro_addr;
    logic [      BANK_W-1:0]               write_bank;
    logic [      BANK_W-1:0]               read_bank;
    logic [      BANK_W-1:0]               read_bank_q;
    logic [    PADDED_W-1:0]               padded_write_data;
    logic [       BANKS-1:0][PADDED_W-1:0] bank_read_data;

    assign write_macro_addr  = MACRO_ADDR_W'(write_addr_i);
    assign read_macro_addr   = MACRO_ADDR_W'(read_addr_i);
    assign write_bank        = (BANKS > 1) ? BANK_W'(write_addr_i >> MACRO_ADDR_W) : '0;
    assign read_bank         = (BANKS > 1) ? BANK_W'(read_addr_i >> MACRO_ADDR_W) : '0;
    assign padded_write_data = PADDED_W'(write_data_i);

    // Read bank select, follows the read data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (read_en_i) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic write_enable;
      logic read_enable;

      assign write_enable = write_en_i && (write_bank == BANK_W'(b));
      assign read_enable  = read_en_i && (read_bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (read_macro_addr),
            .rdata_out(bank_read_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write_enable),
            .waddr_in (write_macro_addr),
            .wdata_in (padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    if (BANKS > 1) begin : g_bank_mux
      assign read_data_o = WIDTH'(bank_read_data[read_bank_q]);
    end else begin : g_single_bank
      assign read_data_o = WIDTH'(bank_read_data[0]);
    end

  end

  `TSY_ASSERT_IF(a_write_addr_range, write_en_i, 32'(write_addr_i) < DEPTH, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_read_addr_range, read_en_i, 32'(read_addr_i) < DEPTH, clk_i, rst_ni)

endmodule
