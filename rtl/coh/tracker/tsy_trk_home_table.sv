// =============================================================================
// tsy_trk_home_table.sv : home entries towards the persistent table
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home_table
  import tsy_pkg::*;
  import tsy_hfilter_pkg::*;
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
    input logic [HOME_ENTRIES-1:0]                  entry_recall_i,
    input logic [HOME_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_addr_i,

    // Victims of full sets, offered to a free entry as a recall
    input  logic [ HF_NUM_REQ-1:0]                  victim_valid_i,
    input  logic [ HF_NUM_REQ-1:0][LINE_ADDR_W-1:0] victim_addr_i,
    output logic                                    victim_valid_o,
    output logic [LINE_ADDR_W-1:0]                  victim_addr_o,
    input  logic                                    victim_pop_i,
    input  logic                                    victim_blocked_i,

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
    output logic [HOME_ENTRIES-1:0] entry_rslot_accept_o,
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

    output logic                   recall_valid_o,
    input  logic                   recall_ready_i,
    output logic                   recall_deactivate_o,
    output logic [LINE_ADDR_W-1:0] recall_addr_o,

    output logic recall_o,
    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned N = HOME_ENTRIES;
  localparam int unsigned QCNT_W = $clog2(HOME_QUEUE_DEPTH + 1);
  localparam int unsigned PACT_W = $bits(tsy_trk_home_pact_t);
  localparam int unsigned ACTION_W = $bits(tsy_ptable_action_t);
  localparam int unsigned VICTIM_IDX_W = $clog2(HF_NUM_REQ);

  // Grants and acceptance of the recall slot, shared with the slot streams
  logic [         N-1:0] recall_act_grant;
  logic [         N-1:0] recall_deact_grant;
  logic                  recall_accept;
  logic [HOME_IDX_W-1:0] recall_entry_q;
  logic                  rslot_busy_q;

  // Recalls that hold or wait for one of the four persistent slots, and
  // their deactivates still queued towards the table. A slot is counted
  // until its deactivate leaves, so that a new recall's activate can never
  // reach the slots ahead of it.
  logic [         N-1:0] recall_pslot_q;
  logic [  HOME_IDX_W:0] recall_leaving_q;
  logic                  pslot_open;
  logic [         N-1:0] recall_ask;
  logic [         N-1:0] rslot_deact;

  assign recall_ask = entry_recall_i & entry_pact_i;
  assign pslot_open = (($countones(recall_pslot_q) + 32'(recall_leaving_q)) < HOME_RECALL_PSLOTS);

  for (genvar i = 0; i < N; i++) begin : g_rslot_deact
    assign rslot_deact[i] = entry_pdeact_i[i]
                            && (entry_pdeact_slot_i[i] == PSLOT_W'(PT_RECALL_SLOT));
  end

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

  // A recall asks for a persistent slot only while another recall holds the
  // recall slot, and only while fewer than HOME_RECALL_PSLOTS recalls hold one
  logic               [         N-1:0] pact_ask;

  assign pact_ask = (entry_pact_i & ~entry_recall_i)
                    | ((rslot_busy_q && pslot_open) ? recall_ask : '0);

  tsy_rr_arb #(
      .N(N)
  ) u_pact_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pact_ask),
      .advance_i  (pact_push),
      .gnt_o      (pact_pick),
      .gnt_idx_o  (pact_pick_idx),
      .gnt_valid_o(pact_pick_valid)
  );

  assign pact_push            = pact_pick_valid && pact_push_ready;
  assign entry_pact_grant_o   = (pact_push ? pact_pick : '0) | recall_act_grant;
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
    assign entry_pact_accept_o[i] = (pact_take && (pact_head.entry == HOME_IDX_W'(i)))
                                    || (recall_accept && (recall_entry_q == HOME_IDX_W'(i)));
  end

  for (genvar i = 0; i < N; i++) begin : g_rslot_accept
    assign entry_rslot_accept_o[i] = recall_accept && (recall_entry_q == HOME_IDX_W'(i));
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
  logic                  pdeact_head_recall;
  logic                  pdeact_leave;
  logic                  pdeact_recall_leave;

  tsy_rr_arb #(
      .N(N)
  ) u_pdeact_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (entry_pdeact_i & ~rslot_deact),
      .advance_i  (pdeact_push),
      .gnt_o      (pdeact_pick),
      .gnt_idx_o  (pdeact_pick_idx),
      .gnt_valid_o(pdeact_pick_valid)
  );

  assign pdeact_push          = pdeact_pick_valid && pdeact_push_ready;
  assign entry_pdeact_grant_o = (pdeact_push ? pdeact_pick : '0) | recall_deact_grant;

  tsy_fifo #(
      .WIDTH(PSLOT_W + 1),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_pdeact_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(pdeact_push),
      .push_ready_o(pdeact_push_ready),
      .push_data_i ({recall_pslot_q[pdeact_pick_idx], entry_pdeact_slot_i[pdeact_pick_idx]}),
      .pop_valid_o (pdeact_valid_o),
      .pop_ready_i (pdeact_ready_i),
      .pop_data_o  ({pdeact_head_recall, pdeact_slot_o}),
      .count_o     (pdeact_count)
  );

  assign pdeact_leave        = pdeact_valid_o && pdeact_ready_i;
  assign pdeact_recall_leave = pdeact_leave && pdeact_head_recall;

  // ===========================================================================
  // Victims of full sets
  // ===========================================================================

  // Victims are hints. One is taken a cycle and the others are dropped,
  // because the requester that met the full set acquires again and names a
  // victim again.
  logic [  HF_NUM_REQ-1:0]                  victim_in_q;
  logic [  HF_NUM_REQ-1:0][LINE_ADDR_W-1:0] victim_in_addr_q;
  logic [  HF_NUM_REQ-1:0]                  victim_pick;
  logic [VICTIM_IDX_W-1:0]                  victim_pick_idx;
  logic                                     victim_pick_valid;
  logic                                     victim_new_q;
  logic [ LINE_ADDR_W-1:0]                  victim_new_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_in_q       <= '0;
      victim_in_addr_q  <= '0;
      victim_new_q      <= 1'b0;
      victim_new_addr_q <= '0;
    end else begin
      victim_in_q  <= run_i ? victim_valid_i : '0;
      victim_new_q <= victim_pick_valid;
      for (int unsigned p = 0; p < HF_NUM_REQ; p++) begin
        if (victim_valid_i[p]) begin
          victim_in_addr_q[p] <= victim_addr_i[p];
        end
      end
      if (victim_pick_valid) begin
        victim_new_addr_q <= victim_in_addr_q[victim_pick_idx];
      end
    end
  end

  tsy_rr_arb #(
      .N(HF_NUM_REQ)
  ) u_victim_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (victim_in_q),
      .advance_i  (victim_pick_valid),
      .gnt_o      (victim_pick),
      .gnt_idx_o  (victim_pick_idx),
      .gnt_valid_o(victim_pick_valid)
  );

  logic unused_victim_pick;
  assign unused_victim_pick = ^victim_pick;

  // Victims wait in order for a home entry. A victim already waiting or
  // held by an entry names a line that has its recall, so it is not kept
  // twice. One that finds the queue full is not kept either, and the set is
  // named again when its requester retries.
  logic [     HOME_VICTIMS-1:0][LINE_ADDR_W-1:0] victim_addr_q;
  logic [HOME_VICTIM_IDX_W-1:0]                  victim_head_q;
  logic [HOME_VICTIM_IDX_W-1:0]                  victim_tail_q;
  logic [  HOME_VICTIM_IDX_W:0]                  victim_count_q;
  logic [     HOME_VICTIMS-1:0]                  victim_live;
  logic [     HOME_VICTIMS-1:0]                  victim_known_slot;
  logic [                N-1:0]                  victim_known_entry;
  logic                                          victim_store;
  logic                                          victim_rotate;
  logic                                          victim_full;

  for (genvar v = 0; v < HOME_VICTIMS; v++) begin : g_victim_known
    logic [HOME_VICTIM_IDX_W-1:0] age;
    assign age                  = HOME_VICTIM_IDX_W'(v) - victim_head_q;
    assign victim_live[v]       = ((HOME_VICTIM_IDX_W + 1)'(age) < victim_count_q);
    assign victim_known_slot[v] = victim_live[v] && (victim_addr_q[v] == victim_new_addr_q);
  end

  for (genvar i = 0; i < N; i++) begin : g_victim_entry
    assign victim_known_entry[i] = entry_busy_i[i] && (entry_addr_i[i] == victim_new_addr_q);
  end

  // A head whose line has another entry goes to the back while a store
  // does not take the write port
  assign victim_full = (victim_count_q == (HOME_VICTIM_IDX_W + 1)'(HOME_VICTIMS));
  assign victim_store  = victim_new_q && (victim_known_slot == '0) && (victim_known_entry == '0)
                         && !victim_full;
  assign victim_rotate = victim_blocked_i && !victim_store
                         && (victim_count_q > (HOME_VICTIM_IDX_W + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_addr_q  <= '0;
      victim_head_q  <= '0;
      victim_tail_q  <= '0;
      victim_count_q <= '0;
    end else begin
      if (victim_store) begin
        victim_addr_q[victim_tail_q] <= victim_new_addr_q;
      end else if (victim_rotate) begin
        victim_addr_q[victim_tail_q] <= victim_addr_o;
      end
      if (victim_store || victim_rotate) begin
        victim_tail_q <= victim_tail_q + 1'b1;
      end
      if (victim_pop_i || victim_rotate) begin
        victim_head_q <= victim_head_q + 1'b1;
      end
      victim_count_q <= victim_count_q + (HOME_VICTIM_IDX_W + 1)'(victim_store)
                        - (HOME_VICTIM_IDX_W + 1)'(victim_pop_i);
    end
  end

  assign victim_addr_o  = victim_addr_q[victim_head_q];
  assign victim_valid_o = (victim_count_q != '0);

  // ===========================================================================
  // Recall slot
  // ===========================================================================

  // One recall holds the recall slot at a time, so its activate and
  // deactivate pass one register in order. The deactivate is granted only
  // when the table takes it, so that the entry, and any later activate for
  // the same line, waits behind it.
  logic                   recall_valid_q;
  logic                   recall_deact_q;
  logic [LINE_ADDR_W-1:0] recall_addr_q;
  logic                   recall_act_want;
  logic                   recall_deact_want;
  logic                   recall_load;
  logic                   recall_take;
  logic [ HOME_IDX_W-1:0] recall_row;
  logic                   recall_event_q;

  assign recall_load       = run_i && !recall_valid_q;
  assign recall_act_want   = !rslot_busy_q && (recall_ask != '0);
  assign recall_deact_want = (rslot_deact != '0);

  // The holder's deactivate, else the lowest recall that asks
  always_comb begin
    recall_row = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (recall_deact_want ? rslot_deact[i] : recall_ask[i]) begin
        recall_row = HOME_IDX_W'(i);
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_recall_grant
    assign recall_act_grant[i] = recall_load && recall_act_want && !recall_deact_want
                                 && (recall_row == HOME_IDX_W'(i));
    assign recall_deact_grant[i] = recall_take && recall_deact_q
                                   && (recall_entry_q == HOME_IDX_W'(i));
  end

  assign recall_take   = recall_valid_q && recall_ready_i;
  assign recall_accept = recall_take && !recall_deact_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_valid_q <= 1'b0;
      recall_deact_q <= 1'b0;
      recall_entry_q <= '0;
      recall_addr_q  <= '0;
      rslot_busy_q   <= 1'b0;
    end else begin
      if (recall_take) begin
        recall_valid_q <= 1'b0;
      end
      if (recall_take && recall_deact_q) begin
        rslot_busy_q <= 1'b0;
      end
      if (recall_load && (recall_act_want || recall_deact_want)) begin
        recall_valid_q <= 1'b1;
        recall_deact_q <= recall_deact_want;
        recall_entry_q <= recall_row;
        recall_addr_q  <= entry_addr_i[recall_row];
        rslot_busy_q   <= 1'b1;
      end
    end
  end

  assign recall_valid_o      = recall_valid_q;
  assign recall_deactivate_o = recall_deact_q;
  assign recall_addr_o       = recall_addr_q;

  // Recalls in persistent slots are counted from the push of their
  // activate to the departure of their deactivate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_pslot_q   <= '0;
      recall_leaving_q <= '0;
    end else begin
      recall_leaving_q <= recall_leaving_q
                          + (HOME_IDX_W + 1)'(pdeact_push && recall_pslot_q[pdeact_pick_idx])
                          - (HOME_IDX_W + 1)'(pdeact_recall_leave);
      for (int unsigned i = 0; i < N; i++) begin
        if (pact_push && (pact_pick_idx == HOME_IDX_W'(i)) && entry_recall_i[i]) begin
          recall_pslot_q[i] <= 1'b1;
        end else if (pdeact_push && (pdeact_pick_idx == HOME_IDX_W'(i))) begin
          recall_pslot_q[i] <= 1'b0;
        end
      end
    end
  end

  // One pulse for every recall whose deactivate leaves. Two can leave in
  // one cycle, so the pulses wait in a count.
  logic [HOME_IDX_W:0] recall_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_events_q <= '0;
      recall_event_q  <= 1'b0;
    end else begin
      recall_events_q <= recall_events_q + (HOME_IDX_W + 1)'(recall_take && recall_deact_q)
                         + (HOME_IDX_W + 1)'(pdeact_recall_leave)
                         - (HOME_IDX_W + 1)'(recall_events_q != '0);
      recall_event_q <= (recall_events_q != '0);
    end
  end

  assign recall_o = recall_event_q;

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
      escalation_q <= pact_take && !recall_pslot_q[pact_head.entry];
    end
  end

  assign escalation_o = escalation_q;
  assign idle_o = lookup_idle && query_idle && (pact_count == '0) && (pdeact_count == '0)
                  && (kick_q == '0) && (kick_count == '0) && (victim_in_q == '0)
                  && !victim_new_q && (victim_count_q == '0) && !recall_valid_q
                  && (recall_events_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_kick_after_lookup, entry_kick_i != '0, lookup_result_valid_i && $onehot
                 (entry_kick_i), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pact_slot, pact_take, 32'(pact_slot_i) < PT_SLOTS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_index, yield_valid_i, 32'(yield_entry_i) < N, clk_i, rst_ni)
  `TSY_ASSERT(a_one_rslot_deact, $onehot0(rslot_deact), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rslot_deact_holder, recall_deact_want, rslot_busy_q, clk_i, rst_ni)
  `TSY_ASSERT(a_recall_pslots, ($countones(recall_pslot_q)
              + 32'(recall_leaving_q)) <= HOME_RECALL_PSLOTS, clk_i, rst_ni)
  `TSY_ASSERT(a_recall_events, 32'(recall_events_q) <= N, clk_i, rst_ni)
  `TSY_ASSERT(a_recall_entries, $countones(entry_recall_i) <= HOME_RECALLS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_recall_pslot_not_rslot, pact_push, !(recall_act_grant[pact_pick_idx]), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_victim_pop, victim_pop_i, victim_valid_o && !victim_blocked_i, clk_i, rst_ni)
  `TSY_ASSERT(a_victim_count, victim_count_q <= (HOME_VICTIM_IDX_W + 1)'(HOME_VICTIMS), clk_i,
              rst_ni)
  `TSY_ASSERT_IF(a_victim_no_twice, victim_store, (victim_known_slot == '0), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_recall_hold, recall_valid_o && !recall_ready_i,
                 ##1 recall_valid_o && $stable({recall_deactivate_o, recall_addr_o}), clk_i, rst_ni)

  `TSY_ASSERT_IF(a_pact_hold, pact_valid_o && !pact_ready_i,
                 ##1 pact_valid_o && $stable({pact_write_o, pact_addr_o}), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pdeact_hold, pdeact_valid_o && !pdeact_ready_i, ##1 pdeact_valid_o && $stable
                                                                   (pdeact_slot_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_kick_hold, kick_valid_o && !kick_ready_i, ##1 kick_valid_o && $stable(kick_o),
                 clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_table_known, {pact_valid_o, pdeact_valid_o, query_valid_o, lookup_valid_o,
                                    yield_ready_o, kick_valid_o, escalation_o, recall_valid_o,
                                    recall_o, victim_valid_o}, clk_i, rst_ni)
  `TSY_ASSERT(a_victim_store_known, !$isunknown({victim_store, victim_rotate}), clk_i, rst_ni)

  `TSY_COVER(c_kick, kick_push, clk_i, rst_ni)
  `TSY_COVER(c_yield, entry_yield_o != '0, clk_i, rst_ni)
  `TSY_COVER(c_victim_store, victim_store, clk_i, rst_ni)
  `TSY_COVER(c_victim_rotate, victim_rotate, clk_i, rst_ni)
  `TSY_COVER(c_victim_full, victim_new_q && victim_full, clk_i, rst_ni)
  `TSY_COVER(c_recall_pslot, pact_push && entry_recall_i[pact_pick_idx], clk_i, rst_ni)
  `TSY_COVER(c_recall_pslots_full, rslot_busy_q && !pslot_open && (recall_ask != '0), clk_i, rst_ni)
  `TSY_COVER(c_recall_done, recall_event_q, clk_i, rst_ni)
  `TSY_COVER(c_recall_events_two, recall_take && recall_deact_q && pdeact_recall_leave, clk_i,
             rst_ni)

endmodule
