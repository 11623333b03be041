// =============================================================================
// tsy_trk_miss_merge.sv : streams onto one registered output
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_merge #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned N     = 2,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0]            in_valid_i,
    output logic [N-1:0]            in_ready_o,
    input  logic [N-1:0][WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;
  logic             take;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;

  localparam int unsigned PAD_N = 2 ** IDX_W;

  // A grant index past the last input reads zero, so that no index value
  // leaves the result unknown
  logic [PAD_N-1:0][WIDTH-1:0] in_data_pad;

  assign in_data_pad = (PAD_N * WIDTH)'(in_data_i);

  assign take = grant_valid && (!out_valid_q || out_ready_i);

  tsy_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (in_valid_i),
      .advance_i  (take),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign in_ready_o = take ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_data_q <= in_data_pad[grant_idx];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  for (genvar i = 0; i < N; i++) begin : g_in_hold
    `TSY_ASSERT(a_in_hold,
                in_valid_i[i] && !in_ready_o[i] |=> in_valid_i[i] && $stable(in_data_i[i]), clk_i,
                rst_ni)
  end
  `TSY_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)

endmodule
