// =============================================================================
// tb_plane_model.sv : plane of eight sockets around the ideal bridge
// =============================================================================

module tb_plane_model;

  import tsy_pkg::*;
  import plane_pkg::*;

  `include "plane_agents.svh"
  `include "ideal_bridge.svh"

  // ===========================================================================
  // Clock, reset and the eight mesh ports
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  virtual plane_mesh_if mesh_vif [NUM_SOCKETS];

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_socket
    plane_mesh_if mesh_if (
      .clk   (clk),
      .rst_n (rst_n)
    );

    initial begin
      mesh_vif[s] = mesh_if;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        mesh_if.rx_valid[ch] = 1'b0;
        mesh_if.rx_flit[ch]  = '0;
        mesh_if.rx_crd[ch]   = 1'b0;
        mesh_if.tx_valid[ch] = 1'b0;
        mesh_if.tx_flit[ch]  = '0;
        mesh_if.tx_crd[ch]   = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Test settings
  // ===========================================================================

  int unsigned     seed;
  string           test_name;
  string           fault_name;
  int unsigned     operations;
  int unsigned     clusters_used;
  int unsigned     lines_per_home;
  int unsigned     cache_lines;
  int unsigned     store_percent;
  int unsigned     idle_max;
  int unsigned     backpressure;
  int unsigned     hop_latency;
  int unsigned     local_latency;
  longint unsigned watchdog;
  bit              directed;

  plane_ref_model  ref_model;
  ideal_bridge     bridge;
  plane_mesh       meshes   [NUM_SOCKETS];
  plane_home       homes    [NUM_SOCKETS];
  plane_cluster    clusters [NUM_SOCKETS][NUM_CLUSTERS];
  logic [LINE_ADDR_W-1:0] footprint [$];

  // Answers and requests at the bridge ports, for the arrival order check
  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_order
    always @(posedge clk) begin
      if (rst_n === 1'b1 && ref_model != null) begin
        ref_model.order_answers(s, g_socket[s].mesh_if.tx_valid[CH_RSP] === 1'b1,
                                tsy_mrsp_t'(g_socket[s].mesh_if.tx_flit[CH_RSP][$bits(tsy_mrsp_t)-1:0]),
                                g_socket[s].mesh_if.tx_valid[CH_DAT] === 1'b1,
                                tsy_mdat_t'(g_socket[s].mesh_if.tx_flit[CH_DAT]));
        if (g_socket[s].mesh_if.rx_valid[CH_REQ] === 1'b1) begin
          ref_model.order_arrival(s, tsy_mreq_t'(g_socket[s].mesh_if.rx_flit[CH_REQ][$bits(tsy_mreq_t)-1:0]));
        end
      end
    end
  end

  function void configure();
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "small";
    end
    if (!$value$plusargs("fault=%s", fault_name)) begin
      fault_name = "none";
    end
    expect_fault = $test$plusargs("expect_fault");
    void'($value$plusargs("trace=%h", trace_addr));
    rng_seed(seed);

    operations     = 60;
    clusters_used  = NUM_CLUSTERS;
    lines_per_home = 4;
    cache_lines    = 8;
    store_percent  = 30;
    idle_max       = 20;
    backpressure   = 0;
    hop_latency    = 0;
    local_latency  = 3;
    watchdog       = 400_000;
    directed       = 0;

    case (test_name)
      "small": ;
      "large": begin
        lines_per_home = 512;
        cache_lines    = 32;
        operations     = 80;
      end
      "false_sharing": begin
        lines_per_home = 1;
        store_percent  = 60;
        cache_lines    = 4;
        operations     = 40;
      end
      "hot": begin
        lines_per_home = 0;
        store_percent  = 50;
        operations     = 20;
      end
      "backpressure": begin
        backpressure  = 60;
        local_latency = 8;
        idle_max      = 5;
      end
      "latency": begin
        hop_latency = 40;
        operations  = 20;
      end
      "contention": begin
        lines_per_home = 0;
        clusters_used  = 4;
        store_percent  = 100;
        operations     = 25;
        idle_max       = 40;
      end
      "escalation": begin
        lines_per_home = 256;
        cache_lines    = 32;
        operations     = 40;
      end
      "remote_read", "remote_write", "writeback_crossing", "engine_vs_home",
      "two_writers_home", "flag_spin": begin
        directed = 1;
      end
      default: begin
        fail(SRC_TB, $sformatf("unknown test %s", test_name));
      end
    endcase

    void'($value$plusargs("ops=%d", operations));
    void'($value$plusargs("clusters=%d", clusters_used));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (clusters_used < 1 || clusters_used > NUM_CLUSTERS) begin
      clusters_used = NUM_CLUSTERS;
    end
  endfunction

  function void build();
    ref_model = new();
    ref_model.check_order = $test$plusargs("check_order");
    bridge    = new(ref_model);
    bridge.hop_latency = hop_latency;
    case (fault_name)
      "none":         bridge.fault = FAULT_NONE;
      "lost_token":   bridge.fault = FAULT_LOST_TOKEN;
      "stale_data":   bridge.fault = FAULT_STALE_DATA;
      "seven_tokens": bridge.fault = FAULT_SEVEN_TOKENS;
      default:        fail(SRC_TB, $sformatf("unknown fault %s", fault_name));
    endcase

    // Footprint: the same number of lines at every home, four contended
    // lines, or one hot line
    if (test_name == "contention") begin
      for (int i = 0; i < 4; i++) begin
        footprint.push_back(make_addr(i * 2 + 1, 300 + i, 0));
      end
      ref_model.check_bound = 1;
    end else if (lines_per_home == 0) begin
      footprint.push_back(make_addr(3, 77, 0));
    end else begin
      for (int h = 0; h < NUM_SOCKETS; h++) begin
        for (int i = 0; i < int'(lines_per_home); i++) begin
          footprint.push_back(make_addr(h, i * 13 + 5, 0));
        end
      end
    end
    foreach (footprint[i]) begin
      check(plane_of(footprint[i]) == 0, SRC_TB, $sformatf("line %h is not in plane 0", footprint[i]));
    end

    for (int s = 0; s < NUM_SOCKETS; s++) begin
      meshes[s] = new(s, mesh_vif[s], ref_model);
      meshes[s].local_latency = local_latency;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        meshes[s].backpressure[ch] = backpressure;
      end
      homes[s] = new(s, meshes[s], ref_model);
      bridge.attach(s, mesh_vif[s]);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c] = new(s, c, meshes[s], ref_model);
        clusters[s][c].capacity      = cache_lines;
        clusters[s][c].store_percent = store_percent;
        clusters[s][c].idle_max      = idle_max;
        clusters[s][c].footprint     = footprint;
      end
    end
  endfunction

  // ===========================================================================
  // Agents, traffic and drain
  // ===========================================================================

  `include "plane_traffic.svh"

  // Tokens of the last write-backs reach home within this time
  task drain_settle(string phase = "drain");
    repeat (200) @(posedge clk);
  endtask

  // ===========================================================================
  // Verdict
  // ===========================================================================

  task automatic finish_test(string reason);
    longint unsigned loads;
    longint unsigned stores;
    longint unsigned snoops;
    longint unsigned retries;
    agent_totals(loads, stores, snoops, retries);
    $display("test %s seed %0d: %0d cycles, %0d loads, %0d stores, %0d cluster snoops, %0d home retries, %0d packets, %0d transactions, longest wait %0d",
             test_name, seed, cycle, loads, stores, snoops, retries, bridge.packets,
             bridge.transactions, ref_model.longest_wait);
    ref_model.report_cover("tb_plane_model");
    if (ref_model.check_order) begin
      $display("order: %0d answers checked against arrival order, %0d earlier requests answered in the same cycle (not checked), %0d requests refused, %0d still open",
               ref_model.order_checked, ref_model.order_same_cycle, ref_model.order_refused, ref_model.order_open());
      check(ref_model.order_checked > 0, SRC_TB, "order: no answer of a cluster request was checked");
    end
    if (expect_fault) begin
      $display("planted fault %s applied %0d times, seen %0d times by the reference model and %0d by the agents",
               fault_name, bridge.faults_applied, ref_detections, agent_detections);
      if (ref_detections > 0 && error_count == 0) begin
        check_count++;
        $display("TEST PASSED checks=%0d", check_count);
      end else begin
        $display("TEST FAILED planted fault %s not reported by the reference model (%s)", fault_name, reason);
      end
    end else if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED checks=%0d", check_count);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d %s", error_count, check_count, reason);
    end
    $finish;
  endtask

  initial begin
    cycle = 0;
    rst_n = 1'b0;

    // The interface handles are taken in the generate loop at time zero
    #1;
    configure();
    build();
    start_agents();
    bridge.run();
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    fork
      begin
        if (directed) begin
          plan_scenario();
          run_scenario();
        end else begin
          run_traffic();
        end
        drain();
        if (test_name == "escalation") begin
          longint unsigned requests;
          requests = ref_model.cover_count["cp_request_gets"] + ref_model.cover_count["cp_request_getm"];
          check(ref_model.escalations * 100 < requests, SRC_TB,
                $sformatf("%0d escalations in %0d requests", ref_model.escalations, requests));
          $display("escalations: %0d of %0d requests", ref_model.escalations, requests);
        end
        if (test_name == "flag_spin") begin
          $display("flag spin: %0d escalations, longest wait %0d cycles", ref_model.escalations,
                   ref_model.longest_wait);
        end
        if (test_name == "contention") begin
          $display("contention: longest wait %0d cycles, bound %0d", ref_model.longest_wait,
                   ref_model.wait_bound);
        end
        finish_test("");
      end
      begin
        while (cycle < watchdog) begin
          @(posedge clk);
        end
        if (!expect_fault) begin
          fail(SRC_TB, $sformatf("watchdog: %0d cycles", watchdog));
          bridge.report();
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            homes[s].report();
          end
        end
        finish_test("watchdog");
      end
      begin
        if (expect_fault) begin
          while (ref_detections == 0) begin
            @(posedge clk);
          end
          repeat (10) @(posedge clk);
          finish_test("");
        end
      end
    join_none
  end

endmodule
