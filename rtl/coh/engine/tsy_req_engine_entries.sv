// =============================================================================
// tsy_req_engine_entries.sv : entry states and records
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_entries
  import tsy_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [TIMEOUT_W-1:0] req_timeout_i,

    // New entry from the intake
    input  logic           alloc_valid_i,
    output logic           alloc_free_o,
    input  tsy_rqe_alloc_t alloc_i,

    // Streams that took an entry's request this cycle
    input logic [RQE_ENTRIES-1:0] tc_taken_i,
    input logic [RQE_ENTRIES-1:0] hf_taken_i,
    input logic [RQE_ENTRIES-1:0] mesh_req_taken_i,
    input logic [RQE_ENTRIES-1:0] ack_taken_i,
    input logic [RQE_ENTRIES-1:0] snoop_taken_i,
    input logic [RQE_ENTRIES-1:0] data_taken_i,
    input logic [RQE_ENTRIES-1:0] done_taken_i,

    // Answers
    input tsy_rqe_answer_t                  tc_answer_i,
    input tsy_rqe_answer_t                  hf_answer_i,
    input tsy_rqe_snooped_t                 snooped_i,
    input tsy_rqe_read_t                    read_i,
    input logic                             write_ack_valid_i,
    input logic             [RQE_IDX_W-1:0] write_ack_index_i,
    input logic                             cancel_valid_i,
    input logic             [RQE_IDX_W-1:0] cancel_index_i,

    // Trackers that released their line
    input logic [1:0]                tracker_done_valid_i,
    input logic [1:0][TRK_IDX_W-1:0] tracker_done_entry_i,

    output tsy_rqe_state_e [RQE_ENTRIES-1:0] state_o,
    output tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_o,

    output logic idle_o
);

  // ===========================================================================
  // Time base
  // ===========================================================================

  logic [TIMEOUT_W-1:0] now_q;
  logic                 poll;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign poll = (now_q[RQE_POLL_W-1:0] == '0);

  // ===========================================================================
  // Allocation: lowest free transient entry
  // ===========================================================================

  tsy_rqe_state_e [RQE_ENTRIES-1:0] state_q;
  tsy_rqe_state_e [RQE_ENTRIES-1:0] state_d;
  tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_q;
  tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_d;

  logic [RQE_TRANSIENT-1:0] free_mask;
  logic [RQE_TRANSIENT-1:0] alloc_pick;

  for (genvar e = 0; e < RQE_TRANSIENT; e++) begin : g_free
    assign free_mask[e] = (state_q[e] == RQE_FREE);
  end

  assign alloc_pick   = free_mask & ~(free_mask - 1'b1);
  assign alloc_free_o = (free_mask != '0);

  // ===========================================================================
  // Entries
  // ===========================================================================

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_entry
    logic                            alloc_hit;
    logic                            tc_hit;
    logic                            hf_hit;
    logic                            answer_hit;
    tsy_rqe_answer_t                 answer;
    logic                            snooped_hit;
    logic                            read_hit;
    logic                            write_ack_hit;
    logic                            cancel_hit;
    logic                            tracker_wake;
    logic                            expired;
    logic            [TIMEOUT_W-1:0] waited;
    tsy_rqe_state_e                  after_data;

    if (e < RQE_TRANSIENT) begin : g_alloc
      assign alloc_hit = alloc_valid_i && alloc_pick[e];
    end else begin : g_reserved
      assign alloc_hit = 1'b0;
    end

    assign tc_hit     = tc_answer_i.valid && (tc_answer_i.index == RQE_IDX_W'(e));
    assign hf_hit     = hf_answer_i.valid && (hf_answer_i.index == RQE_IDX_W'(e));
    assign answer_hit = tc_hit || hf_hit;
    assign answer     = hf_hit ? hf_answer_i : tc_answer_i;

    // Hit decoded above
    logic unused_answer_tag;

    assign unused_answer_tag = ^{answer.valid, answer.index};
    assign snooped_hit       = snooped_i.valid && (snooped_i.index == RQE_IDX_W'(e));
    assign read_hit          = read_i.valid && (read_i.index == RQE_IDX_W'(e));
    assign write_ack_hit     = write_ack_valid_i && (write_ack_index_i == RQE_IDX_W'(e));
    assign cancel_hit        = cancel_valid_i && (cancel_index_i == RQE_IDX_W'(e));

    // Deferred behind a tracker until it pulses done, or the next poll
    always_comb begin
      tracker_wake = poll;
      for (int lane = 0; lane < 2; lane++) begin
        if (tracker_done_valid_i[lane] && entry_q[e].defer_tracker
            && (tracker_done_entry_i[lane] == entry_q[e].tracker)) begin
          tracker_wake = 1'b1;
        end
      end
    end

    assign waited = now_q - entry_q[e].start;
    assign expired = (waited >= req_timeout_i);

    // A cancelled entry writes dirty data home before it restores the tokens
    assign after_data = !entry_q[e].cancelled ? RQE_SEND_REQ
                      : entry_q[e].dirty ? RQE_WLINE_REQ : RQE_REL_REQ;

    always_comb begin
      state_d[e] = state_q[e];
      entry_d[e] = entry_q[e];

      unique case (state_q[e])
        RQE_FREE: begin
          if (alloc_hit) begin
            state_d[e]            = RQE_ACQ_REQ;
            entry_d[e]            = '0;
            entry_d[e].local_line = alloc_i.local_line;
            entry_d[e].write      = alloc_i.write;
            entry_d[e].src        = alloc_i.src;
            entry_d[e].tag        = alloc_i.tag;
            entry_d[e].addr       = alloc_i.addr;
            entry_d[e].start      = now_q;
          end
        end
        RQE_ACQ_REQ: begin
          if (tc_taken_i[e] || hf_taken_i[e]) begin
            state_d[e] = RQE_ACQ_WAIT;
          end
        end
        RQE_DEFER: begin
          if (expired) begin
            state_d[e] = RQE_FREE;
          end else if (tracker_wake) begin
            state_d[e] = RQE_ACQ_REQ;
          end
        end
        RQE_TAKE_REQ: begin
          if (hf_taken_i[e]) begin
            state_d[e] = RQE_TAKE_WAIT;
          end
        end
        RQE_READ_REQ, RQE_WLINE_REQ: begin
          if (mesh_req_taken_i[e]) begin
            state_d[e] = (state_q[e] == RQE_READ_REQ) ? RQE_READ_WAIT : RQE_WDATA_REQ;
          end
        end
        RQE_READ_WAIT: begin
          if (read_hit) begin
            state_d[e]        = RQE_ACK_REQ;
            entry_d[e].dirty  = read_i.dirty;
            entry_d[e].poison = read_i.poison;
          end
        end
        RQE_ACK_REQ: begin
          if (ack_taken_i[e]) begin
            state_d[e] = after_data;
          end
        end
        RQE_SNOOP_REQ: begin
          if (snoop_taken_i[e]) begin
            state_d[e] = RQE_SNOOP_WAIT;
          end
        end
        RQE_SNOOP_WAIT: begin
          if (snooped_hit) begin
            state_d[e]        = snooped_i.success ? RQE_SEND_REQ : RQE_REL_REQ;
            entry_d[e].keep   = snooped_i.keep;
            entry_d[e].dirty  = snooped_i.dirty;
            entry_d[e].poison = snooped_i.poison;
          end
        end
        RQE_SEND_REQ: begin
          if (data_taken_i[e]) begin
            state_d[e] = RQE_REL_REQ;
          end else if (entry_q[e].cancelled) begin
            state_d[e] = after_data;
          end
        end
        RQE_WDATA_REQ: begin
          if (data_taken_i[e]) begin
            state_d[e] = RQE_WACK_WAIT;
          end
        end
        RQE_WACK_WAIT: begin
          if (write_ack_hit) begin
            state_d[e] = RQE_REL_REQ;
          end
        end
        RQE_REL_REQ: begin
          if (tc_taken_i[e] || hf_taken_i[e]) begin
            state_d[e] = RQE_REL_WAIT;
          end
        end
        RQE_DONE_REQ: begin
          if (done_taken_i[e]) begin
            state_d[e] = RQE_FREE;
          end
        end
        RQE_ACQ_WAIT, RQE_TAKE_WAIT, RQE_REL_WAIT: begin
          if (answer_hit) begin
            state_d[e] = answer.next;
          end
          if (answer_hit && answer.load) begin
            entry_d[e].defer_tracker  = answer.defer_tracker;
            entry_d[e].tracker        = answer.tracker;
            entry_d[e].plan           = answer.plan;
            entry_d[e].keep           = answer.keep;
            entry_d[e].restore_tokens = answer.restore_tokens;
            entry_d[e].restore_owner  = answer.restore_owner;
          end
        end
        default: begin
        end
      endcase

      if (cancel_hit) begin
        entry_d[e].cancelled = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[e] <= RQE_FREE;
      end else begin
        state_q[e] <= state_d[e];
      end
    end

    // Record, qualified by the state
    always_ff @(posedge clk_i) begin
      entry_q[e] <= entry_d[e];
    end

    `TSY_ASSERT_IF(a_answer_when_waiting, answer_hit,
                   (state_q[e] == RQE_ACQ_WAIT) || (state_q[e] == RQE_TAKE_WAIT)
                   || (state_q[e] == RQE_REL_WAIT),
                   clk_i, rst_ni)
    `TSY_ASSERT_IF(a_read_when_waiting, read_hit, state_q[e] == RQE_READ_WAIT, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_snooped_when_waiting, snooped_hit, state_q[e] == RQE_SNOOP_WAIT, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_write_ack_when_waiting, write_ack_hit, state_q[e] == RQE_WACK_WAIT, clk_i,
                   rst_ni)
    `TSY_ASSERT_IF(a_alloc_free, alloc_hit, state_q[e] == RQE_FREE, clk_i, rst_ni)
  end

  assign state_o = state_q;
  assign entry_o = entry_q;

  always_comb begin
    idle_o = 1'b1;
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if (state_q[e] != RQE_FREE) begin
        idle_o = 1'b0;
      end
    end
  end

  `TSY_ASSERT(a_one_alloc, $onehot0(alloc_pick), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_has_room, alloc_valid_i, alloc_free_o, clk_i, rst_ni)

endmodule
