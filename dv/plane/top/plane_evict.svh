// =============================================================================
// plane_evict.svh : eviction, recall and writeback sink scenarios
// =============================================================================

  // ===========================================================================
  // Tag array geometry of the plane build
  // ===========================================================================

  localparam int unsigned TC_BANK_W = $clog2(TC_BANKS);
  localparam int unsigned TC_SET_W  = $clog2(TC_LINES_INST / TC_WAYS / TC_BANKS);
  localparam int unsigned HF_BANK_W = $clog2(HF_BANKS);
  localparam int unsigned HF_SET_W  = $clog2(HF_LINES_INST / HF_WAYS / HF_BANKS);

  localparam int unsigned EVICT_SOCKET   = 2;
  localparam int unsigned TC_LOW         = 'h0A4;
  localparam int unsigned TC_LOW_OTHER   = 'h0AC;
  localparam int unsigned HF_LOW         = 'h1D8;
  localparam int unsigned RECALL_HOME    = 0;
  localparam int unsigned PERSIST_HOME   = 7;
  localparam int unsigned VICTIM_STALL   = 500;
  localparam int unsigned PERSIST_MARGIN = 500;
  localparam int unsigned RECALL_START   = 1500;
  localparam int unsigned YIELD_HOLD     = 400;
  localparam int unsigned RECALL_END     = 4000;
  localparam int unsigned NEW_SOCKET     = 3;
  localparam int unsigned NEW_CLUSTER    = 8;
  localparam int unsigned SLOW_WRITE     = 800;
  localparam int unsigned RECALL_TIMEOUT = 250;
  localparam int unsigned FILL_SPACING   = 40;
  localparam int unsigned SERIAL_SPACING = 120;
  localparam int unsigned PARK_SPACING   = 20;
  localparam int unsigned TC_READERS     = 4;
  localparam int unsigned HOME_READERS   = 8;
  localparam int unsigned WATCH_LIMIT    = 6000;
  localparam int unsigned SINK_LINES     = 4;
  localparam int unsigned SINK_STALL     = 2500;
  localparam int unsigned OTHER_SET_MAX  = 1000;

  // Bank and set of a line as one number, per array
  function automatic int unsigned tc_slot(logic [LINE_ADDR_W-1:0] addr);
    logic [TC_BANK_W-1:0] bank;
    logic [TC_SET_W-1:0]  set;
    bank = addr[TC_BANK_W-1:0] ^ addr[TC_BANK_W+TC_SET_W +: TC_BANK_W];
    set  = addr[TC_BANK_W +: TC_SET_W];
    return int'(set) * TC_BANKS + int'(bank);
  endfunction

  function automatic int unsigned hf_slot(logic [LINE_ADDR_W-1:0] addr);
    logic [HF_BANK_W-1:0] bank;
    logic [HF_SET_W-1:0]  set;
    bank = addr[HF_BANK_W-1:0] ^ addr[HF_BANK_W+HF_SET_W +: HF_BANK_W];
    set  = addr[HF_BANK_W +: HF_SET_W];
    return int'(set) * HF_BANKS + int'(bank);
  endfunction

  // Line of plane 0 at `home` whose eleven low bits are `low`, so lines of
  // one `low` share their set in both arrays. The variant bits change the
  // plane hash, and bits 41:40 take it back to plane 0.
  function automatic logic [LINE_ADDR_W-1:0] set_line(int unsigned home, int unsigned low,
                                                      int unsigned variant);
    logic [LINE_ADDR_W-1:0] addr;
    addr = '0;
    addr[HOME_LSB - LINE_OFFSET_W +: SOCKET_W] = SOCKET_W'(home);
    addr[10:0]     = 11'(low);
    addr[12 +: 16] = 16'(variant);
    addr[41:40]    = plane_of(addr);
    return addr;
  endfunction

  // ===========================================================================
  // Settings and packet log
  // ===========================================================================

  int unsigned            way_limit;
  int unsigned            new_line_limit;
  int unsigned            home_write_latency;
  int unsigned            persist_timeout;
  logic [LINE_ADDR_W-1:0] evict_lines [$];
  logic [LINE_ADDR_W-1:0] new_lines   [$];
  bit                     side_stop;

  // Token packets of watched lines, as the creating socket sends them
  typedef struct {
    longint unsigned cycle;
    int unsigned     src;
    int unsigned     dst;
    tsy_cls_e        cls;
    int unsigned     tokens;
    bit              owner;
  } token_send_t;

  bit                     token_watch [logic [LINE_ADDR_W-1:0]];
  token_send_t            token_log   [logic [LINE_ADDR_W-1:0]][$];
  bit                     sink_window;
  int unsigned            sink_arrivals;
  bit                     sink_line [logic [LINE_ADDR_W-1:0]];

  function bit evict_test();
    return test_name inside {"tc_evict", "tc_evict_persist", "hf_recall", "hf_recall_full",
                             "hf_recall_persist", "hf_recall_race", "hf_recall_writeback", "wb_sink"};
  endfunction

  function void configure_evict();
    directed    = 1;
    watchdog    = 40_000;
    cache_lines = 64;
    if (!$value$plusargs("ways=%d", way_limit)) begin
      way_limit = TC_WAY_LIMIT_RST;
    end
    if (!$value$plusargs("new_lines=%d", new_line_limit)) begin
      new_line_limit = 0;
    end
  endfunction

  function void log_tokens(int unsigned socket, bit outbound, tsy_hdr_t hdr);
    if (hdr.opcode != OP_TOKENS) begin
      return;
    end
    if (outbound && int'(hdr.src) == int'(socket) && token_watch.exists(hdr.addr)) begin
      token_log[hdr.addr].push_back('{cycle: cycle, src: hdr.src, dst: hdr.dst, cls: tsy_cls_e'(hdr.cls),
                                      tokens: hdr.tokens, owner: hdr.owner});
    end
    if (!outbound && sink_window && hdr.cls == CLS_WB && int'(hdr.dst) == int'(socket) &&
        sink_line.exists(hdr.addr)) begin
      sink_arrivals++;
    end
  endfunction

  // ===========================================================================
  // Register setup
  // ===========================================================================

  // Writes out of range are clamped to 1 and 16
  task automatic set_way_limit(int unsigned s, int unsigned ways);
    reg_write(s, hdr("TC_WAY_LIMIT_OFFSET"), 0);
    reg_expect(s, "TC_WAY_LIMIT after writing 0", hdr("TC_WAY_LIMIT_OFFSET"), '1, 1);
    reg_write(s, hdr("TC_WAY_LIMIT_OFFSET"), 31);
    reg_expect(s, "TC_WAY_LIMIT after writing 31", hdr("TC_WAY_LIMIT_OFFSET"), '1, TC_WAYS);
    reg_write(s, hdr("TC_WAY_LIMIT_OFFSET"), ways);
    reg_expect(s, "TC_WAY_LIMIT", hdr("TC_WAY_LIMIT_OFFSET"), '1, ways);
  endtask

  // A fill that meets a full home filter set is ignored and sent again on
  // its requester's timeout, so every recall test but scb_hf_recall, which
  // keeps the default, shortens the timeout of every socket
  task set_recall_timeouts();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      set_timeout(s, RECALL_TIMEOUT);
    end
  endtask

  task setup_evict_scenario();
    if (test_name inside {"hf_recall_full", "hf_recall_race", "hf_recall_writeback"}) begin
      set_recall_timeouts();
    end
    case (test_name)
      "tc_evict": begin
        set_way_limit(EVICT_SOCKET, way_limit);
      end
      "tc_evict_persist": begin
        set_way_limit(EVICT_SOCKET, 1);
        set_timeout(4, 60);
      end
      "hf_recall_persist": begin
        reg_read(0, hdr("REQ_TIMEOUT_OFFSET"), persist_timeout);
      end
      "hf_recall_writeback": begin
        home_write_latency = homes[RECALL_HOME].write_latency;
        homes[RECALL_HOME].write_latency = SLOW_WRITE;
      end
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Directed steps
  // ===========================================================================

  // Remote socket, never the home, for the i-th line of a recall test
  function int unsigned holder_of(int unsigned home, int unsigned i);
    int unsigned socket;
    socket = (home + 1 + i % (NUM_SOCKETS - 1)) % NUM_SOCKETS;
    return socket;
  endfunction

  // Holder and writer of the i-th line of scb_hf_recall_persist, never the
  // home and never the same socket. Each socket writes at most three lines,
  // so a persistent slot stays free at every writer.
  function int unsigned persist_holder(int unsigned i);
    return (i + 3) % (NUM_SOCKETS - 1);
  endfunction

  function int unsigned persist_writer(int unsigned i);
    return i % (NUM_SOCKETS - 1);
  endfunction

  function int unsigned persist_cluster(int unsigned i);
    return 1 + i / (NUM_SOCKETS - 1);
  endfunction

  // Sixteen lines of one home filter set, each held at a remote socket
  function void park_lines(int unsigned home, int unsigned variant, bit stores);
    for (int i = 0; i < int'(HF_WAYS); i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = set_line(home, HF_LOW, variant + i);
      evict_lines.push_back(line);
      add_step(i * PARK_SPACING, holder_of(home, i), 4 + i / (NUM_SOCKETS - 1),
               stores || i % 4 == 0 ? STEP_STORE : STEP_LOAD, line);
    end
  endfunction

  // Further lines of the same set, each needing a recall. +new_lines
  // lowers their number.
  function void fill_set(int unsigned home, int unsigned variant, int unsigned count, longint unsigned at,
                         longint unsigned spacing);
    if (new_line_limit > 0 && new_line_limit < count) begin
      count = new_line_limit;
    end
    for (int i = 0; i < int'(count); i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = set_line(home, HF_LOW, variant + i);
      new_lines.push_back(line);
      add_step(at + i * spacing, holder_of(home, i + 3), 8 + i / (NUM_SOCKETS - 1), STEP_LOAD, line);
    end
  endfunction

  function void plan_evict_scenario();
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            count;
    evict_lines.delete();
    new_lines.delete();
    case (test_name)
      // Lines of four homes in one token cache set of socket 2, every other
      // one written, then read by four clusters of socket 6. Socket 2 reads
      // the first line again at the end. With one way the first two lines
      // are the side task's, in a phase of their own, and the further fills
      // keep 120 cycles apart, so that at most two of them contend for the
      // single way.
      "tc_evict": begin
        count = way_limit + 4;
        for (int i = 0; i < int'(count); i++) begin
          evict_lines.push_back(set_line(4 + i % 4, TC_LOW, 'h300 + i));
        end
        if (way_limit == 1) begin
          hold_phase();
          next_phase();
        end
        foreach (evict_lines[i]) begin
          if (way_limit > 1) begin
            add_step(i * FILL_SPACING, EVICT_SOCKET, i % NUM_CLUSTERS, i % 2 == 0 ? STEP_STORE : STEP_LOAD,
                     evict_lines[i]);
          end else if (i >= 2) begin
            add_step((i - 2) * SERIAL_SPACING, EVICT_SOCKET, i % NUM_CLUSTERS,
                     i % 2 == 0 ? STEP_STORE : STEP_LOAD, evict_lines[i]);
          end
        end
        next_phase();
        foreach (evict_lines[i]) begin
          add_step((i / TC_READERS) * 40, 6, i % TC_READERS, STEP_LOAD, evict_lines[i]);
        end
        next_phase();
        add_step(0, EVICT_SOCKET, 15, STEP_LOAD, evict_lines[0]);
      end

      "tc_evict_persist": begin
        evict_lines.push_back(set_line(5, TC_LOW, 'h310));
        evict_lines.push_back(set_line(6, TC_LOW, 'h311));
        footprint.push_back(evict_lines[0]);
        footprint.push_back(evict_lines[1]);
        token_watch[evict_lines[0]] = 1;
      end

      // The home reads every parked line on eight clusters while socket 5
      // writes four of them
      "hf_recall": begin
        park_lines(RECALL_HOME, 'h320, 0);
        next_phase();
        fill_set(RECALL_HOME, 'h330, 4, 0, 80);
        next_phase();
        foreach (evict_lines[i]) begin
          add_step((i / HOME_READERS) * 30, RECALL_HOME, 3 + i % HOME_READERS, STEP_LOAD, evict_lines[i]);
        end
        for (int i = 0; i < 4; i++) begin
          add_step(i * 50, 5, 9 + i, STEP_STORE, evict_lines[i]);
        end
      end

      // Every way of the set is recalled at once, while other sockets ask for
      // four of the victims
      "hf_recall_full": begin
        park_lines(RECALL_HOME, 'h340, 0);
        next_phase();
        fill_set(RECALL_HOME, 'h350, HF_WAYS, 0, 0);
        for (int i = 0; i < 4; i++) begin
          add_step(0, holder_of(RECALL_HOME, i + 1), 12, STEP_STORE, evict_lines[i]);
        end
      end

      // Every line of a full set is under another socket's persistent write
      // when a new line of the set is requested, so whichever victim the home
      // names, its recall meets an active request. The writes and the fill
      // are the side task's.
      "hf_recall_persist": begin
        for (int i = 0; i < int'(HF_WAYS); i++) begin
          line = set_line(PERSIST_HOME, HF_LOW, 'h360 + i);
          evict_lines.push_back(line);
          add_step(i * PARK_SPACING, persist_holder(i), 0, STEP_STORE, line);
        end
        line = set_line(PERSIST_HOME, HF_LOW, 'h360 + HF_WAYS);
        new_lines.push_back(line);
        footprint.push_back(line);
        next_phase();
        hold_phase();
      end

      "hf_recall_race": begin
        park_lines(RECALL_HOME, 'h380, 0);
        next_phase();
        fill_set(RECALL_HOME, 'h390, 8, 200, 60);
        hold_phase();
      end

      // The set is recalled while the local home is slow to write, and the
      // side task writes back each dirty line as its recall starts
      "hf_recall_writeback": begin
        park_lines(RECALL_HOME, 'h3A0, 1);
        next_phase();
        fill_set(RECALL_HOME, 'h3B0, HF_WAYS, 100, 25);
        hold_phase();
      end

      "wb_sink": begin
        for (int s = 1; s < NUM_SOCKETS; s++) begin
          for (int c = 0; c < int'(SINK_LINES); c++) begin
            line = make_addr(RECALL_HOME, 700 + s * SINK_LINES + c, 0);
            evict_lines.push_back(line);
            sink_line[line] = 1;
            footprint.push_back(line);
          end
        end
      end

      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Scenarios that need more than timed steps
  // ===========================================================================

  // Neither a fill behind a slow victim nor a fill of another set waits for
  // the eviction, which goes on in the background
  task side_tc_stall();
    logic [LINE_ADDR_W-1:0] other;
    longint unsigned        victim_start;
    longint unsigned        victim_done;
    longint unsigned        other_start;
    longint unsigned        other_done;
    other = set_line(4, TC_LOW_OTHER, 'h3F0);
    footprint.push_back(other);
    clusters[EVICT_SOCKET][0].store(evict_lines[0]);
    clusters[EVICT_SOCKET][0].snoop_delay = VICTIM_STALL;
    fork
      begin
        victim_start = cycle;
        clusters[EVICT_SOCKET][1].load(evict_lines[1]);
        victim_done = cycle;
      end
      begin
        repeat (100) @(posedge clk);
        other_start = cycle;
        clusters[EVICT_SOCKET][14].load(other);
        other_done = cycle;
      end
    join
    clusters[EVICT_SOCKET][0].snoop_delay = 0;
    $display("tc_evict: fill behind the slow victim %0d cycles from cycle %0d, other set %0d cycles from cycle %0d",
             victim_done - victim_start, victim_start, other_done - other_start, other_start);
    check(victim_done - victim_start < OTHER_SET_MAX && victim_done - victim_start < VICTIM_STALL, SRC_TB,
          $sformatf("tc_evict: the fill behind the slow victim took %0d cycles, so it waited for the eviction",
                    victim_done - victim_start));
    check(other_done - other_start < OTHER_SET_MAX, SRC_TB,
          $sformatf("tc_evict: a fill of another set took %0d cycles", other_done - other_start));

    // The slow victim's eviction ends before the next fills
    while (lines_held(EVICT_SOCKET) > way_limit && cycle < victim_start + 4 * VICTIM_STALL) begin
      @(posedge clk);
    end
    check(lines_held(EVICT_SOCKET) <= way_limit, SRC_TB,
          $sformatf("tc_evict: socket %0d still holds %0d lines of the set %0d cycles after the slow victim's fill",
                    EVICT_SOCKET, lines_held(EVICT_SOCKET), 4 * VICTIM_STALL));
  endtask

  // With one way the stall runs in a phase of its own, ahead of the fills
  task run_tc_evict();
    if (way_limit == 1) begin
      wait_phase(0);
      side_tc_stall();
      release_phase(0);
    end
  endtask

  // Socket 4's persistent write arrives while socket 2 evicts the line
  task side_tc_persist();
    clusters[EVICT_SOCKET][0].store(evict_lines[0]);
    clusters[EVICT_SOCKET][0].snoop_delay = VICTIM_STALL;
    fork
      clusters[EVICT_SOCKET][1].load(evict_lines[1]);
      begin
        repeat (50) @(posedge clk);
        clusters[4][0].store(evict_lines[0]);
      end
    join
    clusters[EVICT_SOCKET][0].snoop_delay = 0;
  endtask

  // Readers that load and drop every parked line, so transient requests
  // meet the recalls. A line that an engine entry holds is not recalled, so
  // a line left alone would take every recall.
  int unsigned spinners_open;

  task automatic spinner(int unsigned s, int unsigned c, logic [LINE_ADDR_W-1:0] line);
    while (!side_stop) begin
      clusters[s][c].load(line);
      clusters[s][c].idle(rand_range(10, 40));
      clusters[s][c].evict(line);
    end
    spinners_open--;
  endtask

  task automatic start_spinner(int unsigned s, int unsigned c, logic [LINE_ADDR_W-1:0] line);
    spinners_open++;
    fork
      spinner(s, c, line);
    join_none
  endtask

  // The readers spin from the start of the fills until every new line is
  // filled
  task side_recall_race();
    side_stop     = 0;
    spinners_open = 0;
    wait_phase(1);
    foreach (evict_lines[i]) begin
      start_spinner(holder_of(RECALL_HOME, i + 2), 12 + i / (NUM_SOCKETS - 1), evict_lines[i]);
    end
    while (!phase_steps_done(1, 1)) begin
      @(posedge clk);
    end
    side_stop = 1;
    while (spinners_open != 0) begin
      @(posedge clk);
    end
    release_phase(1);
  endtask

  task automatic start_sink_op(int unsigned k, bit store);
    fork
      if (store) begin
        clusters[1 + k / SINK_LINES][4 + k % SINK_LINES].store(evict_lines[k]);
      end else begin
        clusters[1 + k / SINK_LINES][4 + k % SINK_LINES].evict(evict_lines[k]);
      end
    join_none
  endtask

  // Each socket writes back four dirty lines at once while the home's mesh
  // takes no request and its home serves nothing. The stall ends once every
  // writeback has arrived and both crossing reads are done, or after
  // SINK_STALL cycles.
  task side_wb_sink();
    logic [LINE_ADDR_W-1:0] crossing [2];
    longint unsigned        crossing_done [2];
    longint unsigned        stall_end;
    crossing = '{make_addr(1, 790, 0), make_addr(3, 791, 0)};
    footprint.push_back(crossing[0]);
    footprint.push_back(crossing[1]);

    fork
      begin
        foreach (evict_lines[i]) begin
          start_sink_op(i, 1'b1);
        end
        wait fork;
      end
    join
    drain_settle("sink stores");

    // Stall and burst
    meshes[RECALL_HOME].backpressure[CH_REQ] = 100;
    homes[RECALL_HOME].stalled = 1;
    sink_window   = 1;
    sink_arrivals = 0;
    stall_end     = cycle + SINK_STALL;
    foreach (evict_lines[i]) begin
      start_sink_op(i, 1'b0);
    end

    // Responses from homes 1 and 3 cross socket 0 on their way to 2 and 4
    repeat (50) @(posedge clk);
    crossing_done = '{0, 0};
    fork
      begin
        clusters[2][12].load(crossing[0]);
        crossing_done[0] = cycle;
      end
      begin
        clusters[4][12].load(crossing[1]);
        crossing_done[1] = cycle;
      end
    join_none
    while (cycle < stall_end &&
           (sink_arrivals < evict_lines.size() || crossing_done[0] == 0 || crossing_done[1] == 0)) begin
      @(posedge clk);
    end
    $display("wb_sink: %0d of %0d writebacks arrived at socket %0d during the stall, crossing reads done at cycles %0d and %0d, stall until %0d",
             sink_arrivals, evict_lines.size(), RECALL_HOME, crossing_done[0], crossing_done[1], cycle);
    check(sink_arrivals == evict_lines.size(), SRC_TB,
          $sformatf("wb_sink: %0d of %0d writebacks reached socket %0d while its home stalled", sink_arrivals,
                    evict_lines.size(), RECALL_HOME));
    check(crossing_done[0] != 0 && crossing_done[1] != 0, SRC_TB,
          "wb_sink: a read crossing the stalled home socket did not complete during the stall");

    sink_window = 0;
    meshes[RECALL_HOME].backpressure[CH_REQ] = 0;
    homes[RECALL_HOME].stalled = 0;
    wait fork;
  endtask

  task automatic start_writeback(int unsigned i);
    fork
      clusters[holder_of(RECALL_HOME, i)][4 + i / (NUM_SOCKETS - 1)].evict(evict_lines[i]);
    join_none
  endtask

  // Each holder writes its line back in the cycle its recall leaves the
  // home, so the writeback crosses the recall on the links. The watch ends
  // once every new line is filled and no recall is open, as none can start
  // after that.
  task side_recall_writeback();
    bit              done [HF_WAYS];
    bit              recalling;
    bit              ended;
    longint unsigned start;
    foreach (done[i]) begin
      done[i] = 0;
    end
    wait_phase(1);
    start = cycle;
    ended = 0;
    fork
      begin
        while (!ended && cycle - start < WATCH_LIMIT) begin
          @(posedge clk);
          recalling = 0;
          foreach (evict_lines[i]) begin
            if (ref_model.line_of(evict_lines[i]).recall_active) begin
              recalling = 1;
              if (!done[i]) begin
                done[i] = 1;
                start_writeback(i);
              end
            end
          end
          ended = !recalling && phase_steps_done(1, 1);
        end
        wait fork;
      end
    join
    check(ended, SRC_TB, $sformatf("hf_recall_writeback: fills or recalls still open after %0d cycles",
                                   WATCH_LIMIT));
    release_phase(1);
  endtask

  // ---------------------------------------------------------------------------
  // Recall under a persistent request
  // ---------------------------------------------------------------------------

  int unsigned persist_stores_done;
  bit          persist_fill_done;

  task automatic persist_write(int unsigned i);
    clusters[persist_writer(i)][persist_cluster(i)].store(evict_lines[i]);
    persist_stores_done++;
  endtask

  task automatic start_persist_write(int unsigned i);
    fork
      persist_write(i);
    join_none
  endtask

  task automatic persist_fill();
    clusters[NEW_SOCKET][NEW_CLUSTER].load(new_lines[0]);
    persist_fill_done = 1;
  endtask

  function bit persist_acks_held();
    foreach (evict_lines[i]) begin
      if (!clusters[persist_writer(i)][persist_cluster(i)].ack_held) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function bit persist_recalls_open();
    foreach (evict_lines[i]) begin
      if (ref_model.line_of(evict_lines[i]).recall_active) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // While a writer's acknowledge is held its request stays active, so its
  // socket keeps every token of the line and a recall of the line must wait.
  // The first failure is reported and ends the checks.
  function bit check_yield(bit recalled [HF_WAYS]);
    plane_line entry;
    foreach (evict_lines[i]) begin
      entry = ref_model.line_of(evict_lines[i]);
      if (ref_model.held_by(evict_lines[i], persist_writer(i)) != NUM_TOKENS) begin
        fail(SRC_TB, $sformatf("hf_recall_persist: line %h, socket %0d holds %0d tokens at cycle %0d while its persistent write is active and its acknowledge held",
                               evict_lines[i], persist_writer(i),
                               ref_model.held_by(evict_lines[i], persist_writer(i)), cycle));
        return 0;
      end
      if (recalled[i] && !entry.recall_active) begin
        fail(SRC_TB, $sformatf("hf_recall_persist: the recall of line %h ended at cycle %0d while socket %0d's persistent write was active",
                               evict_lines[i], cycle, persist_writer(i)));
        return 0;
      end
    end
    return 1;
  endfunction

  // A yielded recall goes on once the writer has deactivated and ends with
  // every token and the owner token home
  function void check_recall_end(int unsigned i);
    plane_line entry;
    entry = ref_model.line_of(evict_lines[i]);
    check(entry.pdeacts[persist_writer(i)] > 0, SRC_TB,
          $sformatf("hf_recall_persist: the recall of line %h ended at cycle %0d before socket %0d deactivated",
                    evict_lines[i], cycle, persist_writer(i)));
    check(entry.held[PERSIST_HOME] == NUM_TOKENS && entry.owner_socket == int'(PERSIST_HOME), SRC_TB,
          $sformatf("hf_recall_persist: the recall of line %h ended at cycle %0d with %0d tokens home, owner token at socket %0d",
                    evict_lines[i], cycle, entry.held[PERSIST_HOME], entry.owner_socket));
  endfunction

  // The holders answer snoops only after the writers have escalated, and the
  // writers hold their acknowledges until the recall has been seen to yield
  task side_recall_persist();
    bit              recalled [HF_WAYS];
    bit              ended    [HF_WAYS];
    longint unsigned stall;
    longint unsigned start;
    int unsigned     recalls;
    bit              yielding;
    foreach (recalled[i]) begin
      recalled[i] = 0;
      ended[i]    = 0;
    end
    stall = ATTEMPTS_PERSIST * persist_timeout + PERSIST_MARGIN;
    wait_phase(1);

    // Sixteen persistent writes, each granted and held open
    foreach (evict_lines[i]) begin
      clusters[persist_holder(i)][0].snoop_delay             = stall;
      clusters[persist_writer(i)][persist_cluster(i)].hold_ack = 1;
    end
    persist_stores_done = 0;
    foreach (evict_lines[i]) begin
      start_persist_write(i);
    end
    start = cycle;
    while (!persist_acks_held() && cycle - start < 2 * stall) begin
      @(posedge clk);
    end
    check(persist_acks_held(), SRC_TB,
          $sformatf("hf_recall_persist: not every writer was granted its line within %0d cycles", 2 * stall));
    foreach (evict_lines[i]) begin
      clusters[persist_holder(i)][0].snoop_delay = 0;
      expect_escalation(evict_lines[i], persist_writer(i), 1);
      check(ref_model.active_owner(PERSIST_HOME, evict_lines[i]) == int'(persist_writer(i)), SRC_TB,
            $sformatf("hf_recall_persist: line %h has no active persistent write of socket %0d at the home when the set is full",
                      evict_lines[i], persist_writer(i)));
    end
    $display("cycle %0d: %0d persistent writes of set lines held open, new line %h requested", cycle,
             evict_lines.size(), new_lines[0]);

    // The new line meets the full set
    persist_fill_done = 0;
    fork
      persist_fill();
    join_none
    start = cycle;
    while (!persist_recalls_open() && cycle - start < RECALL_START) begin
      @(posedge clk);
    end
    check(persist_recalls_open(), SRC_TB,
          $sformatf("hf_recall_persist: no recall of a line of the full set within %0d cycles of the request for line %h",
                    RECALL_START, new_lines[0]));

    // Recalls yield while the writes stay active
    start    = cycle;
    yielding = 1;
    while (cycle - start < YIELD_HOLD) begin
      foreach (evict_lines[i]) begin
        if (ref_model.line_of(evict_lines[i]).recall_active && !recalled[i]) begin
          recalled[i] = 1;
          $display("cycle %0d: recall of line %h under socket %0d's persistent write", cycle, evict_lines[i],
                   persist_writer(i));
        end
      end
      if (yielding) begin
        yielding = check_yield(recalled);
      end
      @(posedge clk);
    end

    // Released writes deactivate and the recalls go on
    foreach (evict_lines[i]) begin
      clusters[persist_writer(i)][persist_cluster(i)].hold_ack = 0;
    end
    start = cycle;
    while ((persist_recalls_open() || !persist_fill_done || persist_stores_done < evict_lines.size()) &&
           cycle - start < RECALL_END) begin
      foreach (evict_lines[i]) begin
        if (ref_model.line_of(evict_lines[i]).recall_active) begin
          recalled[i] = 1;
        end else if (recalled[i] && !ended[i]) begin
          ended[i] = 1;
          check_recall_end(i);
        end
      end
      @(posedge clk);
    end
    recalls = 0;
    foreach (evict_lines[i]) begin
      if (recalled[i] && !ended[i] && !ref_model.line_of(evict_lines[i]).recall_active) begin
        ended[i] = 1;
        check_recall_end(i);
      end
      recalls += recalled[i];
    end
    $display("cycle %0d: %0d recalls of set lines, new line filled %0d, %0d of %0d writes done", cycle, recalls,
             persist_fill_done, persist_stores_done, evict_lines.size());
    check(!persist_recalls_open() && persist_fill_done && persist_stores_done == evict_lines.size(), SRC_TB,
          $sformatf("hf_recall_persist: recalls, the new line or the writes still open %0d cycles after the writers released",
                    RECALL_END));
    release_phase(1);
  endtask

  task run_evict_side();
    case (test_name)
      "tc_evict":            run_tc_evict();
      "tc_evict_persist":    side_tc_persist();
      "hf_recall_race":      side_recall_race();
      "hf_recall_writeback": side_recall_writeback();
      "hf_recall_persist":   side_recall_persist();
      "wb_sink":             side_wb_sink();
      default: ;
    endcase
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Lines of the test's set that a socket still holds tokens for
  function int unsigned lines_held(int unsigned s);
    int unsigned held;
    held = 0;
    foreach (evict_lines[i]) begin
      if (ref_model.held_by(evict_lines[i], s) > 0) begin
        held++;
      end
    end
    return held;
  endfunction

  task check_evict_scenario();
    logic [LINE_ADDR_W-1:0] line;
    longint unsigned        pact_at;
    int unsigned            after;
    if (!evict_test()) begin
      return;
    end
    drain_settle("evict checks");
    case (test_name)
      "tc_evict": begin
        foreach (evict_lines[i]) begin
          check(tc_slot(evict_lines[i]) == tc_slot(evict_lines[0]), SRC_TB,
                $sformatf("tc_evict: line %h is not in the set of line %h", evict_lines[i], evict_lines[0]));
        end
        $display("tc_evict: %0d ways, %0d lines, %0d evictions at socket %0d, %0d lines held at the end",
                 way_limit, evict_lines.size(), ref_model.tc_evictions[EVICT_SOCKET], EVICT_SOCKET,
                 lines_held(EVICT_SOCKET));
        check(lines_held(EVICT_SOCKET) <= way_limit, SRC_TB,
              $sformatf("tc_evict: socket %0d holds tokens of %0d lines of one set with %0d ways", EVICT_SOCKET,
                        lines_held(EVICT_SOCKET), way_limit));
        check(ref_model.tc_evictions[EVICT_SOCKET] >= evict_lines.size() - way_limit, SRC_TB,
              $sformatf("tc_evict: %0d evictions at socket %0d, at least %0d expected",
                        ref_model.tc_evictions[EVICT_SOCKET], EVICT_SOCKET, evict_lines.size() - way_limit));
        expect_cover("cp_tc_evict_owner");
      end

      // Tokens that socket 2 sends once socket 4's write is known go to
      // socket 4, never home
      "tc_evict_persist": begin
        line = evict_lines[0];
        expect_escalation(line, 4, 1);
        pact_at = ref_model.line_of(line).pact_cycle[4];
        after   = 0;
        for (int i = 0; token_log.exists(line) && i < token_log[line].size(); i++) begin
          if (token_log[line][i].src == EVICT_SOCKET && token_log[line][i].cycle > pact_at + table_lag) begin
            after++;
            check(token_log[line][i].dst == 4 && token_log[line][i].cls == CLS_RSP, SRC_TB,
                  $sformatf("line %h: socket %0d sends %0d tokens to socket %0d on class %0d at cycle %0d, under the persistent write of socket 4 from cycle %0d",
                            line, EVICT_SOCKET, token_log[line][i].tokens, token_log[line][i].dst,
                            token_log[line][i].cls, token_log[line][i].cycle, pact_at));
          end
        end
        check(after > 0, SRC_TB,
              $sformatf("tc_evict_persist: socket %0d sent no tokens of line %h after the persistent write", EVICT_SOCKET,
                        line));
        check(clusters[4][0].stores == 1, SRC_TB, "tc_evict_persist: the writer at socket 4 did not store");
      end

      "hf_recall", "hf_recall_full", "hf_recall_race", "hf_recall_writeback": begin
        foreach (evict_lines[i]) begin
          check(hf_slot(evict_lines[i]) == hf_slot(evict_lines[0]), SRC_TB,
                $sformatf("%s: line %h is not in the home filter set of line %h", test_name, evict_lines[i],
                          evict_lines[0]));
        end
        $display("%s: %0d recalls by socket %0d for %0d new lines", test_name, ref_model.recalled[RECALL_HOME],
                 RECALL_HOME, new_lines.size());
        if (test_name != "hf_recall_writeback") begin
          check(ref_model.recalled[RECALL_HOME] >= new_lines.size(), SRC_TB,
                $sformatf("%s: %0d recalls by socket %0d, at least %0d expected", test_name,
                          ref_model.recalled[RECALL_HOME], RECALL_HOME, new_lines.size()));
        end
        case (test_name)
          "hf_recall":           expect_cover("cp_recall_dirty");
          "hf_recall_race":      expect_cover("cp_recall_transient_race");
          "hf_recall_writeback": expect_cover("cp_recall_writeback");
          default: ;
        endcase
      end

      "hf_recall_persist": begin
        foreach (evict_lines[i]) begin
          check(hf_slot(evict_lines[i]) == hf_slot(new_lines[0]), SRC_TB,
                $sformatf("hf_recall_persist: line %h is not in the home filter set of line %h", evict_lines[i],
                          new_lines[0]));
          check(clusters[persist_writer(i)][persist_cluster(i)].stores == 1, SRC_TB,
                $sformatf("hf_recall_persist: the writer of line %h at socket %0d did not store", evict_lines[i],
                          persist_writer(i)));
        end
        check(ref_model.recalled[PERSIST_HOME] > 0, SRC_TB,
              $sformatf("hf_recall_persist: no recall by socket %0d", PERSIST_HOME));
        expect_cover("cp_recall_under_persistent");
      end

      default: ;
    endcase

    // The slow home writes at its own pace again for the drain, as stalled
    // clusters answer it at once
    if (test_name == "hf_recall_writeback") begin
      homes[RECALL_HOME].write_latency = home_write_latency;
    end
  endtask

  // Each OP_PACT in the recall entry is one recall
  task check_recall_counters();
    int unsigned value;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      reg_read(s, hdr("CNT_RECALLS_OFFSET"), value);
      check(value == ref_model.recalled[s], SRC_TB,
            $sformatf("socket %0d: CNT_RECALLS reads %0d, %0d OP_PACT of the recall entry sent", s, value,
                      ref_model.recalled[s]));
    end
  endtask

  // With every copy flushed and every token home, memory holds the latest
  // store, because dirty data always reaches the local home
  function void check_memory();
    if (!evict_test()) begin
      return;
    end
    foreach (footprint[i]) begin
      check(homes[home_of(footprint[i])].read_memory(footprint[i]) == ref_model.line_of(footprint[i]).value,
            SRC_TB, $sformatf("line %h: memory of home socket %0d is not the latest store at the end", footprint[i],
                              home_of(footprint[i])));
    end
  endfunction
