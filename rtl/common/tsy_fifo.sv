// =============================================================================
// tsy_fifo.sv : flop FIFO with valid-ready ports
// =============================================================================

`include "tsy_assert.svh"

module tsy_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             push_valid_i,
  output logic             push_ready_o,
  input  logic [WIDTH-1:0] push_data_i,

  output logic             pop_valid_o,
  input  logic             pop_ready_i,
  output logic [WIDTH-1:0] pop_data_o,

  output logic [CNT_W-1:0] count_o
);

  logic [WIDTH-1:0] storage_q [DEPTH];
  logic [PTR_W-1:0] write_ptr_d, write_ptr_q;
  logic [PTR_W-1:0] read_ptr_d, read_ptr_q;
  logic [CNT_W-1:0] count_d, count_q;
  logic             push, pop;

  assign push_ready_o = (count_q != CNT_W'(DEPTH));
  assign pop_valid_o  = (count_q != '0);
  assign count_o      = count_q;

  // A depth that is no power of two reads inside the array for every pointer
  // value, so that the read is defined in every state for the equivalence proof
  if ((DEPTH & (DEPTH - 1)) == 0) begin : g_read
    assign pop_data_o = storage_q[read_ptr_q];
  end else begin : g_read_held
    assign pop_data_o = storage_q[(read_ptr_q < PTR_W'(DEPTH)) ? read_ptr_q : '0];
  end

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  // Pointers
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Storage, not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  `TSY_ASSERT(a_count_in_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TSY_ASSERT(a_pop_data_known, pop_valid_o |-> !$isunknown(pop_data_o), clk_i, rst_ni)

endmodule
