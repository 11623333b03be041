// =============================================================================
// tb_req_tracker.sv : request tracker with the real tag arrays
// =============================================================================

module tb_req_tracker;

  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;

  localparam int unsigned TB_LINES = 1024;

  // Token cache bank and set fields of a line address
  localparam int unsigned TB_BANK_W = $clog2(TC_BANKS);
  localparam int unsigned TB_SET_W = $clog2(TB_LINES) - $clog2(TC_WAYS) - TB_BANK_W;
  localparam int unsigned SET_LINE_K_LSB = TB_SET_W + 2 * TB_BANK_W;

  // Background eviction slots of the tracker
  localparam int unsigned EVICTION_SLOTS = 32;

  localparam int unsigned WAIT_LIMIT = 3000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned SNOOP_DELAY = 6;
  localparam int unsigned TB_PORT = TC_PORT_ENGINE;
  localparam logic [SOCKET_W-1:0] SOCKET = 3'd0;
  localparam logic [HOME_LSB_BITS-1:0] HOME_LSB = 6'd12;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // ===========================================================================
  // Device under test and tag arrays
  // ===========================================================================

  logic clk;
  logic rst_n;
  logic [TIMEOUT_W-1:0] req_timeout;

  logic req_valid, req_ready;
  tsy_mesh_creq_t req;
  logic home_snoop_valid, home_snoop_ready;
  tsy_mesh_hsnp_t home_snoop;
  logic ack_valid, ack_ready;
  tsy_mesh_cack_t ack;
  logic write_data_valid, write_data_ready;
  tsy_mesh_cwdat_t write_data;
  logic rsp_valid, rsp_ready;
  tsy_mesh_crsp_t rsp;
  logic home_rsp_valid, home_rsp_ready;
  tsy_mesh_hrsp_t home_rsp;
  logic data_valid, data_ready;
  tsy_mesh_cdat_t data;
  logic home_data_valid, home_data_ready;
  tsy_mesh_hdat_t home_data;
  logic snoop_valid, snoop_ready;
  tsy_mesh_snp_req_t snoop;
  logic snoop_done_valid, snoop_done_ready;
  tsy_mesh_snp_done_t snoop_done;

  logic [TC_NUM_REQ-1:0] tc_req_valid, tc_req_ready, tc_rsp_valid, tc_rsp_ready;
  tsy_tc_req_t [TC_NUM_REQ-1:0] tc_req;
  tsy_tc_rsp_t [TC_NUM_REQ-1:0] tc_rsp;
  logic [HF_NUM_REQ-1:0] hf_req_valid, hf_req_ready, hf_rsp_valid, hf_rsp_ready;
  tsy_hf_req_t [HF_NUM_REQ-1:0] hf_req;
  tsy_hf_rsp_t [HF_NUM_REQ-1:0] hf_rsp;
  logic tc_ready, hf_ready;
  tsy_tag_err_t tc_err, hf_err;

  logic inject_req_valid, inject_req_ready;
  tsy_pkt_t inject_req;
  logic inject_wb_valid, inject_wb_ready;
  tsy_pkt_t inject_wb;
  logic inject_rsp_valid, inject_rsp_ready;
  tsy_pkt_t inject_rsp;
  logic tokens_valid, tokens_ready;
  tsy_trk_tokens_t tokens;
  logic cancel_valid, cancel_ready;
  tsy_rqe_cancel_t cancel;
  logic [1:0] done_valid;
  logic [1:0][TRK_IDX_W-1:0] done_entry;
  logic engine_done_valid;
  logic [RQE_IDX_W-1:0] engine_done_entry;
  logic home_write_valid, home_write_ready;
  tsy_home_write_t home_write;
  logic home_write_done_valid;
  logic [TRK_IDX_W-1:0] home_write_done_entry;
  logic miss_valid, miss_deactivate, miss_write;
  logic [PSLOT_W-1:0] miss_slot;
  line_t miss_addr;
  logic miss_ready;
  logic query_valid;
  line_t query_addr;
  logic query_result_valid, query_marked;
  logic lookup_valid;
  line_t lookup_addr;
  logic lookup_result_valid, lookup_active, lookup_write;
  logic [SOCKET_W-1:0] lookup_socket;
  logic [PSLOT_W-1:0] lookup_slot;
  logic yield_valid, yield_ready;
  tsy_trk_yield_t yield_req;
  logic kick_valid, kick_ready;
  tsy_ptable_action_t kick;
  logic retry, escalation, idle;

  // Token cache ports of the tracker, with the copies port held on demand
  logic [1:0] trk_req_valid, trk_req_ready;
  logic [TC_NUM_REQ-1:0] tc_in_valid;
  logic [TC_WAY_LIMIT_W-1:0] way_limit;

  // The random queue test checks the arrival order of answers per line only
  // with +check_order, so that its completion checks also run on their own
  bit                        check_order;
  logic hold_copies;

  logic                   tc_post_valid;
  line_t                  tc_post_addr;
  tsy_tag_freed_t [TC_BANKS-1:0] tc_freed;

  tsy_req_tracker #(
      .TC_LINES_INST(TB_LINES)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .socket_id_i            (SOCKET),
      .home_lsb_i             (HOME_LSB),
      .req_timeout_i          (req_timeout),
      .req_valid_i            (req_valid),
      .req_ready_o            (req_ready),
      .req_i                  (req),
      .home_snoop_valid_i     (home_snoop_valid),
      .home_snoop_ready_o     (home_snoop_ready),
      .home_snoop_i           (home_snoop),
      .ack_valid_i            (ack_valid),
      .ack_ready_o            (ack_ready),
      .ack_i                  (ack),
      .write_data_valid_i     (write_data_valid),
      .write_data_ready_o     (write_data_ready),
      .write_data_i           (write_data),
      .rsp_valid_o            (rsp_valid),
      .rsp_ready_i            (rsp_ready),
      .rsp_o                  (rsp),
      .home_rsp_valid_o       (home_rsp_valid),
      .home_rsp_ready_i       (home_rsp_ready),
      .home_rsp_o             (home_rsp),
      .data_valid_o           (data_valid),
      .data_ready_i           (data_ready),
      .data_o                 (data),
      .home_data_valid_o      (home_data_valid),
      .home_data_ready_i      (home_data_ready),
      .home_data_o            (home_data),
      .snoop_valid_o          (snoop_valid),
      .snoop_ready_i          (snoop_ready),
      .snoop_o                (snoop),
      .snoop_done_valid_i     (snoop_done_valid),
      .snoop_done_ready_o     (snoop_done_ready),
      .snoop_done_i           (snoop_done),
      .tc_req_valid_o         (trk_req_valid),
      .tc_req_ready_i         (trk_req_ready),
      .tc_req_o               (tc_req[TC_PORT_COPIES:TC_PORT_MISS]),
      .tc_rsp_valid_i         (tc_rsp_valid[TC_PORT_COPIES:TC_PORT_MISS]),
      .tc_rsp_ready_o         (tc_rsp_ready[TC_PORT_COPIES:TC_PORT_MISS]),
      .tc_rsp_i               (tc_rsp[TC_PORT_COPIES:TC_PORT_MISS]),
      .tc_post_valid_i        (tc_post_valid),
      .tc_post_addr_i         (tc_post_addr),
      .tc_freed_i             (tc_freed),
      .hf_req_valid_o         (hf_req_valid[HF_PORT_HOME]),
      .hf_req_ready_i         (hf_req_ready[HF_PORT_HOME]),
      .hf_req_o               (hf_req[HF_PORT_HOME]),
      .hf_rsp_valid_i         (hf_rsp_valid[HF_PORT_HOME]),
      .hf_rsp_ready_o         (hf_rsp_ready[HF_PORT_HOME]),
      .hf_rsp_i               (hf_rsp[HF_PORT_HOME]),
      .inject_req_valid_o     (inject_req_valid),
      .inject_req_ready_i     (inject_req_ready),
      .inject_req_o           (inject_req),
      .inject_wb_valid_o      (inject_wb_valid),
      .inject_wb_ready_i      (inject_wb_ready),
      .inject_wb_o            (inject_wb),
      .inject_rsp_valid_o     (inject_rsp_valid),
      .inject_rsp_ready_i     (inject_rsp_ready),
      .inject_rsp_o           (inject_rsp),
      .tokens_valid_i         (tokens_valid),
      .tokens_ready_o         (tokens_ready),
      .tokens_i               (tokens),
      .cancel_valid_o         (cancel_valid),
      .cancel_ready_i         (cancel_ready),
      .cancel_o               (cancel),
      .done_valid_o           (done_valid),
      .done_entry_o           (done_entry),
      .engine_done_valid_i    (engine_done_valid),
      .engine_done_entry_i    (engine_done_entry),
      .home_write_valid_o     (home_write_valid),
      .home_write_ready_i     (home_write_ready),
      .home_write_o           (home_write),
      .home_write_done_valid_i(home_write_done_valid),
      .home_write_done_entry_i(home_write_done_entry),
      .miss_valid_o           (miss_valid),
      .miss_ready_i           (miss_ready),
      .miss_deactivate_o      (miss_deactivate),
      .miss_slot_o            (miss_slot),
      .miss_write_o           (miss_write),
      .miss_addr_o            (miss_addr),
      .query_valid_o          (query_valid),
      .query_addr_o           (query_addr),
      .query_result_valid_i   (query_result_valid),
      .query_marked_i         (query_marked),
      .lookup_valid_o         (lookup_valid),
      .lookup_addr_o          (lookup_addr),
      .lookup_result_valid_i  (lookup_result_valid),
      .lookup_active_i        (lookup_active),
      .lookup_socket_i        (lookup_socket),
      .lookup_slot_i          (lookup_slot),
      .lookup_write_i         (lookup_write),
      .yield_valid_i          (yield_valid),
      .yield_ready_o          (yield_ready),
      .yield_i                (yield_req),
      .kick_valid_o           (kick_valid),
      .kick_ready_i           (kick_ready),
      .kick_o                 (kick),
      .hf_watch_valid_i       ('0),
      .hf_watch_i             ('0),
      .recall_valid_o         (),
      .recall_ready_i         (1'b1),
      .recall_deactivate_o    (),
      .recall_addr_o          (),
      .recall_o               (),
      .retry_o                (retry),
      .escalation_o           (escalation),
      .idle_o                 (idle)
  );

  // Banked intake ports, unused here
  logic        [TC_BANKS-1:0] unused_tc_ik_req_ready;
  logic        [TC_BANKS-1:0] unused_tc_ik_rsp_valid;
  tsy_tc_rsp_t [TC_BANKS-1:0] unused_tc_ik_rsp;
  logic        [HF_BANKS-1:0] unused_hf_ik_req_ready;
  logic        [HF_BANKS-1:0] unused_hf_ik_rsp_valid;
  tsy_hf_rsp_t [HF_BANKS-1:0] unused_hf_ik_rsp;

  tsy_tcache #(
      .LINES(TB_LINES)
  ) u_tcache (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (tc_ready),
      .way_limit_i(way_limit),
      .req_valid_i(tc_in_valid),
      .req_ready_o(tc_req_ready),
      .req_i      (tc_req),
      .rsp_valid_o(tc_rsp_valid),
      .rsp_ready_i(tc_rsp_ready),
      .rsp_o      (tc_rsp),
      .tc_ik_req_valid_i('0),
      .tc_ik_req_ready_o(unused_tc_ik_req_ready),
      .tc_ik_req_i('0),
      .tc_ik_rsp_valid_o(unused_tc_ik_rsp_valid),
      .tc_ik_rsp_ready_i('1),
      .tc_ik_rsp_o(unused_tc_ik_rsp),
      .post_valid_o(tc_post_valid),
      .post_addr_o(tc_post_addr),
      .freed_o    (tc_freed),
      .err_o      (tc_err)
  );

  tsy_hfilter #(
      .LINES(TB_LINES)
  ) u_hfilter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (hf_ready),
      .req_valid_i(hf_req_valid),
      .req_ready_o(hf_req_ready),
      .req_i      (hf_req),
      .rsp_valid_o(hf_rsp_valid),
      .rsp_ready_i(hf_rsp_ready),
      .rsp_o      (hf_rsp),
      .hf_ik_req_valid_i('0),
      .hf_ik_req_ready_o(unused_hf_ik_req_ready),
      .hf_ik_req_i('0),
      .hf_ik_rsp_valid_o(unused_hf_ik_rsp_valid),
      .hf_ik_rsp_ready_i('1),
      .hf_ik_rsp_o(unused_hf_ik_rsp),
      .err_o      (hf_err)
  );

  always_comb begin
    tc_in_valid                 = tc_req_valid;
    tc_in_valid[TC_PORT_MISS]   = trk_req_valid[0];
    tc_in_valid[TC_PORT_COPIES] = trk_req_valid[1] && !hold_copies;
  end

  assign trk_req_ready[0] = tc_req_ready[TC_PORT_MISS];
  assign trk_req_ready[1] = tc_req_ready[TC_PORT_COPIES] && !hold_copies;

  // Double error in way 0 of a set, which fences the set at its next read
  int fence_bank = -1;
  int fence_set  = 0;

  for (genvar b = 0; b < TC_BANKS; b++) begin : g_fence
    always @(posedge clk) begin
      if (fence_bank == b) begin
        u_tcache.u_array.g_bank[b].u_bank.g_way[0].u_ram.memory_q[fence_set] ^= 'b11;
        fence_bank = -1;
      end
    end
  end

  // Tag ports the tracker does not own
  for (genvar p = 0; p < TC_NUM_REQ; p++) begin : g_tc_idle
    if ((p != TC_PORT_MISS) && (p != TC_PORT_COPIES) && (p != TB_PORT)) begin : g_idle
      assign tc_req_valid[p] = 1'b0;
      assign tc_req[p]       = '0;
      assign tc_rsp_ready[p] = 1'b1;
    end
  end

  for (genvar p = 0; p < HF_NUM_REQ; p++) begin : g_hf_idle
    if (p != HF_PORT_HOME) begin : g_idle
      assign hf_req_valid[p] = 1'b0;
      assign hf_req[p]       = '0;
      assign hf_rsp_ready[p] = 1'b1;
    end
  end

  // ===========================================================================
  // Clock, reset and fixed inputs
  // ===========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign rsp_ready             = 1'b1;
  assign data_ready            = 1'b1;
  assign home_rsp_ready        = 1'b1;
  assign home_data_ready       = 1'b1;
  assign snoop_ready           = 1'b1;
  assign inject_req_ready      = 1'b1;
  assign inject_wb_ready       = 1'b1;
  assign inject_rsp_ready      = 1'b1;
  assign cancel_ready          = 1'b1;
  assign home_write_ready      = 1'b1;
  assign home_snoop_valid      = 1'b0;
  assign home_snoop            = '0;
  assign home_write_done_valid = 1'b0;
  assign home_write_done_entry = '0;
  assign engine_done_valid     = 1'b0;
  assign engine_done_entry     = '0;
  assign tc_rsp_ready[TB_PORT] = 1'b1;

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ===========================================================================
  // Persistent table model
  // ===========================================================================

  typedef struct packed {
    logic                active;
    logic [SOCKET_W-1:0] socket;
    logic [PSLOT_W-1:0]  slot;
    logic                write;
  } pt_entry_t;

  typedef struct packed {
    logic               deactivate;
    logic [PSLOT_W-1:0] slot;
    logic               write;
    line_t              addr;
  } pt_update_t;

  // Active entry and marked flag of each line, set by the cases. Own updates
  // are applied as the table would, with this socket the lowest number.
  pt_entry_t          pt_active   [line_t];
  bit                 pt_marked   [line_t];
  line_t              pt_slot_line[int];
  pt_update_t         update_q    [$];
  tsy_ptable_action_t kick_q      [$];
  line_t              lookup_q    [$];
  line_t              query_q     [$];
  int                 escalations = 0;

  logic      [2:0] lookup_stage;
  logic      [2:0] query_stage;
  pt_entry_t       lookup_answer[3];
  logic            query_answer [3];

  function automatic pt_entry_t pt_read(line_t addr);
    return pt_active.exists(addr) ? pt_active[addr] : '0;
  endfunction

  function automatic bit pt_read_marked(line_t addr);
    return pt_marked.exists(addr) ? pt_marked[addr] : 1'b0;
  endfunction

  assign miss_ready = 1'b1;
  assign kick_ready = 1'b1;

  // Answers three cycles after the request, as the table gives them
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_stage <= '0;
      query_stage  <= '0;
    end else begin
      lookup_stage     <= {lookup_stage[1:0], lookup_valid};
      query_stage      <= {query_stage[1:0], query_valid};
      lookup_answer[0] <= pt_read(lookup_addr);
      lookup_answer[1] <= lookup_answer[0];
      lookup_answer[2] <= lookup_answer[1];
      query_answer[0]  <= pt_read_marked(query_addr);
      query_answer[1]  <= query_answer[0];
      query_answer[2]  <= query_answer[1];
    end
  end

  assign lookup_result_valid = lookup_stage[2];
  assign lookup_active       = lookup_answer[2].active;
  assign lookup_socket       = lookup_answer[2].socket;
  assign lookup_slot         = lookup_answer[2].slot;
  assign lookup_write        = lookup_answer[2].write;
  assign query_result_valid  = query_stage[2];
  assign query_marked        = query_answer[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (lookup_valid) lookup_q.push_back(lookup_addr);
      if (query_valid) query_q.push_back(query_addr);
      if (kick_valid && kick_ready) kick_q.push_back(kick);
      if (escalation) escalations++;
      if (miss_valid && miss_ready) begin
        update_q.push_back('{miss_deactivate, miss_slot, miss_write, miss_addr});
        if (!miss_deactivate) begin
          pt_slot_line[int'(miss_slot)] = miss_addr;
          if (!pt_read(miss_addr).active || pt_read(miss_addr).socket == SOCKET) begin
            pt_active[miss_addr] = '{1'b1, SOCKET, miss_slot, miss_write};
          end
        end else if (pt_slot_line.exists(int'(miss_slot))) begin
          if (pt_read(pt_slot_line[int'(miss_slot)]).socket == SOCKET) begin
            pt_active.delete(pt_slot_line[int'(miss_slot)]);
          end
          pt_slot_line.delete(int'(miss_slot));
        end
      end
    end
  end

  // ===========================================================================
  // Output monitors
  // ===========================================================================

  tsy_pkt_t bcast_q[$];
  tsy_pkt_t home_q[$];
  tsy_pkt_t peer_q[$];
  tsy_mesh_cdat_t data_q[$];
  tsy_mesh_crsp_t rsp_q[$];
  tsy_mesh_snp_req_t snoop_q[$];
  tsy_tc_rsp_t tb_rsp_q[$];
  int bcast_time_q[$];
  int done_q[$];
  int done_count = 0;
  int retries = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (inject_req_valid && inject_req_ready) begin
        bcast_q.push_back(inject_req);
        bcast_time_q.push_back(cycle);
      end
      if (inject_wb_valid && inject_wb_ready) home_q.push_back(inject_wb);
      if (inject_rsp_valid && inject_rsp_ready) peer_q.push_back(inject_rsp);
      if (data_valid && data_ready) data_q.push_back(data);
      if (rsp_valid && rsp_ready) rsp_q.push_back(rsp);
      if (snoop_valid && snoop_ready) snoop_q.push_back(snoop);
      if (tc_rsp_valid[TB_PORT]) tb_rsp_q.push_back(tc_rsp[TB_PORT]);
      if (done_valid[0]) begin
        done_q.push_back(int'(done_entry[0]));
        done_count <= done_count + 1;
      end
      if (retry) retries++;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  initial begin
    req_valid             = 1'b0;
    req                   = '0;
    ack_valid             = 1'b0;
    ack                   = '0;
    write_data_valid      = 1'b0;
    write_data            = '0;
    tokens_valid          = 1'b0;
    tokens                = '0;
    snoop_done_valid      = 1'b0;
    snoop_done            = '0;
    yield_valid           = 1'b0;
    yield_req             = '0;
    tc_req_valid[TB_PORT] = 1'b0;
    tc_req[TB_PORT]       = '0;
    hold_copies           = 1'b0;
    if (!$value$plusargs("way_limit=%d", way_limit)) way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
    check_order = $test$plusargs("check_order");
  end

  task automatic send_req(int cluster, int txn, tsy_mreq_op_e opcode, line_t addr); /*verilator no_inline_task*/
    @(negedge clk);
    req_valid   = 1'b1;
    req.cluster = CLUSTER_W'(cluster);
    req.txn     = TXN_ID_W'(txn);
    req.opcode  = opcode;
    req.addr    = addr;
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    req_valid = 1'b0;
  endtask

  task automatic send_ack(int cluster, int txn); /*verilator no_inline_task*/
    @(negedge clk);
    ack_valid   = 1'b1;
    ack.cluster = CLUSTER_W'(cluster);
    ack.txn     = TXN_ID_W'(txn);
    #1;
    while (!ack_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    ack_valid = 1'b0;
  endtask

  task automatic send_write_data(int cluster, int txn, bit dirty, logic [LINE_W-1:0] line); /*verilator no_inline_task*/
    @(negedge clk);
    write_data_valid   = 1'b1;
    write_data.cluster = CLUSTER_W'(cluster);
    write_data.txn     = TXN_ID_W'(txn);
    write_data.dirty   = dirty;
    write_data.poison  = 1'b0;
    write_data.data    = line;
    #1;
    while (!write_data_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    write_data_valid = 1'b0;
  endtask

  task automatic send_tokens(int entry, line_t addr, int count, bit owner, bit dirty, bit has_data,
                             logic [LINE_W-1:0] line); /*verilator no_inline_task*/
    @(negedge clk);
    tokens_valid = 1'b1;
    tokens.entry = TRK_IDX_W'(entry);
    tokens.pkt = tokens_pkt(
        CLS_RSP,
        3'd5,
        SOCKET,
        TAG_W'(entry),
        addr,
        TOKEN_W'(count),
        owner,
        dirty,
        1'b0,
        has_data,
        line
    );
    #1;
    while (!tokens_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    tokens_valid = 1'b0;
  endtask

  task automatic send_snoop_done(tsy_mesh_snp_req_t request, bit has_data, bit dirty,
                                 logic [LINE_W-1:0] line); /*verilator no_inline_task*/
    @(negedge clk);
    snoop_done_valid    = 1'b1;
    snoop_done          = '0;
    snoop_done.id       = request.id;
    snoop_done.addr     = request.addr;
    snoop_done.has_data = has_data;
    snoop_done.dirty    = dirty;
    snoop_done.data     = has_data ? line : '0;
    #1;
    while (!snoop_done_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    snoop_done_valid = 1'b0;
  endtask

  task automatic send_yield(int entry, line_t addr); /*verilator no_inline_task*/
    @(negedge clk);
    yield_valid     = 1'b1;
    yield_req.entry = TRK_IDX_W'(entry);
    yield_req.addr  = addr;
    #1;
    while (!yield_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    yield_valid = 1'b0;
  endtask

  // One operation on the testbench's own token cache port
  task automatic tc_op(tsy_tag_op_e op, line_t addr, tsy_tc_fields_t fields,
                       output tsy_tc_rsp_t result); /*verilator no_inline_task*/
    int waited;
    @(negedge clk);
    tc_req_valid[TB_PORT]       = 1'b1;
    tc_req[TB_PORT].op          = op;
    tc_req[TB_PORT].addr        = addr;
    tc_req[TB_PORT].id          = 8'hEE;
    tc_req[TB_PORT].agent.kind  = AGK_ENGINE;
    tc_req[TB_PORT].agent.index = 8'd1;
    tc_req[TB_PORT].fields      = fields;
    #1;
    while (!tc_req_ready[TB_PORT]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    tc_req_valid[TB_PORT] = 1'b0;
    waited = 0;
    while (tb_rsp_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(tb_rsp_q.size() != 0, "token cache answers the testbench port");
    result = tb_rsp_q.pop_front();
  endtask

  // Place a line in the token cache with the given fields
  task automatic tc_preset(line_t addr, tsy_tc_fields_t fields); /*verilator no_inline_task*/
    tsy_tc_rsp_t result;
    tc_op(TOP_ACQUIRE, addr, '0, result);
    check(result.status inside {TRS_ALLOCATED, TRS_ACQUIRED}, "preset acquire");
    tc_op(TOP_RELEASE, addr, fields, result);
    check(result.status == TRS_OK, "preset release");
  endtask

  task automatic tc_lookup(line_t addr, output tsy_tc_rsp_t result); /*verilator no_inline_task*/
    tc_op(TOP_LOOKUP, addr, '0, result);
  endtask

  // ===========================================================================
  // Waits on the monitors
  // ===========================================================================

  task automatic wait_bcast(output tsy_pkt_t pkt); /*verilator no_inline_task*/
    int waited = 0;
    while (bcast_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(bcast_q.size() != 0, "broadcast sent");
    pkt = '0;
    if (bcast_q.size() != 0) begin
      pkt = bcast_q.pop_front();
      void'(bcast_time_q.pop_front());
    end
  endtask

  task automatic wait_data(output tsy_mesh_cdat_t item); /*verilator no_inline_task*/
    int waited = 0;
    while (data_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(data_q.size() != 0, "CompData sent");
    item = (data_q.size() != 0) ? data_q.pop_front() : '0;
  endtask

  task automatic wait_rsp(output tsy_mesh_crsp_t item); /*verilator no_inline_task*/
    int waited = 0;
    while (rsp_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(rsp_q.size() != 0, "response sent");
    item = (rsp_q.size() != 0) ? rsp_q.pop_front() : '0;
  endtask

  task automatic wait_snoop(output tsy_mesh_snp_req_t item); /*verilator no_inline_task*/
    int waited = 0;
    while (snoop_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(snoop_q.size() != 0, "snoop sent");
    item = (snoop_q.size() != 0) ? snoop_q.pop_front() : '0;
  endtask

  task automatic wait_home(output tsy_pkt_t pkt); /*verilator no_inline_task*/
    int waited = 0;
    while (home_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(home_q.size() != 0, "tokens sent home");
    pkt = (home_q.size() != 0) ? home_q.pop_front() : '0;
  endtask

  task automatic wait_peer(output tsy_pkt_t pkt); /*verilator no_inline_task*/
    int waited = 0;
    while (peer_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(peer_q.size() != 0, "tokens sent to a persistent requester");
    pkt = (peer_q.size() != 0) ? peer_q.pop_front() : '0;
  endtask

  task automatic wait_done(int entry); /*verilator no_inline_task*/
    int waited = 0;
    while (done_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(done_q.size() != 0, "done pulse");
    if (done_q.size() != 0) begin
      check(done_q.pop_front() == entry, "done names the entry");
    end
  endtask

  task automatic wait_idle(); /*verilator no_inline_task*/
    int waited = 0;
    while (!idle && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(idle, "tracker idle");
  endtask

  task automatic wait_update(output pt_update_t item); /*verilator no_inline_task*/
    int waited = 0;
    while (update_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(update_q.size() != 0, "table update sent");
    item = (update_q.size() != 0) ? update_q.pop_front() : '0;
  endtask

  task automatic wait_kick(output tsy_ptable_action_t item); /*verilator no_inline_task*/
    int waited = 0;
    while (kick_q.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(kick_q.size() != 0, "kick sent");
    item = (kick_q.size() != 0) ? kick_q.pop_front() : '0;
  endtask

  function automatic int count_line(line_t list[$], line_t addr);
    int count = 0;
    foreach (list[i]) begin
      if (list[i] == addr) count++;
    end
    return count;
  endfunction

  // Table state and monitors back to empty after a persistent case
  task automatic table_clear(line_t addr); /*verilator no_inline_task*/
    pt_active.delete(addr);
    pt_marked.delete(addr);
    lookup_q.delete();
    query_q.delete();
    kick_q.delete();
  endtask

  // Remote line of home socket 1 (PA bits 14:12), distinct per index
  function automatic line_t remote_line(int index);
    return line_t'((index << 9) | (1 << 6) | (index & 63));
  endfunction

  function automatic logic [LINE_W-1:0] pattern(int seed);
    logic [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) begin
      line[w*32+:32] = 32'(seed * 32'h9E3779B1 + w);
    end
    return line;
  endfunction

  function automatic tsy_tc_fields_t fields(int count, bit owner, bit dirty, int presence,
                                            int responsible, bit resp_valid);
    tsy_tc_fields_t value;
    value.tokens      = TOKEN_W'(count);
    value.owner       = owner;
    value.dirty       = dirty;
    value.presence    = NUM_CLUSTERS'(presence);
    value.responsible = CLUSTER_W'(responsible);
    value.resp_valid  = resp_valid;
    return value;
  endfunction

  `include "tb_req_tracker_cases.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_miss";
    req_timeout = 16'd1000;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!(tc_ready && hf_ready)) @(posedge clk);
    repeat (2) @(posedge clk);

    case (test_name)
      "read_miss":         test_read_miss();
      "write_miss":        test_write_miss();
      "local_hit":         test_local_hit();
      "chain":             test_chain();
      "timeout":           test_timeout();
      "late_tokens":       test_late_tokens();
      "evict_last":        test_evict_last();
      "wb_responsible":    test_wb_responsible();
      "wb_handoff":        test_wb_handoff();
      "clean_unique":      test_clean_unique();
      "unique_from_owner": test_unique_from_owner();
      "throughput":        test_throughput();
      "escalation":        test_escalation();
      "skip_marked":       test_skip_marked();
      "yield_home":        test_yield_home();
      "yield_keep":        test_yield_keep();
      "chain_slot":        test_chain_slot();
      "slots":             test_slots();
      "yield_last":        test_yield_last();
      "write_behind_read": test_write_behind_read();
      "rebind_chain":      test_rebind_chain();
      "park_owner":        test_park_owner();
      "evict_copies":      test_evict_copies();
      "evict_persist_write": test_evict_persist(1'b1);
      "evict_persist_read": test_evict_persist(1'b0);
      "evict_other_sets":  test_evict_other_sets();
      "evict_limit":       test_evict_limit();
      "evict_changed":     test_evict_changed();
      "evict_owner_kept":  test_evict_owner_kept();
      "fenced_read":       test_fenced_read();
      "fenced_writeback":  test_fenced_writeback();
      "evict_stress":      test_evict_stress();
      "evict_queue_full":  test_evict_queue_full();
      "evict_victim_read": test_evict_victim_read();
      "evict_victim_persist": test_evict_victim_persist();
      "evict_all_ways":    test_evict_all_ways();
      "evict_refill_low_way": test_evict_refill_low_way();
      "evict_wake":        test_evict_wake();
      "fill_wait_freed_way": test_fill_wait_freed_way();
      "fill_wake_in_flight": test_fill_wake_in_flight();
      "random_queue":      test_random_queue();
      "queue_order":       test_queue_order();
      "queue_burst":       test_queue_burst();
      "queue_fenced":      test_queue_fenced();
      "queue_retry":       test_queue_retry();
      "stray_ack":         test_stray_ack();
      "stale_ack":         test_stale_ack();
      "all": begin
        test_read_miss();
        test_write_miss();
        test_local_hit();
        test_chain();
        test_timeout();
        test_late_tokens();
        test_evict_last();
        test_wb_responsible();
        test_wb_handoff();
        test_clean_unique();
        test_unique_from_owner();
        test_escalation();
        test_skip_marked();
        test_yield_home();
        test_yield_keep();
        test_chain_slot();
        test_slots();
        test_yield_last();
        test_write_behind_read();
        test_evict_copies();
        test_evict_persist(1'b1);
        test_evict_persist(1'b0);
        test_evict_other_sets();
        test_evict_limit();
        test_evict_changed();
        test_evict_owner_kept();
        test_evict_stress();
        test_fenced_read();
        test_fenced_writeback();
      end
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    wait_idle();
    repeat (10) @(posedge clk);
    check(bcast_q.size() == 0, "no broadcast left unchecked");
    check(home_q.size() == 0, "no tokens home left unchecked");
    check(peer_q.size() == 0, "no tokens to a requester left unchecked");
    check(data_q.size() == 0, "no CompData left unchecked");
    check(rsp_q.size() == 0, "no response left unchecked");
    check(snoop_q.size() == 0, "no snoop left unchecked");
    check(update_q.size() == 0, "no table update left unchecked");
    check(kick_q.size() == 0, "no kick left unchecked");
    $display("cycles %0d", cycle);
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("watchdog at cycle %0d: done %0d, broadcasts %0d, grants %0d, idle %0b", cycle,
             done_count, bcast_q.size(), data_q.size(), idle);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
