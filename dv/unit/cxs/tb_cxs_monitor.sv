// =============================================================================
// tb_cxs_monitor.sv : credit and activation model of one CXS direction
// =============================================================================

module tb_cxs_monitor
  import tsy_pkg::*;
#(
    parameter string NAME = "link"
) (
    input logic clk_i,
    input logic enable_i,

    // Transmitter end
    input tsy_cxs_state_e tx_state_i,
    input logic           tx_valid_i,
    input logic           tx_crdrtn_i,
    input logic           tx_req_i,
    input logic           tx_ack_i,
    input logic           tx_grant_i,

    // Receiver end
    input tsy_cxs_state_e rx_state_i,
    input logic           rx_valid_i,
    input logic           rx_crdrtn_i,
    input logic           rx_ack_i,
    input logic           rx_grant_i,

    output int          tx_credits_o,
    output int          rx_outstanding_o,
    output int unsigned race_grants_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  int          tx_credits;
  int          rx_outstanding;
  logic        ack_seen;
  logic        rx_ack_last;
  int unsigned race_grants;
  int unsigned checks;
  int unsigned errors;

  initial begin
    tx_credits     = 0;
    rx_outstanding = 0;
    ack_seen       = 1'b0;
    rx_ack_last    = 1'b0;
    race_grants    = 0;
    checks         = 0;
    errors         = 0;
  end

  task automatic fail(string what);
    $error("%s monitor at %0t: %s (tx credits %0d, rx outstanding %0d)", NAME, $time, what,
           tx_credits, rx_outstanding);
    errors++;
  endtask

  always @(posedge clk_i) begin
    if (!enable_i) begin
      tx_credits     <= 0;
      rx_outstanding <= 0;
      ack_seen       <= 1'b0;
      rx_ack_last    <= rx_ack_i;
    end else begin
      // Transmitter: a flit or a return spends a credit granted in an earlier cycle
      if (tx_valid_i && tx_crdrtn_i) fail("CRDRTN with VALID");
      if ((tx_valid_i || tx_crdrtn_i) && tx_credits <= 0) fail("flit or return without a credit");
      if (tx_valid_i && !(tx_req_i && ack_seen)) fail("VALID outside RUN");
      if (tx_crdrtn_i && tx_req_i) fail("CRDRTN while REQ is high");
      if ((tx_state_i == CXS_ACTIVATE || tx_state_i == CXS_RUN) != tx_req_i)
        fail("TX state and REQ disagree");
      if (tx_grant_i && tx_state_i == CXS_ACTIVATE) race_grants <= race_grants + 1;
      tx_credits <= tx_credits + int'(tx_grant_i) - int'(tx_valid_i) - int'(tx_crdrtn_i);
      if (tx_credits > int'(CXS_MAX_CREDIT)) fail("more than the maximum credits");
      if (tx_state_i == CXS_STOP && !tx_req_i && !tx_ack_i && tx_credits != 0 && !tx_grant_i)
        fail("TX in STOP still holds credits");
      ack_seen <= tx_req_i && (ack_seen || tx_ack_i);

      // Receiver: grants only under ACK, ACK falls only with every credit back
      if (rx_grant_i && !rx_ack_i) fail("grant without ACK");
      if ((rx_state_i == CXS_RUN || rx_state_i == CXS_DEACTIVATE) != rx_ack_i)
        fail("RX state and ACK disagree");
      if (rx_ack_last && !rx_ack_i && rx_outstanding != 0)
        fail("ACK fell with credits outstanding");
      if ((rx_valid_i || rx_crdrtn_i) && rx_outstanding <= 0)
        fail("flit or return arrived without a grant");
      rx_outstanding <= rx_outstanding + int'(rx_grant_i) - int'(rx_valid_i) - int'(rx_crdrtn_i);
      if (rx_outstanding > int'(CXS_MAX_CREDIT)) fail("more than the maximum outstanding");
      rx_ack_last <= rx_ack_i;
      checks <= checks + 1;
    end
  end

  assign tx_credits_o     = tx_credits;
  assign rx_outstanding_o = rx_outstanding;
  assign race_grants_o    = race_grants;
  assign checks_o         = checks;
  assign errors_o         = errors;

endmodule
