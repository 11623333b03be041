// =============================================================================
// tsy_trk_miss_evict.sv : token cache capacity evictions
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_evict
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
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

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Victims named by fills, woken at the end when their set was full
    input  logic                   post_valid_i,
    input  logic                   post_wait_i,
    input  logic [LINE_ADDR_W-1:0] post_addr_i,
    input  logic [      IDX_W-1:0] post_entry_i,
    output logic                   post_taken_o,

    // Victims of sets over their limit, posted again by the token cache
    input logic                   repost_valid_i,
    input logic [LINE_ADDR_W-1:0] repost_addr_i,

    // Fills woken when their eviction ends
    output logic [N-1:0] wake_vec_o,

    // Slots in use, and the slots that ended in the last cycle
    output logic [EVICT_SLOTS-1:0] busy_vec_o,
    output logic [EVICT_SLOTS-1:0] end_vec_o,
    output logic                   freed_o,

    // Token cache port TC_PORT_COPIES, shared with the copies slots
    output logic        tc_req_valid_o,
    input  logic        tc_req_ready_i,
    output tsy_tc_req_t tc_req_o,
    input  logic        tc_rsp_valid_i,
    input  tsy_tc_rsp_t tc_rsp_i,

    // Persistent table lookup
    output logic                                 lookup_valid_o,
    input  logic                                 lookup_take_i,
    output logic               [LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic                                 lookup_answer_i,
    input  tsy_trk_lookup_ev_t                   lookup_i,

    // Invalidation of the local copies
    output logic              snoop_valid_o,
    input  logic              snoop_ready_i,
    output tsy_mesh_snp_req_t snoop_o,

    input logic                   snoop_done_valid_i,
    input logic [EVICT_IDX_W-1:0] snoop_done_slot_i,
    input logic                   snoop_done_has_data_i,
    input logic                   snoop_done_dirty_i,
    input logic                   snoop_done_poison_i,
    input logic [     LINE_W-1:0] snoop_done_data_i,

    // Tokens sent home on CLS_WB, or to a persistent requester on CLS_RSP
    output logic     home_valid_o,
    input  logic     home_ready_i,
    output tsy_pkt_t home_o,

    output logic     peer_valid_o,
    input  logic     peer_ready_i,
    output tsy_pkt_t peer_o,

    output logic idle_o
);

  localparam int unsigned S = EVICT_SLOTS;
  localparam int unsigned LOOKUP_DEPTH = TABLE_INFLIGHT + 1;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  tsy_trk_evict_phase_e [S-1:0] phase_d, phase_q;

  logic               [S-1:0][LINE_ADDR_W-1:0] addr_q;
  logic               [S-1:0][      IDX_W-1:0] waiter_q;
  logic               [S-1:0]                  waiter_valid_q;
  tsy_tc_fields_t     [S-1:0]                  fields_q;
  tsy_tc_fields_t     [S-1:0]                  release_q;
  tsy_trk_lookup_ev_t [S-1:0]                  peer_q;

  logic [S-1:0] lookup_want_d, lookup_want_q;
  logic [S-1:0] lookup_done_d, lookup_done_q;
  logic [          S-1:0]              data_valid_q;
  logic [          S-1:0]              data_dirty_q;
  logic [          S-1:0]              data_poison_q;

  // Split of the tokens between the persistent requester and the home
  logic [          S-1:0][TOKEN_W-1:0] peer_tokens_q;
  logic [          S-1:0]              peer_owner_q;
  logic [          S-1:0][TOKEN_W-1:0] home_tokens_q;
  logic [          S-1:0]              home_owner_q;
  logic [          S-1:0]              home_send_q;

  // ===========================================================================
  // Posts
  // ===========================================================================

  logic [          S-1:0]              free_vec;
  logic [          S-1:0]              same_line;
  logic [          S-1:0]              repost_same_line;
  logic [          S-1:0]              post_onehot;
  logic [EVICT_IDX_W-1:0]              post_slot;
  logic                                repost_q;
  logic [LINE_ADDR_W-1:0]              repost_addr_q;
  logic                                repost_taken;
  logic                                slot_taken;
  logic [          S-1:0]              posted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repost_q <= 1'b0;
    end else begin
      repost_q <= repost_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (repost_valid_i) begin
      repost_addr_q <= repost_addr_i;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      free_vec[s]         = (phase_q[s] == EPH_FREE);
      same_line[s]        = !free_vec[s] && (addr_q[s] == post_addr_i);
      repost_same_line[s] = !free_vec[s] && (addr_q[s] == repost_addr_q);
    end
  end

  assign post_onehot = free_vec & ~(free_vec - 1'b1);

  always_comb begin
    post_slot = '0;
    for (int unsigned s = 0; s < S; s++) begin
      if (post_onehot[s]) begin
        post_slot = EVICT_IDX_W'(s);
      end
    end
  end

  // A victim already under eviction is not taken twice. A fill's post goes
  // ahead of a post from the token cache, which is dropped when it loses or
  // finds every slot busy, because its set posts again at its next operation.
  // A waiting fill whose post is refused is woken by the next slot that frees.
  assign post_taken_o = post_valid_i && (free_vec != '0) && (same_line == '0);
  assign repost_taken = repost_q && !post_valid_i && (free_vec != '0) && (repost_same_line == '0);
  assign slot_taken   = post_taken_o || repost_taken;
  assign posted       = slot_taken ? post_onehot : '0;


  // ===========================================================================
  // Token cache port
  // ===========================================================================

  logic        [          S-1:0] tag_want;
  logic        [          S-1:0] tag_grant;
  logic        [EVICT_IDX_W-1:0] tag_slot;
  logic                          tag_any;
  logic                          tag_pick;
  logic                          tag_out_valid_q;
  tsy_tc_req_t                   tag_out_q;

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      tag_want[s] = (phase_q[s] == EPH_ACQ_REQ) || (phase_q[s] == EPH_REL_REQ);
    end
  end

  tsy_rr_arb #(
      .N(S)
  ) u_tag_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tag_want),
      .advance_i  (tag_pick),
      .gnt_o      (tag_grant),
      .gnt_idx_o  (tag_slot),
      .gnt_valid_o(tag_any)
  );

  assign tag_pick = tag_any && (!tag_out_valid_q || tc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_out_valid_q <= 1'b0;
    end else if (tag_pick) begin
      tag_out_valid_q <= 1'b1;
    end else if (tc_req_ready_i) begin
      tag_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_pick) begin
      tag_out_q.addr        <= addr_q[tag_slot];
      tag_out_q.id          <= TAG_ID_W'(EVICT_TAG_BASE) + TAG_ID_W'(tag_slot);
      tag_out_q.agent.kind  <= AGK_PORT;
      tag_out_q.agent.index <= AGENT_IDX_W'(TC_EVICT_AGENT_BASE) + AGENT_IDX_W'(tag_slot);
      if (phase_q[tag_slot] == EPH_REL_REQ) begin
        tag_out_q.op     <= TOP_RELEASE;
        tag_out_q.fields <= release_q[tag_slot];
      end else begin
        tag_out_q.op     <= TOP_ACQUIRE;
        tag_out_q.fields <= '0;
      end
    end
  end

  assign tc_req_valid_o = tag_out_valid_q;
  assign tc_req_o       = tag_out_q;

  // Answers are registered and decoded a cycle later
  logic                          rsp_valid_q;
  tsy_tc_rsp_t                   rsp_q;
  logic        [EVICT_IDX_W-1:0] rsp_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= tc_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tc_rsp_valid_i) begin
      rsp_q <= tc_rsp_i;
    end
  end

  assign rsp_slot = EVICT_IDX_W'(rsp_q.id - TAG_ID_W'(EVICT_TAG_BASE));

  // The token cache can name the set's next victim in place of the post
  always_ff @(posedge clk_i) begin
    if (post_taken_o) begin
      addr_q[post_slot]         <= post_addr_i;
      waiter_q[post_slot]       <= post_entry_i;
      waiter_valid_q[post_slot] <= post_wait_i;
    end else if (repost_taken) begin
      addr_q[post_slot]         <= repost_addr_q;
      waiter_valid_q[post_slot] <= 1'b0;
    end
    for (int unsigned s = 0; s < S; s++) begin
      if (rsp_valid_q && (rsp_slot == EVICT_IDX_W'(s)) && (phase_q[s] == EPH_ACQ_WAIT)
          && (rsp_q.status == TRS_SET_FULL)) begin
        addr_q[s] <= rsp_q.addr;
      end
    end
  end

  // ===========================================================================
  // Persistent table lookup
  // ===========================================================================

  // Answers come back in request order, so the slot of each lookup in flight
  // is queued. The queue holds one more than the table keeps in flight,
  // because an answer leaves it a cycle after the table has popped it.
  logic                                lk_valid_q;
  logic [             EVICT_IDX_W-1:0] lk_slot_q;
  logic [             LINE_ADDR_W-1:0] lk_addr_q;
  logic [                       S-1:0] lk_grant;
  logic [             EVICT_IDX_W-1:0] lk_pick;
  logic                                lk_any;
  logic                                lk_load;
  logic                                lk_room;
  logic                                lk_pending;
  logic [             EVICT_IDX_W-1:0] lk_answer_slot;
  logic [$clog2(LOOKUP_DEPTH + 1)-1:0] lk_count;

  tsy_rr_arb #(
      .N(S)
  ) u_lookup_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lookup_want_q),
      .advance_i  (lk_load),
      .gnt_o      (lk_grant),
      .gnt_idx_o  (lk_pick),
      .gnt_valid_o(lk_any)
  );

  assign lk_load = lk_any && (!lk_valid_q || lookup_take_i)
                   && (32'(lk_count) + 32'(lk_valid_q) < LOOKUP_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
    end else if (lk_load) begin
      lk_valid_q <= 1'b1;
    end else if (lookup_take_i) begin
      lk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_load) begin
      lk_slot_q <= lk_pick;
      lk_addr_q <= addr_q[lk_pick];
    end
  end

  tsy_fifo #(
      .WIDTH(EVICT_IDX_W),
      .DEPTH(LOOKUP_DEPTH)
  ) u_lookup_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lookup_take_i),
      .push_ready_o(lk_room),
      .push_data_i (lk_slot_q),
      .pop_valid_o (lk_pending),
      .pop_ready_i (lookup_answer_i),
      .pop_data_o  (lk_answer_slot),
      .count_o     (lk_count)
  );

  assign lookup_valid_o = lk_valid_q;
  assign lookup_addr_o  = lk_addr_q;

  // ===========================================================================
  // Snoops
  // ===========================================================================

  logic              [          S-1:0] snoop_want;
  logic              [          S-1:0] snoop_grant;
  logic              [EVICT_IDX_W-1:0] snoop_slot;
  logic                                snoop_any;
  logic                                snoop_pick;
  logic                                snoop_out_valid_q;
  tsy_mesh_snp_req_t                   snoop_out_q;

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      snoop_want[s] = (phase_q[s] == EPH_SNOOP_REQ);
    end
  end

  tsy_rr_arb #(
      .N(S)
  ) u_snoop_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (snoop_want),
      .advance_i  (snoop_pick),
      .gnt_o      (snoop_grant),
      .gnt_idx_o  (snoop_slot),
      .gnt_valid_o(snoop_any)
  );

  assign snoop_pick = snoop_any && (!snoop_out_valid_q || snoop_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_out_valid_q <= 1'b0;
    end else if (snoop_pick) begin
      snoop_out_valid_q <= 1'b1;
    end else if (snoop_ready_i) begin
      snoop_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_pick) begin
      snoop_out_q.id       <= AGENT_IDX_W'(EVICT_SNOOP_BASE) + AGENT_IDX_W'(snoop_slot);
      snoop_out_q.opcode   <= MSNP_CLEAN_INV;
      snoop_out_q.presence <= fields_q[snoop_slot].presence;
      snoop_out_q.addr     <= addr_q[snoop_slot];
    end
  end

  assign snoop_valid_o = snoop_out_valid_q;
  assign snoop_o       = snoop_out_q;

  // Lines returned by the snoops, one per slot
  logic                   ram_read;
  logic [EVICT_IDX_W-1:0] ram_read_slot;
  logic [     LINE_W-1:0] ram_read_data;

  tsy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(S)
  ) u_data_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (snoop_done_valid_i && snoop_done_has_data_i),
      .write_addr_i(snoop_done_slot_i),
      .write_data_i(snoop_done_data_i),
      .read_en_i   (ram_read),
      .read_addr_i (ram_read_slot),
      .read_data_o (ram_read_data)
  );

  // ===========================================================================
  // Tokens out
  // ===========================================================================

  logic [          S-1:0] send_want;
  logic [          S-1:0] send_grant;
  logic [          S-1:0] send_to_peer;
  logic [EVICT_IDX_W-1:0] send_slot;
  logic                   send_any;
  logic                   send_pick;
  logic                   send_valid_q;
  logic [EVICT_IDX_W-1:0] send_slot_q;
  logic                   send_peer_q;
  logic                   send_done;

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      send_to_peer[s] = (phase_q[s] == EPH_SEND_PEER);
      // The slot in the stage leaves its phase only when the stage is taken
      send_want[s] = ((phase_q[s] == EPH_SEND_PEER) || (phase_q[s] == EPH_SEND_HOME))
                     && !(send_valid_q && (send_slot_q == EVICT_IDX_W'(s)));
    end
  end

  tsy_rr_arb #(
      .N(S)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_want),
      .advance_i  (send_pick),
      .gnt_o      (send_grant),
      .gnt_idx_o  (send_slot),
      .gnt_valid_o(send_any)
  );

  assign send_done     = send_valid_q && (send_peer_q ? peer_ready_i : home_ready_i);
  assign send_pick     = send_any && (!send_valid_q || send_done);
  assign ram_read      = send_pick;
  assign ram_read_slot = send_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
    end else if (send_pick) begin
      send_valid_q <= 1'b1;
    end else if (send_done) begin
      send_valid_q <= 1'b0;
    end
  end

  // The line goes with the owner token, whichever way that token goes. The
  // header is taken from the picked slot with the pick, so that the packet
  // leaves from registers and the line RAM.
  logic                       pick_peer;
  logic     [   SOCKET_W-1:0] out_dst_q;
  logic     [      TAG_W-1:0] out_tag_q;
  logic     [    TOKEN_W-1:0] out_tokens_q;
  logic                       out_owner_q;
  logic                       out_dirty_q;
  logic                       out_poison_q;
  logic     [LINE_ADDR_W-1:0] out_addr_q;
  tsy_pkt_t                   out_pkt;

  assign pick_peer = ((send_grant & send_to_peer) != '0);

  always_ff @(posedge clk_i) begin
    if (send_pick) begin
      send_slot_q  <= send_slot;
      send_peer_q  <= pick_peer;
      out_addr_q   <= addr_q[send_slot];
      out_dirty_q  <= fields_q[send_slot].dirty || data_dirty_q[send_slot];
      out_poison_q <= data_poison_q[send_slot];
      if (pick_peer) begin
        out_dst_q    <= peer_q[send_slot].socket;
        out_tag_q    <= TAG_W'(peer_q[send_slot].slot);
        out_tokens_q <= peer_tokens_q[send_slot];
        out_owner_q  <= peer_owner_q[send_slot];
      end else begin
        out_dst_q    <= home_of(addr_q[send_slot], home_lsb_i);
        out_tag_q    <= '0;
        out_tokens_q <= home_tokens_q[send_slot];
        out_owner_q  <= home_owner_q[send_slot];
      end
    end
  end

  assign out_pkt = tokens_pkt(
      send_peer_q ? CLS_RSP : CLS_WB,
      socket_id_i,
      out_dst_q,
      out_tag_q,
      out_addr_q,
      out_tokens_q,
      out_owner_q,
      out_owner_q && out_dirty_q,
      out_owner_q && out_poison_q,
      out_owner_q,
      ram_read_data
  );

  assign home_valid_o = send_valid_q && !send_peer_q;
  assign home_o = out_pkt;
  assign peer_valid_o = send_valid_q && send_peer_q;
  assign peer_o = out_pkt;

  // ===========================================================================
  // Wakes
  // ===========================================================================

  logic [          S-1:0] wake_want;
  logic [EVICT_IDX_W-1:0] wake_slot;
  logic                   wake_any;

  always_comb begin
    wake_any  = 1'b0;
    wake_slot = '0;
    for (int s = S - 1; s >= 0; s--) begin
      wake_want[s] = (phase_q[s] == EPH_WAKE);
      if (wake_want[s]) begin
        wake_any  = 1'b1;
        wake_slot = EVICT_IDX_W'(s);
      end
    end
  end

  assign wake_vec_o = wake_any ? (N'(1) << waiter_q[wake_slot]) : '0;

  // Slots that ended, and the times their victims were posted and their
  // tokens left, for waiters and for the throughput probes
  logic [S-1:0] ended_q;
  logic [S-1:0] tokens_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
    end else begin
      for (int unsigned s = 0; s < S; s++) begin
        ended_q[s] <= (phase_q[s] != EPH_FREE) && (phase_d[s] == EPH_FREE);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      tokens_left[s] = (phase_q[s] inside {EPH_DECIDE, EPH_SEND_PEER, EPH_SEND_HOME})
                       && (phase_d[s] == EPH_REL_REQ);
    end
  end

  assign busy_vec_o = ~free_vec;
  assign end_vec_o  = ended_q;
  assign freed_o    = (ended_q != '0);

  // ===========================================================================
  // Decision
  // ===========================================================================

  // The owner token must leave with its line. A responsible copy that
  // answers without data is already being written back, so the way is left
  // to that write-back with every token and the responsible copy present.
  // The write-back slot waits on this slot's end, so it acquires the way
  // ahead of the fill that this slot wakes.
  tsy_tc_fields_t [S-1:0]              keep_fields;
  logic           [S-1:0]              keep_owner;
  logic           [S-1:0]              to_peer_all;
  logic           [S-1:0]              to_peer_owner;
  logic           [S-1:0][TOKEN_W-1:0] plan_peer_tokens;
  logic           [S-1:0]              plan_peer_owner;
  logic           [S-1:0][TOKEN_W-1:0] plan_home_tokens;
  logic           [S-1:0]              plan_home_owner;

  always_comb begin
    for (int unsigned s = 0; s < S; s++) begin
      tsy_tc_fields_t held;
      held = fields_q[s];

      keep_owner[s] = held.owner && !data_valid_q[s];
      keep_fields[s] = held;
      keep_fields[s].presence = held.resp_valid ? (NUM_CLUSTERS'(1) << held.responsible) : '0;

      // Under another socket's persistent write everything goes to it, under
      // its read the owner token and the line do
      to_peer_all[s] = peer_q[s].other && peer_q[s].write;
      to_peer_owner[s] = peer_q[s].other && !peer_q[s].write && held.owner;

      plan_peer_tokens[s] = '0;
      plan_peer_owner[s] = 1'b0;
      plan_home_tokens[s] = held.tokens;
      plan_home_owner[s] = held.owner;
      if (to_peer_all[s]) begin
        plan_peer_tokens[s] = held.tokens;
        plan_peer_owner[s]  = held.owner;
        plan_home_tokens[s] = '0;
        plan_home_owner[s]  = 1'b0;
      end else if (to_peer_owner[s]) begin
        plan_peer_tokens[s] = TOKEN_W'(1);
        plan_peer_owner[s]  = 1'b1;
        plan_home_tokens[s] = held.tokens - TOKEN_W'(1);
        plan_home_owner[s]  = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Slot phases
  // ===========================================================================

  always_comb begin
    phase_d       = phase_q;
    lookup_want_d = lookup_want_q;
    lookup_done_d = lookup_done_q;

    for (int unsigned s = 0; s < S; s++) begin
      logic rsp_here;
      rsp_here = rsp_valid_q && (rsp_slot == EVICT_IDX_W'(s));

      if (lk_load && (lk_pick == EVICT_IDX_W'(s))) begin
        lookup_want_d[s] = 1'b0;
      end
      if (lookup_answer_i && (lk_answer_slot == EVICT_IDX_W'(s))) begin
        lookup_done_d[s] = 1'b1;
      end

      unique case (phase_q[s])
        EPH_FREE: begin
          if (posted[s]) begin
            phase_d[s]       = EPH_ACQ_REQ;
            lookup_want_d[s] = 1'b0;
            lookup_done_d[s] = 1'b0;
          end
        end
        EPH_ACQ_REQ: begin
          if (tag_pick && (tag_slot == EVICT_IDX_W'(s))) begin
            phase_d[s] = EPH_ACQ_WAIT;
          end
        end
        // The token cache names the set's next victim when the posted one
        // was bound or has left meanwhile, and the slot acquires it at once.
        // A set no longer over its limit answers busy or miss, and the slot
        // ends.
        EPH_ACQ_WAIT: begin
          if (rsp_here) begin
            unique case (rsp_q.status)
              TRS_ACQUIRED: begin
                if (rsp_q.fields.presence != '0) begin
                  phase_d[s] = EPH_SNOOP_REQ;
                end else begin
                  phase_d[s]       = EPH_DECIDE;
                  lookup_want_d[s] = 1'b1;
                end
              end
              TRS_SET_FULL: begin
                phase_d[s] = EPH_ACQ_REQ;
              end
              default: begin
                phase_d[s] = waiter_valid_q[s] ? EPH_WAKE : EPH_FREE;
              end
            endcase
          end
        end
        EPH_SNOOP_REQ: begin
          if (snoop_pick && (snoop_slot == EVICT_IDX_W'(s))) begin
            phase_d[s] = EPH_SNOOP;
          end
        end
        // The table is asked only once the copies are gone, since a snoop
        // can take long enough for another socket's request to activate
        EPH_SNOOP: begin
          if (snoop_done_valid_i && (snoop_done_slot_i == EVICT_IDX_W'(s))) begin
            phase_d[s]       = EPH_DECIDE;
            lookup_want_d[s] = 1'b1;
          end
        end
        EPH_DECIDE: begin
          if (lookup_done_q[s]) begin
            if (keep_owner[s]) begin
              phase_d[s] = EPH_REL_REQ;
            end else if (plan_peer_tokens[s] != '0) begin
              phase_d[s] = EPH_SEND_PEER;
            end else if (plan_home_tokens[s] != '0) begin
              phase_d[s] = EPH_SEND_HOME;
            end else begin
              phase_d[s] = EPH_REL_REQ;
            end
          end
        end
        EPH_SEND_PEER: begin
          if (send_done && send_peer_q && (send_slot_q == EVICT_IDX_W'(s))) begin
            phase_d[s] = home_send_q[s] ? EPH_SEND_HOME : EPH_REL_REQ;
          end
        end
        EPH_SEND_HOME: begin
          if (send_done && !send_peer_q && (send_slot_q == EVICT_IDX_W'(s))) begin
            phase_d[s] = EPH_REL_REQ;
          end
        end
        EPH_REL_REQ: begin
          if (tag_pick && (tag_slot == EVICT_IDX_W'(s))) begin
            phase_d[s] = EPH_REL_WAIT;
          end
        end
        EPH_REL_WAIT: begin
          if (rsp_here) begin
            phase_d[s] = waiter_valid_q[s] ? EPH_WAKE : EPH_FREE;
          end
        end
        EPH_WAKE: begin
          if (wake_slot == EVICT_IDX_W'(s)) begin
            phase_d[s] = EPH_FREE;
          end
        end
        default: begin
          phase_d[s] = EPH_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < S; s++) begin
        phase_q[s] <= EPH_FREE;
      end
      lookup_want_q <= '0;
      lookup_done_q <= '0;
    end else begin
      phase_q       <= phase_d;
      lookup_want_q <= lookup_want_d;
      lookup_done_q <= lookup_done_d;
    end
  end

  // Fields of the acquire, the snoop answer, the lookup and the plan
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < S; s++) begin
      if (rsp_valid_q && (rsp_slot == EVICT_IDX_W'(s)) && (phase_q[s] == EPH_ACQ_WAIT)) begin
        fields_q[s]     <= (rsp_q.status == TRS_ACQUIRED) ? rsp_q.fields : '0;
        release_q[s]    <= '0;
        data_valid_q[s] <= 1'b0;
      end
      if (snoop_done_valid_i && (snoop_done_slot_i == EVICT_IDX_W'(s))) begin
        data_valid_q[s]  <= snoop_done_has_data_i;
        data_dirty_q[s]  <= snoop_done_has_data_i && snoop_done_dirty_i;
        data_poison_q[s] <= snoop_done_has_data_i && snoop_done_poison_i;
      end
      if (lookup_answer_i && (lk_answer_slot == EVICT_IDX_W'(s))) begin
        peer_q[s] <= lookup_i;
      end
      if ((phase_q[s] == EPH_DECIDE) && lookup_done_q[s]) begin
        release_q[s]     <= keep_owner[s] ? keep_fields[s] : '0;
        peer_tokens_q[s] <= plan_peer_tokens[s];
        peer_owner_q[s]  <= plan_peer_owner[s];
        home_tokens_q[s] <= plan_home_tokens[s];
        home_owner_q[s]  <= plan_home_owner[s];
        home_send_q[s]   <= !keep_owner[s] && (plan_home_tokens[s] != '0);
      end
    end
  end

  assign idle_o = (free_vec == '1) && !lk_valid_q && !lk_pending && !tag_out_valid_q
                  && !snoop_out_valid_q && !send_valid_q;

  logic unused_evict;

  assign unused_evict = ^{tag_grant, snoop_grant, lk_grant, rsp_q.way, rsp_q.state, rsp_q.agent,
                          lookup_i.active, tokens_left};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tc_req_hold, tc_req_valid_o && !tc_req_ready_i |=> tc_req_valid_o && $stable
                             (tc_req_o), clk_i, rst_ni)
  `TSY_ASSERT(a_snoop_hold, snoop_valid_o && !snoop_ready_i |=> snoop_valid_o && $stable(snoop_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_home_hold, home_valid_o && !home_ready_i |=> home_valid_o && $stable(home_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_peer_hold, peer_valid_o && !peer_ready_i |=> peer_valid_o && $stable(peer_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_lookup_hold, lookup_valid_o && !lookup_take_i |=> lookup_valid_o && $stable
                             (lookup_addr_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_expected, rsp_valid_q,
                 (phase_q[rsp_slot] == EPH_ACQ_WAIT) || (phase_q[rsp_slot] == EPH_REL_WAIT), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_release_frees, rsp_valid_q && (phase_q[rsp_slot] == EPH_REL_WAIT),
                 (rsp_q.status == TRS_FREED) || (rsp_q.status == TRS_OK), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_done_expected, snoop_done_valid_i,
                 phase_q[snoop_done_slot_i] == EPH_SNOOP, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_answer_expected, lookup_answer_i, lk_pending, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_lookup_room, lookup_take_i, lk_room, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_slot_a_line, post_taken_o, same_line == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_acquire_never_allocates, rsp_valid_q && (phase_q[rsp_slot] == EPH_ACQ_WAIT),
                 rsp_q.status != TRS_ALLOCATED, clk_i, rst_ni)
  `TSY_COVER(c_owner_kept, (phase_q[0] == EPH_DECIDE) && lookup_done_q[0] && keep_owner[0], clk_i,
             rst_ni)
  `TSY_COVER(c_to_peer, peer_valid_o && peer_ready_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_wake_has_waiter, phase_q[wake_slot] == EPH_WAKE, waiter_valid_q[wake_slot],
                 clk_i, rst_ni)
  `TSY_COVER(c_post_refused, post_valid_i && !post_taken_o, clk_i, rst_ni)
  `TSY_COVER(c_post_dropped, post_valid_i && !post_wait_i && (free_vec == '0), clk_i, rst_ni)
  `TSY_COVER(c_repost_taken, repost_taken, clk_i, rst_ni)
  `TSY_COVER(c_repost_behind_fill, repost_q && post_valid_i, clk_i, rst_ni)
  `TSY_COVER(c_lookups_overlap, lk_count > 1, clk_i, rst_ni)
  `TSY_COVER(c_next_victim,
             rsp_valid_q && (phase_q[rsp_slot] == EPH_ACQ_WAIT) && (rsp_q.status == TRS_SET_FULL),
             clk_i, rst_ni)

endmodule
