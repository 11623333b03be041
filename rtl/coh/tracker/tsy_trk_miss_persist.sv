// =============================================================================
// tsy_trk_miss_persist.sv : persistent requests of the miss path
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_persist
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
#(
    localparam int unsigned N     = TRK_MISS_ENTRIES,
    localparam int unsigned IDX_W = TRK_MISS_IDX_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,

    // New request, looked up from the intake
    input  logic                   alloc_i,
    input  logic [      IDX_W-1:0] alloc_entry_i,
    input  logic [LINE_ADDR_W-1:0] alloc_addr_i,
    output logic                   alloc_lookup_o,

    // Capacity evictions, looked up ahead of the entries
    input  logic                   evict_lookup_valid_i,
    output logic                   evict_lookup_take_o,
    input  logic [LINE_ADDR_W-1:0] evict_lookup_addr_i,
    output logic                   evict_lookup_answer_o,

    // Entry status
    input logic               [N-1:0][LINE_ADDR_W-1:0] addr_i,
    input logic               [N-1:0]                  write_kind_i,
    input logic               [N-1:0]                  want_lookup_i,
    input logic               [N-1:0]                  want_query_i,
    input logic               [N-1:0]                  want_kick_i,
    input tsy_trk_lookup_ev_t [N-1:0]                  kick_i,
    input logic               [N-1:0]                  decide_i,

    // Line queues
    input logic                              link_valid_i,
    input logic [      IDX_W-1:0]            link_entry_i,
    input logic [LINE_ADDR_W-1:0]            link_addr_i,
    input logic [          N-1:0]            has_next_i,
    input logic [          N-1:0][IDX_W-1:0] next_i,
    input logic                              hand_on_i,
    input logic [      IDX_W-1:0]            hand_entry_i,

    // Entry events
    output logic               [        N-1:0] lookup_take_o,
    output logic               [        N-1:0] lookup_vec_o,
    output tsy_trk_lookup_ev_t                 lookup_o,
    output logic               [        N-1:0] query_take_o,
    output logic               [        N-1:0] query_vec_o,
    output tsy_trk_query_ev_t                  query_o,
    output logic               [        N-1:0] kick_take_o,
    output logic                               inherit_o,
    output logic               [RSV_IDX_W-1:0] inherit_rsv_o,
    output logic               [RSV_COUNT-1:0] rsv_free_o,
    output logic               [        N-1:0] yield_vec_o,

    // Slots of the persistent table
    output logic                   pact_valid_o,
    input  logic                   pact_ready_i,
    output logic                   pact_write_o,
    output logic [LINE_ADDR_W-1:0] pact_addr_o,
    input  logic [    PSLOT_W-1:0] pact_slot_i,

    output logic               pdeact_valid_o,
    input  logic               pdeact_ready_i,
    output logic [PSLOT_W-1:0] pdeact_slot_o,

    // Marked check and line lookup
    output logic                   query_valid_o,
    input  logic                   query_ready_i,
    output logic [LINE_ADDR_W-1:0] query_addr_o,
    input  logic                   query_result_valid_i,
    input  logic                   query_marked_i,

    output logic                   lookup_valid_o,
    input  logic                   lookup_ready_i,
    output logic [LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic                   lookup_result_valid_i,
    input  logic                   lookup_active_i,
    input  logic [   SOCKET_W-1:0] lookup_socket_i,
    input  logic [    PSLOT_W-1:0] lookup_slot_i,
    input  logic                   lookup_write_i,

    // Yields from the request engine, kicks to it
    input  logic                      yield_valid_i,
    output logic                      yield_ready_o,
    input  logic [TRK_MISS_IDX_W-1:0] yield_entry_i,
    input  logic [   LINE_ADDR_W-1:0] yield_addr_i,

    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    output logic escalation_o,
    output logic idle_o
);

  localparam int unsigned QUERY_EV_W = $bits(tsy_trk_query_ev_t);
  localparam int unsigned FIFO_CNT_W = $clog2(TABLE_INFLIGHT + 1);

  // Order mark of an eviction lookup, one past the last entry
  localparam logic [IDX_W-1:0] EVICT_MARK = IDX_W'(N);

  localparam int unsigned PAD_N = 2 ** IDX_W;

  // Reads at an index past the last entry give zero, so that no index value
  // leaves the result unknown
  logic               [PAD_N-1:0][LINE_ADDR_W-1:0] addr_pad;
  logic               [PAD_N-1:0]                  write_kind_pad;
  tsy_trk_lookup_ev_t [PAD_N-1:0]                  kick_pad;
  logic               [PAD_N-1:0]                  decide_pad;
  logic               [PAD_N-1:0]                  has_next_pad;
  logic               [PAD_N-1:0][      IDX_W-1:0] next_pad;

  assign addr_pad       = (PAD_N * LINE_ADDR_W)'(addr_i);
  assign write_kind_pad = PAD_N'(write_kind_i);
  assign kick_pad       = (PAD_N * $bits(tsy_trk_lookup_ev_t))'(kick_i);
  assign decide_pad     = PAD_N'(decide_i);
  assign has_next_pad   = PAD_N'(has_next_i);
  assign next_pad       = (PAD_N * IDX_W)'(next_i);

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  logic                                 lk_sel_valid;
  logic               [      IDX_W-1:0] lk_sel_idx;
  logic                                 lk_sel_advance;
  logic                                 lk_out_valid_q;
  logic               [LINE_ADDR_W-1:0] lk_out_addr_q;
  logic                                 lk_push_ready;
  logic                                 lk_pop_valid;
  logic               [      IDX_W-1:0] lk_pop_entry;
  logic               [ FIFO_CNT_W-1:0] lk_count;
  logic                                 lk_res_valid_q;
  logic               [      IDX_W-1:0] lk_res_entry_q;
  tsy_trk_lookup_ev_t                   lk_res_q;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_lookup_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_lookup_i),
      .take_o       (lookup_take_o),
      .sel_valid_o  (lk_sel_valid),
      .sel_idx_o    (lk_sel_idx),
      .sel_advance_i(lk_sel_advance)
  );

  // A new request is looked up in the cycle it takes its entry, ahead of the
  // picked entries, so its answer comes before its first acquire does. When
  // the output is held, the entry asks through the pick instead.
  logic             lk_load_open;
  logic [IDX_W-1:0] lk_load_entry;

  assign lk_load_open        = (!lk_out_valid_q || lookup_ready_i) && lk_push_ready;
  assign alloc_lookup_o      = alloc_i && lk_load_open;
  assign evict_lookup_take_o = evict_lookup_valid_i && lk_load_open && !alloc_i;
  assign lk_sel_advance      = lk_sel_valid && lk_load_open && !alloc_i && !evict_lookup_valid_i;

  always_comb begin
    if (alloc_lookup_o) begin
      lk_load_entry = alloc_entry_i;
    end else if (evict_lookup_take_o) begin
      lk_load_entry = EVICT_MARK;
    end else begin
      lk_load_entry = lk_sel_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_out_valid_q <= 1'b0;
    end else if (lk_sel_advance || alloc_lookup_o || evict_lookup_take_o) begin
      lk_out_valid_q <= 1'b1;
    end else if (lookup_ready_i) begin
      lk_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_lookup_o) begin
      lk_out_addr_q <= alloc_addr_i;
    end else if (evict_lookup_take_o) begin
      lk_out_addr_q <= evict_lookup_addr_i;
    end else if (lk_sel_advance) begin
      lk_out_addr_q <= addr_pad[lk_sel_idx];
    end
  end

  assign lookup_valid_o = lk_out_valid_q;
  assign lookup_addr_o  = lk_out_addr_q;

  // Entries in request order, popped by the answers
  tsy_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(TABLE_INFLIGHT)
  ) u_lookup_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lk_sel_advance || alloc_lookup_o || evict_lookup_take_o),
      .push_ready_o(lk_push_ready),
      .push_data_i (lk_load_entry),
      .pop_valid_o (lk_pop_valid),
      .pop_ready_i (lookup_result_valid_i),
      .pop_data_o  (lk_pop_entry),
      .count_o     (lk_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_res_valid_q <= 1'b0;
    end else begin
      lk_res_valid_q <= lookup_result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_result_valid_i) begin
      lk_res_entry_q  <= lk_pop_entry;
      lk_res_q.active <= lookup_active_i;
      lk_res_q.other  <= lookup_active_i && (lookup_socket_i != socket_id_i);
      lk_res_q.socket <= lookup_socket_i;
      lk_res_q.slot   <= lookup_slot_i;
      lk_res_q.write  <= lookup_write_i;
    end
  end

  assign lookup_vec_o = (lk_res_valid_q && (lk_res_entry_q != EVICT_MARK)) ? (N'(1) << lk_res_entry_q)
                                                                          : '0;
  assign evict_lookup_answer_o = lk_res_valid_q && (lk_res_entry_q == EVICT_MARK);
  assign lookup_o = lk_res_q;

  // ===========================================================================
  // Reservations
  // ===========================================================================

  tsy_trk_rsv_e [RSV_COUNT-1:0] rsv_state_d, rsv_state_q;
  logic [RSV_COUNT-1:0][LINE_ADDR_W-1:0] rsv_addr_d, rsv_addr_q;
  logic [RSV_COUNT-1:0][IDX_W-1:0] rsv_owner_d, rsv_owner_q;
  logic [RSV_COUNT-1:0] rsv_write_d, rsv_write_q;
  logic [RSV_COUNT-1:0][PSLOT_W-1:0] rsv_slot_d, rsv_slot_q;
  logic [RSV_COUNT-1:0] rsv_finish_d, rsv_finish_q;
  logic [RSV_COUNT-1:0] rsv_captured_d, rsv_captured_q;
  logic [RSV_COUNT-1:0] rsv_free_d, rsv_free_q;

  // Entries queued on a line after its reservation's owner had what it
  // needed, which that reservation does not serve
  logic [N-1:0] late_q;
  logic [N-1:0][RSV_IDX_W-1:0] late_rsv_q;
  logic [PAD_N-1:0] late_pad;
  logic [PAD_N-1:0][RSV_IDX_W-1:0] late_rsv_pad;

  assign late_pad     = PAD_N'(late_q);
  assign late_rsv_pad = (PAD_N * RSV_IDX_W)'(late_rsv_q);

  // ===========================================================================
  // Marked checks
  // ===========================================================================

  logic                                     qr_sel_valid;
  logic              [           IDX_W-1:0] qr_sel_idx;
  logic                                     qr_sel_advance;
  logic              [     LINE_ADDR_W-1:0] qr_sel_addr;
  logic              [       RSV_COUNT-1:0] qr_hit;
  logic              [       RSV_COUNT-1:0] qr_free;
  logic              [       RSV_IDX_W-1:0] qr_hit_idx;
  logic              [       RSV_IDX_W-1:0] qr_free_idx;
  tsy_trk_query_ev_t                        qr_ev;
  logic                                     qr_alloc;
  logic                                     qr_out_valid_q;
  logic              [     LINE_ADDR_W-1:0] qr_out_addr_q;
  logic                                     qr_push_ready;
  logic                                     qr_pop_valid;
  logic              [IDX_W+QUERY_EV_W-1:0] qr_pop;
  logic              [      FIFO_CNT_W-1:0] qr_count;
  logic                                     qr_res_valid_q;
  logic              [           IDX_W-1:0] qr_res_entry_q;
  tsy_trk_query_ev_t                        qr_res_q;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_query_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_query_i),
      .take_o       (query_take_o),
      .sel_valid_o  (qr_sel_valid),
      .sel_idx_o    (qr_sel_idx),
      .sel_advance_i(qr_sel_advance)
  );

  assign qr_sel_advance = qr_sel_valid && (!qr_out_valid_q || query_ready_i) && qr_push_ready;
  assign qr_sel_addr    = addr_pad[qr_sel_idx];

  // A line has one reservation at most. The first entry of a line to ask
  // takes a free one. An entry that asks while the reservation of its line
  // is still being given back rides on it, unless it is a write and the
  // reservation a read, which it waits out as a marked line.
  always_comb begin
    qr_hit      = '0;
    qr_free     = '0;
    qr_hit_idx  = '0;
    qr_free_idx = '0;
    for (int r = 0; r < RSV_COUNT; r++) begin
      qr_hit[r]  = (rsv_state_q[r] != RSV_FREE) && (rsv_addr_q[r] == qr_sel_addr);
      qr_free[r] = (rsv_state_q[r] == RSV_FREE);
    end
    for (int r = RSV_COUNT - 1; r >= 0; r--) begin
      if (qr_hit[r]) begin
        qr_hit_idx = RSV_IDX_W'(r);
      end
      if (qr_free[r]) begin
        qr_free_idx = RSV_IDX_W'(r);
      end
    end
  end

  always_comb begin
    qr_ev.marked  = 1'b0;
    qr_ev.owner   = 1'b0;
    qr_ev.rider   = 1'b0;
    qr_ev.rsv     = qr_hit_idx;
    qr_alloc      = 1'b0;
    if (qr_hit != '0) begin
      qr_ev.owner = (rsv_owner_q[qr_hit_idx] == qr_sel_idx);
      qr_ev.rider = !qr_ev.owner && (rsv_write_q[qr_hit_idx] || !write_kind_pad[qr_sel_idx]);
    end else if (qr_free != '0) begin
      qr_ev.owner = 1'b1;
      qr_ev.rsv   = qr_free_idx;
      qr_alloc    = qr_sel_advance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qr_out_valid_q <= 1'b0;
    end else if (qr_sel_advance) begin
      qr_out_valid_q <= 1'b1;
    end else if (query_ready_i) begin
      qr_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qr_sel_advance) begin
      qr_out_addr_q <= qr_sel_addr;
    end
  end

  assign query_valid_o = qr_out_valid_q;
  assign query_addr_o  = qr_out_addr_q;

  tsy_fifo #(
      .WIDTH(IDX_W + QUERY_EV_W),
      .DEPTH(TABLE_INFLIGHT)
  ) u_query_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(qr_sel_advance),
      .push_ready_o(qr_push_ready),
      .push_data_i ({qr_sel_idx, qr_ev}),
      .pop_valid_o (qr_pop_valid),
      .pop_ready_i (query_result_valid_i),
      .pop_data_o  (qr_pop),
      .count_o     (qr_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qr_res_valid_q <= 1'b0;
    end else begin
      qr_res_valid_q <= query_result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_result_valid_i) begin
      {qr_res_entry_q, qr_res_q} <= qr_pop;
      qr_res_q.marked <= query_marked_i;
    end
  end

  assign query_vec_o = qr_res_valid_q ? (N'(1) << qr_res_entry_q) : '0;
  assign query_o     = qr_res_q;

  // ===========================================================================
  // Activates and deactivates
  // ===========================================================================

  logic                 pact_valid_q;
  logic [RSV_IDX_W-1:0] pact_rsv_q;
  logic                 pact_load;
  logic [RSV_IDX_W-1:0] pact_pick;
  logic                 pact_accept;
  logic                 pdeact_valid_q;
  logic [RSV_IDX_W-1:0] pdeact_rsv_q;
  logic                 pdeact_load;
  logic [RSV_IDX_W-1:0] pdeact_pick;
  logic                 pdeact_accept;
  logic                 escalation_q;

  // One message of each kind in flight, taken lowest reservation first
  always_comb begin
    pact_load   = 1'b0;
    pact_pick   = '0;
    pdeact_load = 1'b0;
    pdeact_pick = '0;
    for (int r = RSV_COUNT - 1; r >= 0; r--) begin
      if (rsv_state_q[r] == RSV_PACT) begin
        pact_load = !pact_valid_q;
        pact_pick = RSV_IDX_W'(r);
      end
      if (rsv_state_q[r] == RSV_DEACT) begin
        pdeact_load = !pdeact_valid_q;
        pdeact_pick = RSV_IDX_W'(r);
      end
    end
  end

  assign pact_accept   = pact_valid_q && pact_ready_i;
  assign pdeact_accept = pdeact_valid_q && pdeact_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pact_valid_q   <= 1'b0;
      pdeact_valid_q <= 1'b0;
      escalation_q   <= 1'b0;
    end else begin
      if (pact_load) begin
        pact_valid_q <= 1'b1;
      end else if (pact_accept) begin
        pact_valid_q <= 1'b0;
      end
      if (pdeact_load) begin
        pdeact_valid_q <= 1'b1;
      end else if (pdeact_accept) begin
        pdeact_valid_q <= 1'b0;
      end
      escalation_q <= pact_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pact_load) begin
      pact_rsv_q <= pact_pick;
    end
    if (pdeact_load) begin
      pdeact_rsv_q <= pdeact_pick;
    end
  end

  assign pact_valid_o   = pact_valid_q;
  assign pact_write_o   = rsv_write_q[pact_rsv_q];
  assign pact_addr_o    = rsv_addr_q[pact_rsv_q];
  assign pdeact_valid_o = pdeact_valid_q;
  assign pdeact_slot_o  = rsv_slot_q[pdeact_rsv_q];
  assign escalation_o   = escalation_q;

  // ===========================================================================
  // Reservation updates
  // ===========================================================================

  logic [IDX_W-1:0] hand_next;
  logic             hand_next_write;
  logic             hand_next_late;

  assign hand_next       = next_pad[hand_entry_i];
  assign hand_next_write = write_kind_pad[hand_next];
  assign hand_next_late  = late_pad[hand_next];

  always_comb begin
    rsv_state_d      = rsv_state_q;
    rsv_addr_d       = rsv_addr_q;
    rsv_owner_d      = rsv_owner_q;
    rsv_write_d      = rsv_write_q;
    rsv_slot_d       = rsv_slot_q;
    rsv_finish_d     = rsv_finish_q;
    rsv_captured_d   = rsv_captured_q;
    rsv_free_d       = '0;
    inherit_o        = 1'b0;
    inherit_rsv_o    = '0;

    for (int r = 0; r < RSV_COUNT; r++) begin
      // Taken by a marked check
      if (qr_alloc && (qr_free_idx == RSV_IDX_W'(r))) begin
        rsv_state_d[r]    = RSV_HELD;
        rsv_addr_d[r]     = qr_sel_addr;
        rsv_owner_d[r]    = qr_sel_idx;
        rsv_write_d[r]    = write_kind_pad[qr_sel_idx];
        rsv_finish_d[r]   = 1'b0;
        rsv_captured_d[r] = 1'b0;
      end

      // No marked entry left for the owner's line
      if (qr_res_valid_q && qr_res_q.owner && !qr_res_q.marked && (qr_res_q.rsv == RSV_IDX_W'(r))
          && (rsv_state_q[r] == RSV_HELD) && (rsv_owner_q[r] == qr_res_entry_q)) begin
        rsv_state_d[r] = RSV_PACT;
      end

      // Table messages
      if (pact_load && (pact_pick == RSV_IDX_W'(r))) begin
        rsv_state_d[r] = RSV_PACT_OUT;
      end
      if (pact_accept && (pact_rsv_q == RSV_IDX_W'(r))) begin
        rsv_state_d[r] = rsv_finish_q[r] ? RSV_DEACT : RSV_ACTIVE;
        rsv_slot_d[r]  = pact_slot_i;
      end
      if (pdeact_load && (pdeact_pick == RSV_IDX_W'(r))) begin
        rsv_state_d[r] = RSV_DEACT_OUT;
      end
      if (pdeact_accept && (pdeact_rsv_q == RSV_IDX_W'(r))) begin
        rsv_state_d[r] = RSV_FREE;
        rsv_free_d[r]  = 1'b1;
      end

      // The local requests queued when the owner has what it needs are served
      // under the same slot
      if (!rsv_captured_q[r] && decide_pad[rsv_owner_q[r]]
          && ((rsv_state_q[r] == RSV_PACT) || (rsv_state_q[r] == RSV_PACT_OUT)
              || (rsv_state_q[r] == RSV_ACTIVE))) begin
        rsv_captured_d[r] = 1'b1;
      end

      // The owner unbound for good: pass the slot on to the next entry of the
      // line, or give it back. A write cannot finish under a read slot, so it
      // ends the served queue, and nothing behind it is served ahead of it.
      if (hand_on_i && (rsv_state_q[r] != RSV_FREE) && (rsv_owner_q[r] == hand_entry_i)) begin
        if (rsv_captured_q[r] && has_next_pad[hand_entry_i]
            && !(hand_next_late && (late_rsv_pad[hand_next] == RSV_IDX_W'(r)))
            && (rsv_write_q[r] || !hand_next_write)) begin
          rsv_owner_d[r] = hand_next;
          inherit_o      = 1'b1;
          inherit_rsv_o  = RSV_IDX_W'(r);
        end else begin
          unique case (rsv_state_q[r])
            RSV_HELD: begin
              rsv_state_d[r] = RSV_FREE;
              rsv_free_d[r]  = 1'b1;
            end
            RSV_PACT: begin
              // A pact loaded in this cycle must still be deactivated
              if (pact_load && (pact_pick == RSV_IDX_W'(r))) begin
                rsv_finish_d[r] = 1'b1;
              end else begin
                rsv_state_d[r] = RSV_FREE;
                rsv_free_d[r]  = 1'b1;
              end
            end
            RSV_PACT_OUT: begin
              rsv_finish_d[r] = 1'b1;
              if (pact_accept) begin
                rsv_state_d[r] = RSV_DEACT;
              end
            end
            RSV_ACTIVE: begin
              rsv_state_d[r] = RSV_DEACT;
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < RSV_COUNT; r++) begin
        rsv_state_q[r] <= RSV_FREE;
      end
      rsv_finish_q   <= '0;
      rsv_captured_q <= '0;
      rsv_free_q     <= '0;
    end else begin
      rsv_state_q    <= rsv_state_d;
      rsv_finish_q   <= rsv_finish_d;
      rsv_captured_q <= rsv_captured_d;
      rsv_free_q     <= rsv_free_d;
    end
  end

  always_ff @(posedge clk_i) begin
    rsv_addr_q       <= rsv_addr_d;
    rsv_owner_q      <= rsv_owner_d;
    rsv_write_q      <= rsv_write_d;
    rsv_slot_q       <= rsv_slot_d;
  end

  assign rsv_free_o = rsv_free_q;

  // An entry is late for a reservation whose owner has decided its grant when
  // the entry is linked, until that reservation ends
  logic [RSV_COUNT-1:0] link_late;
  logic [RSV_IDX_W-1:0] link_late_rsv;

  always_comb begin
    link_late_rsv = '0;
    for (int r = 0; r < RSV_COUNT; r++) begin
      link_late[r] = (rsv_state_q[r] != RSV_FREE) && rsv_captured_q[r] && !rsv_free_d[r]
                     && (rsv_addr_q[r] == link_addr_i);
    end
    for (int r = RSV_COUNT - 1; r >= 0; r--) begin
      if (link_late[r]) begin
        link_late_rsv = RSV_IDX_W'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      for (int e = 0; e < N; e++) begin
        if (late_q[e] && rsv_free_d[late_rsv_q[e]]) begin
          late_q[e] <= 1'b0;
        end
      end
      if (link_valid_i) begin
        late_q[link_entry_i] <= (link_late != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid_i) begin
      late_rsv_q[link_entry_i] <= link_late_rsv;
    end
  end

  // ===========================================================================
  // Yields
  // ===========================================================================

  logic                   yd_valid_q;
  logic [      IDX_W-1:0] yd_entry_q;
  logic [LINE_ADDR_W-1:0] yd_addr_q;
  logic                   yd_match;

  assign yield_ready_o = run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yd_valid_q <= 1'b0;
    end else begin
      yd_valid_q <= yield_valid_i && yield_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (yield_valid_i && yield_ready_o) begin
      yd_entry_q <= yield_entry_i;
      yd_addr_q  <= yield_addr_i;
    end
  end

  // A yield for another line is stale and ignored
  assign yd_match    = yd_valid_q && (32'(yd_entry_q) < N) && (addr_pad[yd_entry_q] == yd_addr_q);
  assign yield_vec_o = yd_match ? (N'(1) << yd_entry_q) : '0;

  // ===========================================================================
  // Kicks
  // ===========================================================================

  logic                           kk_sel_valid;
  logic               [IDX_W-1:0] kk_sel_idx;
  logic                           kk_sel_advance;
  logic                           kk_out_valid_q;
  tsy_ptable_action_t             kk_out_q;

  tsy_trk_miss_pick #(
      .N(N)
  ) u_kick_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .want_i       (want_kick_i),
      .take_o       (kick_take_o),
      .sel_valid_o  (kk_sel_valid),
      .sel_idx_o    (kk_sel_idx),
      .sel_advance_i(kk_sel_advance)
  );

  assign kk_sel_advance = kk_sel_valid && (!kk_out_valid_q || kick_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kk_out_valid_q <= 1'b0;
    end else if (kk_sel_advance) begin
      kk_out_valid_q <= 1'b1;
    end else if (kick_ready_i) begin
      kk_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kk_sel_advance) begin
      kk_out_q.addr   <= addr_pad[kk_sel_idx];
      kk_out_q.active <= 1'b1;
      kk_out_q.socket <= kick_pad[kk_sel_idx].socket;
      kk_out_q.slot   <= kick_pad[kk_sel_idx].slot;
      kk_out_q.write  <= kick_pad[kk_sel_idx].write;
    end
  end

  assign kick_valid_o = kk_out_valid_q;
  assign kick_o       = kk_out_q;

  // ===========================================================================
  // Quiesce
  // ===========================================================================

  logic rsv_idle;

  always_comb begin
    rsv_idle = 1'b1;
    for (int r = 0; r < RSV_COUNT; r++) begin
      if (rsv_state_q[r] != RSV_FREE) begin
        rsv_idle = 1'b0;
      end
    end
  end

  assign idle_o = rsv_idle && !lk_out_valid_q && !lk_pop_valid && !lk_res_valid_q
                  && !qr_out_valid_q && !qr_pop_valid && !qr_res_valid_q && !kk_out_valid_q
                  && !yd_valid_q;

  logic unused_persist;

  assign unused_persist = ^{lk_count, qr_count, kick_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_pact_hold, pact_valid_o && !pact_ready_i |=> pact_valid_o && $stable
                           ({pact_write_o, pact_addr_o}), clk_i, rst_ni)
  `TSY_ASSERT(a_pdeact_hold, pdeact_valid_o && !pdeact_ready_i |=> pdeact_valid_o && $stable
                             (pdeact_slot_o), clk_i, rst_ni)
  `TSY_ASSERT(a_query_hold, query_valid_o && !query_ready_i |=> query_valid_o && $stable
                            (query_addr_o), clk_i, rst_ni)
  `TSY_ASSERT(a_lookup_hold, lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable
                             (lookup_addr_o), clk_i, rst_ni)
  `TSY_ASSERT(a_kick_hold, kick_valid_o && !kick_ready_i |=> kick_valid_o && $stable(kick_o),
              clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_answer_expected, lookup_result_valid_i, lk_pop_valid, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_query_answer_expected, query_result_valid_i, qr_pop_valid, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_pact_slot, pact_accept, pact_slot_i < PSLOT_W'(PT_SLOTS), clk_i, rst_ni)
  for (genvar a = 0; a < RSV_COUNT; a++) begin : g_rsv_lines
    for (genvar b = a + 1; b < RSV_COUNT; b++) begin : g_pair
      `TSY_ASSERT(a_one_rsv_a_line,
                  (rsv_state_q[a] == RSV_FREE) || (rsv_state_q[b] == RSV_FREE)
                  || (rsv_addr_q[a] != rsv_addr_q[b]),
                  clk_i, rst_ni)
    end
  end
  `TSY_ASSERT_KNOWN(a_valid_known, {pact_valid_o, pdeact_valid_o, query_valid_o, lookup_valid_o,
                                    kick_valid_o, yield_ready_o}, clk_i, rst_ni)
  `TSY_COVER(c_inherit, inherit_o, clk_i, rst_ni)
  `TSY_COVER(c_rider, qr_sel_advance && qr_ev.rider, clk_i, rst_ni)
  `TSY_COVER(c_no_reservation, qr_sel_advance && !qr_ev.owner && !qr_ev.rider, clk_i, rst_ni)

endmodule
