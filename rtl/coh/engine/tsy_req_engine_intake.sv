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

    // Home filter lookups of every lane
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,
    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

    // Request worth an entry; refused when no transient entry is free
    output logic           alloc_valid_o,
    input  logic           alloc_free_i,
    output tsy_rqe_alloc_t alloc_o,

    output logic idle_o
);

  localparam int unsigned SOURCES = NUM_LANES + 1;
  localparam int unsigned SOURCE_HF = NUM_LANES;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned LOOKUP_W = LANE_W + RQE_SLOT_W + LINE_ADDR_W;
  localparam int unsigned TC_RSP_W = $bits(tsy_tc_rsp_t);
  localparam int unsigned HF_RSP_W = $bits(tsy_hf_rsp_t);
  localparam int unsigned FIFO_CNT_W = 2;

  typedef struct packed {
    logic [LANE_W-1:0]      lane;
    logic [RQE_SLOT_W-1:0]  slot;
    logic [LINE_ADDR_W-1:0] addr;
  } lookup_t;

  // ===========================================================================
  // Lanes: slot store and lookup queues
  // ===========================================================================

  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0] slot_busy_q;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0] slot_set;
  logic          [NUM_LANES-1:0][ RQE_SLOTS-1:0] slot_clear;
  tsy_rqe_slot_t [NUM_LANES-1:0][ RQE_SLOTS-1:0] slot_q;

  logic          [NUM_LANES-1:0]                 lane_accept;
  logic          [NUM_LANES-1:0]                 lane_local;
  logic          [NUM_LANES-1:0][RQE_SLOT_W-1:0] lane_slot;
  logic          [NUM_LANES-1:0]                 lane_slot_free;
  lookup_t       [NUM_LANES-1:0]                 lane_lookup;

  logic          [NUM_LANES-1:0]                 remote_push_ready;
  logic          [NUM_LANES-1:0]                 local_push_ready;
  logic          [NUM_LANES-1:0]                 local_pop_valid;
  logic          [NUM_LANES-1:0]                 local_pop;
  lookup_t       [NUM_LANES-1:0]                 local_head;
  lookup_t       [NUM_LANES-1:0]                 remote_head;
  logic          [NUM_LANES-1:0][FIFO_CNT_W-1:0] unused_remote_count;
  logic          [NUM_LANES-1:0][FIFO_CNT_W-1:0] unused_local_count;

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
  // Home filter port: local lookups of the three lanes
  // ===========================================================================

  logic    [ NUM_LANES-1:0] local_grant;
  logic    [    LANE_W-1:0] local_grant_index;
  logic                     local_grant_valid;
  logic                     hf_push_ready;
  lookup_t                  hf_head;
  logic    [FIFO_CNT_W-1:0] unused_hf_count;

  tsy_rr_arb #(
      .N(NUM_LANES)
  ) u_local_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (local_pop_valid),
      .advance_i  (hf_push_ready),
      .gnt_o      (local_grant),
      .gnt_idx_o  (local_grant_index),
      .gnt_valid_o(local_grant_valid)
  );

  assign local_pop = local_grant & {NUM_LANES{hf_push_ready}};

  tsy_fifo #(
      .WIDTH(LOOKUP_W),
      .DEPTH(2)
  ) u_hf_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(local_grant_valid),
      .push_ready_o(hf_push_ready),
      .push_data_i (local_head[local_grant_index]),
      .pop_valid_o (hf_req_valid_o),
      .pop_ready_i (hf_req_ready_i),
      .pop_data_o  (hf_head),
      .count_o     (unused_hf_count)
  );

  always_comb begin
    hf_req_o      = '0;
    hf_req_o.op   = TOP_LOOKUP;
    hf_req_o.addr = hf_req_valid_o ? hf_head.addr : '0;
    hf_req_o.id   = TAG_ID_W'({hf_head.lane, hf_head.slot});
  end

  // ===========================================================================
  // Lookup answers
  // ===========================================================================

  logic        [  SOURCES-1:0]                 answer_push_ready;
  logic        [  SOURCES-1:0]                 answer_valid;
  logic        [  SOURCES-1:0]                 answer_pop;
  logic        [  SOURCES-1:0][FIFO_CNT_W-1:0] unused_answer_count;
  tsy_tc_rsp_t [NUM_LANES-1:0]                 tc_answer;
  tsy_hf_rsp_t                                 hf_answer;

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

  assign hf_rsp_ready_o = run_i && answer_push_ready[SOURCE_HF];

  tsy_fifo #(
      .WIDTH(HF_RSP_W),
      .DEPTH(2)
  ) u_hf_answer_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hf_rsp_valid_i && run_i),
      .push_ready_o(answer_push_ready[SOURCE_HF]),
      .push_data_i (hf_rsp_i),
      .pop_valid_o (answer_valid[SOURCE_HF]),
      .pop_ready_i (answer_pop[SOURCE_HF]),
      .pop_data_o  (hf_answer),
      .count_o     (unused_answer_count[SOURCE_HF])
  );

  // Slot and header of each answer
  logic           [SOURCES-1:0][    LANE_W-1:0] answer_lane;
  logic           [SOURCES-1:0][RQE_SLOT_W-1:0] answer_slot;
  tsy_rqe_slot_t  [SOURCES-1:0]                 answer_header;
  logic           [SOURCES-1:0]                 answer_takes;
  tsy_rqe_alloc_t [SOURCES-1:0]                 answer_alloc;

  for (genvar source = 0; source < SOURCES; source++) begin : g_answer
    if (source < NUM_LANES) begin : g_tc
      assign answer_lane[source] = LANE_W'(source);
      assign answer_slot[source] = tc_answer[source].id[RQE_SLOT_W-1:0];
      assign answer_takes[source] = tc_lookup_takes(
          tc_answer[source].status,
          tc_answer[source].agent.kind,
          tc_answer[source].fields.tokens,
          tc_answer[source].fields.owner,
          answer_header[source].write
      );
      assign answer_alloc[source].local_line = 1'b0;
      assign answer_alloc[source].addr = tc_answer[source].addr;
    end else begin : g_hf
      assign answer_lane[source] = hf_answer.id[RQE_SLOT_W+:LANE_W];
      assign answer_slot[source] = hf_answer.id[RQE_SLOT_W-1:0];
      assign answer_takes[source] = hf_lookup_takes(
          hf_answer.status, hf_answer.agent.kind, hf_answer.fields, answer_header[source].write
      );
      assign answer_alloc[source].local_line = 1'b1;
      assign answer_alloc[source].addr = hf_answer.addr;
    end

    assign answer_header[source] = slot_q[answer_lane[source]][answer_slot[source]];
    assign answer_alloc[source].write = answer_header[source].write;
    assign answer_alloc[source].src = answer_header[source].src;
    assign answer_alloc[source].tag = answer_header[source].tag;
  end

  // ===========================================================================
  // One entry a cycle
  // ===========================================================================

  logic [ SOURCES-1:0] alloc_request;
  logic [ SOURCES-1:0] alloc_grant;
  logic [SOURCE_W-1:0] alloc_grant_index;
  logic                alloc_grant_valid;

  assign alloc_request = answer_valid & answer_takes;

  tsy_rr_arb #(
      .N(SOURCES)
  ) u_alloc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (alloc_request),
      .advance_i  (1'b1),
      .gnt_o      (alloc_grant),
      .gnt_idx_o  (alloc_grant_index),
      .gnt_valid_o(alloc_grant_valid)
  );

  // With no transient entry free every request is ignored (rule 3)
  assign answer_pop = answer_valid & (~answer_takes | alloc_grant | {SOURCES{!alloc_free_i}});

  assign alloc_valid_o = alloc_grant_valid && alloc_free_i;
  assign alloc_o = answer_alloc[alloc_grant_index];

  always_comb begin
    slot_clear = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (answer_pop[source]) begin
        slot_clear[answer_lane[source]][answer_slot[source]] = 1'b1;
      end
    end
  end

  assign idle_o = (slot_busy_q == '0);

  logic unused_counts;

  assign unused_counts = ^{
    unused_remote_count,
    unused_local_count,
    unused_hf_count,
    unused_answer_count,
    hf_answer.id[TAG_ID_W-1:RQE_SLOT_W+LANE_W],
    hf_answer.way,
    hf_answer.state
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
  `TSY_ASSERT_IF(a_hf_answer_slot_busy, answer_valid[SOURCE_HF],
                 slot_busy_q[answer_lane[SOURCE_HF]][answer_slot[SOURCE_HF]], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_hf_req_stable, hf_req_valid_o && !hf_req_ready_i, ##1 hf_req_valid_o && $stable
                                                                     (hf_req_o), clk_i, rst_ni)

endmodule
