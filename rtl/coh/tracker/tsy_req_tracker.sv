// =============================================================================
// tsy_req_tracker.sv : request tracker, local misses and home snoops
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_tracker
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [      SOCKET_W-1:0] socket_id_i,
    input logic [ HOME_LSB_BITS-1:0] home_lsb_i,
    input logic [     TIMEOUT_W-1:0] req_timeout_i,

    // Mesh interface, inbound
    input  logic           req_valid_i,
    output logic           req_ready_o,
    input  tsy_mesh_creq_t req_i,

    input  logic           home_snoop_valid_i,
    output logic           home_snoop_ready_o,
    input  tsy_mesh_hsnp_t home_snoop_i,

    input  logic           ack_valid_i,
    output logic           ack_ready_o,
    input  tsy_mesh_cack_t ack_i,

    input  logic            write_data_valid_i,
    output logic            write_data_ready_o,
    input  tsy_mesh_cwdat_t write_data_i,

    // Mesh interface, outbound
    output logic           rsp_valid_o,
    input  logic           rsp_ready_i,
    output tsy_mesh_crsp_t rsp_o,

    output logic           home_rsp_valid_o,
    input  logic           home_rsp_ready_i,
    output tsy_mesh_hrsp_t home_rsp_o,

    output logic           data_valid_o,
    input  logic           data_ready_i,
    output tsy_mesh_cdat_t data_o,

    output logic           home_data_valid_o,
    input  logic           home_data_ready_i,
    output tsy_mesh_hdat_t home_data_o,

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

    // Home filter port HF_PORT_HOME
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,
    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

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

    // Token arrival
    input  logic            tokens_valid_i,
    output logic            tokens_ready_o,
    input  tsy_trk_tokens_t tokens_i,

    // Request engine
    output logic            cancel_valid_o,
    input  logic            cancel_ready_i,
    output tsy_rqe_cancel_t cancel_o,

    output logic [1:0]                done_valid_o,
    output logic [1:0][TRK_IDX_W-1:0] done_entry_o,

    input logic                 engine_done_valid_i,
    input logic [RQE_IDX_W-1:0] engine_done_entry_i,

    // Dirty home lines written through the sink
    output logic            home_write_valid_o,
    input  logic            home_write_ready_i,
    output tsy_home_write_t home_write_o,

    input logic                 home_write_done_valid_i,
    input logic [TRK_IDX_W-1:0] home_write_done_entry_i,

    // Persistent table
    output logic                   miss_valid_o,
    input  logic                   miss_ready_i,
    output logic                   miss_deactivate_o,
    output logic [    PSLOT_W-1:0] miss_slot_o,
    output logic                   miss_write_o,
    output logic [LINE_ADDR_W-1:0] miss_addr_o,

    output logic                   query_valid_o,
    output logic [LINE_ADDR_W-1:0] query_addr_o,
    input  logic                   query_result_valid_i,
    input  logic                   query_marked_i,

    output logic                   lookup_valid_o,
    output logic [LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic                   lookup_result_valid_i,
    input  logic                   lookup_active_i,
    input  logic [   SOCKET_W-1:0] lookup_socket_i,
    input  logic [    PSLOT_W-1:0] lookup_slot_i,
    input  logic                   lookup_write_i,

    // Forwarding: lines to give back, and kicks to the request engine
    input  logic           yield_valid_i,
    output logic           yield_ready_o,
    input  tsy_trk_yield_t yield_i,

    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    // Home filter answers of every port, watched for full sets
    input logic        [HF_NUM_REQ-1:0] hf_watch_valid_i,
    input tsy_hf_rsp_t [HF_NUM_REQ-1:0] hf_watch_i,

    // Recall entry of the persistent table
    output logic                   recall_valid_o,
    input  logic                   recall_ready_i,
    output logic                   recall_deactivate_o,
    output logic [LINE_ADDR_W-1:0] recall_addr_o,

    // Counters and quiesce
    output logic recall_o,
    output logic retry_o,
    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned PKT_W = $bits(tsy_pkt_t);
  localparam int unsigned ACTION_W = $bits(tsy_ptable_action_t);
  localparam int unsigned SLOT_IDX_W = $clog2(PT_SLOTS);

  // Path index of the table streams
  localparam int unsigned PATH_MISS = 0;
  localparam int unsigned PATH_HOME = 1;
  localparam int unsigned PATHS = 2;

  // Answers of the table in flight, three cycles deep
  localparam int unsigned ANSWER_DEPTH = 4;

  // Table streams of both paths, [PATH_HOME:PATH_MISS]
  logic               [  PATHS-1:0]                  pact_valid;
  logic               [  PATHS-1:0]                  pact_ready;
  logic               [  PATHS-1:0]                  pact_write;
  logic               [  PATHS-1:0][LINE_ADDR_W-1:0] pact_addr;
  logic               [PSLOT_W-1:0]                  pact_slot;
  logic               [  PATHS-1:0]                  pdeact_valid;
  logic               [  PATHS-1:0]                  pdeact_ready;
  logic               [  PATHS-1:0][    PSLOT_W-1:0] pdeact_slot;
  logic               [  PATHS-1:0]                  path_query_valid;
  logic               [  PATHS-1:0]                  path_query_ready;
  logic               [  PATHS-1:0][LINE_ADDR_W-1:0] path_query_addr;
  logic               [  PATHS-1:0]                  path_query_result_valid;
  logic               [  PATHS-1:0]                  path_lookup_valid;
  logic               [  PATHS-1:0]                  path_lookup_ready;
  logic               [  PATHS-1:0][LINE_ADDR_W-1:0] path_lookup_addr;
  logic               [  PATHS-1:0]                  path_lookup_result_valid;
  logic               [  PATHS-1:0]                  path_kick_valid;
  logic               [  PATHS-1:0]                  path_kick_ready;
  logic               [  PATHS-1:0][   ACTION_W-1:0] path_kick;
  tsy_ptable_action_t                                miss_kick;
  tsy_ptable_action_t                                home_kick;
  logic                                              miss_yield_ready;
  logic                                              home_yield_ready;
  logic                                              yield_home;
  logic                                              miss_escalation;
  logic                                              home_escalation;

  // ===========================================================================
  // Token steering by entry
  // ===========================================================================

  logic                                              tokens_home;
  logic                                              miss_tokens_ready;
  logic                                              home_tokens_ready;

  assign tokens_home    = (32'(tokens_i.entry) >= TRK_HOME_BASE);
  assign tokens_ready_o = tokens_valid_i && (tokens_home ? home_tokens_ready : miss_tokens_ready);

  // ===========================================================================
  // Miss path
  // ===========================================================================

  logic     miss_inject_valid;
  logic     miss_inject_ready;
  tsy_pkt_t miss_inject;
  logic     miss_retry;
  logic     miss_idle;

  tsy_trk_miss #(
      .TC_LINES_INST(TC_LINES_INST)
  ) u_miss (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .socket_id_i          (socket_id_i),
      .home_lsb_i           (home_lsb_i),
      .req_timeout_i        (req_timeout_i),
      .req_valid_i          (req_valid_i),
      .req_ready_o          (req_ready_o),
      .req_i                (req_i),
      .ack_valid_i          (ack_valid_i),
      .ack_ready_o          (ack_ready_o),
      .ack_i                (ack_i),
      .write_data_valid_i   (write_data_valid_i),
      .write_data_ready_o   (write_data_ready_o),
      .write_data_i         (write_data_i),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_ready_i          (rsp_ready_i),
      .rsp_o                (rsp_o),
      .data_valid_o         (data_valid_o),
      .data_ready_i         (data_ready_i),
      .data_o               (data_o),
      .snoop_valid_o        (snoop_valid_o),
      .snoop_ready_i        (snoop_ready_i),
      .snoop_o              (snoop_o),
      .snoop_done_valid_i   (snoop_done_valid_i),
      .snoop_done_ready_o   (snoop_done_ready_o),
      .snoop_done_i         (snoop_done_i),
      .tc_req_valid_o       (tc_req_valid_o),
      .tc_req_ready_i       (tc_req_ready_i),
      .tc_req_o             (tc_req_o),
      .tc_rsp_valid_i       (tc_rsp_valid_i),
      .tc_rsp_ready_o       (tc_rsp_ready_o),
      .tc_rsp_i             (tc_rsp_i),
      .tc_post_valid_i      (tc_post_valid_i),
      .tc_post_addr_i       (tc_post_addr_i),
      .tc_freed_i           (tc_freed_i),
      .inject_req_valid_o   (miss_inject_valid),
      .inject_req_ready_i   (miss_inject_ready),
      .inject_req_o         (miss_inject),
      .inject_wb_valid_o    (inject_wb_valid_o),
      .inject_wb_ready_i    (inject_wb_ready_i),
      .inject_wb_o          (inject_wb_o),
      .inject_rsp_valid_o   (inject_rsp_valid_o),
      .inject_rsp_ready_i   (inject_rsp_ready_i),
      .inject_rsp_o         (inject_rsp_o),
      .tokens_valid_i       (tokens_valid_i && !tokens_home),
      .tokens_ready_o       (miss_tokens_ready),
      .tokens_i             (tokens_i),
      .done_valid_o         (done_valid_o[0]),
      .done_entry_o         (done_entry_o[0]),
      .engine_done_valid_i  (engine_done_valid_i),
      .engine_done_entry_i  (engine_done_entry_i),
      .pact_valid_o         (pact_valid[PATH_MISS]),
      .pact_ready_i         (pact_ready[PATH_MISS]),
      .pact_write_o         (pact_write[PATH_MISS]),
      .pact_addr_o          (pact_addr[PATH_MISS]),
      .pact_slot_i          (pact_slot),
      .pdeact_valid_o       (pdeact_valid[PATH_MISS]),
      .pdeact_ready_i       (pdeact_ready[PATH_MISS]),
      .pdeact_slot_o        (pdeact_slot[PATH_MISS]),
      .query_valid_o        (path_query_valid[PATH_MISS]),
      .query_ready_i        (path_query_ready[PATH_MISS]),
      .query_addr_o         (path_query_addr[PATH_MISS]),
      .query_result_valid_i (path_query_result_valid[PATH_MISS]),
      .query_marked_i       (query_marked_i),
      .lookup_valid_o       (path_lookup_valid[PATH_MISS]),
      .lookup_ready_i       (path_lookup_ready[PATH_MISS]),
      .lookup_addr_o        (path_lookup_addr[PATH_MISS]),
      .lookup_result_valid_i(path_lookup_result_valid[PATH_MISS]),
      .lookup_active_i      (lookup_active_i),
      .lookup_socket_i      (lookup_socket_i),
      .lookup_slot_i        (lookup_slot_i),
      .lookup_write_i       (lookup_write_i),
      .yield_valid_i        (yield_valid_i && !yield_home),
      .yield_ready_o        (miss_yield_ready),
      .yield_entry_i        (TRK_MISS_IDX_W'(yield_i.entry)),
      .yield_addr_i         (yield_i.addr),
      .kick_valid_o         (path_kick_valid[PATH_MISS]),
      .kick_ready_i         (path_kick_ready[PATH_MISS]),
      .kick_o               (miss_kick),
      .retry_o              (miss_retry),
      .escalation_o         (miss_escalation),
      .idle_o               (miss_idle)
  );

  // ===========================================================================
  // Home-snoop path
  // ===========================================================================

  // A full set names the line to evict, whichever port met it
  logic [HF_NUM_REQ-1:0]                  victim_valid;
  logic [HF_NUM_REQ-1:0][LINE_ADDR_W-1:0] victim_addr;

  logic [HF_NUM_REQ-1:0]                  unused_watch;

  for (genvar p = 0; p < HF_NUM_REQ; p++) begin : g_victim
    assign victim_valid[p] = hf_watch_valid_i[p] && (hf_watch_i[p].status == TRS_SET_FULL);
    assign victim_addr[p] = hf_watch_i[p].addr;
    assign unused_watch[p] = ^{hf_watch_i[p].id, hf_watch_i[p].way, hf_watch_i[p].state,
                               hf_watch_i[p].agent, hf_watch_i[p].fields};
  end

  logic     home_inject_valid;
  logic     home_inject_ready;
  tsy_pkt_t home_inject;
  logic     home_retry;
  logic     home_idle;

  tsy_trk_home u_home (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .socket_id_i            (socket_id_i),
      .req_timeout_i          (req_timeout_i),
      .home_snoop_valid_i     (home_snoop_valid_i),
      .home_snoop_ready_o     (home_snoop_ready_o),
      .home_snoop_i           (home_snoop_i),
      .home_rsp_valid_o       (home_rsp_valid_o),
      .home_rsp_ready_i       (home_rsp_ready_i),
      .home_rsp_o             (home_rsp_o),
      .home_data_valid_o      (home_data_valid_o),
      .home_data_ready_i      (home_data_ready_i),
      .home_data_o            (home_data_o),
      .hf_req_valid_o         (hf_req_valid_o),
      .hf_req_ready_i         (hf_req_ready_i),
      .hf_req_o               (hf_req_o),
      .hf_rsp_valid_i         (hf_rsp_valid_i),
      .hf_rsp_ready_o         (hf_rsp_ready_o),
      .hf_rsp_i               (hf_rsp_i),
      .inject_req_valid_o     (home_inject_valid),
      .inject_req_ready_i     (home_inject_ready),
      .inject_req_o           (home_inject),
      .tokens_valid_i         (tokens_valid_i && tokens_home),
      .tokens_ready_o         (home_tokens_ready),
      .tokens_i               (tokens_i),
      .cancel_valid_o         (cancel_valid_o),
      .cancel_ready_i         (cancel_ready_i),
      .cancel_o               (cancel_o),
      .done_valid_o           (done_valid_o[1]),
      .done_entry_o           (done_entry_o[1]),
      .home_write_valid_o     (home_write_valid_o),
      .home_write_ready_i     (home_write_ready_i),
      .home_write_o           (home_write_o),
      .home_write_done_valid_i(home_write_done_valid_i),
      .home_write_done_entry_i(home_write_done_entry_i),
      .pact_valid_o           (pact_valid[PATH_HOME]),
      .pact_ready_i           (pact_ready[PATH_HOME]),
      .pact_write_o           (pact_write[PATH_HOME]),
      .pact_addr_o            (pact_addr[PATH_HOME]),
      .pact_slot_i            (pact_slot),
      .pdeact_valid_o         (pdeact_valid[PATH_HOME]),
      .pdeact_ready_i         (pdeact_ready[PATH_HOME]),
      .pdeact_slot_o          (pdeact_slot[PATH_HOME]),
      .query_valid_o          (path_query_valid[PATH_HOME]),
      .query_ready_i          (path_query_ready[PATH_HOME]),
      .query_addr_o           (path_query_addr[PATH_HOME]),
      .query_result_valid_i   (path_query_result_valid[PATH_HOME]),
      .query_marked_i         (query_marked_i),
      .lookup_valid_o         (path_lookup_valid[PATH_HOME]),
      .lookup_ready_i         (path_lookup_ready[PATH_HOME]),
      .lookup_addr_o          (path_lookup_addr[PATH_HOME]),
      .lookup_result_valid_i  (path_lookup_result_valid[PATH_HOME]),
      .lookup_active_i        (lookup_active_i),
      .lookup_socket_i        (lookup_socket_i),
      .lookup_slot_i          (lookup_slot_i),
      .lookup_write_i         (lookup_write_i),
      .yield_valid_i          (yield_valid_i && yield_home),
      .yield_ready_o          (home_yield_ready),
      .yield_entry_i          (TRK_HOME_IDX_W'(32'(yield_i.entry) - TRK_HOME_BASE)),
      .yield_addr_i           (yield_i.addr),
      .kick_valid_o           (path_kick_valid[PATH_HOME]),
      .kick_ready_i           (path_kick_ready[PATH_HOME]),
      .kick_o                 (home_kick),
      .victim_valid_i         (victim_valid),
      .victim_addr_i          (victim_addr),
      .recall_valid_o         (recall_valid_o),
      .recall_ready_i         (recall_ready_i),
      .recall_deactivate_o    (recall_deactivate_o),
      .recall_addr_o          (recall_addr_o),
      .recall_o               (recall_o),
      .retry_o                (home_retry),
      .escalation_o           (home_escalation),
      .idle_o                 (home_idle)
  );

  // ===========================================================================
  // Broadcasts of both paths
  // ===========================================================================

  logic [1:0]            bcast_valid;
  logic [1:0]            bcast_ready;
  logic [1:0][PKT_W-1:0] bcast_pkt;

  assign bcast_valid       = {home_inject_valid, miss_inject_valid};
  assign bcast_pkt         = {home_inject, miss_inject};
  assign miss_inject_ready = bcast_ready[0];
  assign home_inject_ready = bcast_ready[1];

  tsy_trk_miss_merge #(
      .WIDTH(PKT_W)
  ) u_bcast_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bcast_valid),
      .in_ready_o (bcast_ready),
      .in_data_i  (bcast_pkt),
      .out_valid_o(inject_req_valid_o),
      .out_ready_i(inject_req_ready_i),
      .out_data_o (inject_req_o)
  );

  // ===========================================================================
  // Counters and quiesce
  // ===========================================================================

  // Two retries in one cycle leave one pulse owed to a later cycle
  logic [1:0] retry_owed_d, retry_owed_q;
  logic [1:0] retry_count;

  always_comb begin
    retry_count  = retry_owed_q + 2'(miss_retry) + 2'(home_retry);
    retry_o      = (retry_count != '0);
    retry_owed_d = retry_o ? retry_count - 2'd1 : retry_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_owed_q <= '0;
    end else begin
      retry_owed_q <= retry_owed_d;
    end
  end

  // Two escalations in one cycle leave one pulse owed as well
  logic [1:0] escalation_owed_d, escalation_owed_q;
  logic [1:0] escalation_count;

  always_comb begin
    escalation_count  = escalation_owed_q + 2'(miss_escalation) + 2'(home_escalation);
    escalation_o      = (escalation_count != '0);
    escalation_owed_d = escalation_o ? escalation_count - 2'd1 : escalation_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escalation_owed_q <= '0;
    end else begin
      escalation_owed_q <= escalation_owed_d;
    end
  end

  // ===========================================================================
  // Persistent slots
  // ===========================================================================

  logic [  PT_SLOTS-1:0] slot_busy_q;
  logic                  slot_free;
  logic [SLOT_IDX_W-1:0] slot_lowest;
  logic                  update_valid_q;
  logic                  update_load;
  logic                  deact_sel_valid;
  logic [     PATHS-1:0] deact_grant;
  logic                  deact_sel;
  logic                  act_sel_valid;
  logic [     PATHS-1:0] act_grant;
  logic                  act_sel;
  logic                  deact_take;
  logic                  act_take;

  always_comb begin
    slot_free   = 1'b0;
    slot_lowest = '0;
    for (int s = PT_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_free   = 1'b1;
        slot_lowest = SLOT_IDX_W'(s);
      end
    end
  end

  assign pact_slot = PSLOT_W'(slot_lowest);

  tsy_rr_arb #(
      .N(PATHS)
  ) u_deact_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pdeact_valid),
      .advance_i  (deact_take),
      .gnt_o      (deact_grant),
      .gnt_idx_o  (deact_sel),
      .gnt_valid_o(deact_sel_valid)
  );

  tsy_rr_arb #(
      .N(PATHS)
  ) u_act_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pact_valid),
      .advance_i  (act_take),
      .gnt_o      (act_grant),
      .gnt_idx_o  (act_sel),
      .gnt_valid_o(act_sel_valid)
  );

  // One update a cycle into the table register, deactivates first. A slot
  // freed here can be granted in the next cycle, because the table takes
  // the two updates in this order.
  assign update_load  = !update_valid_q || miss_ready_i;
  assign deact_take   = update_load && deact_sel_valid;
  assign act_take     = update_load && !deact_sel_valid && act_sel_valid && slot_free;
  assign pdeact_ready = deact_take ? deact_grant : '0;
  assign pact_ready   = act_take ? act_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
      slot_busy_q    <= '0;
    end else begin
      if (deact_take || act_take) begin
        update_valid_q <= 1'b1;
      end else if (miss_ready_i) begin
        update_valid_q <= 1'b0;
      end
      if (deact_take) begin
        slot_busy_q[SLOT_IDX_W'(pdeact_slot[deact_sel])] <= 1'b0;
      end
      if (act_take) begin
        slot_busy_q[slot_lowest] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (deact_take) begin
      miss_deactivate_o <= 1'b1;
      miss_slot_o       <= pdeact_slot[deact_sel];
      miss_write_o      <= 1'b0;
      miss_addr_o       <= '0;
    end else if (act_take) begin
      miss_deactivate_o <= 1'b0;
      miss_slot_o       <= pact_slot;
      miss_write_o      <= pact_write[act_sel];
      miss_addr_o       <= pact_addr[act_sel];
    end
  end

  assign miss_valid_o = update_valid_q;

  // ===========================================================================
  // Marked checks and lookups
  // ===========================================================================

  // Stream 0 is the marked check and stream 1 the lookup. Each path gets its
  // answers in its own request order.
  localparam int unsigned STREAMS = 2;

  logic [STREAMS-1:0][      PATHS-1:0]                  ask_valid;
  logic [STREAMS-1:0][      PATHS-1:0]                  ask_ready;
  logic [STREAMS-1:0][      PATHS-1:0][LINE_ADDR_W-1:0] ask_addr;
  logic [STREAMS-1:0][      PATHS-1:0]                  answer_valid;
  logic [STREAMS-1:0]                                   table_valid;
  logic [STREAMS-1:0][LINE_ADDR_W-1:0]                  table_addr;
  logic [STREAMS-1:0]                                   table_answer;

  assign ask_valid                = {path_lookup_valid, path_query_valid};
  assign ask_addr                 = {path_lookup_addr, path_query_addr};
  assign path_query_ready         = ask_ready[0];
  assign path_lookup_ready        = ask_ready[1];
  assign path_query_result_valid  = answer_valid[0];
  assign path_lookup_result_valid = answer_valid[1];
  assign query_valid_o            = table_valid[0];
  assign query_addr_o             = table_addr[0];
  assign lookup_valid_o           = table_valid[1];
  assign lookup_addr_o            = table_addr[1];
  assign table_answer             = {lookup_result_valid_i, query_result_valid_i};

  for (genvar k = 0; k < STREAMS; k++) begin : g_ask
    logic [PATHS-1:0] grant;
    logic             grant_idx;
    logic             grant_valid;
    logic             take;
    logic             order_ready;
    logic             order_valid;
    logic             order_path;
    logic [      2:0] order_count;

    tsy_rr_arb #(
        .N(PATHS)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (ask_valid[k]),
        .advance_i  (take),
        .gnt_o      (grant),
        .gnt_idx_o  (grant_idx),
        .gnt_valid_o(grant_valid)
    );

    assign take           = grant_valid && order_ready;
    assign ask_ready[k]   = take ? grant : '0;
    assign table_valid[k] = take;
    assign table_addr[k]  = ask_addr[k][grant_idx];

    tsy_fifo #(
        .WIDTH(1),
        .DEPTH(ANSWER_DEPTH)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(take),
        .push_ready_o(order_ready),
        .push_data_i (grant_idx),
        .pop_valid_o (order_valid),
        .pop_ready_i (table_answer[k]),
        .pop_data_o  (order_path),
        .count_o     (order_count)
    );

    assign answer_valid[k] = table_answer[k] ? (PATHS'(1) << order_path) : '0;

    logic unused_count;

    assign unused_count = ^order_count;

    `TSY_ASSERT_IF(a_answer_expected, table_answer[k], order_valid, clk_i, rst_ni)
  end

  // ===========================================================================
  // Yields and kicks
  // ===========================================================================

  assign yield_home    = (32'(yield_i.entry) >= TRK_HOME_BASE);
  assign yield_ready_o = yield_valid_i && (yield_home ? home_yield_ready : miss_yield_ready);

  assign path_kick     = {home_kick, miss_kick};

  tsy_trk_miss_merge #(
      .WIDTH(ACTION_W)
  ) u_kick_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (path_kick_valid),
      .in_ready_o (path_kick_ready),
      .in_data_i  (path_kick),
      .out_valid_o(kick_valid_o),
      .out_ready_i(kick_ready_i),
      .out_data_o (kick_o)
  );

  assign idle_o = miss_idle && home_idle && !inject_req_valid_o && !update_valid_q && !kick_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_inject_req_hold,
              inject_req_valid_o && !inject_req_ready_i |=> inject_req_valid_o && $stable
              (inject_req_o), clk_i, rst_ni)
  `TSY_ASSERT(
      a_inject_wb_hold, inject_wb_valid_o && !inject_wb_ready_i |=> inject_wb_valid_o && $stable
                        (inject_wb_o), clk_i, rst_ni)
  `TSY_ASSERT(a_rsp_hold, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o), clk_i,
              rst_ni)
  `TSY_ASSERT(a_snoop_hold, snoop_valid_o && !snoop_ready_i |=> snoop_valid_o && $stable(snoop_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_owed_retries, retry_owed_q != 2'd3, clk_i, rst_ni)
  `TSY_ASSERT(a_owed_escalations, escalation_owed_q != 2'd3, clk_i, rst_ni)
  `TSY_ASSERT(a_update_hold, miss_valid_o && !miss_ready_i |=> miss_valid_o && $stable
                             ({miss_deactivate_o, miss_slot_o, miss_write_o, miss_addr_o}), clk_i,
              rst_ni)
  `TSY_ASSERT_IF(a_deact_busy_slot, deact_take, slot_busy_q[SLOT_IDX_W'(pdeact_slot[deact_sel])],
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_deact_slot_range, deact_take, 32'(pdeact_slot[deact_sel]) < PT_SLOTS, clk_i,
                 rst_ni)
  `TSY_ASSERT(a_kick_hold, kick_valid_o && !kick_ready_i |=> kick_valid_o && $stable(kick_o),
              clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_ready_known, {req_ready_o, ack_ready_o, write_data_ready_o, tokens_ready_o,
                                    snoop_done_ready_o, tc_rsp_ready_o}, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_valid_known, {rsp_valid_o, data_valid_o, snoop_valid_o, inject_req_valid_o,
                                    inject_wb_valid_o, inject_rsp_valid_o, tc_req_valid_o}, clk_i,
                    rst_ni)
  `TSY_ASSERT_KNOWN(a_table_known, {miss_valid_o, query_valid_o, lookup_valid_o, kick_valid_o,
                                    yield_ready_o, escalation_o, recall_valid_o, recall_o}, clk_i,
                    rst_ni)
  `TSY_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_idle_known, idle_o, clk_i, rst_ni)

endmodule
