// =============================================================================
// tsy_trk_miss_merge.sv : two streams onto one registered output
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_merge #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [1:0]            in_valid_i,
    output logic [1:0]            in_ready_o,
    input  logic [1:0][WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic [      1:0] grant;
  logic             grant_idx;
  logic             grant_valid;
  logic             take;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;

  assign take = grant_valid && (!out_valid_q || out_ready_i);

  tsy_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (in_valid_i),
      .advance_i  (take),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign in_ready_o = take ? grant : 2'b00;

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
      out_data_q <= in_data_i[grant_idx];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `TSY_ASSERT(a_in_hold_0, in_valid_i[0] && !in_ready_o[0] |=> in_valid_i[0] && $stable
                           (in_data_i[0]), clk_i, rst_ni)
  `TSY_ASSERT(a_in_hold_1, in_valid_i[1] && !in_ready_o[1] |=> in_valid_i[1] && $stable
                           (in_data_i[1]), clk_i, rst_ni)
  `TSY_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)

endmodule
