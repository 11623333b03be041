// =============================================================================
// tsy_req_engine_forward.sv : persistent actions, forwarding port and yields
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_forward
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     run_i,
    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    input tsy_rqe_state_e [RQE_ENTRIES-1:0] state_i,
    input tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry_i,

    // Actions of the persistent table
    input  logic               action_valid_i,
    output logic               action_ready_o,
    input  tsy_ptable_action_t action_i,

    // Kicks of token arrival and the tracker
    input  logic               kick_valid_i,
    output logic               kick_ready_o,
    input  tsy_ptable_action_t kick_i,

    // New forwarding entry
    output logic           alloc_valid_o,
    input  logic           alloc_free_i,
    output tsy_rqe_alloc_t alloc_o,

    // Action merged into a waiting forwarding entry
    output logic                            merge_valid_o,
    output logic            [RQE_IDX_W-1:0] merge_index_o,
    output tsy_rqe_target_t                 merge_target_o,

    // Line of an accepted action, one cycle later, with its target and
    // whether another socket's request is active
    output logic                              persist_valid_o,
    output logic                              update_valid_o,
    output logic            [LINE_ADDR_W-1:0] persist_addr_o,
    output tsy_rqe_target_t                   update_target_o,

    // Count of table actions taken, which the intake keeps with each request
    output logic [RQE_SEQ_W-1:0] seq_o,

    // New transient entries, with the count at their lookup, and the entries
    // among them that an activation of their line has passed since
    input  tsy_rqe_born_t  [RQE_BORN-1:0] born_i,
    output tsy_rqe_check_t [RQE_BORN-1:0] late_o,

    // Token cache port of the forwarding entries
    output logic                          tc_req_valid_o,
    input  logic                          tc_req_ready_i,
    output tsy_tc_req_t                   tc_req_o,
    output logic        [RQE_ENTRIES-1:0] tc_taken_o,

    // Tracker entries asked to give their line back
    output logic                             yield_valid_o,
    input  logic                             yield_ready_i,
    output tsy_trk_yield_t                   yield_o,
    output logic           [RQE_ENTRIES-1:0] yield_taken_o,

    output logic idle_o
);

  localparam int unsigned RESERVE_W = $clog2(RQE_PERSIST_RSV);
  localparam int unsigned PARKED_W = $clog2(RQE_PARKED);

  // ===========================================================================
  // Action and kick input registers
  // ===========================================================================

  // Table actions and kicks come from other units and reach every entry, so
  // they pass a register first. Each ready is its queue's room.
  logic               action_valid;
  logic               action_take;
  tsy_ptable_action_t action;
  logic [1:0]         unused_action_count;

  tsy_fifo #(
      .WIDTH($bits(tsy_ptable_action_t)),
      .DEPTH(2)
  ) u_action (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(action_valid_i),
      .push_ready_o(action_ready_o),
      .push_data_i (action_i),
      .pop_valid_o (action_valid),
      .pop_ready_i (action_take),
      .pop_data_o  (action),
      .count_o     (unused_action_count)
  );

  logic               kick_valid;
  logic               kick_take;
  tsy_ptable_action_t kick;
  logic [1:0]         unused_kick_count;

  tsy_fifo #(
      .WIDTH($bits(tsy_ptable_action_t)),
      .DEPTH(2)
  ) u_kick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(kick_valid_i),
      .push_ready_o(kick_ready_o),
      .push_data_i (kick_i),
      .pop_valid_o (kick_valid),
      .pop_ready_i (kick_take),
      .pop_data_o  (kick),
      .count_o     (unused_kick_count)
  );

  // ===========================================================================
  // Recent table actions
  // ===========================================================================

  // Newest first. A kick takes the target of the newest table action of its
  // line, and a new transient entry looks here for the activations that its
  // lookup came too early to see.
  typedef struct packed {
    logic                   active;
    logic [LINE_ADDR_W-1:0] addr;
    tsy_rqe_target_t        target;
  } recent_t;

  logic            [RQE_HISTORY-1:0] recent_valid_q;
  recent_t         [RQE_HISTORY-1:0] recent_q;
  logic            [  RQE_SEQ_W-1:0] seq_q;

  logic                              needs_entry;
  tsy_rqe_target_t                   target;
  logic                              action_fire;

  assign needs_entry   = action.active && (action.socket != socket_id_i);

  assign target.active = needs_entry;
  assign target.socket = action.socket;
  assign target.slot   = action.slot;
  assign target.write  = action.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q          <= '0;
      recent_valid_q <= '0;
    end else if (action_fire) begin
      seq_q          <= seq_q + 1'b1;
      recent_valid_q <= {recent_valid_q[RQE_HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (action_fire) begin
      recent_q <= {recent_q[RQE_HISTORY-2:0], recent_t'{action.active, action.addr, target}};
    end
  end

  assign seq_o = seq_q;

  // ===========================================================================
  // Activations missed by new transient entries
  // ===========================================================================

  // An entry is allocated some time after its lookup of the table. An
  // activation of its line taken in between never reached it, so the entry
  // is blocked as the activation would have blocked it. With more actions
  // in between than the history holds, it is blocked in any case.
  logic           [RQE_BORN-1:0] born_valid_q;
  tsy_rqe_born_t  [RQE_BORN-1:0] born_q;
  tsy_rqe_check_t [RQE_BORN-1:0] late_d;
  logic           [RQE_BORN-1:0] late_valid_q;
  tsy_rqe_check_t [RQE_BORN-1:0] late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      born_valid_q <= '0;
      late_valid_q <= '0;
    end else begin
      for (int b = 0; b < RQE_BORN; b++) begin
        born_valid_q[b] <= born_i[b].valid;
        late_valid_q[b] <= late_d[b].valid;
      end
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    born_q <= born_i;
    late_q <= late_d;
  end

  always_comb begin
    for (int b = 0; b < RQE_BORN; b++) begin
      logic [RQE_SEQ_W-1:0] since;
      logic                 missed;
      since  = seq_q - born_q[b].seq;
      missed = (32'(since) > RQE_HISTORY);
      for (int h = 0; h < RQE_HISTORY; h++) begin
        if ((RQE_SEQ_W'(h) < since) && recent_valid_q[h] && recent_q[h].active
            && (recent_q[h].addr == born_q[b].addr))
        begin
          missed = 1'b1;
        end
      end
      late_d[b].valid   = born_valid_q[b] && missed;
      late_d[b].index   = born_q[b].index;
      late_d[b].blocked = 1'b1;
    end
  end

  always_comb begin
    late_o = late_q;
    for (int b = 0; b < RQE_BORN; b++) begin
      late_o[b].valid = late_valid_q[b];
    end
  end

  logic unused_born;

  assign unused_born = ^{born_q[0].valid, born_q[1].valid, late_q[0].valid, late_q[1].valid};

  // ===========================================================================
  // Actions parked for a free forwarding entry
  // ===========================================================================

  // An action that needs a new entry while none is free waits here, so that
  // the actions behind it still reach the entries at once. A later action of
  // the same line replaces it.
  logic            [RQE_PARKED-1:0]                  park_valid_d;
  logic            [RQE_PARKED-1:0]                  park_valid_q;
  logic            [RQE_PARKED-1:0][LINE_ADDR_W-1:0] park_addr_d;
  logic            [RQE_PARKED-1:0][LINE_ADDR_W-1:0] park_addr_q;
  tsy_rqe_target_t [RQE_PARKED-1:0]                  park_target_d;
  tsy_rqe_target_t [RQE_PARKED-1:0]                  park_target_q;

  logic            [RQE_PARKED-1:0]                  park_match;
  logic            [RQE_PARKED-1:0]                  park_kick_match;
  logic            [RQE_PARKED-1:0]                  park_free;
  logic            [RQE_PARKED-1:0]                  park_slot;
  logic            [RQE_PARKED-1:0]                  park_pick;
  logic            [  PARKED_W-1:0]                  park_index;
  logic                                              park_room;
  logic                                              park_alloc;

  for (genvar p = 0; p < RQE_PARKED; p++) begin : g_park
    assign park_match[p]      = park_valid_q[p] && (park_addr_q[p] == action.addr);
    assign park_kick_match[p] = park_valid_q[p] && (park_addr_q[p] == kick.addr);
  end

  assign park_free = ~park_valid_q;
  assign park_slot = park_free & ~(park_free - 1'b1);
  assign park_pick = park_valid_q & ~(park_valid_q - 1'b1);
  assign park_room = (park_free != '0);

  always_comb begin
    park_index = '0;
    for (int p = 0; p < RQE_PARKED; p++) begin
      park_index |= park_pick[p] ? PARKED_W'(p) : '0;
    end
  end

  // A parked action that a new action of its line is replacing waits a cycle
  assign park_alloc = (park_valid_q != '0) && alloc_free_i && run_i
                      && !(action_valid && park_match[park_index]);

  // ===========================================================================
  // Table actions
  // ===========================================================================

  // A reserved entry of the line that has not yet decided on an acquire
  // answer takes the newer action in place of a second entry
  function automatic logic [RQE_PERSIST_RSV-1:0] undecided_of(
      tsy_rqe_state_e [RQE_ENTRIES-1:0] state, tsy_rqe_entry_t [RQE_ENTRIES-1:0] entry,
      logic [LINE_ADDR_W-1:0] addr);
    logic [RQE_PERSIST_RSV-1:0] found;
    for (int e = 0; e < RQE_PERSIST_RSV; e++) begin
      tsy_rqe_state_e entry_state;
      entry_state = state[RQE_TRANSIENT+e];
      found[e] = ((entry_state == RQE_ACQ_REQ) || (entry_state == RQE_DEFER)
                  || (entry_state == RQE_YIELD_REQ) || (entry_state == RQE_SET_WAIT))
                 && entry[RQE_TRANSIENT+e].forward && (entry[RQE_TRANSIENT+e].addr == addr);
    end
    return found;
  endfunction

  function automatic logic [RQE_IDX_W-1:0] reserve_index(logic [RQE_PERSIST_RSV-1:0] found);
    logic [RQE_PERSIST_RSV-1:0] pick;
    logic [      RESERVE_W-1:0] index;
    pick  = found & ~(found - 1'b1);
    index = '0;
    for (int e = 0; e < RQE_PERSIST_RSV; e++) begin
      index |= pick[e] ? RESERVE_W'(e) : '0;
    end
    return RQE_IDX_W'(RQE_TRANSIENT) + RQE_IDX_W'(index);
  endfunction

  logic [RQE_PERSIST_RSV-1:0] waiting;
  logic                       action_merge;
  logic                       action_alloc;
  logic                       action_park;

  assign waiting = undecided_of(state_i, entry_i, action.addr);

  // Actions that need nothing, and actions of a parked line, are consumed
  // at once
  // A merge waits while a parked action takes its entry, so that the
  // entries see one request a cycle
  assign action_take = run_i && ((park_match != '0) || (waiting != '0) || !needs_entry
                                    || ((park_valid_q == '0) && alloc_free_i) || park_room)
                          && !(park_alloc && action_merge);
  assign action_fire = action_valid && action_take;

  assign action_merge = (park_match == '0) && (waiting != '0);
  assign action_alloc   = (park_match == '0) && (waiting == '0) && needs_entry
                          && (park_valid_q == '0) && alloc_free_i;
  assign action_park = (park_match == '0) && (waiting == '0) && needs_entry && !action_alloc;

  always_comb begin
    park_valid_d  = park_valid_q;
    park_addr_d   = park_addr_q;
    park_target_d = park_target_q;
    if (park_alloc) begin
      park_valid_d[park_index] = 1'b0;
    end
    for (int p = 0; p < RQE_PARKED; p++) begin
      if (action_fire && park_match[p]) begin
        park_valid_d[p]  = needs_entry;
        park_target_d[p] = target;
      end
      if (action_fire && action_park && park_slot[p]) begin
        park_valid_d[p]  = 1'b1;
        park_addr_d[p]   = action.addr;
        park_target_d[p] = target;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
    end else begin
      park_valid_q <= park_valid_d;
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    park_addr_q   <= park_addr_d;
    park_target_q <= park_target_d;
  end

  // ===========================================================================
  // Kicks
  // ===========================================================================

  // A kick names the request that was active when the tokens arrived, which
  // a table action may have replaced since. It takes the newest table action
  // of its line in its place, and it is never applied to other entries. A
  // kick waits while a table action is taken, so that it sees that action.
  logic            [    RQE_HISTORY-1:0] kick_recent;
  logic            [    RQE_HISTORY-1:0] kick_newest;
  tsy_rqe_target_t                       kick_target;
  logic            [RQE_PERSIST_RSV-1:0] kick_waiting;
  logic                                  kick_go;
  logic                                  kick_merge;
  logic                                  kick_alloc;

  for (genvar h = 0; h < RQE_HISTORY; h++) begin : g_kick_recent
    assign kick_recent[h] = recent_valid_q[h] && (recent_q[h].addr == kick.addr);
  end

  assign kick_newest = kick_recent & ~(kick_recent - 1'b1);

  always_comb begin
    kick_target.active = kick.active && (kick.socket != socket_id_i);
    kick_target.socket = kick.socket;
    kick_target.slot   = kick.slot;
    kick_target.write  = kick.write;
    for (int h = 0; h < RQE_HISTORY; h++) begin
      if (kick_newest[h]) begin
        kick_target = recent_q[h].target;
      end
    end
  end

  assign kick_waiting = undecided_of(state_i, entry_i, kick.addr);

  assign kick_go = run_i && kick_valid && !action_valid;
  assign kick_merge = kick_target.active && (park_kick_match == '0) && (kick_waiting != '0)
                      && !park_alloc;
  assign kick_alloc = kick_target.active && (park_kick_match == '0) && (kick_waiting == '0)
                      && !park_alloc && alloc_free_i;

  // A kick of a parked line, or of a line with no remote request active,
  // needs nothing
  assign kick_take = kick_go && (!kick_target.active || (park_kick_match != '0) || kick_merge
                                    || kick_alloc);

  // ===========================================================================
  // Entry requests
  // ===========================================================================

  always_comb begin
    merge_valid_o  = 1'b0;
    merge_index_o  = reserve_index(waiting);
    merge_target_o = target;
    if (action_fire && action_merge) begin
      merge_valid_o = 1'b1;
    end else if (kick_take && kick_merge) begin
      merge_valid_o  = 1'b1;
      merge_index_o  = reserve_index(kick_waiting);
      merge_target_o = kick_target;
    end
  end

  // Parked actions first, then the table, then kicks
  logic            [LINE_ADDR_W-1:0] alloc_addr;
  tsy_rqe_target_t                   alloc_target;

  always_comb begin
    alloc_valid_o = 1'b0;
    alloc_addr    = action.addr;
    alloc_target  = target;
    if (park_alloc) begin
      alloc_valid_o = 1'b1;
      alloc_addr    = park_addr_q[park_index];
      alloc_target  = park_target_q[park_index];
    end else if (action_fire && action_alloc) begin
      alloc_valid_o = 1'b1;
    end else if (kick_take && kick_alloc) begin
      alloc_valid_o = 1'b1;
      alloc_addr    = kick.addr;
      alloc_target  = kick_target;
    end
  end

  always_comb begin
    alloc_o            = '0;
    alloc_o.local_line = (home_of(alloc_addr, home_lsb_i) == socket_id_i);
    alloc_o.forward    = 1'b1;
    alloc_o.checked    = 1'b1;
    alloc_o.write      = alloc_target.write;
    alloc_o.src        = alloc_target.socket;
    alloc_o.tag        = TAG_W'(alloc_target.slot);
    alloc_o.addr       = alloc_addr;
  end

  // Registered, because every entry compares its line against it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      persist_valid_o <= 1'b0;
      update_valid_o  <= 1'b0;
    end else begin
      persist_valid_o <= action_fire && action.active;
      update_valid_o  <= action_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (action_valid) begin
      persist_addr_o  <= action.addr;
      update_target_o <= target;
    end
  end

  assign idle_o = (park_valid_q == '0) && !kick_valid && !action_valid;

  // An allocation always needs another socket's request
  logic unused_alloc_active;

  assign unused_alloc_active = alloc_target.active;

  // ===========================================================================
  // Token cache port 7: acquires and releases of remote lines
  // ===========================================================================

  logic [RQE_ENTRIES-1:0]                tc_request;
  logic [RQE_ENTRIES-1:0]                yield_request;
  logic [  RQE_IDX_W-1:0]                tc_index;
  logic [  RQE_IDX_W-1:0]                tc_read;
  logic [  RQE_IDX_W-1:0]                yield_index;
  logic [  RQE_IDX_W-1:0]                yield_read;
  logic [            1:0]                unused_load;
  logic [            1:0][RQE_IDX_W-1:0] unused_load_index;
  logic [            1:0][RQE_ENTRIES-1:0] unused_held;

  for (genvar e = 0; e < RQE_ENTRIES; e++) begin : g_request
    assign tc_request[e] = ((state_i[e] == RQE_ACQ_REQ) || (state_i[e] == RQE_REL_REQ))
                           && entry_i[e].forward && !entry_i[e].local_line;
    assign yield_request[e] = (state_i[e] == RQE_YIELD_REQ);
  end

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_tc_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (tc_request),
      .valid_o     (tc_req_valid_o),
      .ready_i     (tc_req_ready_i),
      .index_o     (tc_index),
      .held_o      (unused_held[0]),
      .load_o      (unused_load[0]),
      .load_index_o(unused_load_index[0]),
      .taken_o     (tc_taken_o)
  );

  assign tc_read = entry_held(tc_index);

  always_comb begin
    tc_req_o             = '0;
    tc_req_o.op          = (state_i[tc_read] == RQE_ACQ_REQ) ? TOP_ACQUIRE : TOP_RELEASE;
    tc_req_o.addr        = tc_req_valid_o ? entry_i[tc_read].addr : '0;
    tc_req_o.id          = TAG_ID_W'(tc_index);
    tc_req_o.agent.kind  = AGK_ENGINE;
    tc_req_o.agent.index = AGENT_IDX_W'(tc_index);
    if (state_i[tc_read] == RQE_REL_REQ) begin
      tc_req_o.fields = entry_i[tc_read].keep;
    end
  end

  // ===========================================================================
  // Yields to trackers
  // ===========================================================================

  tsy_req_engine_pick #(
      .N(RQE_ENTRIES)
  ) u_yield_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (yield_request),
      .valid_o     (yield_valid_o),
      .ready_i     (yield_ready_i),
      .index_o     (yield_index),
      .held_o      (unused_held[1]),
      .load_o      (unused_load[1]),
      .load_index_o(unused_load_index[1]),
      .taken_o     (yield_taken_o)
  );

  assign yield_read    = entry_held(yield_index);
  assign yield_o.entry = TRK_IDX_W'(entry_i[yield_read].wait_agent.index);
  assign yield_o.addr  = yield_valid_o ? entry_i[yield_read].addr : '0;

  logic unused_loads;

  assign unused_loads = ^{unused_load, unused_load_index, unused_held};

  // ===========================================================================
  // Checks
  // ===========================================================================

  `TSY_ASSERT_IF(a_action_stable, action_valid_i && !action_ready_o, ##1 action_valid_i && $stable
                                                                     (action_i), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tc_req_stable, tc_req_valid_o && !tc_req_ready_i, ##1 tc_req_valid_o && $stable
                                                                     (tc_req_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_stable, yield_valid_o && !yield_ready_i, ##1 yield_valid_o && $stable
                                                                  (yield_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_yield_tracker, yield_valid_o,
                 entry_i[yield_index].wait_agent.kind == AGK_TRACKER, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_ready_known, action_ready_o, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_take_known, action_take, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_kick_stable, kick_valid_i && !kick_ready_o, ##1 kick_valid_i && $stable(kick_i),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_one_request, alloc_valid_o, !merge_valid_o, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_room, alloc_valid_o, alloc_free_i, clk_i, rst_ni)
  `TSY_COVER(c_action_parked, action_fire && action_park, clk_i, rst_ni)
  `TSY_COVER(c_kick_replaced,
             kick_take && (kick_newest != '0) && (kick_target.socket != kick.socket), clk_i,
             rst_ni)

endmodule
