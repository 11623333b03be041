// =============================================================================
// tsy_rxb_slot_store.sv : SECDED slot array with its free list
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_slot_store #(
    parameter  int unsigned DATA_W = 128,
    parameter  int unsigned SLOTS  = 128,
    localparam int unsigned IDX_W  = $clog2(SLOTS),
    localparam int unsigned CHK_W  = tsy_secded_pkg::check_bits(DATA_W)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocate the lowest free slot and write it, with the SECDED check
    // bits of the data (tsy_secded_enc), which the caller encodes before it
    // picks the data
    input  logic              alloc_i,
    input  logic [DATA_W-1:0] alloc_data_i,
    input  logic [ CHK_W-1:0] alloc_check_i,
    output logic              alloc_avail_o,
    output logic [ IDX_W-1:0] alloc_idx_o,

    // Slots released this cycle
    input  logic [SLOTS-1:0] free_mask_i,
    output logic             all_free_o,

    // Read, data the next cycle
    input  logic              read_en_i,
    input  logic [ IDX_W-1:0] read_idx_i,
    output logic [DATA_W-1:0] read_data_o,
    output logic              read_corrected_o,
    output logic              read_uncorrected_o
);

  // ===========================================================================
  // Free list as a bit map, all free out of reset
  // ===========================================================================

  logic [SLOTS-1:0] free_d, free_q;
  logic [SLOTS-1:0] alloc_mask;
  logic             alloc_write;

  // The lowest free slot, found by a tree of halves: a node takes its lower
  // half when that half has a free slot or neither has, so that a full store
  // names slot 0. The depth grows with the log of the slot count, where a scan
  // of the slots in turn grew with the count.
  localparam int unsigned LEAVES = 1 << IDX_W;

  logic [2*LEAVES-1:1]            node_any;
  logic [2*LEAVES-1:1][IDX_W-1:0] node_idx;

  always_comb begin
    for (int unsigned i = 0; i < LEAVES; i++) begin
      node_any[LEAVES+i] = (i < SLOTS) ? free_q[i] : 1'b0;
      node_idx[LEAVES+i] = IDX_W'(i);
    end
    for (int n = int'(LEAVES) - 1; n >= 1; n--) begin
      node_any[n] = node_any[2*n] || node_any[2*n+1];
      node_idx[n] = (node_any[2*n] || !node_any[2*n+1]) ? node_idx[2*n] : node_idx[2*n+1];
    end
    alloc_idx_o = node_idx[1];
  end

  assign alloc_avail_o = (free_q != '0);
  assign all_free_o    = (free_q == '1);
  assign alloc_write   = alloc_i && alloc_avail_o;
  assign alloc_mask    = alloc_write ? (SLOTS'(1) << alloc_idx_o) : '0;
  assign free_d        = (free_q & ~alloc_mask) | free_mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // ===========================================================================
  // Array
  // ===========================================================================

  logic [DATA_W+CHK_W-1:0] read_word;

  tsy_ram_1r1w #(
      .WIDTH(DATA_W + CHK_W),
      .DEPTH(SLOTS)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (alloc_write),
      .write_addr_i(alloc_idx_o),
      .write_data_i({alloc_check_i, alloc_data_i}),
      .read_en_i   (read_en_i),
      .read_addr_i (read_idx_i),
      .read_data_o (read_word)
  );

  tsy_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_i       (read_word[DATA_W-1:0]),
      .check_i      (read_word[DATA_W+:CHK_W]),
      .data_o       (read_data_o),
      .corrected_o  (read_corrected_o),
      .uncorrected_o(read_uncorrected_o)
  );

  // Credits guarantee a slot, and a slot is released only while it is taken
  `TSY_ASSERT_IF(a_alloc_has_slot, alloc_i, alloc_avail_o, clk_i, rst_ni)
  `TSY_ASSERT(a_no_double_free, (free_mask_i & free_q & ~alloc_mask) == '0, clk_i, rst_ni)

endmodule
