// =============================================================================
// tsy_trk_home_table.sv : home entries towards the persistent table
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_table
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                run_i,
    input logic [SOCKET_W-1:0] socket_id_i,

    // Entry side
    input logic [HOME_ENTRIES-1:0]                  entry_busy_i,
    input logic [HOME_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr_i,

    input  logic [HOME_ENTRIES-1:0] entry_lookup_i,
    output logic [HOME_ENTRIES-1:0] entry_lookup_grant_o,
    output logic [HOME_ENTRIES-1:0] entry_lookup_done_o,
    output logic                    entry_lookup_active_o,
    output logic                    entry_lookup_other_o,
    input  logic [HOME_ENTRIES-1:0] entry_kick_i,

    input  logic [HOME_ENTRIES-1:0] entry_query_i,
    output logic [HOME_ENTRIES-1:0] entry_query_grant_o,
    output logic [HOME_ENTRIES-1:0] entry_query_done_o,
    output logic                    entry_query_marked_o,

    input  logic [HOME_ENTRIES-1:0] entry_pact_i,
    input  logic [HOME_ENTRIES-1:0] entry_pact_write_i,
    output logic [HOME_ENTRIES-1:0] entry_pact_grant_o,
    output logic [HOME_ENTRIES-1:0] entry_pact_accept_o,
    output logic [     PSLOT_W-1:0] entry_pact_slot_o,

    input  logic [HOME_ENTRIES-1:0]              entry_pdeact_i,
    input  logic [HOME_ENTRIES-1:0][PSLOT_W-1:0] entry_pdeact_slot_i,
    output logic [HOME_ENTRIES-1:0]              entry_pdeact_grant_o,

    output logic [HOME_ENTRIES-1:0] entry_yield_o,

    // Unit top side
    output logic                   pact_valid_o,
    input  logic                   pact_ready_i,
    output logic                   pact_write_o,
    output logic [LINE_ADDR_W-1:0] pact_addr_o,
    input  logic [    PSLOT_W-1:0] pact_slot_i,

    output logic               pdeact_valid_o,
    input  logic               pdeact_ready_i,
    output logic [PSLOT_W-1:0] pdeact_slot_o,

    output logic                   query_valid_o,
    input  logic                   query_ready_i,
    output logic [LINE_ADDR_W-1:0] query_addr_o,
    input  logic                   query_result_valid_i,
    input  logic                   query_marked_i,

    output logic                   lookup_valid_o,
    input  logic                   lookup_ready_i,
    output logic [LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic                   lookup_result_valid_i,
    input  logic                   lookup_active_i,
    input  logic [   SOCKET_W-1:0] lookup_socket_i,
    input  logic [    PSLOT_W-1:0] lookup_slot_i,
    input  logic                   lookup_write_i,

    input  logic                      yield_valid_i,
    output logic                      yield_ready_o,
    input  logic [TRK_HOME_IDX_W-1:0] yield_entry_i,
    input  logic [   LINE_ADDR_W-1:0] yield_addr_i,

    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned N = HOME_ENTRIES;
  localparam int unsigned QCNT_W = $clog2(HOME_QUEUE_DEPTH + 1);
  localparam int unsigned PACT_W = $bits(tsy_trk_home_pact_t);
  localparam int unsigned ACTION_W = $bits(tsy_ptable_action_t);

  // ===========================================================================
  // Lookups and marked checks
  // ===========================================================================

  logic lookup_idle;
  logic query_idle;

  tsy_trk_home_ask u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (entry_lookup_i),
      .addr_i        (entry_addr_i),
      .grant_o       (entry_lookup_grant_o),
      .done_o        (entry_lookup_done_o),
      .valid_o       (lookup_valid_o),
      .ready_i       (lookup_ready_i),
      .addr_o        (lookup_addr_o),
      .result_valid_i(lookup_result_valid_i),
      .idle_o        (lookup_idle)
  );

  tsy_trk_home_ask u_query (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (entry_query_i),
      .addr_i        (entry_addr_i),
      .grant_o       (entry_query_grant_o),
      .done_o        (entry_query_done_o),
      .valid_o       (query_valid_o),
      .ready_i       (query_ready_i),
      .addr_o        (query_addr_o),
      .result_valid_i(query_result_valid_i),
      .idle_o        (query_idle)
  );

  assign entry_lookup_active_o = lookup_active_i;
  assign entry_lookup_other_o  = lookup_active_i && (lookup_socket_i != socket_id_i);
  assign entry_query_marked_o  = query_marked_i;

  // ===========================================================================
  // Activations
  // ===========================================================================

  logic               [         N-1:0] pact_pick;
  logic               [HOME_IDX_W-1:0] pact_pick_idx;
  logic                                pact_pick_valid;
  logic                                pact_push_ready;
  logic                                pact_push;
  tsy_trk_home_pact_t                  pact_push_data;
  tsy_trk_home_pact_t                  pact_head;
  logic                                pact_take;
  logic               [    QCNT_W-1:0] pact_count;

  tsy_rr_arb #(
      .N(N)
  ) u_pact_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_pact_i),
      .advance_i  (pact_push),
      .gnt_o      (pact_pick),
      .gnt_idx_o  (pact_pick_idx),
      .gnt_valid_o(pact_pick_valid)
  );

  assign pact_push            = pact_pick_valid && pact_push_ready;
  assign entry_pact_grant_o   = pact_push ? pact_pick : '0;
  assign pact_push_data.entry = pact_pick_idx;
  assign pact_push_data.write = entry_pact_write_i[pact_pick_idx];
  assign pact_push_data.addr  = entry_addr_i[pact_pick_idx];

  tsy_fifo #(
      .WIDTH(PACT_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_pact_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pact_push),
      .push_ready_o(pact_push_ready),
      .push_data_i (pact_push_data),
      .pop_valid_o (pact_valid_o),
      .pop_ready_i (pact_ready_i),
      .pop_data_o  (pact_head),
      .count_o     (pact_count)
  );

  assign pact_write_o = pact_head.write;
  assign pact_addr_o  = pact_head.addr;
  assign pact_take    = pact_valid_o && pact_ready_i;

  for (genvar i = 0; i < N; i++) begin : g_pact_accept
    assign entry_pact_accept_o[i] = pact_take && (pact_head.entry == HOME_IDX_W'(i));
  end

  assign entry_pact_slot_o = pact_slot_i;

  // ===========================================================================
  // Deactivations
  // ===========================================================================

  logic [         N-1:0] pdeact_pick;
  logic [HOME_IDX_W-1:0] pdeact_pick_idx;
  logic                  pdeact_pick_valid;
  logic                  pdeact_push_ready;
  logic                  pdeact_push;
  logic [    QCNT_W-1:0] pdeact_count;

  tsy_rr_arb #(
      .N(N)
  ) u_pdeact_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_pdeact_i),
      .advance_i  (pdeact_push),
      .gnt_o      (pdeact_pick),
      .gnt_idx_o  (pdeact_pick_idx),
      .gnt_valid_o(pdeact_pick_valid)
  );

  assign pdeact_push          = pdeact_pick_valid && pdeact_push_ready;
  assign entry_pdeact_grant_o = pdeact_push ? pdeact_pick : '0;

  tsy_fifo #(
      .WIDTH(PSLOT_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_pdeact_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pdeact_push),
      .push_ready_o(pdeact_push_ready),
      .push_data_i (entry_pdeact_slot_i[pdeact_pick_idx]),
      .pop_valid_o (pdeact_valid_o),
      .pop_ready_i (pdeact_ready_i),
      .pop_data_o  (pdeact_slot_o),
      .count_o     (pdeact_count)
  );

  // ===========================================================================
  // Kicks
  // ===========================================================================

  // One pending kick per entry, refreshed by every later lookup result
  logic               [         N-1:0] kick_d;
  logic               [         N-1:0] kick_q;
  tsy_ptable_action_t [         N-1:0] kick_action_q;
  logic               [         N-1:0] kick_pick;
  logic               [HOME_IDX_W-1:0] kick_pick_idx;
  logic                                kick_pick_valid;
  logic                                kick_push_ready;
  logic                                kick_push;
  logic               [    QCNT_W-1:0] kick_count;

  tsy_rr_arb #(
      .N(N)
  ) u_kick_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (kick_q),
      .advance_i  (kick_push),
      .gnt_o      (kick_pick),
      .gnt_idx_o  (kick_pick_idx),
      .gnt_valid_o(kick_pick_valid)
  );

  assign kick_push = kick_pick_valid && kick_push_ready;
  assign kick_d    = (kick_q & ~(kick_push ? kick_pick : '0)) | entry_kick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q        <= '0;
      kick_action_q <= '0;
    end else begin
      kick_q <= kick_d;
      for (int unsigned i = 0; i < N; i++) begin
        if (entry_kick_i[i]) begin
          kick_action_q[i].addr   <= entry_addr_i[i];
          kick_action_q[i].active <= lookup_active_i;
          kick_action_q[i].socket <= lookup_socket_i;
          kick_action_q[i].slot   <= lookup_slot_i;
          kick_action_q[i].write  <= lookup_write_i;
        end
      end
    end
  end

  tsy_fifo #(
      .WIDTH(ACTION_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_kick_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(kick_push),
      .push_ready_o(kick_push_ready),
      .push_data_i (kick_action_q[kick_pick_idx]),
      .pop_valid_o (kick_valid_o),
      .pop_ready_i (kick_ready_i),
      .pop_data_o  (kick_o),
      .count_o     (kick_count)
  );

  // ===========================================================================
  // Yields
  // ===========================================================================

  // Registered, then applied only to an entry that still holds that line
  logic                   yield_valid_q;
  logic [ HOME_IDX_W-1:0] yield_entry_q;
  logic [LINE_ADDR_W-1:0] yield_addr_q;

  assign yield_ready_o = run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_valid_q <= 1'b0;
      yield_entry_q <= '0;
      yield_addr_q  <= '0;
    end else begin
      yield_valid_q <= yield_valid_i && yield_ready_o;
      if (yield_valid_i && yield_ready_o) begin
        yield_entry_q <= HOME_IDX_W'(yield_entry_i);
        yield_addr_q  <= yield_addr_i;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_yield
    assign entry_yield_o[i] = yield_valid_q && (yield_entry_q == HOME_IDX_W'(i))
                              && entry_busy_i[i] && (entry_addr_i[i] == yield_addr_q);
  end

  // ===========================================================================
  // Escalation pulse and idle
  // ===========================================================================

  logic escalation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escalation_q <= 1'b0;
    end else begin
      escalation_q <= pact_take;
    end
  end

  assign escalation_o = escalation_q;
  assign idle_o = lookup_idle && query_idle && (pact_count == '0) && (pdeact_count == '0)
                  && (kick_q == '0) && (kick_count == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_kick_after_lookup, entry_kick_i != '0, lookup_result_valid_i && $onehot
                 (entry_kick_i), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pact_slot, pact_take, 32'(pact_slot_i) < PT_SLOTS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_index, yield_valid_i, 32'(yield_entry_i) < N, clk_i, rst_ni)

  `TSY_ASSERT_IF(a_pact_hold, pact_valid_o && !pact_ready_i,
                 ##1 pact_valid_o && $stable({pact_write_o, pact_addr_o}), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pdeact_hold, pdeact_valid_o && !pdeact_ready_i, ##1 pdeact_valid_o && $stable
                                                                   (pdeact_slot_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_kick_hold, kick_valid_o && !kick_ready_i, ##1 kick_valid_o && $stable(kick_o),
                 clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_table_known, {pact_valid_o, pdeact_valid_o, query_valid_o, lookup_valid_o,
                                    yield_ready_o, kick_valid_o, escalation_o}, clk_i, rst_ni)

  `TSY_COVER(c_kick, kick_push, clk_i, rst_ni)
  `TSY_COVER(c_yield, entry_yield_o != '0, clk_i, rst_ni)

endmodule
