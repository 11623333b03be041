// =============================================================================
// tsy_rr_arb.sv : round-robin arbiter
// =============================================================================

`include "tsy_assert.svh"

module tsy_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic [N-1:0]     req_i,
  // Move the priority past the granted requester
  input  logic             advance_i,
  output logic [N-1:0]     gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);

  logic [N-1:0]     mask_d, mask_q;
  logic [N-1:0]     req_masked;
  logic [N-1:0]     gnt_masked, gnt_unmasked;

  assign req_masked = req_i & mask_q;

  // Lowest set bit, masked first
  always_comb begin
    gnt_masked   = req_masked & ~(req_masked - 1'b1);
    gnt_unmasked = req_i & ~(req_i - 1'b1);
    gnt_o        = (req_masked != '0) ? gnt_masked : gnt_unmasked;
  end

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  assign gnt_valid_o = (req_i != '0);

  // Requesters above the winner go first next time
  always_comb begin
    mask_d = mask_q;
    if (advance_i && gnt_valid_o) begin
      mask_d = ~((gnt_o << 1) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `TSY_ASSERT(a_gnt_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `TSY_ASSERT(a_gnt_subset, (gnt_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
