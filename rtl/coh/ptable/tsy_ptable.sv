// =============================================================================
// tsy_ptable.sv : persistent-request table
// =============================================================================

`include "tsy_assert.svh"

module tsy_ptable
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
#(
    parameter int unsigned ACTION_DEPTH  = 8,
    parameter int unsigned INJECT_DEPTH  = 4,
    parameter int unsigned RESEND_PERIOD = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SOCKET_W-1:0] socket_id_i,

    // Persistent messages delivered by the router
    input  logic     persist_valid_i,
    output logic     persist_ready_o,
    input  tsy_pkt_t persist_pkt_i,

    // Own broadcasts to the router
    output logic     inject_valid_o,
    input  logic     inject_ready_i,
    output tsy_pkt_t inject_pkt_o,

    // Miss slots of the request tracker
    input  logic                   miss_valid_i,
    output logic                   miss_ready_o,
    input  logic                   miss_deactivate_i,
    input  logic [    PSLOT_W-1:0] miss_slot_i,
    input  logic                   miss_write_i,
    input  logic [LINE_ADDR_W-1:0] miss_addr_i,

    // Recall entry of the home filter
    input  logic                   recall_valid_i,
    output logic                   recall_ready_o,
    input  logic                   recall_deactivate_i,
    input  logic [LINE_ADDR_W-1:0] recall_addr_i,

    // Active entry of a line
    input  logic [PT_LOOKUPS-1:0]                  lookup_valid_i,
    input  logic [PT_LOOKUPS-1:0][LINE_ADDR_W-1:0] lookup_addr_i,
    output logic [PT_LOOKUPS-1:0]                  lookup_result_valid_o,
    output logic [PT_LOOKUPS-1:0]                  lookup_active_o,
    output logic [PT_LOOKUPS-1:0][   SOCKET_W-1:0] lookup_socket_o,
    output logic [PT_LOOKUPS-1:0][    PSLOT_W-1:0] lookup_slot_o,
    output logic [PT_LOOKUPS-1:0]                  lookup_write_o,

    // Marked entry of a line
    input  logic                   query_valid_i,
    input  logic [LINE_ADDR_W-1:0] query_addr_i,
    output logic                   query_result_valid_o,
    output logic                   query_marked_o,

    // Forwarding actions
    output logic               action_valid_o,
    input  logic               action_ready_i,
    output tsy_ptable_action_t action_o,

    output logic idle_o
);

  localparam int unsigned ACTION_CNT_W = $clog2(ACTION_DEPTH + 1);
  localparam int unsigned INJECT_CNT_W = $clog2(INJECT_DEPTH + 1);
  localparam int unsigned ACTION_ROOM_W = ACTION_CNT_W + 1;
  localparam int unsigned INJECT_ROOM_W = INJECT_CNT_W + 1;
  localparam int unsigned ACTION_W = $bits(tsy_ptable_action_t);
  localparam int unsigned BCAST_W = $bits(tsy_ptable_bcast_t);
  localparam int unsigned RESEND_W = (RESEND_PERIOD > 1) ? $clog2(RESEND_PERIOD) : 1;
  localparam int unsigned ENTRY_IDX_W = $clog2(PT_TABLE_ENTRIES);

  // ===========================================================================
  // Table state
  // ===========================================================================

  tsy_ptable_vec_t  valid_d;
  tsy_ptable_vec_t  valid_q;
  tsy_ptable_vec_t  marked_d;
  tsy_ptable_vec_t  marked_q;
  tsy_ptable_vec_t  write_q;
  tsy_ptable_addr_t addr_q;

  // Active entry of every line, one cycle behind the table
  tsy_ptable_vec_t  active_d;
  tsy_ptable_vec_t  active_q;

  // Ports stay closed until the first edge after reset
  logic             run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Stage 0: source arbitration
  // ===========================================================================

  logic                                    s1_valid_q;
  tsy_ptable_update_t                      s1_q;
  tsy_ptable_vec_t                         s1_select_q;
  logic                                    s2_valid_q;

  logic               [  ACTION_CNT_W-1:0] action_count;
  logic               [  INJECT_CNT_W-1:0] inject_count;
  logic                                    action_room;
  logic                                    inject_room;

  logic               [PT_NUM_SOURCES-1:0] source_request;
  logic               [PT_NUM_SOURCES-1:0] source_grant;
  logic               [               1:0] source_index;
  logic                                    source_any;

  logic                                    resend_valid_q;
  logic               [      SOCKET_W-1:0] resend_socket_q;
  logic               [       PSLOT_W-1:0] resend_slot_q;
  logic                                    resend_fire;

  tsy_ptable_update_t                      s0_update;
  tsy_ptable_vec_t                         s0_select;
  logic               [   LINE_ADDR_W-1:0] s0_stored_addr;
  logic                                    s0_stored_write;
  logic                                    s0_bypass;

  // Every accepted message may push one action and one broadcast later, so
  // room is counted for all messages still in the pipeline.
  assign action_room = (ACTION_ROOM_W'(action_count) + ACTION_ROOM_W'(s1_valid_q)
                        + ACTION_ROOM_W'(s2_valid_q)) < ACTION_ROOM_W'(ACTION_DEPTH);
  assign inject_room = (INJECT_ROOM_W'(inject_count)
                        + INJECT_ROOM_W'(s1_valid_q && s1_q.broadcast))
                       < INJECT_ROOM_W'(INJECT_DEPTH);

  assign source_request[PT_SRC_PERSIST] = run_q && persist_valid_i && action_room;
  assign source_request[PT_SRC_MISS] = run_q && miss_valid_i && action_room && inject_room;
  assign source_request[PT_SRC_RECALL] = run_q && recall_valid_i && action_room && inject_room;

  tsy_rr_arb #(
      .N(PT_NUM_SOURCES)
  ) u_source_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_request),
      .advance_i  (1'b1),
      .gnt_o      (source_grant),
      .gnt_idx_o  (source_index),
      .gnt_valid_o(source_any)
  );

  assign persist_ready_o = source_grant[PT_SRC_PERSIST];
  assign miss_ready_o    = source_grant[PT_SRC_MISS];
  assign recall_ready_o  = source_grant[PT_SRC_RECALL];

  // A re-send enters only in a cycle that no source takes
  assign resend_fire = run_q && resend_valid_q && !source_any && action_room;

  // Granted message
  always_comb begin
    s0_update = '0;
    if (!source_any) begin
      s0_update.resend = 1'b1;
      s0_update.socket = resend_socket_q;
      s0_update.slot   = resend_slot_q;
    end else begin
      unique case (source_index)
        2'(PT_SRC_MISS): begin
          s0_update.deactivate = miss_deactivate_i;
          s0_update.broadcast  = 1'b1;
          s0_update.socket     = socket_id_i;
          s0_update.slot       = miss_slot_i;
          s0_update.write      = miss_write_i;
          s0_update.addr       = miss_addr_i;
        end
        2'(PT_SRC_RECALL): begin
          s0_update.deactivate = recall_deactivate_i;
          s0_update.broadcast  = 1'b1;
          s0_update.socket     = socket_id_i;
          s0_update.slot       = PSLOT_W'(PT_RECALL_SLOT);
          s0_update.write      = 1'b1;
          s0_update.addr       = recall_addr_i;
        end
        default: begin
          s0_update.deactivate = (persist_pkt_i.hdr.opcode == OP_PDEACT);
          s0_update.broadcast  = 1'b0;
          s0_update.socket     = persist_pkt_i.hdr.src;
          s0_update.slot       = persist_pkt_i.hdr.pslot;
          s0_update.write      = persist_pkt_i.hdr.pwrite;
          s0_update.addr       = persist_pkt_i.hdr.addr;
        end
      endcase
    end
  end

  // Entry named by the message, none for a slot past the recall entry
  always_comb begin
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      for (int unsigned slot = 0; slot < PT_ENTRIES; slot++) begin
        s0_select[socket][slot] = (s0_update.socket == SOCKET_W'(socket))
                                  && (s0_update.slot == PSLOT_W'(slot));
      end
    end
  end

  // A deactivate or re-send takes the line and kind from its entry. An
  // activate of the same entry in stage 1 is not yet written, so it is
  // bypassed.
  always_comb begin
    s0_stored_addr  = '0;
    s0_stored_write = 1'b0;
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      for (int unsigned slot = 0; slot < PT_ENTRIES; slot++) begin
        if (s0_select[socket][slot]) begin
          s0_stored_addr |= addr_q[socket][slot];
          s0_stored_write |= write_q[socket][slot];
        end
      end
    end
  end

  assign s0_bypass = s1_valid_q && !s1_q.deactivate && !s1_q.resend && (s1_select_q == s0_select);

  // ===========================================================================
  // Stage 1: address compare and table write
  // ===========================================================================

  tsy_ptable_vec_t s1_match;
  logic            s1_activate;
  logic            s1_deactivate;
  tsy_ptable_vec_t s1_new_hit;
  tsy_ptable_vec_t s1_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= source_any || resend_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_any || resend_fire) begin
      s1_q        <= s0_update;
      s1_select_q <= s0_select;
      if (s0_update.deactivate || s0_update.resend) begin
        s1_q.addr  <= s0_bypass ? s1_q.addr : s0_stored_addr;
        s1_q.write <= s0_bypass ? s1_q.write : s0_stored_write;
      end
    end
  end

  tsy_ptable_cam u_update_cam (
      .addr_i       (s1_q.addr),
      .entry_valid_i(valid_q),
      .entry_addr_i (addr_q),
      .match_o      (s1_match)
  );

  assign s1_activate   = s1_valid_q && !s1_q.deactivate && !s1_q.resend;
  assign s1_deactivate = s1_valid_q && s1_q.deactivate;

  // Hits after the update, and the kind of every entry
  always_comb begin
    s1_new_hit = s1_match | s1_select_q;
    s1_write   = (write_q & ~s1_select_q) | (s1_q.write ? s1_select_q : '0);
    if (s1_q.deactivate) begin
      s1_new_hit = s1_match & ~s1_select_q;
      s1_write   = write_q;
    end else if (s1_q.resend) begin
      s1_new_hit = s1_match;
      s1_write   = write_q;
    end
  end

  // Valid and marked bits
  always_comb begin
    valid_d  = valid_q;
    marked_d = marked_q;
    if (s1_activate) begin
      valid_d = valid_q | s1_select_q;
    end else if (s1_deactivate) begin
      // Every other valid entry of the line is marked. A free entry is never
      // marked, so an activate leaves the marks alone.
      valid_d  = valid_q & ~s1_select_q;
      marked_d = (marked_q | s1_match) & ~s1_select_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      marked_q <= '0;
    end else begin
      valid_q  <= valid_d;
      marked_q <= marked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_activate) begin
      for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
        for (int unsigned slot = 0; slot < PT_ENTRIES; slot++) begin
          if (s1_select_q[socket][slot]) begin
            addr_q[socket][slot]  <= s1_q.addr;
            write_q[socket][slot] <= s1_q.write;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: active entry before and after, forwarding action
  // ===========================================================================

  logic                                 s2_resend_q;
  logic               [LINE_ADDR_W-1:0] s2_addr_q;
  tsy_ptable_vec_t                      s2_old_hit_q;
  tsy_ptable_vec_t                      s2_new_hit_q;
  tsy_ptable_vec_t                      s2_write_q;

  logic                                 old_found;
  logic               [   SOCKET_W-1:0] old_socket;
  logic               [    PSLOT_W-1:0] old_slot;
  tsy_ptable_vec_t                      old_onehot;
  logic                                 new_found;
  logic               [   SOCKET_W-1:0] new_socket;
  logic               [    PSLOT_W-1:0] new_slot;
  tsy_ptable_vec_t                      new_onehot;

  logic                                 new_remote;
  logic                                 action_push;
  logic                                 action_push_ready;
  tsy_ptable_action_t                   action_new;
  tsy_ptable_action_t                   action_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_resend_q  <= s1_q.resend;
      s2_addr_q    <= s1_q.addr;
      s2_old_hit_q <= s1_match;
      s2_new_hit_q <= s1_new_hit;
      s2_write_q   <= s1_write;
    end
  end

  tsy_ptable_pick u_old_pick (
      .hit_i   (s2_old_hit_q),
      .found_o (old_found),
      .socket_o(old_socket),
      .slot_o  (old_slot),
      .onehot_o(old_onehot)
  );

  tsy_ptable_pick u_new_pick (
      .hit_i   (s2_new_hit_q),
      .found_o (new_found),
      .socket_o(new_socket),
      .slot_o  (new_slot),
      .onehot_o(new_onehot)
  );

  // A re-send names the line's active entry only when another socket holds it
  assign new_remote  = new_found && (new_socket != socket_id_i);
  assign action_push = s2_valid_q && (s2_resend_q ? new_remote : (old_onehot != new_onehot));

  always_comb begin
    active_d = active_q;
    if (s2_valid_q) begin
      active_d = (active_q & ~old_onehot) | new_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      active_q <= active_d;
    end
  end

  always_comb begin
    action_new.addr   = s2_addr_q;
    action_new.active = new_found;
    action_new.socket = new_socket;
    action_new.slot   = new_slot;
    action_new.write  = |(s2_write_q & new_onehot);
  end

  tsy_fifo #(
      .WIDTH(ACTION_W),
      .DEPTH(ACTION_DEPTH)
  ) u_action_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(action_push),
      .push_ready_o(action_push_ready),
      .push_data_i (action_new),
      .pop_valid_o (action_valid_o),
      .pop_ready_i (action_ready_i),
      .pop_data_o  (action_head),
      .count_o     (action_count)
  );

  assign action_o = action_head;

  // ===========================================================================
  // Periodic re-send
  // ===========================================================================

  // The active entry of one line held by another socket is sent again after
  // every RESEND_PERIOD cycles in which the action queue is empty, taking
  // the lines in turn. It is a backstop, and no engine forward relies on it.
  logic            [        RESEND_W-1:0] resend_count_q;
  logic                                   resend_due_q;
  tsy_ptable_vec_t                        remote_mask;
  tsy_ptable_vec_t                        resend_request;
  logic            [PT_TABLE_ENTRIES-1:0] resend_grant;
  logic            [     ENTRY_IDX_W-1:0] resend_grant_idx;
  logic                                   resend_any;
  logic                                   resend_load;
  logic                                   resend_found;
  logic            [        SOCKET_W-1:0] resend_socket;
  logic            [         PSLOT_W-1:0] resend_slot;
  tsy_ptable_vec_t                        resend_onehot;

  always_comb begin
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      remote_mask[socket] = (socket_id_i == SOCKET_W'(socket)) ? '0 : '1;
    end
  end

  assign resend_request = active_q & remote_mask;

  tsy_rr_arb #(
      .N(PT_TABLE_ENTRIES)
  ) u_resend_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (resend_request),
      .advance_i  (resend_load),
      .gnt_o      (resend_grant),
      .gnt_idx_o  (resend_grant_idx),
      .gnt_valid_o(resend_any)
  );

  tsy_ptable_pick u_resend_pick (
      .hit_i   (tsy_ptable_vec_t'(resend_grant)),
      .found_o (resend_found),
      .socket_o(resend_socket),
      .slot_o  (resend_slot),
      .onehot_o(resend_onehot)
  );

  // The count runs while the action queue is empty and no re-send waits. When
  // it is due and no other socket holds an active entry, the period restarts.
  assign resend_load = resend_due_q && !resend_valid_q && resend_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_count_q <= '0;
      resend_due_q   <= 1'b0;
      resend_valid_q <= 1'b0;
    end else begin
      if (resend_due_q && !resend_valid_q) begin
        resend_due_q <= 1'b0;
      end else if (run_q && !resend_due_q && !resend_valid_q && (action_count == '0)) begin
        if (resend_count_q == RESEND_W'(RESEND_PERIOD - 1)) begin
          resend_count_q <= '0;
          resend_due_q   <= 1'b1;
        end else begin
          resend_count_q <= resend_count_q + 1'b1;
        end
      end
      if (resend_load) begin
        resend_valid_q <= 1'b1;
      end else if (resend_fire) begin
        resend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resend_load) begin
      resend_socket_q <= resend_socket;
      resend_slot_q   <= resend_slot;
    end
  end

  // ===========================================================================
  // Own broadcasts
  // ===========================================================================

  logic              inject_push;
  logic              inject_push_ready;
  tsy_ptable_bcast_t inject_new;
  tsy_ptable_bcast_t inject_head;

  assign inject_push = s1_valid_q && s1_q.broadcast;

  // OP_PDEACT leaves pwrite zero
  always_comb begin
    inject_new.deactivate = s1_q.deactivate;
    inject_new.slot       = s1_q.slot;
    inject_new.write      = s1_q.write && !s1_q.deactivate;
    inject_new.addr       = s1_q.addr;
  end

  tsy_fifo #(
      .WIDTH(BCAST_W),
      .DEPTH(INJECT_DEPTH)
  ) u_inject_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(inject_push),
      .push_ready_o(inject_push_ready),
      .push_data_i (inject_new),
      .pop_valid_o (inject_valid_o),
      .pop_ready_i (inject_ready_i),
      .pop_data_o  (inject_head),
      .count_o     (inject_count)
  );

  always_comb begin
    inject_pkt_o            = '0;
    inject_pkt_o.hdr.cls    = CLS_PER;
    inject_pkt_o.hdr.opcode = inject_head.deactivate ? OP_PDEACT : OP_PACT;
    inject_pkt_o.hdr.src    = socket_id_i;
    inject_pkt_o.hdr.bcast  = 1'b1;
    inject_pkt_o.hdr.addr   = inject_head.addr;
    inject_pkt_o.hdr.pslot  = inject_head.slot;
    inject_pkt_o.hdr.pwrite = inject_head.write;
  end

  // ===========================================================================
  // Lookup and query pipelines
  // ===========================================================================

  // Every lookup port has its own compare and pick, and the query port
  // compares against the marked entries only.
  for (genvar port = 0; port < PT_LOOKUPS; port++) begin : g_lookup
    logic                              stage1_q;
    logic            [LINE_ADDR_W-1:0] line_q;
    tsy_ptable_vec_t                   match;
    logic                              stage2_q;
    tsy_ptable_vec_t                   hit_q;
    tsy_ptable_vec_t                   hit_write_q;
    logic                              found;
    logic            [   SOCKET_W-1:0] socket;
    logic            [    PSLOT_W-1:0] slot;
    tsy_ptable_vec_t                   onehot;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage1_q                    <= 1'b0;
        stage2_q                    <= 1'b0;
        lookup_result_valid_o[port] <= 1'b0;
      end else begin
        stage1_q                    <= lookup_valid_i[port];
        stage2_q                    <= stage1_q;
        lookup_result_valid_o[port] <= stage2_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (lookup_valid_i[port]) begin
        line_q <= lookup_addr_i[port];
      end
    end

    tsy_ptable_cam u_cam (
        .addr_i       (line_q),
        .entry_valid_i(valid_q),
        .entry_addr_i (addr_q),
        .match_o      (match)
    );

    always_ff @(posedge clk_i) begin
      if (stage1_q) begin
        hit_q       <= match;
        hit_write_q <= write_q;
      end
    end

    tsy_ptable_pick u_pick (
        .hit_i   (hit_q),
        .found_o (found),
        .socket_o(socket),
        .slot_o  (slot),
        .onehot_o(onehot)
    );

    always_ff @(posedge clk_i) begin
      if (stage2_q) begin
        lookup_active_o[port] <= found;
        lookup_socket_o[port] <= socket;
        lookup_slot_o[port]   <= slot;
        lookup_write_o[port]  <= |(hit_write_q & onehot);
      end
    end
  end

  logic                              query_valid_q;
  logic            [LINE_ADDR_W-1:0] query_addr_q;
  tsy_ptable_vec_t                   query_match;
  logic                              query_hit_valid_q;
  tsy_ptable_vec_t                   query_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q        <= 1'b0;
      query_hit_valid_q    <= 1'b0;
      query_result_valid_o <= 1'b0;
    end else begin
      query_valid_q        <= query_valid_i;
      query_hit_valid_q    <= query_valid_q;
      query_result_valid_o <= query_hit_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_valid_i) begin
      query_addr_q <= query_addr_i;
    end
  end

  tsy_ptable_cam u_query_cam (
      .addr_i       (query_addr_q),
      .entry_valid_i(valid_q & marked_q),
      .entry_addr_i (addr_q),
      .match_o      (query_match)
  );

  always_ff @(posedge clk_i) begin
    if (query_valid_q) begin
      query_hit_q <= query_match;
    end
    if (query_hit_valid_q) begin
      query_marked_o <= |query_hit_q;
    end
  end

  // ===========================================================================
  // Idle
  // ===========================================================================

  assign idle_o = run_q && !s1_valid_q && !s2_valid_q && !resend_valid_q && (action_count == '0)
                  && (inject_count == '0);

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_persist;

  assign unused_persist = ^{persist_pkt_i.data, persist_pkt_i.end_error,
                            persist_pkt_i.hdr.rsvd, persist_pkt_i.hdr.crd,
                            persist_pkt_i.hdr.poison, persist_pkt_i.hdr.dirty,
                            persist_pkt_i.hdr.owner, persist_pkt_i.hdr.tokens,
                            persist_pkt_i.hdr.tag, persist_pkt_i.hdr.has_data,
                            persist_pkt_i.hdr.bank, persist_pkt_i.hdr.bcast,
                            persist_pkt_i.hdr.dst, persist_pkt_i.hdr.lane,
                            persist_pkt_i.hdr.cls, action_push_ready, inject_push_ready,
                            s1_q.socket, old_found, old_socket, old_slot, resend_grant_idx,
                            resend_found, resend_onehot};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Input handshakes hold until accepted
  `TSY_ASSERT(a_persist_hold, persist_valid_i && !persist_ready_o |=> persist_valid_i && $stable
                              (persist_pkt_i.hdr), clk_i, rst_ni)
  `TSY_ASSERT(a_miss_hold, miss_valid_i && !miss_ready_o |=> miss_valid_i && $stable
                           ({miss_deactivate_i, miss_slot_i, miss_write_i, miss_addr_i}), clk_i,
              rst_ni)
  `TSY_ASSERT(a_recall_hold, recall_valid_i && !recall_ready_o |=> recall_valid_i && $stable
                             ({recall_deactivate_i, recall_addr_i}), clk_i, rst_ni)

  // Output handshakes hold until taken
  `TSY_ASSERT(a_action_hold, action_valid_o && !action_ready_i |=> action_valid_o && $stable
                             (action_o), clk_i, rst_ni)
  `TSY_ASSERT(a_inject_hold, inject_valid_o && !inject_ready_i |=> inject_valid_o && $stable
                             (inject_pkt_o), clk_i, rst_ni)

  // Delivered messages are remote persistent activates and deactivates
  `TSY_ASSERT_IF(a_persist_opcode, persist_valid_i,
                 persist_pkt_i.hdr.opcode == OP_PACT || persist_pkt_i.hdr.opcode == OP_PDEACT,
                 clk_i, rst_ni)
  `TSY_ASSERT_IF(a_persist_remote, persist_valid_i, persist_pkt_i.hdr.src != socket_id_i, clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_persist_slot, persist_valid_i,
                 persist_pkt_i.hdr.pslot <= PSLOT_W'(PT_RECALL_SLOT), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_miss_slot, miss_valid_i, miss_slot_i < PSLOT_W'(PT_SLOTS), clk_i, rst_ni)

  // A remote deactivate names the line of its entry
  `TSY_ASSERT_IF(a_persist_deactivate_addr, persist_ready_o && s0_update.deactivate,
                 persist_pkt_i.hdr.addr == (s0_bypass ? s1_q.addr : s0_stored_addr), clk_i, rst_ni)

  // Entries are activated only when free and deactivated only when held
  `TSY_ASSERT_IF(a_activate_free, s1_activate, (valid_q & s1_select_q) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_deactivate_held, s1_deactivate, (valid_q & s1_select_q) == s1_select_q, clk_i,
                 rst_ni)

  // Table invariants
  `TSY_ASSERT(a_marked_valid, (marked_q & ~valid_q) == '0, clk_i, rst_ni)
  `TSY_ASSERT(a_action_room, action_push |-> action_push_ready, clk_i, rst_ni)
  `TSY_ASSERT(a_inject_room, inject_push |-> inject_push_ready, clk_i, rst_ni)
  `TSY_ASSERT(a_one_accept, $onehot0(source_grant), clk_i, rst_ni)

  // Active entries are valid, once the pipeline has caught up
  `TSY_ASSERT_IF(a_active_valid, !s2_valid_q, (active_q & ~valid_q) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_active_line, s2_valid_q, (s2_new_hit_q & active_d) == new_onehot, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_resend_remote, resend_valid_q, resend_socket_q != socket_id_i, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_resend_unchanged, s2_valid_q && s2_resend_q, old_onehot == new_onehot, clk_i,
                 rst_ni)

  // Cases the tests must reach
  `TSY_COVER(c_deactivate_bypass, source_any && s0_update.deactivate && s0_bypass, clk_i, rst_ni)
  `TSY_COVER(c_sink_blocked, persist_valid_i && !action_room, clk_i, rst_ni)
  `TSY_COVER(c_local_blocked, miss_valid_i && action_room && !inject_room, clk_i, rst_ni)
  `TSY_COVER(c_table_full, &valid_q, clk_i, rst_ni)
  `TSY_COVER(c_resend_sent, action_push && s2_resend_q, clk_i, rst_ni)
  `TSY_COVER(c_resend_own, s2_valid_q && s2_resend_q && new_found && !new_remote, clk_i, rst_ni)
  `TSY_COVER(c_resend_waits, resend_valid_q && source_any, clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_ready_known, {persist_ready_o, miss_ready_o, recall_ready_o}, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_valid_known, {action_valid_o, inject_valid_o, lookup_result_valid_o,
                                    query_result_valid_o, idle_o}, clk_i, rst_ni)

endmodule
