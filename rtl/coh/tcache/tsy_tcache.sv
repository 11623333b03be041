// =============================================================================
// tsy_tcache.sv : socket token cache
// =============================================================================

`include "tsy_assert.svh"

module tsy_tcache
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
#(
    parameter  int unsigned LINES     = TC_LINES,
    parameter  int unsigned WAYS      = TC_WAYS,
    parameter  int unsigned BANKS     = TC_BANKS,
    parameter  int unsigned NUM_REQ   = TC_NUM_REQ,
    parameter  int unsigned RSP_DEPTH = TC_RSP_DEPTH,
    localparam int unsigned WAY_IDX_W = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Low while the sets are cleared after reset
    output logic ready_o,

    // TC_WAY_LIMIT.WAYS
    input logic [TC_WAY_LIMIT_W-1:0] way_limit_i,

    input  logic        [NUM_REQ-1:0] req_valid_i,
    output logic        [NUM_REQ-1:0] req_ready_o,
    input  tsy_tc_req_t [NUM_REQ-1:0] req_i,

    output logic        [NUM_REQ-1:0] rsp_valid_o,
    input  logic        [NUM_REQ-1:0] rsp_ready_i,
    output tsy_tc_rsp_t [NUM_REQ-1:0] rsp_o,

    // Banked intake port, indexed by the bank of tag_bank
    input  logic        [BANKS-1:0] tc_ik_req_valid_i,
    output logic        [BANKS-1:0] tc_ik_req_ready_o,
    input  tsy_tc_req_t [BANKS-1:0] tc_ik_req_i,

    output logic        [BANKS-1:0] tc_ik_rsp_valid_o,
    input  logic        [BANKS-1:0] tc_ik_rsp_ready_i,
    output tsy_tc_rsp_t [BANKS-1:0] tc_ik_rsp_o,

    // Victims of sets over the way limit with no eviction bound
    output logic                   post_valid_o,
    output logic [LINE_ADDR_W-1:0] post_addr_o,

    // Ways freed, one event a bank
    output tsy_tag_freed_t [BANKS-1:0] freed_o,

    output tsy_tag_err_t err_o
);

  logic            [WAY_IDX_W:0]                  way_limit;
  tsy_tag_op_e     [NUM_REQ-1:0]                  req_op;
  logic            [NUM_REQ-1:0][LINE_ADDR_W-1:0] req_addr;
  logic            [NUM_REQ-1:0][   TAG_ID_W-1:0] req_id;
  tsy_agent_t      [NUM_REQ-1:0]                  req_agent;
  logic            [NUM_REQ-1:0][TC_FIELDS_W-1:0] req_fields;
  logic            [NUM_REQ-1:0]                  req_free;
  tsy_tag_status_e [NUM_REQ-1:0]                  rsp_status;
  logic            [NUM_REQ-1:0][   TAG_ID_W-1:0] rsp_id;
  logic            [NUM_REQ-1:0][LINE_ADDR_W-1:0] rsp_addr;
  logic            [NUM_REQ-1:0][  TAG_WAY_W-1:0] rsp_way;
  tsy_tag_state_e  [NUM_REQ-1:0]                  rsp_state;
  tsy_agent_t      [NUM_REQ-1:0]                  rsp_agent;
  logic            [NUM_REQ-1:0][TC_FIELDS_W-1:0] rsp_fields;
  tsy_tag_op_e     [  BANKS-1:0]                  ik_req_op;
  logic            [  BANKS-1:0][LINE_ADDR_W-1:0] ik_req_addr;
  logic            [  BANKS-1:0][   TAG_ID_W-1:0] ik_req_id;
  tsy_agent_t      [  BANKS-1:0]                  ik_req_agent;
  logic            [  BANKS-1:0][TC_FIELDS_W-1:0] ik_req_fields;
  logic            [  BANKS-1:0]                  ik_req_free;
  tsy_tag_status_e [  BANKS-1:0]                  ik_rsp_status;
  logic            [  BANKS-1:0][   TAG_ID_W-1:0] ik_rsp_id;
  logic            [  BANKS-1:0][LINE_ADDR_W-1:0] ik_rsp_addr;
  logic            [  BANKS-1:0][  TAG_WAY_W-1:0] ik_rsp_way;
  tsy_tag_state_e  [  BANKS-1:0]                  ik_rsp_state;
  tsy_agent_t      [  BANKS-1:0]                  ik_rsp_agent;
  logic            [  BANKS-1:0][TC_FIELDS_W-1:0] ik_rsp_fields;

  assign way_limit = (32'(way_limit_i) > WAYS) ? (WAY_IDX_W + 1)'(WAYS)
                                               : (WAY_IDX_W + 1)'(way_limit_i);

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_port
    assign req_op[p]       = req_i[p].op;
    assign req_addr[p]     = req_i[p].addr;
    assign req_id[p]       = req_i[p].id;
    assign req_agent[p]    = req_i[p].agent;
    assign req_fields[p]   = req_i[p].fields;
    assign req_free[p]     = tc_frees(req_i[p].fields.tokens, req_i[p].fields.presence);

    assign rsp_o[p].status = rsp_status[p];
    assign rsp_o[p].id     = rsp_id[p];
    assign rsp_o[p].addr   = rsp_addr[p];
    assign rsp_o[p].way    = rsp_way[p];
    assign rsp_o[p].state  = rsp_state[p];
    assign rsp_o[p].agent  = rsp_agent[p];
    assign rsp_o[p].fields = tsy_tc_fields_t'(rsp_fields[p]);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_intake
    assign ik_req_op[b] = tc_ik_req_i[b].op;
    assign ik_req_addr[b] = tc_ik_req_i[b].addr;
    assign ik_req_id[b] = tc_ik_req_i[b].id;
    assign ik_req_agent[b] = tc_ik_req_i[b].agent;
    assign ik_req_fields[b] = tc_ik_req_i[b].fields;
    assign ik_req_free[b] = tc_frees(tc_ik_req_i[b].fields.tokens, tc_ik_req_i[b].fields.presence);

    assign tc_ik_rsp_o[b].status = ik_rsp_status[b];
    assign tc_ik_rsp_o[b].id = ik_rsp_id[b];
    assign tc_ik_rsp_o[b].addr = ik_rsp_addr[b];
    assign tc_ik_rsp_o[b].way = ik_rsp_way[b];
    assign tc_ik_rsp_o[b].state = ik_rsp_state[b];
    assign tc_ik_rsp_o[b].agent = ik_rsp_agent[b];
    assign tc_ik_rsp_o[b].fields = tsy_tc_fields_t'(ik_rsp_fields[b]);
  end

  tsy_tag_array #(
      .LINES        (LINES),
      .WAYS         (WAYS),
      .BANKS        (BANKS),
      .FIELDS_W     (TC_FIELDS_W),
      .NUM_REQ      (NUM_REQ),
      .RSP_DEPTH    (RSP_DEPTH),
      .ALLOC_PENDING(1'b1),
      .ALLOC_FIELDS ('0),
      .UNC_CODE     (ERR_CODE_TC_UNCORRECTED),
      .EVICT_BASE   (TC_EVICT_AGENT_BASE),
      .EVICT_COUNT  (TC_EVICT_AGENTS)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready_o),
      .way_limit_i    (way_limit),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready_o),
      .req_op_i       (req_op),
      .req_addr_i     (req_addr),
      .req_id_i       (req_id),
      .req_agent_i    (req_agent),
      .req_fields_i   (req_fields),
      .req_free_i     (req_free),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_status_o   (rsp_status),
      .rsp_id_o       (rsp_id),
      .rsp_addr_o     (rsp_addr),
      .rsp_way_o      (rsp_way),
      .rsp_state_o    (rsp_state),
      .rsp_agent_o    (rsp_agent),
      .rsp_fields_o   (rsp_fields),
      .ik_req_valid_i (tc_ik_req_valid_i),
      .ik_req_ready_o (tc_ik_req_ready_o),
      .ik_req_op_i    (ik_req_op),
      .ik_req_addr_i  (ik_req_addr),
      .ik_req_id_i    (ik_req_id),
      .ik_req_agent_i (ik_req_agent),
      .ik_req_fields_i(ik_req_fields),
      .ik_req_free_i  (ik_req_free),
      .ik_rsp_valid_o (tc_ik_rsp_valid_o),
      .ik_rsp_ready_i (tc_ik_rsp_ready_i),
      .ik_rsp_status_o(ik_rsp_status),
      .ik_rsp_id_o    (ik_rsp_id),
      .ik_rsp_addr_o  (ik_rsp_addr),
      .ik_rsp_way_o   (ik_rsp_way),
      .ik_rsp_state_o (ik_rsp_state),
      .ik_rsp_agent_o (ik_rsp_agent),
      .ik_rsp_fields_o(ik_rsp_fields),
      .post_valid_o   (post_valid_o),
      .post_addr_o    (post_addr_o),
      .err_o          (err_o),
      .freed_o        (freed_o)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_intake_assert
    `TSY_ASSERT_IF(a_intake_tokens_in_range, tc_ik_req_valid_i[b],
                   32'(tc_ik_req_i[b].fields.tokens) <= NUM_TOKENS, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_intake_rsp_known, tc_ik_rsp_valid_o[b], !$isunknown(tc_ik_rsp_o[b]), clk_i,
                   rst_ni)
  end

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_assert
    `TSY_ASSERT_IF(a_tokens_in_range, req_valid_i[p], 32'(req_i[p].fields.tokens) <= NUM_TOKENS,
                   clk_i, rst_ni)
    `TSY_ASSERT_IF(a_rsp_known, rsp_valid_o[p], !$isunknown(rsp_o[p]), clk_i, rst_ni)
  end

endmodule
