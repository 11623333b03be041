// =============================================================================
// tsy_router_inj_queue.sv : two-entry injection queue, head in place
// =============================================================================

`include "tsy_assert.svh"

module tsy_router_inj_queue #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,

    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o
);

  // The head always sits in its own register, so the copy masks and picks
  // behind it start at a flop and not at a read pointer's select tree.
  logic             head_valid_q;
  logic             tail_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] tail_q;
  logic             push;
  logic             pop;
  logic             load_head;
  logic             load_tail;

  assign push_ready_o = !tail_valid_q;
  assign pop_valid_o = head_valid_q;
  assign pop_data_o = head_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_ready_i && head_valid_q;

  // Entry loads
  assign load_head = pop ? tail_valid_q || push : push && !head_valid_q;
  assign load_tail = push && head_valid_q && !(pop && !tail_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_q ? (!pop || tail_valid_q || push) : push;
      tail_valid_q <= tail_valid_q ? (!pop || push) : load_tail;
    end
  end

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    if (load_head) begin
      head_q <= tail_valid_q ? tail_q : push_data_i;
    end
    if (load_tail) begin
      tail_q <= push_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tail_behind_head, !tail_valid_q || head_valid_q, clk_i, rst_ni)
  `TSY_ASSERT(a_pop_data_known, pop_valid_o |-> !$isunknown(pop_data_o), clk_i, rst_ni)

endmodule
