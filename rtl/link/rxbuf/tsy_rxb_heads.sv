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

    // Entry 0 is the head, so the router's ports come straight from flops.
    // A pop moves every entry down by one.
    tsy_rxb_head_t                  entry_q   [HEAD_DEPTH];
    logic          [    LINE_W-1:0] head_line;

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

    // Storage, not reset. An arriving read is written at the first entry
    // past the count, so one that is not pushed lands outside the queue and
    // the next read writes over it. The selects of each entry wait for the
    // read's cycle and the router's pop, and not for the decoding, so the
    // decoded data meets one and-or level before the flops.
    // The router's pop comes late, so each select is worked out for both
    // cases from registers and the router's pop only picks one. The case of
    // a pop holds the case without one while the queue is empty, where the
    // pop has no effect.
    logic [HEAD_DEPTH-1:0][BANKS-1:0] write_lane;
    logic [HEAD_DEPTH-1:0]            shift;
    logic [HEAD_DEPTH-1:0]            hold;

    for (genvar i = 0; i < HEAD_DEPTH; i++) begin : g_entry
      localparam int unsigned NEXT = (i < HEAD_DEPTH - 1) ? i + 1 : i;
      localparam bit LAST = (i == HEAD_DEPTH - 1);

      logic          write_stay;
      logic          write_pop;
      logic          shift_pop;
      logic          hold_pop;
      tsy_rxb_head_t entry_d;

      always_comb begin
        write_stay = arrive && (count_q == HEAD_CNT_W'(i));
        write_pop  = arrive && (count_q == HEAD_CNT_W'(i + 1));
        shift_pop  = !write_pop && !LAST;
        hold_pop   = !write_pop && LAST;
        if (!valid_q) begin
          write_pop = write_stay;
          shift_pop = 1'b0;
          hold_pop  = !write_stay;
        end
        for (int unsigned b = 0; b < BANKS; b++) begin
          write_lane[i][b] = pkt_pop_i[q] ? (write_pop && lane[b]) : (write_stay && lane[b]);
        end
        shift[i] = pkt_pop_i[q] ? shift_pop : 1'b0;
        hold[i]  = pkt_pop_i[q] ? hold_pop : !write_stay;
      end

      always_comb begin
        entry_d = '0;
        for (int unsigned b = 0; b < BANKS; b++) begin
          entry_d |= push_head[b] & {$bits(tsy_rxb_head_t){write_lane[i][b]}};
        end
        entry_d |= entry_q[NEXT] & {$bits(tsy_rxb_head_t){shift[i]}};
        entry_d |= entry_q[i] & {$bits(tsy_rxb_head_t){hold[i]}};
      end

      always_ff @(posedge clk_i) begin
        entry_q[i] <= entry_d;
      end
    end

    if (HAS_LINE) begin : g_line
      logic [    LINE_W-1:0] line_q   [HEAD_DEPTH];
      logic                  line_taken;
      logic [    LINE_W-1:0] push_line;
      logic [HEAD_DEPTH-1:0] write;

      // A line is taken with a header that has one; a header without one
      // writes zeros
      always_comb begin
        line_taken = 1'b0;
        for (int unsigned b = 0; b < BANKS; b++) begin
          line_taken |= lane[b] && push_entry_i[b].meta.has_data;
        end
      end

      assign push_line = line_taken ? push_line_i : '0;

      for (genvar i = 0; i < HEAD_DEPTH; i++) begin : g_entry
        localparam int unsigned NEXT = (i < HEAD_DEPTH - 1) ? i + 1 : i;

        assign write[i] = (write_lane[i] != '0);

        always_ff @(posedge clk_i) begin
          line_q[i] <= (push_line & {LINE_W{write[i]}})
                       | (line_q[NEXT] & {LINE_W{shift[i]}})
                       | (line_q[i] & {LINE_W{hold[i]}});
        end
      end

      assign head_line = line_q[0];
    end else begin : g_short
      assign head_line = '0;
    end

    always_comb begin
      pkt_o[q]      = '0;
      pkt_o[q].hdr  = entry_q[0].hdr;
      pkt_o[q].data = head_line;
    end

    assign pkt_valid_o[q] = valid_q;
    assign pop_valid_o[q] = pop;
    assign pop_slot_o[q]  = entry_q[0].slot;
    assign pop_meta_o[q]  = entry_q[0].meta;

    `TSY_ASSERT(a_count_in_range, count_q <= HEAD_CNT_W'(HEAD_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT(a_valid_count, valid_q == (count_q != '0), clk_i, rst_ni)
    `TSY_ASSERT(a_head_known, valid_q |-> !$isunknown(entry_q[0]), clk_i, rst_ni)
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
