// =============================================================================
// tsy_rxb_heads.sv : decoded packets at the head of each queue
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_heads
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reads in flight, one a bank
    input logic    [RXB_HDR_BANKS-1:0] read_valid_i,
    input tsy_cq_e [RXB_HDR_BANKS-1:0] read_cq_i,

    // Decoded packets, one a bank
    input logic          [RXB_HDR_BANKS-1:0] push_valid_i,
    input tsy_rxb_head_t [RXB_HDR_BANKS-1:0] push_entry_i,

    output logic [NUM_CQ-1:0] space_o,

    // Router side
    output logic     [NUM_CQ-1:0] pkt_valid_o,
    output tsy_pkt_t [NUM_CQ-1:0] pkt_o,
    input  logic     [NUM_CQ-1:0] pkt_pop_i,

    // Released slots
    output logic          [NUM_CQ-1:0]             pop_valid_o,
    output logic          [NUM_CQ-1:0][SLOT_W-1:0] pop_slot_o,
    output tsy_rxb_meta_t [NUM_CQ-1:0]             pop_meta_o
);

  localparam int unsigned SHORT_W = $bits(tsy_rxb_head_t) - LINE_W;

  for (genvar q = 0; q < NUM_CQ; q++) begin : g_queue
    logic                           push;
    logic                           push_ready;
    logic                           push_lane;
    tsy_rxb_head_t                  head;
    logic                           pop_ready;
    logic          [HEAD_CNT_W-1:0] count;
    logic          [           1:0] in_flight;

    always_comb begin
      push      = 1'b0;
      push_lane = 1'b0;
      in_flight = '0;
      for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
        if (read_valid_i[b] && read_cq_i[b] == tsy_cq_e'(q)) begin
          in_flight += 2'd1;
        end
        if (push_valid_i[b] && read_cq_i[b] == tsy_cq_e'(q)) begin
          push      = 1'b1;
          push_lane = 1'(b);
        end
      end
    end

    assign space_o[q] = (32'(count) + 32'(in_flight)) < HEAD_DEPTH;
    assign pop_ready  = pkt_pop_i[q];

    // Header-only queues keep no line
    if (q == CQ_RSP || q == CQ_WB) begin : g_line
      tsy_fifo #(
          .WIDTH($bits(tsy_rxb_head_t)),
          .DEPTH(HEAD_DEPTH)
      ) u_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(push),
          .push_ready_o(push_ready),
          .push_data_i (push_entry_i[push_lane]),
          .pop_valid_o (pkt_valid_o[q]),
          .pop_ready_i (pop_ready),
          .pop_data_o  (head),
          .count_o     (count)
      );
    end else begin : g_short
      logic [SHORT_W-1:0] short_head;

      tsy_fifo #(
          .WIDTH(SHORT_W),
          .DEPTH(HEAD_DEPTH)
      ) u_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(push),
          .push_ready_o(push_ready),
          .push_data_i (push_entry_i[push_lane][$bits(tsy_rxb_head_t)-1:LINE_W]),
          .pop_valid_o (pkt_valid_o[q]),
          .pop_ready_i (pop_ready),
          .pop_data_o  (short_head),
          .count_o     (count)
      );

      assign head = {short_head, LINE_W'(0)};
    end

    always_comb begin
      pkt_o[q]            = '0;
      pkt_o[q].hdr        = head.hdr;
      pkt_o[q].hdr.crd    = '0;
      pkt_o[q].hdr.poison = head.hdr.poison || head.meta.poison;
      pkt_o[q].data       = head.meta.has_data ? head.line : '0;
    end

    assign pop_valid_o[q] = pkt_valid_o[q] && pkt_pop_i[q];
    assign pop_slot_o[q]  = head.slot;
    assign pop_meta_o[q]  = head.meta;

    `TSY_ASSERT_IF(a_pop_valid, pkt_pop_i[q], pkt_valid_o[q], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_no_overflow, push, push_ready, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_short_no_line, push && !(q == CQ_RSP || q == CQ_WB),
                   !push_entry_i[push_lane].meta.has_data, clk_i, rst_ni)
  end

endmodule
