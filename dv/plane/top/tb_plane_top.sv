// =============================================================================
// tb_plane_top.sv : eight bridges of one plane with links and mesh agents
// =============================================================================

module tb_plane_top #(
  parameter int unsigned TC_LINES_INST = 4096,
  parameter int unsigned HF_LINES_INST = 4096
);

  import tsy_pkg::*;
  import plane_pkg::*;
  import tb_ctrl_pkg::hdr;
  import tb_ctrl_pkg::mget;
  import tb_ctrl_pkg::mput;

  `include "plane_agents.svh"

  localparam int unsigned MAX_LATENCY  = 64;
  localparam int unsigned NUM_LINKS    = NUM_SOCKETS * NUM_PORTS;
  localparam int unsigned HISTORY      = 12;
  localparam int unsigned LATENCY_GOAL = 24;
  localparam int unsigned SLOW_HOP     = 60;
  localparam int unsigned CONTENDED_LINES = 4;
  localparam int unsigned BOUND_POLL   = 64;
  localparam real         ESCALATION_GOAL = 1.0;
  localparam int unsigned QUIET_CYCLES = 2 * LATENCY_GOAL;
  localparam int unsigned SETTLE_LIMIT = 5000;

  // Requesters 3, 2, 2 and 1 hops from socket 0
  localparam int unsigned INFLIGHT_REQUESTERS [4] = '{7, 3, 5, 6};

  localparam int unsigned MRSP_W = $bits(tsy_mrsp_t);

  // Every socket has a bridge
  localparam int unsigned NUM_INST               = NUM_SOCKETS;
  localparam int unsigned INST_SOCKET [NUM_INST] = '{0, 1, 2, 3, 4, 5, 6, 7};

  function automatic int inst_of(int unsigned socket);
    return int'(socket);
  endfunction

  `include "plane_apb.svh"

  // ===========================================================================
  // Test settings and agents
  // ===========================================================================

  int unsigned     seed;
  string           test_name;
  int unsigned     operations;
  int unsigned     writers;
  int unsigned     clusters_used;
  int unsigned     lines_per_home;
  int unsigned     cache_lines;
  int unsigned     store_percent;
  int unsigned     idle_max;
  int unsigned     backpressure;
  int unsigned     hop_latency;
  int unsigned     local_latency;
  int unsigned     readers;
  int unsigned     window;
  longint unsigned watchdog;
  longint unsigned bound;
  longint unsigned table_lag;
  bit              directed;
  bit              early_traffic;
  bit              reset_checks;
  longint unsigned phase_start [3];

  plane_ref_model  ref_model;
  plane_mesh       meshes   [NUM_SOCKETS];
  plane_home       homes    [NUM_SOCKETS];
  plane_cluster    clusters [NUM_SOCKETS][NUM_CLUSTERS];
  logic [LINE_ADDR_W-1:0] footprint [$];

  // Packets between the sending and the receiving pins, and the last cycle
  // in which a packet or mesh flit crossed a bridge pin
  int              packets_on_links;
  longint unsigned last_activity;

  // ===========================================================================
  // CXS pins, per socket and port
  // ===========================================================================

  `include "plane_cxs_pins.svh"
  wire [NUM_PORTS-1:0]                    port_stalled    [NUM_SOCKETS];

  int unsigned fwd_latency [NUM_LINKS];
  int unsigned rev_latency [NUM_LINKS];
  int unsigned fault_req   [NUM_LINKS];
  int unsigned fault_count [NUM_LINKS];
  logic        mon_enable  [NUM_LINKS];

  // ===========================================================================
  // Eight bridges and their mesh ports
  // ===========================================================================

  virtual plane_mesh_if mesh_vif [NUM_SOCKETS];

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_socket
    plane_mesh_if mesh_if (
      .clk   (clk),
      .rst_n (rst_n)
    );

    initial begin
      mesh_vif[s] = mesh_if;
    end

    plane_bridge #(
      .TC_LINES_INST (TC_LINES_INST),
      .HF_LINES_INST (HF_LINES_INST)
    ) u_bridge (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .socket_id_i           (SOCKET_W'(s)),
      .irq_o                 (irq[s]),
      .mesh                  (mesh_if),
      .cxs_tx_valid_o        (tx_valid[s]),
      .cxs_tx_validchk_o     (tx_validchk[s]),
      .cxs_tx_data_o         (tx_data[s]),
      .cxs_tx_datachk_o      (tx_datachk[s]),
      .cxs_tx_cntl_o         (tx_cntl[s]),
      .cxs_tx_cntlchk_o      (tx_cntlchk[s]),
      .cxs_tx_crdgnt_i       (tx_crdgnt[s]),
      .cxs_tx_crdgntchk_i    (tx_crdgntchk[s]),
      .cxs_tx_crdrtn_o       (tx_crdrtn[s]),
      .cxs_tx_crdrtnchk_o    (tx_crdrtnchk[s]),
      .cxs_tx_activereq_o    (tx_activereq[s]),
      .cxs_tx_activereqchk_o (tx_activereqchk[s]),
      .cxs_tx_activeack_i    (tx_activeack[s]),
      .cxs_tx_activeackchk_i (tx_activeackchk[s]),
      .cxs_tx_deacthint_i    (tx_deacthint[s]),
      .cxs_rx_valid_i        (rx_valid[s]),
      .cxs_rx_validchk_i     (rx_validchk[s]),
      .cxs_rx_data_i         (rx_data[s]),
      .cxs_rx_datachk_i      (rx_datachk[s]),
      .cxs_rx_cntl_i         (rx_cntl[s]),
      .cxs_rx_cntlchk_i      (rx_cntlchk[s]),
      .cxs_rx_crdgnt_o       (rx_crdgnt[s]),
      .cxs_rx_crdgntchk_o    (rx_crdgntchk[s]),
      .cxs_rx_crdrtn_i       (rx_crdrtn[s]),
      .cxs_rx_crdrtnchk_i    (rx_crdrtnchk[s]),
      .cxs_rx_activereq_i    (rx_activereq[s]),
      .cxs_rx_activereqchk_i (rx_activereqchk[s]),
      .cxs_rx_activeack_o    (rx_activeack[s]),
      .cxs_rx_activeackchk_o (rx_activeackchk[s]),
      .cxs_rx_deacthint_o    (rx_deacthint[s]),
      .psel_i                (psel[s]),
      .penable_i             (penable[s]),
      .pwrite_i              (pwrite[s]),
      .paddr_i               (paddr[s]),
      .pwdata_i              (pwdata[s]),
      .pstrb_i               (pstrb[s]),
      .pready_o              (pready[s]),
      .prdata_o              (prdata[s]),
      .pslverr_o             (pslverr[s]),
      .tc_flip_i             (1'b0),
      .hf_flip_i             (1'b0),
      .tag_flip_bank_i       ('0),
      .tag_flip_set_i        ('0),
      .rx_flip_i             (1'b0),
      .rx_flip_port_i        ('0),
      .rx_flip_line_i        (1'b0),
      .flip_mask_i           ('0),
      .rx_flip_count_o       ()
    );

    // Mesh flits at the bridge pins
    always @(posedge clk) begin
      if (rst_n === 1'b1) begin
        if (ref_model != null) begin
          ref_model.order_answers(s, mesh_if.tx_valid[CH_RSP] === 1'b1,
                                  tsy_mrsp_t'(mesh_if.tx_flit[CH_RSP][MRSP_W-1:0]),
                                  mesh_if.tx_valid[CH_DAT] === 1'b1, tsy_mdat_t'(mesh_if.tx_flit[CH_DAT]));
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (mesh_if.rx_valid[ch] === 1'b1) begin
            mesh_event(s, ch, DIR_TO_BRIDGE, mesh_if.rx_flit[ch]);
            if (ch == CH_REQ) begin
              request_at_pins(s, mesh_if.rx_flit[ch]);
            end
          end
          if (mesh_if.tx_valid[ch] === 1'b1) begin
            mesh_event(s, ch, DIR_FROM_BRIDGE, mesh_if.tx_flit[ch]);
          end
        end
      end
    end

    // Every valid and credit output is low in reset
    always @(posedge clk) begin
      if (rst_n === 1'b0 && reset_checks) begin
        check(mesh_if.rx_crd[CH_REQ] === 1'b0 && mesh_if.rx_crd[CH_RSP] === 1'b0 &&
              mesh_if.rx_crd[CH_SNP] === 1'b0 && mesh_if.rx_crd[CH_DAT] === 1'b0 &&
              mesh_if.tx_valid[CH_REQ] === 1'b0 && mesh_if.tx_valid[CH_RSP] === 1'b0 &&
              mesh_if.tx_valid[CH_SNP] === 1'b0 && mesh_if.tx_valid[CH_DAT] === 1'b0, SRC_TB,
              $sformatf("socket %0d: mesh valid or credit high in reset", s));
        check(irq[s] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high in reset", s));
      end
    end
  end

  always @(posedge clk) begin
    if (ref_model != null) begin
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        if (port_stalled[s] != '0) begin
          ref_model.stalled_cycles[s]++;
        end
      end
    end
  end

  // ===========================================================================
  // One link model, monitor and packet tap per link direction
  // ===========================================================================

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_source
    for (genvar d = 0; d < NUM_PORTS; d++) begin : g_port
      localparam int unsigned K    = s * NUM_PORTS + d;
      localparam int unsigned N    = s ^ (1 << d);
      localparam int unsigned FROM = s;
      localparam int unsigned TO   = N;

      `include "plane_link.svh"

      cxs_monitor u_monitor (
        .clk_i             (clk),
        .link_i            (K),
        .tx_rst_ni         (rst_n),
        .rx_rst_ni         (rst_n),
        .enable_i          (mon_enable[K]),
        .tx_valid_i        (tx_valid[s][d]),
        .tx_validchk_i     (tx_validchk[s][d]),
        .tx_data_i         (tx_data[s][d]),
        .tx_datachk_i      (tx_datachk[s][d]),
        .tx_cntl_i         (tx_cntl[s][d]),
        .tx_cntlchk_i      (tx_cntlchk[s][d]),
        .tx_crdrtn_i       (tx_crdrtn[s][d]),
        .tx_crdrtnchk_i    (tx_crdrtnchk[s][d]),
        .tx_activereq_i    (tx_activereq[s][d]),
        .tx_activereqchk_i (tx_activereqchk[s][d]),
        .tx_crdgnt_i       (tx_crdgnt[s][d]),
        .tx_activeack_i    (tx_activeack[s][d]),
        .rx_valid_i        (rx_valid[N][d]),
        .rx_crdrtn_i       (rx_crdrtn[N][d]),
        .rx_activereq_i    (rx_activereq[N][d]),
        .rx_crdgnt_i       (rx_crdgnt[N][d]),
        .rx_crdgntchk_i    (rx_crdgntchk[N][d]),
        .rx_activeack_i    (rx_activeack[N][d]),
        .rx_activeackchk_i (rx_activeackchk[N][d]),
        .rx_deacthint_i    (rx_deacthint[N][d])
      );

      // A port out of RUN or without CXS credit holds back every response
      // of its socket, so such cycles do not count towards the response bound
      assign port_stalled[s][d] = !(tx_activereq[s][d] === 1'b1 && tx_activeack[s][d] === 1'b1) ||
                                  u_monitor.tx_credits == 0;

      // Packets leave at the sender's pins and arrive at the receiver's
      link_plane_pkg::flit_parser leaving;
      link_plane_pkg::flit_parser arriving;

      initial begin
        leaving  = new();
        arriving = new();
      end

      always @(posedge clk) begin
        if (rst_n !== 1'b1 || !tap_enable) begin
          leaving.clear();
          arriving.clear();
        end else begin
          if (tx_valid[s][d] === 1'b1) begin
            leaving.feed(tx_data[s][d], tsy_cxs_cntl_t'(tx_cntl[s][d]));
            while (leaving.done_q.size() != 0) begin
              observe(s, d, 1'b1, leaving.done_q.pop_front());
            end
            leaving.problems.delete();
          end
          if (rx_valid[N][d] === 1'b1) begin
            arriving.feed(rx_data[N][d], tsy_cxs_cntl_t'(rx_cntl[N][d]));
            while (arriving.done_q.size() != 0) begin
              observe(N, d, 1'b0, arriving.done_q.pop_front());
            end
            arriving.problems.delete();
          end
        end
      end
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function void configure();
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "remote_read";
    end
    void'($value$plusargs("trace=%h", trace_addr));
    early_traffic = $test$plusargs("early_traffic");
    rng_seed(seed);
    link_plane_pkg::rng_seed(seed);

    operations     = 10;
    writers        = NUM_CLUSTERS / CONTENDED_LINES;
    clusters_used  = 4;
    lines_per_home = 4;
    cache_lines    = 8;
    store_percent  = 30;
    idle_max       = 20;
    backpressure   = 0;
    hop_latency    = 0;
    local_latency  = 3;
    readers        = 12;
    window         = 1500;
    watchdog       = 40_000;
    bound          = 8000;
    table_lag      = 100;
    directed       = 0;

    // Eight bridges simulate slowly, so every test is kept to a few
    // thousand cycles and a hang is caught early
    case (test_name)
      "small", "random_init": ;
      "large": begin
        lines_per_home = 128;
        cache_lines    = 32;
        clusters_used  = 8;
      end
      "backpressure": begin
        backpressure  = 60;
        local_latency = 8;
        idle_max      = 5;
      end
      "reset": begin
        operations = 6;
      end
      "latency": begin
        hop_latency = 40;
        directed    = 1;
        watchdog    = 20_000;
      end
      "throughput", "throughput_evict": begin
        configure_throughput();
      end
      "link_up", "remote_read", "remote_write", "local_hit", "writeback", "home_snoop",
      "writeback_crossing", "engine_vs_home", "flag_spin": begin
        directed = 1;
        watchdog = 15_000;
      end
      "engine_cancel_race": begin
        watchdog = 40_000;
      end
      "failed_snoop_owner": begin
        watchdog = 20_000;
      end
      "persist_inflight": begin
        hop_latency = 40;
        directed    = 1;
        watchdog    = 20_000;
      end
      "persist_two_sockets", "persist_late_tokens", "persist_read_write", "persist_deact_queued",
      "persist_dr09", "persist_deferral": begin
        directed = 1;
        watchdog = 20_000;
      end
      "tc_evict", "tc_evict_persist", "hf_recall", "hf_recall_full", "hf_recall_persist", "hf_recall_race",
      "hf_recall_writeback", "wb_sink": begin
        configure_evict();
      end
      "contention": begin
        hop_latency   = 40;
        clusters_used = NUM_CLUSTERS;
        operations    = 2;
        idle_max      = 40;
        watchdog      = 40_000;
      end
      "escalation": begin
        hop_latency    = 40;
        lines_per_home = 32;
        cache_lines    = 32;
        operations     = 10;
        watchdog       = 40_000;
      end
      default: begin
        fail(SRC_TB, $sformatf("unknown test %s", test_name));
      end
    endcase

    // A directed test has no random traffic, so its final sweep is spread
    // over every cluster and does not queue on four
    if (directed) begin
      clusters_used = NUM_CLUSTERS;
    end

    void'($value$plusargs("ops=%d", operations));
    void'($value$plusargs("writers=%d", writers));
    void'($value$plusargs("clusters=%d", clusters_used));
    void'($value$plusargs("readers=%d", readers));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("latency=%d", hop_latency));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("bound=%d", bound));
    void'($value$plusargs("table_lag=%d", table_lag));
    if (clusters_used < 1 || clusters_used > NUM_CLUSTERS) begin
      clusters_used = NUM_CLUSTERS;
    end
  endfunction

  // The link model's shortest path is its one output register
  function void set_links();
    for (int k = 0; k < NUM_LINKS; k++) begin
      fwd_latency[k] = hop_latency > 0 ? hop_latency : 1;
      rev_latency[k] = hop_latency > 0 ? hop_latency : 1;
      fault_req[k]   = link_plane_pkg::FAULT_NONE;
      mon_enable[k]  = 1'b0;
    end

    // Responses of socket 2 reach socket 3 late
    if (test_name == "persist_late_tokens") begin
      fwd_latency[2 * NUM_PORTS] = SLOW_HOP;
    end
  endfunction

  function void plan_footprint();
    footprint.delete();
    if (throughput_test()) begin
      return;
    end
    if (test_name == "contention") begin
      for (int i = 0; i < CONTENDED_LINES; i++) begin
        footprint.push_back(make_addr(i * 2 + 1, 300 + i, 0));
      end
      return;
    end
    for (int h = 0; h < NUM_SOCKETS; h++) begin
      for (int i = 0; i < int'(lines_per_home); i++) begin
        footprint.push_back(make_addr(h, i * 13 + 5, 0));
      end
    end
  endfunction

  // Fresh agents and reference model, bound to the same mesh ports
  function void build();
    ref_model = new();
    ref_model.check_bound = 1;
    ref_model.wait_bound  = bound;
    ref_model.table_lag   = table_lag;
    ref_model.check_order = $test$plusargs("check_order");
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      meshes[s] = new(s, mesh_vif[s], ref_model);
      meshes[s].local_latency = local_latency;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        meshes[s].backpressure[ch] = backpressure;
      end
      homes[s] = new(s, meshes[s], ref_model);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c] = new(s, c, meshes[s], ref_model);
        clusters[s][c].capacity      = cache_lines;
        clusters[s][c].store_percent = store_percent;
        clusters[s][c].idle_max      = idle_max;
        clusters[s][c].footprint     = footprint;

        // Uniform traffic of remote lines only
        if (test_name == "escalation") begin
          clusters[s][c].footprint.delete();
          foreach (footprint[i]) begin
            if (home_of(footprint[i]) != s) begin
              clusters[s][c].footprint.push_back(footprint[i]);
            end
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Agents, traffic and drain
  // ===========================================================================

  `include "plane_traffic.svh"
  `include "plane_evict.svh"

  // The plane has settled once the reference model has, no packet is on a
  // link, the meshes and local homes are idle and no packet or mesh flit
  // has crossed a bridge pin for QUIET_CYCLES. The links are counted apart
  // from the tokens, because a request broadcast still on its way can draw
  // tokens from the home. What a bridge may then still hold is work between
  // two of its pins: a packet on its way through, which takes one traversal
  // (LATENCY_GOAL), or the home's memory writes of returned dirty lines,
  // which leave a few at a time with gaps of up to 22 cycles in
  // scb_engine_vs_home. QUIET_CYCLES is twice LATENCY_GOAL.
  function bit plane_quiet();
    if (packets_on_links != 0 || cycle - last_activity < QUIET_CYCLES || !ref_model.settled()) begin
      return 0;
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (meshes[s].local_queue.size() != 0) begin
        return 0;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (meshes[s].to_bridge[ch].size() != 0) begin
          return 0;
        end
      end
      foreach (homes[s].lines[a]) begin
        if (homes[s].lines[a].busy) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // A plane that does not settle within SETTLE_LIMIT fails the test here,
  // because later checks may pass on a half-finished state
  task drain_settle(string phase = "drain");
    longint unsigned start;
    start = cycle;
    while (!plane_quiet() && cycle - start < SETTLE_LIMIT) begin
      @(posedge clk);
    end
    check(plane_quiet(), SRC_TB, $sformatf("%s: the plane has not settled after %0d cycles", phase, SETTLE_LIMIT));
    $display("cycle %0d: %s settled in %0d cycles", cycle, phase, cycle - start);
  endtask

  // ===========================================================================
  // Packets, mesh flits and the history of each line
  // ===========================================================================

  string           line_history  [logic [LINE_ADDR_W-1:0]][$];
  string           mesh_history  [NUM_SOCKETS][$];
  longint unsigned requests_made [NUM_SOCKETS];
  longint unsigned packets_sent  [NUM_LINKS];

  // Read being timed: the cycle of each step, by name
  bit                     timing_on;
  logic [LINE_ADDR_W-1:0] timed_line;
  int unsigned            timed_requester;
  int unsigned            timed_home;
  int unsigned            timed_txn;
  longint unsigned        timing [string];

  function void mark(string name);
    if (!timing.exists(name)) begin
      timing[name] = cycle;
    end
  endfunction

  function void remember(logic [LINE_ADDR_W-1:0] addr, string event_text);
    line_history[addr].push_back($sformatf("cycle %0d: %s", cycle, event_text));
    if (line_history[addr].size() > HISTORY) begin
      void'(line_history[addr].pop_front());
    end
  endfunction

  function string packet_text(int unsigned socket, int unsigned port, bit outbound, tsy_hdr_t hdr);
    return $sformatf("%s socket %0d port %0d: opcode %0d cls %0d src %0d dst %0d tag %0d tokens %0d owner %0d dirty %0d data %0d",
                     outbound ? "sent by" : "arrived at", socket, port, hdr.opcode, hdr.cls, hdr.src,
                     hdr.dst, hdr.tag, hdr.tokens, hdr.owner, hdr.dirty, hdr.has_data);
  endfunction

  function void observe(int unsigned socket, int unsigned port, bit outbound, tsy_pkt_t pkt);
    tsy_hdr_t hdr;
    hdr = pkt.hdr;
    if (hdr.cls == CLS_LINK) begin
      return;
    end
    remember(hdr.addr, packet_text(socket, port, outbound, hdr));

    // A packet cut by ENDERROR is dropped by the receiver
    if (pkt.end_error) begin
      return;
    end
    ref_model.observe_packet(socket, port, outbound, pkt);
    log_tokens(socket, outbound, hdr);
    watch_owner_packet(socket, outbound, hdr);
    packets_on_links += outbound ? 1 : -1;
    last_activity     = cycle;

    if (outbound) begin
      packets_sent[socket * NUM_PORTS + port]++;
      if (port == 0 && int'(hdr.src) == int'(socket) && hdr.opcode inside {OP_GETS, OP_GETM}) begin
        requests_made[socket]++;
      end
    end

    if (timing_on && hdr.addr == timed_line) begin
      if (outbound && socket == timed_requester && hdr.opcode inside {OP_GETS, OP_GETM}) begin
        mark("request_out");
      end
      if (!outbound && socket == timed_home && hdr.opcode inside {OP_GETS, OP_GETM}) begin
        mark("request_in");
      end
      if (outbound && socket == timed_home && hdr.opcode == OP_TOKENS) begin
        mark("tokens_out");
      end
      if (!outbound && socket == timed_requester && hdr.opcode == OP_TOKENS) begin
        mark("tokens_in");
      end
    end
  endfunction

  function void mesh_event(int unsigned socket, int unsigned channel, mesh_dir_e dir, mflit_t flit);
    string                  text;
    logic [LINE_ADDR_W-1:0] addr;
    bit                     has_addr;
    has_addr      = 1'b0;
    last_activity = cycle;
    text = $sformatf("%s ch %0d src %0h tgt %0h txn %0d opcode %0d", dir == DIR_TO_BRIDGE ? "in " : "out",
                     channel, src_of(flit), tgt_of(flit), txn_of(flit), opcode_of(flit));
    if (channel inside {CH_REQ, CH_SNP}) begin
      addr     = flit[26 +: LINE_ADDR_W];
      has_addr = 1'b1;
      text     = $sformatf("%s addr %h", text, addr);
      remember(addr, $sformatf("socket %0d mesh %s", socket, text));
      watch_owner_snoop(socket, channel, dir, addr);
    end else begin
      text = $sformatf("%s state %0d dirty %0d", text, flit[26 +: 3], flit[29]);
    end
    mesh_history[socket].push_back($sformatf("cycle %0d: %s", cycle, text));
    if (mesh_history[socket].size() > 2 * HISTORY) begin
      void'(mesh_history[socket].pop_front());
    end

    if (timing_on) begin
      if (socket == timed_requester && dir == DIR_TO_BRIDGE && channel == CH_REQ && has_addr &&
          addr == timed_line) begin
        mark("mesh_in");
      end
      if (socket == timed_home && dir == DIR_FROM_BRIDGE && channel == CH_REQ && has_addr &&
          addr == timed_line && !timing.exists("read_out")) begin
        mark("read_out");
        timed_txn = txn_of(flit);
      end
      if (socket == timed_home && dir == DIR_TO_BRIDGE && channel == CH_DAT &&
          timing.exists("read_out") && txn_of(flit) == timed_txn && tgt_of(flit) == BRIDGE_NODE) begin
        mark("data_in");
      end
      if (socket == timed_requester && dir == DIR_FROM_BRIDGE && channel == CH_DAT &&
          timing.exists("tokens_in") && tgt_of(flit) < NUM_CLUSTERS) begin
        mark("mesh_out");
      end
    end
  endfunction

  // The line named by the first error, its packets and the mesh flits around it
  function void report_failure();
    logic [LINE_ADDR_W-1:0] addr;
    int                     at;
    $display("FAILURE CASE test %s seed %0d cycle %0d: %s", test_name, seed, first_error_cycle,
             first_error);
    at = -1;
    for (int i = 0; i + 5 <= first_error.len(); i++) begin
      if (first_error.substr(i, i + 4) == "line ") begin
        at = i + 5;
        break;
      end
    end
    if (at >= 0 && $sscanf(first_error.substr(at, first_error.len() - 1), "%h", addr) == 1) begin
      $display("  line %h, home socket %0d, last packets and flits:", addr, home_of(addr));
      if (line_history.exists(addr)) begin
        for (int i = 0; i < line_history[addr].size(); i++) begin
          $display("    %s", line_history[addr][i]);
        end
      end
    end
    if (at < 0 && footprint.size() <= 4) begin
      foreach (footprint[f]) begin
        if (line_history.exists(footprint[f])) begin
          $display("  line %h, home socket %0d, last packets and flits:", footprint[f], home_of(footprint[f]));
          for (int i = 0; i < line_history[footprint[f]].size(); i++) begin
            $display("    %s", line_history[footprint[f]][i]);
          end
        end
      end
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      $display("  socket %0d last mesh flits:", s);
      for (int i = 0; i < mesh_history[s].size(); i++) begin
        $display("    %s", mesh_history[s][i]);
      end
    end
  endfunction

  // ===========================================================================
  // Register reset values and bring-up
  // ===========================================================================

  // Reset values of the registers this testbench relies on
  task automatic check_reset_values(int unsigned s);
    int unsigned config_value;
    config_value = mput(0, hdr("CONFIG_SOCKET_MASK"), s);
    config_value = mput(config_value, hdr("CONFIG_PLANE_MASK"), 0);
    config_value = mput(config_value, hdr("CONFIG_TC_LINES_LOG2_MASK"), $clog2(TC_LINES_INST));
    config_value = mput(config_value, hdr("CONFIG_HF_LINES_LOG2_MASK"), $clog2(HF_LINES_INST));
    reg_expect(s, "ID", hdr("ID_OFFSET"), '1, hdr("ID_RESET"));
    reg_expect(s, "CONFIG", hdr("CONFIG_OFFSET"), '1, config_value);
    reg_expect(s, "MESH_NODE", hdr("MESH_NODE_OFFSET"), '1, hdr("MESH_NODE_RESET"));
    reg_expect(s, "DOMAIN_CTL", hdr("DOMAIN_CTL_OFFSET"), '1, hdr("DOMAIN_CTL_RESET"));
    reg_expect(s, "DOMAIN_STATUS", hdr("DOMAIN_STATUS_OFFSET"), '1, hdr("DOMAIN_STATUS_RESET"));
    reg_expect(s, "REQ_TIMEOUT", hdr("REQ_TIMEOUT_OFFSET"), '1, hdr("REQ_TIMEOUT_RESET"));
    reg_expect(s, "TC_WAY_LIMIT", hdr("TC_WAY_LIMIT_OFFSET"), '1, hdr("TC_WAY_LIMIT_RESET"));
    reg_expect(s, "LINK_CFG", hdr("LINK_CFG_OFFSET"), '1, hdr("LINK_CFG_RESET"));
    reg_expect(s, "DEACT_TIMEOUT", hdr("DEACT_TIMEOUT_OFFSET"), '1, hdr("DEACT_TIMEOUT_RESET"));
    reg_expect(s, "ERR0_STATUS", hdr("ERR0_STATUS_OFFSET"), '1, hdr("ERR_STATUS_RESET"));
    reg_expect(s, "IRQ_STATUS", hdr("IRQ_STATUS_OFFSET"), '1, hdr("IRQ_STATUS_RESET"));
    for (int d = 0; d < NUM_PORTS; d++) begin
      reg_expect(s, $sformatf("LINK_CTL[%0d]", d), hdr("LINK_CTL_OFFSET", d), '1, hdr("LINK_CTL_RESET"));
      reg_expect(s, $sformatf("LINK_STATUS[%0d]", d), hdr("LINK_STATUS_OFFSET", d), '1,
                 hdr("LINK_STATUS_RESET"));
    end
  endtask

  // Monitors check the links from the first activation on
  task bring_up_plane(); /*verilator no_inline_task*/
    for (int k = 0; k < NUM_LINKS; k++) begin
      mon_enable[k] = 1'b1;
    end
    bring_up('1);
  endtask

  // ===========================================================================
  // Directed tests of the top
  // ===========================================================================

  // A cluster request before the domain join is refused and recorded
  task automatic refused_before_join(int unsigned s);
    logic [LINE_ADDR_W-1:0] addr;
    answer_board            answers;
    mailbox #(mesh_msg)     inbox;
    mesh_msg                msg;
    tsy_mrsp_t              rsp;
    int unsigned            txn;
    int unsigned            waited;
    int unsigned            status;
    addr = make_addr((s + 1) % NUM_SOCKETS, 900 + s, 0);
    txn  = 250;
    meshes[s].send(CH_REQ, req_flit(NUM_CLUSTERS - 1, BRIDGE_NODE, txn, MREQ_READ_SHARED, addr));
    answers = clusters[s][NUM_CLUSTERS-1].answers;
    inbox   = answers.box(answers.key(BRIDGE_NODE, txn, ANS_COMPLETION));
    waited  = 0;
    msg     = null;
    while (waited < 500) begin
      if (inbox.try_get(msg)) begin
        break;
      end
      @(posedge clk);
      waited++;
    end
    check(msg != null, SRC_TB, $sformatf("socket %0d: request before the join not answered", s));
    if (msg == null) begin
      return;
    end
    rsp = tsy_mrsp_t'(msg.flit[MRSP_W-1:0]);
    check(msg.channel == CH_RSP && rsp.opcode == MRSP_ERROR, SRC_TB,
          $sformatf("socket %0d: request before the join answered on channel %0d with opcode %0d",
                    s, msg.channel, rsp.opcode));
    repeat (4) @(posedge clk);
    #1;
    reg_read(s, hdr("ERR0_STATUS_OFFSET"), status);
    check(mget(status, hdr("ERR_STATUS_VALID_MASK")) == 1 && mget(status, hdr("ERR_STATUS_CODE_MASK")) == 'h12,
          SRC_TB, $sformatf("socket %0d: ERR0_STATUS %h after a request before the join", s, status));
    reg_expect(s, "ERR0_ADDR_LO", hdr("ERR0_ADDR_LO_OFFSET"), '1, addr[31:0]);
    reg_expect(s, "ERR0_ADDR_HI", hdr("ERR0_ADDR_HI_OFFSET"), hdr("ERR_ADDR_HI_ADDR_MASK"),
               32'(addr[LINE_ADDR_W-1:32]));
    reg_write(s, hdr("ERR0_STATUS_OFFSET"), hdr("ERR_STATUS_VALID_MASK"));
    reg_expect(s, "ERR0_STATUS after clearing", hdr("ERR0_STATUS_OFFSET"), hdr("ERR_STATUS_VALID_MASK"), 0);
    check(irq[s] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high with interrupts disabled", s));
    ref_model.request_open[s][NUM_CLUSTERS-1] = 0;
  endtask

  task automatic start_refusal(int unsigned s);
    fork
      refused_before_join(s);
    join_none
  endtask

  task automatic start_reset_checks(int unsigned s);
    fork
      check_reset_values(s);
    join_none
  endtask

  task check_link_status_up(); /*verilator no_inline_task*/
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        int unsigned status;
        reg_read(s, hdr("LINK_STATUS_OFFSET", d), status);
        check(mget(status, hdr("LINK_STATUS_LINK_ACK_MASK")) == 1 &&
              mget(status, hdr("LINK_STATUS_LINK_DOWN_MASK")) == 0 &&
              mget(status, hdr("LINK_STATUS_TX_STATE_MASK")) == hdr("CXS_RUN") &&
              mget(status, hdr("LINK_STATUS_RX_STATE_MASK")) == hdr("CXS_RUN"), SRC_TB,
              $sformatf("socket %0d port %0d: LINK_STATUS %h after the join", s, d, status));
      end
      reg_expect(s, "LINK_CTL after the join", hdr("LINK_CTL_OFFSET", 0), '1,
                 hdr("LINK_CTL_LINK_EN_MASK") | hdr("LINK_CTL_LINK_REQ_MASK") | hdr("LINK_CTL_LINK_UP_MASK"));
    end
  endtask

  // Steps of the tests that exist only here
  function void plan_top_scenario();
    logic [LINE_ADDR_W-1:0] line;
    case (test_name)
      "link_up": begin
        add_step(0, 1, 0, STEP_LOAD, make_addr(0, 100, 0));
      end

      // Later accesses at the writer's socket are served without a request
      "local_hit": begin
        line = make_addr(5, 120, 0);
        add_step(0, 2, 0, STEP_STORE, line);
        next_phase();
        add_step(0, 2, 1, STEP_LOAD, line);
        next_phase();
        add_step(0, 2, 2, STEP_STORE, line);
        next_phase();
        add_step(0, 2, 3, STEP_LOAD, line);
        next_phase();
        add_step(0, 2, 0, STEP_LOAD, line);
      end

      // Dirty write-back, clean evict, shared copies leaving one by one and
      // the responsible copy leaving before a shared one
      "writeback": begin
        add_step(0, 2, 0, STEP_STORE, make_addr(5, 130, 0));
        add_step(0, 2, 1, STEP_LOAD,  make_addr(6, 131, 0));
        add_step(0, 2, 2, STEP_LOAD,  make_addr(7, 132, 0));
        add_step(0, 2, 4, STEP_STORE, make_addr(4, 133, 0));
        next_phase();
        add_step(0, 2, 3, STEP_LOAD,  make_addr(7, 132, 0));
        add_step(0, 2, 5, STEP_LOAD,  make_addr(4, 133, 0));
        next_phase();
        add_step(0, 2, 0, STEP_EVICT, make_addr(5, 130, 0));
        add_step(0, 2, 1, STEP_EVICT, make_addr(6, 131, 0));
        add_step(0, 2, 2, STEP_EVICT, make_addr(7, 132, 0));
        add_step(0, 2, 4, STEP_EVICT, make_addr(4, 133, 0));
        next_phase();
        add_step(0, 2, 3, STEP_EVICT, make_addr(7, 132, 0));
        add_step(0, 2, 5, STEP_EVICT, make_addr(4, 133, 0));
      end

      // Home snoops with the tokens away and with all of them at home
      "home_snoop": begin
        line = make_addr(0, 140, 0);
        add_step(0, 3, 0, STEP_STORE, line);
        add_step(0, 0, 8, STEP_STORE, make_addr(0, 141, 0));
        next_phase();
        add_step(0, 0, 5, STEP_LOAD, line);
        add_step(0, 0, 9, STEP_LOAD, make_addr(0, 141, 0));
        next_phase();
        add_step(0, 0, 6, STEP_STORE, line);
        next_phase();
        add_step(0, 3, 0, STEP_LOAD, line);
        next_phase();
        add_step(0, 0, 7, STEP_LOAD, line);
      end

      default: ;
    endcase
  endfunction

  task check_top_scenario(); /*verilator no_inline_task*/
    case (test_name)
      "local_hit": begin
        check(requests_made[2] == 1, SRC_TB,
              $sformatf("local hit: socket 2 broadcast %0d requests, expected 1", requests_made[2]));
        check(ref_model.held_by(make_addr(5, 120, 0), 2) == NUM_TOKENS, SRC_TB,
              $sformatf("local hit: socket 2 holds %0d tokens", ref_model.held_by(make_addr(5, 120, 0), 2)));
      end
      "writeback": begin
        logic [LINE_ADDR_W-1:0] lines [4];
        lines = '{make_addr(5, 130, 0), make_addr(6, 131, 0), make_addr(7, 132, 0), make_addr(4, 133, 0)};
        drain_settle();
        foreach (lines[i]) begin
          check(ref_model.held_by(lines[i], 2) == 0 && ref_model.held_by(lines[i], home_of(lines[i])) == NUM_TOKENS,
                SRC_TB, $sformatf("write-back: line %h has %0d tokens at socket 2 and %0d at home",
                                  lines[i], ref_model.held_by(lines[i], 2),
                                  ref_model.held_by(lines[i], home_of(lines[i]))));
        end
      end
      "home_snoop": begin
        check(ref_model.cover_count["cp_home_unique"] > 0, SRC_TB, "home snoop: no unique answer");
        check(ref_model.cover_count["cp_home_shared"] + ref_model.cover_count["cp_home_data"] > 0, SRC_TB,
              "home snoop: no shared answer");
      end

      // DR-10: the readers escalate and read persistently
      "flag_spin": begin
        check(ref_model.escalations > 0, SRC_TB, "flag spin: no request escalated");
        expect_cover("cp_persistent_read");
      end
      default: ;
    endcase
  endtask

  // One remote read at a time, each bridge traversal timed at the pins
  task run_latency(); /*verilator no_inline_task*/
    longint unsigned worst [4];
    longint unsigned total [4];
    string           names [4];
    int unsigned     reads;
    names = '{"requester, mesh to link", "home, link to mesh", "home, mesh to link",
              "requester, link to mesh"};
    for (int i = 0; i < 4; i++) begin
      worst[i] = 0;
      total[i] = 0;
    end
    reads = 4;
    for (int n = 0; n < int'(reads); n++) begin
      longint unsigned step [4];
      timed_requester = 1 + n % 3;
      timed_home      = 0;
      timed_line      = make_addr(timed_home, 200 + n, 0);
      timing.delete();
      timing_on = 1'b1;
      footprint.push_back(timed_line);
      clusters[timed_requester][n % NUM_CLUSTERS].load(timed_line);
      timing_on = 1'b0;
      if (!(timing.exists("mesh_in") && timing.exists("request_out") && timing.exists("request_in") &&
            timing.exists("read_out") && timing.exists("data_in") && timing.exists("tokens_out") &&
            timing.exists("tokens_in") && timing.exists("mesh_out"))) begin
        fail(SRC_TB, $sformatf("latency: read %0d of line %h missed a step (%0d seen)", n, timed_line,
                               timing.num()));
        continue;
      end
      step[0] = timing["request_out"] - timing["mesh_in"];
      step[1] = timing["read_out"] - timing["request_in"];
      step[2] = timing["tokens_out"] - timing["data_in"];
      step[3] = timing["mesh_out"] - timing["tokens_in"];
      $display("latency: read %0d from socket %0d: %0d, %0d, %0d, %0d cycles, %0d in all", n,
               timed_requester, step[0], step[1], step[2], step[3], timing["mesh_out"] - timing["mesh_in"]);
      for (int i = 0; i < 4; i++) begin
        worst[i]  = step[i] > worst[i] ? step[i] : worst[i];
        total[i] += step[i];
      end
      clusters[timed_requester][n % NUM_CLUSTERS].evict(timed_line);
      drain_settle();
    end
    for (int i = 0; i < 4; i++) begin
      $display("latency: %s: mean %0d.%0d, worst %0d cycles (make test TESTS=^scb_latency$)", names[i],
               total[i] / reads, (total[i] * 10 / reads) % 10, worst[i]);
      check(worst[i] <= LATENCY_GOAL, SRC_TB,
            $sformatf("latency: %s takes %0d cycles, target %0d", names[i], worst[i], LATENCY_GOAL));
    end
  endtask

  `include "plane_throughput.svh"
  `include "plane_race.svh"

  // ===========================================================================
  // Reset of the whole plane
  // ===========================================================================

  // Agents and traffic run as children of one process, so a reset can stop
  // all of them at once
  task automatic run_world();
    start_agents();
    wait (0);
  endtask

  // An access in the first cycle after reset completes without a wait state
  task automatic first_access(int unsigned s);
    int unsigned value;
    reg_read(s, hdr("ID_OFFSET"), value);
    check(value == hdr("ID_RESET") && apb_waits[s] == 0, SRC_TB,
          $sformatf("socket %0d: ID reads %h with %0d wait states in the first cycle after reset", s, value,
                    apb_waits[s]));
  endtask

  // A home snoop sent with the first snoop credit is held until the arrays
  // are cleared, then finds every token home
  task automatic first_home_snoop(int unsigned s);
    logic [LINE_W-1:0] data;
    bit                granted;
    bit                with_data;
    homes[s].snoop_bridge(make_addr(s, 960 + s, 0), 1'b1, granted, with_data, data);
    check(granted && !with_data, SRC_TB,
          $sformatf("socket %0d: home snoop after reset answered with grant %0d, data %0d", s, granted, with_data));
  endtask

  task automatic start_first_access(int unsigned s);
    fork
      first_access(s);
      first_home_snoop(s);
    join_none
  endtask

  // Asserted at a falling edge, so the quiet-output check of the next rising
  // edge never races the assertion itself
  task reset_plane(); /*verilator no_inline_task*/
    @(negedge clk);
    rst_n      = 1'b0;
    link_clear = 1'b1;
    tap_enable = 1'b0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      mon_enable[k] = 1'b0;
    end
    // The stopped mesh agents leave their last flit and credit on the pins
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      apb_idle(s);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        mesh_vif[s].rx_valid[ch] = 1'b0;
        mesh_vif[s].rx_flit[ch]  = '0;
        mesh_vif[s].tx_crd[ch]   = 1'b0;
      end
    end
    packets_on_links = 0;
    repeat (10) @(posedge clk);
  endtask

  // Releases reset at a falling edge, with an APB setup phase on every
  // socket in the first cycle after it
  task release_reset(bit access_at_once); /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b1;
    if (access_at_once) begin
      fork
        begin
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            start_first_access(s);
          end
          wait fork;
        end
      join
    end else begin
      @(posedge clk);
      #1;
    end
    link_clear = 1'b0;
  endtask

  // Credits come back one a cycle from the first cycle after reset
  task check_mesh_credits();
    repeat (MESH_CREDITS + 4) @(posedge clk);
    #1;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        check(meshes[s].rx_credits[ch] == int'(MESH_CREDITS), SRC_TB,
              $sformatf("socket %0d: %0d credits on receive channel %0d after reset", s,
                        meshes[s].rx_credits[ch], ch));
      end
    end
  endtask

  // Link-up and join follow the credit check, or with +early_traffic run
  // beside it, so that traffic starts MESH_CREDITS + 4 cycles sooner
  task start_plane(); /*verilator no_inline_task*/
    if (early_traffic) begin
      fork
        check_mesh_credits();
        bring_up_plane();
      join
    end else begin
      check_mesh_credits();
      bring_up_plane();
    end
  endtask

  // ===========================================================================
  // Persistent requests
  // ===========================================================================

  // A cluster request's wait is counted from the bridge's pins
  function void request_at_pins(int unsigned s, mflit_t flit);
    tsy_mreq_t req;
    req = tsy_mreq_t'(flit[$bits(tsy_mreq_t)-1:0]);
    if (req.src < NUM_CLUSTERS && !(req.opcode inside {MREQ_WRITE_BACK, MREQ_EVICT})) begin
      ref_model.request_entered(s, req.src, req.addr);
    end
    ref_model.order_arrival(s, req);
  endfunction

  // Shorter timeouts, stalled clusters and slow homes that make requests
  // escalate
  task setup_persist_scenario(); /*verilator no_inline_task*/
    case (test_name)
      "persist_inflight": begin
        foreach (INFLIGHT_REQUESTERS[i]) begin
          set_timeout(INFLIGHT_REQUESTERS[i], 120);
        end
      end
      "persist_two_sockets", "persist_deact_queued": begin
        set_timeout(2, 60);
        set_timeout(3, 60);
      end
      "persist_late_tokens": begin
        set_timeout(3, 40);
      end
      "persist_read_write": begin
        set_timeout(5, 60);
        set_timeout(6, 60);
        clusters[4][0].snoop_delay = 400;
      end
      "persist_dr09": begin
        set_timeout(2, 60);
        set_timeout(5, 60);
        clusters[3][0].snoop_delay = 500;
      end
      "persist_deferral": begin
        set_timeout(1, 200);
        set_timeout(6, 200);
      end
      default: ;
    endcase
  endtask

  function void plan_persist_scenario();
    logic [LINE_ADDR_W-1:0] line;
    case (test_name)
      // Requests from one to three hops away time out before their first
      // response arrives
      "persist_inflight": begin
        foreach (INFLIGHT_REQUESTERS[i]) begin
          add_step(0, INFLIGHT_REQUESTERS[i], 0, i < 2 ? STEP_LOAD : STEP_STORE, make_addr(0, 400 + i, 0));
        end
      end

      // Socket 3's second writer joins behind its first
      "persist_two_sockets": begin
        line = make_addr(6, 410, 0);
        add_step(0,  2, 0, STEP_STORE, line);
        add_step(0,  3, 0, STEP_STORE, line);
        add_step(10, 3, 1, STEP_STORE, line);
        add_line_plan(line, "/ L4 L6");
      end

      // Socket 2 answers socket 3 over the slow link
      "persist_late_tokens": begin
        add_line_plan(make_addr(4, 420, 0), "S2 / L3 / L5");
      end

      "persist_read_write": begin
        add_line_plan(make_addr(1, 430, 0), "S4 / L5 S6 / L1");
      end

      // Writers join while their socket's request is active
      "persist_deact_queued": begin
        line = make_addr(7, 440, 0);
        for (int c = 0; c < 8; c++) begin
          add_step(c * 25,     2, c, STEP_STORE, line);
          add_step(c * 25 + 5, 3, c, STEP_STORE, line);
        end
        next_phase();
        add_step(0, 0, 0, STEP_LOAD, line);
      end

      "persist_dr09": begin
        add_line_plan(make_addr(5, 450, 0), "S3 / S2 S5 / L6");
      end

      // Sockets 1 and 6 each hold a token when both write
      "persist_deferral": begin
        add_line_plan(make_addr(3, 460, 0), "L6 / L1 / S1 S6 / L0");
      end

      default: ;
    endcase
  endfunction

  function int unsigned pacts_of(logic [LINE_ADDR_W-1:0] line, int unsigned s, int write);
    plane_line entry;
    entry = ref_model.line_of(line);
    if (write < 0) begin
      return entry.pacts[s][0] + entry.pacts[s][1];
    end
    return entry.pacts[s][write];
  endfunction

  function void expect_escalation(logic [LINE_ADDR_W-1:0] line, int unsigned s, int write);
    check(pacts_of(line, s, write) > 0, SRC_TB,
          $sformatf("line %h: socket %0d sent no OP_PACT%s for the line", line, s,
                    write < 0 ? "" : (write != 0 ? " for a write" : " for a read")));
  endfunction

  function void expect_cover(string name);
    check(ref_model.cover_count[name] > 0, SRC_TB, $sformatf("%s: scenario not reached (%s never hit)",
                                                             test_name, name));
  endfunction

  // What each scenario must have shown, after the drain
  task check_persist_scenario(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] line;
    longint unsigned        escalations;
    case (test_name)
      "persist_inflight": begin
        escalations = 0;
        foreach (INFLIGHT_REQUESTERS[i]) begin
          escalations += pacts_of(make_addr(0, 400 + i, 0), INFLIGHT_REQUESTERS[i], -1);
        end
        check(escalations > 0, SRC_TB, "persist_inflight: no request escalated");
        expect_cover("cp_tokens_to_persistent");
      end
      "persist_two_sockets": begin
        line = make_addr(6, 410, 0);
        expect_escalation(line, 2, 1);
        expect_escalation(line, 3, 1);
        expect_cover("cp_persistent_two_active");
        check(clusters[3][1].stores == 1, SRC_TB,
              $sformatf("persist_two_sockets: the second writer of socket 3 made %0d stores", clusters[3][1].stores));
      end
      "persist_late_tokens": begin
        expect_cover("cp_late_response");
      end
      "persist_read_write": begin
        line = make_addr(1, 430, 0);
        expect_escalation(line, 5, 0);
        expect_escalation(line, 6, 1);
      end
      "persist_deact_queued": begin
        line = make_addr(7, 440, 0);
        check(pacts_of(line, 2, -1) + pacts_of(line, 3, -1) > 0, SRC_TB,
              "persist_deact_queued: neither socket escalated");
        expect_cover("cp_queued_at_deact");
        for (int c = 0; c < 8; c++) begin
          check(clusters[2][c].stores == 1 && clusters[3][c].stores == 1, SRC_TB,
                $sformatf("persist_deact_queued: cluster %0d stored %0d times at socket 2 and %0d at socket 3",
                          c, clusters[2][c].stores, clusters[3][c].stores));
        end
      end
      "persist_dr09": begin
        line = make_addr(5, 450, 0);
        expect_escalation(line, 2, 1);
        expect_escalation(line, 5, 1);
        check(homes[5].retries > 0, SRC_TB, "persist_dr09: the home snoop at socket 5 was never retried");
        check(clusters[2][0].stores == 1 && clusters[5][0].stores == 1, SRC_TB,
              "persist_dr09: a writer did not store");
      end
      "persist_deferral": begin
        line = make_addr(3, 460, 0);
        expect_escalation(line, 1, 1);
        expect_escalation(line, 6, 1);
        expect_cover("cp_split_at_escalation");
      end
      default: ;
    endcase
  endtask

  // Every socket's clusters write the four lines, four writers a line
  // unless +writers takes fewer
  task automatic writer(int unsigned s, int unsigned c);
    logic [LINE_ADDR_W-1:0] line;
    line = footprint[c / (NUM_CLUSTERS / CONTENDED_LINES)];
    for (int n = 0; n < int'(operations) && c % (NUM_CLUSTERS / CONTENDED_LINES) < writers; n++) begin
      clusters[s][c].store(line);
      clusters[s][c].idle(rand_range(0, idle_max));
    end
    clusters[s][c].busy = 0;
  endtask

  task automatic start_writer(int unsigned s, int unsigned c);
    fork
      writer(s, c);
    join_none
  endtask

  task run_contention(); /*verilator no_inline_task*/
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c].busy = 1;
        start_writer(s, c);
      end
    end
    while (clusters_busy_all()) begin
      @(posedge clk);
    end
  endtask

  function void report_contention();
    $display("contention: longest wait %0d cycles against the target of at most %0d, %0d escalations, 8 sockets x %0d writers a line on %0d lines, 40-cycle hops, 80-cycle memory (make test TESTS=^scb_contention$)",
             ref_model.longest_wait, bound, ref_model.escalations, writers, CONTENDED_LINES);
    check(ref_model.longest_wait <= bound, SRC_TB,
          $sformatf("contention: longest wait %0d cycles, target %0d", ref_model.longest_wait, bound));
  endfunction

  function void report_escalation();
    longint unsigned requests;
    real             share;
    requests = 0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      requests += ref_model.completed_bridge[s];
    end
    share = requests == 0 ? 100.0 : 100.0 * real'(ref_model.escalations) / real'(requests);
    $display("escalation: %0d of %0d remote requests escalated, %0.2f%% against the target of under %0.0f%%, 40-cycle hops, 80-cycle memory (make test TESTS=^scb_escalation$)",
             ref_model.escalations, requests, share, ESCALATION_GOAL);
    check(requests > 0 && share < ESCALATION_GOAL, SRC_TB,
          $sformatf("escalation: %0.2f%% of %0d requests escalated, target under %0.0f%%", share, requests,
                    ESCALATION_GOAL));
  endfunction

  // A cluster request that waits past the bound fails the test at once
  initial begin
    int unsigned     socket;
    int unsigned     cluster;
    longint unsigned oldest;
    #2;
    forever begin
      repeat (BOUND_POLL) @(posedge clk);
      if (ref_model != null && ref_model.check_bound && tap_enable && error_count == 0) begin
        oldest = ref_model.oldest_open(socket, cluster);
        if (oldest > ref_model.wait_bound) begin
          fail(SRC_REF, $sformatf("line %h: socket %0d cluster %0d has waited %0d cycles, over the bound of %0d",
                                  ref_model.request_addr[socket][cluster], socket, cluster, oldest,
                                  ref_model.wait_bound));
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            homes[s].report();
          end
          finish_test("bound");
        end
      end
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  // A run that asked for the order check and checked no answer fails
  function void report_order();
    if (!ref_model.check_order) begin
      return;
    end
    $display("order: %0d answers checked against arrival order, %0d earlier requests answered in the same cycle (not checked), %0d requests refused, %0d still open",
             ref_model.order_checked, ref_model.order_same_cycle, ref_model.order_refused, ref_model.order_open());
    check(ref_model.order_checked > 0, SRC_TB, "order: no answer of a cluster request was checked");
  endfunction

  task automatic finish_test(string reason); /*verilator no_inline_task*/
    longint unsigned loads;
    longint unsigned stores;
    longint unsigned snoops;
    longint unsigned retries;
    int unsigned     link_errors;
    agent_totals(loads, stores, snoops, retries);
    link_errors = link_plane_pkg::error_count;
    $display("test %s seed %0d: %0d cycles, %0d loads, %0d stores, %0d cluster snoops, %0d home retries, %0d packets, %0d escalations, longest wait %0d",
             test_name, seed, cycle, loads, stores, snoops, retries, ref_model.packets_seen,
             ref_model.escalations, ref_model.longest_wait);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      $display("socket %0d: %0d cluster requests completed (%0d through the bridge), %0d escalations", s,
               ref_model.completed[s], ref_model.completed_bridge[s], ref_model.escalated[s]);
    end
    ref_model.report_cover("tb_plane_top");
    report_order();
    if (error_count != 0) begin
      report_failure();
    end
    if (error_count == 0 && link_errors == 0 && check_count > 0) begin
      $display("TEST PASSED checks=%0d", check_count + link_plane_pkg::check_count);
    end else begin
      $display("TEST FAILED errors=%0d link errors=%0d checks=%0d %s", error_count, link_errors,
               check_count, reason);
    end
    $finish;
  endtask

  initial begin
    // Settings are read at the first nanosecond
    #2;
    while (cycle < watchdog) begin
      @(posedge clk);
    end
    fail(SRC_TB, $sformatf("watchdog: %0d cycles", watchdog));
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      homes[s].report();
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (clusters[s][c].busy) begin
          $display("socket %0d cluster %0d still busy", s, c);
        end
      end
    end
    finish_test("watchdog");
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task run_test_body(); /*verilator no_inline_task*/
    if (throughput_test()) begin
      run_throughput();
    end else if (test_name == "engine_cancel_race") begin
      run_engine_race();
    end else if (test_name == "failed_snoop_owner") begin
      run_failed_snoop_owner();
    end else if (test_name == "latency") begin
      run_latency();
    end else if (test_name == "contention") begin
      run_contention();
    end else if (directed) begin
      setup_persist_scenario();
      setup_evict_scenario();
      plan_scenario();
      plan_top_scenario();
      plan_persist_scenario();
      plan_evict_scenario();
      fork
        run_scenario();
        run_evict_side();
      join
      check_top_scenario();
      check_evict_scenario();
    end else begin
      run_traffic();
    end

    // Stalled clusters answer the drain at once
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c].snoop_delay = 0;
      end
    end
  endtask

  // Each OP_PACT of a miss slot is one request made persistent
  task automatic check_escalation_counter(int unsigned s);
    int unsigned value;
    reg_read(s, hdr("CNT_ESCALATIONS_OFFSET"), value);
    check(value == ref_model.escalated[s], SRC_TB,
          $sformatf("socket %0d: CNT_ESCALATIONS reads %0d, %0d OP_PACT of a miss slot sent", s, value,
                    ref_model.escalated[s]));
  endtask

  task automatic start_escalation_check(int unsigned s);
    fork
      check_escalation_counter(s);
    join_none
  endtask

  task check_escalation_counters(); /*verilator no_inline_task*/
    fork
      begin
        for (int s = 0; s < NUM_SOCKETS; s++) begin
          start_escalation_check(s);
        end
        wait fork;
      end
    join
  endtask

  // Credit returns to the bridges that the meshes held back during the
  // test's traffic. The bring-up is left out, because every channel starts
  // with all of its credits owed.
  longint unsigned held_in_traffic;

  function longint unsigned credits_held();
    longint unsigned held;
    held = 0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      held += meshes[s].credits_held;
    end
    return held;
  endfunction

  // Random traffic crossed every bridge, and under backpressure the meshes
  // held credits back from them
  function void check_traffic();
    if (!(test_name inside {"small", "random_init", "large", "backpressure", "reset"})) begin
      return;
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      check(ref_model.completed_bridge[s] > 0, SRC_TB,
            $sformatf("%s: no cluster request of socket %0d completed through its bridge", test_name, s));
    end
    if (backpressure > 0) begin
      $display("backpressure: %0d credit returns held back during the traffic", held_in_traffic);
      check(held_in_traffic > 0, SRC_TB, "backpressure: no credit return was held back during the traffic");
    end
  endfunction

  task check_after_drain(); /*verilator no_inline_task*/
    check_traffic();
    check_escalation_counters();
    check_recall_counters();
    check_memory();
    check_persist_scenario();
    if (test_name == "contention") begin
      report_contention();
    end
    if (test_name == "escalation") begin
      report_escalation();
    end
  endtask

  initial begin
    cycle        = 0;
    rst_n        = 1'b1;
    link_clear   = 1'b1;
    tap_enable   = 1'b0;
    reset_checks = 1'b1;
    timing_on    = 1'b0;
    stop_readers = 1'b0;
    readers_active = 0;
    window_on    = 1'b0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      apb_idle(s);
      requests_made[s] = 0;
    end
    foreach (packets_sent[k]) begin
      packets_sent[k] = 0;
    end
    packets_on_links = 0;
    last_activity    = 0;
    held_in_traffic  = 0;

    // The interface handles are taken in the generate loop at time zero.
    // Reset then falls, so that it is an edge even from a random start of 0.
    #1;
    rst_n = 1'b0;
    configure();
    set_links();
    plan_footprint();
    build();
    fork
      run_world();
    join_none
    repeat (10) @(posedge clk);
    release_reset(test_name == "reset");

    if (test_name == "link_up") begin
      fork
        begin
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            start_reset_checks(s);
          end
          wait fork;
        end
      join
      fork
        begin
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            start_refusal(s);
          end
          wait fork;
        end
      join
      bring_up_plane();
      check_link_status_up();
    end else begin
      start_plane();
    end

    // Mid-traffic reset: stop every agent, reset the plane, start again
    if (test_name == "reset") begin
      fork
        run_traffic();
      join_none
      repeat (rand_range(300, 800)) @(posedge clk);
      check(clusters_busy(), SRC_TB, "reset: the traffic ended before the reset");
      disable fork;
      $display("reset of the plane at cycle %0d", cycle);
      reset_plane();
      build();
      fork
        run_world();
      join_none
      foreach (requests_made[s]) begin
        requests_made[s] = 0;
      end
      line_history.delete();
      release_reset(1'b1);
      start_plane();
    end

    phase_start[0]  = cycle;
    held_in_traffic = credits_held();
    run_test_body();
    held_in_traffic = credits_held() - held_in_traffic;
    phase_start[1]  = cycle;
    drain();
    phase_start[2] = cycle;
    check_after_drain();
    $display("cycles: %0d bring-up, %0d test, %0d drain, %0d final checks", phase_start[0],
             phase_start[1] - phase_start[0], phase_start[2] - phase_start[1], cycle - phase_start[2]);
    finish_test("");
  end

endmodule
