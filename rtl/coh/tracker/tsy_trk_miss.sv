// =============================================================================
// tsy_trk_miss.sv : local-miss path of the request tracker
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [      SOCKET_W-1:0] socket_id_i,
    input logic [ HOME_LSB_BITS-1:0] home_lsb_i,
    input logic [     TIMEOUT_W-1:0] req_timeout_i,

    // Cluster requests, acknowledges and write data
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  tsy_mesh_creq_t req_i,

    input  logic           ack_valid_i,
    output logic           ack_ready_o,
    input  tsy_mesh_cack_t ack_i,

    input  logic            write_data_valid_i,
    output logic            write_data_ready_o,
    input  tsy_mesh_cwdat_t write_data_i,

    // Answers to the clusters
    output logic           rsp_valid_o,
    input  logic           rsp_ready_i,
    output tsy_mesh_crsp_t rsp_o,

    output logic           data_valid_o,
    input  logic           data_ready_i,
    output tsy_mesh_cdat_t data_o,

    // Cluster snoops
    output logic              snoop_valid_o,
    input  logic              snoop_ready_i,
    output tsy_mesh_snp_req_t snoop_o,

    input  logic               snoop_done_valid_i,
    output logic               snoop_done_ready_o,
    input  tsy_mesh_snp_done_t snoop_done_i,

    // Token cache ports {TC_PORT_COPIES, TC_PORT_MISS}
    output logic        [1:0] tc_req_valid_o,
    input  logic        [1:0] tc_req_ready_i,
    output tsy_tc_req_t [1:0] tc_req_o,
    input  logic        [1:0] tc_rsp_valid_i,
    output logic        [1:0] tc_rsp_ready_o,
    input  tsy_tc_rsp_t [1:0] tc_rsp_i,

    // Victims of token cache sets over their way limit
    input logic                   tc_post_valid_i,
    input logic [LINE_ADDR_W-1:0] tc_post_addr_i,

    // Ways freed in the token cache
    input tsy_tag_freed_t [TC_BANKS-1:0] tc_freed_i,

    // Router injection
    output logic     inject_req_valid_o,
    input  logic     inject_req_ready_i,
    output tsy_pkt_t inject_req_o,

    output logic     inject_wb_valid_o,
    input  logic     inject_wb_ready_i,
    output tsy_pkt_t inject_wb_o,

    output logic     inject_rsp_valid_o,
    input  logic     inject_rsp_ready_i,
    output tsy_pkt_t inject_rsp_o,

    // Tokens for entries below TRK_HOME_BASE
    input  logic            tokens_valid_i,
    output logic            tokens_ready_o,
    input  tsy_trk_tokens_t tokens_i,

    // Entries unbound from their lines, and engine entries that were
    output logic                 done_valid_o,
    output logic [TRK_IDX_W-1:0] done_entry_o,
    input  logic                 engine_done_valid_i,
    input  logic [RQE_IDX_W-1:0] engine_done_entry_i,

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
    input  logic [TRK_MISS_IDX_W-1:0] yield_entry_i,
    input  logic [   LINE_ADDR_W-1:0] yield_addr_i,

    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    output logic retry_o,
    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned N = TRK_MISS_ENTRIES;
  localparam int unsigned IDX_W = TRK_MISS_IDX_W;
  localparam int unsigned PKT_W = $bits(tsy_pkt_t);
  localparam int unsigned SNOOP_W = $bits(tsy_mesh_snp_req_t);
  localparam int unsigned TC_REQ_W = $bits(tsy_tc_req_t);

  // ===========================================================================
  // Entry events and status
  // ===========================================================================

  logic               [        N-1:0]                   alloc_vec;
  logic               [        N-1:0]                   tag_take;
  logic               [        N-1:0]                   acq_vec;
  logic               [        N-1:0]                   rel_done_vec;
  logic               [        N-1:0]                   head_vec;
  logic               [        N-1:0]                   wake_vec;
  logic               [        N-1:0]                   has_next_q;
  logic               [        N-1:0]                   bcast_take;
  logic               [        N-1:0]                   token_vec;
  logic               [        N-1:0]                   snoop_take;
  logic               [        N-1:0]                   snoop_done_vec;
  logic               [        N-1:0]                   leave_vec;
  logic               [        N-1:0]                   grant_take;
  logic               [        N-1:0]                   lookup_take;
  logic               [        N-1:0]                   lookup_vec;
  logic               [        N-1:0]                   query_take;
  logic               [        N-1:0]                   query_vec;
  logic               [        N-1:0]                   inherit_vec;
  logic               [        N-1:0]                   kick_take;
  logic               [        N-1:0]                   yield_vec;
  logic               [        N-1:0]                   evict_wake_vec;
  logic               [        N-1:0]                   set_freed_q;
  logic               [        N-1:0]                   backstop;

  logic               [        N-1:0]                   want_tag;
  logic               [        N-1:0]                   tag_release;
  logic               [        N-1:0]                   want_bcast;
  logic               [        N-1:0]                   bcast_write;
  logic               [        N-1:0]                   bcast_retry;
  logic               [        N-1:0]                   want_snoop;
  logic               [        N-1:0]                   want_grant;
  logic               [        N-1:0]                   busy;
  logic               [        N-1:0]                   busy_next;
  logic               [        N-1:0]                   accepting;
  logic               [        N-1:0]                   rel_wait;
  logic               [        N-1:0]                   yield_wait;
  logic               [        N-1:0]                   want_lookup;
  logic               [        N-1:0]                   want_query;
  logic               [        N-1:0]                   want_kick;
  logic               [        N-1:0]                   decide;
  tsy_trk_lookup_ev_t [        N-1:0]                   kick_payload;

  tsy_tc_fields_t     [        N-1:0]                   release_fields;
  tsy_msnp_op_e       [        N-1:0]                   snoop_opcode;
  logic               [        N-1:0][NUM_CLUSTERS-1:0] snoop_presence;
  tsy_trk_grant_t     [        N-1:0]                   grant;
  logic               [        N-1:0][ LINE_ADDR_W-1:0] addr;
  logic               [        N-1:0][   ATTEMPT_W-1:0] attempts;

  localparam int unsigned PAD_N = 2 ** IDX_W;

  // Reads at an index past the last entry give zero, so that no index value
  // leaves the result unknown
  logic         [PAD_N-1:0]                   bcast_write_pad;
  tsy_msnp_op_e [PAD_N-1:0]                   snoop_opcode_pad;
  logic         [PAD_N-1:0][NUM_CLUSTERS-1:0] snoop_presence_pad;
  logic         [PAD_N-1:0][ LINE_ADDR_W-1:0] addr_pad;

  assign bcast_write_pad    = PAD_N'(bcast_write);
  assign snoop_opcode_pad   = (PAD_N * $bits(tsy_msnp_op_e))'(snoop_opcode);
  assign snoop_presence_pad = (PAD_N * NUM_CLUSTERS)'(snoop_presence);
  assign addr_pad           = (PAD_N * LINE_ADDR_W)'(addr);

  // Shared event payloads
  tsy_mesh_creq_t                                       alloc_req;
  tsy_trk_kind_e                                        alloc_kind;
  logic                                                 ack_entry_valid;
  tsy_mesh_cack_t                                       ack_entry;
  tsy_trk_acq_e                                         acq_result;
  tsy_tc_fields_t                                       acq_fields;
  logic               [RQE_IDX_W-1:0]                   acq_engine;
  logic                                                 acq_evict;
  logic                                                 acq_slot_busy;
  logic                                                 evict_freed;
  logic               [EVICT_SLOTS-1:0]                 evict_busy;
  logic               [EVICT_SLOTS-1:0]                 evict_end;
  tsy_trk_token_ev_t                                    token_ev;
  logic                                                 snoop_done_has_data;
  logic                                                 snoop_done_dirty;
  logic                                                 snoop_done_poison;
  tsy_trk_leave_ev_t                                    leave_ev;
  logic                                                 alloc_lookup;
  tsy_trk_lookup_ev_t                                   lookup_ev;
  tsy_trk_query_ev_t                                    query_ev;
  logic                                                 inherit;
  logic               [RSV_IDX_W-1:0]                   inherit_rsv;
  logic               [RSV_COUNT-1:0]                   rsv_free;

  for (genvar e = 0; e < N; e++) begin : g_entry
    tsy_trk_miss_entry u_entry (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .req_timeout_i        (req_timeout_i),
        .alloc_i              (alloc_vec[e]),
        .alloc_addr_i         (alloc_req.addr),
        .alloc_cluster_i      (alloc_req.cluster),
        .alloc_txn_i          (alloc_req.txn),
        .alloc_kind_i         (alloc_kind),
        .alloc_lookup_i       (alloc_lookup),
        .tag_issue_i          (tag_take[e]),
        .acq_valid_i          (acq_vec[e]),
        .acq_result_i         (acq_result),
        .acq_fields_i         (acq_fields),
        .acq_engine_i         (acq_engine),
        .acq_evict_i          (acq_evict),
        .rel_done_i           (rel_done_vec[e]),
        .head_i               (head_vec[e]),
        .wake_i               (wake_vec[e]),
        .evict_wake_i         (evict_wake_vec[e]),
        .acq_slot_busy_i      (acq_slot_busy),
        .evict_freed_i        (evict_freed),
        .set_freed_i          (set_freed_q[e]),
        .engine_done_valid_i  (engine_done_valid_i),
        .engine_done_entry_i  (engine_done_entry_i),
        .bcast_issue_i        (bcast_take[e]),
        .token_valid_i        (token_vec[e]),
        .token_i              (token_ev),
        .snoop_issue_i        (snoop_take[e]),
        .snoop_done_valid_i   (snoop_done_vec[e]),
        .snoop_done_has_data_i(snoop_done_has_data),
        .snoop_done_dirty_i   (snoop_done_dirty),
        .snoop_done_poison_i  (snoop_done_poison),
        .leave_valid_i        (leave_vec[e]),
        .leave_i              (leave_ev),
        .grant_issue_i        (grant_take[e]),
        .ack_valid_i          (ack_entry_valid),
        .ack_cluster_i        (ack_entry.cluster),
        .ack_txn_i            (ack_entry.txn),
        .lookup_issue_i       (lookup_take[e]),
        .lookup_valid_i       (lookup_vec[e]),
        .lookup_i             (lookup_ev),
        .query_issue_i        (query_take[e]),
        .query_valid_i        (query_vec[e]),
        .query_i              (query_ev),
        .inherit_i            (inherit_vec[e]),
        .inherit_rsv_i        (inherit_rsv),
        .rsv_free_i           (rsv_free),
        .kick_issue_i         (kick_take[e]),
        .yield_i              (yield_vec[e]),
        .want_tag_o           (want_tag[e]),
        .tag_release_o        (tag_release[e]),
        .release_fields_o     (release_fields[e]),
        .want_bcast_o         (want_bcast[e]),
        .bcast_write_o        (bcast_write[e]),
        .bcast_retry_o        (bcast_retry[e]),
        .want_snoop_o         (want_snoop[e]),
        .snoop_opcode_o       (snoop_opcode[e]),
        .snoop_presence_o     (snoop_presence[e]),
        .want_grant_o         (want_grant[e]),
        .grant_o              (grant[e]),
        .want_lookup_o        (want_lookup[e]),
        .want_query_o         (want_query[e]),
        .want_kick_o          (want_kick[e]),
        .kick_o               (kick_payload[e]),
        .decide_o             (decide[e]),
        .busy_o               (busy[e]),
        .busy_next_o          (busy_next[e]),
        .accepting_o          (accepting[e]),
        .rel_wait_o           (rel_wait[e]),
        .yield_wait_o         (yield_wait[e]),
        .addr_o               (addr[e]),
        .attempts_o           (attempts[e]),
        .backstop_o           (backstop[e])
    );
  end

  // ===========================================================================
  // Ways freed in the entries' sets
  // ===========================================================================

  localparam int unsigned TC_BANK_W = tag_bank_w(TC_BANKS);
  localparam int unsigned TC_SET_W = tag_set_w(TC_LINES_INST, TC_WAYS, TC_BANKS);

  tsy_tag_freed_t [TC_BANKS-1:0] tc_freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_freed_q <= '0;
    end else begin
      tc_freed_q <= tc_freed_i;
    end
  end

  // Each entry selects the event of its own bank and compares the set, a
  // stage of its own after the registered events
  for (genvar e = 0; e < N; e++) begin : g_set_freed
    logic           [TAG_BANK_W-1:0] bank;
    tsy_tag_freed_t                  bank_event;
    logic                            unused_bank;

    assign bank        = tag_bank(addr[e], TC_BANK_W, TC_SET_W);
    assign bank_event  = tc_freed_q[bank];
    assign unused_bank = ^bank_event.bank;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_freed_q[e] <= 1'b0;
      end else begin
        set_freed_q[e] <= bank_event.valid
                          && (bank_event.set == TAG_SET_W'(addr[e][TC_BANK_W+:TC_SET_W]));
      end
    end
  end

  // Pulses when an entry's backstop wait runs out
  logic entry_backstop;

  assign entry_backstop = (backstop != '0);

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic             copy_alloc_valid;
  logic             copy_alloc_ready;
  logic             alloc;
  logic [IDX_W-1:0] alloc_entry;

  assign alloc_req = req_i;

  tsy_trk_miss_intake u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .copy_valid_o (copy_alloc_valid),
      .copy_ready_i (copy_alloc_ready),
      .busy_i       (busy),
      .alloc_o      (alloc),
      .alloc_entry_o(alloc_entry),
      .alloc_kind_o (alloc_kind),
      .alloc_vec_o  (alloc_vec),
      .ack_valid_i  (ack_valid_i),
      .ack_ready_o  (ack_ready_o),
      .ack_i        (ack_i),
      .ack_valid_o  (ack_entry_valid),
      .ack_o        (ack_entry)
  );

  // ===========================================================================
  // Token cache port TC_PORT_MISS
  // ===========================================================================

  logic [          N-1:0][IDX_W-1:0] next_q;
  logic                              link_valid;
  logic [      IDX_W-1:0]            link_entry;
  logic [LINE_ADDR_W-1:0]            link_addr;
  logic                              hand_on;
  logic [      IDX_W-1:0]            hand_entry;
  logic                              victim_valid;
  logic                              victim_wait;
  logic [LINE_ADDR_W-1:0]            victim_addr;

  tsy_trk_miss_acquire u_acquire (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .want_tag_i        (want_tag),
      .tag_release_i     (tag_release),
      .release_fields_i  (release_fields),
      .addr_i            (addr),
      .rel_wait_i        (rel_wait),
      .yield_wait_i      (yield_wait),
      .tag_take_o        (tag_take),
      .alloc_i           (alloc),
      .alloc_entry_i     (alloc_entry),
      .alloc_addr_i      (req_i.addr),
      .inherit_i         (inherit),
      .tc_req_valid_o    (tc_req_valid_o[0]),
      .tc_req_ready_i    (tc_req_ready_i[0]),
      .tc_req_o          (tc_req_o[0]),
      .tc_rsp_valid_i    (tc_rsp_valid_i[0]),
      .tc_rsp_ready_o    (tc_rsp_ready_o[0]),
      .tc_rsp_i          (tc_rsp_i[0]),
      .acq_vec_o         (acq_vec),
      .rel_done_vec_o    (rel_done_vec),
      .acq_result_o      (acq_result),
      .acq_fields_o      (acq_fields),
      .acq_engine_o      (acq_engine),
      .link_valid_o      (link_valid),
      .link_entry_o      (link_entry),
      .link_addr_o       (link_addr),
      .head_vec_o        (head_vec),
      .wake_vec_o        (wake_vec),
      .inherit_vec_o     (inherit_vec),
      .next_o            (next_q),
      .has_next_o        (has_next_q),
      .hand_on_o         (hand_on),
      .hand_entry_o      (hand_entry),
      .victim_valid_o    (victim_valid),
      .victim_wait_o     (victim_wait),
      .evict_busy_i      (evict_busy),
      .acq_slot_busy_o   (acq_slot_busy),
      .victim_addr_o     (victim_addr),
      .done_valid_o      (done_valid_o),
      .done_entry_o      (done_entry_o)
  );

  // ===========================================================================
  // Persistent requests
  // ===========================================================================

  logic                   persist_idle;
  logic                   evict_lookup_valid;
  logic                   evict_lookup_take;
  logic [LINE_ADDR_W-1:0] evict_lookup_addr;
  logic                   evict_lookup_answer;

  tsy_trk_miss_persist u_persist (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .alloc_i              (alloc),
      .alloc_entry_i        (alloc_entry),
      .alloc_addr_i         (req_i.addr),
      .alloc_lookup_o       (alloc_lookup),
      .evict_lookup_valid_i (evict_lookup_valid),
      .evict_lookup_take_o  (evict_lookup_take),
      .evict_lookup_addr_i  (evict_lookup_addr),
      .evict_lookup_answer_o(evict_lookup_answer),
      .addr_i               (addr),
      .write_kind_i         (bcast_write),
      .want_lookup_i        (want_lookup),
      .want_query_i         (want_query),
      .want_kick_i          (want_kick),
      .kick_i               (kick_payload),
      .decide_i             (decide),
      .link_valid_i         (link_valid),
      .link_entry_i         (link_entry),
      .link_addr_i          (link_addr),
      .has_next_i           (has_next_q),
      .next_i               (next_q),
      .hand_on_i            (hand_on),
      .hand_entry_i         (hand_entry),
      .lookup_take_o        (lookup_take),
      .lookup_vec_o         (lookup_vec),
      .lookup_o             (lookup_ev),
      .query_take_o         (query_take),
      .query_vec_o          (query_vec),
      .query_o              (query_ev),
      .kick_take_o          (kick_take),
      .inherit_o            (inherit),
      .inherit_rsv_o        (inherit_rsv),
      .rsv_free_o           (rsv_free),
      .yield_vec_o          (yield_vec),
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
      .escalation_o         (escalation_o),
      .idle_o               (persist_idle)
  );

  // ===========================================================================
  // Line buffer writes
  // ===========================================================================

  logic                               line_write;
  logic             [      IDX_W-1:0] line_write_entry;
  logic             [     LINE_W-1:0] line_write_data;

  // ===========================================================================
  // Tokens, snoop data and copies handed over
  // ===========================================================================

  logic                               handoff_valid;
  logic                               handoff_ready;
  logic                               handoff_accept;
  tsy_trk_handoff_t                   handoff;
  logic                               home_valid;
  logic                               home_ready;
  tsy_pkt_t                           home_head;
  logic                               copy_done_valid;
  logic             [ COPY_IDX_W-1:0] copy_done_slot;
  logic                               evict_done_valid;
  logic             [EVICT_IDX_W-1:0] evict_done_slot;
  logic             [     LINE_W-1:0] snoop_done_data;
  logic                               collect_busy;

  tsy_trk_miss_collect u_collect (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .home_lsb_i           (home_lsb_i),
      .addr_i               (addr),
      .accepting_i          (accepting),
      .tokens_valid_i       (tokens_valid_i),
      .tokens_ready_o       (tokens_ready_o),
      .tokens_i             (tokens_i),
      .snoop_done_valid_i   (snoop_done_valid_i),
      .snoop_done_ready_o   (snoop_done_ready_o),
      .snoop_done_i         (snoop_done_i),
      .handoff_valid_i      (handoff_valid),
      .handoff_ready_o      (handoff_ready),
      .handoff_accept_o     (handoff_accept),
      .handoff_i            (handoff),
      .token_vec_o          (token_vec),
      .token_o              (token_ev),
      .snoop_done_vec_o     (snoop_done_vec),
      .snoop_done_has_data_o(snoop_done_has_data),
      .snoop_done_dirty_o   (snoop_done_dirty),
      .snoop_done_poison_o  (snoop_done_poison),
      .copy_done_valid_o    (copy_done_valid),
      .copy_done_slot_o     (copy_done_slot),
      .evict_done_valid_o   (evict_done_valid),
      .evict_done_slot_o    (evict_done_slot),
      .snoop_done_data_o    (snoop_done_data),
      .leave_vec_o          (leave_vec),
      .leave_o              (leave_ev),
      .line_write_o         (line_write),
      .line_write_entry_o   (line_write_entry),
      .line_write_data_o    (line_write_data),
      .home_valid_o         (home_valid),
      .home_ready_i         (home_ready),
      .home_o               (home_head),
      .busy_o               (collect_busy)
  );

  // ===========================================================================
  // Broadcasts
  // ===========================================================================

  logic                 bcast_sel_valid;
  logic     [IDX_W-1:0] bcast_sel_idx;
  logic                 bcast_sel_advance;
  logic                 bcast_out_valid_q;
  tsy_pkt_t             bcast_out_q;
  logic                 retry_q;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_bcast_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_bcast),
      .take_o       (bcast_take),
      .sel_valid_o  (bcast_sel_valid),
      .sel_idx_o    (bcast_sel_idx),
      .sel_advance_i(bcast_sel_advance)
  );

  assign bcast_sel_advance = bcast_sel_valid && (!bcast_out_valid_q || inject_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_out_valid_q <= 1'b0;
      retry_q           <= 1'b0;
    end else begin
      if (bcast_sel_advance) begin
        bcast_out_valid_q <= 1'b1;
      end else if (inject_req_ready_i) begin
        bcast_out_valid_q <= 1'b0;
      end
      retry_q <= ((bcast_take & bcast_retry) != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bcast_sel_advance) begin
      bcast_out_q <= request_pkt(bcast_write_pad[bcast_sel_idx], socket_id_i, TAG_W'(bcast_sel_idx),
                                 addr_pad[bcast_sel_idx]);
    end
  end

  assign inject_req_valid_o = bcast_out_valid_q;
  assign inject_req_o       = bcast_out_q;
  assign retry_o            = retry_q;

  // ===========================================================================
  // Snoops of local copies
  // ===========================================================================

  logic                                       snoop_sel_valid;
  logic              [IDX_W-1:0]              snoop_sel_idx;
  logic              [      2:0]              snoop_in_valid;
  logic              [      2:0]              snoop_in_ready;
  logic              [      2:0][SNOOP_W-1:0] snoop_in;
  tsy_mesh_snp_req_t                          snoop_entry;
  logic                                       copy_snoop_valid;
  tsy_mesh_snp_req_t                          copy_snoop;
  logic                                       evict_snoop_valid;
  tsy_mesh_snp_req_t                          evict_snoop;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_snoop_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_snoop),
      .take_o       (snoop_take),
      .sel_valid_o  (snoop_sel_valid),
      .sel_idx_o    (snoop_sel_idx),
      .sel_advance_i(snoop_in_ready[0])
  );

  always_comb begin
    snoop_entry.id       = AGENT_IDX_W'(snoop_sel_idx);
    snoop_entry.opcode   = snoop_opcode_pad[snoop_sel_idx];
    snoop_entry.presence = snoop_presence_pad[snoop_sel_idx];
    snoop_entry.addr     = addr_pad[snoop_sel_idx];
  end

  assign snoop_in_valid = {evict_snoop_valid, copy_snoop_valid, snoop_sel_valid};
  assign snoop_in       = {evict_snoop, copy_snoop, snoop_entry};

  tsy_trk_miss_merge #(
      .WIDTH(SNOOP_W),
      .N    (3)
  ) u_snoop_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (snoop_in_valid),
      .in_ready_o (snoop_in_ready),
      .in_data_i  (snoop_in),
      .out_valid_o(snoop_valid_o),
      .out_ready_i(snoop_ready_i),
      .out_data_o (snoop_o)
  );

  // ===========================================================================
  // Grants, owner tokens yielded and the line buffers
  // ===========================================================================

  logic           copy_rsp_valid;
  tsy_mesh_crsp_t copy_rsp;
  logic           copy_rsp_ready;
  logic           yield_wb_valid;
  logic           yield_wb_ready;
  tsy_pkt_t       yield_wb;

  tsy_trk_miss_grant u_grant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .socket_id_i       (socket_id_i),
      .home_lsb_i        (home_lsb_i),
      .want_grant_i      (want_grant),
      .grant_i           (grant),
      .addr_i            (addr),
      .grant_take_o      (grant_take),
      .line_write_i      (line_write),
      .line_write_entry_i(line_write_entry),
      .line_write_data_i (line_write_data),
      .copy_rsp_valid_i  (copy_rsp_valid),
      .copy_rsp_ready_o  (copy_rsp_ready),
      .copy_rsp_i        (copy_rsp),
      .data_valid_o      (data_valid_o),
      .data_ready_i      (data_ready_i),
      .data_o            (data_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_ready_i       (rsp_ready_i),
      .rsp_o             (rsp_o),
      .yield_wb_valid_o  (yield_wb_valid),
      .yield_wb_ready_i  (yield_wb_ready),
      .yield_wb_o        (yield_wb)
  );

  // ===========================================================================
  // Write-backs and evicts
  // ===========================================================================

  logic                            copy_inject_valid;
  logic                            copy_inject_ready;
  tsy_pkt_t                        copy_inject;
  logic                            copy_snoop_ready;
  logic                            copies_idle;
  logic                            copy_tc_req_valid;
  tsy_tc_req_t                     copy_tc_req;
  logic                            copy_tc_rsp_valid;
  logic                            copy_tc_rsp_ready;
  logic                            evict_tc_req_valid;
  tsy_tc_req_t                     evict_tc_req;
  logic                            evict_tc_rsp_valid;
  logic        [1:0]               port_in_valid;
  logic        [1:0]               port_in_ready;
  logic        [1:0][TC_REQ_W-1:0] port_in;
  logic                            evict_inject_valid;
  logic                            evict_inject_ready;
  tsy_pkt_t                        evict_inject;
  logic                            evict_idle;
  logic        [3:0]               wb_in_valid;
  logic        [3:0]               wb_in_ready;
  logic        [3:0][   PKT_W-1:0] wb_in;

  tsy_trk_miss_copies u_copies (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .home_lsb_i         (home_lsb_i),
      .alloc_valid_i      (copy_alloc_valid),
      .alloc_ready_o      (copy_alloc_ready),
      .alloc_req_i        (req_i),
      .write_data_valid_i (write_data_valid_i),
      .write_data_ready_o (write_data_ready_o),
      .write_data_i       (write_data_i),
      .tc_req_valid_o     (copy_tc_req_valid),
      .tc_req_ready_i     (port_in_ready[0]),
      .tc_req_o           (copy_tc_req),
      .tc_rsp_valid_i     (copy_tc_rsp_valid),
      .tc_rsp_ready_o     (copy_tc_rsp_ready),
      .tc_rsp_i           (tc_rsp_i[1]),
      .handoff_valid_o    (handoff_valid),
      .handoff_ready_i    (handoff_ready),
      .handoff_accept_i   (handoff_accept),
      .handoff_o          (handoff),
      .snoop_valid_o      (copy_snoop_valid),
      .snoop_ready_i      (copy_snoop_ready),
      .snoop_o            (copy_snoop),
      .snoop_done_valid_i (copy_done_valid),
      .snoop_done_slot_i  (copy_done_slot),
      .inject_valid_o     (copy_inject_valid),
      .inject_ready_i     (copy_inject_ready),
      .inject_o           (copy_inject),
      .rsp_valid_o        (copy_rsp_valid),
      .rsp_ready_i        (copy_rsp_ready),
      .rsp_o              (copy_rsp),
      .engine_done_valid_i(engine_done_valid_i),
      .engine_done_entry_i(engine_done_entry_i),
      .entry_done_valid_i (done_valid_o),
      .entry_done_entry_i (hand_entry),
      .evict_end_i        (evict_end),
      .idle_o             (copies_idle)
  );

  assign copy_snoop_ready = snoop_in_ready[1];

  // ===========================================================================
  // Capacity evictions
  // ===========================================================================

  tsy_trk_miss_evict u_evict (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .home_lsb_i           (home_lsb_i),
      .post_valid_i         (victim_valid),
      .post_wait_i          (victim_wait),
      .post_addr_i          (victim_addr),
      .post_entry_i         (hand_entry),
      .post_taken_o         (acq_evict),
      .repost_valid_i       (tc_post_valid_i),
      .repost_addr_i        (tc_post_addr_i),
      .wake_vec_o           (evict_wake_vec),
      .busy_vec_o           (evict_busy),
      .end_vec_o            (evict_end),
      .freed_o              (evict_freed),
      .tc_req_valid_o       (evict_tc_req_valid),
      .tc_req_ready_i       (port_in_ready[1]),
      .tc_req_o             (evict_tc_req),
      .tc_rsp_valid_i       (evict_tc_rsp_valid),
      .tc_rsp_i             (tc_rsp_i[1]),
      .lookup_valid_o       (evict_lookup_valid),
      .lookup_take_i        (evict_lookup_take),
      .lookup_addr_o        (evict_lookup_addr),
      .lookup_answer_i      (evict_lookup_answer),
      .lookup_i             (lookup_ev),
      .snoop_valid_o        (evict_snoop_valid),
      .snoop_ready_i        (snoop_in_ready[2]),
      .snoop_o              (evict_snoop),
      .snoop_done_valid_i   (evict_done_valid),
      .snoop_done_slot_i    (evict_done_slot),
      .snoop_done_has_data_i(snoop_done_has_data),
      .snoop_done_dirty_i   (snoop_done_dirty),
      .snoop_done_poison_i  (snoop_done_poison),
      .snoop_done_data_i    (snoop_done_data),
      .home_valid_o         (evict_inject_valid),
      .home_ready_i         (evict_inject_ready),
      .home_o               (evict_inject),
      .peer_valid_o         (inject_rsp_valid_o),
      .peer_ready_i         (inject_rsp_ready_i),
      .peer_o               (inject_rsp_o),
      .idle_o               (evict_idle)
  );

  // Token cache port TC_PORT_COPIES: answers are steered by tag id
  assign port_in_valid      = {evict_tc_req_valid, copy_tc_req_valid};
  assign port_in            = {evict_tc_req, copy_tc_req};
  assign copy_tc_rsp_valid  = tc_rsp_valid_i[1] && (32'(tc_rsp_i[1].id) < EVICT_TAG_BASE);
  assign evict_tc_rsp_valid = tc_rsp_valid_i[1] && (32'(tc_rsp_i[1].id) >= EVICT_TAG_BASE);
  assign tc_rsp_ready_o[1]  = 1'b1;

  tsy_trk_miss_merge #(
      .WIDTH(TC_REQ_W)
  ) u_port_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (port_in_valid),
      .in_ready_o (port_in_ready),
      .in_data_i  (port_in),
      .out_valid_o(tc_req_valid_o[1]),
      .out_ready_i(tc_req_ready_i[1]),
      .out_data_o (tc_req_o[1])
  );

  // ===========================================================================
  // Tokens out on CLS_WB
  // ===========================================================================

  // Late arrivals, copies that left, owner tokens yielded and evicted lines
  assign wb_in_valid        = {evict_inject_valid, yield_wb_valid, copy_inject_valid, home_valid};
  assign wb_in              = {evict_inject, yield_wb, copy_inject, home_head};
  assign home_ready         = wb_in_ready[0];
  assign copy_inject_ready  = wb_in_ready[1];
  assign yield_wb_ready     = wb_in_ready[2];
  assign evict_inject_ready = wb_in_ready[3];

  tsy_trk_miss_merge #(
      .WIDTH(PKT_W),
      .N    (4)
  ) u_wb_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb_in_valid),
      .in_ready_o (wb_in_ready),
      .in_data_i  (wb_in),
      .out_valid_o(inject_wb_valid_o),
      .out_ready_i(inject_wb_ready_i),
      .out_data_o (inject_wb_o)
  );

  // ===========================================================================
  // Quiesce
  // ===========================================================================

  // The entries' busy flags are gathered by pick group into registers from
  // their next state, so the registers equal the flags of the same cycle and
  // the idle output no longer waits on a reduction across every entry.
  localparam int unsigned BUSY_GROUPS = (N + PICK_GROUP - 1) / PICK_GROUP;

  logic [BUSY_GROUPS*PICK_GROUP-1:0] busy_next_all;
  logic [         BUSY_GROUPS-1:0] busy_group_q;

  assign busy_next_all = (BUSY_GROUPS * PICK_GROUP)'(busy_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_group_q <= '0;
    end else begin
      for (int unsigned g = 0; g < BUSY_GROUPS; g++) begin
        busy_group_q[g] <= (busy_next_all[g*PICK_GROUP+:PICK_GROUP] != '0);
      end
    end
  end

  assign idle_o = (busy_group_q == '0) && copies_idle && evict_idle && persist_idle && !collect_busy
                  && !inject_wb_valid_o && !inject_rsp_valid_o
                  && !inject_req_valid_o && !rsp_valid_o && !data_valid_o && !snoop_valid_o
                  && (tc_req_valid_o == '0);

  // ===========================================================================
  // Unused
  // ===========================================================================

  logic unused_miss;

  assign unused_miss = ^{attempts, alloc_req.opcode, copy_tc_rsp_ready, entry_backstop};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_inject_req_hold,
              inject_req_valid_o && !inject_req_ready_i |=> inject_req_valid_o && $stable
              (inject_req_o), clk_i, rst_ni)
  `TSY_COVER(c_retry, retry_o, clk_i, rst_ni)
  `TSY_ASSERT(a_busy_groups, (busy_group_q == '0) == (busy == '0), clk_i, rst_ni)

endmodule
