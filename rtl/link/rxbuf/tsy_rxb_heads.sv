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

    // Decoded packets, one a bank, and the line read with one of them
    input logic          [RXB_HDR_BANKS-1:0] push_valid_i,
    input tsy_rxb_head_t [RXB_HDR_BANKS-1:0] push_entry_i,
    input logic          [       LINE_W-1:0] push_line_i,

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

  localparam int unsigned BANKS = RXB_HDR_BANKS;

  // A head is kept in the form that the router reads: credit returns cleared,
  // the line's poison folded into the header, and the line cleared when there
  // is none. Header-only queues keep no line.
  tsy_rxb_head_t [BANKS-1:0] push_head;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      push_head[b]            = push_entry_i[b];
      push_head[b].hdr.crd    = '0;
      push_head[b].hdr.poison = push_entry_i[b].hdr.poison || push_entry_i[b].meta.poison;
    end
  end

  localparam int unsigned BUF_DEPTH = HEAD_DEPTH - 1;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_DEPTH);

  for (genvar q = 0; q < NUM_CQ; q++) begin : g_queue
    localparam bit HAS_LINE = (q == CQ_RSP || q == CQ_WB);

    logic                           arrive;
    logic                           push;
    logic                           push_ready;
    logic          [     BANKS-1:0] lane;
    logic                           pop;
    logic          [HEAD_CNT_W-1:0] count_d, count_q;
    logic                           valid_q;
    logic          [           1:0] in_flight;

    // A queue is read on one bank at most, so the lane follows the read. A
    // read arrives whether or not its header decodes; only a push, which
    // leaves out an uncorrectable header, moves the count.
    always_comb begin
      push      = 1'b0;
      in_flight = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        lane[b] = read_valid_i[b] && read_cq_i[b] == tsy_cq_e'(q);
        if (lane[b]) begin
          in_flight += 2'd1;
        end
        if (push_valid_i[b] && read_cq_i[b] == tsy_cq_e'(q)) begin
          push = 1'b1;
        end
      end
      arrive = (lane != '0);
    end

    assign space_o[q] = (32'(count_q) + 32'(in_flight)) < HEAD_DEPTH;
    assign push_ready = (count_q != HEAD_CNT_W'(HEAD_DEPTH));
    assign pop        = valid_q && pkt_pop_i[q];

    always_comb begin
      count_d = count_q;
      if (push && push_ready && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !(push && push_ready)) begin
        count_d = count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        valid_q <= 1'b0;
      end else begin
        count_q <= count_d;
        valid_q <= (count_d != '0);
      end
    end

    // -------------------------------------------------------------------------
    // Head register and the entries behind it
    // -------------------------------------------------------------------------

    // The head sits in a register, so the router's ports come straight from
    // flops, and the entries behind it form a ring that the pop does not
    // touch. An arriving read is written whether or not it is pushed: into
    // the head when the queue holds nothing else, else at the ring's write
    // slot, where a read that is not pushed is written over by the next.
    tsy_rxb_head_t                 head_q;
    tsy_rxb_head_t [BUF_DEPTH-1:0] ring_q;
    logic [BUF_IDX_W-1:0]          ring_read_q, ring_write_q;
    logic                          ring_take;
    logic                          ring_write;
    logic                          ring_push;

    assign ring_take  = pop && (count_q > HEAD_CNT_W'(1));
    assign ring_write = arrive && (count_q != '0) && push_ready;
    assign ring_push  = push && push_ready && (count_q != '0)
                        && !(pop && (count_q == HEAD_CNT_W'(1)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_read_q  <= '0;
        ring_write_q <= '0;
      end else begin
        if (ring_take) begin
          ring_read_q <= (ring_read_q == BUF_IDX_W'(BUF_DEPTH - 1)) ? '0 : ring_read_q + 1'b1;
        end
        if (ring_push) begin
          ring_write_q <= (ring_write_q == BUF_IDX_W'(BUF_DEPTH - 1)) ? '0 : ring_write_q + 1'b1;
        end
      end
    end

    // The head's selects are worked out for both cases from registers, and
    // the router's pop, which comes late, only picks one. With an empty
    // queue both cases agree, as a pop has no effect there.
    logic          head_push;
    logic          head_ring;
    logic          head_hold;
    tsy_rxb_head_t ring_head;
    tsy_rxb_head_t arrival;

    always_comb begin
      head_push = pkt_pop_i[q] ? (count_q <= HEAD_CNT_W'(1)) : (count_q == '0);
      head_ring = pkt_pop_i[q] && (count_q > HEAD_CNT_W'(1));
      head_hold = !pkt_pop_i[q] && (count_q != '0);
    end

    // Three entries on a two-bit index: the unused index reads entry 0, so
    // that no read of the ring is undefined
    assign ring_head = ring_q[(ring_read_q < BUF_IDX_W'(BUF_DEPTH)) ? ring_read_q : '0];

    always_comb begin
      arrival = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        arrival |= push_head[b] & {$bits(tsy_rxb_head_t){lane[b]}};
      end
    end

    // Storage, not reset
    always_ff @(posedge clk_i) begin
      head_q <= (arrival & {$bits(tsy_rxb_head_t){head_push}})
                | (ring_head & {$bits(tsy_rxb_head_t){head_ring}})
                | (head_q & {$bits(tsy_rxb_head_t){head_hold}});
      if (ring_write) begin
        ring_q[ring_write_q] <= arrival;
      end
    end

    // -------------------------------------------------------------------------
    // Lines of response and writeback heads
    // -------------------------------------------------------------------------

    logic [LINE_W-1:0] head_line;

    if (HAS_LINE) begin : g_line
      localparam int unsigned LINE_IDX_W = $clog2(HEAD_DEPTH);

      logic                  line_taken;
      logic [    LINE_W-1:0] push_line;
      logic [HEAD_DEPTH-1:0][LINE_W-1:0] line_q;
      logic [LINE_IDX_W-1:0] line_read_q, line_write_q;

      // A line is taken with a header that has one; a header without one
      // writes zeros
      always_comb begin
        line_taken = 1'b0;
        for (int unsigned b = 0; b < BANKS; b++) begin
          line_taken |= lane[b] && push_entry_i[b].meta.has_data;
        end
      end

      assign push_line = line_taken ? push_line_i : '0;

      // The lines stay in a ring of their own, which the pop only moves
      // past. The router forwards a line without looking at it, so its read
      // select is early enough, and the pop does not reach the line flops.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          line_read_q  <= '0;
          line_write_q <= '0;
        end else begin
          if (pop) begin
            line_read_q <= (line_read_q == LINE_IDX_W'(HEAD_DEPTH - 1)) ? '0 : line_read_q + 1'b1;
          end
          if (push && push_ready) begin
            line_write_q <= (line_write_q == LINE_IDX_W'(HEAD_DEPTH - 1)) ? '0 : line_write_q + 1'b1;
          end
        end
      end

      // Storage, not reset, in flops
      always_ff @(posedge clk_i) begin
        for (int unsigned i = 0; i < HEAD_DEPTH; i++) begin
          if (arrive && push_ready && (line_write_q == LINE_IDX_W'(i))) begin
            line_q[i] <= push_line;
          end
        end
      end

      assign head_line = line_q[line_read_q];

    end else begin : g_short
      assign head_line = '0;
    end

    always_comb begin
      pkt_o[q]      = '0;
      pkt_o[q].hdr  = head_q.hdr;
      pkt_o[q].data = head_line;
    end

    assign pkt_valid_o[q] = valid_q;
    assign pop_valid_o[q] = pop;
    assign pop_slot_o[q]  = head_q.slot;
    assign pop_meta_o[q]  = head_q.meta;

    `TSY_ASSERT(a_count_in_range, count_q <= HEAD_CNT_W'(HEAD_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT(a_valid_count, valid_q == (count_q != '0), clk_i, rst_ni)
    `TSY_ASSERT(a_head_known, valid_q |-> !$isunknown(head_q), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_pop_valid, pkt_pop_i[q], pkt_valid_o[q], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_no_overflow, arrive, push_ready, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_push_arrives, push, arrive, clk_i, rst_ni)
    `TSY_ASSERT(a_one_read, in_flight <= 2'd1, clk_i, rst_ni)
    for (genvar b = 0; b < BANKS; b++) begin : g_lane
      `TSY_ASSERT_IF(a_short_no_line, lane[b] && !HAS_LINE, !push_entry_i[b].meta.has_data,
                     clk_i, rst_ni)
    end
  end

endmodule
