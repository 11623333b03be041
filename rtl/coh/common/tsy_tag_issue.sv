// =============================================================================
// tsy_tag_issue.sv : bank issue arbitration, replays and response credits
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_issue #(
    parameter  int unsigned OP_W         = 64,
    parameter  int unsigned NUM_REQ      = 4,
    parameter  int unsigned RSP_DEPTH    = 4,
    parameter  int unsigned REPLAY_DEPTH = 4,
    parameter  int unsigned QUEUE_DEPTH  = 2,
    localparam int unsigned CREDIT_W     = $clog2(RSP_DEPTH + 1),
    localparam int unsigned REPLAY_CNT_W = $clog2(REPLAY_DEPTH + 1),
    localparam int unsigned QUEUE_CNT_W  = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests taken into the port queues (sweep done)
    input logic intake_enable_i,

    // Issue allowed this cycle (sweep done, stage 1 free, no replay event)
    input logic issue_enable_i,

    // Requester ports, already steered to this bank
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
  // Port queues
  // ===========================================================================

  // A request waits in its port's queue of this bank, so a port never stalls
  // on a bank other than the one its request goes to. An empty queue passes
  // the request straight to the arbiter, which keeps the unloaded latency.
  logic [NUM_REQ-1:0][QUEUE_DEPTH-1:0][OP_W-1:0] queue_d;
  logic [NUM_REQ-1:0][QUEUE_DEPTH-1:0][OP_W-1:0] queue_q;
  logic [NUM_REQ-1:0][QUEUE_CNT_W-1:0]           queue_count_d;
  logic [NUM_REQ-1:0][QUEUE_CNT_W-1:0]           queue_count_q;
  logic [NUM_REQ-1:0]                            head_valid;
  logic [NUM_REQ-1:0][       OP_W-1:0]           candidate_op;
  logic [NUM_REQ-1:0]                            candidate_valid;
  logic [NUM_REQ-1:0]                            push;
  logic [NUM_REQ-1:0]                            pop;
  logic [NUM_REQ-1:0]                            take;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_queue
    assign head_valid[p]      = (queue_count_q[p] != '0);
    assign candidate_valid[p] = head_valid[p] || req_valid_i[p];
    assign candidate_op[p]    = head_valid[p] ? queue_q[p][0] : req_op_i[p];
    assign req_ready_o[p]     = intake_enable_i && (queue_count_q[p] != QUEUE_CNT_W'(QUEUE_DEPTH));
    assign pop[p]             = take[p] && head_valid[p];
    assign push[p]            = req_valid_i[p] && req_ready_o[p] && !(take[p] && !head_valid[p]);

    always_comb begin
      logic [QUEUE_CNT_W-1:0] slot;
      queue_d[p]       = queue_q[p];
      queue_count_d[p] = queue_count_q[p];
      if (pop[p]) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
          queue_d[p][i] = queue_q[p][i+1];
        end
      end
      slot = queue_count_q[p] - QUEUE_CNT_W'(pop[p]);
      if (push[p]) begin
        queue_d[p][slot[$clog2(QUEUE_DEPTH)-1:0]] = req_op_i[p];
      end
      queue_count_d[p] = slot + QUEUE_CNT_W'(push[p]);
    end

    `TSY_ASSERT(a_queue_range, queue_count_q[p] <= QUEUE_CNT_W'(QUEUE_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_take_candidate, take[p], candidate_valid[p], clk_i, rst_ni)
  end

  // ===========================================================================
  // Response credits
  // ===========================================================================

  logic [NUM_REQ-1:0][CREDIT_W-1:0] credit_d;
  logic [NUM_REQ-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_REQ-1:0]               eligible;

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_credit
    assign eligible[p] = candidate_valid[p] && (credit_q[p] != '0);

    always_comb begin
      credit_d[p] = credit_q[p];
      if (take[p] && !credit_return_i[p]) begin
        credit_d[p] = credit_q[p] - 1'b1;
      end else if (!take[p] && credit_return_i[p]) begin
        credit_d[p] = credit_q[p] + 1'b1;
      end
    end

    `TSY_ASSERT(a_credit_range, credit_q[p] <= CREDIT_W'(RSP_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_return_owed, credit_return_i[p],
                   credit_q[p] != CREDIT_W'(RSP_DEPTH) || take[p], clk_i, rst_ni)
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
  // Port arbitration, round-robin over every port
  // ===========================================================================

  localparam int unsigned PORT_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;

  logic               issue_open;
  logic [NUM_REQ-1:0] grant;
  logic [ PORT_W-1:0] unused_grant_index;
  logic               unused_grant_valid;

  assign issue_open = issue_enable_i && (replay_count_q == '0);

  tsy_rr_arb #(
      .N(NUM_REQ)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (issue_open),
      .gnt_o      (grant),
      .gnt_idx_o  (unused_grant_index),
      .gnt_valid_o(unused_grant_valid)
  );

  assign take = issue_open ? grant : '0;

  // ===========================================================================
  // Issue
  // ===========================================================================

  always_comb begin
    issue_op_o = replay_q[0];
    for (int p = 0; p < NUM_REQ; p++) begin
      if (take[p]) begin
        issue_op_o = candidate_op[p];
      end
    end
  end

  assign issue_valid_o  = replay_pop || (take != '0);
  assign issue_replay_o = replay_pop;
  assign replay_count_o = replay_count_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q       <= {NUM_REQ{CREDIT_W'(RSP_DEPTH)}};
      replay_count_q <= '0;
      queue_count_q  <= '0;
    end else begin
      credit_q       <= credit_d;
      replay_count_q <= replay_count_d;
      queue_count_q  <= queue_count_d;
    end
  end

  // Replay and queue payloads, not reset
  always_ff @(posedge clk_i) begin
    replay_q <= replay_d;
    queue_q  <= queue_d;
  end

  `TSY_ASSERT(a_take_onehot, $onehot0(take), clk_i, rst_ni)
  `TSY_ASSERT(a_replay_room, 32'(replay_count_q) + 32'(push_count) <= REPLAY_DEPTH, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_push_without_issue, push_count != '0, !issue_enable_i, clk_i, rst_ni)

endmodule
