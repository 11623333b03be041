// =============================================================================
// tsy_hfilter.sv : home token filter
// =============================================================================

`include "tsy_assert.svh"

module tsy_hfilter
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
#(
    parameter  int unsigned LINES     = HF_LINES,
    parameter  int unsigned WAYS      = HF_WAYS,
    parameter  int unsigned BANKS     = HF_BANKS,
    parameter  int unsigned NUM_REQ   = HF_NUM_REQ,
    parameter  int unsigned RSP_DEPTH = HF_RSP_DEPTH,
    localparam int unsigned WAY_IDX_W = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Low while the sets are cleared after reset
    output logic ready_o,

    input  logic        [NUM_REQ-1:0] req_valid_i,
    output logic        [NUM_REQ-1:0] req_ready_o,
    input  tsy_hf_req_t [NUM_REQ-1:0] req_i,

    output logic        [NUM_REQ-1:0] rsp_valid_o,
    input  logic        [NUM_REQ-1:0] rsp_ready_i,
    output tsy_hf_rsp_t [NUM_REQ-1:0] rsp_o,

    // Banked intake port, indexed by the bank of tag_bank
    input  logic        [BANKS-1:0] hf_ik_req_valid_i,
    output logic        [BANKS-1:0] hf_ik_req_ready_o,
    input  tsy_hf_req_t [BANKS-1:0] hf_ik_req_i,

    output logic        [BANKS-1:0] hf_ik_rsp_valid_o,
    input  logic        [BANKS-1:0] hf_ik_rsp_ready_i,
    output tsy_hf_rsp_t [BANKS-1:0] hf_ik_rsp_o,

    output tsy_tag_err_t err_o,

    // Ways freed: a return of the last token, a release that frees, a recall's end
    output tsy_tag_freed_t [BANKS-1:0] freed_o
);

  logic            [WAY_IDX_W:0]                  way_limit;
  tsy_tag_op_e     [NUM_REQ-1:0]                  req_op;
  logic            [NUM_REQ-1:0][LINE_ADDR_W-1:0] req_addr;
  logic            [NUM_REQ-1:0][   TAG_ID_W-1:0] req_id;
  tsy_agent_t      [NUM_REQ-1:0]                  req_agent;
  logic            [NUM_REQ-1:0][HF_FIELDS_W-1:0] req_fields;
  logic            [NUM_REQ-1:0]                  req_free;
  tsy_tag_status_e [NUM_REQ-1:0]                  rsp_status;
  logic            [NUM_REQ-1:0][   TAG_ID_W-1:0] rsp_id;
  logic            [NUM_REQ-1:0][LINE_ADDR_W-1:0] rsp_addr;
  logic            [NUM_REQ-1:0][  TAG_WAY_W-1:0] rsp_way;
  tsy_tag_state_e  [NUM_REQ-1:0]                  rsp_state;
  tsy_agent_t      [NUM_REQ-1:0]                  rsp_agent;
  logic            [NUM_REQ-1:0][HF_FIELDS_W-1:0] rsp_fields;
  tsy_tag_op_e     [  BANKS-1:0]                  ik_req_op;
  logic            [  BANKS-1:0][LINE_ADDR_W-1:0] ik_req_addr;
  logic            [  BANKS-1:0][   TAG_ID_W-1:0] ik_req_id;
  tsy_agent_t      [  BANKS-1:0]                  ik_req_agent;
  logic            [  BANKS-1:0][HF_FIELDS_W-1:0] ik_req_fields;
  logic            [  BANKS-1:0]                  ik_req_free;
  tsy_tag_status_e [  BANKS-1:0]                  ik_rsp_status;
  logic            [  BANKS-1:0][   TAG_ID_W-1:0] ik_rsp_id;
  logic            [  BANKS-1:0][LINE_ADDR_W-1:0] ik_rsp_addr;
  logic            [  BANKS-1:0][  TAG_WAY_W-1:0] ik_rsp_way;
  tsy_tag_state_e  [  BANKS-1:0]                  ik_rsp_state;
  tsy_agent_t      [  BANKS-1:0]                  ik_rsp_agent;
  logic            [  BANKS-1:0][HF_FIELDS_W-1:0] ik_rsp_fields;

  // Every way of a filter set is open to allocation
  assign way_limit = (WAY_IDX_W + 1)'(WAYS);

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_port
    assign req_op[p]       = req_i[p].op;
    assign req_addr[p]     = req_i[p].addr;
    assign req_id[p]       = req_i[p].id;
    assign req_agent[p]    = req_i[p].agent;
    assign req_fields[p]   = req_i[p].fields;
    assign req_free[p]     = hf_frees(req_i[p].fields.tokens, req_i[p].fields.write_pending);

    assign rsp_o[p].status = rsp_status[p];
    assign rsp_o[p].id     = rsp_id[p];
    assign rsp_o[p].addr   = rsp_addr[p];
    assign rsp_o[p].way    = rsp_way[p];
    assign rsp_o[p].state  = rsp_state[p];
    assign rsp_o[p].agent  = rsp_agent[p];
    assign rsp_o[p].fields = tsy_hf_fields_t'(rsp_fields[p]);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_intake
    assign ik_req_op[b] = hf_ik_req_i[b].op;
    assign ik_req_addr[b] = hf_ik_req_i[b].addr;
    assign ik_req_id[b] = hf_ik_req_i[b].id;
    assign ik_req_agent[b] = hf_ik_req_i[b].agent;
    assign ik_req_fields[b] = hf_ik_req_i[b].fields;
    assign ik_req_free[b] = hf_frees(
        hf_ik_req_i[b].fields.tokens, hf_ik_req_i[b].fields.write_pending
    );

    assign hf_ik_rsp_o[b].status = ik_rsp_status[b];
    assign hf_ik_rsp_o[b].id = ik_rsp_id[b];
    assign hf_ik_rsp_o[b].addr = ik_rsp_addr[b];
    assign hf_ik_rsp_o[b].way = ik_rsp_way[b];
    assign hf_ik_rsp_o[b].state = ik_rsp_state[b];
    assign hf_ik_rsp_o[b].agent = ik_rsp_agent[b];
    assign hf_ik_rsp_o[b].fields = tsy_hf_fields_t'(ik_rsp_fields[b]);
  end

  logic                   post_valid;
  logic [LINE_ADDR_W-1:0] post_addr;

  tsy_tag_array #(
      .LINES        (LINES),
      .WAYS         (WAYS),
      .BANKS        (BANKS),
      .FIELDS_W     (HF_FIELDS_W),
      .NUM_REQ      (NUM_REQ),
      .RSP_DEPTH    (RSP_DEPTH),
      .ALLOC_PENDING(1'b0),
      .ALLOC_FIELDS (HF_ALLOC_FIELDS),
      .RETURN_EN    (1'b1),
      .TOKENS_LSB   (HF_TOKENS_LSB),
      .OWNER_BIT    (HF_OWNER_BIT),
      .PENDING_BIT  (HF_PENDING_BIT),
      .UNC_CODE     (ERR_CODE_HF_UNCORRECTED)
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
      .ik_req_valid_i (hf_ik_req_valid_i),
      .ik_req_ready_o (hf_ik_req_ready_o),
      .ik_req_op_i    (ik_req_op),
      .ik_req_addr_i  (ik_req_addr),
      .ik_req_id_i    (ik_req_id),
      .ik_req_agent_i (ik_req_agent),
      .ik_req_fields_i(ik_req_fields),
      .ik_req_free_i  (ik_req_free),
      .ik_rsp_valid_o (hf_ik_rsp_valid_o),
      .ik_rsp_ready_i (hf_ik_rsp_ready_i),
      .ik_rsp_status_o(ik_rsp_status),
      .ik_rsp_id_o    (ik_rsp_id),
      .ik_rsp_addr_o  (ik_rsp_addr),
      .ik_rsp_way_o   (ik_rsp_way),
      .ik_rsp_state_o (ik_rsp_state),
      .ik_rsp_agent_o (ik_rsp_agent),
      .ik_rsp_fields_o(ik_rsp_fields),
      .post_valid_o   (post_valid),
      .post_addr_o    (post_addr),
      .err_o          (err_o),
      .freed_o        (freed_o)
  );

  // The filter binds no evictions, so it never posts a victim
  logic unused_post;

  assign unused_post = ^{post_valid, post_addr};

  for (genvar b = 0; b < BANKS; b++) begin : g_intake_assert
    `TSY_ASSERT_IF(a_intake_tokens_in_range, hf_ik_req_valid_i[b],
                   32'(hf_ik_req_i[b].fields.tokens) <= NUM_TOKENS, clk_i, rst_ni)
    `TSY_ASSERT_IF(a_intake_rsp_known, hf_ik_rsp_valid_o[b], !$isunknown(hf_ik_rsp_o[b]), clk_i,
                   rst_ni)
    `TSY_ASSERT(a_freed_known, !$isunknown(freed_o[b].valid), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_freed_bank, freed_o[b].valid, freed_o[b].bank == TAG_BANK_W'(b), clk_i, rst_ni)
  end

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_assert
    `TSY_ASSERT_IF(a_tokens_in_range, req_valid_i[p], 32'(req_i[p].fields.tokens) <= NUM_TOKENS,
                   clk_i, rst_ni)
    `TSY_ASSERT_IF(a_rsp_known, rsp_valid_o[p], !$isunknown(rsp_o[p]), clk_i, rst_ni)
  end

endmodule
