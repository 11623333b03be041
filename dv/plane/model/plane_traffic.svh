// =============================================================================
// plane_traffic.svh : agents, random traffic, scenarios and the drain
// =============================================================================

// =============================================================================
// Agents of every socket
// =============================================================================

task start_agents();
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    start_socket(s);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      start_cluster(s, c);
    end
  end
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

// Operations of every cluster and retries of every home since the start
function void agent_totals(output longint unsigned loads, output longint unsigned stores,
                           output longint unsigned snoops, output longint unsigned retries);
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
endfunction

// =============================================================================
// Traffic, drain and the final sweep
// =============================================================================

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
  int unsigned sweep_reads;

  // Read-back of every line, left out by +sweep=0. The flush and the end
  // checks of tokens and tables run either way.
  sweep_reads = 1;
  void'($value$plusargs("sweep=%d", sweep_reads));
  footprint = footprint.unique();
  if (sweep_reads != 0) begin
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
  drain_settle();
  ref_model.drain_check();
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    foreach (homes[s].lines[a]) begin
      check(homes[s].lines[a].queue.size() == 0, SRC_AGENT,
            $sformatf("socket %0d home: requests of %h left at the end", s, a));
    end
  end
endtask

// =============================================================================
// Directed scenarios
// =============================================================================

localparam int unsigned CROSSING_LINES = 16;

typedef enum int {
  STEP_LOAD,
  STEP_STORE,
  STEP_EVICT
} step_op_e;

typedef struct {
  longint unsigned        at;
  int unsigned            phase;
  step_op_e               op;
  logic [LINE_ADDR_W-1:0] addr;
} step_t;

step_t steps [NUM_SOCKETS][NUM_CLUSTERS][$];

// A scenario runs in phases. Each step starts at its offset from the start
// of its phase, and a phase starts once every step of the earlier phases is
// done and the plane has settled, in place of a fixed wait for them.
int unsigned     plan_phase = 0;
int unsigned     phase_open  [$];
longint unsigned phase_began [$];
int unsigned     phase_holds [int unsigned];

function void next_phase();
  plan_phase++;
endfunction

// A side task that runs within the current phase keeps it open until it
// calls release_phase
function void hold_phase();
  if (phase_holds.exists(plan_phase)) begin
    phase_holds[plan_phase]++;
  end else begin
    phase_holds[plan_phase] = 1;
  end
endfunction

function void release_phase(int unsigned phase);
  phase_open[phase]--;
endfunction

task wait_phase(int unsigned phase);
  while (phase_began.size() <= phase) begin
    @(posedge clk);
  end
endtask

// Steps of the phase still open, beside `holds` held by side tasks
function bit phase_steps_done(int unsigned phase, int unsigned holds);
  return phase_open[phase] <= holds;
endfunction

function void add_step(longint unsigned at, int unsigned socket, int unsigned cluster, step_op_e op,
                       logic [LINE_ADDR_W-1:0] addr);
  step_t step;
  step.at    = at;
  step.phase = plan_phase;
  step.op    = op;
  step.addr  = addr;
  steps[socket][cluster].push_back(step);
  footprint.push_back(addr);
endfunction

// Steps of one line at the start of their phases, such as "S2 L5.1 / L7":
// L, S or E (load, store, evict), the socket, a cluster after a dot
// (cluster 0 without one), and "/" to open the next phase
function void add_line_plan(logic [LINE_ADDR_W-1:0] line, string plan);
  int start;
  start = 0;
  for (int i = 0; i <= plan.len(); i++) begin
    if (i == plan.len() || plan[i] == " ") begin
      if (i > start) begin
        add_plan_token(line, plan.substr(start, i - 1));
      end
      start = i + 1;
    end
  end
endfunction

function void add_plan_token(logic [LINE_ADDR_W-1:0] line, string token);
  step_op_e op;
  string    socket;
  string    cluster;
  if (token == "/") begin
    next_phase();
    return;
  end
  case (token[0])
    "L":     op = STEP_LOAD;
    "S":     op = STEP_STORE;
    "E":     op = STEP_EVICT;
    default: begin
      fail(SRC_TB, $sformatf("plan step %s: unknown operation", token));
      return;
    end
  endcase
  socket  = token.substr(1, 1);
  cluster = token.len() > 3 ? token.substr(3, token.len() - 1) : "0";
  add_step(0, socket.atoi(), cluster.atoi(), op, line);
endfunction

task automatic run_steps(int unsigned socket, int unsigned cluster);
  plane_cluster agent;
  agent = clusters[socket][cluster];
  for (int i = 0; i < steps[socket][cluster].size(); i++) begin
    step_t step;
    step = steps[socket][cluster][i];
    while (phase_began.size() <= step.phase || cycle < phase_began[step.phase] + step.at) begin
      @(posedge clk);
    end
    case (step.op)
      STEP_LOAD:  agent.load(step.addr);
      STEP_STORE: agent.store(step.addr);
      default:    agent.evict(step.addr);
    endcase
    phase_open[step.phase]--;
  end
  agent.busy = 0;
endtask

task automatic start_steps(int unsigned socket, int unsigned cluster);
  fork
    run_steps(socket, cluster);
  join_none
endtask

function bit phases_done(int unsigned last);
  for (int p = 0; p <= int'(last); p++) begin
    if (phase_open[p] != 0) begin
      return 0;
    end
  end
  return 1;
endfunction

task run_phases();
  phase_began.delete();
  phase_began.push_back(cycle);
  for (int p = 1; p <= int'(plan_phase); p++) begin
    while (!phases_done(p - 1)) begin
      @(posedge clk);
    end
    drain_settle($sformatf("phase %0d", p - 1));
    phase_began.push_back(cycle);
  end
endtask

function void plan_scenario();
  logic [LINE_ADDR_W-1:0] line;
  int unsigned            offset;
  int unsigned            flag_writes;
  case (test_name)
    "remote_read": begin
      add_step(0, 1, 0, STEP_LOAD, make_addr(0, 100, 0));
    end

    "remote_write": begin
      add_line_plan(make_addr(5, 101, 0), "S2.3 / L5.1 / L7.2 / S2.3 / S5.1 / L2.4");
    end

    // A dirty write-back home meets a home snoop of the same line. Each
    // line has clusters of its own, so every line meets the snoop at its
    // own offset, eight lines at a time.
    "writeback_crossing": begin
      for (int k = 0; k < CROSSING_LINES; k++) begin
        add_step(0, 3, k, STEP_STORE, make_addr(0, 110 + k, 0));
      end
      for (int first = 0; first < CROSSING_LINES; first += NUM_CLUSTERS / 2) begin
        next_phase();
        for (int i = 0; i < NUM_CLUSTERS / 2; i++) begin
          line   = make_addr(0, 110 + first + i, 0);
          offset = rand_range(0, 12);
          add_step(0,      3, first + i,            STEP_EVICT, line);
          add_step(offset, 0, i,                    STEP_LOAD,  line);
          add_step(offset, 0, i + NUM_CLUSTERS / 2, STEP_STORE, line);
        end
        next_phase();
        for (int i = 0; i < NUM_CLUSTERS / 2; i++) begin
          add_step(0, 0, i + NUM_CLUSTERS / 2, STEP_EVICT, make_addr(0, 110 + first + i, 0));
        end
        next_phase();
        for (int i = 0; i < NUM_CLUSTERS / 2; i++) begin
          add_step(0, 0, i, STEP_LOAD, make_addr(0, 110 + first + i, 0));
        end
      end
    end

    // A remote ownership read of a dirty home line meets a home snoop. The
    // home cluster that loads line k wrote line k + 1.
    "engine_vs_home": begin
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        add_step(0, 0, k, STEP_STORE, make_addr(0, 140 + k, 0));
      end
      next_phase();
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        line   = make_addr(0, 140 + k, 0);
        offset = rand_range(0, 20);
        add_step(0,      2, k,                      STEP_STORE, line);
        add_step(offset, 0, (k + 1) % NUM_CLUSTERS, STEP_LOAD,  line);
      end
      next_phase();
      for (int k = 0; k < NUM_CLUSTERS; k++) begin
        add_step(0, 2, k, STEP_LOAD, make_addr(0, 140 + k, 0));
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

    // Readers spin on a flag that one socket writes, five loads a store.
    // +flag_writes sets the number of stores.
    "flag_spin": begin
      flag_writes = 20;
      void'($value$plusargs("flag_writes=%d", flag_writes));
      line = make_addr(6, 180, 0);
      for (int k = 0; k < int'(flag_writes); k++) begin
        add_step(k * 200, 4, 0, STEP_STORE, line);
      end
      for (int reader = 0; reader < NUM_SOCKETS; reader++) begin
        if (reader != 4 && reader != 7) begin
          for (int k = 0; k < int'(flag_writes) * 5; k++) begin
            add_step(k * 40, reader, 0, STEP_LOAD, line);
          end
        end
      end
    end

    default: ;
  endcase
endfunction

task run_scenario();
  phase_open.delete();
  for (int p = 0; p <= int'(plan_phase); p++) begin
    phase_open.push_back(phase_holds.exists(p) ? phase_holds[p] : 0);
  end
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      foreach (steps[s][c][i]) begin
        phase_open[steps[s][c][i].phase]++;
      end
    end
  end
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (steps[s][c].size() > 0) begin
        clusters[s][c].busy = 1;
        start_steps(s, c);
      end
    end
  end
  run_phases();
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
