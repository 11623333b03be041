// =============================================================================
// tsy_trk_home_ask.sv : in-order table requests of the home entries
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_ask
  import tsy_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry side
    input  logic [HOME_ENTRIES-1:0]                  request_i,
    input  logic [HOME_ENTRIES-1:0][LINE_ADDR_W-1:0] addr_i,
    output logic [HOME_ENTRIES-1:0]                  grant_o,
    output logic [HOME_ENTRIES-1:0]                  done_o,

    // Table side
    output logic                   valid_o,
    input  logic                   ready_i,
    output logic [LINE_ADDR_W-1:0] addr_o,
    input  logic                   result_valid_i,

    output logic idle_o
);

  localparam int unsigned N = HOME_ENTRIES;
  localparam int unsigned ASK_W = $bits(tsy_trk_home_ask_t);
  localparam int unsigned QCNT_W = $clog2(HOME_QUEUE_DEPTH + 1);
  localparam int unsigned PCNT_W = $clog2(HOME_TABLE_DEPTH + 1);

  // ===========================================================================
  // Pick one entry a cycle
  // ===========================================================================

  logic              [         N-1:0] pick;
  logic              [HOME_IDX_W-1:0] pick_idx;
  logic                               pick_valid;
  logic                               push_ready;
  logic                               push;
  tsy_trk_home_ask_t                  push_data;
  tsy_trk_home_ask_t                  head;
  logic                               head_valid;
  logic              [    QCNT_W-1:0] queue_count;

  tsy_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request_i),
      .advance_i  (push),
      .gnt_o      (pick),
      .gnt_idx_o  (pick_idx),
      .gnt_valid_o(pick_valid)
  );

  assign push            = pick_valid && push_ready;
  assign grant_o         = push ? pick : '0;
  assign push_data.entry = pick_idx;
  assign push_data.addr  = addr_i[pick_idx];

  tsy_fifo #(
      .WIDTH(ASK_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (head_valid),
      .pop_ready_i (valid_o && ready_i),
      .pop_data_o  (head),
      .count_o     (queue_count)
  );

  // ===========================================================================
  // Requests in flight
  // ===========================================================================

  // The request is offered only with room to record it, and room only grows
  // while it waits, so the valid never drops
  logic                  flight_ready;
  logic                  flight_valid;
  logic [HOME_IDX_W-1:0] flight_entry;
  logic [    PCNT_W-1:0] flight_count;

  assign valid_o = head_valid && flight_ready;
  assign addr_o  = head.addr;

  tsy_fifo #(
      .WIDTH(HOME_IDX_W),
      .DEPTH(HOME_TABLE_DEPTH)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(valid_o && ready_i),
      .push_ready_o(flight_ready),
      .push_data_i (head.entry),
      .pop_valid_o (flight_valid),
      .pop_ready_i (result_valid_i),
      .pop_data_o  (flight_entry),
      .count_o     (flight_count)
  );

  for (genvar i = 0; i < N; i++) begin : g_done
    assign done_o[i] = result_valid_i && (flight_entry == HOME_IDX_W'(i));
  end

  assign idle_o = (queue_count == '0) && (flight_count == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_result_expected, result_valid_i, flight_valid, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ask_hold, valid_o && !ready_i, ##1 valid_o && $stable(addr_o), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_ask_known, {valid_o, idle_o}, clk_i, rst_ni)

endmodule
