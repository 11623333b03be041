// =============================================================================
// tsy_req_engine_pick.sv : round-robin pick of one entry a cycle
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_pick #(
    parameter  int unsigned N     = 96,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0] request_i,

    // Picked entry, held until the stream takes it
    output logic             valid_o,
    input  logic             ready_i,
    output logic [IDX_W-1:0] index_o,
    // The same entry as a one-hot mask, zero while nothing is held
    output logic [    N-1:0] held_o,

    // Entry loaded this cycle, for a read issued alongside
    output logic             load_o,
    output logic [IDX_W-1:0] load_index_o,

    // One-hot of the entry taken this cycle
    output logic [N-1:0] taken_o
);

  logic             hold_valid_q;
  logic [IDX_W-1:0] hold_index_q;
  logic [    N-1:0] hold_mask;
  logic [    N-1:0] candidates;
  logic [    N-1:0] grant;
  logic [    N-1:0] hold_onehot_q;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;
  logic             free_slot;

  // The held entry still requests until its state moves on. The hold is
  // also kept one-hot, so that no decode of the index lies on the paths
  // into the entries.
  assign hold_mask = hold_valid_q ? hold_onehot_q : '0;

  assign candidates = request_i & ~hold_mask;
  assign free_slot  = !hold_valid_q || ready_i;

  tsy_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (candidates),
      .advance_i  (free_slot),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_index),
      .gnt_valid_o(grant_valid)
  );

  assign load_o       = free_slot && grant_valid;
  assign load_index_o = grant_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_index_q  <= '0;
      hold_onehot_q <= '0;
    end else if (free_slot) begin
      hold_valid_q  <= grant_valid;
      hold_index_q  <= grant_index;
      hold_onehot_q <= grant;
    end
  end

  assign valid_o = hold_valid_q;
  assign index_o = hold_index_q;

  assign held_o  = hold_mask;
  assign taken_o = ready_i ? hold_mask : '0;

  `TSY_ASSERT_IF(a_held_still_requests, hold_valid_q, request_i[hold_index_q], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_index_in_range, hold_valid_q, 32'(hold_index_q) < N, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_onehot_index, hold_valid_q, hold_onehot_q == (N'(1) << hold_index_q), clk_i,
                 rst_ni)

endmodule
