// =============================================================================
// tsy_flit_packer_credits.sv : class credits of the peer receive buffer
// =============================================================================

`include "tsy_assert.svh"

module tsy_flit_packer_credits
  import tsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,
    input logic link_en_next_i,
    input logic link_up_next_i,

    // Initial values from the peer link-up packet, and returns
    input logic          init_valid_i,
    input tsy_crd_init_t init_i,
    input logic          return_valid_i,
    input tsy_crd_cnt_t  return_i,

    // Credits taken by the flit being scheduled
    input logic [       NUM_CQ-1:0][1:0] hdr_take_i,
    input logic [RXB_HDR_BANKS-1:0]      bank_take_i,
    input logic [       NUM_DQ-1:0]      data_take_i,

    // Availability, from registered counts
    output logic                     usable_o,
    output logic [       NUM_CQ-1:0] hdr_rsv_one_o,
    output logic [       NUM_CQ-1:0] hdr_rsv_two_o,
    output logic                     hdr_shared_one_o,
    output logic                     hdr_shared_two_o,
    output logic [RXB_HDR_BANKS-1:0] bank_one_o,
    output logic                     bank_prefer_o,
    output logic [       NUM_DQ-1:0] data_one_o,

    // Every packet sent has left the peer receive buffer
    output logic all_home_o
);

  localparam int unsigned RSV_W = 4;
  localparam int unsigned SUM_W = CRD_CNT_W + 3;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic                         init_seen_q;
  logic [NUM_CQ-1:0][RSV_W-1:0] hdr_init_q;
  logic [NUM_CQ-1:0][RSV_W-1:0] hdr_rsv_d, hdr_rsv_q;
  logic [CRD_CNT_W-1:0] hdr_shared_d, hdr_shared_q;
  logic [RXB_HDR_BANKS-1:0][CRD_CNT_W-1:0] bank_d, bank_q;
  logic [NUM_DQ-1:0][RSV_W-1:0] data_init_q;
  logic [NUM_DQ-1:0][RSV_W-1:0] data_rsv_d, data_rsv_q;
  logic [CRD_CNT_W-1:0] data_shared_d, data_shared_q;

  // Credits taken by the last flit, subtracted from the counts a cycle late.
  // The scheduler's take then ends at these flops instead of running through
  // the adders of the shared counts, which it reached from the link enable's
  // wide net. Every use reads the counts net of them.
  localparam int unsigned TAKEN_W = $clog2(MAX_PKT_PER_FLIT + 1);

  logic [NUM_CQ-1:0][1:0] hdr_rsv_taken_d, hdr_rsv_taken_q;
  logic [TAKEN_W-1:0] hdr_shared_taken_d, hdr_shared_taken_q;
  logic [NUM_DQ-1:0] data_rsv_taken_d, data_rsv_taken_q;
  logic [TAKEN_W-1:0] data_shared_taken_d, data_shared_taken_q;

  // Returns are registered once, which only delays them
  logic         return_valid_q;
  tsy_crd_cnt_t return_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
      return_q       <= '0;
    end else begin
      return_valid_q <= return_valid_i && link_en_i && init_seen_q && !init_valid_i;
      return_q       <= return_i;
    end
  end

  // ===========================================================================
  // Next counts
  // ===========================================================================

  // Returns fill the reserved count up to its initial value, taking the count
  // before this cycle's use, so that the sum does not wait on the scheduler.
  function automatic logic [RSV_W-1:0] refill(logic [RSV_W-1:0] init, logic [RSV_W-1:0] count,
                                              logic [CRD_CNT_W-1:0] amount);
    logic [RSV_W-1:0] room;
    room = init - count;
    return (amount >= CRD_CNT_W'(room)) ? room : amount[RSV_W-1:0];
  endfunction

  function automatic logic [1:0] from_reserve(logic [RSV_W-1:0] count, logic [1:0] take);
    if (count >= RSV_W'(take)) begin
      return take;
    end
    return 2'(count);
  endfunction

  logic         [   NUM_CQ-1:0][RSV_W-1:0] hdr_refill;
  logic         [   NUM_CQ-1:0][      1:0] hdr_rsv_take;
  logic         [   NUM_DQ-1:0][RSV_W-1:0] data_refill;
  logic         [   NUM_DQ-1:0]            data_rsv_take;
  logic         [   NUM_CQ-1:0][RSV_W-1:0] hdr_rsv_now;
  logic         [CRD_CNT_W-1:0]            hdr_shared_now;
  logic         [   NUM_DQ-1:0][RSV_W-1:0] data_rsv_now;
  logic         [CRD_CNT_W-1:0]            data_shared_now;
  logic         [    SUM_W-1:0]            hdr_shared_sum;
  logic         [    SUM_W-1:0]            data_shared_sum;
  tsy_crd_cnt_t                            returned;

  assign returned = return_valid_q ? return_q : '0;

  always_comb begin
    hdr_shared_now     = hdr_shared_q - CRD_CNT_W'(hdr_shared_taken_q);
    hdr_shared_sum     = SUM_W'(hdr_shared_now);
    hdr_shared_taken_d = '0;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      hdr_rsv_now[q]     = hdr_rsv_q[q] - RSV_W'(hdr_rsv_taken_q[q]);
      hdr_refill[q]      = refill(hdr_init_q[q], hdr_rsv_now[q], returned.hdr[q]);
      hdr_rsv_take[q]    = from_reserve(hdr_rsv_now[q], hdr_take_i[q]);
      hdr_rsv_d[q]       = hdr_rsv_now[q] + hdr_refill[q];
      hdr_rsv_taken_d[q] = hdr_rsv_take[q];
      hdr_shared_sum     = hdr_shared_sum + SUM_W'(returned.hdr[q]) - SUM_W'(hdr_refill[q]);
      hdr_shared_taken_d = hdr_shared_taken_d + TAKEN_W'(hdr_take_i[q] - hdr_rsv_take[q]);
    end
    hdr_shared_d = hdr_shared_sum[CRD_CNT_W-1:0];
  end

  always_comb begin
    data_shared_now     = data_shared_q - CRD_CNT_W'(data_shared_taken_q);
    data_shared_sum     = SUM_W'(data_shared_now);
    data_shared_taken_d = '0;
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      data_rsv_now[d]     = data_rsv_q[d] - RSV_W'(data_rsv_taken_q[d]);
      data_refill[d]      = refill(data_init_q[d], data_rsv_now[d], returned.data[d]);
      data_rsv_take[d]    = data_take_i[d] && (data_rsv_q[d] != RSV_W'(data_rsv_taken_q[d]));
      data_rsv_d[d]       = data_rsv_now[d] + data_refill[d];
      data_rsv_taken_d[d] = data_rsv_take[d];
      data_shared_sum     = data_shared_sum + SUM_W'(returned.data[d]) - SUM_W'(data_refill[d]);
      data_shared_taken_d = data_shared_taken_d + TAKEN_W'(data_take_i[d] && !data_rsv_take[d]);
    end
    data_shared_d = data_shared_sum[CRD_CNT_W-1:0];
  end

  always_comb begin
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_d[b] = bank_q[b] + returned.bank[b] - CRD_CNT_W'(bank_take_i[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q         <= 1'b0;
      hdr_init_q          <= '0;
      hdr_rsv_q           <= '0;
      hdr_shared_q        <= '0;
      bank_q              <= '0;
      data_init_q         <= '0;
      data_rsv_q          <= '0;
      data_shared_q       <= '0;
      hdr_rsv_taken_q     <= '0;
      hdr_shared_taken_q  <= '0;
      data_rsv_taken_q    <= '0;
      data_shared_taken_q <= '0;
    end else if (!link_en_i) begin
      init_seen_q         <= 1'b0;
      hdr_init_q          <= '0;
      hdr_rsv_q           <= '0;
      hdr_shared_q        <= '0;
      bank_q              <= '0;
      data_init_q         <= '0;
      data_rsv_q          <= '0;
      data_shared_q       <= '0;
      hdr_rsv_taken_q     <= '0;
      hdr_shared_taken_q  <= '0;
      data_rsv_taken_q    <= '0;
      data_shared_taken_q <= '0;
    end else if (init_valid_i) begin
      // A later link-up packet means the peer buffer was emptied: start again
      init_seen_q         <= 1'b1;
      hdr_init_q          <= init_i.hdr_rsv;
      hdr_rsv_q           <= init_i.hdr_rsv;
      hdr_shared_q        <= CRD_CNT_W'(init_i.hdr_shared);
      bank_q              <= {RXB_HDR_BANKS{CRD_CNT_W'(RXB_HDR_PER_BANK)}};
      data_init_q         <= init_i.data_rsv;
      data_rsv_q          <= init_i.data_rsv;
      data_shared_q       <= CRD_CNT_W'(init_i.data_shared);
      hdr_rsv_taken_q     <= '0;
      hdr_shared_taken_q  <= '0;
      data_rsv_taken_q    <= '0;
      data_shared_taken_q <= '0;
    end else begin
      hdr_rsv_q           <= hdr_rsv_d;
      hdr_shared_q        <= hdr_shared_d;
      bank_q              <= bank_d;
      data_rsv_q          <= data_rsv_d;
      data_shared_q       <= data_shared_d;
      hdr_rsv_taken_q     <= hdr_rsv_taken_d;
      hdr_shared_taken_q  <= hdr_shared_taken_d;
      data_rsv_taken_q    <= data_rsv_taken_d;
      data_shared_taken_q <= data_shared_taken_d;
    end
  end

  // ===========================================================================
  // Availability
  // ===========================================================================

  // Usable is registered from the next enable, LINK_UP and link-up state. The
  // scheduler keeps class packets out of the cycle of a link-up packet itself.
  logic init_seen_d;
  logic usable_q;

  assign init_seen_d = link_en_i && (init_seen_q || init_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q <= 1'b0;
    end else begin
      usable_q <= link_en_next_i && link_up_next_i && init_seen_d;
    end
  end

  assign usable_o         = usable_q;
  assign hdr_shared_one_o = (hdr_shared_now != '0);
  assign hdr_shared_two_o = (hdr_shared_now > CRD_CNT_W'(1));
  assign bank_prefer_o    = (bank_q[1] > bank_q[0]);

  always_comb begin
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      hdr_rsv_one_o[q] = (hdr_rsv_now[q] != '0);
      hdr_rsv_two_o[q] = (hdr_rsv_now[q] > RSV_W'(1));
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_one_o[b] = (bank_q[b] != '0);
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      data_one_o[d] = (data_rsv_q[d] != RSV_W'(data_rsv_taken_q[d]))
                    || (data_shared_q != CRD_CNT_W'(data_shared_taken_q));
    end
  end

  // Every stored packet holds one bank credit until it leaves the peer buffer
  assign all_home_o = !init_seen_q || (bank_q == {RXB_HDR_BANKS{CRD_CNT_W'(RXB_HDR_PER_BANK)}});

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [SUM_W-1:0] hdr_take_total;

  always_comb begin
    hdr_take_total = '0;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      hdr_take_total = hdr_take_total + SUM_W'(hdr_take_i[q]);
    end
  end

  `TSY_ASSERT_IF(a_take_usable, (hdr_take_total != '0) || (data_take_i != '0),
                 usable_o && !init_valid_i, clk_i, rst_ni)
  `TSY_ASSERT(a_take_two_at_most, hdr_take_total <= SUM_W'(MAX_PKT_PER_FLIT), clk_i, rst_ni)
  `TSY_ASSERT(a_hdr_shared_no_wrap, hdr_shared_sum < SUM_W'(1 << CRD_CNT_W), clk_i, rst_ni)
  `TSY_ASSERT(a_data_shared_no_wrap, data_shared_sum < SUM_W'(1 << CRD_CNT_W), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_bank_held, bank_take_i != '0, (bank_take_i & ~bank_one_o) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_data_held, data_take_i != '0, (data_take_i & ~data_one_o) == '0, clk_i, rst_ni)

endmodule
