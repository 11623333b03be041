// =============================================================================
// scb_link_peer.sv : CXS peer standing in for the rest of the plane
// =============================================================================

module scb_link_peer
  import tsy_pkg::*;
  import link_plane_pkg::cntl_parity;
  import link_plane_pkg::flit_parser;
  import link_plane_pkg::owed_credits;
  import link_plane_pkg::reset_credits;
#(
  parameter int unsigned PORT       = 0,
  parameter int unsigned CREDIT_GAP = 4,
  parameter int unsigned REQ_DELAY  = 20
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     enable_i,
  input  logic [SOCKET_W-1:0]      socket_i,

  // Transmit pins of the bridge
  input  logic                     tx_valid_i,
  input  logic [FLIT_W-1:0]        tx_data_i,
  input  logic [CXS_CNTL_W-1:0]    tx_cntl_i,
  input  logic                     tx_crdrtn_i,
  input  logic                     tx_activereq_i,
  output logic                     tx_crdgnt_o,
  output logic                     tx_crdgntchk_o,
  output logic                     tx_activeack_o,
  output logic                     tx_activeackchk_o,
  output logic                     tx_deacthint_o,

  // Receive pins of the bridge
  output logic                     rx_valid_o,
  output logic                     rx_validchk_o,
  output logic [FLIT_W-1:0]        rx_data_o,
  output logic [CXS_DATACHK_W-1:0] rx_datachk_o,
  output logic [CXS_CNTL_W-1:0]    rx_cntl_o,
  output logic [CXS_CNTLCHK_W-1:0] rx_cntlchk_o,
  output logic                     rx_crdrtn_o,
  output logic                     rx_crdrtnchk_o,
  output logic                     rx_activereq_o,
  output logic                     rx_activereqchk_o,
  input  logic                     rx_crdgnt_i,
  input  logic                     rx_activeack_i
);

  // ===========================================================================
  // Class credits held towards the bridge
  // ===========================================================================

  int unsigned hdr_init    [NUM_CQ];
  int unsigned hdr_rsv     [NUM_CQ];
  int unsigned hdr_shared;
  int unsigned data_init   [NUM_DQ];
  int unsigned data_rsv    [NUM_DQ];
  int unsigned data_shared;
  int unsigned bank_credit [RXB_HDR_BANKS];

  function automatic void load_credits(tsy_crd_init_t init);
    for (int q = 0; q < NUM_CQ; q++) begin
      hdr_init[q] = init.hdr_rsv[q];
      hdr_rsv[q]  = init.hdr_rsv[q];
    end
    for (int q = 0; q < NUM_DQ; q++) begin
      data_init[q] = init.data_rsv[q];
      data_rsv[q]  = init.data_rsv[q];
    end
    hdr_shared  = init.hdr_shared;
    data_shared = init.data_shared;
    foreach (bank_credit[b]) begin
      bank_credit[b] = RXB_HDR_PER_BANK;
    end
  endfunction

  // A returned credit refills the reserve first and the pool with the rest
  function automatic void take_returns(tsy_crd_rtn_t crd);
    for (int q = 0; q < NUM_CQ; q++) begin
      for (int n = 0; n < int'(crd.hdr[q]); n++) begin
        if (hdr_rsv[q] < hdr_init[q]) begin
          hdr_rsv[q]++;
        end else begin
          hdr_shared++;
        end
      end
    end
    for (int q = 0; q < NUM_DQ; q++) begin
      for (int n = 0; n < int'(crd.data[q]); n++) begin
        if (data_rsv[q] < data_init[q]) begin
          data_rsv[q]++;
        end else begin
          data_shared++;
        end
      end
    end
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_credit[b] += crd.bank[b];
    end
  endfunction

  function automatic bit credits_held(tsy_hdr_t hdr);
    tsy_cq_e q;
    tsy_dq_e d;
    q = cq_of(hdr.cls, hdr.lane);
    d = hdr.cls == CLS_RSP ? DQ_RSP : DQ_WB;
    if (hdr_rsv[q] == 0 && hdr_shared == 0) begin
      return 1'b0;
    end
    if (hdr.has_data && data_rsv[d] == 0 && data_shared == 0) begin
      return 1'b0;
    end
    return bank_credit[0] != 0 || bank_credit[1] != 0;
  endfunction

  // Uses the credits of one stored packet and names the bank with more
  function automatic tsy_hdr_t use_credits(tsy_hdr_t packet_hdr);
    tsy_hdr_t hdr;
    tsy_cq_e  q;
    tsy_dq_e  d;
    hdr = packet_hdr;
    q   = cq_of(hdr.cls, hdr.lane);
    d   = hdr.cls == CLS_RSP ? DQ_RSP : DQ_WB;
    if (hdr_rsv[q] != 0) begin
      hdr_rsv[q]--;
    end else begin
      hdr_shared--;
    end
    if (hdr.has_data) begin
      if (data_rsv[d] != 0) begin
        data_rsv[d]--;
      end else begin
        data_shared--;
      end
    end
    hdr.bank = bank_credit[1] > bank_credit[0];
    bank_credit[hdr.bank]--;
    return hdr;
  endfunction

  // ===========================================================================
  // Receiver of the bridge's packets
  // ===========================================================================

  flit_parser  parser;
  owed_credits owed = new();
  int unsigned granted;
  logic        ack_q;
  logic        grant_q;

  initial parser = new();

  // Every stored packet is sunk at arrival and owes its credits at once
  function automatic void arrived(tsy_pkt_t pkt);
    take_returns(pkt.hdr.crd);
    if (pkt.hdr.cls == CLS_LINK) begin
      scb_peer_pkg::link_from_bridge[PORT].push_back(pkt.hdr);
      if (pkt.hdr.opcode == OP_LC_UP) begin
        load_credits(tsy_crd_init_t'(pkt.hdr.addr));
        scb_peer_pkg::classes_up[PORT] = 1'b1;
      end
      return;
    end
    owed.owe(pkt);
    scb_peer_pkg::from_bridge[PORT].push_back(pkt);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parser.clear();
      owed.clear();
      scb_peer_pkg::link_from_bridge[PORT].delete();
      granted = 0;
      scb_peer_pkg::classes_up[PORT] = 1'b0;
      ack_q   <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      if (tx_valid_i === 1'b1) begin
        if (granted > 0) begin
          granted--;
        end
        parser.feed(tx_data_i, tsy_cxs_cntl_t'(tx_cntl_i));
        while (parser.done_q.size() != 0) begin
          arrived(parser.done_q.pop_front());
        end
        while (parser.problems.size() != 0) begin
          scb_peer_pkg::problems.push_back($sformatf("port %0d: %s", PORT, parser.problems.pop_front()));
        end
      end
      if (tx_crdrtn_i === 1'b1 && granted > 0) begin
        granted--;
      end

      // Acknowledge follows the request, and CXS credits flow while both are up
      ack_q <= enable_i && tx_activereq_i === 1'b1;
      if (ack_q && tx_activereq_i === 1'b1 && granted < CXS_MAX_CREDIT) begin
        grant_q <= 1'b1;
        granted++;
      end else begin
        grant_q <= 1'b0;
      end
    end
  end

  assign tx_crdgnt_o       = grant_q;
  assign tx_crdgntchk_o    = ~grant_q;
  assign tx_activeack_o    = ack_q;
  assign tx_activeackchk_o = ~ack_q;
  assign tx_deacthint_o    = 1'b0;

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  // One packet a flit from chunk 0. A packet with a line ends in chunk 0 of
  // the next flit.
  localparam tsy_cxs_cntl_t HEADER_ONLY = '{
    start: 2'b01, start0_ptr: 2'd0, start1_ptr: 2'd0, end_: 2'b01, end_error: 2'b00,
    end0_ptr: 4'd3, end1_ptr: 4'd0
  };
  localparam tsy_cxs_cntl_t LINE_START = '{
    start: 2'b01, start0_ptr: 2'd0, start1_ptr: 2'd0, end_: 2'b00, end_error: 2'b00,
    end0_ptr: 4'd0, end1_ptr: 4'd0
  };
  localparam tsy_cxs_cntl_t LINE_END = '{
    start: 2'b00, start0_ptr: 2'd0, start1_ptr: 2'd0, end_: 2'b01, end_error: 2'b00,
    end0_ptr: 4'd3, end1_ptr: 4'd0
  };

  int unsigned           credits;
  int unsigned           wait_count;
  int unsigned           gap;
  bit                    up_sent;
  bit                    tail_open;
  logic [HDR_W-1:0]      tail;
  logic                  req_q;
  logic                  valid_q;
  logic [FLIT_W-1:0]     data_q;
  logic [CXS_CNTL_W-1:0] cntl_q;

  function automatic tsy_hdr_t link_header(tsy_op_e opcode);
    tsy_hdr_t hdr;
    hdr        = '0;
    hdr.cls    = CLS_LINK;
    hdr.opcode = opcode;
    hdr.src    = socket_i ^ SOCKET_W'(1 << PORT);
    hdr.dst    = socket_i;
    if (opcode == OP_LC_UP) begin
      hdr.addr = LINE_ADDR_W'(reset_credits());
      hdr.tag  = TAG_W'(RXB_HDR_PER_BANK - 1);
    end
    return owed.returned(hdr);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    tsy_pkt_t pkt;
    tsy_hdr_t hdr;
    if (!rst_ni) begin
      credits    = 0;
      wait_count = 0;
      gap        = 0;
      up_sent    = 1'b0;
      tail_open  = 1'b0;
      tail       = '0;
      req_q      <= 1'b0;
      valid_q    <= 1'b0;
      data_q     <= '0;
      cntl_q     <= '0;
    end else begin
      if (!enable_i) begin
        wait_count = 0;
      end else if (wait_count < REQ_DELAY) begin
        wait_count++;
      end else begin
        req_q <= 1'b1;
      end

      if (rx_activeack_i !== 1'b1) begin
        credits = 0;
        up_sent = 1'b0;
      end else if (rx_crdgnt_i === 1'b1 && credits < CXS_MAX_CREDIT) begin
        credits++;
      end

      valid_q <= 1'b0;
      data_q  <= '0;
      cntl_q  <= '0;
      if (gap > 0) begin
        gap--;
      end
      if (req_q && rx_activeack_i === 1'b1 && credits > 0) begin
        if (tail_open) begin
          data_q    <= FLIT_W'(tail);
          cntl_q    <= CXS_CNTL_W'(LINE_END);
          valid_q   <= 1'b1;
          tail_open = 1'b0;
          credits--;
        end else if (!up_sent) begin
          data_q  <= FLIT_W'(link_header(OP_LC_UP));
          cntl_q  <= CXS_CNTL_W'(HEADER_ONLY);
          valid_q <= 1'b1;
          up_sent = 1'b1;
          gap     = CREDIT_GAP;
          credits--;
        end else if (scb_peer_pkg::classes_up[PORT] && scb_peer_pkg::to_bridge[PORT].size() != 0 &&
                     credits_held(scb_peer_pkg::to_bridge[PORT][0].hdr)) begin
          pkt = scb_peer_pkg::to_bridge[PORT].pop_front();
          hdr = owed.returned(use_credits(pkt.hdr));
          if (hdr.has_data) begin
            data_q    <= {pkt.data[3*HDR_W-1:0], HDR_W'(hdr)};
            cntl_q    <= CXS_CNTL_W'(LINE_START);
            tail      = pkt.data[LINE_W-1 -: HDR_W];
            tail_open = 1'b1;
          end else begin
            data_q <= FLIT_W'(hdr);
            cntl_q <= CXS_CNTL_W'(HEADER_ONLY);
          end
          valid_q <= 1'b1;
          credits--;
        end else if (gap == 0 && owed.any()) begin
          data_q  <= FLIT_W'(link_header(OP_LC_CREDIT));
          cntl_q  <= CXS_CNTL_W'(HEADER_ONLY);
          valid_q <= 1'b1;
          gap     = CREDIT_GAP;
          credits--;
        end
      end
    end
  end

  assign rx_valid_o        = valid_q;
  assign rx_validchk_o     = ~valid_q;
  assign rx_data_o         = data_q;
  assign rx_datachk_o      = odd_byte_parity(data_q);
  assign rx_cntl_o         = cntl_q;
  assign rx_cntlchk_o      = cntl_parity(cntl_q);
  assign rx_crdrtn_o       = 1'b0;
  assign rx_crdrtnchk_o    = 1'b1;
  assign rx_activereq_o    = req_q;
  assign rx_activereqchk_o = ~req_q;

endmodule
