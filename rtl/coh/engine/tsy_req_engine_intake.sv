// =============================================================================
// tsy_req_engine_intake.sv : request lanes, lookups and entry requests
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_intake
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_req_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     run_i,
    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Incoming requests, one stream per lane
    input  logic     [NUM_LANES-1:0] req_valid_i,
    output logic     [NUM_LANES-1:0] req_ready_o,
    input  tsy_hdr_t [NUM_LANES-1:0] req_i,

    // Token cache lookups, one port per lane
    output logic        [NUM_LANES-1:0] tc_req_valid_o,
    input  logic        [NUM_LANES-1:0] tc_req_ready_i,
    output tsy_tc_req_t [NUM_LANES-1:0] tc_req_o,
    input  logic        [NUM_LANES-1:0] tc_rsp_valid_i,
    output logic        [NUM_LANES-1:0] tc_rsp_ready_o,
    input  tsy_tc_rsp_t [NUM_LANES-1:0] tc_rsp_i,

    // Acquires of new local entries; the answers go to the entries
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,

    // Remote request worth an entry; refused when no transient entry is free
    output logic           alloc_valid_o,
    input  logic           alloc_free_i,
    output tsy_rqe_alloc_t alloc_o,

    // Local request and the entry it gets
    output logic                           local_alloc_valid_o,
    input  logic                           local_free_i,
    input  logic           [RQE_IDX_W-1:0] local_index_i,
    output tsy_rqe_alloc_t                 local_alloc_o,

    // Persistent table lookups, one per lane, answered three cycles later
    output logic [NUM_LANES-1:0]                  lookup_valid_o,
    output logic [NUM_LANES-1:0][LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic [NUM_LANES-1:0]                  lookup_result_valid_i,
    input  logic [NUM_LANES-1:0]                  lookup_active_i,

    // Check results of local entries allocated before their lookup returned
    output tsy_rqe_check_t [NUM_LANES-1:0] check_o,

    output logic idle_o
);

  localparam int unsigned SOURCE_W = $clog2(NUM_LANES);
  localparam int unsigned LOOKUP_W = LANE_W + RQE_SLOT_W + LINE_ADDR_W;
  localparam int unsigned ACQUIRE_W = RQE_IDX_W + LINE_ADDR_W;
  localparam int unsigned TC_RSP_W = $bits(tsy_tc_rsp_t);
  localparam int unsigned FIFO_CNT_W = 2;
  localparam int unsigned LOOKUP_STAGES = 3;

  typedef struct packed {
    logic [LANE_W-1:0]      lane;
    logic [RQE_SLOT_W-1:0]  slot;
    logic [LINE_ADDR_W-1:0] addr;
  } lookup_t;

  typedef struct packed {
    logic [RQE_IDX_W-1:0]   entry;
    logic [LINE_ADDR_W-1:0] addr;
  } acquire_t;

  // ===========================================================================
  // Lanes: slot store and lookup queues
  // ===========================================================================

  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                slot_busy_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                slot_set;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                slot_clear;
  tsy_rqe_slot_t [NUM_LANES-1:0][ RQE_SLOTS-1:0]                slot_q;

  // Persistent table check of each slot, and the entry of a local request
  // that was taken before the check returned
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                checked_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                blocked_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                taken_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0]                allocated_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0][RQE_IDX_W-1:0] slot_entry_q;

  logic          [NUM_LANES-1:0]                                lane_accept;
  logic          [NUM_LANES-1:0]                                lane_local;
  logic          [NUM_LANES-1:0][RQE_SLOT_W-1:0]                lane_slot;
  logic          [NUM_LANES-1:0]                                lane_slot_free;
  lookup_t       [NUM_LANES-1:0]                                lane_lookup;

  logic          [NUM_LANES-1:0]                                remote_push_ready;
  logic          [NUM_LANES-1:0]                                local_push_ready;
  logic          [NUM_LANES-1:0]                                local_pop_valid;
  logic          [NUM_LANES-1:0]                                local_pop;
  lookup_t       [NUM_LANES-1:0]                                local_head;
  lookup_t       [NUM_LANES-1:0]                                remote_head;
  logic          [NUM_LANES-1:0][FIFO_CNT_W-1:0]                unused_remote_count;
  logic          [NUM_LANES-1:0][FIFO_CNT_W-1:0]                unused_local_count;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    // Lowest free slot
    always_comb begin
      lane_slot[lane]      = '0;
      lane_slot_free[lane] = 1'b0;
      for (int slot = RQE_SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_busy_q[lane][slot]) begin
          lane_slot[lane]      = RQE_SLOT_W'(slot);
          lane_slot_free[lane] = 1'b1;
        end
      end
    end

    // Both queues must have room, because the line decides which one is used
    assign req_ready_o[lane] = run_i && lane_slot_free[lane] && remote_push_ready[lane]
                               && local_push_ready[lane];
    assign lane_accept[lane] = req_valid_i[lane] && req_ready_o[lane];
    assign lane_local[lane] = (home_of(req_i[lane].addr, home_lsb_i) == socket_id_i);

    assign lane_lookup[lane].lane = LANE_W'(lane);
    assign lane_lookup[lane].slot = lane_slot[lane];
    assign lane_lookup[lane].addr = req_i[lane].addr;

    always_comb begin
      slot_set[lane] = '0;
      slot_set[lane][lane_slot[lane]] = lane_accept[lane];
    end

    always_ff @(posedge clk_i) begin
      if (lane_accept[lane]) begin
        slot_q[lane][lane_slot[lane]].write <= (req_i[lane].opcode == OP_GETM);
        slot_q[lane][lane_slot[lane]].src   <= req_i[lane].src;
        slot_q[lane][lane_slot[lane]].tag   <= req_i[lane].tag;
      end
    end

    tsy_fifo #(
        .WIDTH(LOOKUP_W),
        .DEPTH(2)
    ) u_remote_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(lane_accept[lane] && !lane_local[lane]),
        .push_ready_o(remote_push_ready[lane]),
        .push_data_i (lane_lookup[lane]),
        .pop_valid_o (tc_req_valid_o[lane]),
        .pop_ready_i (tc_req_ready_i[lane]),
        .pop_data_o  (remote_head[lane]),
        .count_o     (unused_remote_count[lane])
    );

    tsy_fifo #(
        .WIDTH(LOOKUP_W),
        .DEPTH(2)
    ) u_local_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(lane_accept[lane] && lane_local[lane]),
        .push_ready_o(local_push_ready[lane]),
        .push_data_i (lane_lookup[lane]),
        .pop_valid_o (local_pop_valid[lane]),
        .pop_ready_i (local_pop[lane]),
        .pop_data_o  (local_head[lane]),
        .count_o     (unused_local_count[lane])
    );

    always_comb begin
      tc_req_o[lane]      = '0;
      tc_req_o[lane].op   = TOP_LOOKUP;
      tc_req_o[lane].addr = tc_req_valid_o[lane] ? remote_head[lane].addr : '0;
      tc_req_o[lane].id   = TAG_ID_W'({remote_head[lane].lane, remote_head[lane].slot});
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_busy_q[lane] <= '0;
      end else begin
        slot_busy_q[lane] <= (slot_busy_q[lane] | slot_set[lane]) & ~slot_clear[lane];
      end
    end
  end

  // ===========================================================================
  // Local lines of the three lanes
  // ===========================================================================

  logic    [ NUM_LANES-1:0] local_grant;
  logic    [    LANE_W-1:0] local_grant_index;
  logic                     local_grant_valid;
  logic                     merge_ready;
  logic                     local_valid;
  logic                     local_taken;
  lookup_t                  local_merged;
  logic    [FIFO_CNT_W-1:0] unused_merged_count;

  tsy_rr_arb #(
      .N(NUM_LANES)
  ) u_local_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (local_pop_valid),
      .advance_i  (merge_ready),
      .gnt_o      (local_grant),
      .gnt_idx_o  (local_grant_index),
      .gnt_valid_o(local_grant_valid)
  );

  assign local_pop = local_grant & {NUM_LANES{merge_ready}};

  tsy_fifo #(
      .WIDTH(LOOKUP_W),
      .DEPTH(2)
  ) u_local_merge_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(local_grant_valid),
      .push_ready_o(merge_ready),
      .push_data_i (local_head[local_grant_index]),
      .pop_valid_o (local_valid),
      .pop_ready_i (local_taken),
      .pop_data_o  (local_merged),
      .count_o     (unused_merged_count)
  );

  tsy_rqe_slot_t                  local_header;
  logic                           local_checked;
  logic                           local_blocked;
  logic                           acquire_push_ready;
  acquire_t                       acquire_new;
  acquire_t                       acquire_head;
  logic          [FIFO_CNT_W-1:0] unused_acquire_count;

  // Header of the local request
  assign local_header = slot_q[local_merged.lane][local_merged.slot];
  assign local_checked = checked_q[local_merged.lane][local_merged.slot];
  assign local_blocked = local_checked && blocked_q[local_merged.lane][local_merged.slot];
  assign local_alloc_o.local_line = 1'b1;
  assign local_alloc_o.forward = 1'b0;
  assign local_alloc_o.checked = local_checked;
  assign local_alloc_o.write = local_header.write;
  assign local_alloc_o.src = local_header.src;
  assign local_alloc_o.tag = local_header.tag;
  assign local_alloc_o.addr = local_merged.addr;

  // With no transient entry free, or with a persistent request active for
  // the line, the request is ignored (rule 3)
  assign local_taken = local_valid && acquire_push_ready;
  assign local_alloc_valid_o = local_taken && local_free_i && !local_blocked;

  // A local line is not looked up in the home filter. It takes an entry at
  // once, and the entry's acquire goes out on this port, so tokens are only
  // ever taken on an acquire answer and never on a lookup that a tracker may
  // since have overtaken.
  assign acquire_new.entry = local_index_i;
  assign acquire_new.addr = local_merged.addr;

  tsy_fifo #(
      .WIDTH(ACQUIRE_W),
      .DEPTH(2)
  ) u_acquire_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(local_alloc_valid_o),
      .push_ready_o(acquire_push_ready),
      .push_data_i (acquire_new),
      .pop_valid_o (hf_req_valid_o),
      .pop_ready_i (hf_req_ready_i),
      .pop_data_o  (acquire_head),
      .count_o     (unused_acquire_count)
  );

  always_comb begin
    hf_req_o             = '0;
    hf_req_o.op          = TOP_ACQUIRE;
    hf_req_o.addr        = hf_req_valid_o ? acquire_head.addr : '0;
    hf_req_o.id          = TAG_ID_W'(acquire_head.entry);
    hf_req_o.agent.kind  = AGK_ENGINE;
    hf_req_o.agent.index = AGENT_IDX_W'(acquire_head.entry);
  end

  // ===========================================================================
  // Rule 3: no transient request while a persistent request holds the line
  // ===========================================================================

  logic           [NUM_LANES-1:0][LOOKUP_STAGES-1:0]                 lookup_pending_q;
  logic           [NUM_LANES-1:0][LOOKUP_STAGES-1:0][RQE_SLOT_W-1:0] lookup_slot_q;
  logic           [NUM_LANES-1:0]                                    result_valid;
  logic           [NUM_LANES-1:0][   RQE_SLOT_W-1:0]                 result_slot;
  logic           [NUM_LANES-1:0]                                    result_taken;
  logic           [NUM_LANES-1:0][    RQE_SLOTS-1:0]                 local_take;
  tsy_rqe_check_t [NUM_LANES-1:0]                                    check_d;
  logic           [NUM_LANES-1:0]                                    check_valid_q;
  logic           [NUM_LANES-1:0][    RQE_IDX_W-1:0]                 check_index_q;
  logic           [NUM_LANES-1:0]                                    check_blocked_q;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check
    assign lookup_valid_o[lane] = lane_accept[lane];
    assign lookup_addr_o[lane]  = lane_accept[lane] ? req_i[lane].addr : '0;

    // Slot of the lookup that the table answers this cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_pending_q[lane] <= '0;
      end else begin
        lookup_pending_q[lane] <= {lookup_pending_q[lane][LOOKUP_STAGES-2:0], lane_accept[lane]};
      end
    end

    always_ff @(posedge clk_i) begin
      lookup_slot_q[lane] <= {lookup_slot_q[lane][LOOKUP_STAGES-2:0], lane_slot[lane]};
    end

    assign result_valid[lane] = lookup_pending_q[lane][LOOKUP_STAGES-1];
    assign result_slot[lane]  = lookup_slot_q[lane][LOOKUP_STAGES-1];

    always_comb begin
      local_take[lane] = '0;
      local_take[lane][local_merged.slot] = local_taken && (local_merged.lane == LANE_W'(lane));
    end

    // A local request taken before its check has an entry that must learn
    // the result, because its acquire is already on the way
    assign result_taken[lane] = taken_q[lane][result_slot[lane]]
                                || local_take[lane][result_slot[lane]];

    always_comb begin
      check_d[lane]         = '0;
      check_d[lane].blocked = lookup_active_i[lane];
      if (taken_q[lane][result_slot[lane]]) begin
        check_d[lane].valid = result_valid[lane] && allocated_q[lane][result_slot[lane]];
        check_d[lane].index = slot_entry_q[lane][result_slot[lane]];
      end else begin
        check_d[lane].valid = result_valid[lane] && local_take[lane][result_slot[lane]]
                              && local_alloc_valid_o;
        check_d[lane].index = local_index_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_valid_q[lane] <= 1'b0;
      end else begin
        check_valid_q[lane] <= check_d[lane].valid;
      end
    end

    always_ff @(posedge clk_i) begin
      check_index_q[lane]   <= check_d[lane].index;
      check_blocked_q[lane] <= check_d[lane].blocked;
    end

    assign check_o[lane].valid   = check_valid_q[lane];
    assign check_o[lane].index   = check_index_q[lane];
    assign check_o[lane].blocked = check_blocked_q[lane];

    // Check flags of every slot, cleared when the slot is taken again
    for (genvar slot = 0; slot < RQE_SLOTS; slot++) begin : g_slot
      logic result_hit;

      assign result_hit = result_valid[lane] && (result_slot[lane] == RQE_SLOT_W'(slot));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          checked_q[lane][slot]   <= 1'b0;
          blocked_q[lane][slot]   <= 1'b0;
          taken_q[lane][slot]     <= 1'b0;
          allocated_q[lane][slot] <= 1'b0;
        end else if (slot_set[lane][slot]) begin
          checked_q[lane][slot]   <= 1'b0;
          blocked_q[lane][slot]   <= 1'b0;
          taken_q[lane][slot]     <= 1'b0;
          allocated_q[lane][slot] <= 1'b0;
        end else begin
          if (result_hit) begin
            checked_q[lane][slot] <= 1'b1;
            blocked_q[lane][slot] <= lookup_active_i[lane];
          end
          if (local_take[lane][slot]) begin
            taken_q[lane][slot]     <= 1'b1;
            allocated_q[lane][slot] <= local_alloc_valid_o;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (local_take[lane][slot]) begin
          slot_entry_q[lane][slot] <= local_index_i;
        end
      end
    end
  end

  // ===========================================================================
  // Lookup answers of remote lines
  // ===========================================================================

  logic        [NUM_LANES-1:0]                 answer_push_ready;
  logic        [NUM_LANES-1:0]                 answer_valid;
  logic        [NUM_LANES-1:0]                 answer_pop;
  logic        [NUM_LANES-1:0][FIFO_CNT_W-1:0] unused_answer_count;
  tsy_tc_rsp_t [NUM_LANES-1:0]                 tc_answer;

  // Answers are queued, so the ready to the array comes from a register
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_tc_answer
    assign tc_rsp_ready_o[lane] = run_i && answer_push_ready[lane];

    tsy_fifo #(
        .WIDTH(TC_RSP_W),
        .DEPTH(2)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(tc_rsp_valid_i[lane] && run_i),
        .push_ready_o(answer_push_ready[lane]),
        .push_data_i (tc_rsp_i[lane]),
        .pop_valid_o (answer_valid[lane]),
        .pop_ready_i (answer_pop[lane]),
        .pop_data_o  (tc_answer[lane]),
        .count_o     (unused_answer_count[lane])
    );
  end

  // Slot and header of each answer
  logic           [NUM_LANES-1:0][RQE_SLOT_W-1:0] answer_slot;
  tsy_rqe_slot_t  [NUM_LANES-1:0]                 answer_header;
  logic           [NUM_LANES-1:0]                 answer_takes;
  logic           [NUM_LANES-1:0]                 answer_checked;
  tsy_rqe_alloc_t [NUM_LANES-1:0]                 answer_alloc;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_answer
    assign answer_slot[lane] = tc_answer[lane].id[RQE_SLOT_W-1:0];
    assign answer_header[lane] = slot_q[lane][answer_slot[lane]];
    assign answer_takes[lane] = !blocked_q[lane][answer_slot[lane]] && tc_lookup_takes(
        tc_answer[lane].status,
        tc_answer[lane].agent.kind,
        tc_answer[lane].fields.tokens,
        tc_answer[lane].fields.owner,
        answer_header[lane].write
    );
    assign answer_checked[lane] = answer_valid[lane] && checked_q[lane][answer_slot[lane]];
    assign answer_alloc[lane].local_line = 1'b0;
    assign answer_alloc[lane].forward = 1'b0;
    assign answer_alloc[lane].checked = 1'b1;
    assign answer_alloc[lane].write = answer_header[lane].write;
    assign answer_alloc[lane].src = answer_header[lane].src;
    assign answer_alloc[lane].tag = answer_header[lane].tag;
    assign answer_alloc[lane].addr = tc_answer[lane].addr;
  end

  // ===========================================================================
  // One remote entry a cycle
  // ===========================================================================

  logic [NUM_LANES-1:0] alloc_request;
  logic [NUM_LANES-1:0] alloc_grant;
  logic [ SOURCE_W-1:0] unused_grant_index;
  logic                 alloc_grant_valid;

  // An answer waits at the head of its queue until the check has returned
  assign alloc_request = answer_checked & answer_takes;

  tsy_rr_arb #(
      .N(NUM_LANES)
  ) u_alloc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (alloc_request),
      .advance_i  (1'b1),
      .gnt_o      (alloc_grant),
      .gnt_idx_o  (unused_grant_index),
      .gnt_valid_o(alloc_grant_valid)
  );

  // With no transient entry free every request is ignored (rule 3)
  assign answer_pop = answer_checked & (~answer_takes | alloc_grant | {NUM_LANES{!alloc_free_i}});

  assign alloc_valid_o = alloc_grant_valid && alloc_free_i;

  always_comb begin
    alloc_o = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      alloc_o |= alloc_grant[lane] ? answer_alloc[lane] : '0;
    end
  end

  always_comb begin
    slot_clear = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (answer_pop[lane]) begin
        slot_clear[lane][answer_slot[lane]] = 1'b1;
      end
    end
    if (local_taken && local_checked) begin
      slot_clear[local_merged.lane][local_merged.slot] = 1'b1;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (result_valid[lane] && result_taken[lane]) begin
        slot_clear[lane][result_slot[lane]] = 1'b1;
      end
    end
  end

  assign idle_o = (slot_busy_q == '0);

  logic unused_counts;

  assign unused_counts = ^{
    unused_remote_count,
    unused_local_count,
    unused_merged_count,
    unused_acquire_count,
    unused_answer_count,
    unused_grant_index
  };

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert
    `TSY_ASSERT_IF(a_request_opcode, req_valid_i[lane],
                   (req_i[lane].opcode == OP_GETS) || (req_i[lane].opcode == OP_GETM), clk_i,
                   rst_ni)
    `TSY_ASSERT_IF(a_request_stable, req_valid_i[lane] && !req_ready_o[lane],
                   ##1 req_valid_i[lane] && $stable(req_i[lane]), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_answer_slot_busy, answer_valid[lane], slot_busy_q[lane][answer_slot[lane]],
                   clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_req_stable, tc_req_valid_o[lane] && !tc_req_ready_i[lane],
                   ##1 tc_req_valid_o[lane] && $stable(tc_req_o[lane]), clk_i, rst_ni)
  end
  `TSY_ASSERT_IF(a_local_slot_busy, local_valid, slot_busy_q[local_merged.lane][local_merged.slot],
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(
      a_slot_cleared_once, local_taken,
      !answer_pop[local_merged.lane] || (answer_slot[local_merged.lane] != local_merged.slot),
      clk_i, rst_ni)
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert_check
    `TSY_ASSERT(a_lookup_answered, lookup_result_valid_i[lane] == result_valid[lane], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_result_slot_busy, result_valid[lane],
                   slot_busy_q[lane][result_slot[lane]] && !checked_q[lane][result_slot[lane]],
                   clk_i, rst_ni)
  end
  `TSY_ASSERT_IF(a_hf_req_stable, hf_req_valid_o && !hf_req_ready_i, ##1 hf_req_valid_o && $stable
                                                                     (hf_req_o), clk_i, rst_ni)

endmodule
