// =============================================================================
// tsy_ram_1rw.sv : single-port RAM wrapper on ASAP7 SRAM macros
// =============================================================================

`include "tsy_assert.svh"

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

  // ===========================================================================
  // Macro tiling
  // ===========================================================================

  // Arrays of up to 128 words take the 128 x 64 macro, which a 128-set tag
  // bank fills, and deeper ones the 256 x 32 macro
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit SHALLOW = (DEPTH <= 128);
  localparam int unsigned MACRO_DEPTH = SHALLOW ? 128 : 256;
  localparam int unsigned MACRO_WIDTH = SHALLOW ? 64 : 32;
  localparam int unsigned MACRO_ADDR_W = SHALLOW ? 7 : 8;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];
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

  end else begin : g_macros

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [      BANK_W-1:0]               bank;
    logic [      BANK_W-1:0]               read_bank_q;
    logic [    PADDED_W-1:0]               padded_write_data;
    logic [       BANKS-1:0][PADDED_W-1:0] bank_read_data;

    assign macro_addr        = MACRO_ADDR_W'(addr_i);
    assign bank              = (BANKS > 1) ? BANK_W'(addr_i >> MACRO_ADDR_W) : '0;
    assign padded_write_data = PADDED_W'(write_data_i);

    // Read bank select, follows the read data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (enable_i && !write_i) begin
        read_bank_q <= bank;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic chip_enable;

      assign chip_enable = enable_i && (bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (SHALLOW) begin : g_shallow
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (chip_enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_read_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_deep
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (chip_enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_read_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (BANKS > 1) begin : g_bank_mux
      assign read_data_o = WIDTH'(bank_read_data[read_bank_q]);
    end else begin : g_single_bank
      assign read_data_o = WIDTH'(bank_read_data[0]);
    end

  end

  `TSY_ASSERT_IF(a_addr_range, enable_i, 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule
