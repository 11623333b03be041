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

  // Arrays of up to 32 words over 1,024 bits take the 32 x 46 macro, which
  // holds one way of a tag bank at 4K lines. Larger arrays over 4,096 bits take the
  // 128 x 64 macro up to 128 words, which a 128-set tag bank fills, and the
  // 256 x 32 macro beyond.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned SMALL_LIMIT_BITS = 1024;
  localparam bit SMALL = (DEPTH <= 32);
  localparam bit SHALLOW = (DEPTH <= 128);
  localparam bit FLOPS = (WIDTH * DEPTH <= (SMALL ? SMALL_LIMIT_BITS : FLOP_LIMIT_BITS));
  localparam int unsigned MACRO_DEPTH = SMALL ? 32 : SHALLOW ? 128 : 256;
  localparam int unsigned MACRO_WIDTH = SMALL ? 46 : SHALLOW ? 64 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  if (FLOPS) begin : g_flops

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
        if (SMALL) begin : g_small
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (chip_enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (bank_read_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHALLOW) begin : g_shallow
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
