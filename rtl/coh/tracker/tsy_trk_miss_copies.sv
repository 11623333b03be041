// =============================================================================
// tsy_trk_miss_copies.sv : cluster write-backs and evicts
// =============================================================================

`include "tsy_assert.svh"

module tsy_trk_miss_copies
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_trk_miss_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Write-backs and evicts from the intake
    input  logic           alloc_valid_i,
    output logic           alloc_ready_o,
    input  tsy_mesh_creq_t alloc_req_i,

    input  logic            write_data_valid_i,
    output logic            write_data_ready_o,
    input  tsy_mesh_cwdat_t write_data_i,

    // Token cache port TC_PORT_COPIES
    output logic        tc_req_valid_o,
    input  logic        tc_req_ready_i,
    output tsy_tc_req_t tc_req_o,
    input  logic        tc_rsp_valid_i,
    output logic        tc_rsp_ready_o,
    input  tsy_tc_rsp_t tc_rsp_i,

    // Copies leaving a line that a tracker entry holds
    output logic             handoff_valid_o,
    input  logic             handoff_ready_i,
    input  logic             handoff_accept_i,
    output tsy_trk_handoff_t handoff_o,

    // Invalidation of the other copies
    output logic                               snoop_valid_o,
    input  logic                               snoop_ready_i,
    output tsy_mesh_snp_req_t                  snoop_o,
    input  logic                               snoop_done_valid_i,
    input  logic              [COPY_IDX_W-1:0] snoop_done_slot_i,

    // Tokens sent home
    output logic     inject_valid_o,
    input  logic     inject_ready_i,
    output tsy_pkt_t inject_o,

    // Completions to the clusters
    output logic           rsp_valid_o,
    input  logic           rsp_ready_i,
    output tsy_mesh_crsp_t rsp_o,

    input logic                 engine_done_valid_i,
    input logic [RQE_IDX_W-1:0] engine_done_entry_i,

    // Releases of the miss entries, and eviction slots that ended
    input logic                      entry_done_valid_i,
    input logic [TRK_MISS_IDX_W-1:0] entry_done_entry_i,
    input logic [   EVICT_SLOTS-1:0] evict_end_i,

    output logic idle_o
);

  // Event that ends a slot's wait to acquire again
  typedef enum logic [1:0] {
    WAIT_TIMER = 2'd0,
    WAIT_EVICT = 2'd1,
    WAIT_COPY  = 2'd2,
    WAIT_ENTRY = 2'd3
  } wait_e;

  localparam int unsigned HOLD_W = $clog2(WB_DATA_HOLD + 1);

  // ===========================================================================
  // Slot state
  // ===========================================================================

  tsy_trk_copy_phase_e [COPY_SLOTS-1:0] phase_d, phase_q;

  logic [COPY_SLOTS-1:0][LINE_ADDR_W-1:0] addr_q;
  logic [COPY_SLOTS-1:0][CLUSTER_W-1:0] cluster_q;
  logic [COPY_SLOTS-1:0][TXN_ID_W-1:0] txn_q;
  logic [COPY_SLOTS-1:0] write_back_q;

  logic [COPY_SLOTS-1:0] data_here_d, data_here_q;
  logic [COPY_SLOTS-1:0] wb_dirty_q;
  logic [COPY_SLOTS-1:0] wb_poison_q;
  logic [COPY_SLOTS-1:0] handoff_d, handoff_q;
  logic [COPY_SLOTS-1:0][TRK_MISS_IDX_W-1:0] entry_q;
  logic [COPY_SLOTS-1:0][$clog2(RETRY_WAIT+1)-1:0] timer_d, timer_q;
  logic [COPY_SLOTS-1:0] engine_wait_d, engine_wait_q;
  logic [COPY_SLOTS-1:0] woken_d, woken_q;
  logic [COPY_SLOTS-1:0][  RQE_IDX_W-1:0] engine_q;
  logic [COPY_SLOTS-1:0][EVICT_IDX_W-1:0] evict_slot_q;
  wait_e [COPY_SLOTS-1:0] wait_d, wait_q;
  logic                                              copy_ended_q;
  logic                                              backstop;

  tsy_tc_fields_t [COPY_SLOTS-1:0]                   fields_q;
  tsy_tc_fields_t [COPY_SLOTS-1:0]                   release_q;
  logic           [COPY_SLOTS-1:0][NUM_CLUSTERS-1:0] others_q;
  logic           [COPY_SLOTS-1:0][     TOKEN_W-1:0] send_tokens_q;
  logic           [COPY_SLOTS-1:0]                   send_owner_q;
  logic           [COPY_SLOTS-1:0]                   send_dirty_q;
  logic           [COPY_SLOTS-1:0]                   send_data_q;

  // Decision of a slot in CPH_DECIDE
  tsy_tc_fields_t [COPY_SLOTS-1:0]                   decide_release;
  logic           [COPY_SLOTS-1:0][NUM_CLUSTERS-1:0] decide_others;
  logic           [COPY_SLOTS-1:0][     TOKEN_W-1:0] decide_tokens;
  logic           [COPY_SLOTS-1:0]                   decide_owner;
  logic           [COPY_SLOTS-1:0]                   decide_send;
  logic           [COPY_SLOTS-1:0]                   decide_snoop;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic           [COPY_SLOTS-1:0]                   free_vec;
  logic           [COPY_SLOTS-1:0]                   alloc_onehot;
  logic           [COPY_IDX_W-1:0]                   alloc_slot;
  logic                                              alloc;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      free_vec[s] = (phase_q[s] == CPH_FREE);
    end
  end

  assign alloc_onehot = free_vec & ~(free_vec - 1'b1);

  always_comb begin
    alloc_slot = '0;
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      if (alloc_onehot[s]) begin
        alloc_slot = COPY_IDX_W'(s);
      end
    end
  end

  assign alloc_ready_o = (free_vec != '0);
  assign alloc         = alloc_valid_i && alloc_ready_o;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      addr_q[alloc_slot]       <= alloc_req_i.addr;
      cluster_q[alloc_slot]    <= alloc_req_i.cluster;
      txn_q[alloc_slot]        <= alloc_req_i.txn;
      write_back_q[alloc_slot] <= (alloc_req_i.opcode == MREQ_WRITE_BACK);
    end
  end

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic [COPY_SLOTS-1:0] data_match;
  logic [COPY_SLOTS-1:0] data_onehot;
  logic [COPY_IDX_W-1:0] data_slot;
  logic                  data_take;
  logic                  data_drop;
  logic [HOLD_W-1:0] hold_d, hold_q;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      data_match[s] = (phase_q[s] != CPH_FREE) && write_back_q[s] && !data_here_q[s]
                      && (cluster_q[s] == write_data_i.cluster)
                      && (txn_q[s] == write_data_i.txn);
    end
  end

  assign data_onehot = data_match & ~(data_match - 1'b1);

  always_comb begin
    data_slot = '0;
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      if (data_onehot[s]) begin
        data_slot = COPY_IDX_W'(s);
      end
    end
  end

  // Data that matches no slot follows a refused write-back, or comes ahead of
  // its request. It is held for a while so its request can arrive, then dropped.
  assign data_take = write_data_valid_i && (data_match != '0);
  assign data_drop = write_data_valid_i && (data_match == '0) && (hold_q == HOLD_W'(WB_DATA_HOLD));
  assign write_data_ready_o = data_take || data_drop;

  always_comb begin
    hold_d = hold_q;
    if (!write_data_valid_i || write_data_ready_o) begin
      hold_d = '0;
    end else begin
      hold_d = hold_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_take) begin
      wb_dirty_q[data_slot]  <= write_data_i.dirty;
      wb_poison_q[data_slot] <= write_data_i.poison;
    end
  end

  // Written lines, one per slot
  logic                  ram_read;
  logic [COPY_IDX_W-1:0] ram_read_slot;
  logic [    LINE_W-1:0] ram_read_data;

  tsy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(COPY_SLOTS)
  ) u_data_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (data_take),
      .write_addr_i(data_slot),
      .write_data_i(write_data_i.data),
      .read_en_i   (ram_read),
      .read_addr_i (ram_read_slot),
      .read_data_o (ram_read_data)
  );

  // ===========================================================================
  // Token cache port
  // ===========================================================================

  logic        [COPY_SLOTS-1:0] tag_want;
  logic        [COPY_SLOTS-1:0] tag_grant;
  logic        [COPY_IDX_W-1:0] tag_slot;
  logic                         tag_any;
  logic                         tag_pick;
  logic                         tag_out_valid_q;
  tsy_tc_req_t                  tag_out_q;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      tag_want[s] = (phase_q[s] == CPH_ACQ_REQ) || (phase_q[s] == CPH_REL_REQ);
    end
  end

  tsy_rr_arb #(
      .N(COPY_SLOTS)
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
      tag_out_q.id          <= TAG_ID_W'(tag_slot);
      tag_out_q.agent.kind  <= AGK_PORT;
      tag_out_q.agent.index <= AGENT_IDX_W'(TC_PORT_COPIES);
      if (phase_q[tag_slot] == CPH_REL_REQ) begin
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

  // Responses are taken at once and decoded a cycle later
  logic                         rsp_in_valid_q;
  tsy_tc_rsp_t                  rsp_in_q;
  logic        [COPY_IDX_W-1:0] rsp_slot;

  assign tc_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_in_valid_q <= 1'b0;
    end else begin
      rsp_in_valid_q <= tc_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tc_rsp_valid_i) begin
      rsp_in_q <= tc_rsp_i;
    end
  end

  assign rsp_slot = rsp_in_q.id[COPY_IDX_W-1:0];

  // ===========================================================================
  // Snoops, data users and completions
  // ===========================================================================

  logic              [COPY_SLOTS-1:0] snoop_want;
  logic              [COPY_SLOTS-1:0] snoop_grant;
  logic              [COPY_IDX_W-1:0] snoop_slot;
  logic                               snoop_any;
  logic                               snoop_pick;
  logic                               snoop_out_valid_q;
  tsy_mesh_snp_req_t                  snoop_out_q;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      snoop_want[s] = (phase_q[s] == CPH_SNOOP_REQ);
    end
  end

  tsy_rr_arb #(
      .N(COPY_SLOTS)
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
      snoop_out_q.id       <= AGENT_IDX_W'(COPY_SNOOP_BASE) + AGENT_IDX_W'(snoop_slot);
      snoop_out_q.opcode   <= MSNP_CLEAN_INV;
      snoop_out_q.presence <= others_q[snoop_slot];
      snoop_out_q.addr     <= addr_q[snoop_slot];
    end
  end

  assign snoop_valid_o = snoop_out_valid_q;
  assign snoop_o       = snoop_out_q;

  // Inject and handoff share the read port of the line store
  logic [COPY_SLOTS-1:0] user_want;
  logic [COPY_SLOTS-1:0] user_grant;
  logic [COPY_IDX_W-1:0] user_slot;
  logic                  user_any;
  logic                  user_pick;
  logic                  user_valid_q;
  logic [COPY_IDX_W-1:0] user_slot_q;
  logic                  user_handoff_q;
  logic                  user_done;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      // The slot in the stage leaves its phase only when the stage is taken
      user_want[s] = ((phase_q[s] == CPH_INJECT) || (phase_q[s] == CPH_HANDOFF))
                     && !(user_valid_q && (user_slot_q == COPY_IDX_W'(s)));
    end
  end

  tsy_rr_arb #(
      .N(COPY_SLOTS)
  ) u_user_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (user_want),
      .advance_i  (user_pick),
      .gnt_o      (user_grant),
      .gnt_idx_o  (user_slot),
      .gnt_valid_o(user_any)
  );

  assign user_done     = user_valid_q && (user_handoff_q ? handoff_ready_i : inject_ready_i);
  assign user_pick     = user_any && (!user_valid_q || user_done);
  assign ram_read      = user_pick;
  assign ram_read_slot = user_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      user_valid_q <= 1'b0;
    end else if (user_pick) begin
      user_valid_q <= 1'b1;
    end else if (user_done) begin
      user_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (user_pick) begin
      user_slot_q    <= user_slot;
      user_handoff_q <= (phase_q[user_slot] == CPH_HANDOFF);
    end
  end

  assign inject_valid_o = user_valid_q && !user_handoff_q;
  assign inject_o = tokens_pkt(
      CLS_WB,
      socket_id_i,
      home_of(
          addr_q[user_slot_q], home_lsb_i
      ),
      '0,
      addr_q[user_slot_q],
      send_tokens_q[user_slot_q],
      send_owner_q[user_slot_q],
      send_dirty_q[user_slot_q],
      wb_poison_q[user_slot_q] && send_data_q[user_slot_q],
      send_data_q[user_slot_q],
      ram_read_data
  );

  assign handoff_valid_o = user_valid_q && user_handoff_q;
  assign handoff_o.entry = entry_q[user_slot_q];
  assign handoff_o.addr = addr_q[user_slot_q];
  assign handoff_o.leave.cluster = cluster_q[user_slot_q];
  assign handoff_o.leave.has_data = write_back_q[user_slot_q];
  assign handoff_o.leave.dirty = wb_dirty_q[user_slot_q];
  assign handoff_o.leave.poison = wb_poison_q[user_slot_q];
  assign handoff_o.data = ram_read_data;

  // Completions
  logic           [COPY_SLOTS-1:0] done_want;
  logic           [COPY_SLOTS-1:0] done_grant;
  logic           [COPY_IDX_W-1:0] done_slot;
  logic                            done_any;
  logic                            done_pick;
  logic                            rsp_out_valid_q;
  tsy_mesh_crsp_t                  rsp_out_q;

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      done_want[s] = (phase_q[s] == CPH_RSP);
    end
  end

  tsy_rr_arb #(
      .N(COPY_SLOTS)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done_want),
      .advance_i  (done_pick),
      .gnt_o      (done_grant),
      .gnt_idx_o  (done_slot),
      .gnt_valid_o(done_any)
  );

  assign done_pick = done_any && (!rsp_out_valid_q || rsp_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_out_valid_q <= 1'b0;
    end else if (done_pick) begin
      rsp_out_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_pick) begin
      rsp_out_q.cluster <= cluster_q[done_slot];
      rsp_out_q.txn     <= txn_q[done_slot];
      rsp_out_q.opcode  <= MRSP_COMP;
      rsp_out_q.state   <= MST_I;
      rsp_out_q.dirty   <= 1'b0;
    end
  end

  assign rsp_valid_o = rsp_out_valid_q;
  assign rsp_o       = rsp_out_q;

  // ===========================================================================
  // Rule 8 decision
  // ===========================================================================

  always_comb begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      logic [NUM_CLUSTERS-1:0] others;
      logic                    resp_leaving;
      others = fields_q[s].presence & ~(NUM_CLUSTERS'(1) << cluster_q[s]);
      resp_leaving = fields_q[s].resp_valid && (fields_q[s].responsible == cluster_q[s]);

      decide_release[s] = fields_q[s];
      decide_release[s].presence = others;
      decide_others[s] = '0;
      decide_tokens[s] = fields_q[s].tokens;
      decide_owner[s] = fields_q[s].owner;
      decide_send[s] = 1'b0;
      decide_snoop[s] = 1'b0;

      if (others == '0) begin
        // Last copy: every token goes home
        decide_release[s] = '0;
        decide_send[s]    = (fields_q[s].tokens != '0);
      end else if (resp_leaving && fields_q[s].owner && (fields_q[s].tokens == TOKEN_W'(1))) begin
        // Owner token alone: the others leave first, then everything goes home
        decide_release[s] = '0;
        decide_others[s]  = others;
        decide_send[s]    = 1'b1;
        decide_snoop[s]   = 1'b1;
      end else if (resp_leaving) begin
        // Owner token and data home, the other tokens stay
        decide_tokens[s]              = fields_q[s].owner ? TOKEN_W'(1) : '0;
        decide_send[s]                = fields_q[s].owner;
        decide_release[s].tokens      = fields_q[s].tokens - TOKEN_W'(fields_q[s].owner);
        decide_release[s].owner       = 1'b0;
        decide_release[s].dirty       = 1'b0;
        decide_release[s].resp_valid  = 1'b0;
        decide_release[s].responsible = '0;
      end
    end
  end

  // ===========================================================================
  // Slot phases
  // ===========================================================================

  always_comb begin
    phase_d       = phase_q;
    data_here_d   = data_here_q;
    handoff_d     = handoff_q;
    timer_d       = timer_q;
    engine_wait_d = engine_wait_q;
    woken_d       = woken_q;
    wait_d        = wait_q;

    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      logic rsp_here;
      rsp_here = rsp_in_valid_q && (rsp_slot == COPY_IDX_W'(s));

      if (data_take && (data_slot == COPY_IDX_W'(s))) begin
        data_here_d[s] = 1'b1;
      end

      unique case (phase_q[s])
        CPH_FREE: begin
          if (alloc && (alloc_slot == COPY_IDX_W'(s))) begin
            phase_d[s]     = CPH_ACQ_REQ;
            data_here_d[s] = 1'b0;
            handoff_d[s]   = 1'b0;
          end
        end
        CPH_ACQ_REQ: begin
          if (tag_pick && (tag_slot == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_ACQ_WAIT;
            woken_d[s] = 1'b0;
          end
        end
        // A slot can end after the bank refused the acquire and before the
        // answer arrives, so every end seen meanwhile is kept for the answer
        CPH_ACQ_WAIT: begin
          if (copy_ended_q || (|evict_end_i)) begin
            woken_d[s] = 1'b1;
          end
          if (rsp_here) begin
            unique case (rsp_in_q.status)
              TRS_ACQUIRED, TRS_ALLOCATED: begin
                handoff_d[s] = 1'b0;
                phase_d[s]   = CPH_DATA_WAIT;
              end
              TRS_BUSY: begin
                if ((rsp_in_q.agent.kind == AGK_TRACKER)
                    && (32'(rsp_in_q.agent.index) < TRK_MISS_ENTRIES)) begin
                  handoff_d[s] = 1'b1;
                  phase_d[s]   = CPH_DATA_WAIT;
                end else if (evict_agent(rsp_in_q.agent)) begin
                  phase_d[s] = (woken_q[s] || (|evict_end_i)) ? CPH_ACQ_REQ : CPH_RETRY;
                  wait_d[s]  = WAIT_EVICT;
                  timer_d[s] = $bits(timer_q[s])'(RETRY_WAIT);
                end else if ((rsp_in_q.agent.kind == AGK_PORT)
                    && (rsp_in_q.agent.index == AGENT_IDX_W'(TC_PORT_COPIES))) begin
                  phase_d[s] = (woken_q[s] || copy_ended_q) ? CPH_ACQ_REQ : CPH_RETRY;
                  wait_d[s]  = WAIT_COPY;
                  timer_d[s] = $bits(timer_q[s])'(RETRY_WAIT);
                end else begin
                  // The done pulse of an engine entry can come before this
                  // answer, and the token arrival port sends none, so the
                  // timer stays as a backstop
                  phase_d[s]       = CPH_RETRY;
                  wait_d[s]        = WAIT_TIMER;
                  timer_d[s]       = $bits(timer_q[s])'(RETRY_WAIT);
                  engine_wait_d[s] = (rsp_in_q.agent.kind == AGK_ENGINE);
                end
              end
              // The line is not held (no way, or a fenced set), so nothing
              // changes. A write-back still takes its data before it
              // completes, so the data never waits out the hold time.
              default: begin
                phase_d[s] = (write_back_q[s] && !data_here_d[s]) ? CPH_DRAIN : CPH_RSP;
              end
            endcase
          end
        end
        // Every wait also ends on its timer, because the event can come
        // before the wait starts (an entry's done pulse before the refused
        // hand-off, or a slot's end before its busy answer is decoded)
        CPH_RETRY: begin
          if (timer_q[s] != '0) begin
            timer_d[s] = timer_q[s] - 1'b1;
          end
          unique case (wait_q[s])
            WAIT_EVICT: begin
              if (evict_end_i[evict_slot_q[s]] || (timer_q[s] == '0)) begin
                phase_d[s] = CPH_ACQ_REQ;
              end
            end
            WAIT_COPY: begin
              if (copy_ended_q || (timer_q[s] == '0)) begin
                phase_d[s] = CPH_ACQ_REQ;
              end
            end
            WAIT_ENTRY: begin
              if ((entry_done_valid_i && (entry_done_entry_i == entry_q[s]))
                  || (timer_q[s] == '0)) begin
                phase_d[s] = CPH_ACQ_REQ;
              end
            end
            default: begin
              if ((timer_q[s] == '0) || (engine_wait_q[s] && engine_done_valid_i
                                         && (engine_done_entry_i == engine_q[s]))) begin
                phase_d[s]       = CPH_ACQ_REQ;
                engine_wait_d[s] = 1'b0;
              end
            end
          endcase
        end
        CPH_DATA_WAIT: begin
          if (!write_back_q[s] || data_here_q[s]) begin
            phase_d[s] = handoff_q[s] ? CPH_HANDOFF : CPH_DECIDE;
          end
        end
        CPH_DECIDE: begin
          if (decide_snoop[s]) begin
            phase_d[s] = CPH_SNOOP_REQ;
          end else if (decide_send[s]) begin
            phase_d[s] = CPH_INJECT;
          end else begin
            phase_d[s] = CPH_REL_REQ;
          end
        end
        CPH_HANDOFF: begin
          if (user_done && user_handoff_q && (user_slot_q == COPY_IDX_W'(s))) begin
            if (handoff_accept_i) begin
              phase_d[s] = CPH_RSP;
            end else begin
              phase_d[s] = CPH_RETRY;
              wait_d[s]  = WAIT_ENTRY;
              timer_d[s] = $bits(timer_q[s])'(RETRY_WAIT);
            end
          end
        end
        CPH_SNOOP_REQ: begin
          if (snoop_pick && (snoop_slot == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_SNOOP;
          end
        end
        CPH_SNOOP: begin
          if (snoop_done_valid_i && (snoop_done_slot_i == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_INJECT;
          end
        end
        CPH_INJECT: begin
          if (user_done && !user_handoff_q && (user_slot_q == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_REL_REQ;
          end
        end
        CPH_REL_REQ: begin
          if (tag_pick && (tag_slot == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_REL_WAIT;
          end
        end
        CPH_REL_WAIT: begin
          if (rsp_here) begin
            phase_d[s] = CPH_RSP;
          end
        end
        CPH_DRAIN: begin
          if (data_here_d[s]) begin
            phase_d[s] = CPH_RSP;
          end
        end
        CPH_RSP: begin
          if (done_pick && (done_slot == COPY_IDX_W'(s))) begin
            phase_d[s] = CPH_FREE;
          end
        end
        default: begin
          phase_d[s] = CPH_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
        phase_q[s] <= CPH_FREE;
      end
      data_here_q   <= '0;
      handoff_q     <= '0;
      timer_q       <= '0;
      engine_wait_q <= '0;
      woken_q       <= '0;
      wait_q        <= '{default: WAIT_TIMER};
      copy_ended_q  <= 1'b0;
    end else begin
      phase_q       <= phase_d;
      data_here_q   <= data_here_d;
      handoff_q     <= handoff_d;
      timer_q       <= timer_d;
      engine_wait_q <= engine_wait_d;
      woken_q       <= woken_d;
      wait_q        <= wait_d;
      copy_ended_q  <= 1'b0;
      for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
        if ((phase_q[s] != CPH_FREE) && (phase_d[s] == CPH_FREE)) begin
          copy_ended_q <= 1'b1;
        end
      end
    end
  end

  // Pulses when a slot's backstop timer runs out
  always_comb begin
    backstop = 1'b0;
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      if ((phase_q[s] == CPH_RETRY) && (timer_q[s] == '0)) begin
        backstop = 1'b1;
      end
    end
  end

  // Fields of the acquire and the decision taken on them
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < COPY_SLOTS; s++) begin
      if (rsp_in_valid_q && (rsp_slot == COPY_IDX_W'(s)) && (phase_q[s] == CPH_ACQ_WAIT)) begin
        fields_q[s] <= (rsp_in_q.status == TRS_ACQUIRED) ? rsp_in_q.fields : '0;
        entry_q[s] <= TRK_MISS_IDX_W'(rsp_in_q.agent.index);
        engine_q[s] <= RQE_IDX_W'(rsp_in_q.agent.index);
        evict_slot_q[s] <= EVICT_IDX_W'(rsp_in_q.agent.index - AGENT_IDX_W'(TC_EVICT_AGENT_BASE));
      end
      if (phase_q[s] == CPH_DECIDE) begin
        release_q[s] <= decide_release[s];
        others_q[s] <= decide_others[s];
        send_tokens_q[s] <= decide_tokens[s];
        send_owner_q[s] <= decide_owner[s] && decide_send[s];
        send_dirty_q[s]  <= decide_owner[s] && (fields_q[s].dirty
                                                || (write_back_q[s] && wb_dirty_q[s]));
        send_data_q[s] <= decide_owner[s] && write_back_q[s];
      end
    end
  end

  assign idle_o = (free_vec == '1);

  logic unused_copies;

  assign unused_copies = ^{tag_grant, snoop_grant, user_grant, done_grant, rsp_in_q.addr,
                           rsp_in_q.way, rsp_in_q.state, backstop};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tc_req_hold, tc_req_valid_o && !tc_req_ready_i |=> tc_req_valid_o && $stable
                             (tc_req_o), clk_i, rst_ni)
  `TSY_ASSERT(a_snoop_hold, snoop_valid_o && !snoop_ready_i |=> snoop_valid_o && $stable(snoop_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_inject_hold, inject_valid_o && !inject_ready_i |=> inject_valid_o && $stable
                             (inject_o), clk_i, rst_ni)
  `TSY_ASSERT(a_rsp_hold, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o), clk_i,
              rst_ni)
  `TSY_ASSERT(a_handoff_hold, handoff_valid_o && !handoff_ready_i |=> handoff_valid_o && $stable
                              (handoff_o), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_kind, alloc_valid_i,
                 (alloc_req_i.opcode == MREQ_WRITE_BACK) || (alloc_req_i.opcode == MREQ_EVICT),
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_expected, rsp_in_valid_q,
                 (phase_q[rsp_slot] == CPH_ACQ_WAIT) || (phase_q[rsp_slot] == CPH_REL_WAIT), clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_release_done, rsp_in_valid_q && (phase_q[rsp_slot] == CPH_REL_WAIT),
                 (rsp_in_q.status == TRS_OK) || (rsp_in_q.status == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_snoop_done_expected, snoop_done_valid_i,
                 phase_q[snoop_done_slot_i] == CPH_SNOOP, clk_i, rst_ni)
  `TSY_COVER(c_data_dropped, data_drop, clk_i, rst_ni)
  `TSY_COVER(c_drain, phase_q[0] == CPH_DRAIN, clk_i, rst_ni)
  `TSY_COVER(c_handoff, handoff_valid_o && handoff_ready_i && handoff_accept_i, clk_i, rst_ni)

endmodule
