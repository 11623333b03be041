// =============================================================================
// tsy_mesh_snoop.sv : cluster snoop fan-out and answer collection
// =============================================================================

`include "tsy_assert.svh"

module tsy_mesh_snoop
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Snoop requests
    input  logic              tracker_snoop_valid_i,
    output logic              tracker_snoop_ready_o,
    input  tsy_mesh_snp_req_t tracker_snoop_i,
    input  logic              engine_snoop_valid_i,
    output logic              engine_snoop_ready_o,
    input  tsy_mesh_snp_req_t engine_snoop_i,

    // Snoops to the clusters, one a cycle
    output logic                            issue_valid_o,
    input  logic                            issue_ready_i,
    output logic         [   CLUSTER_W-1:0] issue_cluster_o,
    output logic         [SNOOP_SLOT_W-1:0] issue_slot_o,
    output tsy_msnp_op_e                    issue_opcode_o,
    output logic         [ LINE_ADDR_W-1:0] issue_addr_o,

    // Answers without data, always taken
    input logic                           answer_valid_i,
    input logic        [SNOOP_SLOT_W-1:0] answer_slot_i,
    input logic        [   CLUSTER_W-1:0] answer_cluster_i,
    input tsy_mstate_e                    answer_state_i,

    // Answers with data, always taken
    input logic                           answer_data_valid_i,
    input logic        [SNOOP_SLOT_W-1:0] answer_data_slot_i,
    input logic        [   CLUSTER_W-1:0] answer_data_cluster_i,
    input tsy_mstate_e                    answer_data_state_i,
    input logic                           answer_data_dirty_i,
    input logic                           answer_data_poison_i,
    input logic        [      LINE_W-1:0] answer_data_line_i,

    // Completions
    output logic               tracker_done_valid_o,
    input  logic               tracker_done_ready_i,
    output tsy_mesh_snp_done_t tracker_done_o,
    output logic               engine_done_valid_o,
    input  logic               engine_done_ready_i,
    output tsy_mesh_snp_done_t engine_done_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REQUESTERS = 2;
  localparam int unsigned REQ_TRACKER = 0;
  localparam int unsigned REQ_ENGINE = 1;
  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned DONE_CNT_W = $clog2(DONE_DEPTH + 1);
  localparam int unsigned DONE_BITS = $bits(tsy_mesh_snp_done_t);
  localparam int unsigned ISSUE_CNT_W = $clog2(SNOOP_SLOTS + 1);

  typedef logic [NUM_CLUSTERS-1:0] cluster_mask_t;

  // ===========================================================================
  // Slot table
  // ===========================================================================

  logic              [ SNOOP_SLOTS-1:0]                   busy_q;
  logic              [ SNOOP_SLOTS-1:0]                   engine_q;
  logic              [ SNOOP_SLOTS-1:0][ AGENT_IDX_W-1:0] id_q;
  tsy_msnp_op_e      [ SNOOP_SLOTS-1:0]                   opcode_q;
  logic              [ SNOOP_SLOTS-1:0][ LINE_ADDR_W-1:0] addr_q;
  cluster_mask_t     [ SNOOP_SLOTS-1:0]                   presence_q;
  cluster_mask_t     [ SNOOP_SLOTS-1:0]                   pending_q;
  tsy_mstate_e       [ SNOOP_SLOTS-1:0][NUM_CLUSTERS-1:0] states_q;
  logic              [ SNOOP_SLOTS-1:0]                   has_data_q;
  logic              [ SNOOP_SLOTS-1:0]                   dirty_q;
  logic              [ SNOOP_SLOTS-1:0]                   poison_q;
  logic                                                   run_q;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic              [  REQUESTERS-1:0]                   request_valid;
  logic              [  REQUESTERS-1:0]                   request_grant;
  logic                                                   request_grant_valid;
  logic                                                   request_grant_idx;
  tsy_mesh_snp_req_t                                      request;
  logic                                                   free_found;
  logic              [SNOOP_SLOT_W-1:0]                   free_slot;
  logic                                                   alloc;

  // Each requester may hold all slots but the other's reserve, so a requester
  // that leaves its completions waiting never blocks the other one.
  localparam int unsigned SLOT_RESERVE = 8;
  localparam int unsigned SLOT_LIMIT = SNOOP_SLOTS - SLOT_RESERVE;
  localparam int unsigned SLOT_CNT_W = $clog2(SNOOP_SLOTS + 1);

  logic [REQUESTERS-1:0][SLOT_CNT_W-1:0] held_d, held_q;
  logic [REQUESTERS-1:0] below_limit;

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_limit
    assign below_limit[r] = (held_q[r] < SLOT_CNT_W'(SLOT_LIMIT));
  end

  assign request_valid = {engine_snoop_valid_i, tracker_snoop_valid_i} & below_limit;

  tsy_rr_arb #(
      .N(REQUESTERS)
  ) u_request_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request_valid),
      .advance_i  (alloc),
      .gnt_o      (request_grant),
      .gnt_idx_o  (request_grant_idx),
      .gnt_valid_o(request_grant_valid)
  );

  // Lowest free slot
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SNOOP_SLOTS - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        free_found = 1'b1;
        free_slot  = SNOOP_SLOT_W'(s);
      end
    end
  end

  assign alloc                 = run_q && free_found && request_grant_valid;
  assign request               = request_grant_idx ? engine_snoop_i : tracker_snoop_i;
  assign tracker_snoop_ready_o = alloc && request_grant[REQ_TRACKER];
  assign engine_snoop_ready_o  = alloc && request_grant[REQ_ENGINE];

  // ===========================================================================
  // Issue, one cluster a cycle from the oldest slot
  // ===========================================================================

  logic                    issue_push;
  logic                    issue_push_ready;
  logic                    issue_head_valid;
  logic                    issue_pop;
  logic [SNOOP_SLOT_W-1:0] issue_head;
  logic [ ISSUE_CNT_W-1:0] issue_count;
  cluster_mask_t sent_d, sent_q;
  cluster_mask_t remaining;
  cluster_mask_t lowest;
  logic          issue_take;

  // A request with no present cluster completes without a snoop
  assign issue_push = alloc && (request.presence != '0);

  tsy_fifo #(
      .WIDTH(SNOOP_SLOT_W),
      .DEPTH(SNOOP_SLOTS)
  ) u_issue_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(issue_push),
      .push_ready_o(issue_push_ready),
      .push_data_i (free_slot),
      .pop_valid_o (issue_head_valid),
      .pop_ready_i (issue_pop),
      .pop_data_o  (issue_head),
      .count_o     (issue_count)
  );

  assign remaining = presence_q[issue_head] & ~sent_q;
  assign lowest    = remaining & ~(remaining - 1'b1);

  always_comb begin
    issue_cluster_o = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (lowest[c]) begin
        issue_cluster_o = CLUSTER_W'(c);
      end
    end
  end

  assign issue_valid_o  = issue_head_valid;
  assign issue_slot_o   = issue_head;
  assign issue_opcode_o = opcode_q[issue_head];
  assign issue_addr_o   = addr_q[issue_head];
  assign issue_take     = issue_head_valid && issue_ready_i;
  assign issue_pop      = issue_take && (remaining == lowest);

  always_comb begin
    sent_d = sent_q;
    if (issue_pop) begin
      sent_d = '0;
    end else if (issue_take) begin
      sent_d = sent_q | lowest;
    end
  end

  // ===========================================================================
  // Answers
  // ===========================================================================

  // An answer counts only from a cluster that its slot still waits on. Any
  // other, such as the answer to a snoop sent before a reset, is dropped here
  // once the mesh interface has returned its credit.
  logic [SNOOP_SLOTS-1:0] answer_hit;
  logic [SNOOP_SLOTS-1:0] answer_data_hit;
  logic                   line_write;

  always_comb begin
    for (int s = 0; s < SNOOP_SLOTS; s++) begin
      answer_hit[s] = answer_valid_i && (answer_slot_i == SNOOP_SLOT_W'(s)) && busy_q[s]
                    && pending_q[s][answer_cluster_i];
      answer_data_hit[s] = answer_data_valid_i && (answer_data_slot_i == SNOOP_SLOT_W'(s))
                         && busy_q[s] && pending_q[s][answer_data_cluster_i];
    end
  end

  // A line that does not count is written only into a slot without data,
  // whose line is never read, which keeps the pending compare off the RAM
  // enable
  assign line_write = answer_data_valid_i && !has_data_q[answer_data_slot_i];

  // ===========================================================================
  // Completion pick and line read
  // ===========================================================================

  logic               [ SNOOP_SLOTS-1:0] done;
  logic               [ SNOOP_SLOTS-1:0] unused_pick_grant;
  logic               [SNOOP_SLOT_W-1:0] pick_slot;
  logic                                  pick_valid;
  logic                                  pick;
  logic               [  REQUESTERS-1:0] done_room;
  logic               [  REQUESTERS-1:0] done_push;
  logic               [  REQUESTERS-1:0] done_push_ready;
  logic               [  REQUESTERS-1:0] done_pop_valid;
  logic               [  REQUESTERS-1:0] done_pop_ready;
  logic               [   DONE_BITS-1:0] done_pop_entry    [REQUESTERS];
  logic               [  DONE_CNT_W-1:0] done_count        [REQUESTERS];
  logic                                  stage_valid_q;
  logic                                  stage_engine_q;
  tsy_mesh_snp_done_t                    stage_q;
  tsy_mesh_snp_done_t                    stage_entry;
  logic               [      LINE_W-1:0] line_read;

  // A completion starts only when its requester's queue has room for it
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_room
    logic staged;
    assign staged = stage_valid_q && (stage_engine_q == 1'(r));
    assign done_room[r] = (32'(done_count[r]) + 32'(staged)) < DONE_DEPTH;
  end

  always_comb begin
    for (int s = 0; s < SNOOP_SLOTS; s++) begin
      done[s] = busy_q[s] && (pending_q[s] == '0) && done_room[engine_q[s]];
    end
  end

  tsy_rr_arb #(
      .N(SNOOP_SLOTS)
  ) u_pick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done),
      .advance_i  (pick),
      .gnt_o      (unused_pick_grant),
      .gnt_idx_o  (pick_slot),
      .gnt_valid_o(pick_valid)
  );

  assign pick = run_q && pick_valid;

  tsy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(SNOOP_SLOTS)
  ) u_line_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (line_write),
      .write_addr_i(answer_data_slot_i),
      .write_data_i(answer_data_line_i),
      .read_en_i   (pick),
      .read_addr_i (pick_slot),
      .read_data_o (line_read)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_engine_q <= 1'b0;
    end else begin
      stage_valid_q  <= pick;
      stage_engine_q <= engine_q[pick_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      stage_q.id       <= id_q[pick_slot];
      stage_q.addr     <= addr_q[pick_slot];
      stage_q.has_data <= has_data_q[pick_slot];
      stage_q.dirty    <= dirty_q[pick_slot];
      stage_q.poison   <= poison_q[pick_slot];
      stage_q.states   <= states_q[pick_slot];
      stage_q.data     <= '0;
    end
  end

  // The line array is read only for a slot that took data
  always_comb begin
    stage_entry      = stage_q;
    stage_entry.data = stage_q.has_data ? line_read : '0;
  end

  assign done_push[REQ_TRACKER] = stage_valid_q && !stage_engine_q;
  assign done_push[REQ_ENGINE]  = stage_valid_q && stage_engine_q;
  assign done_pop_ready         = {engine_done_ready_i, tracker_done_ready_i};

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_done_queue
    tsy_fifo #(
        .WIDTH(DONE_BITS),
        .DEPTH(DONE_DEPTH)
    ) u_done_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(done_push[r]),
        .push_ready_o(done_push_ready[r]),
        .push_data_i (stage_entry),
        .pop_valid_o (done_pop_valid[r]),
        .pop_ready_i (done_pop_ready[r]),
        .pop_data_o  (done_pop_entry[r]),
        .count_o     (done_count[r])
    );
  end

  assign tracker_done_valid_o = done_pop_valid[REQ_TRACKER];
  assign tracker_done_o       = tsy_mesh_snp_done_t'(done_pop_entry[REQ_TRACKER]);
  assign engine_done_valid_o  = done_pop_valid[REQ_ENGINE];
  assign engine_done_o        = tsy_mesh_snp_done_t'(done_pop_entry[REQ_ENGINE]);

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_comb begin
    held_d = held_q;
    if (alloc) begin
      held_d[request_grant_idx] = held_d[request_grant_idx] + 1'b1;
    end
    if (pick) begin
      held_d[engine_q[pick_slot]] = held_d[engine_q[pick_slot]] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      busy_q <= '0;
      sent_q <= '0;
      held_q <= '0;
    end else begin
      run_q  <= 1'b1;
      sent_q <= sent_d;
      held_q <= held_d;
      for (int s = 0; s < SNOOP_SLOTS; s++) begin
        if (alloc && (free_slot == SNOOP_SLOT_W'(s))) begin
          busy_q[s] <= 1'b1;
        end else if (pick && (pick_slot == SNOOP_SLOT_W'(s))) begin
          busy_q[s] <= 1'b0;
        end
      end
    end
  end

  // Answers clear their cluster's pending bit and record the state left
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SNOOP_SLOTS; s++) begin
      if (alloc && (free_slot == SNOOP_SLOT_W'(s))) begin
        engine_q[s]   <= request_grant_idx;
        id_q[s]       <= request.id;
        opcode_q[s]   <= request.opcode;
        addr_q[s]     <= request.addr;
        presence_q[s] <= request.presence;
        pending_q[s]  <= request.presence;
        states_q[s]   <= {NUM_CLUSTERS{MST_I}};
        has_data_q[s] <= 1'b0;
        dirty_q[s]    <= 1'b0;
        poison_q[s]   <= 1'b0;
      end else begin
        if (answer_hit[s]) begin
          pending_q[s][answer_cluster_i] <= 1'b0;
          states_q[s][answer_cluster_i]  <= answer_state_i;
        end
        if (answer_data_hit[s]) begin
          pending_q[s][answer_data_cluster_i] <= 1'b0;
          states_q[s][answer_data_cluster_i]  <= answer_data_state_i;
          has_data_q[s]                       <= 1'b1;
          dirty_q[s]                          <= answer_data_dirty_i;
          poison_q[s]                         <= answer_data_poison_i;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_issue_push_room, issue_push, issue_push_ready, clk_i, rst_ni)
  `TSY_ASSERT(a_held_tracker, 32'(held_q[REQ_TRACKER]) == $countones(busy_q & ~engine_q), clk_i,
              rst_ni)
  `TSY_ASSERT(a_held_engine, 32'(held_q[REQ_ENGINE]) == $countones(busy_q & engine_q), clk_i,
              rst_ni)
  `TSY_ASSERT(a_issue_count, 32'(issue_count) <= 32'($countones(busy_q)), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_issue_head_busy, issue_head_valid, busy_q[issue_head] && (remaining != '0),
                 clk_i, rst_ni)
  logic pending_stray;

  always_comb begin
    pending_stray = 1'b0;
    for (int s = 0; s < SNOOP_SLOTS; s++) begin
      pending_stray |= busy_q[s] && ((pending_q[s] & ~presence_q[s]) != '0);
    end
  end

  `TSY_ASSERT(a_pending_present, !pending_stray, clk_i, rst_ni)
  `TSY_ASSERT(a_answer_one_slot, $onehot0(answer_hit), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_answer_data_once, answer_data_hit != '0, !has_data_q[answer_data_slot_i], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_answers_differ, (answer_hit & answer_data_hit) != '0,
                 answer_cluster_i != answer_data_cluster_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_done_tracker_room, done_push[REQ_TRACKER], done_push_ready[REQ_TRACKER], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_done_engine_room, done_push[REQ_ENGINE], done_push_ready[REQ_ENGINE], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_pick_idle_slot, pick, !answer_data_hit[pick_slot], clk_i, rst_ni)
  `TSY_ASSERT(a_tracker_request_held,
              tracker_snoop_valid_i && !tracker_snoop_ready_o |=> tracker_snoop_valid_i && $stable
              (tracker_snoop_i), clk_i, rst_ni)
  `TSY_ASSERT(a_engine_request_held,
              engine_snoop_valid_i && !engine_snoop_ready_o |=> engine_snoop_valid_i && $stable
              (engine_snoop_i), clk_i, rst_ni)

endmodule
