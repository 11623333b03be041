// =============================================================================
// tsy_tag_bank.sv : set-associative tag bank pipeline
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_bank
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned                SETS          = 256,
    parameter  int unsigned                WAYS          = 16,
    parameter  int unsigned                LINE_TAG_W    = 35,
    parameter  int unsigned                FIELDS_W      = 27,
    parameter  int unsigned                NUM_REQ       = 4,
    parameter  int unsigned                RSP_DEPTH     = 4,
    parameter  int unsigned                QUEUE_DEPTH   = 2,
    parameter  bit                         ALLOC_PENDING = 1'b1,
    parameter  logic        [FIELDS_W-1:0] ALLOC_FIELDS  = '0,
    // Token return: home filter tokens, owner and write-pending bits
    parameter  bit                         RETURN_EN     = 1'b0,
    parameter  int unsigned                TOKENS_LSB    = 2,
    parameter  int unsigned                OWNER_BIT     = 1,
    parameter  int unsigned                PENDING_BIT   = 0,
    // Capacity evictions bind as port agents EVICT_BASE to EVICT_BASE + EVICT_COUNT - 1
    parameter  int unsigned                EVICT_BASE    = 0,
    parameter  int unsigned                EVICT_COUNT   = 0,
    localparam int unsigned                SET_IDX_W     = $clog2(SETS),
    localparam int unsigned                WAY_IDX_W     = $clog2(WAYS),
    localparam int unsigned                REQ_IDX_W     = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Low until the sweep after reset has cleared every set
    output logic ready_o,

    // Ways open to allocation, 1 to WAYS
    input logic [WAY_IDX_W:0] way_limit_i,

    // Requests
    input  logic        [NUM_REQ-1:0]                 req_valid_i,
    output logic        [NUM_REQ-1:0]                 req_ready_o,
    input  tsy_tag_op_e [NUM_REQ-1:0]                 req_op_i,
    input  logic        [NUM_REQ-1:0][LINE_TAG_W-1:0] req_tag_i,
    input  logic        [NUM_REQ-1:0][ SET_IDX_W-1:0] req_set_i,
    input  tsy_agent_t  [NUM_REQ-1:0]                 req_agent_i,
    input  logic        [NUM_REQ-1:0][  TAG_ID_W-1:0] req_id_i,
    input  logic        [NUM_REQ-1:0][  FIELDS_W-1:0] req_fields_i,
    input  logic        [NUM_REQ-1:0]                 req_free_i,

    // Responses, one stream per requester
    output logic            [NUM_REQ-1:0]                 rsp_valid_o,
    input  logic            [NUM_REQ-1:0]                 rsp_ready_i,
    output tsy_tag_status_e [NUM_REQ-1:0]                 rsp_status_o,
    output logic            [NUM_REQ-1:0][  TAG_ID_W-1:0] rsp_id_o,
    output logic            [NUM_REQ-1:0][LINE_TAG_W-1:0] rsp_tag_o,
    output logic            [NUM_REQ-1:0][ SET_IDX_W-1:0] rsp_set_o,
    output logic            [NUM_REQ-1:0][ WAY_IDX_W-1:0] rsp_way_o,
    output tsy_tag_state_e  [NUM_REQ-1:0]                 rsp_state_o,
    output tsy_agent_t      [NUM_REQ-1:0]                 rsp_agent_o,
    output logic            [NUM_REQ-1:0][  FIELDS_W-1:0] rsp_fields_o,

    // Victim of a set above its way limit with no eviction bound
    output logic                  post_valid_o,
    output logic [ SET_IDX_W-1:0] post_set_o,
    output logic [LINE_TAG_W-1:0] post_tag_o,

    // Array errors
    output logic                  err_valid_o,
    output logic                  err_uncorrected_o,
    output logic [ SET_IDX_W-1:0] err_set_o,
    output logic [ WAY_IDX_W-1:0] err_way_o,
    output logic [LINE_TAG_W-1:0] err_tag_o,

    // Way freed by the operation in stage 5
    output logic                 freed_valid_o,
    output logic [SET_IDX_W-1:0] freed_set_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    tsy_tag_op_e           op;
    logic [LINE_TAG_W-1:0] tag;
    logic [SET_IDX_W-1:0]  set;
    tsy_agent_t            agent;
    logic [TAG_ID_W-1:0]   id;
    logic [FIELDS_W-1:0]   fields;
    logic                  free;
    logic [REQ_IDX_W-1:0]  port;
    logic                  replayed;
  } op_t;

  typedef struct packed {
    logic [LINE_TAG_W-1:0] tag;
    tsy_tag_state_e        state;
    tsy_agent_t            agent;
    logic [FIELDS_W-1:0]   fields;
  } entry_t;

  typedef entry_t [WAYS-1:0] set_t;

  typedef struct packed {
    tsy_tag_status_e       status;
    logic [TAG_ID_W-1:0]   id;
    logic [LINE_TAG_W-1:0] tag;
    logic [SET_IDX_W-1:0]  set;
    logic [WAY_IDX_W-1:0]  way;
    tsy_tag_state_e        state;
    tsy_agent_t            agent;
    logic [FIELDS_W-1:0]   fields;
  } rsp_t;

  localparam int unsigned OP_W = $bits(op_t);
  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned CHECK_W = tsy_secded_pkg::check_bits(ENTRY_W);
  localparam int unsigned WORD_W = ENTRY_W + CHECK_W;
  localparam int unsigned RSP_W = $bits(rsp_t);
  localparam int unsigned REPLAY_DEPTH = 4;
  localparam int unsigned REPLAY_CNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 8;

  // ===========================================================================
  // Sweep after reset and the way limit
  // ===========================================================================

  logic                 sweeping_q;
  logic [SET_IDX_W-1:0] sweep_set_q;
  logic [     WAYS-1:0] limit_mask_d;
  logic [     WAYS-1:0] limit_mask_q;
  logic [  WAY_IDX_W:0] limit_d;
  logic [  WAY_IDX_W:0] limit_q;

  always_comb begin
    logic [WAY_IDX_W:0] limit;
    limit = way_limit_i;
    if (limit == '0) begin
      limit = (WAY_IDX_W + 1)'(1);
    end else if (32'(limit) > WAYS) begin
      limit = (WAY_IDX_W + 1)'(WAYS);
    end
    for (int w = 0; w < WAYS; w++) begin
      limit_mask_d[w] = (32'(w) < 32'(limit));
    end
    limit_d = limit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q   <= 1'b1;
      sweep_set_q  <= '0;
      limit_mask_q <= '1;
      limit_q      <= (WAY_IDX_W + 1)'(WAYS);
    end else begin
      limit_mask_q <= limit_mask_d;
      limit_q      <= limit_d;
      if (sweeping_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        if (sweep_set_q == SET_IDX_W'(SETS - 1)) begin
          sweeping_q <= 1'b0;
        end
      end
    end
  end

  assign ready_o = !sweeping_q;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic t1_valid_d, t1_valid_q;
  op_t t1_op_d, t1_op_q;
  logic t2_valid_d, t2_valid_q;
  op_t t2_op_q;
  logic t3_valid_d, t3_valid_q;
  op_t t3_op_q;
  set_t t3_view_d, t3_view_q;
  logic [WAYS-1:0] t3_hit_d, t3_hit_q;
  logic [WAYS-1:0] t3_corr_d, t3_corr_q;
  logic [WAYS-1:0] t3_unc_d, t3_unc_q;
  logic t4_valid_d, t4_valid_q;
  op_t t4_op_q;
  set_t t4_view_d, t4_view_q;
  logic t4_hit_any_d, t4_hit_any_q;
  logic [WAY_IDX_W-1:0] t4_hit_way_d, t4_hit_way_q;
  entry_t t4_hit_entry_d, t4_hit_entry_q;
  logic [WAYS-1:0] t4_free_d, t4_free_q;
  logic [WAYS-1:0] t4_evict_d, t4_evict_q;
  logic [WAYS-1:0] t4_free_all_d, t4_free_all_q;
  logic [WAYS-1:0] t4_evict_all_d, t4_evict_all_q;
  logic [2:0] t4_at_limit_d, t4_at_limit_q;
  logic [1:0] t4_over_far_d, t4_over_far_q;
  logic t4_fenced_d, t4_fenced_q;
  logic [WAYS-1:0] t4_corr_d, t4_corr_q;
  logic [WAYS-1:0] t4_unc_d, t4_unc_q;
  logic t5_valid_q;
  logic t5_write_d, t5_write_q;
  logic t5_whole_d, t5_whole_q;
  logic t5_fence_d, t5_fence_q;
  logic [WAYS-1:0] t5_wmask_d, t5_wmask_q;
  logic [WAY_IDX_W-1:0] t5_way_d, t5_way_q;
  entry_t t5_entry_d, t5_entry_q;
  set_t t5_data_d, t5_data_q;
  logic [ SET_IDX_W-1:0] t5_set_q;
  logic [LINE_TAG_W-1:0] t5_tag_q;
  logic t5_post_d, t5_post_q;
  logic [LINE_TAG_W-1:0] t5_post_tag_d, t5_post_tag_q;
  logic t5_rsp_valid_d, t5_rsp_valid_q;
  rsp_t t5_rsp_d, t5_rsp_q;
  logic [REQ_IDX_W-1:0] t5_port_q;
  logic t5_err_d, t5_err_q;
  logic t5_err_unc_d, t5_err_unc_q;
  logic [WAY_IDX_W-1:0] t5_err_way_d, t5_err_way_q;

  logic t5_writing;
  logic t1_stall;
  logic replay_event;

  assign t5_writing = t5_valid_q && t5_write_q;

  // The single port serves the set write first; a read waits in stage 1
  assign t1_stall   = t5_writing;

  // ===========================================================================
  // Stage 0: issue
  // ===========================================================================

  logic [     NUM_REQ-1:0][OP_W-1:0] port_op;
  logic [     NUM_REQ-1:0]           credit_return;
  logic [REPLAY_DEPTH-1:0]           replay_push;
  logic [REPLAY_DEPTH-1:0][OP_W-1:0] replay_op;
  logic                              issue_enable;
  logic                              issue_valid;
  logic                              issue_replay;
  logic [        OP_W-1:0]           issue_op;
  logic [REPLAY_CNT_W-1:0]           replay_count;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_port_op
    op_t op;
    always_comb begin
      op.op       = req_op_i[p];
      op.tag      = req_tag_i[p];
      op.set      = req_set_i[p];
      op.agent    = req_agent_i[p];
      op.id       = req_id_i[p];
      op.fields   = req_fields_i[p];
      op.free     = req_free_i[p];
      op.port     = REQ_IDX_W'(p);
      op.replayed = 1'b0;
    end
    assign port_op[p] = op;
  end

  logic intake_enable;

  assign intake_enable = !sweeping_q;
  assign issue_enable  = !sweeping_q && !replay_event && !(t1_valid_q && t1_stall);

  tsy_tag_issue #(
      .OP_W        (OP_W),
      .NUM_REQ     (NUM_REQ),
      .RSP_DEPTH   (RSP_DEPTH),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .intake_enable_i(intake_enable),
      .issue_enable_i (issue_enable),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_op_i       (port_op),
      .credit_return_i(credit_return),
      .replay_push_i  (replay_push),
      .replay_op_i    (replay_op),
      .issue_valid_o  (issue_valid),
      .issue_replay_o (issue_replay),
      .issue_op_o     (issue_op),
      .replay_count_o (replay_count)
  );

  // ===========================================================================
  // Stage 1: RAM read of every way
  // ===========================================================================

  logic [WAYS-1:0][WORD_W-1:0] ram_read_data;
  logic                        drop_t1;
  logic                        drop_t2;
  logic                        drop_t3;

  always_comb begin
    t1_valid_d = t1_valid_q && t1_stall && !drop_t1;
    t1_op_d    = t1_op_q;
    if (issue_valid) begin
      t1_valid_d = 1'b1;
      t1_op_d    = op_t'(issue_op);
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic   [  CHECK_W-1:0] write_check;
    entry_t                 write_entry;
    logic                   ram_enable;
    logic                   ram_write;
    logic   [SET_IDX_W-1:0] ram_addr;

    assign write_entry = sweeping_q ? entry_t'('0) : t5_data_q[w];

    tsy_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .data_i (write_entry),
        .check_o(write_check)
    );

    assign ram_write  = sweeping_q || (t5_writing && t5_wmask_q[w]);
    assign ram_enable = ram_write || (t1_valid_q && !t1_stall && !sweeping_q);
    assign ram_addr   = sweeping_q ? sweep_set_q : (t5_writing ? t5_set_q : t1_op_q.set);

    tsy_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(SETS)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (ram_enable),
        .write_i     (ram_write),
        .addr_i      (ram_addr),
        .write_data_i({write_check, write_entry}),
        .read_data_o (ram_read_data[w])
    );
  end

  assign t2_valid_d = t1_valid_q && !t1_stall && !drop_t1;

  // ===========================================================================
  // Stage 2: raw tag compare beside the syndrome
  // ===========================================================================

  logic t2_bypass;

  assign t2_bypass = t5_writing && (t5_set_q == t2_op_q.set);

  for (genvar w = 0; w < WAYS; w++) begin : g_compare
    logic [LINE_TAG_W-1:0] raw_tag;
    tsy_tag_state_e raw_state;
    entry_t fixed_entry;
    logic [LINE_TAG_W-1:0] compare_tag;
    tsy_tag_state_e compare_state;
    logic corrected;
    logic uncorrected;
    logic replaced;

    // Tag and state straight from the array, ahead of the correction
    assign raw_tag   = ram_read_data[w][ENTRY_W-1-:LINE_TAG_W];
    assign raw_state = tsy_tag_state_e'(ram_read_data[w][ENTRY_W-LINE_TAG_W-1-:2]);

    tsy_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .data_i       (ram_read_data[w][ENTRY_W-1:0]),
        .check_i      (ram_read_data[w][WORD_W-1:ENTRY_W]),
        .data_o       (fixed_entry),
        .corrected_o  (corrected),
        .uncorrected_o(uncorrected)
    );

    assign replaced      = t2_bypass && t5_wmask_q[w];
    assign compare_tag   = replaced ? t5_data_q[w].tag : raw_tag;
    assign compare_state = replaced ? t5_data_q[w].state : raw_state;
    assign t3_hit_d[w]   = (compare_tag == t2_op_q.tag) && tag_live(compare_state);
    assign t3_view_d[w]  = replaced ? t5_data_q[w] : fixed_entry;
    assign t3_corr_d[w]  = corrected && !replaced;
    assign t3_unc_d[w]   = uncorrected && !replaced;
  end

  assign t3_valid_d = t2_valid_q && !drop_t2;

  // ===========================================================================
  // Stage 3: hit select, way masks and error summary
  // ===========================================================================

  logic t3_bypass;

  assign t3_bypass = t5_writing && (t5_set_q == t3_op_q.set);

  tsy_tag_bank_select #(
      .WAYS      (WAYS),
      .LINE_TAG_W(LINE_TAG_W),
      .entry_t   (entry_t),
      .set_t     (set_t)
  ) u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (t3_valid_q),
      .tag_i        (t3_op_q.tag),
      .view_i       (t3_view_q),
      .hit_i        (t3_hit_q),
      .corr_i       (t3_corr_q),
      .unc_i        (t3_unc_q),
      .limit_i      (limit_q),
      .limit_mask_i (limit_mask_q),
      .bypass_i     (t3_bypass),
      .write_whole_i(t5_whole_q),
      .write_mask_i (t5_wmask_q),
      .write_data_i (t5_data_q),
      .write_tag_i  (t5_tag_q),
      .view_o       (t4_view_d),
      .hit_any_o    (t4_hit_any_d),
      .hit_way_o    (t4_hit_way_d),
      .hit_entry_o  (t4_hit_entry_d),
      .free_o       (t4_free_d),
      .evict_o      (t4_evict_d),
      .free_all_o   (t4_free_all_d),
      .evict_all_o  (t4_evict_all_d),
      .at_limit_o   (t4_at_limit_d),
      .over_far_o   (t4_over_far_d),
      .fenced_o     (t4_fenced_d),
      .corr_o       (t4_corr_d),
      .unc_o        (t4_unc_d)
  );


  assign t4_valid_d = t3_valid_q && !drop_t3;

  // ===========================================================================
  // Stage 4: action
  // ===========================================================================

  logic t4_bypass;
  logic [WAY_IDX_W-1:0] rr_d, rr_q;

  assign t4_bypass = t5_writing && (t5_set_q == t4_op_q.set);

  tsy_tag_bank_action #(
      .WAYS         (WAYS),
      .LINE_TAG_W   (LINE_TAG_W),
      .FIELDS_W     (FIELDS_W),
      .ALLOC_PENDING(ALLOC_PENDING),
      .ALLOC_FIELDS (ALLOC_FIELDS),
      .RETURN_EN    (RETURN_EN),
      .TOKENS_LSB   (TOKENS_LSB),
      .OWNER_BIT    (OWNER_BIT),
      .PENDING_BIT  (PENDING_BIT),
      .EVICT_BASE   (EVICT_BASE),
      .EVICT_COUNT  (EVICT_COUNT),
      .op_t         (op_t),
      .entry_t      (entry_t),
      .set_t        (set_t),
      .rsp_t        (rsp_t)
  ) u_action (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (t4_valid_q),
      .op_i             (t4_op_q),
      .view_i           (t4_view_q),
      .hit_any_i        (t4_hit_any_q),
      .hit_way_i        (t4_hit_way_q),
      .hit_entry_i      (t4_hit_entry_q),
      .free_i           (t4_free_q),
      .evict_i          (t4_evict_q),
      .free_all_i       (t4_free_all_q),
      .evict_all_i      (t4_evict_all_q),
      .at_limit_i       (t4_at_limit_q),
      .over_far_i       (t4_over_far_q),
      .fenced_i         (t4_fenced_q),
      .corr_i           (t4_corr_q),
      .unc_i            (t4_unc_q),
      .limit_mask_i     (limit_mask_q),
      .bypass_i         (t4_bypass),
      .write_whole_i    (t5_whole_q),
      .write_fence_i    (t5_fence_q),
      .write_way_i      (t5_way_q),
      .write_entry_i    (t5_entry_q),
      .write_data_i     (t5_data_q),
      .write_tag_i      (t5_tag_q),
      .victim_pointer_i (rr_q),
      .victim_pointer_o (rr_d),
      .replay_o         (replay_event),
      .write_o          (t5_write_d),
      .whole_o          (t5_whole_d),
      .fence_o          (t5_fence_d),
      .wmask_o          (t5_wmask_d),
      .way_o            (t5_way_d),
      .entry_o          (t5_entry_d),
      .data_o           (t5_data_d),
      .post_o           (t5_post_d),
      .post_tag_o       (t5_post_tag_d),
      .rsp_valid_o      (t5_rsp_valid_d),
      .rsp_o            (t5_rsp_d),
      .err_o            (t5_err_d),
      .err_uncorrected_o(t5_err_unc_d),
      .err_way_o        (t5_err_way_d)
  );


  // Younger operations of the set replay behind the one that found the error
  assign drop_t3 = replay_event && t3_valid_q && (t3_op_q.set == t4_op_q.set);
  assign drop_t2 = replay_event && t2_valid_q && (t2_op_q.set == t4_op_q.set);
  assign drop_t1 = replay_event && t1_valid_q && (t1_op_q.set == t4_op_q.set);

  // Only the operation that found the error is marked. The younger ones
  // replay to keep their order and may still find it themselves.
  op_t replay_first;

  always_comb begin
    replay_first          = t4_op_q;
    replay_first.replayed = 1'b1;
  end

  assign replay_push = {drop_t1, drop_t2, drop_t3, replay_event};
  assign replay_op   = {t1_op_q, t2_op_q, t3_op_q, replay_first};

  // ===========================================================================
  // Stage 5: set write and response
  // ===========================================================================

  logic [NUM_REQ-1:0] rsp_push;
  logic [NUM_REQ-1:0] rsp_room;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_rsp
    rsp_t rsp;
    logic [$clog2(RSP_DEPTH + 1)-1:0] count;

    assign rsp_push[p] = t5_valid_q && t5_rsp_valid_q && (t5_port_q == REQ_IDX_W'(p));

    tsy_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(rsp_push[p]),
        .push_ready_o(rsp_room[p]),
        .push_data_i (t5_rsp_q),
        .pop_valid_o (rsp_valid_o[p]),
        .pop_ready_i (rsp_ready_i[p]),
        .pop_data_o  (rsp),
        .count_o     (count)
    );

    assign credit_return[p] = rsp_valid_o[p] && rsp_ready_i[p];
    assign rsp_status_o[p]  = rsp.status;
    assign rsp_id_o[p]      = rsp.id;
    assign rsp_tag_o[p]     = rsp.tag;
    assign rsp_set_o[p]     = rsp.set;
    assign rsp_way_o[p]     = rsp.way;
    assign rsp_state_o[p]   = rsp.state;
    assign rsp_agent_o[p]   = rsp.agent;
    assign rsp_fields_o[p]  = rsp.fields;

    `TSY_ASSERT_IF(a_rsp_room, rsp_push[p], rsp_room[p], clk_i, rst_ni)
    `TSY_ASSERT(a_rsp_count, 32'(count) <= RSP_DEPTH, clk_i, rst_ni)
  end

  assign post_valid_o      = t5_valid_q && t5_post_q;
  assign post_set_o        = t5_set_q;
  assign post_tag_o        = t5_post_tag_q;

  assign err_valid_o       = t5_valid_q && t5_err_q;
  assign err_uncorrected_o = t5_err_unc_q;
  assign err_set_o         = t5_set_q;
  assign err_way_o         = t5_err_way_q;
  assign err_tag_o         = t5_tag_q;

  assign freed_valid_o     = t5_valid_q && t5_rsp_valid_q && (t5_rsp_q.status == TRS_FREED);
  assign freed_set_o       = t5_set_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t4_valid_q <= 1'b0;
      t5_valid_q <= 1'b0;
      rr_q       <= '0;
    end else begin
      t1_valid_q <= t1_valid_d;
      t2_valid_q <= t2_valid_d;
      t3_valid_q <= t3_valid_d;
      t4_valid_q <= t4_valid_d;
      t5_valid_q <= t4_valid_q;
      rr_q       <= rr_d;
    end
  end

  // Payloads, qualified by the valid bits above
  always_ff @(posedge clk_i) begin
    t1_op_q        <= t1_op_d;
    t2_op_q        <= t1_op_q;
    t3_op_q        <= t2_op_q;
    t3_view_q      <= t3_view_d;
    t3_hit_q       <= t3_hit_d;
    t3_corr_q      <= t3_corr_d;
    t3_unc_q       <= t3_unc_d;
    t4_op_q        <= t3_op_q;
    t4_view_q      <= t4_view_d;
    t4_hit_any_q   <= t4_hit_any_d;
    t4_hit_way_q   <= t4_hit_way_d;
    t4_hit_entry_q <= t4_hit_entry_d;
    t4_free_q      <= t4_free_d;
    t4_evict_q     <= t4_evict_d;
    t4_free_all_q  <= t4_free_all_d;
    t4_evict_all_q <= t4_evict_all_d;
    t4_at_limit_q  <= t4_at_limit_d;
    t4_over_far_q  <= t4_over_far_d;
    t4_fenced_q    <= t4_fenced_d;
    t4_corr_q      <= t4_corr_d;
    t4_unc_q       <= t4_unc_d;
    t5_write_q     <= t5_write_d;
    t5_whole_q     <= t5_whole_d;
    t5_fence_q     <= t5_fence_d;
    t5_wmask_q     <= t5_wmask_d;
    t5_way_q       <= t5_way_d;
    t5_entry_q     <= t5_entry_d;
    t5_data_q      <= t5_data_d;
    t5_set_q       <= t4_op_q.set;
    t5_tag_q       <= t4_op_q.tag;
    t5_post_q      <= t5_post_d;
    t5_post_tag_q  <= t5_post_tag_d;
    t5_rsp_valid_q <= t5_rsp_valid_d;
    t5_rsp_q       <= t5_rsp_d;
    t5_port_q      <= t4_op_q.port;
    t5_err_q       <= t5_err_d;
    t5_err_unc_q   <= t5_err_unc_d;
    t5_err_way_q   <= t5_err_way_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] occupancy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(issue_valid && !issue_replay)
                    - INFLIGHT_W'(rsp_push != '0);
    end
  end

  assign occupancy = INFLIGHT_W'(t1_valid_q) + INFLIGHT_W'(t2_valid_q) + INFLIGHT_W'(t3_valid_q)
                     + INFLIGHT_W'(t4_valid_q) + INFLIGHT_W'(t5_valid_q && t5_rsp_valid_q)
                     + INFLIGHT_W'(replay_count);

  `TSY_ASSERT(a_no_lost_operation, inflight_q == occupancy, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pending_names_agent, t5_writing && !t5_whole_q,
                 (t5_entry_q.state != TST_PENDING) || (t5_entry_q.agent.kind != AGK_NONE), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_single_write_own_line, t5_writing && !t5_whole_q, !tag_live(t5_entry_q.state
                 ) || (t5_entry_q.tag == t5_tag_q), clk_i, rst_ni)
  `TSY_ASSERT(a_post_unbound, !post_valid_o || (EVICT_COUNT != 0), clk_i, rst_ni)
  `TSY_COVER(c_evict_post, post_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_replay_per_error, replay_event, !t4_op_q.replayed, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_no_issue_in_sweep, sweeping_q, !issue_valid && (req_ready_o == '0), clk_i,
                 rst_ni)
  `TSY_ASSERT(a_known_valids, !$isunknown({t1_valid_q, t2_valid_q, t3_valid_q, t4_valid_q,
                                           t5_valid_q}), clk_i, rst_ni)

endmodule
