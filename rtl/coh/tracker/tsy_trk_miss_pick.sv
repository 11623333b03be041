// =============================================================================
// tsy_trk_miss_pick.sv : round-robin pick of one entry a cycle
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_pick #(
    parameter  int unsigned N     = 176,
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

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;
  logic             take;
  logic             sel_valid_q;
  logic [IDX_W-1:0] sel_idx_q;

  assign take = grant_valid && (!sel_valid_q || sel_advance_i);

  tsy_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (want_i),
      .advance_i  (take),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign take_o = take ? grant : '0;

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
  `TSY_ASSERT_IF(a_advance_valid, sel_advance_i, sel_valid_q, clk_i, rst_ni)

endmodule
