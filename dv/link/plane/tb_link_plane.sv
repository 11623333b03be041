// =============================================================================
// tb_link_plane.sv : eight link agents as a 3-cube plane
// =============================================================================

module tb_link_plane;

  import tsy_pkg::*;
  import link_plane_pkg::*;

  localparam int unsigned MAX_LATENCY    = 64;
  localparam int unsigned WATCHDOG       = 400000;
  localparam int unsigned UP_TIMEOUT     = 4000;
  localparam int unsigned DEACT_CYCLES   = 600;
  localparam int unsigned CRD_IDLE       = 8;
  localparam int unsigned REQ_STARVE     = 4;
  localparam int unsigned PACKING_GOAL   = 56;
  localparam int unsigned COUNTER_SETTLE = 200;
  localparam int unsigned IDLE_SETTLE    = 400;
  localparam int unsigned READ_COUNT_W   = 40;
  localparam real         LINK_RATE_GOAL = 0.78;
  localparam int unsigned FLOOD_QUIET    = 100;
  localparam int unsigned FLOOD_LIMIT    = 800;

  // Every socket has an agent
  localparam int unsigned NUM_INST = NUM_SOCKETS;

  // ===========================================================================
  // Clock, reset and agent control
  // ===========================================================================

  logic                             clk;
  logic [NUM_SOCKETS-1:0]           rst_n;
  logic                             link_clear;

  logic [NUM_PORTS-1:0]             link_en         [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             link_req        [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             link_up         [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             link_deact_hint [NUM_SOCKETS];
  logic [DEACT_TIMEOUT_W-1:0]       deact_timeout;
  logic [7:0]                       crd_idle;
  logic [7:0]                       req_starve;

  logic [NUM_PORTS-1:0]             link_ack        [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             link_down       [NUM_SOCKETS];
  tsy_cxs_state_e [NUM_PORTS-1:0]   tx_state        [NUM_SOCKETS];
  tsy_cxs_state_e [NUM_PORTS-1:0]   rx_state        [NUM_SOCKETS];
  tsy_link_err_t [NUM_PORTS-1:0]    err             [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             stat_flit       [NUM_SOCKETS];
  logic [NUM_PORTS-1:0][6:0]        stat_byte_count [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             stat_crd_stall  [NUM_SOCKETS];
  logic [NUM_PORTS-1:0]             peer_deact_hint [NUM_SOCKETS];

  logic [NUM_CLS-1:0]               inj_valid       [NUM_SOCKETS];
  logic [NUM_CLS-1:0]               inj_ready       [NUM_SOCKETS];
  tsy_pkt_t [NUM_CLS-1:0]           inj_pkt         [NUM_SOCKETS];
  logic [NUM_CQ-1:0]                dlv_valid       [NUM_SOCKETS];
  logic [NUM_CQ-1:0]                dlv_ready       [NUM_SOCKETS];
  tsy_pkt_t [NUM_CQ-1:0]            dlv_pkt         [NUM_SOCKETS];
  logic [NUM_LANES-1:0]             dlv2_valid      [NUM_SOCKETS];
  logic [NUM_LANES-1:0]             dlv2_ready      [NUM_SOCKETS];
  tsy_pkt_t [NUM_LANES-1:0]         dlv2_pkt        [NUM_SOCKETS];
  logic                             staged_idle     [NUM_SOCKETS];

  // Header reads of each receive buffer since its reset, probed inside the agent
  logic [NUM_PORTS-1:0][READ_COUNT_W-1:0] hdr_reads  [NUM_SOCKETS];

  // ===========================================================================
  // CXS pins, per socket and port
  // ===========================================================================

  `include "plane_cxs_pins.svh"

  // ===========================================================================
  // Test controls
  // ===========================================================================

  int unsigned     fwd_latency    [NUM_LINKS];
  int unsigned     rev_latency    [NUM_LINKS];
  int unsigned     fault_req      [NUM_LINKS];
  int unsigned     fault_count    [NUM_LINKS];
  logic            mon_enable     [NUM_LINKS];

  tsy_pkt_t        inj_q          [NUM_SOCKETS][NUM_CLS][$];
  int unsigned     inject_percent [NUM_SOCKETS];
  bit              inject_hold    [NUM_SOCKETS];
  int unsigned     ready_percent  [NUM_SOCKETS][NUM_CQ];
  tsy_link_err_t   err_allow      [NUM_SOCKETS][NUM_PORTS];
  tsy_link_err_t   err_seen       [NUM_SOCKETS][NUM_PORTS];
  int unsigned     err_data_hits  [NUM_SOCKETS][NUM_PORTS];
  int unsigned     err_cntl_hits  [NUM_SOCKETS][NUM_PORTS];
  int unsigned     err_end_hits   [NUM_SOCKETS][NUM_PORTS];

  // Loop bounds held in variables keep the simulator from unrolling every
  // loop of the test sequence, which multiplies its build time.
  int unsigned     socket_count = NUM_SOCKETS;
  int unsigned     port_count   = NUM_PORTS;
  int unsigned     link_count   = NUM_LINKS;
  int unsigned     class_count  = NUM_CLS;
  int unsigned     queue_count  = NUM_CQ;
  int unsigned     lane_count   = NUM_LANES;

  int unsigned     seed;
  int unsigned     traffic_percent;
  string           test_name;
  bit              check_stats;
  int unsigned     excused_report;

  // ===========================================================================
  // The plane
  // ===========================================================================

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_socket
    link_plane_agent u_agent (
      .clk_i                 (clk),
      .rst_ni                (rst_n[s]),
      .socket_id_i           (SOCKET_W'(s)),
      .link_en_i             (link_en[s]),
      .link_req_i            (link_req[s]),
      .link_up_i             (link_up[s]),
      .link_deact_hint_i     (link_deact_hint[s]),
      .deact_timeout_i       (deact_timeout),
      .crd_idle_i            (crd_idle),
      .req_starve_i          (req_starve),
      .link_ack_o            (link_ack[s]),
      .link_down_o           (link_down[s]),
      .tx_state_o            (tx_state[s]),
      .rx_state_o            (rx_state[s]),
      .err_o                 (err[s]),
      .stat_flit_o           (stat_flit[s]),
      .stat_bytes_o          (stat_byte_count[s]),
      .stat_crd_stall_o      (stat_crd_stall[s]),
      .peer_deact_hint_o     (peer_deact_hint[s]),
      .inj_valid_i           (inj_valid[s]),
      .inj_ready_o           (inj_ready[s]),
      .inj_pkt_i             (inj_pkt[s]),
      .dlv_valid_o           (dlv_valid[s]),
      .dlv_ready_i           (dlv_ready[s]),
      .dlv_pkt_o             (dlv_pkt[s]),
      .dlv_req2_valid_o      (dlv2_valid[s]),
      .dlv_req2_ready_i      (dlv2_ready[s]),
      .dlv_req2_pkt_o        (dlv2_pkt[s]),
      .staged_idle_o         (staged_idle[s]),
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
      .hdr_reads_o           (hdr_reads[s])
    );

    // Local ports follow the valid and ready rules
    for (genvar c = 0; c < NUM_CQ; c++) begin : g_queue
      logic     valid;
      logic     ready;
      tsy_pkt_t pkt;
      logic     held_q;
      tsy_pkt_t held_pkt_q;

      assign valid = dlv_valid[s][c];
      assign ready = dlv_ready[s][c];
      assign pkt   = dlv_pkt[s][c];

      // The simulator can evaluate a |=> antecedent on signals local to this
      // block with another queue's copy, so the previous cycle is registered here.
      always @(posedge clk or negedge rst_n[s]) begin
        if (!rst_n[s]) begin
          held_q <= 1'b0;
        end else begin
          held_q     <= valid && !ready;
          held_pkt_q <= pkt;
        end
      end

      a_dlv_hold: assert property (@(posedge clk) disable iff (!rst_n[s])
        held_q |-> valid && pkt === held_pkt_q)
        else fail($sformatf("socket %0d: delivery %0d dropped or changed before it was taken", s, c));
    end

    // Second sinks of the request lanes
    for (genvar q = 0; q < NUM_LANES; q++) begin : g_lane
      logic     valid;
      logic     ready;
      tsy_pkt_t pkt;
      logic     held_q;
      tsy_pkt_t held_pkt_q;

      assign valid = dlv2_valid[s][q];
      assign ready = dlv2_ready[s][q];
      assign pkt   = dlv2_pkt[s][q];

      always @(posedge clk or negedge rst_n[s]) begin
        if (!rst_n[s]) begin
          held_q <= 1'b0;
        end else begin
          held_q     <= valid && !ready;
          held_pkt_q <= pkt;
        end
      end

      a_dlv2_hold: assert property (@(posedge clk) disable iff (!rst_n[s])
        held_q |-> valid && pkt === held_pkt_q)
        else fail($sformatf("socket %0d: second delivery %0d dropped or changed before it was taken", s, q));
    end

    a_quiet_in_reset: assert property (@(posedge clk)
      !rst_n[s] |-> inj_ready[s] == '0 && dlv_valid[s] == '0 && dlv2_valid[s] == '0)
      else fail($sformatf("socket %0d: ready or valid high in reset", s));
  end

  // One model and one monitor per direction of every link
  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_source
    for (genvar d = 0; d < NUM_PORTS; d++) begin : g_port
      localparam int unsigned K    = s * NUM_PORTS + d;
      localparam int unsigned N    = s ^ (1 << d);
      localparam int unsigned FROM = s;
      localparam int unsigned TO   = N;

      `include "plane_link.svh"

      cxs_monitor u_monitor (
        .clk_i            (clk),
        .link_i           (K),
        .tx_rst_ni        (rst_n[s]),
        .rx_rst_ni        (rst_n[N]),
        .enable_i         (mon_enable[K]),
        .tx_valid_i       (tx_valid[s][d]),
        .tx_validchk_i    (tx_validchk[s][d]),
        .tx_data_i        (tx_data[s][d]),
        .tx_datachk_i     (tx_datachk[s][d]),
        .tx_cntl_i        (tx_cntl[s][d]),
        .tx_cntlchk_i     (tx_cntlchk[s][d]),
        .tx_crdrtn_i      (tx_crdrtn[s][d]),
        .tx_crdrtnchk_i   (tx_crdrtnchk[s][d]),
        .tx_activereq_i   (tx_activereq[s][d]),
        .tx_activereqchk_i(tx_activereqchk[s][d]),
        .tx_crdgnt_i      (tx_crdgnt[s][d]),
        .tx_activeack_i   (tx_activeack[s][d]),
        .rx_valid_i       (rx_valid[N][d]),
        .rx_crdrtn_i      (rx_crdrtn[N][d]),
        .rx_activereq_i   (rx_activereq[N][d]),
        .rx_crdgnt_i      (rx_crdgnt[N][d]),
        .rx_crdgntchk_i   (rx_crdgntchk[N][d]),
        .rx_activeack_i   (rx_activeack[N][d]),
        .rx_activeackchk_i(rx_activeackchk[N][d]),
        .rx_deacthint_i   (rx_deacthint[N][d])
      );
    end
  end

  // ===========================================================================
  // Clock and background processes
  // ===========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
  end

  // Local injection
  always @(posedge clk) begin
    bit accepted;
    for (int s = 0; s < socket_count; s++) begin
      if (rst_n[s] === 1'b1) begin
        for (int c = 0; c < class_count; c++) begin
          accepted = inj_valid[s][c] && inj_ready[s][c];
          if (accepted) begin
            sb.injected(s, c, inj_pkt[s][c]);
          end
          if (!inj_valid[s][c] || accepted) begin
            if (inj_q[s][c].size() != 0 && !inject_hold[s] && chance(inject_percent[s])) begin
              inj_valid[s][c] <= 1'b1;
              inj_pkt[s][c]   <= inj_q[s][c].pop_front();
            end else begin
              inj_valid[s][c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Local sinks with backpressure
  always @(posedge clk) begin
    for (int s = 0; s < socket_count; s++) begin
      for (int c = 0; c < queue_count; c++) begin
        if (rst_n[s] === 1'b1 && dlv_valid[s][c] === 1'b1 && dlv_ready[s][c]) begin
          sb.delivered(s, c, dlv_pkt[s][c]);
        end
        dlv_ready[s][c] <= chance(ready_percent[s][c]);
      end
      for (int q = 0; q < lane_count; q++) begin
        if (rst_n[s] === 1'b1 && dlv2_valid[s][q] === 1'b1 && dlv2_ready[s][q]) begin
          sb.delivered(s, q, dlv2_pkt[s][q]);
        end
        dlv2_ready[s][q] <= chance(ready_percent[s][q]);
      end
    end
  end

  // Cycles in which the watched link sent a flit
  bit              watching;
  int unsigned     watch_socket;
  int unsigned     watch_port;
  longint unsigned watch_cycles[$];

  always @(posedge clk) begin
    if (watching && tx_valid[watch_socket][watch_port] === 1'b1) begin
      watch_cycles.push_back(cycle);
    end
  end

  // Error pulses and flit counters
  always @(posedge clk) begin
    tsy_link_err_t pulse;
    int unsigned   k;
    for (int s = 0; s < socket_count; s++) begin
      for (int d = 0; d < port_count; d++) begin
        k = link_index(s, d);
        if (rst_n[s] === 1'b1) begin
          pulse = err[s][d];
          if ($isunknown(pulse)) begin
            fail($sformatf("socket %0d port %0d: error output unknown", s, d));
          end else if (pulse != '0) begin
            err_seen[s][d] |= pulse;
            err_data_hits[s][d] += int'(pulse.data_parity);
            err_cntl_hits[s][d] += int'(pulse.cntl_parity);
            err_end_hits[s][d] += int'(pulse.end_error);
            if ((pulse & ~err_allow[s][d]) != '0) begin
              fail($sformatf("socket %0d port %0d: error %b", s, d, pulse));
            end
          end
          if (stat_flit[s][d] === 1'b1) begin
            stat_flits[k]++;
            stat_bytes[k] += longint'(stat_byte_count[s][d]);
          end
        end
      end
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail($sformatf("watchdog: %0d cycles", WATCHDOG));
    $display("TEST FAILED watchdog errors=%0d checks=%0d", error_count, check_count);
    $finish;
  end

  // ===========================================================================
  // Software and traffic steps
  // ===========================================================================

  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic int unsigned reverse_link(int unsigned k);
    return link_index(link_sink(k), link_port(k));
  endfunction

  function automatic link_mask_t socket_links(int unsigned socket);
    link_mask_t mask;
    mask = '0;
    for (int unsigned d = 0; d < port_count; d++) begin
      mask[link_index(socket, d)] = 1'b1;
      mask[reverse_link(link_index(socket, d))] = 1'b1;
    end
    return mask;
  endfunction

  task automatic set_latency(input int unsigned low, input int unsigned high); /*verilator no_inline_task*/
    for (int k = 0; k < link_count; k++) begin
      fwd_latency[k] = rand_range(low, high);
      rev_latency[k] = rand_range(low, high);
    end
  endtask

  function automatic int unsigned max_latency();
    int unsigned most;
    most = 1;
    for (int k = 0; k < link_count; k++) begin
      most = (fwd_latency[k] > most) ? fwd_latency[k] : most;
      most = (rev_latency[k] > most) ? rev_latency[k] : most;
    end
    return most;
  endfunction

  // Software link-up on both ends of every link in the mask
  task automatic bring_up(input link_mask_t links); /*verilator no_inline_task*/
    link_mask_t  both;
    int unsigned waited;
    bit          all_up;
    both = links;
    for (int k = 0; k < link_count; k++) begin
      if (links[k]) begin
        both[reverse_link(k)] = 1'b1;
      end
    end

    for (int k = 0; k < link_count; k++) begin
      if (both[k]) begin
        if (link_down[link_source(k)][link_port(k)] !== 1'b1 ||
            link_ack[link_source(k)][link_port(k)] !== 1'b0) begin
          fail($sformatf("socket %0d port %0d: link_down %b link_ack %b before link-up",
                         link_source(k), link_port(k),
                         link_down[link_source(k)][link_port(k)],
                         link_ack[link_source(k)][link_port(k)]));
        end
        link_en[link_source(k)][link_port(k)] = 1'b1;
        mon_enable[k] = 1'b1;
      end
    end
    step(4);
    for (int k = 0; k < link_count; k++) begin
      if (both[k]) begin
        link_req[link_source(k)][link_port(k)] = 1'b1;
      end
    end

    waited = 0;
    do begin
      step();
      waited++;
      all_up = 1'b1;
      for (int k = 0; k < link_count; k++) begin
        if (both[k] && !(link_ack[link_source(k)][link_port(k)] === 1'b1 &&
                         link_down[link_source(k)][link_port(k)] === 1'b0)) begin
          all_up = 1'b0;
        end
      end
    end while (!all_up && waited < UP_TIMEOUT);

    if (!all_up) begin
      for (int k = 0; k < link_count; k++) begin
        if (both[k]) begin
          fail($sformatf("socket %0d port %0d: no link-up after %0d cycles (ack %b down %b tx %s rx %s)",
                         link_source(k), link_port(k), waited,
                         link_ack[link_source(k)][link_port(k)],
                         link_down[link_source(k)][link_port(k)],
                         tx_state[link_source(k)][link_port(k)].name(),
                         rx_state[link_source(k)][link_port(k)].name()));
        end
      end
    end else begin
      passed_check();
    end

    for (int k = 0; k < link_count; k++) begin
      if (both[k]) begin
        link_up[link_source(k)][link_port(k)] = 1'b1;
      end
    end
    step(2);
  endtask

  // Software link-down of one link: enable cleared on both ends
  task automatic take_down(input int unsigned k); /*verilator no_inline_task*/
    int unsigned r;
    r = reverse_link(k);
    mon_enable[k] = 1'b0;
    mon_enable[r] = 1'b0;
    link_up[link_source(k)][link_port(k)]  = 1'b0;
    link_up[link_source(r)][link_port(r)]  = 1'b0;
    link_req[link_source(k)][link_port(k)] = 1'b0;
    link_req[link_source(r)][link_port(r)] = 1'b0;
    link_en[link_source(k)][link_port(k)]  = 1'b0;
    link_en[link_source(r)][link_port(r)]  = 1'b0;
  endtask

  // Random traffic of one socket, scaled by the run's traffic share
  function automatic void queue_random(int unsigned socket, int unsigned count, int unsigned line_percent);
    tsy_pkt_t pkt;
    count = (count * traffic_percent + 99) / 100;
    for (int unsigned i = 0; i < count; i++) begin
      pkt = sb.random_packet(socket, line_percent);
      inj_q[socket][pkt.hdr.cls].push_back(pkt);
    end
  endfunction

  // Responses and writebacks over one link only
  function automatic void queue_hop(int unsigned k, int unsigned count, int unsigned line_percent);
    for (int unsigned i = 0; i < count; i++) begin
      queue_packet(link_source(k), sb.make_packet(link_source(k), i[0] ? CLS_WB : CLS_RSP,
                                                  chance(line_percent), link_sink(k)));
    end
  endfunction

  function automatic void queue_packet(int unsigned socket, tsy_pkt_t pkt);
    inj_q[socket][pkt.hdr.cls].push_back(pkt);
  endfunction

  function automatic bit queues_empty();
    for (int s = 0; s < socket_count; s++) begin
      for (int c = 0; c < class_count; c++) begin
        if (inj_q[s][c].size() != 0 || inj_valid[s][c] !== 1'b0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic void set_ready(int unsigned percent);
    for (int s = 0; s < socket_count; s++) begin
      for (int c = 0; c < queue_count; c++) begin
        ready_percent[s][c] = percent;
      end
    end
  endfunction

  function automatic void set_inject(int unsigned percent);
    for (int s = 0; s < socket_count; s++) begin
      inject_percent[s] = percent;
    end
  endfunction

  function automatic void hold_all(bit hold);
    for (int s = 0; s < socket_count; s++) begin
      inject_hold[s] = hold;
    end
  endfunction

  function automatic bit all_staged_idle();
    for (int s = 0; s < socket_count; s++) begin
      if (staged_idle[s] !== 1'b1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every queued packet injected and every owed delivery made
  task automatic drain(input int unsigned timeout, input string what); /*verilator no_inline_task*/
    int unsigned waited;
    waited = 0;
    while (!(queues_empty() && sb.pending == 0) && waited < timeout) begin
      step();
      waited++;
    end
    if (!(queues_empty() && sb.pending == 0)) begin
      fail($sformatf("%s: not drained after %0d cycles, %0d deliveries owed", what, timeout, sb.pending));
    end else begin
      passed_check();
    end
    step(4 * max_latency() + 50);

    // Nothing is left staged once every delivery is made. Credit returns can
    // still be on their way out, so the agents get a short time to settle.
    for (int unsigned waited = 0; waited < IDLE_SETTLE && !all_staged_idle(); waited++) begin
      step();
    end
    for (int s = 0; s < socket_count; s++) begin
      if (staged_idle[s] !== 1'b1) begin
        fail($sformatf("%s: socket %0d still reports a staged packet", what, s));
      end else begin
        passed_check();
      end
    end
  endtask

  // Change the sink backpressure every period until the queues are empty
  task automatic random_backpressure(input int unsigned period); /*verilator no_inline_task*/
    int unsigned levels [4] = '{100, 80, 40, 10};
    while (!queues_empty()) begin
      for (int s = 0; s < socket_count; s++) begin
        for (int c = 0; c < queue_count; c++) begin
          ready_percent[s][c] = levels[rand32() % 4];
        end
      end
      step(period);
    end
    set_ready(100);
  endtask

  task automatic request_fault(input int unsigned k, input int unsigned kind,
                               input int unsigned timeout, output bit done); /*verilator no_inline_task*/
    int unsigned count_before;
    int unsigned waited;
    count_before       = fault_count[k];
    fault_req[k] = kind;
    waited       = 0;
    while (fault_count[k] == count_before && waited < timeout) begin
      step();
      waited++;
    end
    fault_req[k] = FAULT_NONE;
    done = (fault_count[k] != count_before);
    step();
  endtask

  // Packets per class and link since the snapshot, for failure reports
  longint unsigned class_mark   [NUM_LINKS][NUM_CLS];
  longint unsigned control_mark [NUM_LINKS];

  function automatic void snapshot_links();
    for (int k = 0; k < link_count; k++) begin
      control_mark[k] = link_control[k];
      for (int c = 0; c < class_count; c++) begin
        class_mark[k][c] = link_class[k][c];
      end
    end
  endfunction

  function automatic void report_links();
    for (int k = 0; k < link_count; k++) begin
      $display("  link %0d->%0d port %0d: req %0d per %0d rsp %0d wb %0d link-control %0d since cycle mark",
               link_source(k), link_sink(k), link_port(k),
               link_class[k][CLS_REQ] - class_mark[k][CLS_REQ],
               link_class[k][CLS_PER] - class_mark[k][CLS_PER],
               link_class[k][CLS_RSP] - class_mark[k][CLS_RSP],
               link_class[k][CLS_WB] - class_mark[k][CLS_WB],
               link_control[k] - control_mark[k]);
    end
  endfunction

  function automatic void check_links_running();
    for (int s = 0; s < socket_count; s++) begin
      for (int d = 0; d < port_count; d++) begin
        if (tx_state[s][d] != CXS_RUN || rx_state[s][d] != CXS_RUN ||
            link_ack[s][d] !== 1'b1 || link_down[s][d] !== 1'b0) begin
          fail($sformatf("socket %0d port %0d: link not running at the end (tx %s rx %s ack %b down %b)",
                         s, d, tx_state[s][d].name(), rx_state[s][d].name(),
                         link_ack[s][d], link_down[s][d]));
        end else begin
          passed_check();
        end
      end
    end
  endfunction

  // Credit returns can keep a link busy after the drain, and a flit is counted
  // a cycle before it reaches the pins, so wait for a cycle with none in between.
  function automatic bit counters_match();
    for (int k = 0; k < link_count; k++) begin
      if (stat_flits[k] != link_flits[k] || stat_bytes[k] != link_bytes[k]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_counters(); /*verilator no_inline_task*/
    for (int unsigned waited = 0; waited < COUNTER_SETTLE && !counters_match(); waited++) begin
      step();
    end
    for (int k = 0; k < link_count; k++) begin
      if (stat_flits[k] != link_flits[k] || stat_bytes[k] != link_bytes[k]) begin
        fail($sformatf("socket %0d port %0d: counters show %0d flits, %0d bytes; link carried %0d flits, %0d bytes",
                       link_source(k), link_port(k), stat_flits[k], stat_bytes[k],
                       link_flits[k], link_bytes[k]));
      end else begin
        passed_check();
      end
    end
  endtask

  // A receive buffer reads each stored header once, however many copies
  // leave, so with no fault or reset its reads equal the packets that
  // crossed the link into it. Link-control packets are consumed unread.
  task automatic check_header_reads(); /*verilator no_inline_task*/
    int unsigned     sink;
    int unsigned     port;
    longint unsigned packets;
    longint unsigned reads;
    longint unsigned all_packets;
    longint unsigned all_reads;
    all_packets = 0;
    all_reads   = 0;
    for (int k = 0; k < link_count; k++) begin
      sink    = link_sink(k);
      port    = link_port(k);
      packets = 0;
      for (int c = 0; c < class_count; c++) begin
        packets += link_class[k][c];
      end
      reads = longint'(hdr_reads[sink][port]);
      all_packets += packets;
      all_reads   += reads;
      if (reads != packets) begin
        fail($sformatf("socket %0d port %0d: %0d header reads for %0d packets received",
                       sink, port, reads, packets));
      end else begin
        passed_check();
      end
    end
    $display("header reads: %0d for %0d packets on %0d links, %0.3f a link a cycle",
             all_reads, all_packets, link_count, real'(all_reads) / (real'(link_count) * cycle));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_smoke(); /*verilator no_inline_task*/
    tsy_pkt_t pkt;
    set_latency(2, 6);
    bring_up('1);
    for (int s = 0; s < socket_count; s++) begin
      for (int i = 0; i < 2; i++) begin
        queue_packet(s, sb.make_packet(s, CLS_REQ, 1'b0, sb.other_socket(s)));
        queue_packet(s, sb.make_packet(s, CLS_PER, 1'b0, sb.other_socket(s)));
        queue_packet(s, sb.make_packet(s, CLS_RSP, i[0], sb.other_socket(s)));
        queue_packet(s, sb.make_packet(s, CLS_WB, !i[0], sb.other_socket(s)));
      end
    end
    drain(20000, "smoke");
    check_stats = 1'b1;
  endtask

  task automatic test_random(); /*verilator no_inline_task*/
    int unsigned packets;
    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 400;
    end
    set_latency(1, 8);
    bring_up('1);
    for (int s = 0; s < socket_count; s++) begin
      inject_percent[s] = rand_range(30, 100);
      queue_random(s, packets, 50);
    end
    random_backpressure(200);
    drain(60000, "random");
    check_stats = 1'b1;
  endtask

  function automatic bit link_layer_mode();
    return $test$plusargs("link_layer");
  endfunction

  task automatic test_perf(); /*verilator no_inline_task*/
    int unsigned     packets;
    longint unsigned flits_before;
    longint unsigned bytes_before;
    longint unsigned flits;
    longint unsigned bytes;
    real             efficiency;
    tsy_pkt_t        pkt;
    int unsigned     id;
    int unsigned     first;
    int unsigned     second;
    longint          latency;
    longint          best;
    int unsigned     low;
    int unsigned     high;
    real             rate;

    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 400;
    end
    for (int k = 0; k < link_count; k++) begin
      fwd_latency[k] = 40;
      rev_latency[k] = 40;
    end
    bring_up('1);

    // 1:1 stream of 16- and 80-byte unicasts on socket 0 port 0
    first = link_index(0, 0);
    flits_before = link_flits[first];
    bytes_before = link_bytes[first];
    set_inject(100);
    watch_socket = 0;
    watch_port   = 0;
    watch_cycles.delete();
    watching     = 1'b1;
    for (int unsigned i = 0; i < packets; i++) begin
      queue_packet(0, sb.make_packet(0, (rand32() % 2) ? CLS_RSP : CLS_WB, i[0], 1));
    end
    drain(40 * packets + 20000, "stream");
    watching = 1'b0;

    // Flit rate over the middle of the stream, clear of its start and of the
    // credit returns after it. Only the link-layer mode can reach the goal,
    // because otherwise the 15 CXS credits cross the hop both ways.
    low  = watch_cycles.size() / 10;
    high = watch_cycles.size() * 9 / 10;
    if (high <= low + 1) begin
      fail($sformatf("stream: %0d flits, too few to measure a rate", watch_cycles.size()));
    end else begin
      rate = real'(high - low) / real'(watch_cycles[high] - watch_cycles[low]);
      $display("stream rate: %0.2f flits a cycle (goal %0.2f with +link_layer, link layer %s)",
               rate, LINK_RATE_GOAL, link_layer_mode() ? "on" : "off");
      if (!link_layer_mode()) begin
        $display("stream rate not checked: the goal holds only with +link_layer");
      end else if (rate < LINK_RATE_GOAL) begin
        fail($sformatf("stream rate %0.2f flits a cycle, below %0.2f", rate, LINK_RATE_GOAL));
      end else begin
        passed_check();
      end
    end
    flits = link_flits[first] - flits_before;
    bytes = link_bytes[first] - bytes_before;
    efficiency = (flits == 0) ? 0.0 : real'(bytes) / real'(flits);
    $display("packing efficiency: %0.2f bytes per valid flit (target %0d)", efficiency, PACKING_GOAL);
    $display("stream: %0d packets, %0d bytes in %0d flits", packets, bytes, flits);
    if (efficiency < real'(PACKING_GOAL)) begin
      fail($sformatf("packing efficiency %0.2f below %0d bytes per flit", efficiency, PACKING_GOAL));
    end else begin
      passed_check();
    end

    // Unloaded pass-through at socket 1, from port 0 pins to port 1 pins
    second = link_index(1, 1);
    for (int unsigned line = 0; line < 2; line++) begin
      best = -1;
      for (int i = 0; i < 2; i++) begin
        pkt = sb.make_packet(0, CLS_RSP, line[0], 3);
        id  = packet_id(pkt.hdr);
        queue_packet(0, pkt);
        drain(2000, "pass-through");
        if (sb.by_id.exists(id) && sb.by_id[id].seen_mask[first] && sb.by_id[id].seen_mask[second]) begin
          latency = longint'(sb.by_id[id].depart[second]) -
                    longint'(sb.by_id[id].depart[first] + fwd_latency[first]);
          best = (best < 0 || latency < best) ? latency : best;
        end
      end
      if (best < 0) begin
        fail("pass-through packets were not seen on both links");
      end else if (line == 0) begin
        $display("pass-through latency: %0d cycles (aim about 10)", best);
      end else begin
        $display("pass-through latency of an 80-byte packet: %0d cycles, header to header", best);
      end
    end
    check_stats = 1'b1;
  endtask

  function automatic string fault_name(input int unsigned kind);
    case (kind)
      FAULT_HDR:   return "header";
      FAULT_CNTL:  return "control";
      FAULT_VALID: return "VALIDCHK";
      default:     return "other";
    endcase
  endfunction

  // Link taken down by a header, control or VALIDCHK fault, then brought up
  // by software. An idle link carries no packet when the fault is armed.
  task automatic fault_link_down(input int unsigned kind, input bit busy = 1'b1); /*verilator no_inline_task*/
    int unsigned k;
    int unsigned r;
    int unsigned sink;
    int unsigned port;
    int unsigned waited;
    int unsigned excused;
    int unsigned cntl_before;
    bit          done;
    k    = rand32() % NUM_LINKS;
    r    = reverse_link(k);
    sink = link_sink(k);
    port = link_port(k);
    err_allow[sink][port]               = '1;
    err_allow[link_source(k)][port]     = '1;

    if (busy) begin
      for (int s = 0; s < socket_count; s++) begin
        queue_random(s, 150, 50);
      end
      step(rand_range(20, 200));

      // Packets for the link are queued just before the fault is armed, so
      // that the link still carries some when it is
      queue_hop(k, 40, 50);
    end
    cntl_before = err_cntl_hits[sink][port];
    request_fault(k, kind, 5000, done);
    hold_all(1'b1);
    if (!done) begin
      fail($sformatf("link %0d: %s fault found no flit to apply to", k, fault_name(kind)));
      hold_all(1'b0);
      return;
    end
    mon_enable[k] = 1'b0;
    mon_enable[r] = 1'b0;
    excused = sb.excuse_links((link_mask_t'(1) << k) | (link_mask_t'(1) << r));
    excused_report += excused;

    waited = 0;
    while (link_down[sink][port] !== 1'b1 && waited < 2000) begin
      step();
      waited++;
    end
    if (link_down[sink][port] !== 1'b1) begin
      fail($sformatf("socket %0d port %0d: link not down %0d cycles after a %s fault",
                     sink, port, waited, fault_name(kind)));
    end else if (kind == FAULT_HDR && !err_seen[sink][port].hdr_parity) begin
      fail($sformatf("socket %0d port %0d: header fault not recorded as hdr_parity", sink, port));
    end else if (kind != FAULT_HDR && !err_seen[sink][port].cntl_parity) begin
      fail($sformatf("socket %0d port %0d: %s fault not recorded as cntl_parity", sink, port,
                     fault_name(kind)));
    end else begin
      passed_check();
    end
    $display("cycle %0d: link %0d->%0d down after a %s fault, %0d deliveries at risk",
             cycle, link_source(k), sink, fault_name(kind), excused);

    // The link is down at both ends before software touches the enables
    waited = 0;
    while (!(link_ack[sink][port] === 1'b0 && link_ack[link_source(k)][port] === 1'b0) && waited < 1000) begin
      step();
      waited++;
    end
    if (link_ack[sink][port] !== 1'b0 || link_ack[link_source(k)][port] !== 1'b0) begin
      fail($sformatf("link %0d->%0d: link_ack %b at socket %0d and %b at socket %0d 1000 cycles after link-down (tx %s rx %s, tx %s rx %s)",
                     link_source(k), sink, link_ack[sink][port], sink,
                     link_ack[link_source(k)][port], link_source(k),
                     tx_state[sink][port].name(), rx_state[sink][port].name(),
                     tx_state[link_source(k)][port].name(), rx_state[link_source(k)][port].name()));
    end else begin
      passed_check();
    end
    step(100);

    // One corrupted flit or VALIDCHK is one error, whichever units see it
    if (kind != FAULT_HDR) begin
      if (err_cntl_hits[sink][port] - cntl_before != 1) begin
        fail($sformatf("socket %0d port %0d: one control fault reported %0d times", sink, port,
                       err_cntl_hits[sink][port] - cntl_before));
      end else begin
        passed_check();
      end
    end
    take_down(k);
    step(4 * max_latency() + 100);
    excused_report += sb.excuse_links((link_mask_t'(1) << k) | (link_mask_t'(1) << r));
    bring_up(link_mask_t'(1) << k);
    err_allow[sink][port]           = '0;
    err_allow[link_source(k)][port] = '0;
    hold_all(1'b0);
  endtask

  task automatic test_faults(); /*verilator no_inline_task*/
    int unsigned k;
    int unsigned flips;
    int unsigned flip_count;
    int unsigned ends;
    int unsigned done_ends;
    bit          done;

    if (!$value$plusargs("end_errors=%d", ends)) begin
      ends = 300;
    end
    if (!$value$plusargs("data_flips=%d", flip_count)) begin
      flip_count = 16;
    end
    set_latency(1, 6);
    bring_up('1);
    set_inject(100);

    // Data bit flips: delivered with poison
    for (int s = 0; s < socket_count; s++) begin
      for (int d = 0; d < port_count; d++) begin
        err_allow[s][d].data_parity = '1;
      end
    end
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 200, 80);
    end
    flips = 0;
    for (int i = 0; i < flip_count; i++) begin
      k = rand32() % NUM_LINKS;
      queue_hop(k, 10, 100);
      request_fault(k, FAULT_DATA, 3000, done);
      if (!done) begin
        fail($sformatf("link %0d: data fault found no line chunk", k));
      end
      flips += done;
      step(rand_range(0, 100));
    end
    drain(40000, "data faults");
    for (int s = 0; s < socket_count; s++) begin
      for (int d = 0; d < port_count; d++) begin
        k = reverse_link(link_index(s, d));
        if (err_data_hits[s][d] != sb.data_flip_count[k]) begin
          fail($sformatf("socket %0d port %0d: %0d data parity errors recorded, %0d flipped",
                         s, d, err_data_hits[s][d], sb.data_flip_count[k]));
        end else begin
          passed_check();
        end
      end
    end
    $display("data faults: %0d flips, %0d poisoned deliveries", flips, sb.poison_count);
    if (sb.poison_count != flips) begin
      fail($sformatf("%0d poisoned deliveries for %0d flips", sb.poison_count, flips));
    end

    // End errors on one link: packets lost, credits kept
    k = rand32() % NUM_LINKS;
    err_allow[link_sink(k)][link_port(k)].end_error = '1;
    done_ends = 0;
    for (int i = 0; i < ends; i++) begin
      if (inj_q[link_source(k)][CLS_RSP].size() < 10) begin
        for (int s = 0; s < socket_count; s++) begin
          queue_random(s, 10, 50);
        end
        queue_hop(k, 20, 50);
      end
      request_fault(k, FAULT_END, 3000, done);
      if (!done) begin
        fail($sformatf("link %0d: end error found no packet", k));
        break;
      end
      done_ends++;
    end
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 200, 50);
    end
    queue_hop(k, 200, 50);
    drain(60000, "end errors");
    $display("end errors: %0d on link %0d->%0d", done_ends, link_source(k), link_sink(k));
    if (err_end_hits[link_sink(k)][link_port(k)] != sb.end_error_count[k]) begin
      fail($sformatf("socket %0d port %0d: %0d end errors recorded, %0d sent",
                     link_sink(k), link_port(k), err_end_hits[link_sink(k)][link_port(k)],
                     sb.end_error_count[k]));
    end else begin
      passed_check();
    end

    // Header and control faults: link down and up again
    fault_link_down(FAULT_HDR);
    fault_link_down(FAULT_CNTL);
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 100, 50);
    end
    drain(40000, "after link faults");
    $display("link faults: %0d deliveries excused", excused_report);
  endtask

  // VALIDCHK flipped in a cycle without a flit, first on a quiet plane, then
  // on a link that carries packets
  task automatic test_valid_fault(); /*verilator no_inline_task*/
    set_latency(1, 6);
    bring_up('1);
    set_inject(100);
    step(200);
    fault_link_down(FAULT_VALID, 1'b0);
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 100, 50);
    end
    drain(40000, "after an idle VALIDCHK fault");
    fault_link_down(FAULT_VALID, 1'b1);
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 100, 50);
    end
    drain(40000, "after a VALIDCHK fault");
    $display("VALIDCHK faults: %0d deliveries excused", excused_report);
  endtask

  // A link faulted at one end and left down while the others carry traffic.
  // The far end halts after its own link error, and both ends must drop what
  // they would send on it instead of holding broadcasts on their other ports.
  task automatic test_peer_fault(); /*verilator no_inline_task*/
    int unsigned k;
    int unsigned r;
    int unsigned sink;
    int unsigned peer;
    int unsigned port;
    int unsigned waited;
    int unsigned excused;
    bit          done;

    set_latency(1, 6);
    bring_up('1);
    set_inject(100);
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 100, 50);
    end
    step(rand_range(50, 300));

    k    = rand32() % NUM_LINKS;
    r    = reverse_link(k);
    sink = link_sink(k);
    peer = link_source(k);
    port = link_port(k);
    err_allow[sink][port] = '1;
    err_allow[peer][port] = '1;
    queue_hop(k, 40, 50);
    request_fault(k, FAULT_HDR, 5000, done);
    if (!done) begin
      fail($sformatf("link %0d: header fault found no flit to apply to", k));
      return;
    end
    mon_enable[k] = 1'b0;
    mon_enable[r] = 1'b0;
    sb.dead_links = (link_mask_t'(1) << k) | (link_mask_t'(1) << r);
    excused       = sb.excuse_links(sb.dead_links);

    // The peer records its own link error and stays in STOP
    waited = 0;
    while (!((err_seen[peer][port].out_of_sequence || err_seen[peer][port].deact_timeout) &&
             tx_state[peer][port] == CXS_STOP && rx_state[peer][port] == CXS_STOP) &&
           waited < int'(DEACT_CYCLES) + 3000) begin
      step();
      waited++;
    end
    if (!(err_seen[peer][port].out_of_sequence || err_seen[peer][port].deact_timeout)) begin
      fail($sformatf("socket %0d port %0d: no link error at the peer of a faulted link (seen %b)",
                     peer, port, err_seen[peer][port]));
    end else if (tx_state[peer][port] != CXS_STOP || rx_state[peer][port] != CXS_STOP) begin
      fail($sformatf("socket %0d port %0d: peer of a faulted link not in STOP (tx %s rx %s)",
                     peer, port, tx_state[peer][port].name(), rx_state[peer][port].name()));
    end else begin
      passed_check();
    end
    $display("cycle %0d: link %0d->%0d faulted, peer error %b after %0d cycles, %0d deliveries at risk",
             cycle, peer, sink, err_seen[peer][port], waited, excused);

    // Traffic goes on without software touching the faulted link
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < socket_count; s++) begin
        queue_random(s, 200, 50);
      end
      drain(60000, "with a faulted link left down");
    end
    if (link_ack[sink][port] !== 1'b0 || link_ack[peer][port] !== 1'b0) begin
      fail($sformatf("link %0d->%0d: acknowledged while left down", peer, sink));
    end else begin
      passed_check();
    end

    // Software recovers the link, which then carries traffic again
    take_down(k);
    step(4 * max_latency() + 100);
    excused += sb.excuse_links(sb.dead_links);
    sb.dead_links = '0;
    bring_up(link_mask_t'(1) << k);
    err_allow[sink][port] = '0;
    err_allow[peer][port] = '0;
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 200, 50);
    end
    queue_hop(k, 40, 50);
    queue_hop(r, 40, 50);
    drain(40000, "after the faulted link returns");
    $display("faulted link: %0d deliveries excused", excused);
  endtask

  // One link left disabled by software while the others carry traffic
  task automatic test_disabled(); /*verilator no_inline_task*/
    int unsigned k;
    int unsigned r;

    set_latency(1, 6);
    k = rand32() % NUM_LINKS;
    r = reverse_link(k);
    sb.dead_links = (link_mask_t'(1) << k) | (link_mask_t'(1) << r);
    bring_up(~sb.dead_links);
    set_inject(100);
    $display("cycle %0d: link %0d<->%0d left disabled", cycle, link_source(k), link_sink(k));

    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < socket_count; s++) begin
        queue_random(s, 200, 50);
      end
      queue_hop(k, 20, 50);
      drain(60000, "with one link disabled");
    end
    if (tx_state[link_source(k)][link_port(k)] != CXS_STOP || link_down[link_source(k)][link_port(k)] !== 1'b1 ||
        tx_state[link_source(r)][link_port(r)] != CXS_STOP || link_down[link_source(r)][link_port(r)] !== 1'b1) begin
      fail($sformatf("link %0d<->%0d: disabled ports not in STOP with LINK_DOWN set", link_source(k), link_sink(k)));
    end else begin
      passed_check();
    end

    // Enabled later, the link carries everything routed over it
    sb.dead_links = '0;
    bring_up(link_mask_t'(1) << k);
    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 200, 50);
    end
    queue_hop(k, 40, 50);
    queue_hop(r, 40, 50);
    drain(40000, "after the disabled link is enabled");
    $display("disabled link: %0d deliveries excused", sb.excused_marked);
  endtask

  task automatic test_reset(); /*verilator no_inline_task*/
    int unsigned victim;
    int unsigned neighbor;
    int unsigned waited;
    int unsigned excused;
    int unsigned ids [NUM_CLS];
    bit          refused;
    tsy_pkt_t    pkt;
    link_mask_t  links;

    set_latency(1, 6);
    bring_up('1);
    for (int s = 0; s < socket_count; s++) begin
      inject_percent[s] = rand_range(20, 60);
      queue_random(s, 400, 50);
    end
    step(rand_range(150, 500));

    // Reset one agent in mid-traffic
    victim = rand32() % NUM_SOCKETS;
    links  = socket_links(victim);
    hold_all(1'b1);
    for (int d = 0; d < port_count; d++) begin
      err_allow[victim][d]                 = '1;
      err_allow[victim ^ (1 << d)][d]      = '1;
      err_seen[victim ^ (1 << d)][d]       = '0;
    end
    for (int k = 0; k < link_count; k++) begin
      if (links[k]) begin
        mon_enable[k] = 1'b0;
      end
    end
    rst_n[victim]    = 1'b0;
    link_en[victim]  = '0;
    link_req[victim] = '0;
    link_up[victim]  = '0;
    inj_valid[victim] = '0;
    for (int c = 0; c < class_count; c++) begin
      inj_q[victim][c].delete();
    end
    excused = sb.excuse_links(links);
    sb.dead_links = links;
    $display("cycle %0d: socket %0d reset, %0d deliveries at risk", cycle, victim, excused);
    step(10);

    // Injection in the first cycle after reset
    for (int c = 0; c < class_count; c++) begin
      pkt = sb.make_packet(victim, tsy_cls_e'(c), c == int'(CLS_WB), sb.other_socket(victim));
      ids[c] = packet_id(pkt.hdr);
      inj_pkt[victim][c] = pkt;
    end
    inj_valid[victim] = '1;
    rst_n[victim]     = 1'b1;
    @(posedge clk);
    refused = (inj_ready[victim] != '1);
    #1;
    $display("first cycle after reset: inj_ready %b", inj_ready[victim]);

    // Neighbours record the error and stop
    for (int d = 0; d < port_count; d++) begin
      neighbor = victim ^ (1 << d);
      waited = 0;
      while (!(err_seen[neighbor][d] != '0 && tx_state[neighbor][d] == CXS_STOP &&
               rx_state[neighbor][d] == CXS_STOP && link_down[neighbor][d] === 1'b1) &&
             waited < int'(DEACT_CYCLES) + 3000) begin
        step();
        waited++;
      end
      if (err_seen[neighbor][d] == '0) begin
        fail($sformatf("socket %0d port %0d: no link error recorded after socket %0d reset",
                       neighbor, d, victim));
      end else if (tx_state[neighbor][d] != CXS_STOP || rx_state[neighbor][d] != CXS_STOP ||
                   link_down[neighbor][d] !== 1'b1) begin
        fail($sformatf("socket %0d port %0d: not back in STOP after socket %0d reset (tx %s rx %s down %b)",
                       neighbor, d, victim, tx_state[neighbor][d].name(),
                       rx_state[neighbor][d].name(), link_down[neighbor][d]));
      end else begin
        passed_check();
        $display("socket %0d port %0d: error %b recorded, STOP after %0d cycles",
                 neighbor, d, err_seen[neighbor][d], waited);
      end
    end

    // Software clears and sets the enables on both ends
    for (int d = 0; d < port_count; d++) begin
      take_down(link_index(victim, d));
    end
    step(4 * max_latency() + 100);
    excused += sb.excuse_links(links);
    sb.dead_links = '0;
    bring_up(links);
    for (int d = 0; d < port_count; d++) begin
      err_allow[victim][d]            = '0;
      err_allow[victim ^ (1 << d)][d] = '0;
    end
    hold_all(1'b0);

    for (int s = 0; s < socket_count; s++) begin
      queue_random(s, 100, 50);
    end
    drain(40000, "after reset");
    // The victim's ports are absent until LINK_EN is set again, so what it
    // took in the meantime is discarded and must not reach a socket
    for (int c = 0; c < class_count; c++) begin
      if (!sb.by_id.exists(ids[c])) begin
        fail($sformatf("socket %0d: packet of class %0d offered in the first cycle after reset never taken",
                       victim, c));
      end else if (sb.by_id[ids[c]].got_mask != '0) begin
        fail($sformatf("socket %0d: packet of class %0d taken while every link was disabled reached sockets %b",
                       victim, c, sb.by_id[ids[c]].got_mask));
      end else begin
        passed_check();
      end
    end
    excused_report = excused;
    $display("reset window: a delivery may be missing only if its route crosses one of socket %0d's six link directions and the packet was accepted before LINK_EN was set again",
             victim);
    $display("reset window: %0d deliveries excused (first-cycle injection %s)",
             excused, refused ? "refused at first" : "taken");
  endtask

  function automatic longint unsigned request_crossings();
    longint unsigned count;
    count = 0;
    for (int k = 0; k < link_count; k++) begin
      count += link_class[k][CLS_REQ];
    end
    return count;
  endfunction

  task automatic test_reserved(); /*verilator no_inline_task*/
    int unsigned     ids[$];
    int unsigned     late;
    int unsigned     shown;
    int unsigned     waited;
    int unsigned     quiet;
    longint unsigned last;
    tsy_pkt_t        pkt;

    set_latency(1, 4);
    bring_up('1);
    set_inject(100);

    // Flood requests while every request sink stalls
    for (int s = 0; s < socket_count; s++) begin
      for (int q = 0; q < NUM_LANES; q++) begin
        ready_percent[s][q] = 0;
      end
      for (int i = 0; i < 150; i++) begin
        queue_packet(s, sb.make_packet(s, CLS_REQ, 1'b0, 0));
      end
    end
    // The flood has backed up once no request has crossed a link for a while
    waited = 0;
    quiet  = 0;
    last   = request_crossings();
    while (quiet < FLOOD_QUIET && waited < FLOOD_LIMIT) begin
      step();
      waited++;
      quiet = (request_crossings() == last) ? quiet + 1 : 0;
      last  = request_crossings();
    end
    $display("request flood backed up after %0d cycles", waited);

    // Responses, writebacks and persistent packets must still get through
    for (int s = 0; s < socket_count; s++) begin
      for (int i = 0; i < 40; i++) begin
        pkt = sb.make_packet(s, (i % 2) ? CLS_WB : CLS_RSP, (i % 3) == 0, sb.other_socket(s));
        ids.push_back(packet_id(pkt.hdr));
        queue_packet(s, pkt);
      end
      for (int i = 0; i < 5; i++) begin
        pkt = sb.make_packet(s, CLS_PER, 1'b0, 0);
        ids.push_back(packet_id(pkt.hdr));
        queue_packet(s, pkt);
      end
    end
    snapshot_links();
    waited = 0;
    do begin
      step(100);
      waited += 100;
      late = 0;
      foreach (ids[i]) begin
        if (!sb.by_id.exists(ids[i]) || sb.by_id[ids[i]].got_mask != sb.by_id[ids[i]].dst_mask) begin
          late++;
        end
      end
    end while (late != 0 && waited < 3000);
    if (late != 0) begin
      fail($sformatf("%0d of %0d response, writeback and persistent packets not delivered while requests stall",
                     late, ids.size()));
      report_links();
      shown = 0;
      foreach (ids[i]) begin
        if (shown < 8 && (!sb.by_id.exists(ids[i]) ||
                          sb.by_id[ids[i]].got_mask != sb.by_id[ids[i]].dst_mask)) begin
          sb.describe(ids[i]);
          shown++;
        end
      end
    end else begin
      passed_check();
    end
    $display("request flood: %0d other packets delivered within %0d cycles", ids.size(), waited);

    set_ready(100);
    drain(60000, "request flood");
    check_stats = 1'b1;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int unsigned excused_missing;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("traffic_percent=%d", traffic_percent)) begin
      traffic_percent = 100;
    end
    rng_seed(seed);
    sb             = new();
    error_count    = 0;
    check_count    = 0;
    cycle          = 0;
    check_stats    = 1'b0;
    excused_report = 0;
    watching       = 1'b0;
    watch_socket   = 0;
    watch_port     = 0;

    // Reset falls after time zero so that every asynchronous reset sees an edge
    rst_n           = '1;
    link_clear      = 1'b1;
    deact_timeout   = DEACT_TIMEOUT_W'(DEACT_CYCLES);
    crd_idle        = 8'(CRD_IDLE);
    req_starve      = 8'(REQ_STARVE);
    for (int s = 0; s < socket_count; s++) begin
      link_en[s]         = '0;
      link_req[s]        = '0;
      link_up[s]         = '0;
      link_deact_hint[s] = '0;
      inj_valid[s]       = '0;
      inj_pkt[s]         = '0;
      dlv_ready[s]       = '0;
      dlv2_ready[s]      = '0;
      inject_percent[s]  = 100;
      inject_hold[s]     = 1'b0;
      for (int c = 0; c < queue_count; c++) begin
        ready_percent[s][c] = 100;
      end
      for (int d = 0; d < port_count; d++) begin
        err_allow[s][d]     = '0;
        err_seen[s][d]      = '0;
        err_data_hits[s][d] = 0;
        err_cntl_hits[s][d] = 0;
        err_end_hits[s][d]  = 0;
      end
    end
    for (int k = 0; k < link_count; k++) begin
      fwd_latency[k] = 1;
      rev_latency[k] = 1;
      fault_req[k]   = FAULT_NONE;
      mon_enable[k]  = 1'b0;
      link_flits[k]   = 0;
      link_bytes[k]   = 0;
      link_control[k] = 0;
      for (int c = 0; c < class_count; c++) begin
        link_class[k][c] = 0;
      end
      stat_flits[k]  = 0;
      stat_bytes[k]  = 0;
    end

    #1 rst_n = '0;
    step(5);
    link_clear = 1'b0;
    rst_n      = '1;
    step(5);

    case (test_name)
      "smoke":      test_smoke();
      "random":     test_random();
      "perf":       test_perf();
      "faults":     test_faults();
      "reset":      test_reset();
      "reserved":   test_reserved();
      "peer_fault": test_peer_fault();
      "valid_fault": test_valid_fault();
      "disabled":   test_disabled();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase

    check_links_running();
    if (check_stats) begin
      check_counters();
      check_header_reads();
    end
    excused_missing = sb.final_check();
    $display("%s: %0d packets injected, %0d deliveries (req %0d per %0d rsp %0d wb %0d), %0d excused and lost, %0d cycles",
             test_name, sb.injected_count, sb.delivered_count, sb.delivered_class[CLS_REQ],
             sb.delivered_class[CLS_PER], sb.delivered_class[CLS_RSP], sb.delivered_class[CLS_WB],
             excused_missing, cycle);

    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED checks=%0d", check_count);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", error_count, check_count);
    end
    $finish;
  end

endmodule
