// =============================================================================
// tsy_mesh_if.sv : mesh channels, routing and cluster snoops
// =============================================================================

`include "tsy_assert.svh"

module tsy_mesh_if
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Straps and configuration
    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [      PLANE_W-1:0] plane_id_i,
    input logic [    NODE_ID_W-1:0] home_node_i,
    input logic [    NODE_ID_W-1:0] bridge_node_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,
    input logic                     join_ack_i,
    input logic                     quiesce_req_i,

    // Mesh receive channels
    input  logic      mesh_rx_req_valid_i,
    input  tsy_mreq_t mesh_rx_req_flit_i,
    output logic      mesh_rx_req_crd_o,
    input  logic      mesh_rx_rsp_valid_i,
    input  tsy_mrsp_t mesh_rx_rsp_flit_i,
    output logic      mesh_rx_rsp_crd_o,
    input  logic      mesh_rx_snp_valid_i,
    input  tsy_msnp_t mesh_rx_snp_flit_i,
    output logic      mesh_rx_snp_crd_o,
    input  logic      mesh_rx_dat_valid_i,
    input  tsy_mdat_t mesh_rx_dat_flit_i,
    output logic      mesh_rx_dat_crd_o,

    // Mesh transmit channels
    output logic      mesh_tx_req_valid_o,
    output tsy_mreq_t mesh_tx_req_flit_o,
    input  logic      mesh_tx_req_crd_i,
    output logic      mesh_tx_rsp_valid_o,
    output tsy_mrsp_t mesh_tx_rsp_flit_o,
    input  logic      mesh_tx_rsp_crd_i,
    output logic      mesh_tx_snp_valid_o,
    output tsy_msnp_t mesh_tx_snp_flit_o,
    input  logic      mesh_tx_snp_crd_i,
    output logic      mesh_tx_dat_valid_o,
    output tsy_mdat_t mesh_tx_dat_flit_o,
    input  logic      mesh_tx_dat_crd_i,

    // Inbound to the tracker
    output logic            tracker_req_valid_o,
    input  logic            tracker_req_ready_i,
    output tsy_mesh_creq_t  tracker_req_o,
    output logic            tracker_home_snoop_valid_o,
    input  logic            tracker_home_snoop_ready_i,
    output tsy_mesh_hsnp_t  tracker_home_snoop_o,
    output logic            tracker_ack_valid_o,
    input  logic            tracker_ack_ready_i,
    output tsy_mesh_cack_t  tracker_ack_o,
    output logic            tracker_write_data_valid_o,
    input  logic            tracker_write_data_ready_i,
    output tsy_mesh_cwdat_t tracker_write_data_o,

    // Inbound to the request engine and the home filter
    output logic                                engine_read_data_valid_o,
    input  logic                                engine_read_data_ready_i,
    output tsy_mesh_erdat_t                     engine_read_data_o,
    output logic                                engine_write_ack_valid_o,
    input  logic                                engine_write_ack_ready_i,
    output logic            [    RQE_IDX_W-1:0] engine_write_ack_o,
    output logic                                filter_write_ack_valid_o,
    input  logic                                filter_write_ack_ready_i,
    output logic            [FILTER_WBUF_W-1:0] filter_write_ack_o,

    // Outbound requests to the local home
    input  logic           engine_req_valid_i,
    output logic           engine_req_ready_o,
    input  tsy_mesh_ereq_t engine_req_i,
    input  logic           filter_req_valid_i,
    output logic           filter_req_ready_o,
    input  tsy_mesh_freq_t filter_req_i,

    // Outbound responses
    input  logic                           tracker_rsp_valid_i,
    output logic                           tracker_rsp_ready_o,
    input  tsy_mesh_crsp_t                 tracker_rsp_i,
    input  logic                           tracker_home_rsp_valid_i,
    output logic                           tracker_home_rsp_ready_o,
    input  tsy_mesh_hrsp_t                 tracker_home_rsp_i,
    input  logic                           engine_ack_valid_i,
    output logic                           engine_ack_ready_o,
    input  logic           [RQE_IDX_W-1:0] engine_ack_i,

    // Outbound data
    input  logic            tracker_data_valid_i,
    output logic            tracker_data_ready_o,
    input  tsy_mesh_cdat_t  tracker_data_i,
    input  logic            tracker_home_data_valid_i,
    output logic            tracker_home_data_ready_o,
    input  tsy_mesh_hdat_t  tracker_home_data_i,
    input  logic            engine_write_data_valid_i,
    output logic            engine_write_data_ready_o,
    input  tsy_mesh_ewdat_t engine_write_data_i,
    input  logic            filter_write_data_valid_i,
    output logic            filter_write_data_ready_o,
    input  tsy_mesh_fwdat_t filter_write_data_i,

    // Cluster snoops
    input  logic               tracker_snoop_valid_i,
    output logic               tracker_snoop_ready_o,
    input  tsy_mesh_snp_req_t  tracker_snoop_i,
    input  logic               engine_snoop_valid_i,
    output logic               engine_snoop_ready_o,
    input  tsy_mesh_snp_req_t  engine_snoop_i,
    output logic               tracker_snoop_done_valid_o,
    input  logic               tracker_snoop_done_ready_i,
    output tsy_mesh_snp_done_t tracker_snoop_done_o,
    output logic               engine_snoop_done_valid_o,
    input  logic               engine_snoop_done_ready_i,
    output tsy_mesh_snp_done_t engine_snoop_done_o,

    // Refused cluster requests
    output tsy_mesh_err_t err_o,

    // No accepted cluster request or home snoop waits, and no unit offers a
    // flit to the mesh
    output logic idle_o
);

  // ===========================================================================
  // Sizes and helpers
  // ===========================================================================

  localparam int unsigned REQ_BITS = $bits(tsy_mreq_t);
  localparam int unsigned RSP_BITS = $bits(tsy_mrsp_t);
  localparam int unsigned SNP_BITS = $bits(tsy_msnp_t);
  localparam int unsigned DAT_BITS = $bits(tsy_mdat_t);

  // Transmit sources in arbitration order
  localparam int unsigned REQ_SOURCES = 2;
  localparam int unsigned REQ_FROM_ENGINE = 0;
  localparam int unsigned REQ_FROM_FILTER = 1;
  localparam int unsigned RSP_SOURCES = 4;
  localparam int unsigned RSP_FROM_TRACKER = 0;
  localparam int unsigned RSP_FROM_HOME_SNOOP = 1;
  localparam int unsigned RSP_FROM_ENGINE = 2;
  localparam int unsigned RSP_FROM_REFUSAL = 3;
  localparam int unsigned DAT_SOURCES = 4;
  localparam int unsigned DAT_FROM_TRACKER = 0;
  localparam int unsigned DAT_FROM_HOME_SNOOP = 1;
  localparam int unsigned DAT_FROM_ENGINE = 2;
  localparam int unsigned DAT_FROM_FILTER = 3;

  // Decision taken on a cluster request when it arrives
  typedef enum logic [1:0] {
    VERDICT_ACCEPT     = 2'd0,
    VERDICT_RETRY      = 2'd1,
    VERDICT_BAD        = 2'd2,
    VERDICT_NOT_JOINED = 2'd3
  } verdict_e;

  typedef struct packed {
    verdict_e  verdict;
    tsy_mreq_t flit;
  } req_entry_t;

  localparam int unsigned REQ_ENTRY_BITS = $bits(req_entry_t);

  function automatic logic [TXN_ID_W-1:0] engine_txn(logic [RQE_IDX_W-1:0] entry);
    return TXN_ID_W'(entry);
  endfunction

  function automatic logic [TXN_ID_W-1:0] filter_txn(logic [FILTER_WBUF_W-1:0] wbuf);
    return TXN_ID_W'(FILTER_TXN_BASE) + TXN_ID_W'(wbuf);
  endfunction

  function automatic logic is_engine_txn(logic [TXN_ID_W-1:0] txn);
    return 32'(txn) < RQE_ENTRIES;
  endfunction

  function automatic logic is_filter_txn(logic [TXN_ID_W-1:0] txn);
    return (32'(txn) >= FILTER_TXN_BASE) && (32'(txn) < FILTER_TXN_BASE + FILTER_WBUFS);
  endfunction

  function automatic logic is_snoop_txn(logic [TXN_ID_W-1:0] txn);
    return (32'(txn) >= SNOOP_TXN_BASE) && (32'(txn) < SNOOP_TXN_BASE + SNOOP_SLOTS);
  endfunction

  // ===========================================================================
  // Cluster requests
  // ===========================================================================

  logic       req_arrival_valid;
  logic       req_enter;
  tsy_mreq_t  req_arrival;
  req_entry_t req_arrival_entry;
  logic       req_head_valid;
  logic       req_head_ready;
  req_entry_t req_head;
  logic       req_legal_opcode;
  logic       req_reads;
  logic       refusal_valid;
  logic       refusal_ready;

  // Quiesce keeps the request credits back, so new cluster requests wait in
  // the mesh. One that arrives on an earlier credit is still checked below.
  tsy_mesh_rx_chan #(
      .FLIT_BITS (REQ_BITS),
      .ENTRY_BITS(REQ_ENTRY_BITS)
  ) u_rx_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mesh_valid_i    (mesh_rx_req_valid_i),
      .mesh_flit_i     (mesh_rx_req_flit_i),
      .mesh_crd_o      (mesh_rx_req_crd_o),
      .crd_hold_i      (quiesce_req_i),
      .arrival_valid_o (req_arrival_valid),
      .arrival_flit_o  (req_arrival),
      .arrival_bypass_i(1'b0),
      .arrival_entry_i (req_arrival_entry),
      .arrival_push_o  (req_enter),
      .pop_valid_o     (req_head_valid),
      .pop_ready_i     (req_head_ready),
      .pop_entry_o     (req_head)
  );

  // Checks, in priority order: join, then request legality, then quiesce
  always_comb begin
    unique case (req_arrival.opcode)
      MREQ_READ_SHARED, MREQ_READ_UNIQUE, MREQ_CLEAN_UNIQUE, MREQ_WRITE_BACK, MREQ_EVICT:
      req_legal_opcode = 1'b1;
      default: req_legal_opcode = 1'b0;
    endcase
    req_reads = (req_arrival.opcode == MREQ_READ_SHARED)
        || (req_arrival.opcode == MREQ_READ_UNIQUE)
        || (req_arrival.opcode == MREQ_CLEAN_UNIQUE);

    req_arrival_entry.flit = req_arrival;
    if (!join_ack_i) begin
      req_arrival_entry.verdict = VERDICT_NOT_JOINED;
    end else if (!req_legal_opcode || (32'(req_arrival.src) >= NUM_CLUSTERS) || (plane_of(
            req_arrival.addr
        ) != plane_id_i) || (home_of(
            req_arrival.addr, home_lsb_i
        ) == socket_id_i)) begin
      req_arrival_entry.verdict = VERDICT_BAD;
    end else if (quiesce_req_i && req_reads) begin
      req_arrival_entry.verdict = VERDICT_RETRY;
    end else begin
      req_arrival_entry.verdict = VERDICT_ACCEPT;
    end
  end

  assign tracker_req_valid_o = req_head_valid && (req_head.verdict == VERDICT_ACCEPT);
  assign tracker_req_o.cluster = req_head.flit.src[CLUSTER_W-1:0];
  assign tracker_req_o.txn = req_head.flit.txn;
  assign tracker_req_o.opcode = req_head.flit.opcode;
  assign tracker_req_o.addr = req_head.flit.addr;

  assign refusal_valid = req_head_valid && (req_head.verdict != VERDICT_ACCEPT);
  assign req_head_ready = (req_head.verdict == VERDICT_ACCEPT) ? tracker_req_ready_i : refusal_ready;

  // Error event when the refusal leaves
  tsy_mesh_err_t err_d, err_q;

  always_comb begin
    err_d = '0;
    err_d.valid = refusal_valid && refusal_ready && (req_head.verdict != VERDICT_RETRY);
    err_d.code  = (req_head.verdict == VERDICT_NOT_JOINED) ? MESH_ERR_NOT_JOINED
                                                           : MESH_ERR_BAD_REQUEST;
    err_d.node = req_head.flit.src;
    err_d.addr = req_head.flit.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // Accepted requests in the queue
  // The verdict is taken when a flit enters the queue, so a request accepted
  // just before QUIESCE_REQ was set still waits here for the tracker and must
  // keep the bridge from reporting idle.
  localparam int unsigned WAIT_W = $clog2(MESH_CREDITS + 1);

  logic [WAIT_W-1:0] accepted_d, accepted_q;

  assign accepted_d = accepted_q
      + WAIT_W'(req_enter && (req_arrival_entry.verdict == VERDICT_ACCEPT))
      - WAIT_W'(tracker_req_valid_o && tracker_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= accepted_d;
    end
  end

  // ===========================================================================
  // Home snoops
  // ===========================================================================

  tsy_msnp_t      home_snoop_arrival;
  logic           home_snoop_arrival_valid;
  tsy_mesh_hsnp_t home_snoop_entry;
  logic           unused_home_snoop_nodes;
  logic           unused_home_snoop_push;

  assign home_snoop_entry.txn    = home_snoop_arrival.txn;
  assign home_snoop_entry.opcode = home_snoop_arrival.opcode;
  assign home_snoop_entry.addr   = home_snoop_arrival.addr;
  assign unused_home_snoop_nodes = ^{home_snoop_arrival.src, home_snoop_arrival.tgt};

  tsy_mesh_rx_chan #(
      .FLIT_BITS (SNP_BITS),
      .ENTRY_BITS($bits(tsy_mesh_hsnp_t))
  ) u_rx_snp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mesh_valid_i    (mesh_rx_snp_valid_i),
      .mesh_flit_i     (mesh_rx_snp_flit_i),
      .mesh_crd_o      (mesh_rx_snp_crd_o),
      .crd_hold_i      (1'b0),
      .arrival_valid_o (home_snoop_arrival_valid),
      .arrival_flit_o  (home_snoop_arrival),
      .arrival_bypass_i(1'b0),
      .arrival_entry_i (home_snoop_entry),
      .arrival_push_o  (unused_home_snoop_push),
      .pop_valid_o     (tracker_home_snoop_valid_o),
      .pop_ready_i     (tracker_home_snoop_ready_i),
      .pop_entry_o     (tracker_home_snoop_o)
  );

  // ===========================================================================
  // Responses in
  // ===========================================================================

  logic      rsp_arrival_valid;
  tsy_mrsp_t rsp_arrival;
  logic      rsp_to_snoop;
  logic      rsp_head_valid;
  logic      rsp_head_ready;
  tsy_mrsp_t rsp_head;
  logic      rsp_head_ack;
  logic      rsp_head_engine;
  logic      rsp_head_filter;
  logic      unused_rsp_head_fields;
  logic      unused_rsp_push;

  // Snoop answers skip the queue, so they never wait behind other traffic
  assign rsp_to_snoop = rsp_arrival_valid && (rsp_arrival.opcode == MRSP_SNP_RESP) && is_snoop_txn(
      rsp_arrival.txn
  );

  tsy_mesh_rx_chan #(
      .FLIT_BITS (RSP_BITS),
      .ENTRY_BITS(RSP_BITS)
  ) u_rx_rsp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mesh_valid_i    (mesh_rx_rsp_valid_i),
      .mesh_flit_i     (mesh_rx_rsp_flit_i),
      .mesh_crd_o      (mesh_rx_rsp_crd_o),
      .crd_hold_i      (1'b0),
      .arrival_valid_o (rsp_arrival_valid),
      .arrival_flit_o  (rsp_arrival),
      .arrival_bypass_i(rsp_to_snoop),
      .arrival_entry_i (rsp_arrival),
      .arrival_push_o  (unused_rsp_push),
      .pop_valid_o     (rsp_head_valid),
      .pop_ready_i     (rsp_head_ready),
      .pop_entry_o     (rsp_head)
  );

  assign unused_rsp_head_fields = ^{rsp_head.tgt, rsp_head.state, rsp_head.dirty};
  assign rsp_head_ack = (rsp_head.opcode == MRSP_COMP_ACK);
  assign rsp_head_engine = (rsp_head.opcode == MRSP_WRITE_ACK) && is_engine_txn(rsp_head.txn);
  assign rsp_head_filter = (rsp_head.opcode == MRSP_WRITE_ACK) && is_filter_txn(rsp_head.txn);

  assign tracker_ack_valid_o = rsp_head_valid && rsp_head_ack;
  assign tracker_ack_o.cluster = rsp_head.src[CLUSTER_W-1:0];
  assign tracker_ack_o.txn = rsp_head.txn;
  assign engine_write_ack_valid_o = rsp_head_valid && rsp_head_engine;
  assign engine_write_ack_o = RQE_IDX_W'(rsp_head.txn);
  assign filter_write_ack_valid_o = rsp_head_valid && rsp_head_filter;
  assign filter_write_ack_o = FILTER_WBUF_W'(32'(rsp_head.txn) - FILTER_TXN_BASE);

  // A response that no unit started is dropped
  always_comb begin
    if (rsp_head_ack) begin
      rsp_head_ready = tracker_ack_ready_i;
    end else if (rsp_head_engine) begin
      rsp_head_ready = engine_write_ack_ready_i;
    end else if (rsp_head_filter) begin
      rsp_head_ready = filter_write_ack_ready_i;
    end else begin
      rsp_head_ready = 1'b1;
    end
  end

  // ===========================================================================
  // Data in
  // ===========================================================================

  logic      dat_arrival_valid;
  tsy_mdat_t dat_arrival;
  logic      dat_to_snoop;
  logic      dat_head_valid;
  logic      dat_head_ready;
  tsy_mdat_t dat_head;
  logic      dat_head_write;
  logic      dat_head_engine;
  logic      unused_dat_head_target;
  logic      unused_dat_push;

  assign dat_to_snoop = dat_arrival_valid && (dat_arrival.opcode == MDAT_SNP_RESP_DATA)
      && is_snoop_txn(
      dat_arrival.txn
  );

  tsy_mesh_rx_chan #(
      .FLIT_BITS (DAT_BITS),
      .ENTRY_BITS(DAT_BITS)
  ) u_rx_dat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mesh_valid_i    (mesh_rx_dat_valid_i),
      .mesh_flit_i     (mesh_rx_dat_flit_i),
      .mesh_crd_o      (mesh_rx_dat_crd_o),
      .crd_hold_i      (1'b0),
      .arrival_valid_o (dat_arrival_valid),
      .arrival_flit_o  (dat_arrival),
      .arrival_bypass_i(dat_to_snoop),
      .arrival_entry_i (dat_arrival),
      .arrival_push_o  (unused_dat_push),
      .pop_valid_o     (dat_head_valid),
      .pop_ready_i     (dat_head_ready),
      .pop_entry_o     (dat_head)
  );

  assign unused_dat_head_target = ^dat_head.tgt;
  assign dat_head_write = (dat_head.opcode == MDAT_WRITE_DATA);
  assign dat_head_engine = (dat_head.opcode == MDAT_COMP_DATA) && is_engine_txn(dat_head.txn);

  assign tracker_write_data_valid_o = dat_head_valid && dat_head_write;
  assign tracker_write_data_o.cluster = dat_head.src[CLUSTER_W-1:0];
  assign tracker_write_data_o.txn = dat_head.txn;
  assign tracker_write_data_o.dirty = dat_head.dirty;
  assign tracker_write_data_o.poison = dat_head.poison;
  assign tracker_write_data_o.data = dat_head.data;

  assign engine_read_data_valid_o = dat_head_valid && dat_head_engine;
  assign engine_read_data_o.entry = RQE_IDX_W'(dat_head.txn);
  assign engine_read_data_o.state = dat_head.state;
  assign engine_read_data_o.dirty = dat_head.dirty;
  assign engine_read_data_o.poison = dat_head.poison;
  assign engine_read_data_o.data = dat_head.data;

  always_comb begin
    if (dat_head_write) begin
      dat_head_ready = tracker_write_data_ready_i;
    end else if (dat_head_engine) begin
      dat_head_ready = engine_read_data_ready_i;
    end else begin
      dat_head_ready = 1'b1;
    end
  end

  // ===========================================================================
  // Snoop fan-out
  // ===========================================================================

  logic                            issue_valid;
  logic                            issue_ready;
  logic         [   CLUSTER_W-1:0] issue_cluster;
  logic         [SNOOP_SLOT_W-1:0] issue_slot;
  tsy_msnp_op_e                    issue_opcode;
  logic         [ LINE_ADDR_W-1:0] issue_addr;
  tsy_msnp_t                       issue_flit;

  tsy_mesh_snoop u_snoop (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tracker_snoop_valid_i(tracker_snoop_valid_i),
      .tracker_snoop_ready_o(tracker_snoop_ready_o),
      .tracker_snoop_i      (tracker_snoop_i),
      .engine_snoop_valid_i (engine_snoop_valid_i),
      .engine_snoop_ready_o (engine_snoop_ready_o),
      .engine_snoop_i       (engine_snoop_i),
      .issue_valid_o        (issue_valid),
      .issue_ready_i        (issue_ready),
      .issue_cluster_o      (issue_cluster),
      .issue_slot_o         (issue_slot),
      .issue_opcode_o       (issue_opcode),
      .issue_addr_o         (issue_addr),
      .answer_valid_i       (rsp_to_snoop),
      .answer_slot_i        (SNOOP_SLOT_W'(32'(rsp_arrival.txn) - SNOOP_TXN_BASE)),
      .answer_cluster_i     (rsp_arrival.src[CLUSTER_W-1:0]),
      .answer_state_i       (rsp_arrival.state),
      .answer_data_valid_i  (dat_to_snoop),
      .answer_data_slot_i   (SNOOP_SLOT_W'(32'(dat_arrival.txn) - SNOOP_TXN_BASE)),
      .answer_data_cluster_i(dat_arrival.src[CLUSTER_W-1:0]),
      .answer_data_state_i  (dat_arrival.state),
      .answer_data_dirty_i  (dat_arrival.dirty),
      .answer_data_poison_i (dat_arrival.poison),
      .answer_data_line_i   (dat_arrival.data),
      .tracker_done_valid_o (tracker_snoop_done_valid_o),
      .tracker_done_ready_i (tracker_snoop_done_ready_i),
      .tracker_done_o       (tracker_snoop_done_o),
      .engine_done_valid_o  (engine_snoop_done_valid_o),
      .engine_done_ready_i  (engine_snoop_done_ready_i),
      .engine_done_o        (engine_snoop_done_o)
  );

  always_comb begin
    issue_flit        = '0;
    issue_flit.src    = bridge_node_i;
    issue_flit.tgt    = NODE_ID_W'(issue_cluster);
    issue_flit.txn    = TXN_ID_W'(SNOOP_TXN_BASE) + TXN_ID_W'(issue_slot);
    issue_flit.opcode = issue_opcode;
    issue_flit.addr   = issue_addr;
  end

  tsy_mesh_tx_chan #(
      .SOURCES  (1),
      .FLIT_BITS(SNP_BITS)
  ) u_tx_snp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .source_valid_i(issue_valid),
      .source_ready_o(issue_ready),
      .source_flit_i (issue_flit),
      .mesh_valid_o  (mesh_tx_snp_valid_o),
      .mesh_flit_o   (mesh_tx_snp_flit_o),
      .mesh_crd_i    (mesh_tx_snp_crd_i)
  );

  // ===========================================================================
  // Requests out
  // ===========================================================================

  logic      [REQ_SOURCES-1:0] req_source_valid;
  logic      [REQ_SOURCES-1:0] req_source_ready;
  tsy_mreq_t [REQ_SOURCES-1:0] req_source_flit;

  always_comb begin
    req_source_flit                         = '0;
    req_source_flit[REQ_FROM_ENGINE].src    = bridge_node_i;
    req_source_flit[REQ_FROM_ENGINE].tgt    = home_node_i;
    req_source_flit[REQ_FROM_ENGINE].txn    = engine_txn(engine_req_i.entry);
    req_source_flit[REQ_FROM_ENGINE].opcode = engine_req_i.opcode;
    req_source_flit[REQ_FROM_ENGINE].addr   = engine_req_i.addr;
    req_source_flit[REQ_FROM_FILTER].src    = bridge_node_i;
    req_source_flit[REQ_FROM_FILTER].tgt    = home_node_i;
    req_source_flit[REQ_FROM_FILTER].txn    = filter_txn(filter_req_i.wbuf);
    req_source_flit[REQ_FROM_FILTER].opcode = MREQ_WRITE_LINE;
    req_source_flit[REQ_FROM_FILTER].addr   = filter_req_i.addr;
  end

  assign req_source_valid   = {filter_req_valid_i, engine_req_valid_i};
  assign engine_req_ready_o = req_source_ready[REQ_FROM_ENGINE];
  assign filter_req_ready_o = req_source_ready[REQ_FROM_FILTER];

  tsy_mesh_tx_chan #(
      .SOURCES  (REQ_SOURCES),
      .FLIT_BITS(REQ_BITS)
  ) u_tx_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .source_valid_i(req_source_valid),
      .source_ready_o(req_source_ready),
      .source_flit_i (req_source_flit),
      .mesh_valid_o  (mesh_tx_req_valid_o),
      .mesh_flit_o   (mesh_tx_req_flit_o),
      .mesh_crd_i    (mesh_tx_req_crd_i)
  );

  // ===========================================================================
  // Responses out
  // ===========================================================================

  logic      [RSP_SOURCES-1:0] rsp_source_valid;
  logic      [RSP_SOURCES-1:0] rsp_source_ready;
  tsy_mrsp_t [RSP_SOURCES-1:0] rsp_source_flit;

  always_comb begin
    rsp_source_flit = '0;
    rsp_source_flit[RSP_FROM_TRACKER].src = bridge_node_i;
    rsp_source_flit[RSP_FROM_TRACKER].tgt = NODE_ID_W'(tracker_rsp_i.cluster);
    rsp_source_flit[RSP_FROM_TRACKER].txn = tracker_rsp_i.txn;
    rsp_source_flit[RSP_FROM_TRACKER].opcode = tracker_rsp_i.opcode;
    rsp_source_flit[RSP_FROM_TRACKER].state = tracker_rsp_i.state;
    rsp_source_flit[RSP_FROM_TRACKER].dirty = tracker_rsp_i.dirty;

    rsp_source_flit[RSP_FROM_HOME_SNOOP].src = bridge_node_i;
    rsp_source_flit[RSP_FROM_HOME_SNOOP].tgt = home_node_i;
    rsp_source_flit[RSP_FROM_HOME_SNOOP].txn = tracker_home_rsp_i.txn;
    rsp_source_flit[RSP_FROM_HOME_SNOOP].opcode = tracker_home_rsp_i.opcode;
    rsp_source_flit[RSP_FROM_HOME_SNOOP].state = tracker_home_rsp_i.state;
    rsp_source_flit[RSP_FROM_HOME_SNOOP].dirty = tracker_home_rsp_i.dirty;

    rsp_source_flit[RSP_FROM_ENGINE].src = bridge_node_i;
    rsp_source_flit[RSP_FROM_ENGINE].tgt = home_node_i;
    rsp_source_flit[RSP_FROM_ENGINE].txn = engine_txn(engine_ack_i);
    rsp_source_flit[RSP_FROM_ENGINE].opcode = MRSP_COMP_ACK;
    rsp_source_flit[RSP_FROM_ENGINE].state = MST_I;

    rsp_source_flit[RSP_FROM_REFUSAL].src = bridge_node_i;
    rsp_source_flit[RSP_FROM_REFUSAL].tgt = req_head.flit.src;
    rsp_source_flit[RSP_FROM_REFUSAL].txn = req_head.flit.txn;
    rsp_source_flit[RSP_FROM_REFUSAL].opcode    = (req_head.verdict == VERDICT_RETRY) ? MRSP_RETRY
                                                                                     : MRSP_ERROR;
    rsp_source_flit[RSP_FROM_REFUSAL].state = MST_I;
  end

  assign rsp_source_valid = {
    refusal_valid, engine_ack_valid_i, tracker_home_rsp_valid_i, tracker_rsp_valid_i
  };
  assign tracker_rsp_ready_o = rsp_source_ready[RSP_FROM_TRACKER];
  assign tracker_home_rsp_ready_o = rsp_source_ready[RSP_FROM_HOME_SNOOP];
  assign engine_ack_ready_o = rsp_source_ready[RSP_FROM_ENGINE];
  assign refusal_ready = rsp_source_ready[RSP_FROM_REFUSAL];

  tsy_mesh_tx_chan #(
      .SOURCES  (RSP_SOURCES),
      .FLIT_BITS(RSP_BITS)
  ) u_tx_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .source_valid_i(rsp_source_valid),
      .source_ready_o(rsp_source_ready),
      .source_flit_i (rsp_source_flit),
      .mesh_valid_o  (mesh_tx_rsp_valid_o),
      .mesh_flit_o   (mesh_tx_rsp_flit_o),
      .mesh_crd_i    (mesh_tx_rsp_crd_i)
  );

  // ===========================================================================
  // Data out
  // ===========================================================================

  logic      [DAT_SOURCES-1:0] dat_source_valid;
  logic      [DAT_SOURCES-1:0] dat_source_ready;
  tsy_mdat_t [DAT_SOURCES-1:0] dat_source_flit;

  always_comb begin
    dat_source_flit                             = '0;
    dat_source_flit[DAT_FROM_TRACKER].src       = bridge_node_i;
    dat_source_flit[DAT_FROM_TRACKER].tgt       = NODE_ID_W'(tracker_data_i.cluster);
    dat_source_flit[DAT_FROM_TRACKER].txn       = tracker_data_i.txn;
    dat_source_flit[DAT_FROM_TRACKER].opcode    = MDAT_COMP_DATA;
    dat_source_flit[DAT_FROM_TRACKER].state     = tracker_data_i.state;
    dat_source_flit[DAT_FROM_TRACKER].dirty     = tracker_data_i.dirty;
    dat_source_flit[DAT_FROM_TRACKER].poison    = tracker_data_i.poison;
    dat_source_flit[DAT_FROM_TRACKER].data      = tracker_data_i.data;

    dat_source_flit[DAT_FROM_HOME_SNOOP].src    = bridge_node_i;
    dat_source_flit[DAT_FROM_HOME_SNOOP].tgt    = home_node_i;
    dat_source_flit[DAT_FROM_HOME_SNOOP].txn    = tracker_home_data_i.txn;
    dat_source_flit[DAT_FROM_HOME_SNOOP].opcode = MDAT_SNP_RESP_DATA;
    dat_source_flit[DAT_FROM_HOME_SNOOP].state  = tracker_home_data_i.state;
    dat_source_flit[DAT_FROM_HOME_SNOOP].dirty  = tracker_home_data_i.dirty;
    dat_source_flit[DAT_FROM_HOME_SNOOP].poison = tracker_home_data_i.poison;
    dat_source_flit[DAT_FROM_HOME_SNOOP].data   = tracker_home_data_i.data;

    dat_source_flit[DAT_FROM_ENGINE].src        = bridge_node_i;
    dat_source_flit[DAT_FROM_ENGINE].tgt        = home_node_i;
    dat_source_flit[DAT_FROM_ENGINE].txn        = engine_txn(engine_write_data_i.entry);
    dat_source_flit[DAT_FROM_ENGINE].opcode     = MDAT_WRITE_DATA;
    dat_source_flit[DAT_FROM_ENGINE].state      = MST_I;
    dat_source_flit[DAT_FROM_ENGINE].dirty      = engine_write_data_i.dirty;
    dat_source_flit[DAT_FROM_ENGINE].poison     = engine_write_data_i.poison;
    dat_source_flit[DAT_FROM_ENGINE].data       = engine_write_data_i.data;

    dat_source_flit[DAT_FROM_FILTER].src        = bridge_node_i;
    dat_source_flit[DAT_FROM_FILTER].tgt        = home_node_i;
    dat_source_flit[DAT_FROM_FILTER].txn        = filter_txn(filter_write_data_i.wbuf);
    dat_source_flit[DAT_FROM_FILTER].opcode     = MDAT_WRITE_DATA;
    dat_source_flit[DAT_FROM_FILTER].state      = MST_I;
    dat_source_flit[DAT_FROM_FILTER].dirty      = filter_write_data_i.dirty;
    dat_source_flit[DAT_FROM_FILTER].poison     = filter_write_data_i.poison;
    dat_source_flit[DAT_FROM_FILTER].data       = filter_write_data_i.data;
  end

  assign dat_source_valid = {
    filter_write_data_valid_i,
    engine_write_data_valid_i,
    tracker_home_data_valid_i,
    tracker_data_valid_i
  };
  assign tracker_data_ready_o = dat_source_ready[DAT_FROM_TRACKER];
  assign tracker_home_data_ready_o = dat_source_ready[DAT_FROM_HOME_SNOOP];
  assign engine_write_data_ready_o = dat_source_ready[DAT_FROM_ENGINE];
  assign filter_write_data_ready_o = dat_source_ready[DAT_FROM_FILTER];

  tsy_mesh_tx_chan #(
      .SOURCES  (DAT_SOURCES),
      .FLIT_BITS(DAT_BITS)
  ) u_tx_dat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .source_valid_i(dat_source_valid),
      .source_ready_o(dat_source_ready),
      .source_flit_i (dat_source_flit),
      .mesh_valid_o  (mesh_tx_dat_valid_o),
      .mesh_flit_o   (mesh_tx_dat_flit_o),
      .mesh_crd_i    (mesh_tx_dat_crd_i)
  );

  // ===========================================================================
  // Idle for quiesce
  // ===========================================================================

  // Refusals are left out, because clusters keep retrying while quiesced
  logic units_offer;

  assign units_offer = (rsp_source_valid[RSP_FROM_REFUSAL-1:0] != '0) || (dat_source_valid != '0)
      || engine_req_valid_i || filter_req_valid_i;

  assign idle_o = (accepted_q == '0) && !units_offer
      && !(req_arrival_valid && (req_arrival_entry.verdict == VERDICT_ACCEPT))
      && !home_snoop_arrival_valid && !tracker_home_snoop_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Only home snoops arrive on the snoop channel
  `TSY_ASSERT_IF(
      a_home_snoop_opcode, home_snoop_arrival_valid,
      (home_snoop_arrival.opcode == MSNP_HOME_SHARED) || (home_snoop_arrival.opcode == MSNP_HOME_UNIQUE),
      clk_i, rst_ni)

  // Every response and data flit answers a transaction that a unit started
  `TSY_ASSERT_IF(a_rsp_routed, rsp_head_valid, rsp_head_ack || rsp_head_engine || rsp_head_filter,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_dat_routed, dat_head_valid, dat_head_write || dat_head_engine, clk_i, rst_ni)

  // Engine requests carry only the opcodes of a read or write to the home
  `TSY_ASSERT_IF(
      a_engine_req_opcode, engine_req_valid_i,
      (engine_req_i.opcode == MREQ_READ_SHARED) || (engine_req_i.opcode == MREQ_READ_UNIQUE) || (engine_req_i.opcode == MREQ_WRITE_LINE),
      clk_i, rst_ni)

  `TSY_ASSERT_IF(a_refusal_is_refused, refusal_valid, req_head.verdict != VERDICT_ACCEPT, clk_i,
                 rst_ni)
  `TSY_ASSERT_KNOWN(a_tracker_req_valid_known, tracker_req_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_join_known, join_ack_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_accepted_head, tracker_req_valid_o, accepted_q != '0, clk_i, rst_ni)

endmodule
