// =============================================================================
// tsy_req_engine_queue.sv : bank queue filled by several sources a cycle
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_queue #(
    parameter  int unsigned SOURCES = 6,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned RANK_W  = $clog2(SOURCES),
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources pushing this cycle; their ranks are distinct and below free_o
    input logic [SOURCES-1:0]             push_i,
    input logic [SOURCES-1:0][RANK_W-1:0] rank_i,
    input logic [SOURCES-1:0][ WIDTH-1:0] data_i,

    // Free places, from the count alone, so a pop frees its place a cycle later
    output logic [CNT_W-1:0] free_o,

    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o
);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] pushes;
  logic             pop;

  assign free_o      = CNT_W'(DEPTH) - count_q;
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o  = storage_q[head_q];
  assign pop         = pop_valid_o && pop_ready_i;

  always_comb begin
    pushes = '0;
    for (int s = 0; s < SOURCES; s++) begin
      pushes += CNT_W'(push_i[s]);
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(pushes);
      count_q <= count_q + pushes - CNT_W'(pop);
    end
  end

  // Each place takes the source whose rank lands on it
  for (genvar place = 0; place < DEPTH; place++) begin : g_place
    logic [SOURCES-1:0] hit;

    for (genvar s = 0; s < SOURCES; s++) begin : g_hit
      assign hit[s] = push_i[s] && ((tail_q + PTR_W'(rank_i[s])) == PTR_W'(place));
    end

    always_ff @(posedge clk_i) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (hit[s]) begin
          storage_q[place] <= data_i[s];
        end
      end
    end

    `TSY_ASSERT(a_one_writer, $onehot0(hit), clk_i, rst_ni)
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar s = 0; s < SOURCES; s++) begin : g_assert
    `TSY_ASSERT_IF(a_rank_fits, push_i[s], CNT_W'(rank_i[s]) < free_o, clk_i, rst_ni)
  end
  `TSY_ASSERT(a_count_in_range, count_q <= CNT_W'(DEPTH), clk_i, rst_ni)
  `TSY_ASSERT(a_power_of_two, (DEPTH & (DEPTH - 1)) == 0, clk_i, rst_ni)

endmodule
