// =============================================================================
// tsy_trk_home.sv : request tracker, home-snoop path
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_home
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ SOCKET_W-1:0] socket_id_i,
    input logic [TIMEOUT_W-1:0] req_timeout_i,

    // Home snoops and their answers
    input  logic           home_snoop_valid_i,
    output logic           home_snoop_ready_o,
    input  tsy_mesh_hsnp_t home_snoop_i,

    output logic           home_rsp_valid_o,
    input  logic           home_rsp_ready_i,
    output tsy_mesh_hrsp_t home_rsp_o,

    output logic           home_data_valid_o,
    input  logic           home_data_ready_i,
    output tsy_mesh_hdat_t home_data_o,

    // Home filter port
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,

    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

    // Broadcasts
    output logic     inject_req_valid_o,
    input  logic     inject_req_ready_i,
    output tsy_pkt_t inject_req_o,

    // Tokens for the home entries
    input  logic            tokens_valid_i,
    output logic            tokens_ready_o,
    input  tsy_trk_tokens_t tokens_i,

    // Request engine
    output logic                            cancel_valid_o,
    input  logic                            cancel_ready_i,
    output tsy_rqe_cancel_t                 cancel_o,
    output logic                            done_valid_o,
    output logic            [TRK_IDX_W-1:0] done_entry_o,

    // Dirty lines written through the sink
    output logic            home_write_valid_o,
    input  logic            home_write_ready_i,
    output tsy_home_write_t home_write_o,

    input logic                 home_write_done_valid_i,
    input logic [TRK_IDX_W-1:0] home_write_done_entry_i,

    // Persistent table slots
    output logic                   pact_valid_o,
    input  logic                   pact_ready_i,
    output logic                   pact_write_o,
    output logic [LINE_ADDR_W-1:0] pact_addr_o,
    input  logic [    PSLOT_W-1:0] pact_slot_i,

    output logic               pdeact_valid_o,
    input  logic               pdeact_ready_i,
    output logic [PSLOT_W-1:0] pdeact_slot_o,

    // Marked check and line lookup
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

    // Yields from the request engine, kicks to it
    input  logic                      yield_valid_i,
    output logic                      yield_ready_o,
    input  logic [TRK_HOME_IDX_W-1:0] yield_entry_i,
    input  logic [   LINE_ADDR_W-1:0] yield_addr_i,

    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    // Victims named by full home filter sets, and the recall entry
    input logic [HF_NUM_REQ-1:0]                  victim_valid_i,
    input logic [HF_NUM_REQ-1:0][LINE_ADDR_W-1:0] victim_addr_i,

    output logic                   recall_valid_o,
    input  logic                   recall_ready_i,
    output logic                   recall_deactivate_o,
    output logic [LINE_ADDR_W-1:0] recall_addr_o,

    output logic recall_o,
    output logic retry_o,
    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned N = HOME_ENTRIES;
  localparam int unsigned QCNT_W = $clog2(HOME_QUEUE_DEPTH + 1);
  localparam int unsigned HSNP_W = $bits(tsy_mesh_hsnp_t);
  localparam int unsigned TOKENS_W = $bits(tsy_trk_tokens_t);

  // Ports stay closed until the first edge after reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Entry outputs
  // ===========================================================================

  logic                 [      N-1:0]                  entry_busy;
  logic                 [      N-1:0]                  entry_recall;
  logic                 [      N-1:0]                  entry_poll;
  logic                 [      N-1:0]                  entry_bindable;
  logic                 [      N-1:0][LINE_ADDR_W-1:0] entry_addr;
  logic                 [      N-1:0]                  entry_hf_valid;
  tsy_tag_op_e          [      N-1:0]                  entry_hf_op;
  tsy_hf_fields_t       [      N-1:0]                  entry_hf_fields;
  logic                 [      N-1:0]                  entry_answer_valid;
  tsy_trk_home_answer_e [      N-1:0]                  entry_answer_kind;
  logic                 [      N-1:0][   TXN_ID_W-1:0] entry_answer_txn;
  logic                 [      N-1:0]                  entry_data_valid;
  logic                 [      N-1:0]                  entry_data_write;
  logic                 [      N-1:0]                  entry_data_poison;
  logic                 [      N-1:0]                  entry_bcast_valid;
  logic                 [      N-1:0]                  entry_bcast_write;
  logic                 [      N-1:0]                  entry_bcast_resend;
  logic                 [      N-1:0]                  entry_cancel_valid;
  logic                 [      N-1:0][  RQE_IDX_W-1:0] entry_cancel_entry;
  logic                 [      N-1:0]                  entry_released;

  // Entry inputs
  logic                 [      N-1:0]                  entry_alloc;
  logic                 [      N-1:0]                  entry_bind;
  logic                 [      N-1:0]                  entry_tokens;
  logic                 [      N-1:0]                  entry_hf_rsp;
  logic                 [      N-1:0]                  entry_write_done;
  logic                 [      N-1:0]                  hf_grant;
  logic                 [      N-1:0]                  answer_grant;
  logic                 [      N-1:0]                  data_grant;
  logic                 [      N-1:0]                  bcast_grant;
  logic                 [      N-1:0]                  cancel_grant;

  // Persistent table side of the entries
  logic                 [      N-1:0]                  entry_lookup;
  logic                 [      N-1:0]                  entry_kick;
  logic                 [      N-1:0]                  entry_query;
  logic                 [      N-1:0]                  entry_pact;
  logic                 [      N-1:0]                  entry_pact_write;
  logic                 [      N-1:0]                  entry_pdeact;
  logic                 [      N-1:0][    PSLOT_W-1:0] entry_pdeact_slot;
  logic                 [      N-1:0]                  lookup_grant;
  logic                 [      N-1:0]                  lookup_done;
  logic                                                lookup_active;
  logic                                                lookup_other;
  logic                 [      N-1:0]                  query_grant;
  logic                 [      N-1:0]                  query_done;
  logic                                                query_marked;
  logic                 [      N-1:0]                  pact_grant;
  logic                 [      N-1:0]                  pact_accept;
  logic                 [      N-1:0]                  rslot_accept;
  logic                 [PSLOT_W-1:0]                  pact_slot;
  logic                 [      N-1:0]                  pdeact_grant;
  logic                 [      N-1:0]                  entry_yield;


  // ===========================================================================
  // Snoop and token intake
  // ===========================================================================

  logic                                                snoop_push_ready;
  logic                                                snoop_head_valid;
  logic                                                snoop_pop;
  tsy_mesh_hsnp_t                                      snoop_head;
  logic                                                tokens_push_ready;
  logic                                                tokens_head_valid;
  logic                                                tokens_pop;
  tsy_trk_tokens_t                                     tokens_head;
  logic                 [ QCNT_W-1:0]                  snoop_count;
  logic                 [ QCNT_W-1:0]                  tokens_count;

  tsy_fifo #(
      .WIDTH(HSNP_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_snoop_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(home_snoop_valid_i && run_q),
      .push_ready_o(snoop_push_ready),
      .push_data_i (home_snoop_i),
      .pop_valid_o (snoop_head_valid),
      .pop_ready_i (snoop_pop),
      .pop_data_o  (snoop_head),
      .count_o     (snoop_count)
  );

  tsy_fifo #(
      .WIDTH(TOKENS_W),
      .DEPTH(HOME_QUEUE_DEPTH)
  ) u_tokens_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tokens_valid_i && run_q),
      .push_ready_o(tokens_push_ready),
      .push_data_i (tokens_i),
      .pop_valid_o (tokens_head_valid),
      .pop_ready_i (tokens_pop),
      .pop_data_o  (tokens_head),
      .count_o     (tokens_count)
  );

  assign home_snoop_ready_o = run_q && snoop_push_ready;
  assign tokens_ready_o     = run_q && tokens_push_ready;

  // Every line has at most one entry, found by its address
  logic [N-1:0] snoop_match;
  logic [N-1:0] tokens_match;
  logic [N-1:0] free_first;
  logic         free_any;
  logic         free_two;
  logic         snoop_hit;
  logic         snoop_bind;
  logic         snoop_alloc;
  logic         snoop_refuse;
  logic         refuse_push;
  logic         tokens_hit;
  logic         tokens_alloc;
  logic [N-1:0] tokens_target;

  for (genvar i = 0; i < N; i++) begin : g_match
    assign snoop_match[i]  = entry_busy[i] && (entry_addr[i] == snoop_head.addr);
    assign tokens_match[i] = entry_busy[i] && (entry_addr[i] == tokens_head.pkt.hdr.addr);
  end

  assign free_first    = ~entry_busy & (entry_busy + 1'b1);
  assign free_any      = (entry_busy != '1);
  assign free_two      = ((~entry_busy & ~free_first) != '0);

  // A snoop binds to the line's entry or takes a free one. Tokens take a
  // free entry only when no snoop does in the same cycle, to keep one entry
  // per line.
  assign snoop_hit     = (snoop_match != '0);
  assign snoop_bind    = snoop_head_valid && snoop_hit && ((snoop_match & entry_bindable) != '0);
  assign snoop_alloc   = snoop_head_valid && !snoop_hit && free_two;
  assign snoop_pop     = snoop_bind || snoop_alloc || refuse_push;

  // A snoop that finds no free entry is retried at once. Waiting at the
  // head would block the snoops sent again that free the entries. Snoops
  // leave the last entry to tokens, which cannot be retried and would
  // otherwise block the tokens of every held entry behind them.
  assign snoop_refuse  = snoop_head_valid && !snoop_hit && !free_two;

  assign tokens_hit    = (tokens_match != '0);
  assign tokens_alloc  = tokens_head_valid && !tokens_hit && free_any && !snoop_alloc;
  assign tokens_pop    = (tokens_head_valid && tokens_hit) || tokens_alloc;
  assign tokens_target = tokens_hit ? tokens_match : free_first;

  logic                   victim_valid;
  logic [LINE_ADDR_W-1:0] victim_addr;
  logic                   victim_pop;
  logic                   victim_blocked;

  // A recall takes a free entry last, and its acquire binds the victim's
  // way to it. A victim whose line is already recalled is the same recall.
  // One whose line has another entry waits behind the other victims until
  // that entry is done, because the way is bound to that entry meanwhile.
  logic [          N-1:0] victim_match;
  logic                   victim_hit;
  logic                   victim_recalled;
  logic                   recall_alloc;
  logic                   recall_limit;

  for (genvar i = 0; i < N; i++) begin : g_victim_match
    assign victim_match[i] = entry_busy[i] && (entry_addr[i] == victim_addr);
  end

  // Busy entries are counted a cycle late, which only moves the reserve
  logic [HOME_IDX_W:0] busy_count_q;
  logic                recall_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= (HOME_IDX_W + 1)'($countones(entry_busy));
    end
  end

  assign recall_room = (busy_count_q < (HOME_IDX_W + 1)'(N - HOME_SPARE));

  assign victim_hit = (victim_match != '0);
  assign victim_recalled = ((victim_match & entry_recall) != '0);
  assign recall_limit = ($countones(entry_recall) < HOME_RECALLS);
  assign recall_alloc    = victim_valid && !victim_hit && recall_limit && free_any && recall_room
                           && !snoop_alloc && !tokens_alloc;
  assign victim_pop = recall_alloc || (victim_valid && victim_recalled);
  assign victim_blocked = victim_valid && victim_hit && !victim_recalled;

  tsy_trk_home_grant_t tokens_grant;

  assign tokens_grant.count    = tokens_head.pkt.hdr.tokens;
  assign tokens_grant.owner    = tokens_head.pkt.hdr.owner;
  assign tokens_grant.dirty    = tokens_head.pkt.hdr.dirty;
  assign tokens_grant.poison   = tokens_head.pkt.hdr.poison;
  assign tokens_grant.has_data = tokens_head.pkt.hdr.has_data;

  for (genvar i = 0; i < N; i++) begin : g_intake
    assign entry_alloc[i]  = (snoop_alloc || tokens_alloc || recall_alloc) && free_first[i];
    assign entry_bind[i]   = (snoop_bind && snoop_match[i]) || (snoop_alloc && free_first[i]);
    assign entry_tokens[i] = tokens_pop && tokens_target[i];
  end

  logic [LINE_ADDR_W-1:0] alloc_addr;
  logic [ HOME_IDX_W-1:0] tokens_row;

  always_comb begin
    if (snoop_alloc) begin
      alloc_addr = snoop_head.addr;
    end else if (tokens_alloc) begin
      alloc_addr = tokens_head.pkt.hdr.addr;
    end else begin
      alloc_addr = victim_addr;
    end
  end

  always_comb begin
    tokens_row = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (tokens_target[i]) begin
        tokens_row = HOME_IDX_W'(i);
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [HOME_IDX_W-1:0] rsp_row;
  logic [HOME_IDX_W-1:0] write_done_row;

  assign rsp_row        = hf_rsp_i.id[HOME_IDX_W-1:0];
  assign write_done_row = home_write_done_entry_i[HOME_IDX_W-1:0];
  assign hf_rsp_ready_o = run_q;

  for (genvar i = 0; i < N; i++) begin : g_entry
    assign entry_hf_rsp[i]     = hf_rsp_valid_i && run_q && (rsp_row == HOME_IDX_W'(i));
    assign entry_write_done[i] = home_write_done_valid_i && (write_done_row == HOME_IDX_W'(i));

    tsy_trk_home_entry u_entry (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .req_timeout_i  (req_timeout_i),
        .alloc_i        (entry_alloc[i]),
        .alloc_addr_i   (alloc_addr),
        .alloc_recall_i (recall_alloc),
        .bind_i         (entry_bind[i]),
        .bind_txn_i     (snoop_head.txn),
        .bind_unique_i  (snoop_head.opcode == MSNP_HOME_UNIQUE),
        .tokens_valid_i (entry_tokens[i]),
        .tokens_i       (tokens_grant),
        .hf_rsp_valid_i (entry_hf_rsp[i]),
        .hf_rsp_status_i(hf_rsp_i.status),
        .hf_rsp_agent_i (hf_rsp_i.agent),
        .hf_rsp_fields_i(hf_rsp_i.fields),
        .write_done_i   (entry_write_done[i]),
        .hf_grant_i     (hf_grant[i]),
        .answer_grant_i (answer_grant[i]),
        .data_grant_i   (data_grant[i]),
        .bcast_grant_i  (bcast_grant[i]),
        .cancel_grant_i (cancel_grant[i]),
        .lookup_valid_o (entry_lookup[i]),
        .lookup_grant_i (lookup_grant[i]),
        .lookup_done_i  (lookup_done[i]),
        .lookup_active_i(lookup_active),
        .lookup_other_i (lookup_other),
        .kick_o         (entry_kick[i]),
        .query_valid_o  (entry_query[i]),
        .query_grant_i  (query_grant[i]),
        .query_done_i   (query_done[i]),
        .query_marked_i (query_marked),
        .pact_valid_o   (entry_pact[i]),
        .pact_write_o   (entry_pact_write[i]),
        .pact_grant_i   (pact_grant[i]),
        .pact_accept_i  (pact_accept[i]),
        .pact_slot_i    (rslot_accept[i] ? PSLOT_W'(PT_RECALL_SLOT) : pact_slot),
        .pdeact_valid_o (entry_pdeact[i]),
        .pdeact_grant_i (pdeact_grant[i]),
        .pdeact_slot_o  (entry_pdeact_slot[i]),
        .yield_i        (entry_yield[i]),
        .busy_o         (entry_busy[i]),
        .recall_o       (entry_recall[i]),
        .bindable_o     (entry_bindable[i]),
        .addr_o         (entry_addr[i]),
        .hf_valid_o     (entry_hf_valid[i]),
        .hf_op_o        (entry_hf_op[i]),
        .hf_fields_o    (entry_hf_fields[i]),
        .answer_valid_o (entry_answer_valid[i]),
        .answer_kind_o  (entry_answer_kind[i]),
        .answer_txn_o   (entry_answer_txn[i]),
        .data_valid_o   (entry_data_valid[i]),
        .data_write_o   (entry_data_write[i]),
        .data_poison_o  (entry_data_poison[i]),
        .bcast_valid_o  (entry_bcast_valid[i]),
        .bcast_write_o  (entry_bcast_write[i]),
        .bcast_resend_o (entry_bcast_resend[i]),
        .cancel_valid_o (entry_cancel_valid[i]),
        .cancel_entry_o (entry_cancel_entry[i]),
        .released_o     (entry_released[i]),
        .poll_o         (entry_poll[i])
    );
  end

  // ===========================================================================
  // Persistent table
  // ===========================================================================

  logic table_idle;

  tsy_trk_home_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .run_i                (run_q),
      .socket_id_i          (socket_id_i),
      .entry_busy_i         (entry_busy),
      .entry_recall_i       (entry_recall),
      .entry_addr_i         (entry_addr),
      .victim_valid_i       (victim_valid_i),
      .victim_addr_i        (victim_addr_i),
      .victim_valid_o       (victim_valid),
      .victim_addr_o        (victim_addr),
      .victim_pop_i         (victim_pop),
      .victim_blocked_i     (victim_blocked),
      .entry_lookup_i       (entry_lookup),
      .entry_lookup_grant_o (lookup_grant),
      .entry_lookup_done_o  (lookup_done),
      .entry_lookup_active_o(lookup_active),
      .entry_lookup_other_o (lookup_other),
      .entry_kick_i         (entry_kick),
      .entry_query_i        (entry_query),
      .entry_query_grant_o  (query_grant),
      .entry_query_done_o   (query_done),
      .entry_query_marked_o (query_marked),
      .entry_pact_i         (entry_pact),
      .entry_pact_write_i   (entry_pact_write),
      .entry_pact_grant_o   (pact_grant),
      .entry_pact_accept_o  (pact_accept),
      .entry_rslot_accept_o (rslot_accept),
      .entry_pact_slot_o    (pact_slot),
      .entry_pdeact_i       (entry_pdeact),
      .entry_pdeact_slot_i  (entry_pdeact_slot),
      .entry_pdeact_grant_o (pdeact_grant),
      .entry_yield_o        (entry_yield),
      .pact_valid_o         (pact_valid_o),
      .pact_ready_i         (pact_ready_i),
      .pact_write_o         (pact_write_o),
      .pact_addr_o          (pact_addr_o),
      .pact_slot_i          (pact_slot_i),
      .pdeact_valid_o       (pdeact_valid_o),
      .pdeact_ready_i       (pdeact_ready_i),
      .pdeact_slot_o        (pdeact_slot_o),
      .query_valid_o        (query_valid_o),
      .query_ready_i        (query_ready_i),
      .query_addr_o         (query_addr_o),
      .query_result_valid_i (query_result_valid_i),
      .query_marked_i       (query_marked_i),
      .lookup_valid_o       (lookup_valid_o),
      .lookup_ready_i       (lookup_ready_i),
      .lookup_addr_o        (lookup_addr_o),
      .lookup_result_valid_i(lookup_result_valid_i),
      .lookup_active_i      (lookup_active_i),
      .lookup_socket_i      (lookup_socket_i),
      .lookup_slot_i        (lookup_slot_i),
      .lookup_write_i       (lookup_write_i),
      .yield_valid_i        (yield_valid_i),
      .yield_ready_o        (yield_ready_o),
      .yield_entry_i        (yield_entry_i),
      .yield_addr_i         (yield_addr_i),
      .kick_valid_o         (kick_valid_o),
      .kick_ready_i         (kick_ready_i),
      .kick_o               (kick_o),
      .recall_valid_o       (recall_valid_o),
      .recall_ready_i       (recall_ready_i),
      .recall_deactivate_o  (recall_deactivate_o),
      .recall_addr_o        (recall_addr_o),
      .recall_o             (recall_o),
      .escalation_o         (escalation_o),
      .idle_o               (table_idle)
  );

  // ===========================================================================
  // Line buffers and output queues
  // ===========================================================================

  logic out_idle;
  logic resend;

  tsy_trk_home_out u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .socket_id_i         (socket_id_i),
      .entry_addr_i        (entry_addr),
      .entry_hf_valid_i    (entry_hf_valid),
      .entry_hf_op_i       (entry_hf_op),
      .entry_hf_fields_i   (entry_hf_fields),
      .entry_answer_valid_i(entry_answer_valid),
      .entry_answer_kind_i (entry_answer_kind),
      .entry_answer_txn_i  (entry_answer_txn),
      .entry_data_valid_i  (entry_data_valid),
      .entry_data_write_i  (entry_data_write),
      .entry_data_poison_i (entry_data_poison),
      .entry_bcast_valid_i (entry_bcast_valid),
      .entry_bcast_write_i (entry_bcast_write),
      .entry_bcast_resend_i(entry_bcast_resend),
      .entry_cancel_valid_i(entry_cancel_valid),
      .entry_cancel_entry_i(entry_cancel_entry),
      .hf_grant_o          (hf_grant),
      .answer_grant_o      (answer_grant),
      .data_grant_o        (data_grant),
      .bcast_grant_o       (bcast_grant),
      .cancel_grant_o      (cancel_grant),
      .refuse_i            (snoop_refuse),
      .refuse_txn_i        (snoop_head.txn),
      .refuse_push_o       (refuse_push),
      .line_write_i        (tokens_pop && tokens_head.pkt.hdr.has_data),
      .line_row_i          (tokens_row),
      .line_data_i         (tokens_head.pkt.data),
      .hf_req_valid_o      (hf_req_valid_o),
      .hf_req_ready_i      (hf_req_ready_i),
      .hf_req_o            (hf_req_o),
      .home_rsp_valid_o    (home_rsp_valid_o),
      .home_rsp_ready_i    (home_rsp_ready_i),
      .home_rsp_o          (home_rsp_o),
      .home_data_valid_o   (home_data_valid_o),
      .home_data_ready_i   (home_data_ready_i),
      .home_data_o         (home_data_o),
      .home_write_valid_o  (home_write_valid_o),
      .home_write_ready_i  (home_write_ready_i),
      .home_write_o        (home_write_o),
      .inject_req_valid_o  (inject_req_valid_o),
      .inject_req_ready_i  (inject_req_ready_i),
      .inject_req_o        (inject_req_o),
      .cancel_valid_o      (cancel_valid_o),
      .cancel_ready_i      (cancel_ready_i),
      .cancel_o            (cancel_o),
      .resend_o            (resend),
      .idle_o              (out_idle)
  );

  // ===========================================================================
  // Pulses and idle
  // ===========================================================================

  // Tokens that token arrival handed over before the release reached the
  // filter can still land after the release answer. The done pulse is held
  // back HOME_DONE_DELAY cycles and dropped when such tokens land, so that a
  // waiting engine entry does not take the way before the entry binds it
  // again. It then leaves from a register one cycle later, because the
  // token queue's entry match is too deep to follow the clock tree's delay
  // into an output port.
  logic [HOME_DONE_DELAY-1:0]                 done_valid_q;
  logic [HOME_DONE_DELAY-1:0][HOME_IDX_W-1:0] done_row_q;
  logic [HOME_DONE_DELAY-1:0]                 done_keep;
  logic                                       done_out_valid_q;
  logic [     HOME_IDX_W-1:0]                 done_out_row_q;
  logic                                       retry_q;
  logic                                       idle_q;
  logic                                       idle_d;

  for (genvar k = 0; k < HOME_DONE_DELAY; k++) begin : g_done_keep
    assign done_keep[k] = done_valid_q[k] && !entry_tokens[done_row_q[k]];
  end

  assign idle_d = (entry_busy == '0) && (snoop_count == '0) && (tokens_count == '0) && out_idle
                  && table_idle && (done_valid_q == '0) && !done_out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q     <= '0;
      done_row_q       <= '0;
      done_out_valid_q <= 1'b0;
      done_out_row_q   <= '0;
      retry_q          <= 1'b0;
      idle_q           <= 1'b0;
    end else begin
      done_valid_q     <= {done_keep[HOME_DONE_DELAY-2:0], (entry_released != '0)};
      done_row_q       <= {done_row_q[HOME_DONE_DELAY-2:0], rsp_row};
      done_out_valid_q <= done_keep[HOME_DONE_DELAY-1];
      done_out_row_q   <= done_row_q[HOME_DONE_DELAY-1];
      retry_q          <= resend;
      idle_q           <= idle_d;
    end
  end

  assign done_valid_o = done_out_valid_q;
  assign done_entry_o = TRK_IDX_W'(TRK_HOME_BASE) + TRK_IDX_W'(done_out_row_q);
  assign retry_o      = retry_q;

  // Entries that were taken for a recall, until they are taken again
  logic [N-1:0] recalled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recalled_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (entry_alloc[i]) begin
          recalled_q[i] <= recall_alloc;
        end
      end
    end
  end

  // Lookups and marked checks started by the HOME_POLL backstop
  logic poll_fire;

  assign poll_fire = (entry_poll != '0);
  assign idle_o    = idle_q;

  // The line address finds the entry, so the delivery hint is not needed
  logic unused_tokens_entry;
  logic unused_hf_rsp_fields;
  assign unused_tokens_entry  = ^tokens_head.entry;
  assign unused_hf_rsp_fields = ^{hf_rsp_i.id, hf_rsp_i.addr, hf_rsp_i.way, hf_rsp_i.state};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_one_entry_per_snoop_line, snoop_head_valid, $onehot0(snoop_match), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_entry_per_tokens_line, tokens_head_valid, $onehot0(tokens_match), clk_i,
                 rst_ni)
  `TSY_ASSERT(a_one_release_a_cycle, $onehot0(entry_released), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_ours, hf_rsp_valid_i,
                 (32'(hf_rsp_i.id) >= TRK_HOME_BASE) && (32'(hf_rsp_i.id) < TRK_HOME_BASE + N),
                 clk_i, rst_ni)
  // A full set answers with the victim's line
  `TSY_ASSERT_IF(a_rsp_line, hf_rsp_valid_i && (hf_rsp_i.status != TRS_SET_FULL),
                 hf_rsp_i.addr == entry_addr[rsp_row], clk_i, rst_ni)
  // A recall releases its own line, never a way by its index
  `TSY_ASSERT_IF(
      a_recall_release_own_line, (entry_released & recalled_q) != '0,
      (hf_rsp_i.status inside {TRS_OK, TRS_FREED}) && (hf_rsp_i.addr == entry_addr[rsp_row]),
      clk_i, rst_ni)
  `TSY_ASSERT_IF(
      a_write_done_ours, home_write_done_valid_i,
      (32'(home_write_done_entry_i) >= TRK_HOME_BASE) && (32'(home_write_done_entry_i) < TRK_HOME_BASE + N),
      clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_opcode, snoop_head_valid,
                 (snoop_head.opcode == MSNP_HOME_SHARED) || (snoop_head.opcode == MSNP_HOME_UNIQUE),
                 clk_i, rst_ni)

  // Streams hold until taken
  `TSY_ASSERT_IF(a_hf_req_hold, hf_req_valid_o && !hf_req_ready_i, ##1 hf_req_valid_o && $stable
                                                                   (hf_req_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_home_rsp_hold, home_rsp_valid_o && !home_rsp_ready_i,
                 ##1 home_rsp_valid_o && $stable(home_rsp_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_home_data_hold, home_data_valid_o && !home_data_ready_i,
                 ##1 home_data_valid_o && $stable(home_data_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_inject_hold, inject_req_valid_o && !inject_req_ready_i,
                 ##1 inject_req_valid_o && $stable(inject_req_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_cancel_hold, cancel_valid_o && !cancel_ready_i, ##1 cancel_valid_o && $stable
                                                                   (cancel_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_home_write_hold, home_write_valid_o && !home_write_ready_i,
                 ##1 home_write_valid_o && $stable(home_write_o), clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_handshakes_known, {home_snoop_ready_o, home_rsp_valid_o, home_data_valid_o,
                                         hf_req_valid_o, hf_rsp_ready_o, inject_req_valid_o,
                                         tokens_ready_o, cancel_valid_o, done_valid_o,
                                         home_write_valid_o, recall_valid_o, recall_o, retry_o,
                                         idle_o}, clk_i, rst_ni)

  `TSY_COVER(c_snoop_bind, snoop_bind, clk_i, rst_ni)
  `TSY_COVER(c_tokens_alloc, tokens_alloc, clk_i, rst_ni)
  `TSY_COVER(c_snoop_refuse, refuse_push, clk_i, rst_ni)
  `TSY_COVER(c_poll, poll_fire, clk_i, rst_ni)
  `TSY_COVER(c_recall_alloc, recall_alloc, clk_i, rst_ni)
  `TSY_COVER(c_recall_spare, victim_valid && !victim_hit && free_any && !recall_room, clk_i, rst_ni)
  `TSY_COVER(c_recall_limit, victim_valid && !victim_hit && !recall_limit, clk_i, rst_ni)
  `TSY_COVER(c_recall_blocked, victim_blocked, clk_i, rst_ni)
  `TSY_COVER(c_recalls_three, $countones(entry_recall) >= 3, clk_i, rst_ni)

endmodule
