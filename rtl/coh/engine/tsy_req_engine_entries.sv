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

    // Forwarding entries woken from their wait on a full set
    input logic [RQE_ENTRIES-1:0] set_wake_i,

    // New entry from the intake
    input  logic                           alloc_valid_i,
    output logic                           alloc_free_o,
    output logic           [RQE_IDX_W-1:0] alloc_index_o,
    input  tsy_rqe_alloc_t                 alloc_i,

    // New entry for a local line, whose acquire the intake sends
    input  logic                           local_alloc_valid_i,
    output logic                           local_free_o,
    output logic           [RQE_IDX_W-1:0] local_index_o,
    input  tsy_rqe_alloc_t                 local_alloc_i,

    // New forwarding entry, from the reserve first
    input  logic           forward_alloc_valid_i,
    output logic           forward_free_o,
    input  tsy_rqe_alloc_t forward_alloc_i,

    // Action merged into a forwarding entry that has not decided yet
    input logic                            merge_valid_i,
    input logic            [RQE_IDX_W-1:0] merge_index_i,
    input tsy_rqe_target_t                 merge_target_i,

    // Line that a persistent request now holds, and any accepted action
    input logic                              persist_valid_i,
    input logic                              update_valid_i,
    input logic            [LINE_ADDR_W-1:0] persist_addr_i,
    input tsy_rqe_target_t                   update_target_i,

    // Persistent table checks of local entries, and new entries that an
    // activation of their line passed before they were allocated
    input tsy_rqe_check_t [RQE_SOURCES-1:0] check_i,
    input tsy_rqe_check_t [   RQE_BORN-1:0] late_i,

    // Streams that took an entry's request this cycle
    input logic [RQE_ENTRIES-1:0] tc_taken_i,
    input logic [RQE_ENTRIES-1:0] hf_taken_i,
    input logic [RQE_ENTRIES-1:0] mesh_req_taken_i,
    input logic [RQE_ENTRIES-1:0] ack_taken_i,
    input logic [RQE_ENTRIES-1:0] snoop_taken_i,
    input logic [RQE_ENTRIES-1:0] data_taken_i,
    input logic [RQE_ENTRIES-1:0] done_taken_i,
    input logic [RQE_ENTRIES-1:0] yield_taken_i,

    // Answers
    input tsy_rqe_answer_t                  tc_answer_i,
    input tsy_rqe_answer_t                  forward_answer_i,
    input tsy_rqe_answer_t                  hf_answer_i,
    input logic                             hf_agent_done_i,
    input tsy_rqe_answer_t                  acquire_answer_i,
    input tsy_rqe_snooped_t                 snooped_i,
    input tsy_rqe_read_t                    read_i,
    input logic                             write_ack_valid_i,
    input logic             [RQE_IDX_W-1:0] write_ack_index_i,
    input logic                             cancel_valid_i,
    input logic             [RQE_IDX_W-1:0] cancel_index_i,

    // Trackers and engine entries that released their line
    input logic [          1:0]                tracker_done_valid_i,
    input logic [          1:0][TRK_IDX_W-1:0] tracker_done_entry_i,
    input logic                                engine_done_valid_i,
    input logic [RQE_IDX_W-1:0]                engine_done_entry_i,

    // Entry whose packet the data stage holds
    input logic [RQE_ENTRIES-1:0] data_held_i,

    output tsy_rqe_state_e [RQE_ENTRIES-1:0] state_o,
    output tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_o,

    output logic idle_o,

    // Poll of the deferred entries, and a poll that found one
    output logic poll_o,
    output logic defer_poll_o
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
  // Allocation: lowest free entry for remote lines, highest for local lines
  // ===========================================================================

  tsy_rqe_state_e [RQE_ENTRIES-1:0] entry_state;
  tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_record;

  logic [RQE_TRANSIENT-1:0] free_mask;
  logic [RQE_TRANSIENT-1:0] alloc_pick;
  logic [RQE_TRANSIENT-1:0] alloc_taken;
  logic [RQE_TRANSIENT-1:0] free_reversed;
  logic [RQE_TRANSIENT-1:0] local_reversed;
  logic [RQE_TRANSIENT-1:0] local_pick;

  for (genvar e = 0; e < RQE_TRANSIENT; e++) begin : g_free
    assign free_mask[e] = (entry_state[e] == RQE_FREE);
  end

  assign alloc_pick   = free_mask & ~(free_mask - 1'b1);
  assign alloc_free_o = (free_mask != '0);

  for (genvar e = 0; e < RQE_TRANSIENT; e++) begin : g_reverse
    assign free_reversed[e] = free_mask[RQE_TRANSIENT-1-e];
    assign local_pick[e]    = local_reversed[RQE_TRANSIENT-1-e];
  end

  assign local_reversed = free_reversed & ~(free_reversed - 1'b1);

  // Forwarding takes the lowest free reserved entry, or the lowest free
  // transient entry in a cycle without a remote allocation
  logic [RQE_PERSIST_RSV-1:0] reserve_free;
  logic [RQE_PERSIST_RSV-1:0] reserve_pick;
  logic                       forward_transient;
  logic [  RQE_TRANSIENT-1:0] forward_taken;

  for (genvar e = 0; e < RQE_PERSIST_RSV; e++) begin : g_reserve_free
    assign reserve_free[e] = (entry_state[RQE_TRANSIENT+e] == RQE_FREE);
  end

  assign reserve_pick      = reserve_free & ~(reserve_free - 1'b1);
  assign forward_transient = (reserve_free == '0) && !alloc_valid_i;
  assign forward_free_o    = (reserve_free != '0) || (forward_transient && (free_mask != '0));
  assign forward_taken     = (forward_alloc_valid_i && forward_transient) ? alloc_pick : '0;

  // The last free entry goes to a remote line when both ask for it
  assign alloc_taken       = alloc_valid_i ? alloc_pick : '0;
  assign local_free_o      = ((free_mask & ~alloc_taken & ~forward_taken) != '0);

  always_comb begin
    local_index_o = '0;
    alloc_index_o = '0;
    for (int e = 0; e < RQE_TRANSIENT; e++) begin
      local_index_o |= local_pick[e] ? RQE_IDX_W'(e) : '0;
      alloc_index_o |= alloc_pick[e] ? RQE_IDX_W'(e) : '0;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_entry
    logic           alloc_hit;
    logic           local_hit;
    logic           forward_hit;
    tsy_rqe_alloc_t alloc_data;

    if (e < RQE_TRANSIENT) begin : g_alloc
      assign alloc_hit   = alloc_valid_i && alloc_pick[e];
      assign local_hit   = local_alloc_valid_i && local_pick[e];
      assign forward_hit = forward_taken[e];
    end else begin : g_reserved
      assign alloc_hit   = 1'b0;
      assign local_hit   = 1'b0;
      assign forward_hit = forward_alloc_valid_i && reserve_pick[e-RQE_TRANSIENT];
    end

    always_comb begin
      if (local_hit) begin
        alloc_data = local_alloc_i;
      end else if (forward_hit) begin
        alloc_data = forward_alloc_i;
      end else begin
        alloc_data = alloc_i;
      end
    end

    tsy_req_engine_entry u_entry (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .index_i             (RQE_IDX_W'(e)),
        .now_i               (now_q),
        .poll_i              (poll),
        .set_wake_i          (set_wake_i[e]),
        .req_timeout_i       (req_timeout_i),
        .alloc_i             (alloc_hit || local_hit || forward_hit),
        .alloc_data_i        (alloc_data),
        .tag_taken_i         (tc_taken_i[e] || hf_taken_i[e]),
        .mesh_req_taken_i    (mesh_req_taken_i[e]),
        .ack_taken_i         (ack_taken_i[e]),
        .snoop_taken_i       (snoop_taken_i[e]),
        .data_taken_i        (data_taken_i[e]),
        .done_taken_i        (done_taken_i[e]),
        .yield_taken_i       (yield_taken_i[e]),
        .tc_answer_i         (tc_answer_i),
        .forward_answer_i    (forward_answer_i),
        .hf_answer_i         (hf_answer_i),
        .hf_agent_done_i     (hf_agent_done_i),
        .acquire_answer_i    (acquire_answer_i),
        .snooped_i           (snooped_i),
        .read_i              (read_i),
        .write_ack_valid_i   (write_ack_valid_i),
        .write_ack_index_i   (write_ack_index_i),
        .cancel_valid_i      (cancel_valid_i),
        .cancel_index_i      (cancel_index_i),
        .check_i             (check_i),
        .late_i              (late_i),
        .merge_i             (merge_valid_i && (merge_index_i == RQE_IDX_W'(e))),
        .merge_target_i      (merge_target_i),
        .persist_valid_i     (persist_valid_i),
        .update_valid_i      (update_valid_i),
        .persist_addr_i      (persist_addr_i),
        .update_target_i     (update_target_i),
        .tracker_done_valid_i(tracker_done_valid_i),
        .tracker_done_entry_i(tracker_done_entry_i),
        .engine_done_valid_i (engine_done_valid_i),
        .engine_done_entry_i (engine_done_entry_i),
        .data_held_i         (data_held_i[e]),
        .state_o             (entry_state[e]),
        .entry_o             (entry_record[e])
    );
  end

  assign state_o = entry_state;
  assign entry_o = entry_record;

  always_comb begin
    idle_o       = 1'b1;
    defer_poll_o = 1'b0;
    for (int e = 0; e < RQE_ENTRIES; e++) begin
      if (entry_state[e] != RQE_FREE) begin
        idle_o = 1'b0;
      end
      if (poll && (entry_state[e] == RQE_DEFER)) begin
        defer_poll_o = 1'b1;
      end
    end
  end

  assign poll_o = poll;

  `TSY_ASSERT(a_one_alloc, $onehot0(alloc_pick), clk_i, rst_ni)
  `TSY_ASSERT(a_one_local, $onehot0(local_pick), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_distinct, alloc_valid_i && local_alloc_valid_i,
                 (alloc_pick & local_pick) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_has_room, alloc_valid_i, alloc_free_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_local_has_room, local_alloc_valid_i, local_free_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_remote, alloc_valid_i, !alloc_i.local_line, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_local, local_alloc_valid_i, local_alloc_i.local_line, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_forward_has_room, forward_alloc_valid_i, forward_free_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_forward_alloc, forward_alloc_valid_i, forward_alloc_i.forward, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_forward_distinct, forward_alloc_valid_i && local_alloc_valid_i,
                 (forward_taken & local_pick) == '0, clk_i, rst_ni)

endmodule
