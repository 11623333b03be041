// =============================================================================
// fv_ram_1r1w.sv : proof model of the RAM wrapper, read data free
// =============================================================================

// Stands in for rtl/common/tsy_ram_1r1w.sv in the receive-buffer proof. Read
// data is a free input of the proof harness, new every cycle, so any stored
// word, corrupted or not, may come back. The slot and credit rules must hold
// for every such word, and the proof covers packets dropped for an
// uncorrectable header. Every instance sees the same free word in a cycle.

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

  logic unused;

  assign read_data_o = WIDTH'(fv_rxbuf.ram_word_i);
  assign unused = ^{clk_i, rst_ni, write_en_i, write_addr_i, write_data_i, read_en_i, read_addr_i};

endmodule
