// =============================================================================
// fv_rxbuf.sv : receive buffer fed by a sender that keeps its credits
// =============================================================================

module fv_rxbuf
  import tsy_pkg::*;
#(
    // Credits the sender starts with, per header queue, per bank and per data queue
    parameter int unsigned HDR_CREDITS  = 2,
    parameter int unsigned BANK_CREDITS = 3,
    parameter int unsigned DATA_CREDITS = 2,
    parameter int unsigned RAM_WORD_W   = 1024
) (
    input logic clk_i,

    // Flit choices of the sender
    input logic                                      flit_valid_i,
    input logic [MAX_PKT_PER_FLIT-1:0]               start_i,
    input logic [MAX_PKT_PER_FLIT-1:0][         1:0] start_ptr_i,
    input logic [MAX_PKT_PER_FLIT-1:0][         2:0] cls_i,
    input logic [MAX_PKT_PER_FLIT-1:0][  LANE_W-1:0] lane_i,
    input logic [MAX_PKT_PER_FLIT-1:0]               bank_i,
    input logic                                      long_i,
    input logic [MAX_PKT_PER_FLIT-1:0]               end_error_i,

    // Router and credit returns
    input logic         [NUM_CQ-1:0] pkt_pop_i,
    input tsy_crd_cnt_t              rtn_taken_i,

    // Word every RAM returns, read by the RAM's proof model
    input logic [RAM_WORD_W-1:0] ram_word_i
);

  localparam int unsigned PAIR = MAX_PKT_PER_FLIT;
  localparam int unsigned CRD_W = 4;

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ===========================================================================
  // Flit from the choices
  // ===========================================================================

  // A start without an end in its flit is the 80-byte packet that straddles
  // into the next flit, and it must be the last start of its flit.
  logic                         open_q;
  logic          [         1:0] open_ptr_q;
  tsy_hdr_t      [    PAIR-1:0] hdr;
  logic          [    PAIR-1:0] stored;
  logic          [    PAIR-1:0] straddles;
  logic          [         1:0] ends;
  tsy_cxs_cntl_t                cntl;
  logic          [  FLIT_W-1:0] data;
  logic                         flit_legal;

  always_comb begin
    straddles = '0;
    if (start_i[1]) begin
      straddles[1] = long_i;
    end else begin
      straddles[0] = long_i && start_i[0];
    end

    for (int unsigned k = 0; k < PAIR; k++) begin
      hdr[k]          = '0;
      hdr[k].cls      = tsy_cls_e'(cls_i[k]);
      hdr[k].lane     = (tsy_cls_e'(cls_i[k]) == CLS_REQ) ? lane_i[k] : '0;
      hdr[k].opcode   = (tsy_cls_e'(cls_i[k]) == CLS_LINK) ? OP_LC_CREDIT : OP_GETS;
      hdr[k].bank     = bank_i[k];
      hdr[k].has_data = straddles[k];
      stored[k]       = start_i[k] && (tsy_cls_e'(cls_i[k]) != CLS_LINK);
    end

    ends = 2'(open_q) + 2'(start_i[0] && !straddles[0]) + 2'(start_i[1] && !straddles[1]);

    cntl            = '0;
    cntl.start      = start_i;
    cntl.start0_ptr = start_ptr_i[0];
    cntl.start1_ptr = start_ptr_i[1];
    cntl.end_       = (ends == 2'd2) ? 2'b11 : ((ends == 2'd1) ? 2'b01 : 2'b00);
    cntl.end_error  = end_error_i & cntl.end_;
    cntl.end0_ptr   = 4'd3;
    cntl.end1_ptr   = 4'd7;

    data = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (start_i[k]) begin
        data[start_ptr_i[k]*HDR_W+:HDR_W] = hdr[k];
      end
    end
  end

  // ===========================================================================
  // Sender credits
  // ===========================================================================

  logic [NUM_CQ-1:0][CRD_W-1:0] hdr_credit_q;
  logic [RXB_HDR_BANKS-1:0][CRD_W-1:0] bank_credit_q;
  logic [NUM_DQ-1:0][CRD_W-1:0] data_credit_q;
  logic [NUM_CQ-1:0][CRD_W-1:0] hdr_use;
  logic [RXB_HDR_BANKS-1:0][CRD_W-1:0] bank_use;
  logic [NUM_DQ-1:0][CRD_W-1:0] data_use;
  logic credits_held;

  always_comb begin
    hdr_use  = '0;
    bank_use = '0;
    data_use = '0;
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (stored[k]) begin
        hdr_use[cq_of(hdr[k].cls, hdr[k].lane)] += CRD_W'(1);
        bank_use[hdr[k].bank] += CRD_W'(1);
        if (straddles[k]) begin
          data_use[(hdr[k].cls == CLS_WB) ? DQ_WB : DQ_RSP] += CRD_W'(1);
        end
      end
    end
    credits_held = 1'b1;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      credits_held &= hdr_use[q] <= hdr_credit_q[q];
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      credits_held &= bank_use[b] <= bank_credit_q[b];
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      credits_held &= data_use[d] <= data_credit_q[d];
    end
  end

  logic send;

  assign send = flit_valid_i && rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      open_ptr_q    <= '0;
      hdr_credit_q  <= {NUM_CQ{CRD_W'(HDR_CREDITS)}};
      bank_credit_q <= {RXB_HDR_BANKS{CRD_W'(BANK_CREDITS)}};
      data_credit_q <= {NUM_DQ{CRD_W'(DATA_CREDITS)}};
    end else begin
      if (send) begin
        open_q     <= straddles != '0;
        open_ptr_q <= start_ptr_i[straddles[1]];
      end
      for (int unsigned q = 0; q < NUM_CQ; q++) begin
        hdr_credit_q[q] <= hdr_credit_q[q] - (send ? hdr_use[q] : '0)
                           + CRD_W'(rtn_taken_i.hdr[q]);
      end
      for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
        bank_credit_q[b] <= bank_credit_q[b] - (send ? bank_use[b] : '0)
                            + CRD_W'(rtn_taken_i.bank[b]);
      end
      for (int unsigned d = 0; d < NUM_DQ; d++) begin
        data_credit_q[d] <= data_credit_q[d] - (send ? data_use[d] : '0)
                            + CRD_W'(rtn_taken_i.data[d]);
      end
    end
  end

  // ===========================================================================
  // Rules of the sender
  // ===========================================================================

  // Starts in ascending chunks after the end of the open packet, a line only
  // on response and writeback, two stored starts of a flit in different banks
  always_comb begin
    flit_legal = credits_held;
    if (start_i[1]) begin
      flit_legal &= start_i[0] && (start_ptr_i[1] > start_ptr_i[0]);
    end
    if (open_q && start_i[0]) begin
      flit_legal &= start_ptr_i[0] > open_ptr_q;
    end
    for (int unsigned k = 0; k < PAIR; k++) begin
      if (start_i[k]) begin
        flit_legal &= (cls_i[k] <= 3'(CLS_LINK));
        flit_legal &= (tsy_cls_e'(cls_i[k]) != CLS_REQ) || (lane_i[k] < LANE_W'(NUM_LANES));
      end
      if (straddles[k]) begin
        flit_legal &= (tsy_cls_e'(cls_i[k]) == CLS_RSP) || (tsy_cls_e'(cls_i[k]) == CLS_WB);
      end
    end
    if (stored == 2'b11) begin
      flit_legal &= bank_i[0] != bank_i[1];
    end
  end

  tsy_crd_cnt_t rtn_owed;
  logic [NUM_CQ-1:0] pkt_valid;
  logic taken_legal;

  always_comb begin
    taken_legal = 1'b1;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      taken_legal &= rtn_taken_i.hdr[q] <= rtn_owed.hdr[q];
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      taken_legal &= rtn_taken_i.bank[b] <= rtn_owed.bank[b];
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      taken_legal &= rtn_taken_i.data[d] <= rtn_owed.data[d];
    end
  end

  m_flit_legal : assume property (@(posedge clk_i) !rst_n || !flit_valid_i || flit_legal);
  m_taken_legal : assume property (@(posedge clk_i) !rst_n || taken_legal);
  m_pop_legal : assume property (@(posedge clk_i) !rst_n || ((pkt_pop_i & ~pkt_valid) == '0));

  // ===========================================================================
  // Buffer under proof
  // ===========================================================================

  tsy_pkt_t      [NUM_CQ-1:0] pkt;
  logic                       slot_free;
  logic                       peer_crd_valid;
  tsy_crd_cnt_t               peer_crd;
  logic                       peer_init_valid;
  tsy_crd_init_t              peer_init;
  logic                       peer_up;
  tsy_link_err_t              err;
  logic                       link_down_req;
  logic                       rx_empty;

  tsy_rx_buffer dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .link_en_i           (1'b1),
      .rx_flit_valid_i     (send),
      .rx_flit_data_i      (data),
      .rx_flit_cntl_i      (cntl),
      .rx_flit_chunk_perr_i('0),
      .rx_flit_cntl_perr_i (1'b0),
      .rx_slot_free_o      (slot_free),
      .pkt_valid_o         (pkt_valid),
      .pkt_o               (pkt),
      .pkt_pop_i           (pkt_pop_i),
      .rtn_owed_o          (rtn_owed),
      .rtn_taken_i         (rtn_taken_i),
      .peer_crd_valid_o    (peer_crd_valid),
      .peer_crd_o          (peer_crd),
      .peer_init_valid_o   (peer_init_valid),
      .peer_init_o         (peer_init),
      .peer_up_o           (peer_up),
      .err_o               (err),
      .link_down_req_o     (link_down_req),
      .rx_empty_o          (rx_empty)
  );

endmodule
