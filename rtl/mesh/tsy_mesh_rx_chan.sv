// =============================================================================
// tsy_mesh_rx_chan.sv : credited mesh receive channel
// =============================================================================

`include "tsy_assert.svh"

module tsy_mesh_rx_chan
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
#(
    parameter int unsigned FLIT_BITS = 72,
    parameter int unsigned ENTRY_BITS = 72,
    localparam int unsigned COUNT_W = $clog2(MESH_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Mesh side
    input  logic                 mesh_valid_i,
    input  logic [FLIT_BITS-1:0] mesh_flit_i,
    output logic                 mesh_crd_o,
    input  logic                 crd_hold_i,

    // Registered arrival, taken by the FIFO unless consumed at once
    output logic                  arrival_valid_o,
    output logic [ FLIT_BITS-1:0] arrival_flit_o,
    input  logic                  arrival_bypass_i,
    input  logic [ENTRY_BITS-1:0] arrival_entry_i,
    output logic                  arrival_push_o,

    // Queue head
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [ENTRY_BITS-1:0] pop_entry_o
);

  // ===========================================================================
  // Arrival register
  // ===========================================================================

  // The register holds a flit while the queue is full, so it and the queue
  // together cover the 15 credits with one entry fewer in the queue.
  logic                 arrival_valid_q;
  logic [FLIT_BITS-1:0] arrival_flit_q;
  logic                 arrival_taken;
  logic                 push;
  logic                 push_ready;

  assign push          = arrival_valid_q && !arrival_bypass_i;
  assign arrival_taken = arrival_bypass_i || push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
    end else begin
      arrival_valid_q <= mesh_valid_i || (arrival_valid_q && !arrival_taken);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mesh_valid_i) begin
      arrival_flit_q <= mesh_flit_i;
    end
  end

  assign arrival_valid_o = arrival_valid_q;
  assign arrival_flit_o  = arrival_flit_q;
  assign arrival_push_o  = push && push_ready;

  // ===========================================================================
  // Queue
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = MESH_CREDITS - 1;

  logic               pop;
  logic [COUNT_W-1:0] queue_count;

  assign pop = pop_valid_o && pop_ready_i;

  tsy_fifo #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (arrival_entry_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_entry_o),
      .count_o     (queue_count)
  );

  // ===========================================================================
  // Credit return
  // ===========================================================================

  // The owed count starts full, so the 15 initial credits leave one a cycle
  // from the first cycle after reset, exactly like credits freed later. A hold
  // keeps every freed credit owed until it is released.
  logic [COUNT_W-1:0] owed_d, owed_q;
  logic crd_d, crd_q;
  logic [COUNT_W-1:0] freed;

  assign freed  = COUNT_W'(pop) + COUNT_W'(arrival_valid_q && arrival_bypass_i);
  assign crd_d  = (owed_q != '0) && !crd_hold_i;
  assign owed_d = owed_q - COUNT_W'(crd_d) + freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= COUNT_W'(MESH_CREDITS);
      crd_q  <= 1'b0;
    end else begin
      owed_q <= owed_d;
      crd_q  <= crd_d;
    end
  end

  assign mesh_crd_o = crd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Credits the mesh holds, usable from the cycle after their return
  logic [COUNT_W-1:0] mesh_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mesh_held_q <= '0;
    end else begin
      mesh_held_q <= mesh_held_q + COUNT_W'(crd_q) - COUNT_W'(mesh_valid_i);
    end
  end

  `TSY_ASSERT_IF(a_mesh_sends_with_credit, mesh_valid_i, mesh_held_q != '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_held_not_overwritten, mesh_valid_i, !arrival_valid_q || arrival_taken, clk_i,
                 rst_ni)
  `TSY_ASSERT(
      a_credits_conserved,
      32'(owed_q) + 32'(crd_q) + 32'(mesh_held_q) + 32'(arrival_valid_q) + 32'(queue_count) == MESH_CREDITS,
      clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_mesh_valid_known, mesh_valid_i, clk_i, rst_ni)
`endif

endmodule
