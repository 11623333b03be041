// =============================================================================
// tb_rxbuf_props.sv : receive-buffer slot and credit accounting properties
// =============================================================================

// Bound into tsy_rx_buffer. Every header and line slot is followed from its
// allocation to its release, and every class, bank and data credit from the
// packet end that consumed it to its return. Each property is stated twice: as
// concurrent SVA for the simulators, and under FORMAL as an immediate
// assertion, a form the proof tool takes.

module tb_rxbuf_props
  import tsy_pkg::*;
  import tsy_rxb_pkg::*;
#(
    // Cycles without a flit, a head or an open packet after which everything
    // must be released and owed
    parameter int unsigned QUIET = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic link_en_i,

    input logic                                rx_flit_valid_i,
    input tsy_cxs_cntl_t                       rx_flit_cntl_i,
    input logic          [CHUNKS_PER_FLIT-1:0] rx_flit_chunk_perr_i,
    input logic                                rx_flit_cntl_perr_i,

    input logic [NUM_CQ-1:0] pkt_valid_o,
    input logic [NUM_CQ-1:0] pkt_pop_i,

    input tsy_crd_cnt_t rtn_owed_o,
    input tsy_crd_cnt_t rtn_taken_i,

    // Buffer internals
    input tsy_rxb_end_t  [MAX_PKT_PER_FLIT-1:0]                       ext_end,
    input logic          [   RXB_HDR_BANKS-1:0]                       hdr_alloc,
    input logic          [   RXB_HDR_BANKS-1:0]                       hdr_avail,
    input logic          [   RXB_HDR_BANKS-1:0][   RXB_HDR_IDX_W-1:0] hdr_idx,
    input logic          [   RXB_HDR_BANKS-1:0][RXB_HDR_PER_BANK-1:0] hdr_free_mask,
    input logic          [   RXB_HDR_BANKS-1:0]                       hdr_all_free,
    input logic                                                       line_alloc,
    input logic                                                       line_avail,
    input logic          [  RXB_DATA_IDX_W-1:0]                       line_idx,
    input logic          [  RXB_DATA_SLOTS-1:0]                       line_free_mask,
    input logic                                                       unused_line_all_free
);

  localparam int unsigned QUIET_W = $clog2(QUIET + 1);
  localparam int unsigned COUNT_W = 16;

  // ===========================================================================
  // Slots in use
  // ===========================================================================

  logic [RXB_HDR_BANKS-1:0][RXB_HDR_PER_BANK-1:0] hdr_used_q;
  logic [RXB_HDR_BANKS-1:0][RXB_HDR_PER_BANK-1:0] hdr_taken;
  logic [RXB_DATA_SLOTS-1:0]                      line_used_q;
  logic [RXB_DATA_SLOTS-1:0]                      line_taken;

  always_comb begin
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      hdr_taken[b] = (hdr_alloc[b] && hdr_avail[b]) ? (RXB_HDR_PER_BANK'(1) << hdr_idx[b]) : '0;
    end
    line_taken = (line_alloc && line_avail) ? (RXB_DATA_SLOTS'(1) << line_idx) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_used_q  <= '0;
      line_used_q <= '0;
    end else begin
      hdr_used_q  <= (hdr_used_q | hdr_taken) & ~hdr_free_mask;
      line_used_q <= (line_used_q | line_taken) & ~line_free_mask;
    end
  end

  // A slot is taken only while free and released only while taken, the
  // release of a packet discarded in the cycle it is stored included
  logic slots_taken_free;
  logic slots_freed_once;
  logic slots_listed;

  assign slots_taken_free = ((hdr_taken & hdr_used_q) == '0) && ((line_taken & line_used_q) == '0);
  assign slots_freed_once = ((hdr_free_mask & ~(hdr_used_q | hdr_taken)) == '0)
                            && ((line_free_mask & ~(line_used_q | line_taken)) == '0);

  // The stores' free lists agree with the slots in use
  always_comb begin
    slots_listed = (unused_line_all_free == (line_used_q == '0));
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      slots_listed &= (hdr_all_free[b] == (hdr_used_q[b] == '0));
    end
  end

  // ===========================================================================
  // Credits consumed, owed and returned
  // ===========================================================================

  // Every stored packet that ends consumed one header credit of its queue,
  // one bank credit and, with a line, one data credit. Link-control packets
  // consume none. A disabled link starts the count again, as the peer does.
  typedef logic [NUM_CQ+RXB_HDR_BANKS+NUM_DQ-1:0][COUNT_W-1:0] counts_t;

  counts_t consumed_q;
  counts_t returned_q;
  counts_t consumed_d;
  counts_t returned_d;
  counts_t owed;

  function automatic counts_t spread(tsy_crd_cnt_t credits);
    counts_t result;
    for (int unsigned q = 0; q < NUM_CQ; q++) begin
      result[q] = COUNT_W'(credits.hdr[q]);
    end
    for (int unsigned b = 0; b < RXB_HDR_BANKS; b++) begin
      result[NUM_CQ+b] = COUNT_W'(credits.bank[b]);
    end
    for (int unsigned d = 0; d < NUM_DQ; d++) begin
      result[NUM_CQ+RXB_HDR_BANKS+d] = COUNT_W'(credits.data[d]);
    end
    return result;
  endfunction

  always_comb begin
    consumed_d = consumed_q;
    returned_d = returned_q;
    for (int unsigned f = 0; f < $size(counts_t); f++) begin
      returned_d[f] += spread(rtn_taken_i)[f];
    end
    for (int unsigned j = 0; j < MAX_PKT_PER_FLIT; j++) begin
      if (ext_end[j].valid && ext_end[j].hdr.cls != CLS_LINK) begin
        consumed_d[cq_of(ext_end[j].hdr.cls, ext_end[j].hdr.lane)] += COUNT_W'(1);
        consumed_d[NUM_CQ+ext_end[j].hdr.bank] += COUNT_W'(1);
        if (ext_end[j].hdr.has_data) begin
          consumed_d[NUM_CQ+RXB_HDR_BANKS+dq_of(cq_of(ext_end[j].hdr.cls, ext_end[j].hdr.lane))]
              += COUNT_W'(1);
        end
      end
    end
    if (!link_en_i) begin
      consumed_d = '0;
      returned_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= '0;
      returned_q <= '0;
    end else begin
      consumed_q <= consumed_d;
      returned_q <= returned_d;
    end
  end

  assign owed = spread(rtn_owed_o);

  // A packet stored before the link was disabled may still be popped, and
  // owes its credit to the next link-up. The counts are compared only once
  // every such packet has left.
  logic stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (!link_en_i && ((hdr_used_q != '0) || (line_used_q != '0))) begin
      stale_q <= 1'b1;
    end else if ((hdr_used_q == '0) && (line_used_q == '0)) begin
      stale_q <= 1'b0;
    end
  end

  logic credits_bounded;
  logic credits_balanced;

  always_comb begin
    credits_bounded  = 1'b1;
    credits_balanced = 1'b1;
    for (int unsigned f = 0; f < $size(counts_t); f++) begin
      credits_bounded &= (32'(owed[f]) + 32'(returned_q[f])) <= 32'(consumed_q[f]);
      credits_balanced &= (32'(owed[f]) + 32'(returned_q[f])) == 32'(consumed_q[f]);
    end
  end

  // ===========================================================================
  // Drained buffer
  // ===========================================================================

  // Packets open across flits, from the control word alone
  logic                open_q;
  logic                open_d;
  logic [QUIET_W-1:0]  quiet_q;
  logic                drained;
  logic [1:0]          flit_starts;
  logic [1:0]          flit_ends;

  assign flit_starts = 2'(rx_flit_cntl_i.start[0]) + 2'(rx_flit_cntl_i.start[1]);
  assign flit_ends   = 2'(rx_flit_cntl_i.end_[0]) + 2'(rx_flit_cntl_i.end_[1]);

  always_comb begin
    open_d = open_q;
    if (!link_en_i || (rx_flit_valid_i && (rx_flit_cntl_perr_i || (rx_flit_chunk_perr_i != '0))))
    begin
      open_d = 1'b0;
    end else if (rx_flit_valid_i) begin
      open_d = (2'(open_q) + flit_starts) != flit_ends;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      quiet_q <= '0;
    end else begin
      open_q <= open_d;
      if (rx_flit_valid_i || (pkt_valid_o != '0) || open_q || !link_en_i) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  assign drained = (quiet_q == QUIET_W'(QUIET));

`ifdef FORMAL

  // ===========================================================================
  // Proof forms, immediate so that a bound of N checks cycles 0 to N-1
  // ===========================================================================

  always_comb begin
    if (rst_ni) begin
      f_slot_taken_free : assert (slots_taken_free);
      f_slot_freed_once : assert (slots_freed_once);
      f_slot_lists : assert (slots_listed);
      f_slot_none_lost : assert (!drained || ((hdr_used_q == '0) && (line_used_q == '0)));
      f_credit_once : assert (stale_q || credits_bounded);
      f_credit_none_lost : assert (stale_q || !drained || credits_balanced);
    end
  end

  always_comb begin
    if (rst_ni) begin
      k_two_ends : cover (ext_end[0].valid && ext_end[1].valid);
      k_discard : cover ((hdr_free_mask != '0) && (hdr_taken != '0));
      k_owed : cover (owed != '0);
      k_pop : cover ((pkt_valid_o & pkt_pop_i) != '0);
    end
  end

`else

  // ===========================================================================
  // Simulation forms
  // ===========================================================================

  a_slot_taken_free : assert property (@(posedge clk_i) disable iff (!rst_ni) slots_taken_free)
  else $error("%m: a slot in use was allocated again");
  a_slot_freed_once : assert property (@(posedge clk_i) disable iff (!rst_ni) slots_freed_once)
  else $error("%m: a slot was released that was not in use");
  a_slot_lists : assert property (@(posedge clk_i) disable iff (!rst_ni) slots_listed)
  else $error("%m: free list disagrees with the slots in use");
  a_slot_none_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drained |-> (hdr_used_q == '0) && (line_used_q == '0))
  else $error("%m: slots still in use after the buffer drained");
  a_credit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_q |-> credits_bounded)
  else $error("%m: more credits owed and returned than consumed");
  a_credit_none_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained && !stale_q |-> credits_balanced)
  else $error("%m: credits lost after the buffer drained");

  c_drained : cover property (@(posedge clk_i) disable iff (!rst_ni)
                              drained && (consumed_q[CQ_RSP] != '0));

`endif

endmodule
