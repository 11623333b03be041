// =============================================================================
// tsy_req_engine_intake.sv : request sinks, bank queues and entry requests
// =============================================================================

`include "tsy_assert.svh"

module tsy_req_engine_intake
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_req_engine_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES,
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     run_i,
    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Incoming requests, two sinks per lane
    input  logic     [NUM_LANES-1:0][LANE_SINKS-1:0] req_valid_i,
    output logic     [NUM_LANES-1:0][LANE_SINKS-1:0] req_ready_o,
    input  tsy_hdr_t [NUM_LANES-1:0][LANE_SINKS-1:0] req_i,

    // Token cache lookups, one stream per bank
    output logic        [TC_BANKS-1:0] tc_ik_req_valid_o,
    input  logic        [TC_BANKS-1:0] tc_ik_req_ready_i,
    output tsy_tc_req_t [TC_BANKS-1:0] tc_ik_req_o,
    input  logic        [TC_BANKS-1:0] tc_ik_rsp_valid_i,
    output logic        [TC_BANKS-1:0] tc_ik_rsp_ready_o,
    input  tsy_tc_rsp_t [TC_BANKS-1:0] tc_ik_rsp_i,

    // Home filter acquires of new local entries, one stream per bank
    output logic        [HF_BANKS-1:0] hf_ik_req_valid_o,
    input  logic        [HF_BANKS-1:0] hf_ik_req_ready_i,
    output tsy_hf_req_t [HF_BANKS-1:0] hf_ik_req_o,
    input  logic        [HF_BANKS-1:0] hf_ik_rsp_valid_i,
    output logic        [HF_BANKS-1:0] hf_ik_rsp_ready_o,
    input  tsy_hf_rsp_t [HF_BANKS-1:0] hf_ik_rsp_i,

    // Acquire answers of the banks, one a cycle, for the entries
    output logic        acquire_rsp_valid_o,
    input  logic        acquire_rsp_ready_i,
    output tsy_hf_rsp_t acquire_rsp_o,

    // Remote request worth an entry; refused when no transient entry is free
    output logic           alloc_valid_o,
    input  logic           alloc_free_i,
    output tsy_rqe_alloc_t alloc_o,

    // Local request and the entry it gets
    output logic                           local_alloc_valid_o,
    input  logic                           local_free_i,
    input  logic           [RQE_IDX_W-1:0] local_index_i,
    output tsy_rqe_alloc_t                 local_alloc_o,

    // Home filter sets that forwarding entries wait on
    input tsy_rqe_set_wait_t [RQE_SET_WAITS-1:0] waited_i,

    // Count of table actions, kept with each request at its lookup and
    // handed on with its entry
    input  logic [RQE_SEQ_W-1:0] seq_i,
    output logic [RQE_SEQ_W-1:0] alloc_seq_o,
    output logic [RQE_SEQ_W-1:0] local_seq_o,

    // Persistent table lookups, one per source, answered three cycles later
    output logic [RQE_SOURCES-1:0]                  lookup_valid_o,
    output logic [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic [RQE_SOURCES-1:0]                  lookup_result_valid_i,
    input  logic [RQE_SOURCES-1:0]                  lookup_active_i,

    // Check results of local entries allocated before their lookup returned
    output tsy_rqe_check_t [RQE_SOURCES-1:0] check_o,

    output logic idle_o
);

  localparam int unsigned QUEUES = TC_BANKS + HF_BANKS;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);
  localparam int unsigned RANK_W = $clog2(RQE_SOURCES);
  localparam int unsigned QUEUE_CNT_W = $clog2(RQE_BANK_DEPTH + 1);
  localparam int unsigned TC_BANK_W = tag_bank_w(TC_BANKS);
  localparam int unsigned HF_BANK_W = tag_bank_w(HF_BANKS);
  localparam int unsigned TC_SET_W = tag_set_w(TC_LINES_INST, TC_WAYS, TC_BANKS);
  localparam int unsigned HF_SET_W = tag_set_w(HF_LINES_INST, HF_WAYS, HF_BANKS);
  localparam int unsigned FIFO_CNT_W = 2;

  typedef struct packed {
    logic [RQE_SOURCE_W-1:0] source;
    logic [RQE_SLOT_W-1:0]   slot;
    logic [LINE_ADDR_W-1:0]  addr;
  } lookup_t;

  localparam int unsigned LOOKUP_W = $bits(lookup_t);

  // Request in a source's input register, with its bank queue decoded as it
  // arrives
  typedef struct packed {
    lookup_t            lookup;
    logic [QUEUE_W-1:0] bank_queue;
  } arrival_t;

  localparam int unsigned ARRIVAL_W = $bits(arrival_t);

  // Lookup answer kept until the entry decision, with the request's header
  // and whether it is worth an entry for a read and for a write
  typedef struct packed {
    logic [RQE_SOURCE_W-1:0] source;
    logic [RQE_SLOT_W-1:0]   slot;
    logic [LINE_ADDR_W-1:0]  addr;
    tsy_rqe_slot_t           header;
    logic                    takes_read;
    logic                    takes_write;
  } answer_t;

  localparam int unsigned ANSWER_W = $bits(answer_t);

  typedef struct packed {
    logic [RQE_IDX_W-1:0]   entry;
    logic [LINE_ADDR_W-1:0] addr;
  } acquire_t;

  // Bank of a line, by the tag arrays' own function
  function automatic logic [TC_BANK_W-1:0] tc_bank_of(logic [LINE_ADDR_W-1:0] addr);
    return TC_BANK_W'(tag_bank(addr, TC_BANK_W, TC_SET_W));
  endfunction

  function automatic logic [HF_BANK_W-1:0] hf_bank_of(logic [LINE_ADDR_W-1:0] addr);
    return HF_BANK_W'(tag_bank(addr, HF_BANK_W, HF_SET_W));
  endfunction

  // Token cache banks take the low queues and home filter banks the rest
  function automatic logic [QUEUE_W-1:0] queue_of(logic [LINE_ADDR_W-1:0] addr,
                                                  logic [HOME_LSB_BITS-1:0] home_lsb,
                                                  logic [SOCKET_W-1:0] socket);
    if (home_of(addr, home_lsb) == socket) begin
      return QUEUE_W'(TC_BANKS) + QUEUE_W'(hf_bank_of(addr));
    end
    return QUEUE_W'(tc_bank_of(addr));
  endfunction

  // ===========================================================================
  // Sources: slot store and input registers
  // ===========================================================================

  tsy_hdr_t      [RQE_SOURCES-1:0]                 req;
  logic          [RQE_SOURCES-1:0]                 req_valid;
  logic          [RQE_SOURCES-1:0]                 req_ready;

  logic          [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] slot_busy_q;
  logic          [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] slot_set;
  logic          [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] slot_clear;
  tsy_rqe_slot_t [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] slot_q;

  // Persistent table check of each slot
  logic          [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] checked;
  logic          [RQE_SOURCES-1:0][ RQE_SLOTS-1:0] blocked;

  logic          [RQE_SOURCES-1:0]                 accept;
  logic          [RQE_SOURCES-1:0][RQE_SLOT_W-1:0] free_slot;
  logic          [RQE_SOURCES-1:0]                 slot_free;
  arrival_t      [RQE_SOURCES-1:0]                 arriving;
  logic          [RQE_SOURCES-1:0]                 input_ready;
  logic          [RQE_SOURCES-1:0]                 head_valid;
  arrival_t      [RQE_SOURCES-1:0]                 head_entry;
  lookup_t       [RQE_SOURCES-1:0]                 head;
  tsy_rqe_slot_t [RQE_SOURCES-1:0]                 head_header;
  logic          [RQE_SOURCES-1:0]                 steer;
  logic          [RQE_SOURCES-1:0][FIFO_CNT_W-1:0] unused_input_count;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar sink = 0; sink < LANE_SINKS; sink++) begin : g_sink
      assign req[lane*LANE_SINKS+sink]       = req_i[lane][sink];
      assign req_valid[lane*LANE_SINKS+sink] = req_valid_i[lane][sink];
      assign req_ready_o[lane][sink]         = req_ready[lane*LANE_SINKS+sink];
    end
  end

  for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_source

    // Lowest free slot
    always_comb begin
      free_slot[s] = '0;
      slot_free[s] = 1'b0;
      for (int slot = RQE_SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_busy_q[s][slot]) begin
          free_slot[s] = RQE_SLOT_W'(slot);
          slot_free[s] = 1'b1;
        end
      end
    end

    assign req_ready[s] = run_i && slot_free[s] && input_ready[s];
    assign accept[s]    = req_valid[s] && req_ready[s];

    assign arriving[s].lookup.source = RQE_SOURCE_W'(s);
    assign arriving[s].lookup.slot   = free_slot[s];
    assign arriving[s].lookup.addr   = req[s].addr;
    assign arriving[s].bank_queue    = queue_of(req[s].addr, home_lsb_i, socket_id_i);

    always_comb begin
      slot_set[s] = '0;
      slot_set[s][free_slot[s]] = accept[s];
    end

    always_ff @(posedge clk_i) begin
      if (accept[s]) begin
        slot_q[s][free_slot[s]].write <= (req[s].opcode == OP_GETM);
        slot_q[s][free_slot[s]].src   <= req[s].src;
        slot_q[s][free_slot[s]].tag   <= req[s].tag;
        slot_q[s][free_slot[s]].seq   <= seq_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_busy_q[s] <= '0;
      end else begin
        slot_busy_q[s] <= (slot_busy_q[s] | slot_set[s]) & ~slot_clear[s];
      end
    end

    // The router's ready comes from the count of this register stage alone
    tsy_fifo #(
        .WIDTH(ARRIVAL_W),
        .DEPTH(2)
    ) u_input (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(accept[s]),
        .push_ready_o(input_ready[s]),
        .push_data_i (arriving[s]),
        .pop_valid_o (head_valid[s]),
        .pop_ready_i (steer[s]),
        .pop_data_o  (head_entry[s]),
        .count_o     (unused_input_count[s])
    );

    assign head[s] = head_entry[s].lookup;

    // The header goes with a local request into its home filter queue, so
    // that the slot select is off the path to the entries
    assign head_header[s] = slot_q[s][head_entry[s].lookup.slot];
  end

  // ===========================================================================
  // Steering to the bank queues
  // ===========================================================================

  // Token cache banks take the low queues and home filter banks the rest.
  // Sources that meet at one queue enter it in a rotating order, and each
  // enters only while a place is left for its rank.
  logic    [ RQE_SOURCES-1:0][     QUEUE_W-1:0] target;
  logic    [ RQE_SOURCES-1:0][RQE_SOURCE_W-1:0] order;
  logic    [ RQE_SOURCES-1:0][      RANK_W-1:0] rank;
  logic    [RQE_SOURCE_W-1:0]                   rotate_q;
  logic    [      QUEUES-1:0][ QUEUE_CNT_W-1:0] queue_free;
  logic    [      QUEUES-1:0][ RQE_SOURCES-1:0] queue_push;
  logic    [      QUEUES-1:0]                   queue_valid;
  logic    [      QUEUES-1:0]                   queue_pop;
  lookup_t [      QUEUES-1:0]                   queue_head;
  tsy_rqe_slot_t [  HF_BANKS-1:0]               queue_header;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= (rotate_q == RQE_SOURCE_W'(RQE_SOURCES - 1)) ? '0 : rotate_q + 1'b1;
    end
  end

  for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_target
    assign target[s] = head_entry[s].bank_queue;
    assign order[s]   = (RQE_SOURCE_W'(s) >= rotate_q)
                        ? RQE_SOURCE_W'(s) - rotate_q
                        : RQE_SOURCE_W'(s + RQE_SOURCES) - rotate_q;

    always_comb begin
      rank[s] = '0;
      for (int t = 0; t < RQE_SOURCES; t++) begin
        if ((t != s) && head_valid[t] && (target[t] == target[s]) && (order[t] < order[s])) begin
          rank[s] += RANK_W'(1);
        end
      end
    end

    logic [QUEUE_W-1:0] target_queue;

    assign target_queue = (32'(target[s]) < QUEUES) ? target[s] : '0;
    assign steer[s] = run_i && head_valid[s] && (QUEUE_CNT_W'(rank[s]) < queue_free[target_queue]);
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_push
      assign queue_push[q][s] = steer[s] && (target[s] == QUEUE_W'(q));
    end

    if (q < TC_BANKS) begin : g_tc
      tsy_req_engine_queue #(
          .SOURCES(RQE_SOURCES),
          .DEPTH  (RQE_BANK_DEPTH),
          .WIDTH  (LOOKUP_W)
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .push_i     (queue_push[q]),
          .rank_i     (rank),
          .data_i     (head),
          .free_o     (queue_free[q]),
          .pop_valid_o(queue_valid[q]),
          .pop_ready_i(queue_pop[q]),
          .pop_data_o (queue_head[q])
      );
    end else begin : g_hf
      typedef struct packed {
        lookup_t       lookup;
        tsy_rqe_slot_t header;
      } queued_t;

      queued_t [RQE_SOURCES-1:0] queued;
      queued_t                   queued_head;

      for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_queued
        assign queued[s].lookup = head[s];
        assign queued[s].header = head_header[s];
      end

      tsy_req_engine_queue #(
          .SOURCES(RQE_SOURCES),
          .DEPTH  (RQE_BANK_DEPTH),
          .WIDTH  ($bits(queued_t))
      ) u_queue (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .push_i     (queue_push[q]),
          .rank_i     (rank),
          .data_i     (queued),
          .free_o     (queue_free[q]),
          .pop_valid_o(queue_valid[q]),
          .pop_ready_i(queue_pop[q]),
          .pop_data_o (queued_head)
      );

      assign queue_head[q]            = queued_head.lookup;
      assign queue_header[q-TC_BANKS] = queued_head.header;
    end
  end

  // ===========================================================================
  // Token cache banks: lookups
  // ===========================================================================

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_tc_bank
    assign tc_ik_req_valid_o[b] = queue_valid[b];
    assign queue_pop[b]         = tc_ik_req_ready_i[b];

    always_comb begin
      tc_ik_req_o[b]      = '0;
      tc_ik_req_o[b].op   = TOP_LOOKUP;
      tc_ik_req_o[b].addr = queue_valid[b] ? queue_head[b].addr : '0;
      tc_ik_req_o[b].id   = TAG_ID_W'({queue_head[b].source, queue_head[b].slot});
    end
  end

  // ===========================================================================
  // Home filter banks: one local entry a cycle, then its acquire
  // ===========================================================================

  logic     [ HF_BANKS-1:0]                 acquire_room;
  logic     [ HF_BANKS-1:0]                 local_request;
  logic     [ HF_BANKS-1:0]                 local_grant;
  logic     [HF_BANK_W-1:0]                 local_grant_index;
  logic                                     local_taken;
  lookup_t                                  local_merged;
  acquire_t                                 acquire_new;
  acquire_t [ HF_BANKS-1:0]                 acquire_head;
  logic     [ HF_BANKS-1:0][FIFO_CNT_W-1:0] unused_acquire_count;

  // The room of a bank comes from its queue count, so the array's ready
  // reaches no allocation
  for (genvar b = 0; b < HF_BANKS; b++) begin : g_hf_request
    assign local_request[b]      = run_i && queue_valid[TC_BANKS+b] && acquire_room[b];
    assign queue_pop[TC_BANKS+b] = local_grant[b];
  end

  tsy_rr_arb #(
      .N(HF_BANKS)
  ) u_local_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (local_request),
      .advance_i  (1'b1),
      .gnt_o      (local_grant),
      .gnt_idx_o  (local_grant_index),
      .gnt_valid_o(local_taken)
  );

  tsy_rqe_slot_t                    local_header;
  logic          [RQE_SOURCE_W-1:0] local_source;
  logic                             local_checked;
  logic                             local_blocked;

  // Selected by the one-hot grant, which is shallower than the index
  always_comb begin
    local_merged = '0;
    local_header = '0;
    for (int b = 0; b < HF_BANKS; b++) begin
      local_merged |= local_grant[b] ? queue_head[TC_BANKS+b] : '0;
      local_header |= local_grant[b] ? queue_header[b] : '0;
    end
  end

  // Header of the local request
  assign local_source = source_held(local_merged.source);
  assign local_checked = checked[local_source][local_merged.slot];
  assign local_blocked = local_checked && blocked[local_source][local_merged.slot];
  assign local_alloc_o.local_line = 1'b1;
  assign local_alloc_o.forward = 1'b0;
  assign local_alloc_o.checked = local_checked;
  assign local_alloc_o.write = local_header.write;
  assign local_alloc_o.src = local_header.src;
  assign local_alloc_o.tag = local_header.tag;
  assign local_alloc_o.addr = local_merged.addr;
  assign local_seq_o = local_header.seq;

  // A set that a forwarding entry waits on is full for every transient
  // request, which is ignored and sent again by its requester
  logic [HF_BANKS-1:0] head_waited;

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_head_waited
    logic [TAG_SET_W-1:0] head_set;

    assign head_set = TAG_SET_W'(queue_head[TC_BANKS+b].addr[HF_BANK_W+:HF_SET_W]);

    always_comb begin
      head_waited[b] = 1'b0;
      for (int s = 0; s < RQE_SET_WAITS; s++) begin
        if (waited_i[s].valid && (waited_i[s].bank == TAG_BANK_W'(b))
            && (waited_i[s].set == head_set)) begin
          head_waited[b] = 1'b1;
        end
      end
    end
  end

  // With no transient entry free, with a persistent request active for the
  // line, or with its set held for a forward, the request is ignored
  assign local_alloc_valid_o = local_taken && local_free_i && !local_blocked
                               && ((head_waited & local_grant) == '0);

  assign acquire_new.entry = local_index_i;
  assign acquire_new.addr = local_merged.addr;

  // A local line is not looked up in the home filter. It takes an entry at
  // once, and its acquire binds the way to that entry, so tokens are only
  // ever taken on an acquire answer and never on a lookup that a tracker may
  // since have overtaken.
  for (genvar b = 0; b < HF_BANKS; b++) begin : g_acquire
    tsy_fifo #(
        .WIDTH($bits(acquire_t)),
        .DEPTH(2)
    ) u_acquire (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(local_grant[b] && local_alloc_valid_o),
        .push_ready_o(acquire_room[b]),
        .push_data_i (acquire_new),
        .pop_valid_o (hf_ik_req_valid_o[b]),
        .pop_ready_i (hf_ik_req_ready_i[b]),
        .pop_data_o  (acquire_head[b]),
        .count_o     (unused_acquire_count[b])
    );

    always_comb begin
      hf_ik_req_o[b]             = '0;
      hf_ik_req_o[b].op          = TOP_ACQUIRE;
      hf_ik_req_o[b].addr        = hf_ik_req_valid_o[b] ? acquire_head[b].addr : '0;
      hf_ik_req_o[b].id          = TAG_ID_W'(acquire_head[b].entry);
      hf_ik_req_o[b].agent.kind  = AGK_ENGINE;
      hf_ik_req_o[b].agent.index = AGENT_IDX_W'(acquire_head[b].entry);
    end
  end

  // Acquire answers of the banks, one a cycle
  logic [ HF_BANKS-1:0] acquire_grant;
  logic [HF_BANK_W-1:0] acquire_grant_index;

  tsy_rr_arb #(
      .N(HF_BANKS)
  ) u_acquire_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (hf_ik_rsp_valid_i & {HF_BANKS{run_i}}),
      .advance_i  (acquire_rsp_ready_i),
      .gnt_o      (acquire_grant),
      .gnt_idx_o  (acquire_grant_index),
      .gnt_valid_o(acquire_rsp_valid_o)
  );

  assign hf_ik_rsp_ready_o = acquire_grant & {HF_BANKS{acquire_rsp_ready_i}};
  assign acquire_rsp_o     = hf_ik_rsp_i[acquire_grant_index];

  // ===========================================================================
  // Rule 3: no transient request while a persistent request holds the line
  // ===========================================================================

  logic [RQE_SOURCES-1:0][LINE_ADDR_W-1:0] accept_addr;
  logic [RQE_SOURCES-1:0]                  result_valid;
  logic [RQE_SOURCES-1:0][ RQE_SLOT_W-1:0] result_slot;
  logic [RQE_SOURCES-1:0]                  result_taken;

  for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_accept_addr
    assign accept_addr[s] = req[s].addr;
  end

  tsy_req_engine_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (accept),
      .addr_i         (accept_addr),
      .free_slot_i    (free_slot),
      .slot_set_i     (slot_set),
      .local_taken_i  (local_taken),
      .local_source_i (local_merged.source),
      .local_slot_i   (local_merged.slot),
      .local_alloc_i  (local_alloc_valid_o),
      .local_index_i  (local_index_i),
      .lookup_valid_o (lookup_valid_o),
      .lookup_addr_o  (lookup_addr_o),
      .lookup_active_i(lookup_active_i),
      .check_o        (check_o),
      .checked_o      (checked),
      .blocked_o      (blocked),
      .result_valid_o (result_valid),
      .result_slot_o  (result_slot),
      .result_taken_o (result_taken)
  );

  // ===========================================================================
  // Lookup answers of the token cache banks
  // ===========================================================================

  logic    [TC_BANKS-1:0]                 answer_push_ready;
  logic    [TC_BANKS-1:0]                 answer_valid;
  logic    [TC_BANKS-1:0]                 answer_pop;
  logic    [TC_BANKS-1:0][FIFO_CNT_W-1:0] unused_answer_count;
  answer_t [TC_BANKS-1:0]                 answer_in;
  answer_t [TC_BANKS-1:0]                 answer;

  // Answers are queued, so the ready to the array comes from a register
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_tc_answer
    assign tc_ik_rsp_ready_o[b] = run_i && answer_push_ready[b];

    assign answer_in[b].source = tc_ik_rsp_i[b].id[RQE_SLOT_W+:RQE_SOURCE_W];
    assign answer_in[b].slot = tc_ik_rsp_i[b].id[RQE_SLOT_W-1:0];
    assign answer_in[b].addr = tc_ik_rsp_i[b].addr;
    // The header is read as the answer is queued, which keeps the slot
    // select off the path from the queue head to the entries
    assign answer_in[b].header = slot_q[source_held(answer_in[b].source)][answer_in[b].slot];
    assign answer_in[b].takes_read = tc_lookup_takes(
        tc_ik_rsp_i[b].status,
        tc_ik_rsp_i[b].agent.kind,
        tc_ik_rsp_i[b].fields.tokens,
        tc_ik_rsp_i[b].fields.owner,
        1'b0
    );
    assign answer_in[b].takes_write = tc_lookup_takes(
        tc_ik_rsp_i[b].status,
        tc_ik_rsp_i[b].agent.kind,
        tc_ik_rsp_i[b].fields.tokens,
        tc_ik_rsp_i[b].fields.owner,
        1'b1
    );

    tsy_fifo #(
        .WIDTH(ANSWER_W),
        .DEPTH(2)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(tc_ik_rsp_valid_i[b] && run_i),
        .push_ready_o(answer_push_ready[b]),
        .push_data_i (answer_in[b]),
        .pop_valid_o (answer_valid[b]),
        .pop_ready_i (answer_pop[b]),
        .pop_data_o  (answer[b]),
        .count_o     (unused_answer_count[b])
    );
  end

  // Check flags and request kind of each answer
  logic [TC_BANKS-1:0] answer_takes;
  logic [TC_BANKS-1:0] answer_checked;

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_answer
    logic                    write;
    logic [RQE_SOURCE_W-1:0] source;

    assign write = answer[b].header.write;
    assign source = source_held(answer[b].source);
    assign answer_takes[b] = !blocked[source][answer[b].slot]
                             && (write ? answer[b].takes_write : answer[b].takes_read);
    assign answer_checked[b] = answer_valid[b] && checked[source][answer[b].slot];
  end

  // ===========================================================================
  // One remote entry a cycle
  // ===========================================================================

  logic          [ TC_BANKS-1:0] alloc_request;
  logic          [ TC_BANKS-1:0] alloc_grant;
  logic          [TC_BANK_W-1:0] alloc_grant_index;
  logic                          alloc_grant_valid;
  answer_t                       alloc_answer;
  tsy_rqe_slot_t                 alloc_header;

  // An answer waits at the head of its queue until the check has returned
  assign alloc_request = answer_checked & answer_takes;

  tsy_rr_arb #(
      .N(TC_BANKS)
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
  assign answer_pop = answer_checked & (~answer_takes | alloc_grant | {TC_BANKS{!alloc_free_i}});

  assign alloc_valid_o = alloc_grant_valid && alloc_free_i;
  always_comb begin
    alloc_answer = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      alloc_answer |= alloc_grant[b] ? answer[b] : '0;
    end
  end
  assign alloc_header = alloc_answer.header;

  assign alloc_seq_o = alloc_header.seq;

  always_comb begin
    alloc_o            = '0;
    alloc_o.local_line = 1'b0;
    alloc_o.forward    = 1'b0;
    alloc_o.checked    = 1'b1;
    alloc_o.write      = alloc_header.write;
    alloc_o.src        = alloc_header.src;
    alloc_o.tag        = alloc_header.tag;
    alloc_o.addr       = alloc_answer.addr;
  end

  always_comb begin
    slot_clear = '0;
    for (int b = 0; b < TC_BANKS; b++) begin
      if (answer_pop[b]) begin
        slot_clear[answer[b].source][answer[b].slot] = 1'b1;
      end
    end
    if (local_taken && local_checked) begin
      slot_clear[local_merged.source][local_merged.slot] = 1'b1;
    end
    for (int s = 0; s < RQE_SOURCES; s++) begin
      if (result_valid[s] && result_taken[s]) begin
        slot_clear[s][result_slot[s]] = 1'b1;
      end
    end
  end

  assign idle_o = (slot_busy_q == '0);

  logic unused_counts;

  assign unused_counts = ^{unused_input_count, unused_answer_count, unused_acquire_count,
                           local_grant_index, alloc_grant_index,
                           alloc_answer.takes_read,
                           alloc_answer.takes_write};

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar s = 0; s < RQE_SOURCES; s++) begin : g_assert
    `TSY_ASSERT_IF(a_request_opcode, req_valid[s],
                   (req[s].opcode == OP_GETS) || (req[s].opcode == OP_GETM), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_request_stable, req_valid[s] && !req_ready[s],
                   ##1 req_valid[s] && $stable(req[s]), clk_i, rst_ni)
    `TSY_ASSERT(a_lookup_answered, lookup_result_valid_i[s] == result_valid[s], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_result_slot_busy, result_valid[s],
                   slot_busy_q[s][result_slot[s]] && !checked[s][result_slot[s]], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_head_slot_busy, head_valid[s], slot_busy_q[s][head[s].slot], clk_i, rst_ni)
  end
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_assert_tc
    `TSY_ASSERT_IF(a_tc_answer_slot_busy, answer_valid[b],
                   slot_busy_q[answer[b].source][answer[b].slot], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_answer_header, answer_valid[b],
                   answer[b].header == slot_q[answer[b].source][answer[b].slot], clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_req_stable, tc_ik_req_valid_o[b] && !tc_ik_req_ready_i[b],
                   ##1 tc_ik_req_valid_o[b] && $stable(tc_ik_req_o[b]), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_req_bank, tc_ik_req_valid_o[b], tc_bank_of(tc_ik_req_o[b].addr
                   ) == TC_BANK_W'(b), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_tc_answer_source, tc_ik_rsp_valid_i[b],
                   32'(tc_ik_rsp_i[b].id[RQE_SLOT_W+:RQE_SOURCE_W]) < RQE_SOURCES, clk_i, rst_ni)
  end
  for (genvar b = 0; b < HF_BANKS; b++) begin : g_assert_hf
    `TSY_ASSERT_IF(a_hf_req_stable, hf_ik_req_valid_o[b] && !hf_ik_req_ready_i[b],
                   ##1 hf_ik_req_valid_o[b] && $stable(hf_ik_req_o[b]), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_hf_req_bank, hf_ik_req_valid_o[b], hf_bank_of(hf_ik_req_o[b].addr
                   ) == HF_BANK_W'(b), clk_i, rst_ni)
  end
  `TSY_ASSERT_IF(a_local_slot_busy, local_taken,
                 slot_busy_q[local_merged.source][local_merged.slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_local_header, local_taken,
                 local_header == slot_q[local_merged.source][local_merged.slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_local_line, local_taken, home_of(local_merged.addr, home_lsb_i) == socket_id_i,
                 clk_i, rst_ni)
  for (genvar b = 0; b < TC_BANKS; b++) begin : g_assert_clear
    `TSY_ASSERT_IF(a_slot_cleared_once, local_taken && answer_pop[b],
                   {answer[b].source, answer[b].slot} != {local_merged.source, local_merged.slot},
                   clk_i, rst_ni)
  end

endmodule
