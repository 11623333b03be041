// =============================================================================
// tsy_trk_miss_pick.sv : two-level round-robin pick of one entry
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_pick
  import tsy_trk_miss_pkg::*;
#(
    parameter  int unsigned N     = 192,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0] want_i,

    // One-hot of the entry taken this cycle
    output logic [N-1:0] take_o,

    // Registered selection, held until the next stage takes it
    output logic             sel_valid_o,
    output logic [IDX_W-1:0] sel_idx_o,
    input  logic             sel_advance_i
);

  localparam int unsigned GROUPS = (N + PICK_GROUP - 1) / PICK_GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * PICK_GROUP;

  // ===========================================================================
  // Group winners
  // ===========================================================================
  // Each group finds a winner from its pointer while the groups that want
  // compete round-robin, so no search spans all N entries.

  logic      [PADDED-1:0] want_all;
  pick_vec_t              want_group  [GROUPS];
  pick_vec_t              start_q     [GROUPS];
  pick_idx_t              win_idx     [GROUPS];
  pick_vec_t              win_onehot  [GROUPS];
  logic      [GROUPS-1:0] group_wants;
  logic      [GROUPS-1:0] taken;

  assign want_all = PADDED'(want_i);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign want_group[g]  = want_all[g*PICK_GROUP+:PICK_GROUP];
    assign group_wants[g] = (want_group[g] != '0);
    assign win_onehot[g]  = pick_first_from(want_group[g], start_q[g]);
    assign win_idx[g]     = pick_encode(win_onehot[g]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_q[g] <= '1;
      end else if (taken[g]) begin
        start_q[g] <= pick_above(win_onehot[g]);
      end
    end
  end

  // ===========================================================================
  // Group pick
  // ===========================================================================

  logic      [ GROUPS-1:0] group_grant;
  logic      [GROUP_W-1:0] group_idx;
  logic                    group_valid;
  pick_idx_t               grant_local;
  logic      [  IDX_W-1:0] grant_idx;
  logic                    take;
  logic                    sel_valid_q;
  logic      [  IDX_W-1:0] sel_idx_q;

  tsy_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_wants),
      .advance_i  (take),
      .gnt_o      (group_grant),
      .gnt_idx_o  (group_idx),
      .gnt_valid_o(group_valid)
  );

  assign take = group_valid && (!sel_valid_q || sel_advance_i);

  always_comb begin
    grant_local = '0;
    for (int g = 0; g < GROUPS; g++) begin
      grant_local |= {PICK_LOCAL_W{group_grant[g]}} & win_idx[g];
    end
  end

  assign grant_idx = IDX_W'(group_idx * PICK_GROUP + grant_local);

  assign taken = take ? group_grant : '0;

  for (genvar i = 0; i < N; i++) begin : g_take
    assign take_o[i] = taken[i/PICK_GROUP] && win_onehot[i/PICK_GROUP][i%PICK_GROUP];
  end

  // ===========================================================================
  // Selection
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else if (take) begin
      sel_valid_q <= 1'b1;
    end else if (sel_advance_i) begin
      sel_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      sel_idx_q <= grant_idx;
    end
  end

  assign sel_valid_o = sel_valid_q;
  assign sel_idx_o   = sel_idx_q;

  `TSY_ASSERT(a_take_onehot, $onehot0(take_o), clk_i, rst_ni)
  `TSY_ASSERT(a_take_wanted, (take_o & ~want_i) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_advance_valid, sel_advance_i, sel_valid_q, clk_i, rst_ni)

endmodule
