// =============================================================================
// tsy_ctrl_err_record.sv : one error record with first-error capture
// =============================================================================

`include "tsy_assert.svh"

module tsy_ctrl_err_record
  import tsy_pkg::*;
  import tsy_ctrl_pkg::*;
#(
    parameter int unsigned EVENT_CNT_W = 5
) (
    input logic clk_i,
    // Assertions sample the reset in their disable clause
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Errors of this cycle, the first of them in detail
    input logic                                   event_valid_i,
    input logic                 [EVENT_CNT_W-1:0] event_count_i,
    input tsy_ctrl_err_detail_t                   event_detail_i,

    // Software writes
    input logic                   clear_valid_i,
    input logic                   clear_overflow_i,
    input logic                   count_write_i,
    input logic [ERR_COUNT_W-1:0] count_wdata_i,

    // Record
    output tsy_ctrl_err_status_t                   status_o,
    output tsy_ctrl_err_info_t                     info_o,
    output logic                 [LINE_ADDR_W-1:0] addr_o,
    output logic                 [ERR_COUNT_W-1:0] count_o
);

  logic                                   valid_d;
  logic                                   valid_q;
  logic                                   overflow_d;
  logic                                   overflow_q;
  tsy_ctrl_err_detail_t                   detail_d;
  tsy_ctrl_err_detail_t                   detail_q;
  logic                 [ERR_COUNT_W-1:0] count_d;
  logic                 [ERR_COUNT_W-1:0] count_q;
  logic                                   valid_kept;
  logic                                   overflow_kept;
  logic                 [  ERR_COUNT_W:0] count_sum;

  // ===========================================================================
  // Capture, overflow and count
  // ===========================================================================

  // A clear written in the same cycle as an error takes effect first, so the
  // error is captured as a new first error.
  assign valid_kept    = valid_q & ~clear_valid_i;
  assign overflow_kept = overflow_q & ~clear_overflow_i;
  assign count_sum     = {1'b0, count_q} + (ERR_COUNT_W + 1)'(event_count_i);

  always_comb begin
    valid_d    = valid_kept;
    overflow_d = overflow_kept;
    detail_d   = detail_q;
    if (event_valid_i) begin
      valid_d = 1'b1;
      if (valid_kept) begin
        overflow_d = 1'b1;
      end else begin
        detail_d = event_detail_i;
        if (event_count_i > EVENT_CNT_W'(1)) begin
          overflow_d = 1'b1;
        end
      end
    end
  end

  // Software write wins over the errors of the same cycle
  always_comb begin
    if (count_write_i) begin
      count_d = count_wdata_i;
    end else if (count_sum[ERR_COUNT_W]) begin
      count_d = '1;
    end else begin
      count_d = count_sum[ERR_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      overflow_q <= 1'b0;
      detail_q   <= '0;
      count_q    <= '0;
    end else begin
      valid_q    <= valid_d;
      overflow_q <= overflow_d;
      detail_q   <= detail_d;
      count_q    <= count_d;
    end
  end

  // ===========================================================================
  // Register views
  // ===========================================================================

  always_comb begin
    status_o          = '0;
    status_o.valid    = valid_q;
    status_o.overflow = overflow_q;
    status_o.fatal    = detail_q.fatal;
    status_o.code     = detail_q.code;
    info_o            = '0;
    info_o.port       = detail_q.port;
    info_o.way        = detail_q.way;
    info_o.set        = detail_q.set;
    info_o.bank       = detail_q.bank;
  end

  assign addr_o  = detail_q.addr;
  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_event_count, event_valid_i == (event_count_i != '0), clk_i, rst_ni)
  `TSY_ASSERT(a_valid_held, valid_q && !clear_valid_i |=> valid_q, clk_i, rst_ni)
  `TSY_ASSERT(a_first_kept, valid_q && !clear_valid_i |=> $stable(detail_q), clk_i, rst_ni)
  `TSY_ASSERT(a_count_saturates, count_q == '1 && !count_write_i |=> count_q == '1, clk_i, rst_ni)

endmodule
