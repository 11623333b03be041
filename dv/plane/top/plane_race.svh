// =============================================================================
// plane_race.svh : engine answer raced by a cancelling home snoop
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
  // entry hands its data and tokens on.
  task automatic race_pair(int unsigned k);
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

  task run_engine_race();
    int unsigned in_data;
    int unsigned before_data;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      set_timeout(s, RACE_TIMEOUT);
    end
    for (int g = 0; g < int'(RACE_PAIRS / RACE_GROUP); g++) begin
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
             RACE_PAIRS, in_data, before_data, ref_model.escalations);
    expect_cover("cp_snoop_after_engine_data");
    expect_cover("cp_engine_read_under_snoop");
  endtask
