// =============================================================================
// tsy_token_arrival.sv : token arrival and writeback sink
// =============================================================================

`include "tsy_assert.svh"

module tsy_token_arrival
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ctrl_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_token_arrival_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [     SOCKET_W-1:0] socket_id_i,
    input logic [HOME_LSB_BITS-1:0] home_lsb_i,

    // Router delivery of CQ_RSP and CQ_WB
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tsy_pkt_t rsp_i,
    input  logic     wb_valid_i,
    output logic     wb_ready_o,
    input  tsy_pkt_t wb_i,

    // Token cache port TC_PORT_ARRIVAL
    output logic        tc_req_valid_o,
    input  logic        tc_req_ready_i,
    output tsy_tc_req_t tc_req_o,
    input  logic        tc_rsp_valid_i,
    output logic        tc_rsp_ready_o,
    input  tsy_tc_rsp_t tc_rsp_i,

    // Home filter port HF_PORT_ARRIVAL
    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,
    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

    // Tokens for a tracker entry
    output logic            tokens_valid_o,
    input  logic            tokens_ready_i,
    output tsy_trk_tokens_t tokens_o,

    // Tokens sent home on CLS_WB
    output logic     inject_wb_valid_o,
    input  logic     inject_wb_ready_i,
    output tsy_pkt_t inject_wb_o,

    // Writes to the local home
    output logic                                filter_req_valid_o,
    input  logic                                filter_req_ready_i,
    output tsy_mesh_freq_t                      filter_req_o,
    output logic                                filter_write_data_valid_o,
    input  logic                                filter_write_data_ready_i,
    output tsy_mesh_fwdat_t                     filter_write_data_o,
    input  logic                                filter_write_ack_valid_i,
    output logic                                filter_write_ack_ready_o,
    input  logic            [FILTER_WBUF_W-1:0] filter_write_ack_i,

    // Dirty lines of home-snoop trackers
    input  logic                            home_write_valid_i,
    output logic                            home_write_ready_o,
    input  tsy_home_write_t                 home_write_i,
    output logic                            home_write_done_valid_o,
    output logic            [TRK_IDX_W-1:0] home_write_done_entry_o,

    // Persistent table lookup, rule 5a
    output logic                   lookup_valid_o,
    output logic [LINE_ADDR_W-1:0] lookup_addr_o,
    input  logic                   lookup_result_valid_i,
    input  logic                   lookup_active_i,
    input  logic [   SOCKET_W-1:0] lookup_socket_i,
    input  logic [    PSLOT_W-1:0] lookup_slot_i,
    input  logic                   lookup_write_i,

    // Kicks to the request engine
    output logic               kick_valid_o,
    input  logic               kick_ready_i,
    output tsy_ptable_action_t kick_o,

    output tsy_coh_err_t err_o,

    output logic idle_o
);

  localparam int unsigned INPUTS = 3;
  localparam int unsigned INPUT_W = $clog2(INPUTS);
  localparam int unsigned INPUT_RSP = 0;
  localparam int unsigned INPUT_WB = 1;
  localparam int unsigned INPUT_WRITE = 2;
  localparam tsy_agent_t PORT_AGENT = '{kind: AGK_PORT, index: AGENT_IDX_W'(TC_PORT_ARRIVAL)};

  logic                                        run_q;

  logic     [   $clog2(ARR_ISSUE_DEPTH+1)-1:0] lookup_count;
  logic     [$clog2(ARR_LOOKUP_CREDITS+1)-1:0] remote_count;
  logic                                        unused_inputs;

  logic     [                      INPUTS-1:0] in_valid;
  logic     [                      INPUTS-1:0] in_grant;
  logic     [                     INPUT_W-1:0] in_grant_idx;
  logic                                        in_grant_valid;
  logic                                        in_room;
  logic                                        in_fire;
  logic                                        in_write;
  logic                                        in_local;
  logic                                        in_over;
  tsy_pkt_t                                    in_pkt;

  logic [ARR_SLOTS-1:0] slot_busy_d, slot_busy_q;
  logic                           slot_free_any;
  logic          [ARR_SLOT_W-1:0] slot_free_idx;
  tsy_arr_meta_t [ ARR_SLOTS-1:0] meta_q;

  logic                           lookup_push_ready;
  logic                           lookup_head_valid;
  logic                           lookup_pop;
  logic          [ARR_SLOT_W-1:0] lookup_head;
  logic [ARR_CREDIT_W-1:0] lookup_credit_d, lookup_credit_q;
  logic                                                  remote_push_ready;
  tsy_arr_deliver_t                                      remote_in;
  logic                                                  remote_valid;
  logic                                                  remote_ready;
  tsy_arr_deliver_t                                      remote;

  logic                                                  acquire_ready;
  logic                                                  clear_valid;
  logic             [FILTER_WBUF_W-1:0]                  clear_wbuf;
  logic                                                  clear_done_valid;
  logic             [FILTER_WBUF_W-1:0]                  clear_done_wbuf;
  logic             [ FILTER_WBUFS-1:0][LINE_ADDR_W-1:0] wbuf_addr;
  logic                                                  local_valid;
  logic                                                  local_ready;
  tsy_arr_deliver_t                                      local_out;
  logic                                                  taken_valid;
  logic             [   ARR_SLOT_W-1:0]                  taken_slot;
  logic             [    ARR_SLOTS-1:0]                  release_open;
  logic             [    ARR_SLOTS-1:0]                  kick_pending_q;
  logic                                                  sink_write_valid;
  logic             [   ARR_SLOT_W-1:0]                  sink_write_slot;
  logic                                                  filter_free_valid;
  logic             [   ARR_SLOT_W-1:0]                  filter_free_slot;
  logic                                                  filter_err_valid;
  logic             [  LINE_ADDR_W-1:0]                  filter_err_addr;

  logic                                                  fill_valid;
  logic                                                  fill_ready;
  tsy_arr_fill_t                                         fill;

  logic                                                  read_en;
  logic             [   ARR_SLOT_W-1:0]                  read_slot;
  tsy_pkt_t                                              read_data;
  logic                                                  out_free_valid;
  logic             [   ARR_SLOT_W-1:0]                  out_free_slot;

  tsy_coh_err_t err_d, err_q;
  logic filter_idle;
  logic wbuf_idle;
  logic out_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  assign in_valid[INPUT_RSP]   = rsp_valid_i;
  assign in_valid[INPUT_WB]    = wb_valid_i;
  assign in_valid[INPUT_WRITE] = home_write_valid_i;

  tsy_rr_arb #(
      .N(INPUTS)
  ) u_intake_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (in_valid),
      .advance_i  (in_fire),
      .gnt_o      (in_grant),
      .gnt_idx_o  (in_grant_idx),
      .gnt_valid_o(in_grant_valid)
  );

  // Both issue queues must have room, so the choice waits for no decode
  assign in_room            = run_q && slot_free_any && lookup_push_ready && acquire_ready;
  assign in_fire            = in_grant_valid && in_room;
  assign rsp_ready_o        = in_room && in_grant[INPUT_RSP];
  assign wb_ready_o         = in_room && in_grant[INPUT_WB];
  assign home_write_ready_o = in_room && in_grant[INPUT_WRITE];
  assign in_write           = in_grant[INPUT_WRITE];

  always_comb begin
    in_pkt  = rsp_i;
    in_over = 1'b0;
    if (in_grant[INPUT_WB]) begin
      in_pkt = wb_i;
    end else if (in_write) begin
      in_pkt              = '0;
      in_pkt.hdr.addr     = home_write_i.addr;
      in_pkt.hdr.tag      = TAG_W'(home_write_i.entry);
      in_pkt.hdr.poison   = home_write_i.poison;
      in_pkt.hdr.has_data = 1'b1;
      in_pkt.data         = home_write_i.data;
    end

    // More than eight tokens is reported and counted as eight
    if (!in_write && (32'(in_pkt.hdr.tokens) > NUM_TOKENS)) begin
      in_over           = 1'b1;
      in_pkt.hdr.tokens = TOKEN_W'(NUM_TOKENS);
    end
  end

  assign in_local = (home_of(in_pkt.hdr.addr, home_lsb_i) == socket_id_i);

  // ===========================================================================
  // Slot store
  // ===========================================================================

  // A slot stays taken until its release is answered and its kick has left,
  // because both read the line and the table entry from the slot
  always_comb begin
    slot_free_any = 1'b0;
    slot_free_idx = '0;
    for (int i = ARR_SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy_q[i] && !release_open[i] && !kick_pending_q[i]) begin
        slot_free_any = 1'b1;
        slot_free_idx = ARR_SLOT_W'(i);
      end
    end
  end

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (out_free_valid) begin
      slot_busy_d[out_free_slot] = 1'b0;
    end
    if (filter_free_valid) begin
      slot_busy_d[filter_free_slot] = 1'b0;
    end
    if (in_fire) begin
      slot_busy_d[slot_free_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= slot_busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      meta_q[slot_free_idx].addr   <= in_pkt.hdr.addr;
      meta_q[slot_free_idx].tokens <= in_pkt.hdr.tokens;
      meta_q[slot_free_idx].owner  <= in_pkt.hdr.owner;
      meta_q[slot_free_idx].dirty  <= in_pkt.hdr.dirty && in_pkt.hdr.owner;
    end
  end

  tsy_ram_1r1w #(
      .WIDTH($bits(tsy_pkt_t)),
      .DEPTH(ARR_SLOTS)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (in_fire),
      .write_addr_i(slot_free_idx),
      .write_data_i(in_pkt),
      .read_en_i   (read_en),
      .read_addr_i (read_slot),
      .read_data_o (read_data)
  );

  // ===========================================================================
  // Token cache lookup of remote lines
  // ===========================================================================

  tsy_fifo #(
      .WIDTH(ARR_SLOT_W),
      .DEPTH(ARR_ISSUE_DEPTH)
  ) u_lookup_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_fire && !in_write && !in_local),
      .push_ready_o(lookup_push_ready),
      .push_data_i (slot_free_idx),
      .pop_valid_o (lookup_head_valid),
      .pop_ready_i (lookup_pop),
      .pop_data_o  (lookup_head),
      .count_o     (lookup_count)
  );

  always_comb begin
    tc_req_o       = '0;
    tc_req_o.op    = TOP_LOOKUP;
    tc_req_o.addr  = meta_q[lookup_head].addr;
    tc_req_o.id    = TAG_ID_W'(lookup_head);
    tc_req_o.agent = PORT_AGENT;
  end

  assign tc_req_valid_o = lookup_head_valid && (lookup_credit_q != '0);
  assign lookup_pop     = tc_req_valid_o && tc_req_ready_i;

  // A tracker takes the tokens, anything else sends them home
  always_comb begin
    remote_in         = '0;
    remote_in.tracker = (tc_rsp_i.status == TRS_OK) && (tc_rsp_i.agent.kind == AGK_TRACKER);
    remote_in.entry   = TRK_IDX_W'(tc_rsp_i.agent.index);
    remote_in.slot    = tc_rsp_i.id[ARR_SLOT_W-1:0];
  end

  assign tc_rsp_ready_o = run_q;

  tsy_fifo #(
      .WIDTH($bits(tsy_arr_deliver_t)),
      .DEPTH(ARR_LOOKUP_CREDITS)
  ) u_remote_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tc_rsp_valid_i && tc_rsp_ready_o),
      .push_ready_o(remote_push_ready),
      .push_data_i (remote_in),
      .pop_valid_o (remote_valid),
      .pop_ready_i (remote_ready),
      .pop_data_o  (remote),
      .count_o     (remote_count)
  );

  always_comb begin
    lookup_credit_d = lookup_credit_q;
    if (lookup_pop) begin
      lookup_credit_d = lookup_credit_d - 1'b1;
    end
    if (remote_valid && remote_ready) begin
      lookup_credit_d = lookup_credit_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_credit_q <= ARR_CREDIT_W'(ARR_LOOKUP_CREDITS);
    end else begin
      lookup_credit_q <= lookup_credit_d;
    end
  end

  // ===========================================================================
  // Home filter, write buffers and outgoing streams
  // ===========================================================================

  tsy_token_arrival_filter u_filter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .acquire_valid_i   (in_fire && !in_write && in_local),
      .acquire_ready_o   (acquire_ready),
      .acquire_slot_i    (slot_free_idx),
      .clear_valid_i     (clear_valid),
      .clear_wbuf_i      (clear_wbuf),
      .clear_done_valid_o(clear_done_valid),
      .clear_done_wbuf_o (clear_done_wbuf),
      .meta_i            (meta_q),
      .wbuf_addr_i       (wbuf_addr),
      .hf_req_valid_o    (hf_req_valid_o),
      .hf_req_ready_i    (hf_req_ready_i),
      .hf_req_o          (hf_req_o),
      .hf_rsp_valid_i    (hf_rsp_valid_i),
      .hf_rsp_ready_o    (hf_rsp_ready_o),
      .hf_rsp_i          (hf_rsp_i),
      .deliver_valid_o   (local_valid),
      .deliver_ready_i   (local_ready),
      .deliver_o         (local_out),
      .taken_valid_o     (taken_valid),
      .taken_slot_o      (taken_slot),
      .open_o            (release_open),
      .write_valid_o     (sink_write_valid),
      .write_slot_o      (sink_write_slot),
      .free_valid_o      (filter_free_valid),
      .free_slot_o       (filter_free_slot),
      .err_valid_o       (filter_err_valid),
      .err_addr_o        (filter_err_addr),
      .idle_o            (filter_idle)
  );

  tsy_token_arrival_wbuf u_wbuf (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .home_valid_i            (in_fire && in_write),
      .home_entry_i            (home_write_i.entry),
      .home_slot_i             (slot_free_idx),
      .sink_valid_i            (sink_write_valid),
      .sink_slot_i             (sink_write_slot),
      .meta_i                  (meta_q),
      .filter_req_valid_o      (filter_req_valid_o),
      .filter_req_ready_i      (filter_req_ready_i),
      .filter_req_o            (filter_req_o),
      .fill_valid_o            (fill_valid),
      .fill_ready_i            (fill_ready),
      .fill_o                  (fill),
      .data_sent_valid_i       (filter_write_data_valid_o && filter_write_data_ready_i),
      .data_sent_wbuf_i        (filter_write_data_o.wbuf),
      .filter_write_ack_valid_i(filter_write_ack_valid_i),
      .filter_write_ack_ready_o(filter_write_ack_ready_o),
      .filter_write_ack_i      (filter_write_ack_i),
      .clear_valid_o           (clear_valid),
      .clear_wbuf_o            (clear_wbuf),
      .clear_done_valid_i      (clear_done_valid),
      .clear_done_wbuf_i       (clear_done_wbuf),
      .wbuf_addr_o             (wbuf_addr),
      .home_write_done_valid_o (home_write_done_valid_o),
      .home_write_done_entry_o (home_write_done_entry_o),
      .idle_o                  (wbuf_idle)
  );

  tsy_token_arrival_out u_out (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .socket_id_i              (socket_id_i),
      .home_lsb_i               (home_lsb_i),
      .remote_valid_i           (remote_valid),
      .remote_ready_o           (remote_ready),
      .remote_i                 (remote),
      .local_valid_i            (local_valid),
      .local_ready_o            (local_ready),
      .local_i                  (local_out),
      .fill_valid_i             (fill_valid),
      .fill_ready_o             (fill_ready),
      .fill_i                   (fill),
      .read_en_o                (read_en),
      .read_slot_o              (read_slot),
      .read_data_i              (read_data),
      .free_valid_o             (out_free_valid),
      .free_slot_o              (out_free_slot),
      .tokens_valid_o           (tokens_valid_o),
      .tokens_ready_i           (tokens_ready_i),
      .tokens_o                 (tokens_o),
      .inject_wb_valid_o        (inject_wb_valid_o),
      .inject_wb_ready_i        (inject_wb_ready_i),
      .inject_wb_o              (inject_wb_o),
      .filter_write_data_valid_o(filter_write_data_valid_o),
      .filter_write_data_ready_i(filter_write_data_ready_i),
      .filter_write_data_o      (filter_write_data_o),
      .idle_o                   (out_idle)
  );

  // ===========================================================================
  // Persistent table lookup of local lines, rule 5a
  // ===========================================================================

  logic                                                  table_valid_q;
  logic          [      LINE_ADDR_W-1:0]                 table_addr_q;
  logic          [       ARR_SLOT_W-1:0]                 table_slot_q;
  logic          [ARR_TABLE_LATENCY-1:0]                 table_wait_q;
  logic          [ARR_TABLE_LATENCY-1:0][ARR_SLOT_W-1:0] table_wait_slot_q;
  logic          [        ARR_SLOTS-1:0]                 table_pending_q;
  logic          [        ARR_SLOTS-1:0]                 table_pending_d;
  logic          [        ARR_SLOTS-1:0]                 kick_want_q;
  logic          [        ARR_SLOTS-1:0]                 kick_want_d;
  tsy_arr_kick_t [        ARR_SLOTS-1:0]                 kick_entry_q;
  logic                                                  result_valid;
  logic          [       ARR_SLOT_W-1:0]                 result_slot;
  logic                                                  result_remote;

  // Every local packet is looked up as it is taken in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_wait_q  <= '0;
    end else begin
      table_valid_q <= in_fire && !in_write && in_local;
      table_wait_q  <= {table_wait_q[ARR_TABLE_LATENCY-2:0], table_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      table_addr_q <= in_pkt.hdr.addr;
      table_slot_q <= slot_free_idx;
    end
    table_wait_slot_q <= {table_wait_slot_q[ARR_TABLE_LATENCY-2:0], table_slot_q};
  end

  assign lookup_valid_o = table_valid_q;
  assign lookup_addr_o  = table_addr_q;

  // The answer belongs to the slot that asked three cycles before
  assign result_valid   = lookup_result_valid_i;
  assign result_slot    = table_wait_slot_q[ARR_TABLE_LATENCY-1];
  assign result_remote  = lookup_active_i && (lookup_socket_i != socket_id_i);

  always_comb begin
    table_pending_d = table_pending_q;
    kick_want_d     = kick_want_q;
    if (result_valid) begin
      table_pending_d[result_slot] = 1'b0;
      kick_want_d[result_slot]     = result_remote;
    end
    if (in_fire) begin
      table_pending_d[slot_free_idx] = !in_write && in_local;
      kick_want_d[slot_free_idx]     = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= '0;
      kick_want_q     <= '0;
    end else begin
      table_pending_q <= table_pending_d;
      kick_want_q     <= kick_want_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid) begin
      kick_entry_q[result_slot].socket <= lookup_socket_i;
      kick_entry_q[result_slot].slot   <= lookup_slot_i;
      kick_entry_q[result_slot].write  <= lookup_write_i;
    end
  end

  // ===========================================================================
  // Kicks to the request engine
  // ===========================================================================

  logic                                              kick_push;
  logic                                              kick_push_ready;
  logic                                              kick_any;
  logic               [               ARR_SLOT_W-1:0] kick_slot;
  tsy_ptable_action_t                                kick_new;
  logic               [$clog2(ARR_KICK_DEPTH+1)-1:0] kick_count;

  // Every kick waits in its slot until the queue takes it. The engine has no
  // other event for the line, so a kick is never dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_pending_q <= '0;
    end else begin
      if (taken_valid && kick_want_q[taken_slot]) begin
        kick_pending_q[taken_slot] <= 1'b1;
      end
      if (kick_push && kick_push_ready) begin
        kick_pending_q[kick_slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    kick_any  = 1'b0;
    kick_slot = '0;
    for (int i = ARR_SLOTS - 1; i >= 0; i--) begin
      if (kick_pending_q[i]) begin
        kick_any  = 1'b1;
        kick_slot = ARR_SLOT_W'(i);
      end
    end
  end

  assign kick_push = kick_any;

  always_comb begin
    kick_new        = '0;
    kick_new.addr   = meta_q[kick_slot].addr;
    kick_new.active = 1'b1;
    kick_new.socket = kick_entry_q[kick_slot].socket;
    kick_new.slot   = kick_entry_q[kick_slot].slot;
    kick_new.write  = kick_entry_q[kick_slot].write;
  end

  tsy_fifo #(
      .WIDTH($bits(tsy_ptable_action_t)),
      .DEPTH(ARR_KICK_DEPTH)
  ) u_kick_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(kick_push),
      .push_ready_o(kick_push_ready),
      .push_data_i (kick_new),
      .pop_valid_o (kick_valid_o),
      .pop_ready_i (kick_ready_i),
      .pop_data_o  (kick_o),
      .count_o     (kick_count)
  );

  assign unused_inputs = ^{lookup_count, remote_count, in_grant_idx, kick_count, tc_rsp_i.addr,
                           tc_rsp_i.way, tc_rsp_i.state, tc_rsp_i.fields,
                           tc_rsp_i.id[TAG_ID_W-1:ARR_SLOT_W]};

  // ===========================================================================
  // Errors and idle
  // ===========================================================================

  // The home count is reported first when both events fall in one cycle,
  // and the packet over eight is then counted in extra
  always_comb begin
    err_d       = '0;
    err_d.valid = filter_err_valid || (in_fire && in_over);
    err_d.code  = ERR_CODE_W'(ERR_TOKENS);
    err_d.addr  = filter_err_valid ? filter_err_addr : in_pkt.hdr.addr;
    err_d.extra = BANK_W'(filter_err_valid && in_fire && in_over);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  assign idle_o = run_q && (slot_busy_q == '0) && !lookup_head_valid && !remote_valid
                  && (lookup_credit_q == ARR_CREDIT_W'(ARR_LOOKUP_CREDITS)) && filter_idle
                  && wbuf_idle && out_idle && !kick_valid_o
                  && (kick_pending_q == '0) && (release_open == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_tc_req_hold, tc_req_valid_o && !tc_req_ready_i |=> tc_req_valid_o && $stable
                             (tc_req_o), clk_i, rst_ni)
  `TSY_ASSERT(a_rsp_in_hold, rsp_valid_i && !rsp_ready_o |=> rsp_valid_i && $stable(rsp_i), clk_i,
              rst_ni)
  `TSY_ASSERT(a_wb_in_hold, wb_valid_i && !wb_ready_o |=> wb_valid_i && $stable(wb_i), clk_i,
              rst_ni)
  `TSY_ASSERT_IF(a_remote_room, tc_rsp_valid_i && tc_rsp_ready_o, remote_push_ready, clk_i, rst_ni)
  `TSY_ASSERT(a_lookup_credit_range, 32'(lookup_credit_q) <= ARR_LOOKUP_CREDITS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_alloc_free, in_fire, !slot_busy_q[slot_free_idx], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_free_busy, out_free_valid, slot_busy_q[out_free_slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_filter_free_busy, filter_free_valid, slot_busy_q[filter_free_slot], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_one_free, out_free_valid && filter_free_valid,
                 out_free_slot != filter_free_slot, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_in_opcode, (rsp_valid_i || wb_valid_i) && in_fire && !in_write,
                 in_pkt.hdr.opcode == OP_TOKENS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_tc_rsp_lookup, tc_rsp_valid_i,
                 tc_rsp_i.status inside {TRS_OK, TRS_MISS, TRS_POISON}, clk_i, rst_ni)
  `TSY_ASSERT(a_kick_hold, kick_valid_o && !kick_ready_i |=> kick_valid_o && $stable(kick_o),
              clk_i, rst_ni)

  // Table answers come back in order after a fixed latency, and always
  // before the home filter answers the acquire of their packet
  `TSY_ASSERT(a_table_latency, lookup_result_valid_i == table_wait_q[ARR_TABLE_LATENCY-1], clk_i,
              rst_ni)
  `TSY_ASSERT_IF(a_table_slot_busy, result_valid, table_pending_q[result_slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_table_before_filter, taken_valid, !table_pending_q[taken_slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_table_slot_free, in_fire, !table_pending_q[slot_free_idx], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_taken_local, taken_valid, slot_busy_q[taken_slot] || release_open[taken_slot], clk_i,
                 rst_ni)
  `TSY_ASSERT_IF(a_kick_remote, kick_valid_o, kick_o.active && (kick_o.socket != socket_id_i),
                 clk_i, rst_ni)

  `TSY_COVER(c_kick_pushed, kick_push && kick_push_ready, clk_i, rst_ni)
  `TSY_COVER(c_kick_waits, kick_push && !kick_push_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_kick_once, taken_valid && kick_want_q[taken_slot], !kick_pending_q[taken_slot],
                 clk_i, rst_ni)
  `TSY_COVER(c_table_own, result_valid && lookup_active_i && !result_remote, clk_i, rst_ni)

  `TSY_ASSERT_KNOWN(a_err_known, err_o.valid, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_idle_known, {idle_o, lookup_valid_o, kick_valid_o}, clk_i, rst_ni)

endmodule
