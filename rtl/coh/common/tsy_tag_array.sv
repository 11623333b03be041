// =============================================================================
// tsy_tag_array.sv : banked tag array with per-requester streams
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_array
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned                      LINES         = 32768,
    parameter  int unsigned                      WAYS          = 16,
    parameter  int unsigned                      BANKS         = 8,
    parameter  int unsigned                      FIELDS_W      = 27,
    parameter  int unsigned                      NUM_REQ       = 4,
    parameter  int unsigned                      RSP_DEPTH     = 4,
    parameter  int unsigned                      QUEUE_DEPTH   = 2,
    parameter  bit                               ALLOC_PENDING = 1'b1,
    parameter  logic        [      FIELDS_W-1:0] ALLOC_FIELDS  = '0,
    parameter  bit                               RETURN_EN     = 1'b0,
    parameter  int unsigned                      TOKENS_LSB    = 2,
    parameter  int unsigned                      OWNER_BIT     = 1,
    parameter  int unsigned                      PENDING_BIT   = 0,
    parameter  logic        [TAG_ERR_CODE_W-1:0] UNC_CODE      = ERR_CODE_TAG_CORRECTED,
    parameter  int unsigned                      EVICT_BASE    = 0,
    parameter  int unsigned                      EVICT_COUNT   = 0,
    localparam int unsigned                      SETS          = LINES / WAYS / BANKS,
    localparam int unsigned                      BANK_W        = tag_bank_w(BANKS),
    localparam int unsigned                      SET_IDX_W     = tag_set_w(LINES, WAYS, BANKS),
    localparam int unsigned                      WAY_IDX_W     = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic ready_o,

    input logic [WAY_IDX_W:0] way_limit_i,

    input  logic        [NUM_REQ-1:0]                  req_valid_i,
    output logic        [NUM_REQ-1:0]                  req_ready_o,
    input  tsy_tag_op_e [NUM_REQ-1:0]                  req_op_i,
    input  logic        [NUM_REQ-1:0][LINE_ADDR_W-1:0] req_addr_i,
    input  logic        [NUM_REQ-1:0][   TAG_ID_W-1:0] req_id_i,
    input  tsy_agent_t  [NUM_REQ-1:0]                  req_agent_i,
    input  logic        [NUM_REQ-1:0][   FIELDS_W-1:0] req_fields_i,
    input  logic        [NUM_REQ-1:0]                  req_free_i,

    output logic            [NUM_REQ-1:0]                  rsp_valid_o,
    input  logic            [NUM_REQ-1:0]                  rsp_ready_i,
    output tsy_tag_status_e [NUM_REQ-1:0]                  rsp_status_o,
    output logic            [NUM_REQ-1:0][   TAG_ID_W-1:0] rsp_id_o,
    output logic            [NUM_REQ-1:0][LINE_ADDR_W-1:0] rsp_addr_o,
    output logic            [NUM_REQ-1:0][  TAG_WAY_W-1:0] rsp_way_o,
    output tsy_tag_state_e  [NUM_REQ-1:0]                  rsp_state_o,
    output tsy_agent_t      [NUM_REQ-1:0]                  rsp_agent_o,
    output logic            [NUM_REQ-1:0][   FIELDS_W-1:0] rsp_fields_o,

    // Banked intake port, one stream each way per bank
    input  logic        [BANKS-1:0]                  ik_req_valid_i,
    output logic        [BANKS-1:0]                  ik_req_ready_o,
    input  tsy_tag_op_e [BANKS-1:0]                  ik_req_op_i,
    input  logic        [BANKS-1:0][LINE_ADDR_W-1:0] ik_req_addr_i,
    input  logic        [BANKS-1:0][   TAG_ID_W-1:0] ik_req_id_i,
    input  tsy_agent_t  [BANKS-1:0]                  ik_req_agent_i,
    input  logic        [BANKS-1:0][   FIELDS_W-1:0] ik_req_fields_i,
    input  logic        [BANKS-1:0]                  ik_req_free_i,

    output logic            [BANKS-1:0]                  ik_rsp_valid_o,
    input  logic            [BANKS-1:0]                  ik_rsp_ready_i,
    output tsy_tag_status_e [BANKS-1:0]                  ik_rsp_status_o,
    output logic            [BANKS-1:0][   TAG_ID_W-1:0] ik_rsp_id_o,
    output logic            [BANKS-1:0][LINE_ADDR_W-1:0] ik_rsp_addr_o,
    output logic            [BANKS-1:0][  TAG_WAY_W-1:0] ik_rsp_way_o,
    output tsy_tag_state_e  [BANKS-1:0]                  ik_rsp_state_o,
    output tsy_agent_t      [BANKS-1:0]                  ik_rsp_agent_o,
    output logic            [BANKS-1:0][   FIELDS_W-1:0] ik_rsp_fields_o,

    // Victims of sets over their way limit, one a cycle
    output logic                   post_valid_o,
    output logic [LINE_ADDR_W-1:0] post_addr_o,

    output tsy_tag_err_t err_o,

    // Ways freed, one event a bank
    output tsy_tag_freed_t [BANKS-1:0] freed_o
);

  localparam int unsigned LINE_TAG_W = LINE_ADDR_W - BANK_W - SET_IDX_W;

  // Bank ports: the requester ports, then the intake port of the bank
  localparam int unsigned BANK_PORTS = NUM_REQ + 1;
  localparam int unsigned INTAKE = NUM_REQ;

  // ===========================================================================
  // Line address split
  // ===========================================================================

  function automatic logic [LINE_ADDR_W-1:0] addr_of(
      logic [LINE_TAG_W-1:0] tag, logic [SET_IDX_W-1:0] set, logic [BANK_W-1:0] bank);
    return {tag, set, bank ^ tag[BANK_W-1:0]};
  endfunction

  logic [NUM_REQ-1:0][    BANK_W-1:0] req_bank;
  logic [NUM_REQ-1:0][ SET_IDX_W-1:0] req_set;
  logic [NUM_REQ-1:0][LINE_TAG_W-1:0] req_tag;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_split
    assign req_bank[p] = BANK_W'(tag_bank(req_addr_i[p], BANK_W, SET_IDX_W));
    assign req_set[p]  = req_addr_i[p][BANK_W+:SET_IDX_W];
    assign req_tag[p]  = req_addr_i[p][LINE_ADDR_W-1:BANK_W+SET_IDX_W];
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic            [BANKS-1:0]                                 bank_ready;
  logic            [BANKS-1:0][BANK_PORTS-1:0]                 bank_req_valid;
  logic            [BANKS-1:0][BANK_PORTS-1:0]                 bank_req_ready;
  logic            [BANKS-1:0][BANK_PORTS-1:0]                 bank_rsp_valid;
  logic            [BANKS-1:0][BANK_PORTS-1:0]                 bank_rsp_ready;
  tsy_tag_status_e [BANKS-1:0][BANK_PORTS-1:0]                 bank_rsp_status;
  logic            [BANKS-1:0][BANK_PORTS-1:0][  TAG_ID_W-1:0] bank_rsp_id;
  logic            [BANKS-1:0][BANK_PORTS-1:0][LINE_TAG_W-1:0] bank_rsp_tag;
  logic            [BANKS-1:0][BANK_PORTS-1:0][ SET_IDX_W-1:0] bank_rsp_set;
  logic            [BANKS-1:0][BANK_PORTS-1:0][ WAY_IDX_W-1:0] bank_rsp_way;
  tsy_tag_state_e  [BANKS-1:0][BANK_PORTS-1:0]                 bank_rsp_state;
  tsy_agent_t      [BANKS-1:0][BANK_PORTS-1:0]                 bank_rsp_agent;
  logic            [BANKS-1:0][BANK_PORTS-1:0][  FIELDS_W-1:0] bank_rsp_fields;
  tsy_tag_op_e     [BANKS-1:0][BANK_PORTS-1:0]                 bank_req_op;
  logic            [BANKS-1:0][BANK_PORTS-1:0][LINE_TAG_W-1:0] bank_req_tag;
  logic            [BANKS-1:0][BANK_PORTS-1:0][ SET_IDX_W-1:0] bank_req_set;
  tsy_agent_t      [BANKS-1:0][BANK_PORTS-1:0]                 bank_req_agent;
  logic            [BANKS-1:0][BANK_PORTS-1:0][  TAG_ID_W-1:0] bank_req_id;
  logic            [BANKS-1:0][BANK_PORTS-1:0][  FIELDS_W-1:0] bank_req_fields;
  logic            [BANKS-1:0][BANK_PORTS-1:0]                 bank_req_free;
  logic            [BANKS-1:0]                                 bank_err_valid;
  logic            [BANKS-1:0]                                 bank_err_unc;
  logic            [BANKS-1:0][ SET_IDX_W-1:0]                 bank_err_set;
  logic            [BANKS-1:0][ WAY_IDX_W-1:0]                 bank_err_way;
  logic            [BANKS-1:0][LINE_TAG_W-1:0]                 bank_err_tag;
  logic            [BANKS-1:0]                                 bank_freed_valid;
  logic            [BANKS-1:0][ SET_IDX_W-1:0]                 bank_freed_set;
  logic            [BANKS-1:0]                                 bank_post_valid;
  logic            [BANKS-1:0][ SET_IDX_W-1:0]                 bank_post_set;
  logic            [BANKS-1:0][LINE_TAG_W-1:0]                 bank_post_tag;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar p = 0; p < NUM_REQ; p++) begin : g_route
      assign bank_req_valid[b][p]  = req_valid_i[p] && (req_bank[p] == BANK_W'(b));
      assign bank_req_op[b][p]     = req_op_i[p];
      assign bank_req_tag[b][p]    = req_tag[p];
      assign bank_req_set[b][p]    = req_set[p];
      assign bank_req_agent[b][p]  = req_agent_i[p];
      assign bank_req_id[b][p]     = req_id_i[p];
      assign bank_req_fields[b][p] = req_fields_i[p];
      assign bank_req_free[b][p]   = req_free_i[p];
    end

    // Intake port
    assign bank_req_valid[b][INTAKE] = ik_req_valid_i[b];
    assign bank_req_op[b][INTAKE] = ik_req_op_i[b];
    assign bank_req_tag[b][INTAKE] = ik_req_addr_i[b][LINE_ADDR_W-1:BANK_W+SET_IDX_W];
    assign bank_req_set[b][INTAKE] = ik_req_addr_i[b][BANK_W+:SET_IDX_W];
    assign bank_req_agent[b][INTAKE] = ik_req_agent_i[b];
    assign bank_req_id[b][INTAKE] = ik_req_id_i[b];
    assign bank_req_fields[b][INTAKE] = ik_req_fields_i[b];
    assign bank_req_free[b][INTAKE] = ik_req_free_i[b];
    assign ik_req_ready_o[b] = bank_req_ready[b][INTAKE];

    assign ik_rsp_valid_o[b] = bank_rsp_valid[b][INTAKE];
    assign bank_rsp_ready[b][INTAKE] = ik_rsp_ready_i[b];
    assign ik_rsp_status_o[b] = bank_rsp_status[b][INTAKE];
    assign ik_rsp_id_o[b] = bank_rsp_id[b][INTAKE];
    assign ik_rsp_addr_o[b] = addr_of(bank_rsp_tag[b][INTAKE], bank_rsp_set[b][INTAKE], BANK_W'(b));
    assign ik_rsp_way_o[b] = TAG_WAY_W'(bank_rsp_way[b][INTAKE]);
    assign ik_rsp_state_o[b] = bank_rsp_state[b][INTAKE];
    assign ik_rsp_agent_o[b] = bank_rsp_agent[b][INTAKE];
    assign ik_rsp_fields_o[b] = bank_rsp_fields[b][INTAKE];

    `TSY_ASSERT_IF(a_intake_bank, ik_req_valid_i[b], tag_bank(ik_req_addr_i[b], BANK_W, SET_IDX_W
                   ) == TAG_BANK_W'(b), clk_i, rst_ni)

    tsy_tag_bank #(
        .SETS         (SETS),
        .WAYS         (WAYS),
        .LINE_TAG_W   (LINE_TAG_W),
        .FIELDS_W     (FIELDS_W),
        .NUM_REQ      (BANK_PORTS),
        .RSP_DEPTH    (RSP_DEPTH),
        .QUEUE_DEPTH  (QUEUE_DEPTH),
        .ALLOC_PENDING(ALLOC_PENDING),
        .ALLOC_FIELDS (ALLOC_FIELDS),
        .RETURN_EN    (RETURN_EN),
        .TOKENS_LSB   (TOKENS_LSB),
        .OWNER_BIT    (OWNER_BIT),
        .PENDING_BIT  (PENDING_BIT),
        .EVICT_BASE   (EVICT_BASE),
        .EVICT_COUNT  (EVICT_COUNT)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ready_o          (bank_ready[b]),
        .way_limit_i      (way_limit_i),
        .req_valid_i      (bank_req_valid[b]),
        .req_ready_o      (bank_req_ready[b]),
        .req_op_i         (bank_req_op[b]),
        .req_tag_i        (bank_req_tag[b]),
        .req_set_i        (bank_req_set[b]),
        .req_agent_i      (bank_req_agent[b]),
        .req_id_i         (bank_req_id[b]),
        .req_fields_i     (bank_req_fields[b]),
        .req_free_i       (bank_req_free[b]),
        .rsp_valid_o      (bank_rsp_valid[b]),
        .rsp_ready_i      (bank_rsp_ready[b]),
        .rsp_status_o     (bank_rsp_status[b]),
        .rsp_id_o         (bank_rsp_id[b]),
        .rsp_tag_o        (bank_rsp_tag[b]),
        .rsp_set_o        (bank_rsp_set[b]),
        .rsp_way_o        (bank_rsp_way[b]),
        .rsp_state_o      (bank_rsp_state[b]),
        .rsp_agent_o      (bank_rsp_agent[b]),
        .rsp_fields_o     (bank_rsp_fields[b]),
        .post_valid_o     (bank_post_valid[b]),
        .post_set_o       (bank_post_set[b]),
        .post_tag_o       (bank_post_tag[b]),
        .err_valid_o      (bank_err_valid[b]),
        .err_uncorrected_o(bank_err_unc[b]),
        .err_set_o        (bank_err_set[b]),
        .err_way_o        (bank_err_way[b]),
        .err_tag_o        (bank_err_tag[b]),
        .freed_valid_o    (bank_freed_valid[b]),
        .freed_set_o      (bank_freed_set[b])
    );

    assign freed_o[b].valid = bank_freed_valid[b];
    assign freed_o[b].bank  = TAG_BANK_W'(b);
    assign freed_o[b].set   = TAG_SET_W'(bank_freed_set[b]);
  end

  // Every bank sweeps the same number of sets
  assign ready_o = bank_ready[0];

  always_comb begin
    req_ready_o = '0;
    for (int p = 0; p < NUM_REQ; p++) begin
      req_ready_o[p] = bank_req_ready[req_bank[p]][p];
    end
  end

  // ===========================================================================
  // Response streams, round-robin over the banks
  // ===========================================================================

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_merge
    logic [ BANKS-1:0] pending;
    logic [ BANKS-1:0] grant;
    logic [BANK_W-1:0] grant_index;
    logic              grant_valid;

    for (genvar b = 0; b < BANKS; b++) begin : g_pending
      assign pending[b]           = bank_rsp_valid[b][p];
      assign bank_rsp_ready[b][p] = grant[b] && rsp_ready_i[p];
    end

    tsy_rr_arb #(
        .N(BANKS)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (pending),
        .advance_i  (rsp_ready_i[p]),
        .gnt_o      (grant),
        .gnt_idx_o  (grant_index),
        .gnt_valid_o(grant_valid)
    );

    assign rsp_valid_o[p] = grant_valid;
    assign rsp_status_o[p] = bank_rsp_status[grant_index][p];
    assign rsp_id_o[p] = bank_rsp_id[grant_index][p];
    assign rsp_addr_o[p] = addr_of(
        bank_rsp_tag[grant_index][p], bank_rsp_set[grant_index][p], grant_index
    );
    assign rsp_way_o[p] = TAG_WAY_W'(bank_rsp_way[grant_index][p]);
    assign rsp_state_o[p] = bank_rsp_state[grant_index][p];
    assign rsp_agent_o[p] = bank_rsp_agent[grant_index][p];
    assign rsp_fields_o[p] = bank_rsp_fields[grant_index][p];
  end

  // ===========================================================================
  // Eviction posts, round-robin over the banks
  // ===========================================================================

  // Posts of the other banks in the same cycle are dropped. Each of their sets
  // posts again at its next operation while it stays over its limit.
  logic [      BANKS-1:0] post_grant;
  logic [     BANK_W-1:0] post_bank;
  logic                   post_any;
  logic                   post_valid_q;
  logic [LINE_ADDR_W-1:0] post_addr_q;

  tsy_rr_arb #(
      .N(BANKS)
  ) u_post_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bank_post_valid),
      .advance_i  (1'b1),
      .gnt_o      (post_grant),
      .gnt_idx_o  (post_bank),
      .gnt_valid_o(post_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= 1'b0;
    end else begin
      post_valid_q <= post_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_any) begin
      post_addr_q <= addr_of(bank_post_tag[post_bank], bank_post_set[post_bank], post_bank);
    end
  end

  assign post_valid_o = post_valid_q;
  assign post_addr_o  = post_addr_q;

  logic unused_post;

  assign unused_post = ^post_grant;

  // ===========================================================================
  // Error events: uncorrected first, then the lowest bank
  // ===========================================================================

  always_comb begin
    logic [BANK_W-1:0] pick;
    logic              found;
    logic [ BANKS-1:0] unc_valid;
    unc_valid = bank_err_valid & bank_err_unc;
    pick      = '0;
    found     = 1'b0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (bank_err_valid[b]) begin
        pick  = BANK_W'(b);
        found = 1'b1;
      end
    end
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (unc_valid[b]) begin
        pick = BANK_W'(b);
      end
    end
    err_o       = '0;
    err_o.valid = found;
    err_o.code  = bank_err_unc[pick] ? UNC_CODE : ERR_CODE_TAG_CORRECTED;
    err_o.set   = TAG_SET_W'(bank_err_set[pick]);
    err_o.way   = TAG_WAY_W'(bank_err_way[pick]);
    err_o.bank  = TAG_BANK_W'(pick);
    err_o.addr  = addr_of(bank_err_tag[pick], bank_err_set[pick], pick);
    for (int b = 0; b < BANKS; b++) begin
      err_o.extra += TAG_BANK_W'(bank_err_valid[b]);
    end
    if (found) begin
      err_o.extra -= 1'b1;
    end
  end

  `TSY_ASSERT(a_banks_ready_together, (bank_ready == '0) || (bank_ready == '1), clk_i, rst_ni)
  for (genvar p = 0; p < NUM_REQ; p++) begin : g_port_assert
    `TSY_ASSERT_IF(a_req_stable, req_valid_i[p] && !req_ready_o[p],
                   ##1 (req_valid_i[p] && $stable(req_addr_i[p])), clk_i, rst_ni)
  end
  for (genvar b = 0; b < BANKS; b++) begin : g_intake_assert
    `TSY_ASSERT_IF(a_intake_stable, ik_req_valid_i[b] && !ik_req_ready_o[b],
                   ##1 (ik_req_valid_i[b] && $stable(ik_req_addr_i[b])), clk_i, rst_ni)
  end
  `TSY_ASSERT(a_bank_count, BANKS <= (1 << TAG_BANK_W), clk_i, rst_ni)

endmodule
