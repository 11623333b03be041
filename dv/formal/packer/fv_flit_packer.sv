// =============================================================================
// fv_flit_packer.sv : flit packer against a free router and peer
// =============================================================================

module fv_flit_packer
  import tsy_pkg::*;
(
    input logic clk_i,

    // Control, free
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [SOCKET_W-1:0] peer_id_i,
    input logic                link_en_next_i,
    input logic                lc_up_req_i,
    input logic                link_up_next_i,
    input logic [         7:0] crd_idle_i,
    input logic [         7:0] req_starve_i,

    // Router offers, free
    input logic     [NUM_CQ-1:0] offer_valid_i,
    input tsy_pkt_t [NUM_CQ-1:0] offer_i,

    // Receive side and peer, free
    input tsy_crd_cnt_t  rtn_owed_i,
    input logic          peer_crd_valid_i,
    input tsy_crd_cnt_t  peer_crd_i,
    input logic          peer_init_valid_i,
    input tsy_crd_init_t peer_init_i,
    input logic          tx_flit_ready_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // The packer registers its link enable, and the router and checks follow that copy
  logic link_en_q = 1'b0;

  always_ff @(posedge clk_i) begin
    link_en_q <= rst_n && link_en_next_i;
  end

  // ===========================================================================
  // Router
  // ===========================================================================

  // An offer is held with its packet until taken, unless the link enable drops.
  // Each queue carries its own class, and only responses and write-backs carry lines.
  logic     [NUM_CQ-1:0] pkt_valid;
  logic     [NUM_CQ-1:0] pkt_ready;
  tsy_pkt_t [NUM_CQ-1:0] pkt;
  logic     [NUM_CQ-1:0] hold_q;
  tsy_pkt_t [NUM_CQ-1:0] held_q;

  function automatic tsy_pkt_t legal_pkt(tsy_pkt_t raw, int unsigned q);
    tsy_pkt_t value;
    value = raw;
    unique case (q)
      CQ_REQ0, CQ_REQ1, CQ_REQ2: begin
        value.hdr.cls  = CLS_REQ;
        value.hdr.lane = LANE_W'(q);
      end
      CQ_PER: value.hdr.cls = CLS_PER;
      CQ_RSP: value.hdr.cls = CLS_RSP;
      default: value.hdr.cls = CLS_WB;
    endcase
    if (q < CQ_RSP) value.hdr.has_data = 1'b0;

    // Line contents are cut at the builder, so none are driven
    value.data = '0;
    return value;
  endfunction

  for (genvar q = 0; q < NUM_CQ; q++) begin : gen_router
    assign pkt_valid[q] = hold_q[q] || offer_valid_i[q];
    assign pkt[q]       = hold_q[q] ? held_q[q] : legal_pkt(offer_i[q], q);

    always_ff @(posedge clk_i) begin
      if (!rst_n) begin
        hold_q[q] <= 1'b0;
      end else begin
        hold_q[q] <= link_en_q && pkt_valid[q] && !pkt_ready[q];
      end
      held_q[q] <= pkt[q];
    end
  end

  // ===========================================================================
  // Packer under proof
  // ===========================================================================

  tsy_crd_cnt_t                rtn_taken;
  logic                        tx_flit_valid;
  logic          [FLIT_W-1:0]  tx_flit_data;
  tsy_cxs_cntl_t               tx_flit_cntl;
  logic                        tx_packet_open;
  logic                        idle;
  logic                        stat_flit;
  logic          [       6:0]  stat_bytes;
  logic                        stat_crd_stall;

  tsy_flit_packer dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .socket_id_i      (socket_id_i),
      .peer_id_i        (peer_id_i),
      .link_en_next_i   (link_en_next_i),
      .lc_up_req_i      (lc_up_req_i),
      .link_up_next_i   (link_up_next_i),
      .crd_idle_i       (crd_idle_i),
      .req_starve_i     (req_starve_i),
      .pkt_valid_i      (pkt_valid),
      .pkt_ready_o      (pkt_ready),
      .pkt_i            (pkt),
      .rtn_owed_i       (rtn_owed_i),
      .rtn_taken_o      (rtn_taken),
      .peer_crd_valid_i (peer_crd_valid_i),
      .peer_crd_i       (peer_crd_i),
      .peer_init_valid_i(peer_init_valid_i),
      .peer_init_i      (peer_init_i),
      .tx_flit_valid_o  (tx_flit_valid),
      .tx_flit_ready_i  (tx_flit_ready_i),
      .tx_flit_data_o   (tx_flit_data),
      .tx_flit_cntl_o   (tx_flit_cntl),
      .tx_packet_open_o (tx_packet_open),
      .idle_o           (idle),
      .stat_flit_o      (stat_flit),
      .stat_bytes_o     (stat_bytes),
      .stat_crd_stall_o (stat_crd_stall)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  tb_flit_packer_check u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_en_i        (link_en_q),
      .peer_crd_valid_i (peer_crd_valid_i),
      .peer_crd_i       (peer_crd_i),
      .peer_init_valid_i(peer_init_valid_i),
      .peer_init_i      (peer_init_i),
      .tx_flit_valid_o  (tx_flit_valid),
      .tx_flit_ready_i  (tx_flit_ready_i),
      .tx_flit_data_o   (tx_flit_data),
      .tx_flit_cntl_o   (tx_flit_cntl)
  );

endmodule
