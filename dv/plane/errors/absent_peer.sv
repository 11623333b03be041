// =============================================================================
// absent_peer.sv : CXS port of a socket left out of the plane
// =============================================================================

module absent_peer
  import tsy_pkg::*;
  import link_plane_pkg::cntl_parity;
  import link_plane_pkg::flit_parser;
  import link_plane_pkg::owed_credits;
  import link_plane_pkg::reset_credits;
#(
  parameter int unsigned CREDIT_GAP = 4,
  parameter int unsigned LEAN_GAP   = 64,
  parameter int unsigned REQ_DELAY  = 20
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  int unsigned              socket_i,
  input  int unsigned              neighbor_i,

  // Faults of a misbehaving peer
  input  logic                     drop_ack_i,
  input  logic                     drop_req_i,
  input  logic                     lean_i,
  input  logic                     inject_valid_i,
  input  logic                     inject_pair_i,
  input  tsy_hdr_t                 inject_hdr_i,
  output logic                     inject_done_o,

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

  /*verilator no_inline_module*/

  // ===========================================================================
  // Receiver of the bridge's packets
  // ===========================================================================

  flit_parser  parser;
  int unsigned granted;
  owed_credits owed = new();
  logic        ack_q;
  logic        grant_q;

  initial parser = new();

  // Every stored packet owes its credits at once, as if it left at arrival
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parser.clear();
      granted = 0;
      owed.clear();
      ack_q   <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      if (tx_valid_i === 1'b1) begin
        if (granted > 0) begin
          granted--;
        end
        parser.feed(tx_data_i, tsy_cxs_cntl_t'(tx_cntl_i));
        while (parser.done_q.size() != 0) begin
          owed.owe(parser.done_q.pop_front());
        end
        parser.problems.delete();
      end
      if (tx_crdrtn_i === 1'b1 && granted > 0) begin
        granted--;
      end

      // A bridge that drops its request outside RUN has been forced to STOP
      // and forgets its credits, so the peer forgets them too
      if (tx_activereq_i !== 1'b1 && !ack_q) begin
        granted = 0;
        owed.clear();
      end

      // Acknowledge follows the request, and credits flow while both are up
      ack_q <= tx_activereq_i === 1'b1 && !drop_ack_i;
      if (ack_q && !drop_ack_i && tx_activereq_i === 1'b1 && granted < CXS_MAX_CREDIT) begin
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
  // Transmitter of link-control packets and injected faults
  // ===========================================================================

  int unsigned credits;
  int unsigned wait_count;
  int unsigned gap;
  bit          up_sent;
  bit          lean_up;
  logic        done_q;
  logic        req_q;
  logic        valid_q;
  logic        pair_q;
  tsy_hdr_t    hdr_q;

  // A lean peer offers one slot per queue and nothing shared
  function automatic tsy_crd_init_t initial_credits();
    tsy_crd_init_t init;
    if (lean_i) begin
      init = '0;
      for (int q = 0; q < NUM_CQ; q++) begin
        init.hdr_rsv[q] = 4'd1;
      end
      for (int q = 0; q < NUM_DQ; q++) begin
        init.data_rsv[q] = 4'd1;
      end
      return init;
    end
    return reset_credits();
  endfunction

  function automatic tsy_hdr_t link_header(tsy_op_e opcode);
    tsy_hdr_t hdr;
    hdr        = '0;
    hdr.cls    = CLS_LINK;
    hdr.opcode = opcode;
    hdr.src    = SOCKET_W'(neighbor_i);
    hdr.dst    = SOCKET_W'(socket_i);
    if (opcode == OP_LC_UP) begin
      hdr.addr = LINE_ADDR_W'(initial_credits());
      hdr.tag  = TAG_W'(RXB_HDR_PER_BANK - 1);
    end
    return owed.returned(hdr);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits    = 0;
      wait_count = 0;
      gap        = 0;
      up_sent    = 1'b0;
      lean_up    = 1'b0;
      done_q     <= 1'b0;
      req_q      <= 1'b0;
      valid_q    <= 1'b0;
      pair_q     <= 1'b0;
      hdr_q      <= '0;
    end else begin
      // The request rises a while after reset and stays up, unless the peer
      // is told to deactivate
      if (wait_count < REQ_DELAY) begin
        wait_count++;
      end else begin
        req_q <= !drop_req_i;
      end
      if (!inject_valid_i) begin
        done_q <= 1'b0;
      end

      // A dropped acknowledge means the bridge took its receiver down
      if (rx_activeack_i !== 1'b1) begin
        credits = 0;
        up_sent = 1'b0;
      end else if (rx_crdgnt_i === 1'b1 && credits < CXS_MAX_CREDIT) begin
        credits++;
      end

      valid_q <= 1'b0;
      pair_q  <= 1'b0;
      if (gap > 0) begin
        gap--;
      end
      if (req_q && !drop_req_i && rx_activeack_i === 1'b1 && credits > 0) begin
        if (!up_sent) begin
          lean_up = lean_i;
          hdr_q   <= link_header(OP_LC_UP);
          valid_q <= 1'b1;
          credits--;
          up_sent = 1'b1;
          gap     = CREDIT_GAP;
        end else if (gap == 0 && inject_valid_i && !done_q && inject_pair_i) begin
          hdr_q   <= inject_hdr_i;
          pair_q  <= 1'b1;
          valid_q <= 1'b1;
          done_q  <= 1'b1;
          credits--;
          gap     = lean_up ? LEAN_GAP : CREDIT_GAP;
        end else if (gap == 0 && inject_valid_i && !done_q) begin
          hdr_q   <= owed.returned(inject_hdr_i);
          valid_q <= 1'b1;
          done_q  <= 1'b1;
          credits--;
          gap     = lean_up ? LEAN_GAP : CREDIT_GAP;
        end else if (gap == 0 && owed.any()) begin
          hdr_q   <= link_header(OP_LC_CREDIT);
          valid_q <= 1'b1;
          credits--;
          gap     = lean_up ? LEAN_GAP : CREDIT_GAP;
        end
      end
    end
  end

  // One packet a flit, in chunk 0
  localparam tsy_cxs_cntl_t SINGLE_PACKET = '{
    start: 2'b01, start0_ptr: 2'd0, start1_ptr: 2'd0, end_: 2'b01, end_error: 2'b00,
    end0_ptr: 4'd3, end1_ptr: 4'd0
  };

  // A faulty pair: the header twice, in chunks 0 and 1, each with a wrong
  // parity bit on its first byte
  localparam tsy_cxs_cntl_t TWO_PACKETS = '{
    start: 2'b11, start0_ptr: 2'd0, start1_ptr: 2'd1, end_: 2'b11, end_error: 2'b00,
    end0_ptr: 4'd3, end1_ptr: 4'd7
  };
  localparam logic [CXS_DATACHK_W-1:0] PAIR_FLIP = CXS_DATACHK_W'(1) | (CXS_DATACHK_W'(1) << (HDR_W / 8));

  logic [FLIT_W-1:0]        flit_data;
  logic [CXS_CNTL_W-1:0]    flit_cntl;
  logic [CXS_DATACHK_W-1:0] flit_flip;

  assign flit_data         = !valid_q ? '0 : pair_q ? FLIT_W'({hdr_q, hdr_q}) : FLIT_W'(hdr_q);
  assign flit_cntl         = !valid_q ? '0 : pair_q ? CXS_CNTL_W'(TWO_PACKETS) : CXS_CNTL_W'(SINGLE_PACKET);
  assign flit_flip         = pair_q ? PAIR_FLIP : '0;
  assign rx_valid_o        = valid_q;
  assign rx_validchk_o     = ~valid_q;
  assign rx_data_o         = flit_data;
  assign rx_datachk_o      = odd_byte_parity(flit_data) ^ flit_flip;
  assign rx_cntl_o         = flit_cntl;
  assign rx_cntlchk_o      = cntl_parity(flit_cntl);
  assign rx_crdrtn_o       = 1'b0;
  assign rx_crdrtnchk_o    = 1'b1;
  assign rx_activereq_o    = req_q;
  assign rx_activereqchk_o = ~req_q;
  assign inject_done_o     = done_q;

endmodule
