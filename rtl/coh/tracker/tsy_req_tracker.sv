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
(
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,
    input logic [    TIMEOUT_W-1:0] req_timeout_i,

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

    // Counters and quiesce
    output logic retry_o,
    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned PKT_W = $bits(tsy_pkt_t);

  // ===========================================================================
  // Token steering by entry
  // ===========================================================================

  logic tokens_home;
  logic miss_tokens_ready;
  logic home_tokens_ready;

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

  tsy_trk_miss u_miss (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .socket_id_i        (socket_id_i),
      .home_lsb_i         (home_lsb_i),
      .req_timeout_i      (req_timeout_i),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_i              (req_i),
      .ack_valid_i        (ack_valid_i),
      .ack_ready_o        (ack_ready_o),
      .ack_i              (ack_i),
      .write_data_valid_i (write_data_valid_i),
      .write_data_ready_o (write_data_ready_o),
      .write_data_i       (write_data_i),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_ready_i        (rsp_ready_i),
      .rsp_o              (rsp_o),
      .data_valid_o       (data_valid_o),
      .data_ready_i       (data_ready_i),
      .data_o             (data_o),
      .snoop_valid_o      (snoop_valid_o),
      .snoop_ready_i      (snoop_ready_i),
      .snoop_o            (snoop_o),
      .snoop_done_valid_i (snoop_done_valid_i),
      .snoop_done_ready_o (snoop_done_ready_o),
      .snoop_done_i       (snoop_done_i),
      .tc_req_valid_o     (tc_req_valid_o),
      .tc_req_ready_i     (tc_req_ready_i),
      .tc_req_o           (tc_req_o),
      .tc_rsp_valid_i     (tc_rsp_valid_i),
      .tc_rsp_ready_o     (tc_rsp_ready_o),
      .tc_rsp_i           (tc_rsp_i),
      .inject_req_valid_o (miss_inject_valid),
      .inject_req_ready_i (miss_inject_ready),
      .inject_req_o       (miss_inject),
      .inject_wb_valid_o  (inject_wb_valid_o),
      .inject_wb_ready_i  (inject_wb_ready_i),
      .inject_wb_o        (inject_wb_o),
      .tokens_valid_i     (tokens_valid_i && !tokens_home),
      .tokens_ready_o     (miss_tokens_ready),
      .tokens_i           (tokens_i),
      .done_valid_o       (done_valid_o[0]),
      .done_entry_o       (done_entry_o[0]),
      .engine_done_valid_i(engine_done_valid_i),
      .engine_done_entry_i(engine_done_entry_i),
      .retry_o            (miss_retry),
      .idle_o             (miss_idle)
  );

  // ===========================================================================
  // Home-snoop path
  // ===========================================================================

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
      .retry_o                (home_retry),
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

  // Persistent requests come with escalation, so the table ports stay quiet
  assign miss_valid_o      = 1'b0;
  assign miss_deactivate_o = 1'b0;
  assign miss_slot_o       = '0;
  assign miss_write_o      = 1'b0;
  assign miss_addr_o       = '0;
  assign query_valid_o     = 1'b0;
  assign query_addr_o      = '0;
  assign lookup_valid_o    = 1'b0;
  assign lookup_addr_o     = '0;
  assign yield_ready_o     = 1'b1;
  assign kick_valid_o      = 1'b0;
  assign kick_o            = '0;
  assign escalation_o      = 1'b0;

  assign idle_o            = miss_idle && home_idle && !inject_req_valid_o;

  logic unused_tracker;

  assign unused_tracker = ^{miss_ready_i, query_result_valid_i, query_marked_i,
                            lookup_result_valid_i, lookup_active_i, lookup_socket_i,
                            lookup_slot_i, lookup_write_i, yield_valid_i, yield_i,
                            kick_ready_i};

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
  `TSY_ASSERT_KNOWN(a_ready_known, {req_ready_o, ack_ready_o, write_data_ready_o, tokens_ready_o,
                                    snoop_done_ready_o, tc_rsp_ready_o}, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_valid_known, {rsp_valid_o, data_valid_o, snoop_valid_o, inject_req_valid_o,
                                    inject_wb_valid_o, tc_req_valid_o}, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_idle_known, idle_o, clk_i, rst_ni)

endmodule
