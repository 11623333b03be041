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

    // Actions of the persistent table and kicks
    input  logic               action_valid_i,
    output logic               action_ready_o,
    input  tsy_ptable_action_t action_i,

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
    output logic                   persist_valid_o,
    output logic                   update_valid_o,
    output logic [LINE_ADDR_W-1:0] persist_addr_o,
    output tsy_rqe_target_t        update_target_o,

    // Token cache port of the forwarding entries
    output logic                          tc_req_valid_o,
    input  logic                          tc_req_ready_i,
    output tsy_tc_req_t                   tc_req_o,
    output logic        [RQE_ENTRIES-1:0] tc_taken_o,

    // Tracker entries asked to give their line back
    output logic                             yield_valid_o,
    input  logic                             yield_ready_i,
    output tsy_trk_yield_t                   yield_o,
    output logic           [RQE_ENTRIES-1:0] yield_taken_o
);

  // ===========================================================================
  // Actions
  // ===========================================================================

  logic                                          needs_entry;
  logic            [        RQE_PERSIST_RSV-1:0] waiting;
  logic            [        RQE_PERSIST_RSV-1:0] waiting_pick;
  logic            [$clog2(RQE_PERSIST_RSV)-1:0] waiting_index;
  tsy_rqe_target_t                               target;

  assign needs_entry   = action_i.active && (action_i.socket != socket_id_i);

  assign target.active = needs_entry;
  assign target.socket = action_i.socket;
  assign target.slot   = action_i.slot;
  assign target.write  = action_i.write;

  // A reserved entry of the line that has not yet decided on an acquire
  // answer takes the newer action in place of a second entry
  for (genvar e = 0; e < RQE_PERSIST_RSV; e++) begin : g_waiting
    localparam int unsigned Index = RQE_TRANSIENT + e;
    logic undecided;

    assign undecided  = (state_i[Index] == RQE_ACQ_REQ) || (state_i[Index] == RQE_DEFER)
                        || (state_i[Index] == RQE_YIELD_REQ) || (state_i[Index] == RQE_SET_WAIT);
    assign waiting[e] = undecided && entry_i[Index].forward
                        && (entry_i[Index].addr == action_i.addr);
  end

  assign waiting_pick = waiting & ~(waiting - 1'b1);

  always_comb begin
    waiting_index = '0;
    for (int e = 0; e < RQE_PERSIST_RSV; e++) begin
      waiting_index |= waiting_pick[e] ? ($clog2(RQE_PERSIST_RSV))'(e) : '0;
    end
  end

  // Actions that need nothing are consumed at once
  assign action_ready_o = run_i && ((waiting != '0) || !needs_entry || alloc_free_i);

  assign merge_valid_o  = action_valid_i && run_i && (waiting != '0);
  assign merge_index_o  = RQE_IDX_W'(RQE_TRANSIENT) + RQE_IDX_W'(waiting_index);
  assign merge_target_o = target;

  assign alloc_valid_o  = action_valid_i && run_i && (waiting == '0) && needs_entry && alloc_free_i;

  always_comb begin
    alloc_o            = '0;
    alloc_o.local_line = (home_of(action_i.addr, home_lsb_i) == socket_id_i);
    alloc_o.forward    = 1'b1;
    alloc_o.checked    = 1'b1;
    alloc_o.write      = action_i.write;
    alloc_o.src        = action_i.socket;
    alloc_o.tag        = TAG_W'(action_i.slot);
    alloc_o.addr       = action_i.addr;
  end

  // Registered, because every entry compares its line against it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      persist_valid_o <= 1'b0;
      update_valid_o  <= 1'b0;
    end else begin
      persist_valid_o <= action_valid_i && action_ready_o && action_i.active;
      update_valid_o  <= action_valid_i && action_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (action_valid_i) begin
      persist_addr_o  <= action_i.addr;
      update_target_o <= target;
    end
  end

  // ===========================================================================
  // Token cache port 7: acquires and releases of remote lines
  // ===========================================================================

  logic [RQE_ENTRIES-1:0]                tc_request;
  logic [RQE_ENTRIES-1:0]                yield_request;
  logic [  RQE_IDX_W-1:0]                tc_index;
  logic [  RQE_IDX_W-1:0]                yield_index;
  logic [            1:0]                unused_load;
  logic [            1:0][RQE_IDX_W-1:0] unused_load_index;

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
      .load_o      (unused_load[0]),
      .load_index_o(unused_load_index[0]),
      .taken_o     (tc_taken_o)
  );

  always_comb begin
    tc_req_o             = '0;
    tc_req_o.op          = (state_i[tc_index] == RQE_ACQ_REQ) ? TOP_ACQUIRE : TOP_RELEASE;
    tc_req_o.addr        = tc_req_valid_o ? entry_i[tc_index].addr : '0;
    tc_req_o.id          = TAG_ID_W'(tc_index);
    tc_req_o.agent.kind  = AGK_ENGINE;
    tc_req_o.agent.index = AGENT_IDX_W'(tc_index);
    if (state_i[tc_index] == RQE_REL_REQ) begin
      tc_req_o.fields = entry_i[tc_index].keep;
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
      .load_o      (unused_load[1]),
      .load_index_o(unused_load_index[1]),
      .taken_o     (yield_taken_o)
  );

  assign yield_o.entry = TRK_IDX_W'(entry_i[yield_index].wait_agent.index);
  assign yield_o.addr  = yield_valid_o ? entry_i[yield_index].addr : '0;

  logic unused_loads;

  assign unused_loads = ^{unused_load, unused_load_index};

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

endmodule
