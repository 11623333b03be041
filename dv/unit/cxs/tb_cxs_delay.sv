// =============================================================================
// tb_cxs_delay.sv : wire delay with a latency set at run time
// =============================================================================

module tb_cxs_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 16
) (
    input  logic                    clk_i,
    input  int unsigned             delay_i,
    input  logic        [WIDTH-1:0] in_i,
    output logic        [WIDTH-1:0] out_o,
    output logic                    stable_o
);

  logic [WIDTH-1:0] line_q[DEPTH];

  always_ff @(posedge clk_i) begin
    line_q[0] <= in_i;
    for (int unsigned i = 1; i < DEPTH; i++) begin
      line_q[i] <= line_q[i-1];
    end
  end

  // Zero delay is a plain wire
  assign out_o = (delay_i == 0) ? in_i : line_q[delay_i-1];

  // The delay may change without a glitch only while the whole line holds one value
  always_comb begin
    stable_o = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (line_q[i] !== in_i) begin
        stable_o = 1'b0;
      end
    end
  end

endmodule
