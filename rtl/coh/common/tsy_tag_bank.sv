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

  localparam entry_t FENCE_ENTRY = '{tag: '0, state: TST_FENCED, agent: '0, fields: '0};

  function automatic logic live(tsy_tag_state_e state);
    return (state == TST_PENDING) || (state == TST_VALID);
  endfunction

  function automatic logic [WAY_IDX_W-1:0] lowest(logic [WAYS-1:0] mask);
    logic [WAY_IDX_W-1:0] index;
    index = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        index = WAY_IDX_W'(w);
      end
    end
    return index;
  endfunction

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

  function automatic logic evicting(tsy_agent_t agent);
    return (EVICT_COUNT != 0) && (agent.kind == AGK_PORT) && (32'(agent.index) >= EVICT_BASE)
           && (32'(agent.index) < EVICT_BASE + EVICT_COUNT);
  endfunction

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
    assign t3_hit_d[w]   = (compare_tag == t2_op_q.tag) && live(compare_state);
    assign t3_view_d[w]  = replaced ? t5_data_q[w] : fixed_entry;
    assign t3_corr_d[w]  = corrected && !replaced;
    assign t3_unc_d[w]   = uncorrected && !replaced;
  end

  assign t3_valid_d = t2_valid_q && !drop_t2;

  // ===========================================================================
  // Stage 3: hit select, way masks and error summary
  // ===========================================================================

  // A whole-set write comes from a write-back, whose same-set followers replay,
  // or a fence, whose followers complete with poison. Tags are kept by both, so
  // only a single-way write can move a line, and it always writes its own line.
  logic            t3_bypass;
  logic            t3_same_line;
  set_t            t3_view;
  logic [WAYS-1:0] t3_fixed_hit;
  logic [WAYS-1:0] t3_read_hit;
  logic [WAYS-1:0] t3_hit;

  assign t3_bypass    = t5_writing && (t5_set_q == t3_op_q.set);
  assign t3_same_line = (t5_tag_q == t3_op_q.tag);

  // A corrected way is compared again on its corrected tag and state, beside
  // the bypass compare. Its raw compare can be wrong, and a replayed operation
  // goes on with the corrected word instead of replaying again. A way with an
  // uncorrectable error never hits. Its raw compare can match another line,
  // and a stage-5 write of that way in stage 4 would then clear both the
  // error and the only hit, losing the real hit in another way.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      t3_fixed_hit[w] = (t3_view_q[w].tag == t3_op_q.tag) && live(t3_view_q[w].state);
      t3_read_hit[w]  = t3_corr_q[w] ? t3_fixed_hit[w] : (t3_hit_q[w] && !t3_unc_q[w]);
    end
  end

  always_comb begin
    t3_view   = t3_view_q;
    t3_hit    = t3_read_hit;
    t4_corr_d = t3_corr_q;
    t4_unc_d  = t3_unc_q;
    for (int w = 0; w < WAYS; w++) begin
      if (t3_bypass && t5_wmask_q[w]) begin
        t3_view[w]   = t5_data_q[w];
        t3_hit[w]    = live(t5_data_q[w].state) && (t5_whole_q ? t3_read_hit[w] : t3_same_line);
        t4_corr_d[w] = 1'b0;
        t4_unc_d[w]  = 1'b0;
      end
    end
  end

  always_comb begin
    t4_view_d      = t3_view;
    t4_hit_any_d   = (t3_hit != '0);
    t4_hit_way_d   = lowest(t3_hit);
    t4_hit_entry_d = t3_view[t4_hit_way_d];
    t4_fenced_d    = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      t4_free_all_d[w] = (t3_view[w].state == TST_INVALID);
      t4_evict_all_d[w] = (t3_view[w].state == TST_VALID) && (t3_view[w].agent.kind == AGK_NONE);
      t4_free_d[w] = t4_free_all_d[w] && limit_mask_q[w];
      t4_evict_d[w] = t4_evict_all_d[w] && limit_mask_q[w];
      // The state of a way with an uncorrectable error is not trusted, as for its hit
      if ((t3_view[w].state == TST_FENCED) && !t4_unc_d[w]) begin
        t4_fenced_d = 1'b1;
      end
    end
  end

  // Live ways against the limit, for the count one lower, as read and one
  // higher, so that stage 4 only selects after its bypass
  always_comb begin
    logic [WAY_IDX_W+1:0] count;
    count = '0;
    for (int w = 0; w < WAYS; w++) begin
      count += (WAY_IDX_W + 2)'(live(t3_view[w].state));
    end
    t4_at_limit_d[0] = (count >= (WAY_IDX_W + 2)'(limit_q) + 1'b1);
    t4_at_limit_d[1] = (count >= (WAY_IDX_W + 2)'(limit_q));
    t4_at_limit_d[2] = (count + 1'b1 >= (WAY_IDX_W + 2)'(limit_q));
    t4_over_far_d[0] = (count >= (WAY_IDX_W + 2)'(limit_q) + (WAY_IDX_W + 2)'(3));
    t4_over_far_d[1] = (count >= (WAY_IDX_W + 2)'(limit_q) + (WAY_IDX_W + 2)'(2));
  end

  assign t4_valid_d = t3_valid_q && !drop_t3;

  // ===========================================================================
  // Stage 4: action
  // ===========================================================================

  logic                   t4_bypass;
  logic                   t4_same_line;
  set_t                   view;
  logic                   hit;
  logic   [WAY_IDX_W-1:0] hit_way;
  entry_t                 hit_entry;
  logic   [     WAYS-1:0] free_mask;
  logic   [     WAYS-1:0] evict_mask;
  logic   [     WAYS-1:0] free_all_mask;
  logic   [     WAYS-1:0] evict_all_mask;
  logic   [     WAYS-1:0] victim_mask;
  logic                   at_limit;
  logic                   fill;
  logic   [WAY_IDX_W-1:0] fill_way;
  logic                   fenced;
  logic   [     WAYS-1:0] corr_mask;
  logic   [     WAYS-1:0] unc_mask;
  logic   [WAY_IDX_W-1:0] free_way;
  logic   [WAY_IDX_W-1:0] victim_way;
  logic   [     WAYS-1:0] evict_upper;
  logic                   agent_match;
  logic                   over;
  logic                   over_far;
  logic [WAY_IDX_W-1:0] rr_d, rr_q;

  assign t4_bypass    = t5_writing && (t5_set_q == t4_op_q.set);
  assign t4_same_line = (t5_tag_q == t4_op_q.tag);

  // Patch the selected state with the write now in stage 5
  always_comb begin
    view           = t4_view_q;
    hit            = t4_hit_any_q;
    hit_way        = t4_hit_way_q;
    hit_entry      = t4_hit_entry_q;
    free_mask      = t4_free_q;
    evict_mask     = t4_evict_q;
    free_all_mask  = t4_free_all_q;
    evict_all_mask = t4_evict_all_q;
    at_limit       = t4_at_limit_q[1];
    over           = t4_at_limit_q[0];
    over_far       = t4_over_far_q[1];
    fenced         = t4_fenced_q;
    corr_mask      = t4_corr_q;
    unc_mask       = t4_unc_q;
    if (t4_bypass && t5_whole_q) begin
      view      = t5_data_q;
      fenced    = t4_fenced_q || t5_fence_q;
      corr_mask = '0;
      unc_mask  = '0;
    end else if (t4_bypass) begin
      view[t5_way_q] = t5_entry_q;
      free_mask[t5_way_q] = (t5_entry_q.state == TST_INVALID) && limit_mask_q[t5_way_q];
      evict_mask[t5_way_q] = (t5_entry_q.state == TST_VALID) && (t5_entry_q.agent.kind == AGK_NONE)
                             && limit_mask_q[t5_way_q];
      free_all_mask[t5_way_q] = (t5_entry_q.state == TST_INVALID);
      evict_all_mask[t5_way_q] = (t5_entry_q.state == TST_VALID)
                                 && (t5_entry_q.agent.kind == AGK_NONE);
      if (live(t5_entry_q.state) && !live(t4_view_q[t5_way_q].state)) begin
        at_limit = t4_at_limit_q[2];
        over     = t4_at_limit_q[1];
        over_far = t4_at_limit_q[0];
      end else if (!live(t5_entry_q.state) && live(t4_view_q[t5_way_q].state)) begin
        at_limit = t4_at_limit_q[0];
        over     = t4_over_far_q[1];
        over_far = t4_over_far_q[0];
      end
      corr_mask[t5_way_q] = 1'b0;
      unc_mask[t5_way_q]  = 1'b0;
      if (t4_same_line && live(t5_entry_q.state)) begin
        hit       = 1'b1;
        hit_way   = t5_way_q;
        hit_entry = t5_entry_q;
      end else if (t4_hit_way_q == t5_way_q) begin
        hit = 1'b0;
      end
    end
  end

  // Free way: the lowest invalid one; victim: round-robin from the pointer.
  // A fill may take any way, and its victim may sit in any way.
  assign fill = (t4_op_q.op == TOP_FILL);

  always_comb begin
    free_way    = lowest(free_mask);
    fill_way    = lowest(free_all_mask);
    victim_mask = fill ? evict_all_mask : evict_mask;
    for (int w = 0; w < WAYS; w++) begin
      evict_upper[w] = victim_mask[w] && (32'(w) >= 32'(rr_q));
    end
    victim_way = (evict_upper != '0) ? lowest(evict_upper) : lowest(victim_mask);
  end

  // Token return sums, from the registered way and from the bypassed one
  localparam int unsigned RETURN_SUM_W = TOKEN_W + 1;

  logic                    return_bypass;
  logic [RETURN_SUM_W-1:0] return_sum_read;
  logic [RETURN_SUM_W-1:0] return_sum_bypass;
  logic [RETURN_SUM_W-1:0] return_sum;

  assign return_bypass = t4_bypass && !t5_whole_q && t4_same_line && live(t5_entry_q.state);
  assign return_sum_read = RETURN_SUM_W'(t4_hit_entry_q.fields[TOKENS_LSB+:TOKEN_W])
                           + RETURN_SUM_W'(t4_op_q.fields[TOKENS_LSB+:TOKEN_W]);
  assign return_sum_bypass = RETURN_SUM_W'(t5_entry_q.fields[TOKENS_LSB+:TOKEN_W])
                             + RETURN_SUM_W'(t4_op_q.fields[TOKENS_LSB+:TOKEN_W]);
  assign return_sum = return_bypass ? return_sum_bypass : return_sum_read;

  assign agent_match = hit && (hit_entry.agent.kind != AGK_NONE)
                       && (hit_entry.agent == t4_op_q.agent);

  // Eviction posts. The set is over its limit after this operation, with no
  // eviction bound other than the operation's own. The line operated on is
  // never named. The victim is taken from the round-robin pointer, which a
  // post leaves alone, so the operations until the post is bound name the
  // same line, and the slots take it once.
  logic                 evict_op;
  logic [     WAYS-1:0] own_mask;
  logic [     WAYS-1:0] bound_mask;
  logic [     WAYS-1:0] post_mask;
  logic [     WAYS-1:0] post_upper;
  logic [WAY_IDX_W-1:0] post_way;
  logic                 post_over;
  logic                 post_open;

  assign evict_op = evicting(t4_op_q.agent);

  always_comb begin
    own_mask = hit ? (WAYS'(1) << hit_way) : '0;
    for (int w = 0; w < WAYS; w++) begin
      bound_mask[w] = live(view[w].state) && evicting(view[w].agent) &&
          !(own_mask[w] && agent_match);
    end
    post_mask = evict_all_mask & ~own_mask;
    for (int w = 0; w < WAYS; w++) begin
      post_upper[w] = post_mask[w] && (32'(w) >= 32'(rr_q));
    end
    post_way = (post_upper != '0) ? lowest(post_upper) : lowest(post_mask);
  end

  assign post_over = ((t4_op_q.op == TOP_RELEASE) && agent_match && t4_op_q.free) ? over_far : over;
  assign post_open = (EVICT_COUNT != 0) && post_over && (bound_mask == '0) && (post_mask != '0);

  always_comb begin
    entry_t new_entry;
    logic   single;

    new_entry       = hit_entry;
    single          = 1'b0;
    replay_event    = 1'b0;
    rr_d            = rr_q;

    t5_write_d      = 1'b0;
    t5_whole_d      = 1'b0;
    t5_fence_d      = 1'b0;
    t5_way_d        = hit_way;
    t5_post_d       = 1'b0;
    t5_post_tag_d   = view[post_way].tag;
    t5_err_d        = 1'b0;
    t5_err_unc_d    = 1'b0;
    t5_err_way_d    = '0;
    t5_rsp_valid_d  = t4_valid_q;

    t5_rsp_d        = '0;
    t5_rsp_d.id     = t4_op_q.id;
    t5_rsp_d.tag    = t4_op_q.tag;
    t5_rsp_d.set    = t4_op_q.set;
    t5_rsp_d.status = TRS_POISON;

    if (!t4_valid_q) begin
      t5_rsp_valid_d = 1'b0;
    end else if (unc_mask != '0) begin
      // Fence the set: bad ways become fenced, the rest are written corrected
      t5_write_d   = 1'b1;
      t5_whole_d   = 1'b1;
      t5_fence_d   = 1'b1;
      t5_err_d     = 1'b1;
      t5_err_unc_d = 1'b1;
      t5_err_way_d = lowest(unc_mask);
    end else if (fenced) begin
      t5_rsp_d.status = TRS_POISON;
    end else if (corr_mask != '0 && !t4_op_q.replayed) begin
      // Write the set back as bypassed and replay the lookup
      t5_write_d     = 1'b1;
      t5_whole_d     = 1'b1;
      t5_err_d       = 1'b1;
      t5_err_way_d   = lowest(corr_mask);
      t5_rsp_valid_d = 1'b0;
      replay_event   = 1'b1;
    end else begin
      // A replay that finds the error again meets a bit the write-back cannot
      // repair. It goes on with the corrected set, so it cannot replay for ever.
      t5_err_d     = (corr_mask != '0);
      t5_err_way_d = lowest(corr_mask);
      unique case (t4_op_q.op)
        TOP_LOOKUP: begin
          t5_rsp_d.status = hit ? TRS_OK : TRS_MISS;
        end
        TOP_ACQUIRE: begin
          // An eviction whose victim was bound or has left is given the
          // set's next victim while the set is still over its limit. It is
          // named, not bound, to keep another way's write out of this stage.
          if (evict_op && !(hit && (hit_entry.agent.kind == AGK_NONE))) begin
            if (post_open) begin
              t5_rsp_d.status = TRS_SET_FULL;
              t5_rsp_d.tag    = view[post_way].tag;
            end else begin
              t5_rsp_d.status = hit ? TRS_BUSY : TRS_MISS;
            end
          end else if (hit && (hit_entry.agent.kind != AGK_NONE)) begin
            t5_rsp_d.status = TRS_BUSY;
          end else if (hit) begin
            t5_rsp_d.status = TRS_ACQUIRED;
            new_entry.agent = t4_op_q.agent;
            single          = 1'b1;
          end else if (free_mask != '0) begin
            t5_rsp_d.status  = TRS_ALLOCATED;
            new_entry.tag    = t4_op_q.tag;
            new_entry.state  = ALLOC_PENDING ? TST_PENDING : TST_VALID;
            new_entry.agent  = t4_op_q.agent;
            new_entry.fields = ALLOC_FIELDS;
            t5_way_d         = free_way;
            single           = 1'b1;
          end else if (evict_mask != '0) begin
            t5_rsp_d.status = TRS_SET_FULL;
            t5_rsp_d.tag    = view[victim_way].tag;
            t5_way_d        = victim_way;
            rr_d            = victim_way + 1'b1;
          end else begin
            t5_rsp_d.status = TRS_SET_BUSY;
          end
        end
        TOP_FILL: begin
          if (hit && (hit_entry.agent.kind != AGK_NONE)) begin
            t5_rsp_d.status = TRS_BUSY;
          end else if (hit) begin
            t5_rsp_d.status = TRS_ACQUIRED;
            new_entry.agent = t4_op_q.agent;
            single          = 1'b1;
          end else if (free_all_mask != '0) begin
            t5_rsp_d.status  = TRS_ALLOCATED;
            new_entry.tag    = t4_op_q.tag;
            new_entry.state  = ALLOC_PENDING ? TST_PENDING : TST_VALID;
            new_entry.agent  = t4_op_q.agent;
            new_entry.fields = ALLOC_FIELDS;
            t5_way_d         = fill_way;
            single           = 1'b1;
            if (at_limit && (victim_mask != '0)) begin
              t5_rsp_d.status = TRS_ALLOC_VICTIM;
              t5_rsp_d.tag    = view[victim_way].tag;
              rr_d            = victim_way + 1'b1;
            end else if (at_limit) begin
              t5_rsp_d.status = TRS_ALLOC_OVER;
            end
          end else if (victim_mask != '0) begin
            t5_rsp_d.status = TRS_SET_FULL;
            t5_rsp_d.tag    = view[victim_way].tag;
            t5_way_d        = victim_way;
            rr_d            = victim_way + 1'b1;
          end else begin
            t5_rsp_d.status = TRS_SET_BUSY;
          end
        end
        TOP_RETURN: begin
          if (!RETURN_EN) begin
            t5_rsp_d.status = TRS_NOT_BOUND;
          end else if (!hit) begin
            t5_rsp_d.status = TRS_MISS;
          end else if (hit_entry.agent.kind != AGK_NONE) begin
            t5_rsp_d.status = TRS_BUSY;
          end else if (return_sum > RETURN_SUM_W'(NUM_TOKENS)) begin
            t5_rsp_d.status = TRS_NOT_BOUND;
          end else if ((return_sum == RETURN_SUM_W'(NUM_TOKENS))
                       && !hit_entry.fields[PENDING_BIT]) begin
            t5_rsp_d.status = TRS_FREED;
            new_entry       = '0;
            single          = 1'b1;
          end else begin
            t5_rsp_d.status = TRS_OK;
            new_entry.fields[TOKENS_LSB+:TOKEN_W] = TOKEN_W'(return_sum);
            new_entry.fields[OWNER_BIT] = hit_entry.fields[OWNER_BIT] || t4_op_q.fields[OWNER_BIT];
            single = 1'b1;
          end
        end
        TOP_WRITE: begin
          if (agent_match) begin
            t5_rsp_d.status  = TRS_OK;
            new_entry.fields = t4_op_q.fields;
            single           = 1'b1;
          end else begin
            t5_rsp_d.status = TRS_NOT_BOUND;
          end
        end
        default: begin
          if (agent_match && t4_op_q.free) begin
            t5_rsp_d.status = TRS_FREED;
            new_entry       = '0;
            single          = 1'b1;
          end else if (agent_match) begin
            t5_rsp_d.status  = TRS_OK;
            new_entry.state  = TST_VALID;
            new_entry.agent  = '0;
            new_entry.fields = t4_op_q.fields;
            single           = 1'b1;
          end else begin
            t5_rsp_d.status = TRS_NOT_BOUND;
          end
        end
      endcase

      t5_post_d = post_open && !((t4_op_q.op == TOP_ACQUIRE) && evict_op)
                  && (t5_rsp_d.status != TRS_SET_FULL) && (t5_rsp_d.status != TRS_ALLOC_VICTIM);
    end

    // Set registered for the write and the bypass
    t5_entry_d = new_entry;
    t5_data_d  = view;
    t5_wmask_d = '0;
    if (t5_fence_d) begin
      for (int w = 0; w < WAYS; w++) begin
        if (unc_mask[w]) begin
          t5_data_d[w] = FENCE_ENTRY;
        end
      end
    end
    if (t5_whole_d) begin
      t5_wmask_d = '1;
    end else if (single) begin
      t5_write_d           = 1'b1;
      t5_data_d[t5_way_d]  = new_entry;
      t5_wmask_d[t5_way_d] = 1'b1;
    end

    // Entry reported with the status
    unique case (t5_rsp_d.status)
      TRS_OK, TRS_ACQUIRED, TRS_ALLOCATED, TRS_ALLOC_OVER, TRS_BUSY, TRS_FREED: begin
        t5_rsp_d.way    = t5_way_d;
        t5_rsp_d.state  = new_entry.state;
        t5_rsp_d.agent  = new_entry.agent;
        t5_rsp_d.fields = new_entry.fields;
      end
      TRS_SET_FULL, TRS_ALLOC_VICTIM: begin
        // An eviction's next victim reports only its line
        t5_rsp_d.way    = victim_way;
        t5_rsp_d.state  = view[victim_way].state;
        t5_rsp_d.agent  = view[victim_way].agent;
        t5_rsp_d.fields = view[victim_way].fields;
      end
      TRS_NOT_BOUND: begin
        if (hit) begin
          t5_rsp_d.way    = hit_way;
          t5_rsp_d.state  = hit_entry.state;
          t5_rsp_d.agent  = hit_entry.agent;
          t5_rsp_d.fields = hit_entry.fields;
        end
      end
      default: begin
      end
    endcase
  end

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
  `TSY_ASSERT_IF(a_one_way_per_line,
                 t3_valid_q && (t4_corr_d == '0) && (t4_unc_d == '0) && !t4_fenced_d,
                 $onehot0(t3_hit), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pending_names_agent, t5_writing && !t5_whole_q,
                 (t5_entry_q.state != TST_PENDING) || (t5_entry_q.agent.kind != AGK_NONE), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_single_write_own_line, t5_writing && !t5_whole_q, !live(t5_entry_q.state
                 ) || (t5_entry_q.tag == t5_tag_q), clk_i, rst_ni)
  `TSY_ASSERT(a_post_unbound, !post_valid_o || (EVICT_COUNT != 0), clk_i, rst_ni)
  `TSY_COVER(
      c_evict_next_victim,
      t4_valid_q && evict_op && (t4_op_q.op == TOP_ACQUIRE) && post_open && !(hit && (hit_entry.agent.kind == AGK_NONE)),
      clk_i, rst_ni)
  `TSY_COVER(c_evict_post, post_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_replay_per_error, replay_event, !t4_op_q.replayed, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_no_issue_in_sweep, sweeping_q, !issue_valid && (req_ready_o == '0), clk_i,
                 rst_ni)
  `TSY_ASSERT(a_known_valids, !$isunknown({t1_valid_q, t2_valid_q, t3_valid_q, t4_valid_q,
                                           t5_valid_q}), clk_i, rst_ni)

endmodule
