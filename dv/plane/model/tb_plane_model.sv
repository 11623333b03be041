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
  // Traffic, drain and the final sweep
  // ===========================================================================

  function bit clusters_busy();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < int'(clusters_used); c++) begin
        if (clusters[s][c].busy) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  task start_agents();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      start_socket(s);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        start_cluster(s, c);
      end
    end
    bridge.run();
  endtask

  // Forks sit in tasks of their own, so each process keeps its arguments
  task automatic start_socket(int unsigned socket);
    fork
      meshes[socket].run();
      homes[socket].dispatch();
    join_none
  endtask

  task automatic start_cluster(int unsigned socket, int unsigned cluster);
    fork
      clusters[socket][cluster].dispatch();
    join_none
  endtask

  task automatic start_traffic(int unsigned socket, int unsigned cluster);
    fork
      clusters[socket][cluster].run(operations);
    join_none
  endtask

  // Lines each cluster reads once more at the end
  logic [LINE_ADDR_W-1:0] sweep [NUM_SOCKETS][NUM_CLUSTERS][$];

  task automatic start_sweep(int unsigned socket, int unsigned cluster);
    fork
      begin
        foreach (sweep[socket][cluster][i]) begin
          clusters[socket][cluster].load(sweep[socket][cluster][i]);
        end
        clusters[socket][cluster].busy = 0;
      end
    join_none
  endtask

  task automatic start_flush(int unsigned socket, int unsigned cluster);
    fork
      begin
        clusters[socket][cluster].flush();
        clusters[socket][cluster].busy = 0;
      end
    join_none
  endtask

  task run_traffic();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < int'(clusters_used); c++) begin
        clusters[s][c].busy = 1;
        start_traffic(s, c);
      end
    end
    while (clusters_busy()) begin
      @(posedge clk);
    end
  endtask

  // Every line is read once more somewhere, then every cache is emptied
  task drain();
    footprint = footprint.unique();
    foreach (footprint[i]) begin
      sweep[rand32() % NUM_SOCKETS][rand32() % clusters_used].push_back(footprint[i]);
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c].busy = 1;
        start_sweep(s, c);
      end
    end
    while (clusters_busy_all()) begin
      @(posedge clk);
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c].busy = 1;
        start_flush(s, c);
      end
    end
    while (clusters_busy_all()) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    ref_model.drain_check();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      foreach (homes[s].lines[a]) begin
        check(homes[s].lines[a].queue.size() == 0, SRC_AGENT,
              $sformatf("socket %0d home: requests of %h left at the end", s, a));
      end
    end
  endtask

  // ===========================================================================
  // Directed scenarios
  // ===========================================================================

  typedef enum int {
    STEP_LOAD,
    STEP_STORE,
    STEP_EVICT
  } step_op_e;

  typedef struct {
    longint unsigned        at;
    step_op_e               op;
    logic [LINE_ADDR_W-1:0] addr;
  } step_t;

  step_t steps [NUM_SOCKETS][NUM_CLUSTERS][$];

  function void add_step(longint unsigned at, int unsigned socket, int unsigned cluster, step_op_e op,
                         logic [LINE_ADDR_W-1:0] addr);
    step_t step;
    step.at   = at;
    step.op   = op;
    step.addr = addr;
    steps[socket][cluster].push_back(step);
    footprint.push_back(addr);
  endfunction

  task automatic run_steps(int unsigned socket, int unsigned cluster, longint unsigned start);
    plane_cluster agent;
    agent = clusters[socket][cluster];
    for (int i = 0; i < steps[socket][cluster].size(); i++) begin
      step_t step;
      step = steps[socket][cluster][i];
      while (cycle < start + step.at) begin
        @(posedge clk);
      end
      case (step.op)
        STEP_LOAD:  agent.load(step.addr);
        STEP_STORE: agent.store(step.addr);
        default:    agent.evict(step.addr);
      endcase
    end
    agent.busy = 0;
  endtask

  task automatic start_steps(int unsigned socket, int unsigned cluster, longint unsigned start);
    fork
      run_steps(socket, cluster, start);
    join_none
  endtask

  function void plan_scenario();
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            offset;
    case (test_name)
      "remote_read": begin
        add_step(0, 1, 0, STEP_LOAD, make_addr(0, 100, 0));
      end

      "remote_write": begin
        line = make_addr(5, 101, 0);
        add_step(0,   2, 3, STEP_STORE, line);
        add_step(300, 5, 1, STEP_LOAD,  line);
        add_step(600, 7, 2, STEP_LOAD,  line);
        add_step(900, 2, 3, STEP_STORE, line);
        add_step(1200, 5, 1, STEP_STORE, line);
        add_step(1500, 2, 4, STEP_LOAD, line);
      end

      // A dirty write-back home meets a home snoop of the same line
      "writeback_crossing": begin
        for (int k = 0; k < 16; k++) begin
          line   = make_addr(0, 110 + k, 0);
          offset = rand_range(0, 12);
          add_step(0,            3, 2, STEP_STORE, line);
          add_step(400,          3, 2, STEP_EVICT, line);
          add_step(400 + offset, 0, 5, STEP_LOAD,  line);
          add_step(400 + offset, 0, 6, STEP_STORE, line);
          add_step(700,          0, 6, STEP_EVICT, line);
          add_step(800,          0, 5, STEP_LOAD,  line);
        end
      end

      // A remote ownership read of a dirty home line meets a home snoop
      "engine_vs_home": begin
        for (int k = 0; k < 16; k++) begin
          line   = make_addr(0, 140 + k, 0);
          offset = rand_range(0, 20);
          add_step(0,            0, 1, STEP_STORE, line);
          add_step(400,          2, 0, STEP_STORE, line);
          add_step(400 + offset, 0, 3, STEP_LOAD,  line);
          add_step(900,          2, 0, STEP_LOAD,  line);
        end
      end

      // Two writers of one line, one of them at the home
      "two_writers_home": begin
        line = make_addr(5, 170, 0);
        for (int k = 0; k < 20; k++) begin
          add_step(k * 150, 2, 0, STEP_STORE, line);
          add_step(k * 150, 5, 0, STEP_STORE, line);
        end
      end

      // Readers spin on a flag that one socket writes
      "flag_spin": begin
        line = make_addr(6, 180, 0);
        for (int k = 0; k < 20; k++) begin
          add_step(k * 200, 4, 0, STEP_STORE, line);
        end
        for (int reader = 0; reader < NUM_SOCKETS; reader++) begin
          if (reader != 4 && reader != 7) begin
            for (int k = 0; k < 100; k++) begin
              add_step(k * 40, reader, 0, STEP_LOAD, line);
            end
          end
        end
      end

      default: ;
    endcase
  endfunction

  task run_scenario();
    longint unsigned start;
    start = cycle;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (steps[s][c].size() > 0) begin
          clusters[s][c].busy = 1;
          start_steps(s, c, start);
        end
      end
    end
    while (clusters_busy_all()) begin
      @(posedge clk);
    end

    // Expected token positions after one remote read
    if (test_name == "remote_read") begin
      logic [LINE_ADDR_W-1:0] line;
      line = make_addr(0, 100, 0);
      check(ref_model.held_by(line, 1) == 1 && ref_model.held_by(line, 0) == NUM_TOKENS - 1, SRC_TB,
            $sformatf("remote read: socket 1 holds %0d tokens and the home %0d",
                      ref_model.held_by(line, 1), ref_model.held_by(line, 0)));
      $display("remote read: %0d cycles from request to data", ref_model.longest_wait);
    end
  endtask

  function bit clusters_busy_all();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (clusters[s][c].busy) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Verdict
  // ===========================================================================

  task automatic finish_test(string reason);
    longint unsigned loads;
    longint unsigned stores;
    longint unsigned snoops;
    longint unsigned retries;
    loads   = 0;
    stores  = 0;
    snoops  = 0;
    retries = 0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      retries += homes[s].retries;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        loads  += clusters[s][c].loads;
        stores += clusters[s][c].stores;
        snoops += clusters[s][c].snoops;
      end
    end
    $display("test %s seed %0d: %0d cycles, %0d loads, %0d stores, %0d cluster snoops, %0d home retries, %0d packets, %0d transactions, longest wait %0d",
             test_name, seed, cycle, loads, stores, snoops, retries, bridge.packets,
             bridge.transactions, ref_model.longest_wait);
    if ($test$plusargs("cover")) begin
      ref_model.report_cover();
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
