// =============================================================================
// tsy_rxb_credits.sv : class credits owed to the peer
// =============================================================================

`include "tsy_assert.svh"

module tsy_rxb_credits
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,

    input tsy_rxb_owe_t [OWE_EVENTS-1:0] owe_i,

    output tsy_crd_cnt_t owed_o,
    input  tsy_crd_cnt_t taken_i
);

  tsy_crd_cnt_t owed_d, owed_q;
  tsy_crd_cnt_t taken_in_q;
  logic         taken_en_q;
  tsy_crd_cnt_t owed;
  tsy_rxb_owe_t [OWE_EVENTS-1:0] owe_q;

  // Released slots are counted a cycle after their release, which keeps the
  // router's pop and the commit step off the counter adders. An event taken
  // while the link is disabled owes nothing, as before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owe_q <= '0;
    end else if (!link_en_i) begin
      owe_q <= '0;
    end else begin
      owe_q <= owe_i;
    end
  end

  // The packer's taken credits arrive late in the cycle, so they are
  // registered as they come. The count is held at zero after a cycle with
  // the link disabled, so the net count is cleared at its output in the
  // cycle after, where a cleared taken register used to give the same zero.
  // The enable register resets to 1, which gives the same zero out of reset
  // and keeps synthesis from joining it with the wide owe register of the
  // same value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_in_q <= '0;
      taken_en_q <= 1'b1;
    end else begin
      taken_in_q <= taken_i;
      taken_en_q <= link_en_i;
    end
  end

  // The output is the count net of the taken credits of the last cycle, and
  // it matches a counter that subtracts them at once, while the packer's
  // start decision ends at the taken register instead of the counter adders
  always_comb begin
    owed = owed_q;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      owed.hdr[q] -= taken_in_q.hdr[q];
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      owed.bank[b] -= taken_in_q.bank[b];
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      owed.data[d] -= taken_in_q.data[d];
    end
    if (!taken_en_q) begin
      owed = '0;
    end
  end

  // Each counter adds the number of events that name it. The events are
  // counted by an adder tree first, so that a counter takes one addition a
  // cycle instead of a chain of OWE_EVENTS increments.
  localparam int unsigned INC_W = $clog2(OWE_EVENTS + 1);
  localparam int unsigned INC_LEAVES = 1 << $clog2(OWE_EVENTS);

  function automatic logic [INC_W-1:0] count_hits(logic [OWE_EVENTS-1:0] hits);
    logic [2*INC_LEAVES-1:1][INC_W-1:0] node;
    for (int unsigned k = 0; k < INC_LEAVES; k++) begin
      node[INC_LEAVES+k] = (k < OWE_EVENTS) ? INC_W'(hits[k]) : '0;
    end
    for (int n = int'(INC_LEAVES) - 1; n >= 1; n--) begin
      node[n] = node[2*n] + node[2*n+1];
    end
    return node[1];
  endfunction

  logic [       NUM_CQ-1:0][OWE_EVENTS-1:0] hdr_hits;
  logic [RXB_HDR_BANKS-1:0][OWE_EVENTS-1:0] bank_hits;
  logic [       NUM_DQ-1:0][OWE_EVENTS-1:0] data_hits;

  always_comb begin
    for (int unsigned e = 0; e < OWE_EVENTS; e++) begin
      for (int unsigned q = 0; q < NUM_CQ; q++) begin
        hdr_hits[q][e] = owe_q[e].valid && (owe_q[e].cq == tsy_cq_e'(q));
      end
      for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
        bank_hits[b][e] = owe_q[e].valid && (owe_q[e].bank == 1'(b));
      end
      for (int unsigned d = 0; d < NUM_DQ; d++) begin
        data_hits[d][e] = owe_q[e].valid && owe_q[e].has_data
            && (dq_of(owe_q[e].cq) == tsy_dq_e'(d));
      end
    end
  end

  always_comb begin
    owed_d = owed;

    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      owed_d.hdr[q] += CRD_CNT_W'(count_hits(hdr_hits[q]));
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      owed_d.bank[b] += CRD_CNT_W'(count_hits(bank_hits[b]));
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      owed_d.data[d] += CRD_CNT_W'(count_hits(data_hits[d]));
    end

    // A disabled link owes nothing; the peer starts again from the link-up values
    if (!link_en_i) begin
      owed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  assign owed_o = owed;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_held_at_zero, !taken_en_q, owed_q == '0, clk_i, rst_ni)

  for (genvar q = 0; q < NUM_CQ; q++) begin : g_hdr
    `TSY_ASSERT_IF(a_hdr_net, taken_en_q, taken_in_q.hdr[q] <= owed_q.hdr[q], clk_i, rst_ni)
    `TSY_ASSERT(a_hdr_taken, taken_i.hdr[q] <= owed.hdr[q], clk_i, rst_ni)
    `TSY_ASSERT(a_hdr_bound, owed.hdr[q] <= CRD_CNT_W'(RXB_HDR_SLOTS), clk_i, rst_ni)
  end
  for (genvar b = 0; b < RXB_HDR_BANKS; b++) begin : g_bank
    `TSY_ASSERT_IF(a_bank_net, taken_en_q, taken_in_q.bank[b] <= owed_q.bank[b], clk_i, rst_ni)
    `TSY_ASSERT(a_bank_taken, taken_i.bank[b] <= owed.bank[b], clk_i, rst_ni)
    `TSY_ASSERT(a_bank_bound, owed.bank[b] <= CRD_CNT_W'(RXB_HDR_PER_BANK), clk_i, rst_ni)
  end
  for (genvar d = 0; d < NUM_DQ; d++) begin : g_data
    `TSY_ASSERT_IF(a_data_net, taken_en_q, taken_in_q.data[d] <= owed_q.data[d], clk_i, rst_ni)
    `TSY_ASSERT(a_data_taken, taken_i.data[d] <= owed.data[d], clk_i, rst_ni)
    `TSY_ASSERT(a_data_bound, owed.data[d] <= CRD_CNT_W'(RXB_DATA_SLOTS), clk_i, rst_ni)
  end

endmodule
