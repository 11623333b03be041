// =============================================================================
// tsy_ctrl_counters.sv : link and coherence event counters
// =============================================================================

`include "tsy_assert.svh"

module tsy_ctrl_counters
  import tsy_pkg::*;
  import tsy_ctrl_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable clause
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic enable_i,

    // Events
    input logic [NUM_PORTS-1:0]                   stat_flit_i,
    input logic [NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_bytes_i,
    input logic [NUM_PORTS-1:0]                   stat_crd_stall_i,
    input logic                                   retry_i,
    input logic                                   escalation_i,
    input logic                                   recall_i,

    // Software writes
    input logic [NUM_COUNTERS-1:0] write_i,
    input logic [  APB_DATA_W-1:0] wdata_i,
    input logic [  APB_STRB_W-1:0] wstrb_i,

    output logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_o
);

  // ===========================================================================
  // Event stage
  // ===========================================================================

  logic [NUM_COUNTERS-1:0][STAT_BYTES_W-1:0] step_d;
  logic [NUM_COUNTERS-1:0][STAT_BYTES_W-1:0] step_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      step_d[p*PORT_COUNTERS+CNT_FLITS]  = STAT_BYTES_W'(stat_flit_i[p]);
      step_d[p*PORT_COUNTERS+CNT_BYTES]  = stat_flit_i[p] ? stat_bytes_i[p] : '0;
      step_d[p*PORT_COUNTERS+CNT_STALLS] = STAT_BYTES_W'(stat_crd_stall_i[p]);
    end
    step_d[CNT_RETRIES]     = STAT_BYTES_W'(retry_i);
    step_d[CNT_ESCALATIONS] = STAT_BYTES_W'(escalation_i);
    step_d[CNT_RECALLS]     = STAT_BYTES_W'(recall_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A software write wins over the event of the same cycle
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_d;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_q;

  always_comb begin
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      if (write_i[i]) begin
        count_d[i] = strobe_merge(count_q[i], wdata_i, wstrb_i);
      end else if (enable_i) begin
        count_d[i] = count_q[i] + CNT_W'(step_q[i]);
      end else begin
        count_d[i] = count_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_write_onehot, $onehot0(write_i), clk_i, rst_ni)
  `TSY_ASSERT(a_held_disabled, !enable_i && write_i == '0 |=> $stable(count_q), clk_i, rst_ni)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    `TSY_ASSERT_IF(a_bytes_range, stat_flit_i[p], stat_bytes_i[p] <= STAT_BYTES_W'(FLIT_BYTES),
                   clk_i, rst_ni)
  end

endmodule
