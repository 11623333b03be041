// =============================================================================
// tsy_trk_miss_prepick.sv : group pick with registered candidates and payloads
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_prepick
  import tsy_trk_miss_pkg::*;
#(
    parameter  int unsigned N     = 192,
    parameter  int unsigned W     = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // A payload must stay unchanged while its entry wants
    input logic [N-1:0]        want_i,
    input logic [N-1:0][W-1:0] payload_i,

    // One-hot of the entry taken this cycle
    output logic [N-1:0] take_o,

    // Offered entry, taken by sel_take_i in the same cycle
    output logic             sel_valid_o,
    output logic [IDX_W-1:0] sel_idx_o,
    output logic [    W-1:0] sel_payload_o,
    input  logic             sel_take_i
);

  localparam int unsigned GROUPS = (N + PICK_GROUP - 1) / PICK_GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * PICK_GROUP;

  typedef logic [W-1:0] payload_t;

  // ===========================================================================
  // Group candidates
  // ===========================================================================
  // Each group registers two candidates with their payloads: the first
  // wanting entry from its pointer, offered while the group waits, and the
  // first after the offered one, offered in the cycle after a take. The
  // payload read is then a 16-way select ahead of a register, and the final
  // pick selects among registers.

  logic      [PADDED-1:0] want_all;
  payload_t  [PADDED-1:0] payload_all;
  pick_vec_t              want_group    [GROUPS];
  pick_vec_t              start_q       [GROUPS];
  logic                   stay_valid_q  [GROUPS];
  pick_vec_t              stay_onehot_q [GROUPS];
  payload_t               stay_payload_q[GROUPS];
  logic                   move_valid_q  [GROUPS];
  pick_vec_t              move_onehot_q [GROUPS];
  payload_t               move_payload_q[GROUPS];
  logic      [GROUPS-1:0] taken_q;
  logic      [GROUPS-1:0] taken;
  pick_vec_t              cur_onehot    [GROUPS];
  payload_t               cur_payload   [GROUPS];
  pick_idx_t              cur_idx       [GROUPS];
  logic      [GROUPS-1:0] ready;

  assign want_all    = PADDED'(want_i);
  assign payload_all = (PADDED * W)'(payload_i);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic      cur_valid;
    pick_vec_t stay_onehot;
    pick_vec_t move_want;
    pick_vec_t move_start;
    pick_vec_t move_onehot;
    payload_t  stay_payload;
    payload_t  move_payload;

    assign want_group[g] = want_all[g*PICK_GROUP+:PICK_GROUP];

    // Offered candidate, which is a cycle old and so is offered only while
    // it still wants
    assign cur_valid = taken_q[g] ? move_valid_q[g] : stay_valid_q[g];
    assign cur_onehot[g] = taken_q[g] ? move_onehot_q[g] : stay_onehot_q[g];
    assign cur_payload[g] = taken_q[g] ? move_payload_q[g] : stay_payload_q[g];
    assign cur_idx[g] = pick_encode(cur_onehot[g]);
    assign ready[g] = cur_valid && ((want_group[g] & cur_onehot[g]) != '0);

    // Next candidates
    assign stay_onehot = pick_first_from(want_group[g], start_q[g]);
    assign move_want = want_group[g] & ~cur_onehot[g];
    assign move_start = pick_above(cur_onehot[g]);
    assign move_onehot = pick_first_from(move_want, move_start);

    always_comb begin
      stay_payload = '0;
      move_payload = '0;
      for (int unsigned i = 0; i < PICK_GROUP; i++) begin
        stay_payload |= {W{stay_onehot[i]}} & payload_all[g*PICK_GROUP+i];
        move_payload |= {W{move_onehot[i]}} & payload_all[g*PICK_GROUP+i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_q[g]      <= '1;
        stay_valid_q[g] <= 1'b0;
        move_valid_q[g] <= 1'b0;
        taken_q[g]      <= 1'b0;
      end else begin
        if (taken[g]) begin
          start_q[g] <= move_start;
        end
        stay_valid_q[g] <= (want_group[g] != '0);
        move_valid_q[g] <= (move_want != '0);
        taken_q[g]      <= taken[g];
      end
    end

    always_ff @(posedge clk_i) begin
      stay_onehot_q[g]  <= stay_onehot;
      stay_payload_q[g] <= stay_payload;
      move_onehot_q[g]  <= move_onehot;
      move_payload_q[g] <= move_payload;
    end
  end

  // ===========================================================================
  // Group pick
  // ===========================================================================

  logic      [ GROUPS-1:0] group_grant;
  logic      [GROUP_W-1:0] group_idx;
  logic                    group_valid;
  pick_idx_t               grant_local;
  payload_t                grant_payload;

  tsy_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready),
      .advance_i  (sel_take_i),
      .gnt_o      (group_grant),
      .gnt_idx_o  (group_idx),
      .gnt_valid_o(group_valid)
  );

  always_comb begin
    grant_local   = '0;
    grant_payload = '0;
    for (int g = 0; g < GROUPS; g++) begin
      grant_local |= {PICK_LOCAL_W{group_grant[g]}} & cur_idx[g];
      grant_payload |= {W{group_grant[g]}} & cur_payload[g];
    end
  end

  assign taken = sel_take_i ? group_grant : '0;

  for (genvar i = 0; i < N; i++) begin : g_take
    assign take_o[i] = taken[i/PICK_GROUP] && cur_onehot[i/PICK_GROUP][i%PICK_GROUP];
  end

  assign sel_valid_o   = group_valid;
  assign sel_idx_o     = IDX_W'(group_idx * PICK_GROUP + grant_local);
  assign sel_payload_o = grant_payload;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_take_onehot, $onehot0(take_o), clk_i, rst_ni)
  `TSY_ASSERT(a_take_wanted, (take_o & ~want_i) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_take_valid, sel_take_i, sel_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_payload_current, sel_valid_o, sel_payload_o == payload_i[sel_idx_o], clk_i,
                 rst_ni)

endmodule
