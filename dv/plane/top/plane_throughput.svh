// =============================================================================
// plane_throughput.svh : throughput workloads and occupancy report
// =============================================================================

  localparam real         THROUGHPUT_GOAL = 0.45;
  localparam int unsigned MISS_ENTRIES    = 192;
  localparam int unsigned EVICT_SLOTS     = 32;
  localparam int unsigned KEEP_FOOTPRINT  = 2;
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
      reg_read(s, hdr("CNT_ESCALATIONS_OFFSET"), snap.cnt_escalations[s]);
      reg_read(s, hdr("CNT_RETRIES_OFFSET"), snap.cnt_retries[s]);
    end
  endtask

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
    $display("throughput: full-set answers of the home filters are not visible at the top, and show only as requests sent again and recalls");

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

    lowest = rate[0];
    mean   = 0.0;
    foreach (rate[s]) begin
      mean  += rate[s] / NUM_SOCKETS;
      lowest = rate[s] < lowest ? rate[s] : lowest;
    end
    $display("throughput: %s workload, %0.3f remote reads per cycle per instance (lowest %0.3f), %0d readers a socket, 40-cycle hops, 80-cycle memory (make test TESTS=^scb_%s$)",
             test_name == "throughput" ? "keep-lines" : "load-and-evict", mean, lowest, readers * NUM_CLUSTERS,
             test_name);
    check(lowest >= THROUGHPUT_GOAL, SRC_TB,
          $sformatf("%s: %0.3f remote reads per cycle at the slowest instance (mean %0.3f), target %0.2f per instance",
                    test_name, lowest, mean, THROUGHPUT_GOAL));
    if (test_name == "throughput") begin
      check(real'(evictions) >= KEEP_EVICTING * real'(reads), SRC_TB,
            $sformatf("throughput: %0d evictions for %0d reads in the window, so fills did not all evict", evictions,
                      reads));
    end
  endtask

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
    window_on = 1;
    repeat (window) @(posedge clk);
    window_on = 0;
    take_snapshot(last);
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
