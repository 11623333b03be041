// =============================================================================
// tsy_scb_merge.sv : round-robin merge of valid/ready streams
// =============================================================================

`include "tsy_assert.svh"

module tsy_scb_merge
  import tsy_pkg::*;
#(
    parameter int unsigned NUM_SRC   = 2,
    parameter type         payload_t = tsy_pkt_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [NUM_SRC-1:0] src_valid_i,
    output logic     [NUM_SRC-1:0] src_ready_o,
    input  payload_t [NUM_SRC-1:0] src_pkt_i,

    output logic     merged_valid_o,
    input  logic     merged_ready_i,
    output payload_t merged_pkt_o
);

  localparam int unsigned SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  logic [NUM_SRC-1:0] arb_grant;
  logic [  SRC_W-1:0] arb_index;
  logic               unused_arb_valid;
  logic [NUM_SRC-1:0] grant;
  logic               accept;

  tsy_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_valid_i),
      .advance_i  (accept),
      .gnt_o      (arb_grant),
      .gnt_idx_o  (arb_index),
      .gnt_valid_o(unused_arb_valid)
  );

  // ===========================================================================
  // Grant held until accepted
  // ===========================================================================

  // A new request can move the arbiter's pick, so the source on show is kept
  // until it is taken.
  logic hold_d, hold_q;
  logic [SRC_W-1:0] hold_src_d, hold_src_q;
  logic             use_hold;
  logic [SRC_W-1:0] select;

  assign use_hold = hold_q && src_valid_i[hold_src_q];
  assign select   = use_hold ? hold_src_q : arb_index;

  always_comb begin
    grant          = use_hold ? NUM_SRC'(1) << hold_src_q : arb_grant;
    merged_valid_o = (src_valid_i != '0);
    merged_pkt_o   = src_pkt_i[select];
    accept         = merged_valid_o && merged_ready_i;
    src_ready_o    = accept ? grant : '0;
    hold_d         = merged_valid_o && !merged_ready_i;
    hold_src_d     = select;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_src_q <= '0;
    end else begin
      hold_q     <= hold_d;
      hold_src_q <= hold_src_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_merged_held, (merged_valid_o && !merged_ready_i) |=> (merged_valid_o && $stable
                             (merged_pkt_o)), clk_i, rst_ni)
  `TSY_ASSERT(a_grant_onehot, $onehot0(grant), clk_i, rst_ni)
  `TSY_ASSERT(a_ready_granted, (src_ready_o & ~src_valid_i) == '0, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_valid_known, merged_valid_o, clk_i, rst_ni)

endmodule
