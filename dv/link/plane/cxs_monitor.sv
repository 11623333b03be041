// =============================================================================
// cxs_monitor.sv : CXS rules and packet extraction on one link
// =============================================================================

module cxs_monitor
  import tsy_pkg::*;
  import link_plane_pkg::*;
(
  input  logic                     clk_i,
  input  int unsigned              link_i,
  input  logic                     tx_rst_ni,
  input  logic                     rx_rst_ni,
  input  logic                     enable_i,

  // Sender TX pins
  input  logic                     tx_valid_i,
  input  logic                     tx_validchk_i,
  input  logic [FLIT_W-1:0]        tx_data_i,
  input  logic [CXS_DATACHK_W-1:0] tx_datachk_i,
  input  logic [CXS_CNTL_W-1:0]    tx_cntl_i,
  input  logic [CXS_CNTLCHK_W-1:0] tx_cntlchk_i,
  input  logic                     tx_crdrtn_i,
  input  logic                     tx_crdrtnchk_i,
  input  logic                     tx_activereq_i,
  input  logic                     tx_activereqchk_i,
  input  logic                     tx_crdgnt_i,
  input  logic                     tx_activeack_i,

  // Receiver RX pins
  input  logic                     rx_valid_i,
  input  logic                     rx_crdrtn_i,
  input  logic                     rx_activereq_i,
  input  logic                     rx_crdgnt_i,
  input  logic                     rx_crdgntchk_i,
  input  logic                     rx_activeack_i,
  input  logic                     rx_activeackchk_i,
  input  logic                     rx_deacthint_i
);

  /*verilator no_inline_module*/

  tsy_cxs_cntl_t cntl;
  int            tx_credits;
  int            rx_outstanding;
  logic          checking;
  flit_parser    parser;

  assign cntl     = tsy_cxs_cntl_t'(tx_cntl_i);
  assign checking = enable_i && tx_rst_ni && rx_rst_ni;

  initial parser = new();

  // ---------------------------------------------------------------------------
  // Credit accounting at both ends
  // ---------------------------------------------------------------------------

  // The sender may not use a credit in the cycle it arrives, so the count
  // seen by the assertions excludes this cycle's grant.
  always @(posedge clk_i) begin
    if (!checking) begin
      tx_credits     <= 0;
      rx_outstanding <= 0;
    end else begin
      tx_credits     <= tx_credits + int'(tx_crdgnt_i) - int'(tx_valid_i) - int'(tx_crdrtn_i);
      rx_outstanding <= rx_outstanding + int'(rx_crdgnt_i) - int'(rx_valid_i) - int'(rx_crdrtn_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Link state and credits
  // ---------------------------------------------------------------------------

  a_valid_in_run: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i |-> tx_activereq_i && tx_activeack_i)
    else fail($sformatf("link %0d: CXSVALID outside RUN", link_i));

  a_crdrtn_not_valid: assert property (@(posedge clk_i) disable iff (!checking)
    !(tx_valid_i && tx_crdrtn_i))
    else fail($sformatf("link %0d: CXSCRDRTN with CXSVALID", link_i));

  a_valid_has_credit: assert property (@(posedge clk_i) disable iff (!checking)
    (tx_valid_i || tx_crdrtn_i) |-> tx_credits > 0)
    else fail($sformatf("link %0d: flit or credit return with no credit held", link_i));

  a_tx_credit_limit: assert property (@(posedge clk_i) disable iff (!checking)
    tx_credits <= int'(CXS_MAX_CREDIT))
    else fail($sformatf("link %0d: sender holds %0d credits", link_i, tx_credits));

  a_rx_credit_limit: assert property (@(posedge clk_i) disable iff (!checking)
    rx_outstanding <= int'(CXS_MAX_CREDIT))
    else fail($sformatf("link %0d: %0d credits in flight", link_i, rx_outstanding));

  a_rx_flit_has_credit: assert property (@(posedge clk_i) disable iff (!checking)
    (rx_valid_i || rx_crdrtn_i) |-> rx_outstanding > 0)
    else fail($sformatf("link %0d: flit arrived with no credit out", link_i));

  a_ack_low_when_empty: assert property (@(posedge clk_i) disable iff (!checking)
    $fell(rx_activeack_i) |-> rx_outstanding == 0)
    else fail($sformatf("link %0d: CXSACTIVEACK fell with %0d credits out", link_i, rx_outstanding));

  // Eight cycles cover the synchronizer and the receiver's own register
  a_no_grant_req_low: assert property (@(posedge clk_i) disable iff (!checking)
    (!rx_activereq_i) [*8] |-> !rx_crdgnt_i)
    else fail($sformatf("link %0d: credit granted while CXSACTIVEREQ is low", link_i));

  // ---------------------------------------------------------------------------
  // CXSCNTL layout
  // ---------------------------------------------------------------------------

  a_start_fill: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i |-> cntl.start != 2'b10)
    else fail($sformatf("link %0d: START %b", link_i, cntl.start));

  a_end_fill: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i |-> cntl.end_ != 2'b10)
    else fail($sformatf("link %0d: END %b", link_i, cntl.end_));

  a_enderror_with_end: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i |-> (cntl.end_error & ~cntl.end_) == 2'b00)
    else fail($sformatf("link %0d: ENDERROR %b with END %b", link_i, cntl.end_error, cntl.end_));

  a_start_ascending: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i && cntl.start == 2'b11 |-> cntl.start1_ptr > cntl.start0_ptr)
    else fail($sformatf("link %0d: start pointers %0d, %0d", link_i, cntl.start0_ptr, cntl.start1_ptr));

  a_end_ascending: assert property (@(posedge clk_i) disable iff (!checking)
    tx_valid_i && cntl.end_ == 2'b11 |-> cntl.end1_ptr > cntl.end0_ptr)
    else fail($sformatf("link %0d: end pointers %0d, %0d", link_i, cntl.end0_ptr, cntl.end1_ptr));

  // ---------------------------------------------------------------------------
  // Parity at the pins that drive it, reset included
  // ---------------------------------------------------------------------------

  a_validchk: assert property (@(posedge clk_i)
    tx_validchk_i == !tx_valid_i)
    else fail($sformatf("link %0d: CXSVALIDCHK", link_i));

  a_datachk: assert property (@(posedge clk_i)
    tx_valid_i |-> tx_datachk_i == odd_byte_parity(tx_data_i))
    else fail($sformatf("link %0d: CXSDATACHK", link_i));

  a_cntlchk: assert property (@(posedge clk_i)
    tx_valid_i |-> tx_cntlchk_i == cntl_parity(tx_cntl_i))
    else fail($sformatf("link %0d: CXSCNTLCHK", link_i));

  a_crdrtnchk: assert property (@(posedge clk_i)
    tx_crdrtnchk_i == !tx_crdrtn_i)
    else fail($sformatf("link %0d: CXSCRDRTNCHK", link_i));

  a_activereqchk: assert property (@(posedge clk_i)
    tx_activereqchk_i == !tx_activereq_i)
    else fail($sformatf("link %0d: CXSACTIVEREQCHK", link_i));

  a_crdgntchk: assert property (@(posedge clk_i)
    rx_crdgntchk_i == !rx_crdgnt_i)
    else fail($sformatf("link %0d: CXSCRDGNTCHK", link_i));

  a_activeackchk: assert property (@(posedge clk_i)
    rx_activeackchk_i == !rx_activeack_i)
    else fail($sformatf("link %0d: CXSACTIVEACKCHK", link_i));

  // ---------------------------------------------------------------------------
  // Quiet in reset
  // ---------------------------------------------------------------------------

  a_tx_quiet_in_reset: assert property (@(posedge clk_i)
    !tx_rst_ni |-> !tx_valid_i && !tx_crdrtn_i && !tx_activereq_i)
    else fail($sformatf("link %0d: sender drives the link in reset", link_i));

  a_rx_quiet_in_reset: assert property (@(posedge clk_i)
    !rx_rst_ni |-> !rx_crdgnt_i && !rx_activeack_i && !rx_deacthint_i)
    else fail($sformatf("link %0d: receiver drives the link in reset", link_i));

  // ---------------------------------------------------------------------------
  // Packet extraction
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (!checking) begin
      parser.clear();
    end else if (tx_valid_i === 1'b1) begin
      parser.feed(tx_data_i, cntl);
      while (parser.problems.size() != 0) begin
        fail($sformatf("link %0d->%0d: %s", link_source(link_i), link_sink(link_i),
                       parser.problems.pop_front()));
      end
      for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
        if (parser.role_hdr[i] && sb != null) begin
          sb.saw_on_link(link_i, parser.owner[i]);
        end
        if (parser.role_hdr[i]) begin
          if (parser.owner[i].cls == CLS_LINK) begin
            link_control[link_i]++;
            if (parser.owner[i].src != SOCKET_W'(link_source(link_i))
                || parser.owner[i].dst != SOCKET_W'(link_sink(link_i))) begin
              fail($sformatf("link %0d->%0d: link-control packet with src %0d dst %0d",
                             link_source(link_i), link_sink(link_i), parser.owner[i].src,
                             parser.owner[i].dst));
            end
          end else if (parser.owner[i].cls < NUM_CLS) begin
            link_class[link_i][parser.owner[i].cls]++;
          end
        end
      end
      parser.done_q.delete();
      link_flits[link_i]++;
      link_bytes[link_i] += longint'(parser.packet_chunks) * CHUNK_BYTES;
    end
  end

endmodule
