// =============================================================================
// fv_tag_bank.sv : proof harness of the tag bank and its checker
// =============================================================================

module fv_tag_bank
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned SETS       = 2,
    parameter  int unsigned WAYS       = 2,
    parameter  int unsigned LINE_TAG_W = 2,
    // Room for the home filter's tokens, owner and write-pending bits
    parameter  int unsigned FIELDS_W   = 6,
    parameter  int unsigned NUM_REQ    = 2,
    parameter  int unsigned RSP_DEPTH  = 2,
    // Agents differ in kind and in the low index bits only
    parameter  int unsigned AGENT_BITS = 1,
    localparam int unsigned SET_IDX_W  = $clog2(SETS),
    localparam int unsigned WAY_IDX_W  = $clog2(WAYS),
    // Stored word of one way: tag, state, agent and fields, and SECDED bits
    localparam int unsigned ENTRY_W    = LINE_TAG_W + 2 + 2 + AGENT_IDX_W + FIELDS_W,
    localparam int unsigned WORD_W     = ENTRY_W + tsy_secded_pkg::check_bits(ENTRY_W)
) (
    input logic clk_i,

    // Requesters, free
    input logic        [WAY_IDX_W:0]                   way_limit_i,
    input logic        [  NUM_REQ-1:0]                 req_valid_i,
    input tsy_tag_op_e [  NUM_REQ-1:0]                 req_op_i,
    input logic        [  NUM_REQ-1:0][LINE_TAG_W-1:0] req_tag_i,
    input logic        [  NUM_REQ-1:0][ SET_IDX_W-1:0] req_set_i,
    input logic        [  NUM_REQ-1:0][           1:0] req_kind_i,
    input logic        [  NUM_REQ-1:0][AGENT_BITS-1:0] req_index_i,
    input logic        [  NUM_REQ-1:0][  FIELDS_W-1:0] req_fields_i,
    input logic        [  NUM_REQ-1:0]                 req_free_i,
    input logic        [  NUM_REQ-1:0]                 rsp_ready_i,

    // Read upsets of each way
    input logic [WAYS-1:0][WORD_W-1:0] upset_i
);

  // ===========================================================================
  // Configurations
  // ===========================================================================

  // Token cache form by default; FV_HOME_FILTER gives the home filter form,
  // with valid allocations of eight tokens and the token return
`ifdef FV_HOME_FILTER
  localparam bit ALLOC_PENDING = 1'b0;
  localparam logic [FIELDS_W-1:0] ALLOC_FIELDS = FIELDS_W'(6'b1000_1_0);
  localparam bit RETURN_EN = 1'b1;
`else
  localparam bit ALLOC_PENDING = 1'b1;
  localparam logic [FIELDS_W-1:0] ALLOC_FIELDS = '0;
  localparam bit RETURN_EN = 1'b0;
`endif

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The way limit is chosen freely in the reset cycle and kept
  logic [WAY_IDX_W:0] way_limit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      way_limit_q <= way_limit_i;
    end
  end

  // ===========================================================================
  // Bank under proof
  // ===========================================================================

  tsy_agent_t      [NUM_REQ-1:0]                 req_agent;
  logic            [NUM_REQ-1:0]                 req_ready;
  logic            [NUM_REQ-1:0]                 rsp_valid;
  tsy_tag_status_e [NUM_REQ-1:0]                 rsp_status;
  logic            [NUM_REQ-1:0][  TAG_ID_W-1:0] rsp_id;
  logic            [NUM_REQ-1:0][LINE_TAG_W-1:0] rsp_tag;
  logic            [NUM_REQ-1:0][ SET_IDX_W-1:0] rsp_set;
  logic            [NUM_REQ-1:0][ WAY_IDX_W-1:0] rsp_way;
  tsy_tag_state_e  [NUM_REQ-1:0]                 rsp_state;
  tsy_agent_t      [NUM_REQ-1:0]                 rsp_agent;
  logic            [NUM_REQ-1:0][  FIELDS_W-1:0] rsp_fields;
  logic                                          ready;
  logic                                          err_valid;
  logic                                          err_uncorrected;
  logic            [ SET_IDX_W-1:0]              err_set;
  logic            [ WAY_IDX_W-1:0]              err_way;
  logic            [LINE_TAG_W-1:0]              err_tag;

  // Every requester names itself and sends defined operations
  for (genvar p = 0; p < NUM_REQ; p++) begin : gen_agent
    assign req_agent[p].kind  = tsy_agent_kind_e'(req_kind_i[p]);
    assign req_agent[p].index = AGENT_IDX_W'(req_index_i[p]);

    always_comb begin
      f_agent_named : assume (req_kind_i[p] != AGK_NONE);
      f_op_defined : assume (req_op_i[p] <= TOP_RETURN);
    end
  end

  tsy_tag_bank #(
      .SETS         (SETS),
      .WAYS         (WAYS),
      .LINE_TAG_W   (LINE_TAG_W),
      .FIELDS_W     (FIELDS_W),
      .NUM_REQ      (NUM_REQ),
      .RSP_DEPTH    (RSP_DEPTH),
      .ALLOC_PENDING(ALLOC_PENDING),
      .ALLOC_FIELDS (ALLOC_FIELDS),
      .RETURN_EN    (RETURN_EN)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ready_o          (ready),
      .way_limit_i      (way_limit_q),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_op_i         (req_op_i),
      .req_tag_i        (req_tag_i),
      .req_set_i        (req_set_i),
      .req_agent_i      (req_agent),
      .req_id_i         ('0),
      .req_fields_i     (req_fields_i),
      .req_free_i       (req_free_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_status_o     (rsp_status),
      .rsp_id_o         (rsp_id),
      .rsp_tag_o        (rsp_tag),
      .rsp_set_o        (rsp_set),
      .rsp_way_o        (rsp_way),
      .rsp_state_o      (rsp_state),
      .rsp_agent_o      (rsp_agent),
      .rsp_fields_o     (rsp_fields),
      .err_valid_o      (err_valid),
      .err_uncorrected_o(err_uncorrected),
      .err_set_o        (err_set),
      .err_way_o        (err_way),
      .err_tag_o        (err_tag)
  );

  // Upsets reach the array model through its own free net
  for (genvar w = 0; w < WAYS; w++) begin : gen_upset
    assign dut.g_way[w].u_ram.upset_free = upset_i[w];
  end

  // ===========================================================================
  // Checker of the simulation testbench
  // ===========================================================================

  logic done;

  assign done = dut.t5_valid_q && dut.t5_rsp_valid_q;

  tb_tag_bank_check #(
      .SETS         (SETS),
      .WAYS         (WAYS),
      .LINE_TAG_W   (LINE_TAG_W),
      .FIELDS_W     (FIELDS_W),
      .ALLOC_PENDING(ALLOC_PENDING),
      .ALLOC_FIELDS (ALLOC_FIELDS),
      .RETURN_EN    (RETURN_EN)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .way_limit_i      (way_limit_q),
      .stage4_op_i      (dut.t4_op_q.op),
      .stage4_agent_i   (dut.t4_op_q.agent),
      .stage4_fields_i  (dut.t4_op_q.fields),
      .stage4_free_i    (dut.t4_op_q.free),
      .done_i           (done),
      .done_set_i       (dut.t5_set_q),
      .done_tag_i       (dut.t5_tag_q),
      .done_status_i    (dut.t5_rsp_q.status),
      .done_way_i       (dut.t5_rsp_q.way),
      .done_state_i     (dut.t5_rsp_q.state),
      .done_agent_i     (dut.t5_rsp_q.agent),
      .done_fields_i    (dut.t5_rsp_q.fields),
      .done_rsp_tag_i   (dut.t5_rsp_q.tag),
      .err_valid_i      (err_valid),
      .err_uncorrected_i(err_uncorrected),
      .err_set_i        (err_set)
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic done_replayed_q;

  always_ff @(posedge clk_i) begin
    done_replayed_q <= dut.t4_op_q.replayed;
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_replay : cover (dut.replay_event);
      c_bypass_hit : cover (u_check.checked && u_check.hit && dut.t4_bypass);
      c_line_after_replay : cover (u_check.checked && u_check.hit && done_replayed_q);
`ifdef FV_HOME_FILTER
      c_return_ok : cover (u_check.checked && (u_check.op_q == TOP_RETURN)
                           && (dut.t5_rsp_q.status == TRS_OK));
      c_return_freed : cover (u_check.checked && (u_check.op_q == TOP_RETURN)
                              && (dut.t5_rsp_q.status == TRS_FREED));
      c_return_busy : cover (u_check.checked && (u_check.op_q == TOP_RETURN)
                             && (dut.t5_rsp_q.status == TRS_BUSY));
      c_return_past_eight : cover (u_check.checked && (u_check.op_q == TOP_RETURN)
                                   && (dut.t5_rsp_q.status == TRS_NOT_BOUND));
`else
      c_set_full : cover (u_check.checked && (dut.t5_rsp_q.status == TRS_SET_FULL));
      c_alloc_victim : cover (u_check.checked && (dut.t5_rsp_q.status == TRS_ALLOC_VICTIM));
`endif
    end
  end

endmodule
