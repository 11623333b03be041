// =============================================================================
// tsy_rxb_queues.sv : per credit queue slot lists and read issue
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_queues
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stored packets, lane 0 ahead of lane 1
    input logic          [MAX_PKT_PER_FLIT-1:0]             push_valid_i,
    input tsy_cq_e       [MAX_PKT_PER_FLIT-1:0]             push_cq_i,
    input logic          [MAX_PKT_PER_FLIT-1:0][SLOT_W-1:0] push_slot_i,
    input tsy_rxb_meta_t [MAX_PKT_PER_FLIT-1:0]             push_meta_i,

    // Room at each head buffer for one more read
    input logic [NUM_CQ-1:0] space_i,

    // One header read per bank, and the line read with one of them
    output logic          [RXB_HDR_BANKS-1:0]             issue_valid_o,
    output tsy_cq_e       [RXB_HDR_BANKS-1:0]             issue_cq_o,
    output logic          [RXB_HDR_BANKS-1:0][SLOT_W-1:0] issue_slot_o,
    output tsy_rxb_meta_t [RXB_HDR_BANKS-1:0]             issue_meta_o
);

  localparam int unsigned PAIR = MAX_PKT_PER_FLIT;
  localparam int unsigned CQ_IDX = $clog2(NUM_CQ);

  // ===========================================================================
  // Linked lists over the header slots
  // ===========================================================================

  // Storage indexed by slot, not reset: a link is read only while its slot is queued
  logic          [SLOT_W-1:0] next_q[RXB_HDR_SLOTS];
  tsy_rxb_meta_t              meta_q[RXB_HDR_SLOTS];

  // Per queue: oldest slot not yet read, newest slot, slots not yet read
  logic [NUM_CQ-1:0][SLOT_W-1:0] read_d, read_q;
  logic [NUM_CQ-1:0][SLOT_W-1:0] tail_d, tail_q;
  logic [NUM_CQ-1:0][UNREAD_W-1:0] unread_d, unread_q;

  // Metadata of each queue's read slot, kept beside the pointer so that the
  // read issue does not wait for a look-up over all slots
  tsy_rxb_meta_t [NUM_CQ-1:0] read_meta_d, read_meta_q;

  logic [NUM_CQ-1:0]             issue;

  // Link writes for the pushes
  logic [  PAIR-1:0]             link_en;
  logic [  PAIR-1:0][SLOT_W-1:0] link_at;
  logic                          same_queue;

  assign same_queue = push_valid_i[0] && push_valid_i[1] && (push_cq_i[0] == push_cq_i[1]);

  // Tail and fill of the queue each lane pushes to
  logic [PAIR-1:0]             push_listed;
  logic [PAIR-1:0][SLOT_W-1:0] push_tail;

  always_comb begin
    push_listed = '0;
    push_tail   = '0;
    for (int unsigned j = 0; j < PAIR; j++) begin
      for (int unsigned q = 0; q < NUM_CQ; q++) begin
        if (push_cq_i[j] == tsy_cq_e'(q)) begin
          push_listed[j] = (unread_q[q] != '0);
          push_tail[j]   = tail_q[q];
        end
      end
    end

    link_en[0] = push_valid_i[0] && push_listed[0];
    link_at[0] = push_tail[0];
    if (same_queue) begin
      link_en[1] = 1'b1;
      link_at[1] = push_slot_i[0];
    end else begin
      link_en[1] = push_valid_i[1] && push_listed[1];
      link_at[1] = push_tail[1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < PAIR; j++) begin
      if (link_en[j]) begin
        next_q[link_at[j]] <= push_slot_i[j];
      end
      if (push_valid_i[j]) begin
        meta_q[push_slot_i[j]] <= push_meta_i[j];
      end
    end
  end

  // Pointers and counts
  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      logic              first_hit;
      logic              second_hit;
      logic [SLOT_W-1:0] first_slot;
      tsy_rxb_meta_t     first_meta;
      logic [SLOT_W-1:0] next_slot;
      logic [SLOT_W-1:0] last_slot;
      logic [       1:0] pushes;

      first_hit  = push_valid_i[0] && (push_cq_i[0] == tsy_cq_e'(q));
      second_hit = push_valid_i[1] && (push_cq_i[1] == tsy_cq_e'(q));
      first_slot = first_hit ? push_slot_i[0] : push_slot_i[1];
      first_meta = first_hit ? push_meta_i[0] : push_meta_i[1];
      next_slot  = next_q[read_q[q]];
      last_slot  = second_hit ? push_slot_i[1] : push_slot_i[0];
      pushes     = 2'(first_hit) + 2'(second_hit);

      read_d[q]      = read_q[q];
      read_meta_d[q] = read_meta_q[q];
      tail_d[q]      = (pushes != '0) ? last_slot : tail_q[q];

      // A list that empties, or was empty, restarts at the first push
      if (issue[q]) begin
        if (unread_q[q] > UNREAD_W'(1)) begin
          read_d[q]      = next_slot;
          read_meta_d[q] = meta_q[next_slot];
        end else if (pushes != '0) begin
          read_d[q]      = first_slot;
          read_meta_d[q] = first_meta;
        end
      end else if (unread_q[q] == '0 && pushes != '0) begin
        read_d[q]      = first_slot;
        read_meta_d[q] = first_meta;
      end

      unread_d[q] = unread_q[q] - UNREAD_W'(issue[q]) + UNREAD_W'(pushes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      read_meta_q <= '0;
      tail_q      <= '0;
      unread_q    <= '0;
    end else begin
      read_q      <= read_d;
      read_meta_q <= read_meta_d;
      tail_q      <= tail_d;
      unread_q    <= unread_d;
    end
  end

  // ===========================================================================
  // Read issue: one queue per bank, one line a cycle
  // ===========================================================================

  logic [NUM_CQ-1:0] ready;
  logic [NUM_CQ-1:0] wants_line;
  logic [NUM_CQ-1:0] line_allowed;
  logic line_turn_d, line_turn_q;
  logic [RXB_HDR_BANKS-1:0][NUM_CQ-1:0] bank_req;
  logic [RXB_HDR_BANKS-1:0][NUM_CQ-1:0] bank_gnt;
  logic [RXB_HDR_BANKS-1:0][CQ_IDX-1:0] bank_gnt_idx;
  logic [RXB_HDR_BANKS-1:0]             bank_gnt_valid;

  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      ready[q]      = (unread_q[q] != '0) && space_i[q];
      wants_line[q] = ready[q] && read_meta_q[q].has_data;
    end

    // Response and writeback take turns when both need the line port
    line_allowed = '1;
    if (wants_line[CQ_RSP] && wants_line[CQ_WB]) begin
      line_allowed[CQ_RSP] = !line_turn_q;
      line_allowed[CQ_WB]  = line_turn_q;
    end

    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      for (int unsigned q = 0; q < NUM_CQ; q++) begin
        bank_req[b][q] = ready[q] && (read_q[q][SLOT_W-1] == 1'(b))
                         && (!wants_line[q] || line_allowed[q]);
      end
    end
  end

  for (genvar b = 0; b < RXB_HDR_BANKS; b++) begin : g_arb
    tsy_rr_arb #(
        .N(NUM_CQ)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_req[b]),
        .advance_i  (1'b1),
        .gnt_o      (bank_gnt[b]),
        .gnt_idx_o  (bank_gnt_idx[b]),
        .gnt_valid_o(bank_gnt_valid[b])
    );
  end

  always_comb begin
    issue = bank_gnt[0] | bank_gnt[1];
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      issue_valid_o[b] = bank_gnt_valid[b];
      issue_cq_o[b]    = tsy_cq_e'(bank_gnt_idx[b]);
      issue_slot_o[b]  = '0;
      // The grant picks among the queues' read metadata, not among all slots
      issue_meta_o[b]  = meta_q[0];
      for (int unsigned q = 0; q < NUM_CQ; q++) begin
        if (bank_gnt[b][q]) begin
          issue_slot_o[b] = read_q[q];
          issue_meta_o[b] = read_meta_q[q];
        end
      end
    end
  end

  assign line_turn_d = (wants_line[CQ_RSP] && wants_line[CQ_WB]) ? !line_turn_q : line_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_turn_q <= 1'b0;
    end else begin
      line_turn_q <= line_turn_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [1:0] line_issues;

  assign line_issues = 2'(issue_valid_o[0] && issue_meta_o[0].has_data)
                       + 2'(issue_valid_o[1] && issue_meta_o[1].has_data);

  `TSY_ASSERT(a_one_line_read, line_issues <= 2'd1, clk_i, rst_ni)
  `TSY_ASSERT(a_one_bank_per_queue, (bank_gnt[0] & bank_gnt[1]) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_push_distinct, push_valid_i[0] && push_valid_i[1],
                 push_slot_i[0] != push_slot_i[1], clk_i, rst_ni)

  for (genvar q = 0; q < NUM_CQ; q++) begin : g_check
    `TSY_ASSERT(a_unread_bound, unread_q[q] <= UNREAD_W'(RXB_HDR_SLOTS), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_read_meta, unread_q[q] != '0, read_meta_q[q] == meta_q[read_q[q]], clk_i,
                   rst_ni)
  end

endmodule
