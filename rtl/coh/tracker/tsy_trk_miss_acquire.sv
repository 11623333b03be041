// =============================================================================
// tsy_trk_miss_acquire.sv : miss-port acquires, releases and line chains
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_acquire
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
#(
    localparam int unsigned N     = TRK_MISS_ENTRIES,
    localparam int unsigned IDX_W = TRK_MISS_IDX_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry requests and status
    input  logic           [N-1:0]                  want_tag_i,
    input  logic           [N-1:0]                  tag_release_i,
    input  tsy_tc_fields_t [N-1:0]                  release_fields_i,
    input  logic           [N-1:0][LINE_ADDR_W-1:0] addr_i,
    input  logic           [N-1:0]                  rel_wait_i,
    input  logic           [N-1:0]                  yield_wait_i,
    output logic           [N-1:0]                  tag_take_o,

    // New entries and inherited reservations
    input logic                   alloc_i,
    input logic [      IDX_W-1:0] alloc_entry_i,
    input logic [LINE_ADDR_W-1:0] alloc_addr_i,
    input logic                   inherit_i,

    // Token cache port TC_PORT_MISS
    output logic        tc_req_valid_o,
    input  logic        tc_req_ready_i,
    output tsy_tc_req_t tc_req_o,
    input  logic        tc_rsp_valid_i,
    output logic        tc_rsp_ready_o,
    input  tsy_tc_rsp_t tc_rsp_i,

    // Answers to the entries
    output logic           [        N-1:0] acq_vec_o,
    output logic           [        N-1:0] rel_done_vec_o,
    output tsy_trk_acq_e                   acq_result_o,
    output tsy_tc_fields_t                 acq_fields_o,
    output logic           [RQE_IDX_W-1:0] acq_engine_o,

    // Line queues in arrival order
    output logic                              link_valid_o,
    output logic [      IDX_W-1:0]            link_entry_o,
    output logic [LINE_ADDR_W-1:0]            link_addr_o,
    output logic [          N-1:0]            head_vec_o,
    output logic [          N-1:0]            wake_vec_o,
    output logic [          N-1:0]            inherit_vec_o,
    output logic [          N-1:0][IDX_W-1:0] next_o,
    output logic [          N-1:0]            has_next_o,
    output logic                              hand_on_o,
    output logic [      IDX_W-1:0]            hand_entry_o,

    // Victim named by the acquire of entry hand_entry_o. The entry waits for
    // the eviction only when its set was full.
    output logic                   victim_valid_o,
    output logic                   victim_wait_o,
    output logic [LINE_ADDR_W-1:0] victim_addr_o,

    // Eviction slots in use, and whether the slot named by an answer still is
    input  logic [EVICT_SLOTS-1:0] evict_busy_i,
    output logic                   acq_slot_busy_o,

    // Entry unbound from its line
    output logic                 done_valid_o,
    output logic [TRK_IDX_W-1:0] done_entry_o
);

  localparam int unsigned PAD_N = 2 ** IDX_W;

  // Reads at an index past the last entry give zero, so that no index value
  // leaves the result unknown
  logic           [PAD_N-1:0][LINE_ADDR_W-1:0] addr_pad;
  tsy_tc_fields_t [PAD_N-1:0]                  release_fields_pad;
  logic           [PAD_N-1:0]                  rel_wait_pad;
  logic           [PAD_N-1:0]                  yield_wait_pad;

  assign addr_pad           = (PAD_N * LINE_ADDR_W)'(addr_i);
  assign release_fields_pad = (PAD_N * $bits(tsy_tc_fields_t))'(release_fields_i);
  assign rel_wait_pad       = PAD_N'(rel_wait_i);
  assign yield_wait_pad     = PAD_N'(yield_wait_i);


  logic                    tag_sel_valid;
  logic        [IDX_W-1:0] tag_sel_idx;
  logic                    tag_sel_advance;
  logic                    tag_sel_release_q;
  logic                    tag_out_valid_q;
  tsy_tc_req_t             tag_out_q;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_tag_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_tag_i),
      .take_o       (tag_take_o),
      .sel_valid_o  (tag_sel_valid),
      .sel_idx_o    (tag_sel_idx),
      .sel_advance_i(tag_sel_advance)
  );

  // The phase moves on when taken, so the operation is kept with the pick
  always_ff @(posedge clk_i) begin
    if (tag_take_o != '0) begin
      tag_sel_release_q <= ((tag_take_o & tag_release_i) != '0);
    end
  end

  assign tag_sel_advance = tag_sel_valid && (!tag_out_valid_q || tc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_valid_q <= 1'b0;
    end else if (tag_sel_advance) begin
      tag_out_valid_q <= 1'b1;
    end else if (tc_req_ready_i) begin
      tag_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_sel_advance) begin
      tag_out_q.op          <= tag_sel_release_q ? TOP_RELEASE : TOP_FILL;
      tag_out_q.addr        <= addr_pad[tag_sel_idx];
      tag_out_q.id          <= TAG_ID_W'(tag_sel_idx);
      tag_out_q.agent.kind  <= AGK_TRACKER;
      tag_out_q.agent.index <= AGENT_IDX_W'(tag_sel_idx);
      tag_out_q.fields      <= tag_sel_release_q ? release_fields_pad[tag_sel_idx] : '0;
    end
  end

  assign tc_req_valid_o = tag_out_valid_q;
  assign tc_req_o       = tag_out_q;
  assign tc_rsp_ready_o = 1'b1;

  // Response stage 1: the outcome of an acquire
  logic                     r1_valid_q;
  tsy_tc_rsp_t              r1_q;
  logic         [IDX_W-1:0] r1_entry;
  logic                     r1_release;
  logic                     r1_yield;
  tsy_trk_acq_e             r1_result;
  logic                     r1_victim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= tc_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tc_rsp_valid_i) begin
      r1_q <= tc_rsp_i;
    end
  end

  assign r1_entry = IDX_W'(r1_q.id);
  assign r1_release = rel_wait_pad[r1_entry];
  assign r1_yield = yield_wait_pad[r1_entry];

  always_comb begin
    unique case (r1_q.status)
      TRS_ACQUIRED, TRS_ALLOCATED, TRS_ALLOC_VICTIM, TRS_ALLOC_OVER: r1_result = ACQ_BOUND;
      TRS_BUSY: begin
        if (r1_q.agent.kind == AGK_ENGINE) begin
          r1_result = ACQ_ENGINE;
        end else if (evict_agent(r1_q.agent)) begin
          r1_result = ACQ_EVICTING;
        end else begin
          r1_result = ACQ_WAIT;
        end
      end
      TRS_POISON:                                    r1_result = ACQ_REFUSE;
      TRS_SET_FULL:                                  r1_result = ACQ_FULL;
      TRS_SET_BUSY:                                  r1_result = ACQ_SET_BUSY;
      default:                                       r1_result = ACQ_WAIT;
    endcase
  end

  // A fill above the way limit is answered with the victim's way, so its own
  // fields are those of a new allocation
  assign r1_victim = (r1_q.status == TRS_ALLOC_VICTIM);

  // Response stage 2: entry update and the per-line chains
  logic                             r2_valid_q;
  logic                             r2_release_q;
  logic                             r2_yield_q;
  logic           [      IDX_W-1:0] r2_entry_q;
  tsy_trk_acq_e                     r2_result_q;
  tsy_tc_fields_t                   r2_fields_q;
  logic           [  RQE_IDX_W-1:0] r2_engine_q;
  logic           [LINE_ADDR_W-1:0] r2_victim_q;
  logic                             r2_post_q;
  logic           [EVICT_IDX_W-1:0] r2_slot_q;
  logic                             r2_hand_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_valid_q) begin
      r2_release_q <= r1_release;
      r2_yield_q   <= r1_yield;
      r2_entry_q   <= r1_entry;
      r2_result_q  <= r1_result;
      r2_fields_q  <= r1_victim ? '0 : r1_q.fields;
      r2_post_q    <= r1_victim;
      r2_slot_q    <= EVICT_IDX_W'(r1_q.agent.index - AGENT_IDX_W'(TC_EVICT_AGENT_BASE));
      r2_engine_q  <= RQE_IDX_W'(r1_q.agent.index);
      r2_victim_q  <= r1_q.addr;
    end
  end

  assign acq_result_o = r2_result_q;
  assign acq_fields_o = r2_fields_q;
  assign acq_engine_o = r2_engine_q;
  assign acq_vec_o = (r2_valid_q && !r2_release_q) ? (N'(1) << r2_entry_q) : '0;
  assign rel_done_vec_o = (r2_valid_q && r2_release_q) ? (N'(1) << r2_entry_q) : '0;

  // A finished or refused head hands the line to the next entry of its
  // queue. An entry that gave its line back to another socket stays the head.
  assign r2_hand_on = r2_valid_q && ((r2_release_q && !r2_yield_q)
                                     || (!r2_release_q && (r2_result_q == ACQ_REFUSE)));

  // ===========================================================================
  // Line queues
  // ===========================================================================

  // Every entry of a line waits behind the one that arrived before it, and
  // only the first may acquire. A new entry is linked a cycle after it is
  // taken, behind the last queued entry of its line, so the 192-way compare
  // has a stage of its own. Links are made one a cycle in intake order, so a
  // request taken in the cycle after one of the same line finds it.
  logic [          N-1:0][IDX_W-1:0] next_q;
  logic [          N-1:0]            has_next_q;
  logic [      PAD_N-1:0][IDX_W-1:0] next_pad;
  logic [      PAD_N-1:0]            has_next_pad;

  assign next_pad     = (PAD_N * IDX_W)'(next_q);
  assign has_next_pad = PAD_N'(has_next_q);
  logic [          N-1:0]            queued_q;
  logic [          N-1:0]            last_q;
  logic [          N-1:0]            link_match;
  logic [          N-1:0]            hand_vec;
  logic [      IDX_W-1:0]            hand_next;
  logic                              link_valid_q;
  logic [      IDX_W-1:0]            link_entry_q;
  logic [LINE_ADDR_W-1:0]            link_addr_q;
  logic                              link_behind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      link_entry_q <= alloc_entry_i;
      link_addr_q  <= alloc_addr_i;
    end
  end

  // An entry that hands on in the link cycle has left its queue
  assign hand_vec = r2_hand_on ? (N'(1) << r2_entry_q) : '0;

  for (genvar e = 0; e < N; e++) begin : g_link
    assign link_match[e] = link_valid_q && queued_q[e] && last_q[e] && !hand_vec[e]
                           && (addr_i[e] == link_addr_q);
  end

  assign link_behind = (link_match != '0);
  assign head_vec_o  = (link_valid_q && !link_behind) ? (N'(1) << link_entry_q) : '0;

  assign hand_next     = next_pad[r2_entry_q];
  assign wake_vec_o    = (r2_hand_on && has_next_pad[r2_entry_q]) ? (N'(1) << hand_next) : '0;
  assign inherit_vec_o = inherit_i ? wake_vec_o : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_next_q <= '0;
      queued_q   <= '0;
      last_q     <= '0;
    end else begin
      for (int e = 0; e < N; e++) begin
        if (link_match[e]) begin
          has_next_q[e] <= 1'b1;
          last_q[e]     <= 1'b0;
        end
        if (hand_vec[e]) begin
          has_next_q[e] <= 1'b0;
          queued_q[e]   <= 1'b0;
          last_q[e]     <= 1'b0;
        end
      end
      if (link_valid_q) begin
        queued_q[link_entry_q] <= 1'b1;
        last_q[link_entry_q]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < N; e++) begin
      if (link_match[e]) begin
        next_q[e] <= link_entry_q;
      end
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_entry_o = link_entry_q;
  assign link_addr_o  = link_addr_q;

  assign done_valid_o = r2_valid_q && r2_release_q;
  assign done_entry_o = TRK_IDX_W'(r2_entry_q);

  assign next_o = next_q;
  assign has_next_o = has_next_q;
  assign hand_on_o = r2_hand_on;
  assign hand_entry_o = r2_entry_q;

  // A victim that finds no slot is not owed by the fill. Its set stays over
  // the limit with no eviction bound, so the token cache posts it again.
  assign victim_valid_o  = r2_valid_q && !r2_release_q && ((r2_result_q == ACQ_FULL) || r2_post_q);
  assign victim_wait_o   = (r2_result_q == ACQ_FULL);
  assign victim_addr_o   = r2_victim_q;
  assign acq_slot_busy_o = evict_busy_i[r2_slot_q];

  logic unused_acquire;

  assign unused_acquire = ^{r1_q.state, r1_q.way};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tc_req_hold, tc_req_valid_o && !tc_req_ready_i |=> tc_req_valid_o && $stable
                             (tc_req_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_release_status, r1_valid_q && r1_release,
                 (r1_q.status == TRS_OK) || (r1_q.status == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_inherit_wakes, inherit_i, wake_vec_o != '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_last, link_valid_q, $onehot0(link_match), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_link_new, link_valid_q, !queued_q[link_entry_q], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_hand_queued, r2_hand_on, queued_q[r2_entry_q], clk_i, rst_ni)
  // Only the first entry of a line binds it, so no acquire meets another
  // miss entry
  `TSY_ASSERT_IF(a_busy_not_miss, r1_valid_q && !r1_release && (r1_q.status == TRS_BUSY),
                 !((r1_q.agent.kind == AGK_TRACKER) && (32'(r1_q.agent.index) < N)), clk_i,
                 rst_ni)
  `TSY_COVER(c_link_behind, link_valid_q && link_behind, clk_i, rst_ni)
  `TSY_COVER(c_link_back_to_back, link_valid_q && alloc_i && (alloc_addr_i == link_addr_q), clk_i,
             rst_ni)
  `TSY_COVER(c_chain_wake, wake_vec_o != '0, clk_i, rst_ni)
  `TSY_COVER(c_set_full, victim_valid_o && victim_wait_o, clk_i, rst_ni)
  `TSY_COVER(c_fill_victim, victim_valid_o && !victim_wait_o && !r2_release_q, clk_i, rst_ni)
  `TSY_COVER(c_evicting_ended, (acq_vec_o != '0) && (r2_result_q == ACQ_EVICTING)
             && !acq_slot_busy_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_release_own_line, r1_valid_q && r1_release, r1_q.addr == addr_i[r1_entry],
                 clk_i, rst_ni)

endmodule
