// =============================================================================
// plane_throughput.svh : throughput workloads and occupancy report
// =============================================================================

  localparam real         THROUGHPUT_GOAL = 0.45;
  localparam int unsigned MISS_ENTRIES    = 192;
  localparam int unsigned EVICT_SLOTS     = 32;
  localparam int unsigned KEEP_FOOTPRINT  = 2;
  localparam int unsigned KEEP_OPEN_MIN   = 170;
  localparam int unsigned KEEP_POLL       = 512;
  localparam int unsigned KEEP_REPORT     = 2048;
  localparam real         KEEP_FULL       = 0.9;
  localparam real         KEEP_EVICTING   = 0.85;

  bit          stop_readers;
  int unsigned readers_active;
  int unsigned warmup_max;
  int unsigned keep_sets;

  // Open reads per socket, summed every cycle of the window
  int unsigned     reads_open   [NUM_SOCKETS];
  longint unsigned open_sum     [NUM_SOCKETS];
  bit              window_on;

  // Keep-lines workload: each socket's footprint, twice its token cache at
  // the way limit, and the lines its readers are fetching
  logic [LINE_ADDR_W-1:0] keep_lines   [NUM_SOCKETS][$];
  bit                     keep_pending [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
  longint unsigned        remote_reads [NUM_SOCKETS];

  // Steps of the reads that end in the window, summed per socket: cluster
  // request to the first broadcast, broadcast to the first tokens back, and
  // tokens to the cluster's data
  longint unsigned        step_sum   [NUM_SOCKETS][3];
  longint unsigned        step_reads [NUM_SOCKETS];

  function bit throughput_test();
    return test_name inside {"throughput", "throughput_evict"};
  endfunction

  function void configure_throughput();
    hop_latency = 40;
    if (test_name == "throughput") begin
      window     = 2000;
      watchdog   = 60_000;
      warmup_max = 20_000;
    end else begin
      watchdog = 20_000;
    end
    keep_sets = TC_LINES_INST / TC_WAYS / TC_BANKS;
    void'($value$plusargs("warmup_max=%d", warmup_max));
    void'($value$plusargs("keep_sets=%d", keep_sets));
  endfunction

  // Token cache lines at the way limit in the sets that the footprint uses
  function int unsigned lines_at_limit();
    return keep_sets * TC_BANKS * TC_WAY_LIMIT_RST;
  endfunction

  always @(posedge clk) begin
    if (window_on) begin
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        open_sum[s] += reads_open[s];
      end
    end
  end

  // ===========================================================================
  // Load-and-evict workload
  // ===========================================================================

  // Each reader loads and evicts its own remote lines, one at a time
  task automatic reader(int unsigned s, int unsigned c, int unsigned r);
    logic [LINE_ADDR_W-1:0] lines [$];
    for (int i = 0; i < 8; i++) begin
      int unsigned home;
      home = (s + 1 + rand32() % (NUM_SOCKETS - 1)) % NUM_SOCKETS;
      lines.push_back(make_addr(home, 4096 + ((s * NUM_CLUSTERS + c) * 32 + r) * 8 + i, 0));
    end
    readers_active++;
    while (!stop_readers) begin
      logic [LINE_ADDR_W-1:0] line;
      line = lines[rand32() % lines.size()];
      reads_open[s]++;
      clusters[s][c].load(line);
      reads_open[s]--;
      remote_reads[s]++;
      clusters[s][c].evict(line);
    end
    readers_active--;
  endtask

  task automatic start_reader(int unsigned s, int unsigned c, int unsigned r);
    fork
      reader(s, c, r);
    join_none
  endtask

  // ===========================================================================
  // Keep-lines workload
  // ===========================================================================

  // Lines of every token cache and home filter slot in equal numbers, each
  // homed at a random other socket. Sockets never share a line. A run with
  // +keep_sets below the sets of a bank uses only the low sets of every
  // bank of both arrays, which keeps the lines per home filter set and
  // fills the token caches sooner.
  function void plan_keep_lines();
    int unsigned count;
    int unsigned lows;
    lows  = keep_sets * TC_BANKS * 8;
    count = KEEP_FOOTPRINT * lines_at_limit();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      keep_lines[s].delete();
      for (int j = 0; j < int'(count); j++) begin
        int unsigned home;
        int unsigned low;
        home = (s + 1 + rand32() % (NUM_SOCKETS - 1)) % NUM_SOCKETS;
        low  = (j % lows) % (keep_sets * TC_BANKS) + ((j % lows) / (keep_sets * TC_BANKS)) * 256;
        keep_lines[s].push_back(set_line(home, low, 'h8000 | (s << 8) | (j / lows)));
      end
    end
  endfunction

  // A reader takes a random line that its socket holds no token of and no
  // other reader fetches, so every read misses in the token cache, and
  // its cluster keeps the line until the token cache evicts it. A reader
  // still looking for such a line when the readers stop gives up, because
  // lines are freed only by the fills of other readers.
  task automatic keeper(int unsigned s, int unsigned c);
    readers_active++;
    while (!stop_readers) begin
      logic [LINE_ADDR_W-1:0] line;
      int unsigned            tries;
      longint unsigned        asked;
      tries = 0;
      do begin
        line = keep_lines[s][rand32() % keep_lines[s].size()];
        tries++;
        if (tries % 64 == 0) begin
          @(posedge clk);
        end
      end while (!stop_readers && (keep_pending[s].exists(line) || ref_model.held_by(line, s) != 0));
      if (stop_readers) begin
        break;
      end
      keep_pending[s][line] = 1;
      reads_open[s]++;
      asked = cycle;
      clusters[s][c].load(line);
      reads_open[s]--;
      keep_pending[s].delete(line);
      record_steps(s, line, asked);
      check(clusters[s][c].cache.exists(line), SRC_TB,
            $sformatf("throughput: socket %0d cluster %0d read of %h left no copy", s, c, line));
      remote_reads[s]++;
    end
    readers_active--;
  endtask

  function void record_steps(int unsigned s, logic [LINE_ADDR_W-1:0] line, longint unsigned asked);
    plane_line state;
    state = ref_model.line_of(line);
    if (!window_on || state.ask_at[s] < asked || state.answer_at[s] < state.ask_at[s]) begin
      return;
    end
    step_sum[s][0] += state.ask_at[s] - asked;
    step_sum[s][1] += state.answer_at[s] - state.ask_at[s];
    step_sum[s][2] += cycle - state.answer_at[s];
    step_reads[s]++;
  endfunction

  task automatic start_keeper(int unsigned s, int unsigned c);
    fork
      keeper(s, c);
    join_none
  endtask

  // The window opens once fills evict, which is when nearly as many lines
  // leave the token caches as reads complete over the last polls. A count
  // of lines held would not do, because a fill at the way limit evicts its
  // victim long before its own tokens arrive.
  task keep_warmup(); /*verilator no_inline_task*/
    longint unsigned start;
    longint unsigned reads;
    longint unsigned evictions;
    longint unsigned last_reads;
    longint unsigned last_evictions;
    start          = cycle;
    last_reads     = 0;
    last_evictions = 0;
    forever begin
      repeat (KEEP_POLL) @(posedge clk);
      reads     = 0;
      evictions = 0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        reads     += remote_reads[s];
        evictions += ref_model.tc_evictions[s];
      end
      if ((cycle - start) % KEEP_REPORT < KEEP_POLL) begin
        $display("throughput: cycle %0d, %0d reads and %0d evictions in the last %0d cycles", cycle,
                 reads - last_reads, evictions - last_evictions, KEEP_POLL);
      end
      if (reads > last_reads && real'(evictions - last_evictions) >= KEEP_FULL * real'(reads - last_reads)) begin
        $display("throughput: fills evict after %0d cycles (%0d evictions for %0d reads in the last %0d cycles)",
                 cycle - start, evictions - last_evictions, reads - last_reads, KEEP_POLL);
        return;
      end
      if (cycle - start > warmup_max) begin
        fail(SRC_TB, $sformatf("throughput: fills do not evict after %0d cycles (%0d evictions for %0d reads in the last %0d cycles)",
                               cycle - start, evictions - last_evictions, reads - last_reads, KEEP_POLL));
        return;
      end
      last_reads     = reads;
      last_evictions = evictions;
    end
  endtask

  // Every cluster drops what it kept, many lines at a time, so the drain
  // after the test has little left to flush
  task automatic drop_part(int unsigned s, int unsigned c, int unsigned part, int unsigned parts);
    logic [LINE_ADDR_W-1:0] held [$];
    foreach (clusters[s][c].cache[a]) begin
      held.push_back(a);
    end
    foreach (held[i]) begin
      if (i % parts == part) begin
        clusters[s][c].evict(held[i]);
      end
    end
  endtask

  task drop_kept(); /*verilator no_inline_task*/
    fork
      begin
        for (int s = 0; s < NUM_SOCKETS; s++) begin
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            for (int p = 0; p < int'(readers); p++) begin
              start_drop(s, c, p);
            end
          end
        end
        wait fork;
      end
    join
  endtask

  task automatic start_drop(int unsigned s, int unsigned c, int unsigned p);
    fork
      drop_part(s, c, p, readers);
    join_none
  endtask

  // ===========================================================================
  // Requests sent again, by cause
  // ===========================================================================

  typedef enum int unsigned {
    CAUSE_LATE_ANSWER,
    CAUSE_FULL_SET,
    CAUSE_PERSISTENT,
    CAUSE_RACE,
    CAUSE_TOKENS_HOME,
    CAUSE_BUSY_AGENT,
    CAUSE_HOME_READ,
    CAUSE_UNDELIVERED,
    CAUSE_UNANSWERED,
    CAUSE_UNCLASSIFIED
  } retry_cause_e;

  localparam int unsigned NUM_CAUSES   = 10;
  localparam int unsigned PULSE_RING   = 32;
  localparam int unsigned RETRY_SETTLE = 600;
  localparam int unsigned FULL_SAMPLE  = 250;

  localparam string CAUSE_NAMES[NUM_CAUSES] = '{
      "answer on its way",
      "full home filter set",
      "persistent request",
      "race with another requester",
      "tokens on their way home",
      "busy agent at a holder",
      "read through the home open",
      "request not at every socket",
      "no holder answered",
      "unclassified"
  };

  // A retry of the tracker, its cycle and the cause found when its
  // broadcast reached the pins
  typedef struct {
    int unsigned     socket;
    longint unsigned at;
    retry_cause_e    cause;
  } retry_seen_t;

  // The model's listener. An attempt of a socket on a line is open from its
  // first broadcast until a cluster or the local home gets the line, or the
  // request turns persistent. Every cause seen while it is open is kept. A
  // broadcast sent again adds what the pins show at that moment (tokens on
  // their way to the requester, the home's read of the line, copies of the
  // last broadcast not yet delivered, tokens received) and takes the first
  // cause in the order of retry_cause_e.
  class retry_watch extends plane_watch;
    plane_ref_model model;

    bit [NUM_CAUSES-1:0]    open_causes [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
    bit                     trace;

    // Per open attempt: broadcasts sent, copies delivered to the other
    // sockets and responses taken by the requester
    int unsigned            broadcasts  [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
    int unsigned            deliveries  [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
    int unsigned            answers     [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
    int unsigned            wb_flight   [logic [LINE_ADDR_W-1:0]];
    logic [LINE_ADDR_W-1:0] asked       [NUM_SOCKETS][NUM_CLUSTERS][int unsigned];

    // Tracker retries not yet seen at the pins, cumulative counts and the
    // count at each of the last cycles
    longint unsigned     pending      [NUM_SOCKETS][$];
    longint unsigned     silent_at    [NUM_SOCKETS][$];
    longint unsigned     pulses       [NUM_SOCKETS];
    longint unsigned     pulse_ring   [NUM_SOCKETS][PULSE_RING];
    retry_seen_t         classified   [$];
    longint unsigned     unmatched    [NUM_SOCKETS];
    longint unsigned        unmatched_at;
    logic [LINE_ADDR_W-1:0] unmatched_line;
    longint unsigned     escalation_causes [NUM_CAUSES];

    // Window figures
    bit                  lost;
    bit                  counting;
    longint unsigned     full_answers [NUM_SOCKETS];
    longint unsigned     busy_answers [NUM_SOCKETS];
    longint unsigned     port_full    [NUM_SOCKETS];
    longint unsigned     resends      [NUM_SOCKETS];
    longint unsigned     own_pacts    [NUM_SOCKETS][PT_ENTRIES];
    bit                  own_busy     [NUM_SOCKETS][PT_ENTRIES];
    longint unsigned     own_cycles   [NUM_SOCKETS][PT_ENTRIES];
    longint unsigned     evict_count  [NUM_SOCKETS];
    longint unsigned     evict_sum    [NUM_SOCKETS];
    longint unsigned     evict_max    [NUM_SOCKETS];
    longint unsigned     occ_samples;
    longint unsigned     occ_lines;
    longint unsigned     occ_sets;
    longint unsigned     occ_at       [4];

    function new(plane_ref_model model);
      this.model = model;
      foreach (pulses[s]) begin
        pulses[s]       = 0;
        unmatched[s]    = 0;
        full_answers[s] = 0;
        busy_answers[s] = 0;
        port_full[s]    = 0;
        resends[s]      = 0;
        evict_count[s]  = 0;
        evict_sum[s]    = 0;
        evict_max[s]    = 0;
        for (int k = 0; k < int'(PULSE_RING); k++) pulse_ring[s][k] = 0;
        for (int e = 0; e < int'(PT_ENTRIES); e++) begin
          own_pacts[s][e]  = 0;
          own_busy[s][e]   = 0;
          own_cycles[s][e] = 0;
        end
      end
      foreach (escalation_causes[c]) escalation_causes[c] = 0;
      lost        = 0;
      counting    = 0;
      occ_samples = 0;
      occ_lines   = 0;
      occ_sets    = 0;
      occ_at      = '{0, 0, 0, 0};
    endfunction

    function void flag(logic [LINE_ADDR_W-1:0] addr, retry_cause_e cause, int except = -1);
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        if (s != except && open_causes[s].exists(addr)) begin
          open_causes[s][addr][cause] = 1'b1;
        end
      end
    endfunction

    // Causes that the pins show when the attempt is sent again or escalates
    function bit [NUM_CAUSES-1:0] present_causes(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      bit [NUM_CAUSES-1:0] causes;
      plane_line           line;
      line   = model.line_of(addr);
      causes = open_causes[socket][addr];
      if (line.responses_to[socket] > 0) causes[CAUSE_LATE_ANSWER] = 1'b1;
      if (line.engine_read_open || line.engine_data_held) causes[CAUSE_HOME_READ] = 1'b1;
      if (deliveries[socket][addr] < broadcasts[socket][addr] * (NUM_SOCKETS - 1)) begin
        causes[CAUSE_UNDELIVERED] = 1'b1;
      end
      if (answers[socket][addr] == 0) causes[CAUSE_UNANSWERED] = 1'b1;
      return causes;
    endfunction

    function void end_attempt(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      open_causes[socket].delete(addr);
      broadcasts[socket].delete(addr);
      deliveries[socket].delete(addr);
      answers[socket].delete(addr);
    endfunction

    function retry_cause_e first_cause(bit [NUM_CAUSES-1:0] causes);
      for (int c = 0; c < int'(CAUSE_UNCLASSIFIED); c++) begin
        if (causes[c]) return retry_cause_e'(c);
      end
      return CAUSE_UNCLASSIFIED;
    endfunction

    // Causes already present when an attempt starts
    function bit [NUM_CAUSES-1:0] standing_causes(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      bit [NUM_CAUSES-1:0] causes;
      plane_line           line;
      causes = '0;
      line   = model.line_of(addr);
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        if (line.pact_valid[t]) causes[CAUSE_PERSISTENT] = 1'b1;
        if (t != int'(socket) && open_causes[t].exists(addr)) causes[CAUSE_RACE] = 1'b1;
      end
      if (line.recall_active) causes[CAUSE_PERSISTENT] = 1'b1;
      if (wb_flight.exists(addr) && wb_flight[addr] > 0) causes[CAUSE_TOKENS_HOME] = 1'b1;
      return causes;
    endfunction

    // A holder that cannot answer at once: its token cache evicts the line,
    // or, at the home, the local home or the request engine works on it
    function bit holder_busy(int unsigned holder, logic [LINE_ADDR_W-1:0] addr);
      plane_line line;
      line = model.line_of(addr);
      if (line.held[holder] == 0) return 0;
      if (line.clean_inv[holder]) return 1;
      return holder == home_of(addr) &&
             (line.home_snoops_open > 0 || line.engine_read_open || line.engine_data_held || line.home_writes > 0);
    endfunction

    function void retry_event(int unsigned socket);
      if (trace) $display("throughput: retry event of socket %0d at cycle %0d", socket, cycle);
      pending[socket].push_back(cycle);
      pulses[socket]++;
    endfunction

    function void end_cycle();
      foreach (pulses[s]) pulse_ring[s][(cycle - 1) % PULSE_RING] = pulses[s];
      if (counting) begin
        foreach (own_busy[s, e]) begin
          if (own_busy[s][e]) own_cycles[s][e]++;
        end
      end
    endfunction

    function void sent_again(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      retry_seen_t         seen;
      bit [NUM_CAUSES-1:0] causes;
      causes      = present_causes(socket, addr);
      seen.socket = socket;
      seen.cause  = first_cause(causes);
      if (trace) begin
        $display("throughput: socket %0d sends %h again at cycle %0d, %0d copies of %0d broadcasts delivered, %0d answers, causes %b (%s)",
                 socket, addr, cycle, deliveries[socket][addr], broadcasts[socket][addr], answers[socket][addr],
                 causes, CAUSE_NAMES[seen.cause]);
      end
      // An event older than the settle time lost its broadcast, and is
      // kept apart so that it does not take the broadcast of a later event
      while (pending[socket].size() != 0 && pending[socket][0] + RETRY_SETTLE < cycle) begin
        silent_at[socket].push_back(pending[socket].pop_front());
      end
      if (pending[socket].size() == 0) begin
        if (unmatched.sum() == 0) begin
          unmatched_at   = cycle;
          unmatched_line = addr;
        end
        unmatched[socket]++;
        return;
      end
      seen.at = pending[socket].pop_front();
      classified.push_back(seen);
    endfunction

    virtual function void packet(int unsigned socket, int unsigned port, bit outbound, tsy_pkt_t pkt);
      tsy_hdr_t  hdr;
      plane_line line;
      hdr = pkt.hdr;
      case (hdr.opcode)
        OP_GETS, OP_GETM: begin
          if (outbound && port == 0 && socket == hdr.src) begin
            if (open_causes[socket].exists(hdr.addr)) begin
              sent_again(socket, hdr.addr);
            end else begin
              if (trace) $display("throughput: socket %0d asks for %h at cycle %0d", socket, hdr.addr, cycle);
              broadcasts[socket][hdr.addr] = 0;
              deliveries[socket][hdr.addr] = 0;
              answers[socket][hdr.addr]    = 0;
            end
            flag(hdr.addr, CAUSE_RACE, socket);
            open_causes[socket][hdr.addr] = standing_causes(socket, hdr.addr);
            broadcasts[socket][hdr.addr]++;
            answers[socket][hdr.addr] = 0;
          end else if (!outbound && socket != hdr.src && open_causes[hdr.src].exists(hdr.addr)) begin
            deliveries[hdr.src][hdr.addr]++;
            if (holder_busy(socket, hdr.addr)) open_causes[hdr.src][hdr.addr][CAUSE_BUSY_AGENT] = 1'b1;
          end
        end

        OP_PACT, OP_PDEACT: begin
          if (outbound && port == 0 && socket == hdr.src) begin
            if (hdr.opcode == OP_PACT) begin
              if (open_causes[socket].exists(hdr.addr)) begin
                if (trace) begin
                  $display("throughput: socket %0d escalates %h at cycle %0d, %0d retry events unpaired", socket,
                           hdr.addr, cycle, pending[socket].size());
                end
                if (counting) escalation_causes[first_cause(present_causes(socket, hdr.addr))]++;
                end_attempt(socket, hdr.addr);
              end
              flag(hdr.addr, CAUSE_PERSISTENT);
            end
            if (socket == home_of(hdr.addr) && hdr.pslot < PT_ENTRIES) begin
              own_busy[socket][hdr.pslot] = hdr.opcode == OP_PACT;
              if (hdr.opcode == OP_PACT && counting) own_pacts[socket][hdr.pslot]++;
            end
          end
        end

        OP_TOKENS: begin
          if (hdr.cls == CLS_RSP && !outbound && socket == hdr.dst && answers[socket].exists(hdr.addr)) begin
            answers[socket][hdr.addr]++;
          end
          if (hdr.cls == CLS_WB && outbound && socket == hdr.src) begin
            line = model.line_of(hdr.addr);
            if (line.clean_inv[socket] && counting) begin
              evict_count[socket]++;
              evict_sum[socket] += cycle - line.evict_since[socket];
              if (cycle - line.evict_since[socket] > evict_max[socket]) begin
                evict_max[socket] = cycle - line.evict_since[socket];
              end
            end
            wb_flight[hdr.addr]++;
            flag(hdr.addr, CAUSE_TOKENS_HOME);
          end else if (hdr.cls == CLS_WB && !outbound && socket == hdr.dst && wb_flight.exists(hdr.addr) &&
                       wb_flight[hdr.addr] > 0) begin
            wb_flight[hdr.addr]--;
          end
        end

        default: ;
      endcase
    endfunction

    // The attempt ends when a cluster's request or the local home's snoop
    // of its line is answered. A cluster has several requests open, so its
    // answers are paired with the request lines by txn.
    virtual function void mesh(int unsigned socket, int unsigned channel, mesh_dir_e dir, mflit_t flit);
      tsy_mreq_t req;
      tsy_mrsp_t rsp;
      tsy_mdat_t dat;
      int        cluster;
      int        cluster_txn;
      int        home_txn;
      cluster  = -1;
      home_txn = -1;
      if (dir == DIR_TO_BRIDGE && channel == CH_REQ) begin
        req = tsy_mreq_t'(flit[$bits(tsy_mreq_t)-1:0]);
        if (req.src < NUM_CLUSTERS && !(req.opcode inside {MREQ_WRITE_BACK, MREQ_EVICT})) begin
          asked[socket][req.src][req.txn] = req.addr;
        end
      end
      if (dir != DIR_FROM_BRIDGE) return;

      if (channel == CH_RSP) begin
        rsp = tsy_mrsp_t'(flit[$bits(tsy_mrsp_t)-1:0]);
        if (rsp.tgt < NUM_CLUSTERS && rsp.opcode == MRSP_COMP && rsp.state != MST_I) begin
          cluster     = rsp.tgt;
          cluster_txn = rsp.txn;
        end
        if (rsp.tgt == HOME_NODE && rsp.opcode == MRSP_SNP_RESP) home_txn = rsp.txn;
      end else if (channel == CH_DAT) begin
        dat = tsy_mdat_t'(flit);
        if (dat.tgt < NUM_CLUSTERS && dat.opcode == MDAT_COMP_DATA) begin
          cluster     = dat.tgt;
          cluster_txn = dat.txn;
        end
        if (dat.tgt == HOME_NODE && dat.opcode == MDAT_SNP_RESP_DATA) home_txn = dat.txn;
      end

      if (cluster >= 0 && asked[socket][cluster].exists(cluster_txn)) begin
        if (trace && open_causes[socket].exists(asked[socket][cluster][cluster_txn])) begin
          $display("throughput: socket %0d has %h at cycle %0d", socket, asked[socket][cluster][cluster_txn], cycle);
        end
        end_attempt(socket, asked[socket][cluster][cluster_txn]);
        asked[socket][cluster].delete(cluster_txn);
      end
      if (home_txn >= 0 && model.home_snoop_open[socket][home_txn]) begin
        end_attempt(socket, model.home_snoop_line[socket][home_txn]);
      end
    endfunction

    // Set-full answers of the home filter intake at `home`
    function void full_answer(int unsigned home, logic [LINE_ADDR_W-1:0] addr, bit set_busy);
      flag(addr, CAUSE_FULL_SET);
      if (counting) begin
        if (set_busy) busy_answers[home]++;
        else full_answers[home]++;
      end
    endfunction

    // Lines homed at each socket with tokens away, per home filter set
    function void sample_occupancy();
      int unsigned away [NUM_SOCKETS][int unsigned];
      foreach (model.lines[addr]) begin
        int unsigned home;
        home = home_of(addr);
        if (!away[home].exists(hf_slot(addr))) away[home][hf_slot(addr)] = 0;
        if (model.lines[addr].held[home] < NUM_TOKENS) away[home][hf_slot(addr)]++;
      end
      occ_samples++;
      foreach (away[h]) begin
        foreach (away[h][slot]) begin
          occ_sets++;
          occ_lines += away[h][slot];
          if (away[h][slot] >= HF_WAYS - 2) occ_at[away[h][slot] > HF_WAYS ? 3 : away[h][slot] - (HF_WAYS - 2)]++;
        end
      end
    endfunction
  endclass

  retry_watch watch;

  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_retry_probe
    always @(posedge clk) begin
      if (watch != null && rst_n === 1'b1) begin
        if (g_socket[s].u_bridge.probe_retry === 1'b1) begin
          watch.retry_event(s);
        end
        if (g_socket[s].u_bridge.probe_lost === 1'b1) begin
          watch.lost = 1'b1;
        end
        if (g_socket[s].u_bridge.probe_table_resend === 1'b1 && watch.counting) begin
          watch.resends[s]++;
        end
        for (int b = 0; b < HF_BANKS; b++) begin
          if (g_socket[s].u_bridge.probe_full[b] === 1'b1 || g_socket[s].u_bridge.probe_set_busy[b] === 1'b1) begin
            watch.full_answer(s, g_socket[s].u_bridge.probe_full_line[b], g_socket[s].u_bridge.probe_set_busy[b]);
          end
        end
        for (int p = 0; p < tsy_hfilter_pkg::HF_NUM_REQ; p++) begin
          if (g_socket[s].u_bridge.probe_port_full[p] === 1'b1 && watch.counting) begin
            watch.port_full[s]++;
          end
        end
      end
    end
  end

  // After the edge, when the probes of the cycle are in and the cycle count
  // has moved on
  always @(negedge clk) begin
    if (watch != null) begin
      watch.end_cycle();
      if (watch.counting && cycle % FULL_SAMPLE == 0) begin
        watch.sample_occupancy();
      end
    end
  end

  function void start_watch();
    watch       = new(ref_model);
    watch.trace = $test$plusargs("retry_trace");
    ref_model.watch = watch;
  endfunction

  // Tracker retries whose CNT_RETRIES value was read at cycle `read_at`: the
  // latest recent cycle up to which the probe counts the same number. The
  // register follows the event by two or three edges.
  function longint unsigned counted_until(int unsigned s, longint unsigned read_at, int unsigned value,
                                          output bit found);
    found = 1'b0;
    for (int k = 0; k < int'(PULSE_RING) - 1; k++) begin
      if (watch.pulse_ring[s][(read_at - k) % PULSE_RING] == longint'(value)) begin
        found = 1'b1;
        return read_at - k;
      end
    end
    return read_at;
  endfunction

  // ===========================================================================
  // Measurement
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    longint unsigned reads         [NUM_SOCKETS];
    longint unsigned evictions     [NUM_SOCKETS];
    longint unsigned evict_cycles  [NUM_SOCKETS];
    longint unsigned recalls       [NUM_SOCKETS];
    longint unsigned recall_cycles [NUM_SOCKETS];
    longint unsigned escalated     [NUM_SOCKETS];
    longint unsigned home_reads    [NUM_SOCKETS];
    int unsigned     cnt_escalations [NUM_SOCKETS];
    int unsigned     cnt_retries     [NUM_SOCKETS];
    longint unsigned retries_until   [NUM_SOCKETS];
    longint unsigned sent          [NUM_LINKS];
  } snapshot_t;

  task take_snapshot(output snapshot_t snap);
    snap.cycle = cycle;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      snap.reads[s]         = remote_reads[s];
      snap.evictions[s]     = ref_model.tc_evictions[s];
      snap.evict_cycles[s]  = ref_model.evict_cycles[s];
      snap.recalls[s]       = ref_model.recalled[s];
      snap.recall_cycles[s] = ref_model.recall_cycles[s];
      snap.escalated[s]     = ref_model.escalated[s];
      snap.home_reads[s]    = homes[s].bridge_reads;
    end
    foreach (packets_sent[k]) begin
      snap.sent[k] = packets_sent[k];
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      bit found;
      reg_read(s, hdr("CNT_ESCALATIONS_OFFSET"), snap.cnt_escalations[s]);
      reg_read(s, hdr("CNT_RETRIES_OFFSET"), snap.cnt_retries[s]);
      snap.retries_until[s] = counted_until(s, cycle - 1, snap.cnt_retries[s], found);
      check(found, SRC_TB,
            $sformatf("throughput: CNT_RETRIES of socket %0d reads %0d at cycle %0d, and the tracker's retry events over the last %0d cycles never numbered that",
                      s, snap.cnt_retries[s], cycle, PULSE_RING));
    end
  endtask

  // Every retry counted up to the last snapshot has reached the pins, or
  // the settle time is over
  task settle_retries(snapshot_t last); /*verilator no_inline_task*/
    longint unsigned start;
    bit              waiting;
    start = cycle;
    do begin
      waiting = 1'b0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        if (watch.pending[s].size() != 0 && watch.pending[s][0] <= last.retries_until[s]) begin
          waiting = 1'b1;
        end
      end
      if (waiting) @(posedge clk);
    end while (waiting && cycle - start < RETRY_SETTLE);
  endtask

  function string padded(string text, int unsigned width);
    while (text.len() < int'(width)) begin
      text = {text, " "};
    end
    return text;
  endfunction

  function void report_figure(string name, real value [NUM_SOCKETS], string unit);
    real lowest;
    real highest;
    real sum;
    lowest  = value[0];
    highest = value[0];
    sum     = 0.0;
    foreach (value[s]) begin
      sum    += value[s];
      lowest  = value[s] < lowest ? value[s] : lowest;
      highest = value[s] > highest ? value[s] : highest;
    end
    while (name.len() < 32) begin
      name = {name, " "};
    end
    $display("throughput: %s mean %7.3f  lowest %7.3f  highest %7.3f  %s", name, sum / NUM_SOCKETS, lowest,
             highest, unit);
  endfunction

  // Rates over the window, per instance, and the occupancy of the budget's
  // resources as far as the pins and registers show it
  task report_throughput(snapshot_t first, snapshot_t last); /*verilator no_inline_task*/
    real         span;
    real         rate        [NUM_SOCKETS];
    real         value       [NUM_SOCKETS];
    real         lowest;
    real         mean;
    real         link_mean;
    real         link_high;
    longint unsigned reads;
    longint unsigned evictions;
    longint unsigned escalations;
    longint unsigned retries;
    longint unsigned counted;
    longint unsigned silent;
    longint unsigned unmatched;
    real             open_mean;
    span = real'(last.cycle - first.cycle);

    foreach (rate[s]) begin
      rate[s] = real'(last.reads[s] - first.reads[s]) / span;
      $display("throughput: socket %0d completes %0.3f remote reads per cycle", s, rate[s]);
    end
    report_figure("remote reads per cycle", rate, "target 0.45 per instance");

    foreach (value[s]) value[s] = real'(open_sum[s]) / span;
    report_figure("reads open (miss entries)", value, $sformatf("of %0d, counted at the clusters", MISS_ENTRIES));
    if (test_name == "throughput") begin
      foreach (value[s]) value[s] = step_reads[s] > 0 ? real'(step_sum[s][0]) / real'(step_reads[s]) : 0.0;
      report_figure("request to first broadcast", value, "cycles a read");
      foreach (value[s]) value[s] = step_reads[s] > 0 ? real'(step_sum[s][1]) / real'(step_reads[s]) : 0.0;
      report_figure("broadcast to first tokens", value, "cycles a read");
      foreach (value[s]) value[s] = step_reads[s] > 0 ? real'(step_sum[s][2]) / real'(step_reads[s]) : 0.0;
      report_figure("tokens to the cluster's data", value, "cycles a read");
    end
    foreach (value[s]) value[s] = real'(last.evict_cycles[s] - first.evict_cycles[s]) / span;
    report_figure("evictions in progress (slots)", value,
                  $sformatf("of %0d, first MSNP_CLEAN_INV to tokens leaving", EVICT_SLOTS));
    foreach (value[s]) value[s] = real'(last.evictions[s] - first.evictions[s]) / span;
    report_figure("evictions per cycle", value, "tokens sent home after MSNP_CLEAN_INV");
    foreach (value[s]) value[s] = real'(last.recall_cycles[s] - first.recall_cycles[s]) / span;
    report_figure("recalls in progress (slots)", value, $sformatf("of up to %0d, OP_PACT to OP_PDEACT", PT_ENTRIES));
    foreach (value[s]) value[s] = real'(last.recalls[s] - first.recalls[s]) / span;
    report_figure("recalls started per cycle", value, "OP_PACT of a recall");
    foreach (value[s]) value[s] = real'(last.home_reads[s] - first.home_reads[s]) / span;
    report_figure("reads through the local home", value, "per cycle, of 1");

    reads       = 0;
    evictions   = 0;
    escalations = 0;
    retries     = 0;
    foreach (rate[s]) begin
      reads       += last.reads[s] - first.reads[s];
      evictions   += last.evictions[s] - first.evictions[s];
      escalations += last.cnt_escalations[s] - first.cnt_escalations[s];
      retries     += last.cnt_retries[s] - first.cnt_retries[s];
    end
    $display("throughput: %0d reads, %0d evictions, %0d escalations (%0.2f%%, CNT_ESCALATIONS), %0d requests sent again (CNT_RETRIES) in %0d cycles",
             reads, evictions, escalations, reads > 0 ? 100.0 * real'(escalations) / real'(reads) : 0.0, retries,
             last.cycle - first.cycle);
    foreach (rate[s]) begin
      $display("throughput: socket %0d recalls at most %0d at once over the test", s, ref_model.recalls_peak[s]);
    end
    report_causes(first, last, retries, counted, silent);

    // Home filters
    if (watch.occ_samples == 0) begin
      $display("throughput: home filter set occupancy: not measured, no sample in the window");
    end else begin
      $display("throughput: home filter sets %0.1f lines with tokens away on average, %0.2f sets at 14 ways, %0.2f at 15, %0.2f at 16, %0.2f over 16, of %0.0f sets in use (model, %0d samples)",
               watch.occ_sets > 0 ? real'(watch.occ_lines) / real'(watch.occ_sets) : 0.0,
               real'(watch.occ_at[0]) / real'(watch.occ_samples), real'(watch.occ_at[1]) / real'(watch.occ_samples),
               real'(watch.occ_at[2]) / real'(watch.occ_samples), real'(watch.occ_at[3]) / real'(watch.occ_samples),
               real'(watch.occ_sets) / real'(watch.occ_samples), watch.occ_samples);
    end
    foreach (value[s]) value[s] = real'(watch.full_answers[s]) / span;
    report_figure("full-set answers per cycle", value, "TRS_SET_FULL to intake acquires (probe)");
    foreach (value[s]) value[s] = real'(watch.busy_answers[s]) / span;
    report_figure("set-busy answers per cycle", value, "TRS_SET_BUSY to intake acquires (probe)");
    foreach (value[s]) value[s] = real'(watch.port_full[s]) / span;
    report_figure("port full-set answers per cycle", value, "TRS_SET_FULL on requester ports 0 to 3 (probe)");
    for (int e = 0; e < int'(PT_ENTRIES); e++) begin
      foreach (value[s]) value[s] = real'(watch.own_cycles[s][e]) / span;
      report_figure($sformatf("own lines in pslot %0d (busy)", e), value,
                    $sformatf("%0d OP_PACT in all, home's persistent requests for its own lines",
                              sum_over(watch.own_pacts, e)));
    end
    $display("throughput: forwarding entries waiting on full sets: not measured, no signal of the request engine is named for them yet");

    // Evictions
    foreach (rate[s]) begin
      $display("throughput: socket %0d evictions %0d, first MSNP_CLEAN_INV to tokens leaving mean %0.1f longest %0d cycles",
               s, watch.evict_count[s],
               watch.evict_count[s] > 0 ? real'(watch.evict_sum[s]) / real'(watch.evict_count[s]) : 0.0,
               watch.evict_max[s]);
    end
    $display("throughput: eviction post to tokens leaving: not measured, no post or leave signal of the tracker is named yet");
    foreach (value[s]) value[s] = real'(watch.resends[s]);
    report_figure("persistent table re-sends", value, "cycles with resend_fire in the window (probe)");
    $display("throughput: request engine and home path polls fired: not measured, poll_fire of either unit is not in this tree");

    link_mean = 0.0;
    link_high = 0.0;
    for (int k = 0; k < NUM_LINKS; k++) begin
      real packets;
      packets    = real'(last.sent[k] - first.sent[k]) / span;
      link_mean += packets / NUM_LINKS;
      link_high  = packets > link_high ? packets : link_high;
      $display("throughput: link %0d->%0d carries %0.3f packets per cycle", k / NUM_PORTS,
               (k / NUM_PORTS) ^ (1 << (k % NUM_PORTS)), packets);
    end
    $display("throughput: packets per link mean %0.3f, highest %0.3f, of 2 starts a flit", link_mean, link_high);
    $display("throughput: receive buffer header reads are not visible at the top; each packet above is one header read at the far end");

    lowest    = rate[0];
    mean      = 0.0;
    open_mean = 0.0;
    foreach (rate[s]) begin
      mean      += rate[s] / NUM_SOCKETS;
      lowest     = rate[s] < lowest ? rate[s] : lowest;
      open_mean += real'(open_sum[s]) / span / NUM_SOCKETS;
    end

    // A keep-lines run whose readers cannot keep the miss entries busy
    // measures the footprint, not the bridge
    if (test_name == "throughput" && open_mean < real'(KEEP_OPEN_MIN)) begin
      $display("throughput: short run, %0.1f reads open per socket, under %0d, so the figure below is not a measurement of the target",
               open_mean, KEEP_OPEN_MIN);
    end
    $display("throughput: %s workload, %0.3f remote reads per cycle per instance (lowest %0.3f), %0d readers a socket, 40-cycle hops, 80-cycle memory (make test TESTS=^scb_%s$)",
             test_name == "throughput" ? "keep-lines" : "load-and-evict", mean, lowest, readers * NUM_CLUSTERS,
             test_name);
    unmatched = 0;
    foreach (watch.unmatched[s]) unmatched += watch.unmatched[s];
    check(counted == retries, SRC_TB,
          $sformatf("%s: %0d requests sent again by cause against %0d in CNT_RETRIES", test_name, counted, retries));
    check(silent == 0 && unmatched == 0, SRC_TB,
          $sformatf("%s: %0d retry events in the window without a broadcast at the pins, and %0d broadcasts sent again over the test without a retry event",
                    test_name, silent, unmatched));
    check(!watch.lost, SRC_TB,
          $sformatf("%s: a home filter probe lost its pairing of intake acquires and answers", test_name));
    check(lowest >= THROUGHPUT_GOAL, SRC_TB,
          $sformatf("%s: %0.3f remote reads per cycle at the slowest instance (mean %0.3f), target %0.2f per instance",
                    test_name, lowest, mean, THROUGHPUT_GOAL));
    if (test_name == "throughput") begin
      check(real'(evictions) >= KEEP_EVICTING * real'(reads), SRC_TB,
            $sformatf("throughput: %0d evictions for %0d reads in the window, so fills did not all evict", evictions,
                      reads));
    end
  endtask

  function longint unsigned sum_over(longint unsigned counts [NUM_SOCKETS][PT_ENTRIES], int unsigned e);
    longint unsigned sum;
    sum = 0;
    foreach (counts[s]) sum += counts[s][e];
    return sum;
  endfunction

  // Retries of the window by cause, where the window of each socket runs
  // between the cycles that its two CNT_RETRIES readings count up to. A
  // retry event whose broadcast never reached the pins is unclassified.
  function void report_causes(snapshot_t first, snapshot_t last, longint unsigned retries,
                              output longint unsigned counted, output longint unsigned silent);
    longint unsigned causes [NUM_CAUSES];
    longint unsigned unmatched;
    foreach (causes[c]) causes[c] = 0;
    counted   = 0;
    silent    = 0;
    unmatched = 0;
    foreach (watch.classified[i]) begin
      retry_seen_t seen;
      seen = watch.classified[i];
      if (seen.at > first.retries_until[seen.socket] && seen.at <= last.retries_until[seen.socket]) begin
        causes[seen.cause]++;
        counted++;
      end
    end
    foreach (watch.unmatched[s]) unmatched += watch.unmatched[s];
    foreach (watch.pending[s]) begin
      longint unsigned lost [$];
      lost = {watch.silent_at[s], watch.pending[s]};
      foreach (lost[i]) begin
        if (lost[i] > first.retries_until[s] && lost[i] <= last.retries_until[s]) begin
          $display("throughput: socket %0d retry event of cycle %0d has no broadcast at the pins", s, lost[i]);
          causes[CAUSE_UNCLASSIFIED]++;
          counted++;
          silent++;
        end
      end
    end
    foreach (causes[c]) begin
      $display("throughput: sent again, %s %6d  (%0.1f%%)", padded(CAUSE_NAMES[c], 28), causes[c],
               retries > 0 ? 100.0 * real'(causes[c]) / real'(retries) : 0.0);
    end
    $display("throughput: sent again, %0d counted of %0d (CNT_RETRIES), %0d of them without a broadcast at the pins, %0d broadcasts sent again over the test without a tracker retry",
             counted, retries, silent, unmatched);
    if (unmatched != 0) begin
      $display("throughput: the first broadcast sent again without a tracker retry was of line %h at cycle %0d",
               watch.unmatched_line, watch.unmatched_at);
    end
    foreach (causes[c]) begin
      $display("throughput: escalated,  %s %6d", padded(CAUSE_NAMES[c], 28), watch.escalation_causes[c]);
    end
  endfunction

  task run_throughput(); /*verilator no_inline_task*/
    snapshot_t first;
    snapshot_t last;
    reg_expect(0, "TC_WAY_LIMIT", hdr("TC_WAY_LIMIT_OFFSET"), '1, TC_WAY_LIMIT_RST);
    foreach (reads_open[s]) begin
      reads_open[s]   = 0;
      open_sum[s]     = 0;
      remote_reads[s] = 0;
      step_reads[s]   = 0;
      step_sum[s]     = '{0, 0, 0};
    end
    if (test_name == "throughput") begin
      plan_keep_lines();
    end
    start_watch();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c].capacity = test_name == "throughput" ? 1 << 20 : 1024;
        for (int r = 0; r < int'(readers); r++) begin
          if (test_name == "throughput") begin
            start_keeper(s, c);
          end else begin
            start_reader(s, c, r);
          end
        end
      end
    end
    if (test_name == "throughput") begin
      keep_warmup();
    end else begin
      repeat (500) @(posedge clk);
    end

    take_snapshot(first);
    window_on      = 1;
    watch.counting = 1;
    watch.sample_occupancy();
    repeat (window) @(posedge clk);
    window_on      = 0;
    watch.counting = 0;
    take_snapshot(last);
    settle_retries(last);
    report_throughput(first, last);

    stop_readers = 1'b1;
    while (readers_active != 0) begin
      @(posedge clk);
    end
    $display("throughput: readers stopped %0d cycles after the window", cycle - last.cycle);
    if (test_name == "throughput") begin
      drop_kept();
      $display("throughput: kept lines dropped %0d cycles after the window", cycle - last.cycle);
    end
  endtask

  // ===========================================================================
  // Credits during ACTIVATE
  // ===========================================================================

  // A credit that reaches a transmitter asking for the link no later than
  // the cycle in which its CXSACTIVEACK rises
  for (genvar s = 0; s < NUM_SOCKETS; s++) begin : g_activate_race
    logic [NUM_PORTS-1:0] ack_before;

    always @(posedge clk) begin
      ack_before <= tx_activeack[s];
      if (rst_n === 1'b1 && ref_model != null) begin
        for (int d = 0; d < NUM_PORTS; d++) begin
          if (tx_crdgnt[s][d] === 1'b1 && tx_activereq[s][d] === 1'b1 && ack_before[d] !== 1'b1) begin
            ref_model.hit("cp_credit_in_activate");
          end
        end
      end
    end
  end
