// =============================================================================
// plane_race.svh : engine and snoop races at the bridge
// =============================================================================

  localparam int unsigned RACE_HOME     = 0;
  localparam int unsigned RACE_PAIRS    = 32;
  localparam int unsigned RACE_GROUP    = 8;
  localparam int unsigned RACE_TIMEOUT  = 200;
  localparam int unsigned RACE_BEFORE   = 5;
  localparam int unsigned RACE_DATA_MAX = 4000;

  // Pair k: a remote cluster writes a line with every token at the home, and
  // a cluster of the home writes it too. Even pairs start the home's writer
  // 0 to 75 cycles after the remote one, so its snoop meets the
  // request-engine entry before or while the entry reads through the local
  // home. Odd pairs start it 0 to 15 cycles after the local home has
  // answered the entry's read, so the snoop reaches the bridge while the
  // entry hands its data and tokens on. Verilator shares the variables of
  // an inlined automatic task among its concurrent calls, so the task is
  // kept out of line.
  task automatic race_pair(int unsigned k); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            remote;
    int unsigned            remote_cluster;
    int unsigned            home_cluster;
    int unsigned            reader;
    int unsigned            delta;
    bit                     after_data;
    longint unsigned        remote_stores;
    longint unsigned        home_stores;
    longint unsigned        started;

    line           = make_addr(RACE_HOME, 600 + k, 0);
    remote         = 1 + k % (NUM_SOCKETS - 1);
    remote_cluster = k % RACE_GROUP;
    home_cluster   = RACE_GROUP + k % RACE_GROUP;
    reader         = 1 + (k + 3) % (NUM_SOCKETS - 1);
    after_data     = k % 2;
    delta          = (k / 2) * (after_data ? 1 : RACE_BEFORE);
    remote_stores  = clusters[remote][remote_cluster].stores;
    home_stores    = clusters[RACE_HOME][home_cluster].stores;
    check(ref_model.held_by(line, RACE_HOME) == NUM_TOKENS, SRC_TB,
          $sformatf("engine_cancel_race: line %h starts with %0d tokens at its home", line,
                    ref_model.held_by(line, RACE_HOME)));

    started = cycle;
    fork
      clusters[remote][remote_cluster].store(line);
      begin
        if (after_data) begin
          while (ref_model.line_of(line).engine_data_at <= started && cycle - started < RACE_DATA_MAX) begin
            @(posedge clk);
          end
          check(ref_model.line_of(line).engine_data_at > started, SRC_TB,
                $sformatf("engine_cancel_race: line %h, no engine data within %0d cycles", line,
                          RACE_DATA_MAX));
        end
        repeat (delta) @(posedge clk);
        clusters[RACE_HOME][home_cluster].store(line);
      end
    join

    check(clusters[remote][remote_cluster].stores == remote_stores + 1, SRC_TB,
          $sformatf("engine_cancel_race: line %h, the store of socket %0d cluster %0d did not complete", line, remote,
                    remote_cluster));
    check(clusters[RACE_HOME][home_cluster].stores == home_stores + 1, SRC_TB,
          $sformatf("engine_cancel_race: line %h, the store of home cluster %0d did not complete", line,
                    home_cluster));

    // A third socket reads the last value written
    clusters[reader][RACE_GROUP + k % RACE_GROUP].load(line);
    footprint.push_back(line);
  endtask

  task automatic start_race_pair(int unsigned k);
    fork
      race_pair(k);
    join_none
  endtask

  // +race_pairs takes fewer pairs, in whole groups from the first, so the
  // offsets of the later groups are left out
  task run_engine_race();
    int unsigned in_data;
    int unsigned before_data;
    int unsigned pairs;
    pairs = RACE_PAIRS;
    void'($value$plusargs("race_pairs=%d", pairs));
    if (pairs < RACE_GROUP || pairs > RACE_PAIRS) begin
      pairs = RACE_PAIRS;
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      set_timeout(s, RACE_TIMEOUT);
    end
    for (int g = 0; g < int'(pairs / RACE_GROUP); g++) begin
      fork
        begin
          for (int i = 0; i < int'(RACE_GROUP); i++) begin
            start_race_pair(g * RACE_GROUP + i);
          end
          wait fork;
        end
      join
    end
    in_data     = ref_model.cover_count["cp_snoop_after_engine_data"];
    before_data = ref_model.cover_count["cp_engine_read_under_snoop"];
    $display("engine_cancel_race: %0d pairs, %0d home snoops after the entry's data, %0d entry reads under a home snoop, %0d escalations",
             pairs / RACE_GROUP * RACE_GROUP, in_data, before_data, ref_model.escalations);
    expect_cover("cp_snoop_after_engine_data");
    expect_cover("cp_engine_read_under_snoop");
  endtask

  // ===========================================================================
  // Owner's writeback against a remote request
  // ===========================================================================

  localparam int unsigned OWNER_HOME    = 0;
  localparam int unsigned OWNER_HOLDER  = 3;
  localparam int unsigned OWNER_LINES   = 8;
  localparam int unsigned OWNER_TRIGGER = 2000;

  // Cycle at which a remote request of a watched line reached the holder's
  // pins, and at which the holder's bridge snooped its cluster for it
  bit              owner_watch      [logic [LINE_ADDR_W-1:0]];
  longint unsigned owner_request_in [logic [LINE_ADDR_W-1:0]];
  longint unsigned owner_snoop_out  [logic [LINE_ADDR_W-1:0]];

  function void watch_owner_packet(int unsigned socket, bit outbound, tsy_hdr_t hdr);
    if (!outbound && socket == OWNER_HOLDER && hdr.opcode inside {OP_GETS, OP_GETM} &&
        owner_watch.exists(hdr.addr) && !owner_request_in.exists(hdr.addr)) begin
      owner_request_in[hdr.addr] = cycle;
    end
  endfunction

  function void watch_owner_snoop(int unsigned socket, int unsigned channel, mesh_dir_e dir,
                                  logic [LINE_ADDR_W-1:0] addr);
    if (socket == OWNER_HOLDER && channel == CH_SNP && dir == DIR_FROM_BRIDGE && owner_watch.exists(addr) &&
        owner_request_in.exists(addr) && !owner_snoop_out.exists(addr)) begin
      owner_snoop_out[addr] = cycle;
    end
  endfunction

  bit owner_written [OWNER_LINES];

  // The holder's writeback of line k, on the trigger of its pair
  task automatic owner_writeback(int unsigned k, logic [LINE_ADDR_W-1:0] line, bit at_snoop);
    longint unsigned started;
    started = cycle;
    while (!(at_snoop ? owner_snoop_out.exists(line) : owner_request_in.exists(line)) &&
           cycle - started < OWNER_TRIGGER) begin
      @(posedge clk);
    end
    check(at_snoop ? owner_snoop_out.exists(line) : owner_request_in.exists(line), SRC_TB,
          $sformatf("failed_snoop_owner: line %h, no %s at socket %0d after %0d cycles", line,
                    at_snoop ? "snoop of the cluster" : "remote request", OWNER_HOLDER, OWNER_TRIGGER));
    if (!at_snoop) begin
      repeat (2 * k) @(posedge clk);
    end
    clusters[OWNER_HOLDER][k].evict(line);
    owner_written[k] = 1;
  endtask

  task automatic start_owner_writeback(int unsigned k, logic [LINE_ADDR_W-1:0] line, bit at_snoop);
    fork
      owner_writeback(k, line, at_snoop);
    join_none
  endtask

  // Line k is written by cluster k of the holder, so the holder's socket
  // has every token and the cluster the dirty copy. A remote socket then
  // reads (even k) or writes (odd k) the line, and the cluster writes it
  // back 0 to 6 cycles after the request reached the holder's pins (k < 4)
  // or in the cycle the bridge's snoop leaves for it (k >= 4), so the snoop
  // finds the copy leaving and returns no data. The writeback runs as a
  // process of its own and not in a fork of this task, because Verilator
  // 5.052 shares the variables of an automatic task that holds a fork
  // between its concurrent calls.
  task automatic owner_pair(int unsigned k);
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            requester;
    int unsigned            reader;
    longint unsigned        stores_before;

    line          = make_addr(OWNER_HOME, 660 + k, 0);
    requester     = (OWNER_HOLDER + 1 + k % 3) % NUM_SOCKETS;
    reader        = (OWNER_HOLDER + 4 + k % 3) % NUM_SOCKETS;
    stores_before = clusters[requester][k].stores;
    check(clusters[OWNER_HOLDER][k].cache.exists(line) && clusters[OWNER_HOLDER][k].cache[line].dirty, SRC_TB,
          $sformatf("failed_snoop_owner: cluster %0d of socket %0d does not hold line %h dirty", k, OWNER_HOLDER,
                    line));

    owner_watch[line] = 1;
    owner_written[k]  = 0;
    start_owner_writeback(k, line, k >= OWNER_LINES / 2);
    if (k % 2 == 0) begin
      clusters[requester][k].load(line);
    end else begin
      clusters[requester][k].store(line);
    end
    while (!owner_written[k]) begin
      @(posedge clk);
    end
    owner_watch.delete(line);

    if (k % 2 == 0) begin
      check(clusters[requester][k].cache.exists(line), SRC_TB,
            $sformatf("failed_snoop_owner: line %h, the read of socket %0d cluster %0d did not complete", line,
                      requester, k));
    end else begin
      check(clusters[requester][k].stores == stores_before + 1, SRC_TB,
            $sformatf("failed_snoop_owner: line %h, the store of socket %0d cluster %0d did not complete", line,
                      requester, k));
    end

    // A third socket reads the last value written
    clusters[reader][k].load(line);
  endtask

  task automatic start_owner_pair(int unsigned k);
    fork
      owner_pair(k);
    join_none
  endtask

  task run_failed_snoop_owner();
    longint unsigned crossed;
    for (int k = 0; k < int'(OWNER_LINES); k++) begin
      footprint.push_back(make_addr(OWNER_HOME, 660 + k, 0));
    end
    fork
      begin
        for (int k = 0; k < int'(OWNER_LINES); k++) begin
          start_owner_store(k);
        end
        wait fork;
      end
    join
    drain_settle("owner stores");

    fork
      begin
        for (int k = 0; k < int'(OWNER_LINES); k++) begin
          start_owner_pair(k);
        end
        wait fork;
      end
    join

    crossed = 0;
    for (int k = 0; k < int'(OWNER_LINES); k++) begin
      crossed += clusters[OWNER_HOLDER][k].snoops_crossed;
    end
    $display("failed_snoop_owner: %0d of %0d snoops of socket %0d met the cluster's writeback", crossed,
             OWNER_LINES, OWNER_HOLDER);
    check(crossed > 0, SRC_TB, "failed_snoop_owner: no snoop met a writeback (scenario not reached)");
  endtask

  task automatic start_owner_store(int unsigned k);
    fork
      clusters[OWNER_HOLDER][k].store(make_addr(OWNER_HOME, 660 + k, 0));
    join_none
  endtask
