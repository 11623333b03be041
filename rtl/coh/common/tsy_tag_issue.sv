// =============================================================================
// tsy_tag_issue.sv : bank issue arbitration, replays and response credits
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_issue #(
    parameter  int unsigned OP_W         = 64,
    parameter  int unsigned NUM_REQ      = 4,
    parameter  int unsigned RSP_DEPTH    = 4,
    parameter  int unsigned REPLAY_DEPTH = 4,
    localparam int unsigned CREDIT_W     = $clog2(RSP_DEPTH + 1),
    localparam int unsigned REPLAY_CNT_W = $clog2(REPLAY_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue allowed this cycle (sweep done, stage 1 free, no replay event)
    input logic issue_enable_i,

    // Requester ports
    input  logic [NUM_REQ-1:0]           req_valid_i,
    output logic [NUM_REQ-1:0]           req_ready_o,
    input  logic [NUM_REQ-1:0][OP_W-1:0] req_op_i,

    // Responses leaving the bank return their credits
    input logic [NUM_REQ-1:0] credit_return_i,

    // Replays pushed in age order, oldest at index zero
    input logic [REPLAY_DEPTH-1:0]           replay_push_i,
    input logic [REPLAY_DEPTH-1:0][OP_W-1:0] replay_op_i,

    // Operation entering stage 1
    output logic            issue_valid_o,
    output logic            issue_replay_o,
    output logic [OP_W-1:0] issue_op_o,

    output logic [REPLAY_CNT_W-1:0] replay_count_o
);

  // ===========================================================================
  // Response credits
  // ===========================================================================

  logic [NUM_REQ-1:0][CREDIT_W-1:0] credit_d;
  logic [NUM_REQ-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_REQ-1:0]               eligible;
  logic [NUM_REQ-1:0]               grant;
  logic [NUM_REQ-1:0]               accept;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_credit
    assign eligible[p] = req_valid_i[p] && (credit_q[p] != '0);
    assign accept[p]   = req_ready_o[p] && req_valid_i[p];

    always_comb begin
      credit_d[p] = credit_q[p];
      if (accept[p] && !credit_return_i[p]) begin
        credit_d[p] = credit_q[p] - 1'b1;
      end else if (!accept[p] && credit_return_i[p]) begin
        credit_d[p] = credit_q[p] + 1'b1;
      end
    end

    `TSY_ASSERT(a_credit_range, credit_q[p] <= CREDIT_W'(RSP_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_return_owed, credit_return_i[p],
                   credit_q[p] != CREDIT_W'(RSP_DEPTH) || accept[p], clk_i, rst_ni)
  end

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // Lower ports win outright; the last two share round-robin
  localparam int unsigned FIXED_PORTS = (NUM_REQ > 2) ? NUM_REQ - 2 : 0;

  logic rr_prefer_last_d;
  logic rr_prefer_last_q;

  always_comb begin
    grant = '0;
    if (NUM_REQ == 1) begin
      grant[0] = eligible[0];
    end else begin
      for (int p = FIXED_PORTS - 1; p >= 0; p--) begin
        if (eligible[p]) begin
          grant    = '0;
          grant[p] = 1'b1;
        end
      end
      if (grant == '0) begin
        if (eligible[NUM_REQ-1] && (rr_prefer_last_q || !eligible[NUM_REQ-2])) begin
          grant[NUM_REQ-1] = 1'b1;
        end else if (eligible[NUM_REQ-2]) begin
          grant[NUM_REQ-2] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    rr_prefer_last_d = rr_prefer_last_q;
    if (NUM_REQ > 1) begin
      if (accept[NUM_REQ-1]) begin
        rr_prefer_last_d = 1'b0;
      end else if (accept[NUM_REQ-2]) begin
        rr_prefer_last_d = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Replay queue
  // ===========================================================================

  logic [REPLAY_DEPTH-1:0][OP_W-1:0] replay_d;
  logic [REPLAY_DEPTH-1:0][OP_W-1:0] replay_q;
  logic [REPLAY_CNT_W-1:0]           replay_count_d;
  logic [REPLAY_CNT_W-1:0]           replay_count_q;
  logic                              replay_pop;
  logic [REPLAY_CNT_W-1:0]           push_count;

  always_comb begin
    push_count = '0;
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      push_count += REPLAY_CNT_W'(replay_push_i[i]);
    end
  end

  assign replay_pop = issue_enable_i && (replay_count_q != '0);

  // Pushes come only in cycles without issue, so a push and a pop never meet
  always_comb begin
    logic [REPLAY_CNT_W-1:0] slot;
    replay_d       = replay_q;
    replay_count_d = replay_count_q;
    if (replay_pop) begin
      for (int i = 0; i < REPLAY_DEPTH - 1; i++) begin
        replay_d[i] = replay_q[i+1];
      end
      replay_count_d = replay_count_q - 1'b1;
    end
    slot = replay_count_q;
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      if (replay_push_i[i]) begin
        replay_d[slot[$clog2(REPLAY_DEPTH)-1:0]] = replay_op_i[i];
        slot = slot + 1'b1;
      end
    end
    replay_count_d = replay_count_d + push_count;
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  always_comb begin
    req_ready_o = '0;
    if (issue_enable_i && (replay_count_q == '0)) begin
      req_ready_o = grant;
    end
  end

  always_comb begin
    issue_op_o = replay_q[0];
    for (int p = 0; p < NUM_REQ; p++) begin
      if (grant[p] && (replay_count_q == '0)) begin
        issue_op_o = req_op_i[p];
      end
    end
  end

  assign issue_valid_o  = replay_pop || (accept != '0);
  assign issue_replay_o = replay_pop;
  assign replay_count_o = replay_count_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q         <= {NUM_REQ{CREDIT_W'(RSP_DEPTH)}};
      rr_prefer_last_q <= 1'b0;
      replay_count_q   <= '0;
    end else begin
      credit_q         <= credit_d;
      rr_prefer_last_q <= rr_prefer_last_d;
      replay_count_q   <= replay_count_d;
    end
  end

  // Replay payloads, not reset
  always_ff @(posedge clk_i) begin
    replay_q <= replay_d;
  end

  `TSY_ASSERT(a_grant_onehot, $onehot0(grant), clk_i, rst_ni)
  `TSY_ASSERT(a_replay_room, 32'(replay_count_q) + 32'(push_count) <= REPLAY_DEPTH, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_push_without_issue, push_count != '0, !issue_enable_i, clk_i, rst_ni)

endmodule
