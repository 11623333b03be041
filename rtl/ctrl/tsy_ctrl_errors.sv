// =============================================================================
// tsy_ctrl_errors.sv : error event sorting and the two records
// =============================================================================

`include "tsy_assert.svh"

module tsy_ctrl_errors
  import tsy_pkg::*;
  import tsy_ctrl_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable clause
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Error events
    input tsy_link_err_t [      NUM_PORTS-1:0] link_err_i,
    input tsy_coh_err_t  [COH_ERR_SOURCES-1:0] coh_err_i,

    // Software writes, one element per record
    input logic [NUM_RECORDS-1:0] clear_valid_i,
    input logic [NUM_RECORDS-1:0] clear_overflow_i,
    input logic [NUM_RECORDS-1:0] count_write_i,
    input logic [ERR_COUNT_W-1:0] count_wdata_i,

    // Records
    output tsy_ctrl_err_status_t [NUM_RECORDS-1:0]                  status_o,
    output tsy_ctrl_err_info_t   [NUM_RECORDS-1:0]                  info_o,
    output logic                 [NUM_RECORDS-1:0][LINE_ADDR_W-1:0] addr_o,
    output logic                 [NUM_RECORDS-1:0][ERR_COUNT_W-1:0] count_o
);

  // Every candidate in capture order: link errors by port, then the other sources
  localparam int unsigned LINK_CANDIDATES = NUM_PORTS * LINK_ERR_KINDS;
  localparam int unsigned CANDIDATES = LINK_CANDIDATES + COH_ERR_SOURCES;
  localparam int unsigned EVENTS_MAX = NUM_PORTS * LINK_ERR_EVENTS_MAX + COH_ERR_SOURCES * (2 ** BANK_W);
  localparam int unsigned EVENT_CNT_W = $clog2(EVENTS_MAX + 1);
  localparam logic [LINK_ERR_KINDS-1:0][ERR_CODE_W-1:0] LinkCodes = link_err_codes();

  // ===========================================================================
  // Input stage
  // ===========================================================================

  tsy_link_err_t [      NUM_PORTS-1:0] link_err_q;
  tsy_coh_err_t  [COH_ERR_SOURCES-1:0] coh_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_err_q <= '0;
      coh_err_q  <= '0;
    end else begin
      link_err_q <= link_err_i;
      coh_err_q  <= coh_err_i;
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic                 [CANDIDATES-1:0]                                         cand_valid;
  tsy_ctrl_err_detail_t [CANDIDATES-1:0]                                         cand_detail;
  logic                 [CANDIDATES-1:0]                                         cand_corrected;
  logic                 [CANDIDATES-1:0][   EVENT_CNT_W-1:0]                     cand_events;
  logic                 [ NUM_PORTS-1:0][LINK_ERR_KINDS-1:0][LINK_ERR_CNT_W-1:0] link_counts;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      link_counts[p] = link_err_counts(link_err_q[p]);
      for (int unsigned k = 0; k < LINK_ERR_KINDS; k++) begin
        cand_valid[p*LINK_ERR_KINDS+k]       = (link_counts[p][k] != '0);
        cand_detail[p*LINK_ERR_KINDS+k]      = '0;
        cand_detail[p*LINK_ERR_KINDS+k].code = LinkCodes[k];
        cand_detail[p*LINK_ERR_KINDS+k].port = PORT_W'(p);
        cand_events[p*LINK_ERR_KINDS+k]      = EVENT_CNT_W'(link_counts[p][k]);
      end
    end
    for (int unsigned c = 0; c < COH_ERR_SOURCES; c++) begin
      cand_valid[LINK_CANDIDATES+c]       = coh_err_q[c].valid;
      cand_detail[LINK_CANDIDATES+c]      = '0;
      cand_detail[LINK_CANDIDATES+c].code = coh_err_q[c].code;
      cand_detail[LINK_CANDIDATES+c].set  = coh_err_q[c].set;
      cand_detail[LINK_CANDIDATES+c].way  = coh_err_q[c].way;
      cand_detail[LINK_CANDIDATES+c].bank = coh_err_q[c].bank;
      cand_detail[LINK_CANDIDATES+c].addr = coh_err_q[c].addr;
      cand_events[LINK_CANDIDATES+c]      = EVENT_CNT_W'(coh_err_q[c].extra) + EVENT_CNT_W'(1);
    end
    for (int unsigned i = 0; i < CANDIDATES; i++) begin
      cand_detail[i].fatal = err_is_fatal(cand_detail[i].code);
      cand_corrected[i]    = err_is_corrected(cand_detail[i].code);
    end
  end

  // ===========================================================================
  // First error and event count per record, registered
  // ===========================================================================

  logic                 [NUM_RECORDS-1:0]                  event_valid_d;
  logic                 [NUM_RECORDS-1:0]                  event_valid_q;
  logic                 [NUM_RECORDS-1:0][EVENT_CNT_W-1:0] event_count_d;
  logic                 [NUM_RECORDS-1:0][EVENT_CNT_W-1:0] event_count_q;
  tsy_ctrl_err_detail_t [NUM_RECORDS-1:0]                  event_detail_d;
  tsy_ctrl_err_detail_t [NUM_RECORDS-1:0]                  event_detail_q;
  logic                 [NUM_RECORDS-1:0][ CANDIDATES-1:0] record_hit;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RECORDS; r++) begin
      event_count_d[r]  = '0;
      event_detail_d[r] = '0;
      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        record_hit[r][i] = cand_valid[i] && (cand_corrected[i] == (r == 1));
      end
      // Scan from the back so that the earliest candidate wins
      for (int i = CANDIDATES - 1; i >= 0; i--) begin
        if (record_hit[r][i]) begin
          event_detail_d[r] = cand_detail[i];
        end
      end
      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        if (record_hit[r][i]) begin
          event_count_d[r] = event_count_d[r] + cand_events[i];
        end
      end
      event_valid_d[r] = (record_hit[r] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q  <= '0;
      event_count_q  <= '0;
      event_detail_q <= '0;
    end else begin
      event_valid_q  <= event_valid_d;
      event_count_q  <= event_count_d;
      event_detail_q <= event_detail_d;
    end
  end

  // ===========================================================================
  // Records: uncorrected, corrected
  // ===========================================================================

  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_record
    tsy_ctrl_err_record #(
        .EVENT_CNT_W(EVENT_CNT_W)
    ) u_record (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .event_valid_i   (event_valid_q[r]),
        .event_count_i   (event_count_q[r]),
        .event_detail_i  (event_detail_q[r]),
        .clear_valid_i   (clear_valid_i[r]),
        .clear_overflow_i(clear_overflow_i[r]),
        .count_write_i   (count_write_i[r]),
        .count_wdata_i   (count_wdata_i),
        .status_o        (status_o[r]),
        .info_o          (info_o[r]),
        .addr_o          (addr_o[r]),
        .count_o         (count_o[r])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_corrected_not_fatal, !(event_valid_q[1] && event_detail_q[1].fatal), clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_link_err_known, link_err_i, clk_i, rst_ni)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link_bound
    `TSY_ASSERT(a_link_err_bound, link_err_bounded(link_err_i[p]), clk_i, rst_ni)
  end

endmodule
