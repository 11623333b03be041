// =============================================================================
// plane_pkg.sv : plane testbench types, checks and reference model
// =============================================================================

package plane_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Mesh geometry at reset values of MESH_NODE
  // ===========================================================================

  localparam int unsigned HOME_NODE   = 'h10;
  localparam int unsigned BRIDGE_NODE = 'h20;
  localparam int unsigned HOME_LSB    = 49;
  localparam int unsigned MESH_CREDITS = 15;

  // Clock period of the testbench, for waits of many cycles
  localparam int unsigned CLOCK_PERIOD = 10;

  // Channel numbers, in the order of section 4 of the specification
  localparam int unsigned CH_REQ = 0;
  localparam int unsigned CH_RSP = 1;
  localparam int unsigned CH_SNP = 2;
  localparam int unsigned CH_DAT = 3;
  localparam int unsigned NUM_CH = 4;

  localparam int unsigned MFLIT_W = $bits(tsy_mdat_t);
  typedef logic [MFLIT_W-1:0] mflit_t;

  // Where a mesh flit travels, seen from the bridge port
  typedef enum int {
    DIR_TO_BRIDGE,
    DIR_FROM_BRIDGE,
    DIR_LOCAL
  } mesh_dir_e;

  // Source of a reported error, so a planted-fault test can ask who saw it
  typedef enum int {
    SRC_TB,
    SRC_AGENT,
    SRC_REF
  } err_src_e;

  // ===========================================================================
  // Shared counters
  // ===========================================================================

  int unsigned     error_count;
  int unsigned     check_count;
  int unsigned     ref_detections;
  int unsigned     agent_detections;
  longint unsigned cycle;

  // Errors become notes and are counted when a planted fault is expected
  bit              expect_fault;

  // First error, for the failure report
  string           first_error;
  longint unsigned first_error_cycle;

  // Line whose every event is printed, from +trace=<hex line address>
  logic [LINE_ADDR_W-1:0] trace_addr = '1;

  function automatic void trace(logic [LINE_ADDR_W-1:0] addr, string msg);
    if (addr == trace_addr) begin
      $display("cycle %0d: %h: %s", cycle, addr, msg);
    end
  endfunction

  function automatic void fail(err_src_e source, string msg);
    if (expect_fault) begin
      $display("cycle %0d: detected: %s", cycle, msg);
      if (source == SRC_REF) begin
        ref_detections++;
      end else begin
        agent_detections++;
      end
    end else begin
      $error("cycle %0d: %s", cycle, msg);
      if (error_count == 0) begin
        first_error       = msg;
        first_error_cycle = cycle;
      end
      error_count++;
    end
  endfunction

  function automatic void check(bit condition, err_src_e source, string msg);
    check_count++;
    if (!condition) begin
      fail(source, msg);
    end
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // One xorshift stream seeded from +seed, the same in both simulators
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h2545_f491_4f6c_dd1d ^ ({32'd0, seed} << 24) ^ {32'd0, seed};
    if (rng_state == 0) begin
      rng_state = 1;
    end
    repeat (8) void'(rand32());
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // ===========================================================================
  // Addresses and data
  // ===========================================================================

  function automatic int unsigned home_of(logic [LINE_ADDR_W-1:0] addr);
    return addr[HOME_LSB - LINE_OFFSET_W +: SOCKET_W];
  endfunction

  // Line of plane `plane` homed at `home`, with an index below the home bits
  function automatic logic [LINE_ADDR_W-1:0] make_addr(int unsigned home, int unsigned index,
                                                       int unsigned plane);
    logic [LINE_ADDR_W-1:0] addr;
    addr = '0;
    addr[HOME_LSB - LINE_OFFSET_W +: SOCKET_W] = SOCKET_W'(home);
    addr[2 +: 30] = 30'(index);
    addr[1:0] = plane_of(addr) ^ PLANE_W'(plane);
    return addr;
  endfunction

  // Memory contents before any store
  function automatic logic [LINE_W-1:0] initial_value(logic [LINE_ADDR_W-1:0] addr);
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 64; i++) begin
      value[i*64 +: 64] = {16'hC0DE, 2'(0), addr} ^ 64'(i);
    end
    return value;
  endfunction

  // Value of one store by one cluster
  function automatic logic [LINE_W-1:0] store_value(int unsigned socket, int unsigned cluster,
                                                    int unsigned number);
    logic [LINE_W-1:0] value;
    for (int i = 0; i < LINE_W / 64; i++) begin
      value[i*64 +: 64] = {8'h5A, 8'(socket), 8'(cluster), 8'(i), 32'(number)};
    end
    return value;
  endfunction

  function automatic string state_name(tsy_mstate_e state);
    case (state)
      MST_I:   return "I";
      MST_SC:  return "SC";
      MST_SO:  return "SO";
      MST_UC:  return "UC";
      MST_UD:  return "UD";
      default: return "?";
    endcase
  endfunction

  function automatic bit has_responsibility(tsy_mstate_e state);
    return state inside {MST_SO, MST_UC, MST_UD};
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Per line: tokens held by each socket and in flight, the owner token,
  // every cluster copy seen on the meshes, and the latest stored value.
  class plane_line;
    int              held       [NUM_SOCKETS];
    int              flight;
    int              owner_socket;
    bit              owner_flight;
    tsy_mstate_e     copy       [NUM_SOCKETS][NUM_CLUSTERS];
    logic [LINE_W-1:0] value;
    longint unsigned pact_cycle [NUM_SOCKETS];
    bit              pact_valid [NUM_SOCKETS];
    int unsigned     pacts      [NUM_SOCKETS][2];
    longint unsigned owner_since;
    int unsigned     pdeacts    [NUM_SOCKETS];

    // Eviction and recall: a bridge's MSNP_CLEAN_INV since the socket last
    // received tokens, the home's own recall, and writes open at its home
    bit              clean_inv  [NUM_SOCKETS];
    bit              asking     [NUM_SOCKETS];
    bit              recall_active;
    bit              recall_yielded;
    longint unsigned recall_cycle;
    int              recall_slot;
    int unsigned     home_writes;

    // Home snoops and request-engine reads at the home: a transient attempt
    // of the home since its snoop was last granted, the home's snoops open,
    // a snoop retried and not yet granted, the arrival of the first snoop
    // not yet granted, a bridge read waiting for the local home, and the
    // data of that read not yet sent on
    bit              home_tried;
    int unsigned     home_snoops_open;
    bit              home_retried;
    longint unsigned home_snoop_since;
    bit              engine_read_open;
    bit              engine_data_held;
    longint unsigned engine_data_at;

    // Persistent table of each socket: last change of an entry of the line,
    // the socket whose request is active for the line (-1 for none), the
    // counted cycle from which it has been, and the last change of another
    // socket's entry of the line
    longint unsigned table_changed [NUM_SOCKETS];
    int              active_of     [NUM_SOCKETS];
    longint unsigned active_from   [NUM_SOCKETS];
    longint unsigned foreign_at    [NUM_SOCKETS];

    // First MSNP_CLEAN_INV of the socket's current eviction of the line
    longint unsigned evict_since [NUM_SOCKETS];

    // Steps of the socket's last miss: its first broadcast and the first
    // tokens that reached it after that broadcast
    longint unsigned ask_at      [NUM_SOCKETS];
    longint unsigned answer_at   [NUM_SOCKETS];

    // Response packets of the line in flight to each socket
    int unsigned     responses_to [NUM_SOCKETS];

    function new(logic [LINE_ADDR_W-1:0] addr);
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        held[s]       = 0;
        pact_valid[s] = 0;
        pacts[s]      = '{0, 0};
        pdeacts[s]    = 0;
        clean_inv[s]  = 0;
        asking[s]     = 0;
        table_changed[s] = 0;
        active_of[s]     = -1;
        active_from[s]   = 0;
        foreign_at[s]    = 0;
        evict_since[s]   = 0;
        ask_at[s]        = 0;
        answer_at[s]     = 0;
        responses_to[s] = 0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          copy[s][c] = MST_I;
        end
      end
      held[home_of(addr)] = NUM_TOKENS;
      owner_socket        = home_of(addr);
      owner_flight        = 0;
      owner_since         = 0;
      flight              = 0;
      recall_active       = 0;
      recall_yielded      = 0;
      recall_cycle        = 0;
      recall_slot         = -1;
      home_writes         = 0;
      home_tried          = 0;
      home_snoops_open    = 0;
      home_retried        = 0;
      home_snoop_since    = 0;
      engine_read_open    = 0;
      engine_data_held    = 0;
      engine_data_at      = 0;
      value               = initial_value(addr);
    endfunction
  endclass

  // One entry of a persistent table, as the socket holding the table sees it
  typedef struct {
    bit                     valid;
    bit                     marked;
    bit                     write;
    logic [LINE_ADDR_W-1:0] line;
    longint unsigned        valid_at;
    longint unsigned        marked_at;
  } ptable_entry_t;

  // A cluster request open at a bridge, in the order of its line's queue
  typedef struct {
    int unsigned     cluster;
    int unsigned     txn;
    tsy_mreq_op_e    opcode;
    longint unsigned arrived;
    bit              answered;
  } order_entry_t;

  localparam int unsigned RECALL_MISS_SLOTS = 2;

  localparam int unsigned BCAST_PACT   = 0;
  localparam int unsigned BCAST_PDEACT = 1;

  // Cover points of the reference model, as named in the test plan and in
  // dv/cover_points.list
  localparam int unsigned NUM_COVER_POINTS = 42;
  localparam string COVER_NAMES[NUM_COVER_POINTS] = '{
      "cp_tokens_owner_dirty",
      "cp_tokens_owner_clean",
      "cp_tokens_shared_data",
      "cp_tokens_without_data",
      "cp_tokens_writeback",
      "cp_tokens_last_token",
      "cp_grant_sc",
      "cp_grant_so",
      "cp_grant_uc",
      "cp_grant_ud",
      "cp_clean_unique_kept",
      "cp_home_shared",
      "cp_home_unique",
      "cp_home_data",
      "cp_home_retry",
      "cp_request_gets",
      "cp_request_getm",
      "cp_store_remote",
      "cp_store_home",
      "cp_persistent_active",
      "cp_persistent_two_active",
      "cp_persistent_read",
      "cp_persistent_write",
      "cp_persistent_marked",
      "cp_tokens_to_persistent",
      "cp_queued_at_deact",
      "cp_split_at_escalation",
      "cp_pact_over_response",
      "cp_late_response",
      "cp_tc_evict",
      "cp_tc_evict_owner",
      "cp_recall",
      "cp_recall_dirty",
      "cp_recall_under_persistent",
      "cp_recall_transient_race",
      "cp_recall_writeback",
      "cp_recall_other_slot",
      "cp_engine_read_under_snoop",
      "cp_snoop_after_engine_data",
      "cp_late_response_home",
      "cp_tokens_to_lowest",
      "cp_credit_in_activate"
  };

  // The cover group is left to the four-state simulator, because with a
  // covergroup declared Verilator 5.052 no longer finds std::mailbox
`ifndef VERILATOR
  covergroup plane_cover with function sample (int unsigned index);
    coverpoint index {bins point[] = {[0 : NUM_COVER_POINTS - 1]};}
  endgroup
`endif

  // Listener that a test may attach to see every packet and mesh flit
  // before the model takes it
  virtual class plane_watch;
    pure virtual function void packet(int unsigned socket, int unsigned port, bit outbound, tsy_pkt_t pkt);
    pure virtual function void mesh(int unsigned socket, int unsigned channel, mesh_dir_e dir, mflit_t flit);
  endclass

  class plane_ref_model;

    plane_line       lines [logic [LINE_ADDR_W-1:0]];
    plane_watch      watch;

    // Bound on a persistent request and on any cluster wait, in cycles
    longint unsigned wait_bound;
    bit              check_bound;
    longint unsigned longest_wait;
    longint unsigned request_start [NUM_SOCKETS][NUM_CLUSTERS];
    bit              request_open  [NUM_SOCKETS][NUM_CLUSTERS];
    logic [LINE_ADDR_W-1:0] request_addr [NUM_SOCKETS][NUM_CLUSTERS];
    bit              request_bridge [NUM_SOCKETS][NUM_CLUSTERS];

    // Persistent tables of every socket: [holder][sender][slot]. The sender's
    // own table changes when the broadcast leaves its first port, every other
    // table when the broadcast arrives at its pins.
    ptable_entry_t   ptable        [NUM_SOCKETS][NUM_SOCKETS][PT_ENTRIES];
    int unsigned     copies_out    [NUM_SOCKETS][2][PT_ENTRIES];

    // Cycles that a table in the bridge may lag the pins, for the checks that
    // compare a sent packet with what the socket's table already holds
    longint unsigned table_lag;

    // Check that tokens answer only the active persistent request, and the
    // counted cycles after which a response must follow a change of it
    bit              check_lowest;
    longint unsigned rsp_lag;

    // Cycles in which a link port of the socket could not send a response,
    // which the testbench counts and the response bound leaves out
    longint unsigned stalled_cycles [NUM_SOCKETS];

    // Recalls that a socket runs in its miss slots
    int unsigned     recall_miss_slots [NUM_SOCKETS];

    // Per socket: escalations, completed cluster requests, of which those
    // that entered the bridge, and requests still queued at a deactivation
    longint unsigned escalated     [NUM_SOCKETS];
    longint unsigned recalled      [NUM_SOCKETS];
    longint unsigned completed     [NUM_SOCKETS];
    longint unsigned completed_bridge [NUM_SOCKETS];

    // Token cache evictions per socket: tokens sent home on CLS_WB after the
    // bridge snooped the line out of its clusters
    longint unsigned tc_evictions  [NUM_SOCKETS];

    // Occupancy seen at the pins, summed over finished intervals: cycles
    // from the first MSNP_CLEAN_INV of an eviction to its tokens leaving,
    // and from a recall's OP_PACT to its OP_PDEACT
    longint unsigned evict_cycles  [NUM_SOCKETS];
    longint unsigned recall_cycles [NUM_SOCKETS];
    int unsigned     recalls_open  [NUM_SOCKETS];
    int unsigned     recalls_peak  [NUM_SOCKETS];

    // Lines of the local home's snoops of the bridge, by socket and txn
    logic [LINE_ADDR_W-1:0] home_snoop_line [NUM_SOCKETS][256];
    bit              home_snoop_open [NUM_SOCKETS][256];
    logic [LINE_ADDR_W-1:0] bridge_read_line [NUM_SOCKETS][256];

    // Lines of the bridge's MREQ_WRITE_LINE requests still waiting for
    // MRSP_WRITE_ACK, by socket and txn
    logic [LINE_ADDR_W-1:0] write_line [NUM_SOCKETS][256];
    bit              write_open    [NUM_SOCKETS][256];

    // Arrival order of each line's cluster requests at a bridge's request
    // pins (+check_order): the open requests by socket and line, and the
    // line of each open request by socket, cluster and txn
    bit              check_order;
    order_entry_t    order_queue [logic [LINE_ADDR_W+2:0]][$];
    logic [LINE_ADDR_W-1:0] order_line [int unsigned];
    longint unsigned order_checked;
    longint unsigned order_same_cycle;
    longint unsigned order_refused;

    // Cover points, counted by name and sampled into the cover group by
    // their place in COVER_NAMES
    int unsigned     cover_count [string];
    int unsigned     cover_index [string];
`ifndef VERILATOR
    plane_cover      cover_group;
`endif

    // Statistics
    longint unsigned packets_seen;
    longint unsigned loads_checked;
    longint unsigned stores_seen;
    longint unsigned escalations;

    function new();
`ifndef VERILATOR
      cover_group = new();
`endif
      declare_cover();
      wait_bound  = 8000;
      check_bound = 0;
      table_lag   = 100;
      check_lowest = 1;
      rsp_lag      = 100;
      check_order      = 0;
      order_checked    = 0;
      order_same_cycle = 0;
      order_refused    = 0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        escalated[s]        = 0;
        recalled[s]         = 0;
        completed[s]        = 0;
        completed_bridge[s] = 0;
        tc_evictions[s]     = 0;
        evict_cycles[s]     = 0;
        recall_cycles[s]    = 0;
        recalls_open[s]     = 0;
        recalls_peak[s]     = 0;
        recall_miss_slots[s] = 0;
        stalled_cycles[s]    = 0;
        for (int txn = 0; txn < 256; txn++) begin
          write_open[s][txn]      = 0;
          home_snoop_open[s][txn] = 0;
        end
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          request_open[s][c]   = 0;
          request_bridge[s][c] = 0;
        end
        for (int t = 0; t < NUM_SOCKETS; t++) begin
          for (int e = 0; e < PT_ENTRIES; e++) begin
            ptable[s][t][e] = '{default: '0};
          end
        end
        for (int e = 0; e < PT_ENTRIES; e++) begin
          copies_out[s][BCAST_PACT][e]   = 0;
          copies_out[s][BCAST_PDEACT][e] = 0;
        end
      end
    endfunction

    function void hit(string name);
      if (!cover_index.exists(name)) begin
        fail(SRC_REF, $sformatf("cover point %s is not declared", name));
        return;
      end
      cover_count[name]++;
`ifndef VERILATOR
      cover_group.sample(cover_index[name]);
`endif
    endfunction

    function void declare_cover();
      foreach (COVER_NAMES[i]) begin
        cover_index[COVER_NAMES[i]] = i;
        cover_count[COVER_NAMES[i]] = 0;
      end
    endfunction

    // One line a point, read by the coverage summary of the run
    function void report_cover(string bench);
      foreach (COVER_NAMES[i]) begin
        $display("COVER %s %0d %s", COVER_NAMES[i], cover_count[COVER_NAMES[i]], bench);
      end
    endfunction

    function plane_line line_of(logic [LINE_ADDR_W-1:0] addr);
      if (!lines.exists(addr)) begin
        lines[addr] = new(addr);
      end
      return lines[addr];
    endfunction

    // -------------------------------------------------------------------------
    // Token conservation
    // -------------------------------------------------------------------------

    function void check_conservation(logic [LINE_ADDR_W-1:0] addr, plane_line line);
      int total;
      int owners;
      total  = line.flight;
      owners = line.owner_flight ? 1 : 0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        total += line.held[s];
        if (line.held[s] < 0 || line.held[s] > NUM_TOKENS) begin
          fail(SRC_REF, $sformatf("line %h: socket %0d holds %0d tokens", addr, s, line.held[s]));
        end
      end
      if (line.owner_socket >= 0) begin
        owners++;
      end
      check(total == NUM_TOKENS && owners == 1, SRC_REF,
            $sformatf("line %h: %0d tokens and %0d owner tokens in the plane", addr, total, owners));
      if (line.owner_socket >= 0) begin
        check(line.held[line.owner_socket] >= 1, SRC_REF,
              $sformatf("line %h: socket %0d has the owner token but no token count",
                        addr, line.owner_socket));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Persistent tables
    // -------------------------------------------------------------------------

    // A broadcast leaves its sender on all three ports, and only the first
    // copy changes the sender's table
    function bit first_copy(int unsigned socket, int unsigned kind, int unsigned slot);
      bit first;
      first = copies_out[socket][kind][slot] == 0;
      copies_out[socket][kind][slot]++;
      if (copies_out[socket][kind][slot] == NUM_PORTS) begin
        copies_out[socket][kind][slot] = 0;
      end
      return first;
    endfunction

    // Valid entry of any socket for the line, held for at least `age` cycles
    function bit table_holds(int unsigned holder, logic [LINE_ADDR_W-1:0] addr, longint unsigned age);
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (ptable[holder][t][e].valid && ptable[holder][t][e].line == addr &&
              ptable[holder][t][e].valid_at + age <= cycle) begin
            return 1;
          end
        end
      end
      return 0;
    endfunction

    // Marked entry for the line, marked at least `age` cycles ago
    function int marked_owner(int unsigned holder, logic [LINE_ADDR_W-1:0] addr, longint unsigned age);
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (ptable[holder][t][e].valid && ptable[holder][t][e].marked &&
              ptable[holder][t][e].line == addr && ptable[holder][t][e].marked_at + age <= cycle) begin
            return t;
          end
        end
      end
      return -1;
    endfunction

    // Socket whose entry is active for the line in one table, or -1
    function int active_owner(int unsigned holder, logic [LINE_ADDR_W-1:0] addr);
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (ptable[holder][t][e].valid && ptable[holder][t][e].line == addr) begin
            return t;
          end
        end
      end
      return -1;
    endfunction

    function longint unsigned counted_cycle(int unsigned socket);
      return cycle - stalled_cycles[socket];
    endfunction

    // After every change of a table's entries for a line
    function void note_active(int unsigned holder, logic [LINE_ADDR_W-1:0] addr);
      plane_line changed;
      int        owner;
      changed = line_of(addr);
      owner   = active_owner(holder, addr);
      if (owner != changed.active_of[holder]) begin
        changed.active_of[holder]   = owner;
        changed.active_from[holder] = counted_cycle(holder);
      end
    endfunction

    function int unsigned entries_for(int unsigned holder, logic [LINE_ADDR_W-1:0] addr);
      int unsigned count;
      count = 0;
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (ptable[holder][t][e].valid && ptable[holder][t][e].line == addr) begin
            count++;
          end
        end
      end
      return count;
    endfunction

    // Another socket's entry of the line in the holder's table, valid now
    // or at any cycle since `since`
    function bit foreign_entry(int unsigned holder, logic [LINE_ADDR_W-1:0] addr, longint unsigned since);
      plane_line line;
      line = line_of(addr);
      if (line.foreign_at[holder] >= since) begin
        return 1;
      end
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (t != int'(holder) && ptable[holder][t][e].valid && ptable[holder][t][e].line == addr) begin
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function bit own_entry(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      for (int e = 0; e < PT_ENTRIES; e++) begin
        if (ptable[socket][socket][e].valid && ptable[socket][socket][e].line == addr) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function void table_activate(int unsigned holder, int unsigned sender, int unsigned slot,
                                 logic [LINE_ADDR_W-1:0] addr, bit write);
      plane_line changed;
      for (int e = 0; e < PT_ENTRIES; e++) begin
        if (ptable[holder][sender][e].valid && ptable[holder][sender][e].line == addr) begin
          fail(SRC_REF, $sformatf("line %h: socket %0d activates slot %0d while its slot %0d holds the line (table of socket %0d)",
                                  addr, sender, slot, e, holder));
        end
      end
      if (ptable[holder][sender][slot].valid) begin
        fail(SRC_REF, $sformatf("line %h: socket %0d activates slot %0d, still valid for line %h (table of socket %0d)",
                                addr, sender, slot, ptable[holder][sender][slot].line, holder));
      end
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (t != int'(sender) && ptable[holder][t][e].valid && ptable[holder][t][e].line == addr) begin
            hit("cp_persistent_two_active");
          end
        end
      end
      ptable[holder][sender][slot] = '{valid: 1'b1, marked: 1'b0, write: write, line: addr,
                                       valid_at: cycle, marked_at: 0};
      changed = line_of(addr);
      changed.table_changed[holder] = cycle;
      if (holder != sender) begin
        changed.foreign_at[holder] = cycle;
      end
      note_active(holder, addr);
    endfunction

    function void table_deactivate(int unsigned holder, int unsigned sender, int unsigned slot,
                                   logic [LINE_ADDR_W-1:0] addr);
      plane_line changed;
      check(ptable[holder][sender][slot].valid && ptable[holder][sender][slot].line == addr, SRC_REF,
            $sformatf("line %h: socket %0d deactivates slot %0d, which holds no entry for the line (table of socket %0d)",
                      addr, sender, slot, holder));
      ptable[holder][sender][slot].valid  = 1'b0;
      ptable[holder][sender][slot].marked = 1'b0;
      changed = line_of(addr);
      changed.table_changed[holder] = cycle;
      if (holder != sender) begin
        changed.foreign_at[holder] = cycle;
      end
      note_active(holder, addr);
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int e = 0; e < PT_ENTRIES; e++) begin
          if (ptable[holder][t][e].valid && ptable[holder][t][e].line == addr && !ptable[holder][t][e].marked) begin
            ptable[holder][t][e].marked    = 1'b1;
            ptable[holder][t][e].marked_at = cycle;
            if (holder == sender) begin
              hit("cp_persistent_marked");
            end
          end
        end
      end
    endfunction

    // OP_PACT and OP_PDEACT: the sender's table at its first port, every other
    // table at arrival
    // A recall is a persistent write of the home for a line of its own, in
    // the recall entry or in one of at most RECALL_MISS_SLOTS miss slots.
    // In a miss slot it is told from an escalated home snoop by the home's
    // transient broadcasts. A recall sends none, and an escalation follows
    // its snoop's broadcasts since the line's last granted snoop, unless the
    // home's table held another socket's entry of the line while the snoop
    // waited, which skips them. A snoop still open at the pins says nothing,
    // because a snoop that meets the recall entry is retried after the
    // recall's OP_PACT has left.
    function bit recall_of(int unsigned socket, bit activate, tsy_hdr_t hdr, plane_line line);
      int unsigned slot;
      bit          snoop_waits;
      slot = int'(hdr.pslot);
      if (slot == PT_RECALL_SLOT) begin
        return 1;
      end
      if (!activate) begin
        return socket == home_of(hdr.addr) && line.recall_slot == int'(slot);
      end
      if (socket != home_of(hdr.addr) || !hdr.pwrite || line.home_tried) begin
        return 0;
      end
      snoop_waits = line.home_snoops_open > 0 || line.home_retried;
      return !(snoop_waits && foreign_entry(socket, hdr.addr, line.home_snoop_since));
    endfunction

    function void observe_persistent(int unsigned socket, bit outbound, tsy_hdr_t hdr, plane_line line);
      int unsigned slot;
      bit          activate;
      int          marker;
      bit          recall;
      slot     = int'(hdr.pslot);
      activate = hdr.opcode == OP_PACT;
      if (slot >= PT_ENTRIES) begin
        fail(SRC_REF, $sformatf("line %h: socket %0d sends persistent slot %0d", hdr.addr, hdr.src, slot));
        return;
      end
      if (!outbound && socket != hdr.src) begin
        if (activate) begin
          if (socket == home_of(hdr.addr) && line.recall_active) begin
            line.recall_yielded = 1;
          end
          table_activate(socket, hdr.src, slot, hdr.addr, hdr.pwrite);
        end else begin
          table_deactivate(socket, hdr.src, slot, hdr.addr);
        end
        return;
      end
      if (!(outbound && socket == hdr.src)) begin
        return;
      end
      if (!first_copy(socket, activate ? BCAST_PACT : BCAST_PDEACT, slot)) begin
        return;
      end
      trace(hdr.addr, $sformatf("%s from %0d slot %0d write %0d", activate ? "OP_PACT" : "OP_PDEACT",
                                socket, slot, hdr.pwrite));

      recall = recall_of(socket, activate, hdr, line);
      if (recall) begin
        check(socket == home_of(hdr.addr) && (hdr.pwrite || !activate), SRC_REF,
              $sformatf("line %h: socket %0d sends %s of a recall in slot %0d, write %0d", hdr.addr, socket,
                        activate ? "OP_PACT" : "OP_PDEACT", slot, hdr.pwrite));
        if (activate) begin
          check(line.recall_slot < 0, SRC_REF,
                $sformatf("line %h: socket %0d recalls in slot %0d while its recall in slot %0d runs", hdr.addr,
                          socket, slot, line.recall_slot));
          line.recall_slot = slot;
          if (slot != PT_RECALL_SLOT) begin
            hit("cp_recall_other_slot");
            recall_miss_slots[socket]++;
            check(recall_miss_slots[socket] <= RECALL_MISS_SLOTS, SRC_REF,
                  $sformatf("line %h: socket %0d starts a recall in slot %0d while %0d recalls hold its miss slots",
                            hdr.addr, socket, slot, recall_miss_slots[socket] - 1));
          end
        end else begin
          if (line.recall_slot >= 0 && line.recall_slot != int'(PT_RECALL_SLOT) && recall_miss_slots[socket] > 0) begin
            recall_miss_slots[socket]--;
          end
          line.recall_slot = -1;
        end
        observe_recall(socket, activate, hdr.addr, line);
      end

      if (activate) begin
        marker = marked_owner(socket, hdr.addr, table_lag);
        check(marker < 0, SRC_REF,
              $sformatf("line %h: socket %0d sends OP_PACT while its table holds a marked entry of socket %0d for the line",
                        hdr.addr, socket, marker));
        hit("cp_persistent_active");
        hit(hdr.pwrite ? "cp_persistent_write" : "cp_persistent_read");
        if (!recall && line.responses_to[socket] > 0) begin
          hit("cp_pact_over_response");
        end
        if (line.held[socket] > 0 && line.held[socket] < NUM_TOKENS) begin
          for (int t = 0; t < NUM_SOCKETS; t++) begin
            if (t != int'(socket) && t != int'(home_of(hdr.addr)) && line.held[t] > 0) begin
              hit("cp_split_at_escalation");
              break;
            end
          end
        end
        table_activate(socket, socket, slot, hdr.addr, hdr.pwrite);
        line.pact_valid[socket] = 1;
        line.pact_cycle[socket] = cycle;
        line.pacts[socket][hdr.pwrite]++;
        if (recall) begin
          recalled[socket]++;
        end else begin
          escalations++;
          escalated[socket]++;
        end
      end else begin
        if (check_bound && line.pact_valid[socket]) begin
          check(cycle - line.pact_cycle[socket] <= wait_bound, SRC_REF,
                $sformatf("line %h: persistent request of socket %0d took %0d cycles",
                          hdr.addr, socket, cycle - line.pact_cycle[socket]));
        end
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (request_open[socket][c] && request_bridge[socket][c] && request_addr[socket][c] == hdr.addr) begin
            hit("cp_queued_at_deact");
          end
        end
        table_deactivate(socket, socket, slot, hdr.addr);
        line.pact_valid[socket] = own_entry(socket, hdr.addr);
        line.pdeacts[socket]++;
      end
    endfunction

    // A recall starts at the home and ends with every token and the data
    // there, so no other socket is left holding a copy
    function void observe_recall(int unsigned socket, bit activate, logic [LINE_ADDR_W-1:0] addr,
                                 plane_line line);
      if (activate) begin
        hit("cp_recall");
        line.recall_yielded = 0;
        for (int t = 0; t < NUM_SOCKETS; t++) begin
          for (int e = 0; e < PT_ENTRIES; e++) begin
            if (t != int'(socket) && ptable[socket][t][e].valid && ptable[socket][t][e].line == addr) begin
              hit("cp_recall_under_persistent");
              line.recall_yielded = 1;
            end
          end
        end
        if (line.home_writes > 0) begin
          hit("cp_recall_writeback");
        end
        for (int t = 0; t < NUM_SOCKETS; t++) begin
          if (line.asking[t]) begin
            hit("cp_recall_transient_race");
          end
        end
        line.recall_active = 1;
        line.recall_cycle  = cycle;
        recalls_open[socket]++;
        if (recalls_open[socket] > recalls_peak[socket]) begin
          recalls_peak[socket] = recalls_open[socket];
        end
        trace(addr, $sformatf("recall by the home %0d", socket));
        return;
      end
      if (line.recall_active) begin
        recall_cycles[socket] += cycle - line.recall_cycle;
        recalls_open[socket]--;
      end
      // A recall that met another socket's persistent request may yield to
      // it and end early
      if (!line.recall_yielded) begin
        check(line.held[socket] == NUM_TOKENS && line.owner_socket == int'(socket), SRC_REF,
              $sformatf("line %h: recall of socket %0d ends with %0d tokens home, owner token at socket %0d",
                        addr, socket, line.held[socket], line.owner_socket));
      end
      line.recall_active = 0;
    endfunction

    // A transient request is skipped or stopped while the sender's table
    // holds any entry for the line (rule 6)
    function void observe_transient(int unsigned socket, tsy_hdr_t hdr);
      check(!table_holds(socket, hdr.addr, table_lag), SRC_REF,
            $sformatf("line %h: socket %0d sends a transient request while its table holds an entry for the line",
                      hdr.addr, socket));
    endfunction

    // -------------------------------------------------------------------------
    // Link packets
    // -------------------------------------------------------------------------

    // A packet seen on port `port` of `socket`. Tokens leave a socket when it
    // sends the packet it created and arrive when the destination takes it.
    function void observe_packet(int unsigned socket, int unsigned port, bit outbound, tsy_pkt_t pkt);
      tsy_hdr_t  hdr;
      plane_line line;
      hdr = pkt.hdr;
      packets_seen++;
      if (hdr.cls == CLS_LINK) begin
        return;
      end
      if (watch != null) begin
        watch.packet(socket, port, outbound, pkt);
      end
      line = line_of(hdr.addr);

      case (hdr.opcode)
        OP_TOKENS: begin
          check(hdr.tokens >= 1 && hdr.tokens <= NUM_TOKENS, SRC_REF,
                $sformatf("line %h: packet with %0d tokens", hdr.addr, hdr.tokens));
          check(!hdr.owner || hdr.has_data, SRC_REF,
                $sformatf("line %h: owner token from socket %0d without data", hdr.addr, hdr.src));
          check(!hdr.dirty || hdr.owner, SRC_REF,
                $sformatf("line %h: dirty flag without the owner token", hdr.addr));
          check(hdr.cls != CLS_WB || hdr.dst == home_of(hdr.addr), SRC_REF,
                $sformatf("line %h: writeback to socket %0d, not the home", hdr.addr, hdr.dst));
          if (hdr.has_data && !hdr.poison) begin
            check(pkt.data == line.value, SRC_REF,
                  $sformatf("line %h: socket %0d sends data that is not the latest store",
                            hdr.addr, hdr.src));
          end
          if (outbound && socket == hdr.src) begin
            if (hdr.owner && hdr.dirty) hit("cp_tokens_owner_dirty");
            if (hdr.owner && !hdr.dirty) hit("cp_tokens_owner_clean");
            if (!hdr.owner && hdr.has_data) hit("cp_tokens_shared_data");
            if (!hdr.has_data) hit("cp_tokens_without_data");
            if (hdr.cls == CLS_WB) hit("cp_tokens_writeback");
            if (int'(hdr.tokens) == line.held[socket]) hit("cp_tokens_last_token");
            if (hdr.cls == CLS_WB && line.clean_inv[socket]) begin
              hit("cp_tc_evict");
              if (hdr.owner) hit("cp_tc_evict_owner");
              tc_evictions[socket]++;
              evict_cycles[socket] += cycle - line.evict_since[socket];
            end

            // Once another socket's request has been the active one in the
            // sender's table for rsp_lag counted cycles, every response of
            // the line goes to it. The tap passes a packet on at its last
            // flit, so a response with data is given one cycle more.
            if (check_lowest && hdr.cls == CLS_RSP) begin
              int active;
              active = line.active_of[socket];
              if (active >= 0 && active != int'(socket) &&
                  counted_cycle(socket) - line.active_from[socket] >= rsp_lag + (hdr.has_data ? 1 : 0)) begin
                check(int'(hdr.dst) == active, SRC_REF,
                      $sformatf("line %h: socket %0d sends %0d tokens to socket %0d, %0d counted cycles after the persistent request of socket %0d became the active one in its table",
                                hdr.addr, socket, hdr.tokens, hdr.dst,
                                counted_cycle(socket) - line.active_from[socket], active));
                if (entries_for(socket, hdr.addr) > 1) begin
                  hit("cp_tokens_to_lowest");
                end
              end
            end
            if (socket == home_of(hdr.addr)) begin
              line.engine_data_held = 0;
            end
            trace(hdr.addr, $sformatf("tokens %0d owner %0d dirty %0d data %0d from %0d to %0d",
                                      hdr.tokens, hdr.owner, hdr.dirty, hdr.has_data, hdr.src, hdr.dst));
            if (hdr.tokens > line.held[socket]) begin
              fail(SRC_REF, $sformatf("line %h: socket %0d sends %0d tokens and holds %0d",
                                      hdr.addr, socket, hdr.tokens, line.held[socket]));
            end
            if (hdr.owner) begin
              check(line.owner_socket == int'(socket), SRC_REF,
                    $sformatf("line %h: socket %0d sends the owner token it does not hold",
                              hdr.addr, socket));
              line.owner_socket = -1;
              line.owner_flight = 1;
            end else if (line.owner_socket == int'(socket)) begin
              check(line.held[socket] > int'(hdr.tokens), SRC_REF,
                    $sformatf("line %h: socket %0d sends its last token and keeps the owner",
                              hdr.addr, socket));
            end
            line.held[socket] -= hdr.tokens;
            line.flight       += hdr.tokens;
            if (hdr.cls == CLS_RSP) begin
              line.responses_to[hdr.dst]++;
            end
            if (line.held[socket] == 0) begin
              for (int c = 0; c < NUM_CLUSTERS; c++) begin
                check(line.copy[socket][c] == MST_I, SRC_REF,
                      $sformatf("line %h: socket %0d sends its last token while cluster %0d holds %s",
                                hdr.addr, socket, c, state_name(line.copy[socket][c])));
              end
            end
            check_conservation(hdr.addr, line);
          end else if (!outbound && socket == hdr.dst) begin
            if (line.asking[socket]) begin
              line.answer_at[socket] = cycle;
            end
            line.clean_inv[socket] = 0;
            line.asking[socket]    = 0;
            if (hdr.cls == CLS_RSP && line.responses_to[socket] > 0) begin
              line.responses_to[socket]--;
            end
            if (socket == home_of(hdr.addr) && line.recall_active) begin
              if (hdr.cls == CLS_WB) hit("cp_recall_writeback");
              if (hdr.owner && hdr.dirty) hit("cp_recall_dirty");
            end
            if (hdr.cls == CLS_RSP && socket == home_of(hdr.addr) && line.home_snoops_open == 0 &&
                !line.home_tried && !line.recall_active && !own_entry(socket, hdr.addr)) begin
              hit("cp_late_response_home");
            end
            if (hdr.cls == CLS_RSP && socket != home_of(hdr.addr)) begin
              if (own_entry(socket, hdr.addr)) begin
                hit("cp_tokens_to_persistent");
              end else if (!waiting_for(socket, hdr.addr)) begin
                hit("cp_late_response");
              end
            end
            check(line.flight >= int'(hdr.tokens), SRC_REF,
                  $sformatf("line %h: socket %0d receives %0d tokens, %0d in flight",
                            hdr.addr, socket, hdr.tokens, line.flight));
            line.flight       -= hdr.tokens;
            line.held[socket] += hdr.tokens;
            if (hdr.owner) begin
              check(line.owner_flight, SRC_REF,
                    $sformatf("line %h: a second owner token arrives at socket %0d", hdr.addr, socket));
              line.owner_flight = 0;
              line.owner_socket = socket;
              line.owner_since  = cycle;
            end
            check_conservation(hdr.addr, line);
          end
        end

        OP_PACT, OP_PDEACT: begin
          observe_persistent(socket, outbound, hdr, line);
        end

        OP_GETS, OP_GETM: begin
          if (outbound && socket == hdr.src) begin
            observe_transient(socket, hdr);
            if (socket == home_of(hdr.addr)) begin
              line.home_tried = 1;
            end
            if (port == 0) begin
              if (!line.asking[socket]) begin
                line.ask_at[socket] = cycle;
              end
              line.asking[socket] = 1;
              if (line.recall_active) begin
                hit("cp_recall_transient_race");
              end
            end
            if (port == 0) begin
              hit(hdr.opcode == OP_GETS ? "cp_request_gets" : "cp_request_getm");
            end
          end
        end

        default: ;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Mesh flits
    // -------------------------------------------------------------------------

    function int unsigned held_by(logic [LINE_ADDR_W-1:0] addr, int unsigned socket);
      return line_of(addr).held[socket];
    endfunction

    function void grant_checks(int unsigned socket, int unsigned cluster,
                               logic [LINE_ADDR_W-1:0] addr, tsy_mstate_e state);
      plane_line line;
      line = line_of(addr);
      trace(addr, $sformatf("grant %s to %0d.%0d", state_name(state), socket, cluster));
      case (state)
        MST_SC:  hit("cp_grant_sc");
        MST_SO:  hit("cp_grant_so");
        MST_UC:  hit("cp_grant_uc");
        MST_UD:  hit("cp_grant_ud");
        default: ;
      endcase
      case (state)
        MST_UC, MST_UD: begin
          check(line.held[socket] == NUM_TOKENS, SRC_REF,
                $sformatf("line %h: unique grant to socket %0d cluster %0d with %0d tokens",
                          addr, socket, cluster, line.held[socket]));
          for (int s = 0; s < NUM_SOCKETS; s++) begin
            for (int c = 0; c < NUM_CLUSTERS; c++) begin
              if (!(s == int'(socket) && c == int'(cluster))) begin
                check(line.copy[s][c] == MST_I, SRC_REF,
                      $sformatf("line %h: unique grant to socket %0d cluster %0d while socket %0d cluster %0d holds %s",
                                addr, socket, cluster, s, c, state_name(line.copy[s][c])));
              end
            end
          end
        end
        MST_SO: begin
          check(line.owner_socket == int'(socket), SRC_REF,
                $sformatf("line %h: responsible grant to socket %0d without the owner token",
                          addr, socket));
        end
        MST_SC: begin
          check(line.held[socket] >= 1, SRC_REF,
                $sformatf("line %h: shared grant to socket %0d with no token", addr, socket));
        end
        default: ;
      endcase
      if (has_responsibility(state)) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (c != int'(cluster)) begin
            check(!has_responsibility(line.copy[socket][c]), SRC_REF,
                  $sformatf("line %h: second responsible copy in socket %0d (clusters %0d and %0d)",
                            addr, socket, c, cluster));
          end
        end
      end
      line.copy[socket][cluster] = state;
    endfunction

    // A flit on the mesh of `socket`, with the node IDs it carries
    function void observe_mesh(int unsigned socket, int unsigned channel, mesh_dir_e dir, mflit_t flit);
      tsy_mreq_t req;
      tsy_mrsp_t rsp;
      tsy_msnp_t snp;
      tsy_mdat_t dat;
      plane_line target;
      if (watch != null) begin
        watch.mesh(socket, channel, dir, flit);
      end
      case (channel)
        CH_REQ: begin
          req = tsy_mreq_t'(flit[$bits(tsy_mreq_t)-1:0]);
          if (dir == DIR_FROM_BRIDGE && req.opcode == MREQ_WRITE_LINE) begin
            if (write_open[socket][req.txn]) begin
              target = line_of(write_line[socket][req.txn]);
              target.home_writes--;
            end
            write_line[socket][req.txn] = req.addr;
            write_open[socket][req.txn] = 1;
            target = line_of(req.addr);
            target.home_writes++;
          end
          if (dir == DIR_FROM_BRIDGE && req.opcode inside {MREQ_READ_SHARED, MREQ_READ_UNIQUE} &&
              home_of(req.addr) == socket) begin
            target = line_of(req.addr);
            target.engine_read_open = 1;
            if (target.home_snoops_open > 0) begin
              hit("cp_engine_read_under_snoop");
            end
          end
          if (req.src < NUM_CLUSTERS) begin
            if (req.opcode inside {MREQ_WRITE_BACK, MREQ_EVICT}) begin
              plane_line line;
              line = line_of(req.addr);
              line.copy[socket][req.src] = MST_I;
              trace(req.addr, $sformatf("%0d.%0d evicts", socket, req.src));
            end else begin
              request_open[socket][req.src]   = 1;
              request_start[socket][req.src]  = cycle;
              request_addr[socket][req.src]   = req.addr;
              request_bridge[socket][req.src] = 0;
            end
          end
        end
        CH_SNP: begin
          snp = tsy_msnp_t'(flit[$bits(tsy_msnp_t)-1:0]);
          if (dir == DIR_FROM_BRIDGE && snp.tgt < NUM_CLUSTERS && snp.opcode == MSNP_CLEAN_INV &&
              home_of(snp.addr) != socket) begin
            target = line_of(snp.addr);
            if (!target.clean_inv[socket]) begin
              target.evict_since[socket] = cycle;
            end
            target.clean_inv[socket] = 1;
          end

          // A home snoop that meets a request-engine entry of its line
          if (dir == DIR_TO_BRIDGE && snp.src == HOME_NODE && snp.opcode inside {MSNP_HOME_SHARED, MSNP_HOME_UNIQUE}) begin
            target = line_of(snp.addr);
            if (target.engine_data_held) begin
              hit("cp_snoop_after_engine_data");
            end
            if (target.home_snoops_open == 0 && !target.home_retried) begin
              target.home_snoop_since = cycle;
            end
            if (!home_snoop_open[socket][snp.txn]) begin
              target.home_snoops_open++;
            end
            home_snoop_line[socket][snp.txn] = snp.addr;
            home_snoop_open[socket][snp.txn] = 1;
          end
        end
        CH_RSP: begin
          rsp = tsy_mrsp_t'(flit[$bits(tsy_mrsp_t)-1:0]);
          if (dir == DIR_TO_BRIDGE && rsp.opcode == MRSP_WRITE_ACK && write_open[socket][rsp.txn]) begin
            target = line_of(write_line[socket][rsp.txn]);
            target.home_writes--;
            write_open[socket][rsp.txn] = 0;
          end
          if (dir == DIR_FROM_BRIDGE && rsp.tgt == HOME_NODE && rsp.opcode inside {MRSP_SNP_RESP, MRSP_RETRY}) begin
            home_snoop_answered(socket, rsp.txn, rsp.opcode == MRSP_SNP_RESP);
          end
          if (dir == DIR_FROM_BRIDGE && rsp.tgt == HOME_NODE) begin
            if (rsp.opcode == MRSP_RETRY) hit("cp_home_retry");
            if (rsp.opcode == MRSP_SNP_RESP && rsp.state == MST_SC) hit("cp_home_shared");
            if (rsp.opcode == MRSP_SNP_RESP && rsp.state == MST_UC) hit("cp_home_unique");
          end
          if (rsp.tgt < NUM_CLUSTERS && rsp.opcode == MRSP_COMP && rsp.state != MST_I) begin
            hit("cp_clean_unique_kept");
          end
          if (rsp.tgt < NUM_CLUSTERS && rsp.opcode == MRSP_COMP && rsp.state != MST_I) begin
            request_done(socket, rsp.tgt);
          end
        end
        default: ;
      endcase
      if (channel == CH_DAT) begin
        dat = tsy_mdat_t'(flit);
        if (dir == DIR_FROM_BRIDGE && dat.tgt == HOME_NODE && dat.opcode == MDAT_SNP_RESP_DATA) begin
          home_snoop_answered(socket, dat.txn, 1);
          hit("cp_home_data");
        end
        if (dat.tgt < NUM_CLUSTERS && dat.opcode == MDAT_COMP_DATA) begin
          request_done(socket, dat.tgt);
        end
      end
    endfunction

    // A granted home snoop ends the home's attempts on the line, and any
    // request-engine read of it is then over or cancelled
    function void home_snoop_answered(int unsigned socket, int unsigned txn, bit granted);
      plane_line target;
      if (!home_snoop_open[socket][txn]) begin
        return;
      end
      home_snoop_open[socket][txn] = 0;
      target = line_of(home_snoop_line[socket][txn]);
      target.home_snoops_open--;
      if (granted) begin
        target.home_tried       = 0;
        target.home_retried     = 0;
        target.engine_data_held = 0;
      end else begin
        target.home_retried = 1;
      end
    endfunction

    // Copy states need the line address, which answers and grants do not
    // carry, so the agents report them with the address they know.
    function void copy_granted(int unsigned socket, int unsigned cluster, logic [LINE_ADDR_W-1:0] addr,
                               tsy_mstate_e state, bit with_data, logic [LINE_W-1:0] data);
      grant_checks(socket, cluster, addr, state);
      if (with_data) begin
        check(data == line_of(addr).value, SRC_REF,
              $sformatf("line %h: grant to socket %0d cluster %0d carries stale data",
                        addr, socket, cluster));
      end
    endfunction

    function void copy_left(int unsigned socket, int unsigned cluster, logic [LINE_ADDR_W-1:0] addr,
                            tsy_mstate_e state);
      plane_line line;
      line = line_of(addr);
      line.copy[socket][cluster] = state;
      trace(addr, $sformatf("snoop leaves %s at %0d.%0d", state_name(state), socket, cluster));
    endfunction

    // Data that the local home sends to the bridge for a read that reached
    // it in cycle `asked`
    function void home_data(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, logic [LINE_W-1:0] data,
                            longint unsigned asked);
      plane_line line;
      line = line_of(addr);
      line.engine_read_open = 0;
      line.engine_data_held = 1;
      line.engine_data_at   = cycle;

      // Memory may be stale while the owner token is away, and the bridge
      // then drops the data. The owner token can also come home with dirty
      // data while the read is served, or shortly before the bridge sent it,
      // and the write then waits behind the read.
      if (line_of(addr).owner_socket != int'(socket) || line_of(addr).owner_since + table_lag > asked) begin
        return;
      end
      check(data == line_of(addr).value, SRC_REF,
            $sformatf("line %h: local home of socket %0d gives the bridge stale data", addr, socket));
    endfunction

    // A cluster request at the bridge's pins: its wait is counted from here
    function void request_entered(int unsigned socket, int unsigned cluster, logic [LINE_ADDR_W-1:0] addr);
      if (request_open[socket][cluster] && request_addr[socket][cluster] == addr &&
          !request_bridge[socket][cluster]) begin
        request_start[socket][cluster]  = cycle;
        request_bridge[socket][cluster] = 1;
      end
    endfunction

    function bit waiting_for(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (request_open[socket][c] && request_addr[socket][c] == addr) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Oldest open cluster request, for the bound check while the test runs
    function longint unsigned oldest_open(output int unsigned socket, output int unsigned cluster);
      longint unsigned oldest;
      oldest  = 0;
      socket  = 0;
      cluster = 0;
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (request_open[s][c] && cycle - request_start[s][c] > oldest) begin
            oldest  = cycle - request_start[s][c];
            socket  = s;
            cluster = c;
          end
        end
      end
      return oldest;
    endfunction

    function void request_done(int unsigned socket, int unsigned cluster);
      longint unsigned waited;
      if (!request_open[socket][cluster]) begin
        return;
      end
      request_open[socket][cluster] = 0;
      completed[socket]++;
      if (request_bridge[socket][cluster]) begin
        completed_bridge[socket]++;
      end
      waited = cycle - request_start[socket][cluster];
      if (waited > longest_wait) begin
        longest_wait = waited;
      end
      if (check_bound) begin
        check(waited <= wait_bound, SRC_REF,
              $sformatf("socket %0d cluster %0d waited %0d cycles", socket, cluster, waited));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Arrival order at the bridge's mesh pins
    // -------------------------------------------------------------------------

    function logic [LINE_ADDR_W+2:0] order_queue_of(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
      return {3'(socket), addr};
    endfunction

    function int unsigned order_key(int unsigned socket, int unsigned cluster, int unsigned txn);
      return (socket * NUM_CLUSTERS + cluster) * 256 + txn;
    endfunction

    function string order_text(order_entry_t entry);
      return $sformatf("cluster %0d txn %0d %s arrived at cycle %0d", entry.cluster, entry.txn,
                       entry.opcode.name(), entry.arrived);
    endfunction

    // Read and unique requests join their line's queue as the bridge samples
    // them. Write-backs and evictions are answered at once and stay out.
    function void order_arrival(int unsigned socket, tsy_mreq_t req);
      order_entry_t entry;
      int unsigned  key;
      if (!check_order || req.src >= NUM_CLUSTERS ||
          !(req.opcode inside {MREQ_READ_SHARED, MREQ_READ_UNIQUE, MREQ_CLEAN_UNIQUE})) begin
        return;
      end
      key = order_key(socket, req.src, req.txn);
      if (order_line.exists(key)) begin
        fail(SRC_AGENT, $sformatf("line %h: socket %0d cluster %0d sends txn %0d while its request of line %h is open",
                                  req.addr, socket, req.src, req.txn, order_line[key]));
        order_close(socket, req.src, req.txn);
      end
      entry = '{cluster: req.src, txn: req.txn, opcode: req.opcode, arrived: cycle, answered: 0};
      order_queue[order_queue_of(socket, req.addr)].push_back(entry);
      order_line[key] = req.addr;
    endfunction

    // Answers leaving the bridge in one cycle, at most one a channel. An
    // answer to a request is MRSP_COMP or MDAT_COMP_DATA with its txn, and
    // no earlier request of the line may still be open. MRSP_RETRY and
    // MRSP_ERROR refuse a request without serving it, so they only close it.
    // Two requests of a line answered in the same cycle on the two channels
    // have no order at the pins, and such pairs are counted, not checked.
    function void order_answers(int unsigned socket, bit rsp_valid, tsy_mrsp_t rsp, bit dat_valid,
                                tsy_mdat_t dat);
      int unsigned            served [$];
      logic [LINE_ADDR_W-1:0] addr;
      logic [LINE_ADDR_W+2:0] queue_key;
      int unsigned            key;
      int                     at;
      if (!check_order) begin
        return;
      end

      // Requests answered in this cycle
      if (rsp_valid && rsp.tgt < NUM_CLUSTERS && order_line.exists(order_key(socket, rsp.tgt, rsp.txn))) begin
        key = order_key(socket, rsp.tgt, rsp.txn);
        if (rsp.opcode inside {MRSP_RETRY, MRSP_ERROR}) begin
          order_close(socket, rsp.tgt, rsp.txn);
          order_refused++;
        end else if (rsp.opcode == MRSP_COMP) begin
          served.push_back(key);
        end
      end
      key = order_key(socket, dat.tgt, dat.txn);
      if (dat_valid && dat.tgt < NUM_CLUSTERS && dat.opcode == MDAT_COMP_DATA && order_line.exists(key) &&
          !(served.size() != 0 && served[0] == key)) begin
        served.push_back(key);
      end
      foreach (served[i]) begin
        queue_key = order_queue_of(socket, order_line[served[i]]);
        for (int j = 0; j < order_queue[queue_key].size(); j++) begin
          if (order_key(socket, order_queue[queue_key][j].cluster, order_queue[queue_key][j].txn) == served[i]) begin
            order_queue[queue_key][j].answered = 1;
          end
        end
      end

      // Every request ahead of an answered one is answered as well
      foreach (served[i]) begin
        addr      = order_line[served[i]];
        queue_key = order_queue_of(socket, addr);
        at        = -1;
        for (int j = 0; j < order_queue[queue_key].size(); j++) begin
          if (order_key(socket, order_queue[queue_key][j].cluster, order_queue[queue_key][j].txn) == served[i]) begin
            at = j;
          end
        end
        for (int j = 0; j < at; j++) begin
          if (order_queue[queue_key][j].answered) begin
            order_same_cycle++;
          end
        end
        for (int j = 0; j < at; j++) begin
          if (!order_queue[queue_key][j].answered) begin
            fail(SRC_REF, $sformatf("line %h: socket %0d answers cluster %0d out of arrival order at cycle %0d: expected first %s, answered %s",
                                    addr, socket, order_queue[queue_key][at].cluster, cycle,
                                    order_text(order_queue[queue_key][j]), order_text(order_queue[queue_key][at])));
            break;
          end
        end
        check_count++;
        order_checked++;
      end
      foreach (served[i]) begin
        order_close(socket, served[i] / 256 % NUM_CLUSTERS, served[i] % 256);
      end
    endfunction

    function void order_close(int unsigned socket, int unsigned cluster, int unsigned txn);
      logic [LINE_ADDR_W+2:0] queue_key;
      int unsigned            key;
      key = order_key(socket, cluster, txn);
      if (!order_line.exists(key)) begin
        return;
      end
      queue_key = order_queue_of(socket, order_line[key]);
      for (int j = 0; j < order_queue[queue_key].size(); j++) begin
        if (order_queue[queue_key][j].cluster == cluster && order_queue[queue_key][j].txn == txn) begin
          order_queue[queue_key].delete(j);
          break;
        end
      end
      if (order_queue[queue_key].size() == 0) begin
        order_queue.delete(queue_key);
      end
      order_line.delete(key);
    endfunction

    // Requests still open, for the verdict
    function int unsigned order_open();
      return order_line.num();
    endfunction

    // -------------------------------------------------------------------------
    // Loads and stores
    // -------------------------------------------------------------------------

    function void load_completed(int unsigned socket, int unsigned cluster,
                                 logic [LINE_ADDR_W-1:0] addr, logic [LINE_W-1:0] value);
      plane_line line;
      line = line_of(addr);
      loads_checked++;
      trace(addr, $sformatf("load by %0d.%0d", socket, cluster));
      check(line.copy[socket][cluster] != MST_I, SRC_REF,
            $sformatf("line %h: socket %0d cluster %0d loads without a copy", addr, socket, cluster));
      check(line.held[socket] >= 1, SRC_REF,
            $sformatf("line %h: socket %0d cluster %0d loads while the socket holds no token",
                      addr, socket, cluster));
      check(value == line.value, SRC_REF,
            $sformatf("line %h: socket %0d cluster %0d loads %h, latest store %h",
                      addr, socket, cluster, value[63:0], line.value[63:0]));
    endfunction

    function void store_performed(int unsigned socket, int unsigned cluster,
                                  logic [LINE_ADDR_W-1:0] addr, logic [LINE_W-1:0] value);
      plane_line line;
      line = line_of(addr);
      stores_seen++;
      hit(socket == home_of(addr) ? "cp_store_home" : "cp_store_remote");
      check(line.held[socket] == NUM_TOKENS && line.owner_socket == int'(socket), SRC_REF,
            $sformatf("line %h: socket %0d cluster %0d stores while the socket holds %0d tokens",
                      addr, socket, cluster, line.held[socket]));
      check(line.copy[socket][cluster] inside {MST_UC, MST_UD}, SRC_REF,
            $sformatf("line %h: socket %0d cluster %0d stores in state %s",
                      addr, socket, cluster, state_name(line.copy[socket][cluster])));
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (!(s == int'(socket) && c == int'(cluster)) && line.copy[s][c] != MST_I) begin
            fail(SRC_REF, $sformatf("line %h: store by socket %0d cluster %0d while socket %0d cluster %0d holds %s",
                                    addr, socket, cluster, s, c, state_name(line.copy[s][c])));
          end
        end
      end
      line.value                 = value;
      line.copy[socket][cluster] = MST_UD;
      trace(addr, $sformatf("store by %0d.%0d", socket, cluster));
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    // Nothing left for the bridges to send: no token in flight, no remote
    // socket holding tokens without a copy, no valid persistent entry
    function bit settled();
      foreach (lines[addr]) begin
        if (lines[addr].flight != 0) begin
          return 0;
        end
        for (int s = 0; s < NUM_SOCKETS; s++) begin
          if (s != int'(home_of(addr)) && lines[addr].held[s] != 0) begin
            bit any_copy;
            any_copy = 0;
            for (int c = 0; c < NUM_CLUSTERS; c++) begin
              any_copy |= lines[addr].copy[s][c] != MST_I;
            end
            if (!any_copy) begin
              return 0;
            end
          end
        end
      end
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        for (int t = 0; t < NUM_SOCKETS; t++) begin
          for (int e = 0; e < PT_ENTRIES; e++) begin
            if (ptable[s][t][e].valid) begin
              return 0;
            end
          end
        end
      end
      return 1;
    endfunction

    function void drain_check();
      foreach (lines[addr]) begin
        plane_line line;
        line = lines[addr];
        check(line.flight == 0 && !line.owner_flight, SRC_REF,
              $sformatf("line %h: %0d tokens still in flight at the end", addr, line.flight));
        check_conservation(addr, line);
        for (int s = 0; s < NUM_SOCKETS; s++) begin
          bit any_copy;
          any_copy = 0;
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            if (line.copy[s][c] != MST_I) begin
              any_copy = 1;
            end
          end
          if (s != int'(home_of(addr))) begin
            check(line.held[s] == 0 || any_copy, SRC_REF,
                  $sformatf("line %h: socket %0d holds %0d tokens and no copy at the end",
                            addr, s, line.held[s]));
          end
          check(!line.pact_valid[s], SRC_REF,
                $sformatf("line %h: persistent request of socket %0d still active", addr, s));
        end
      end
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        for (int t = 0; t < NUM_SOCKETS; t++) begin
          for (int e = 0; e < PT_ENTRIES; e++) begin
            check(!ptable[s][t][e].valid, SRC_REF,
                  $sformatf("line %h: entry %0d of socket %0d still valid in the table of socket %0d at the end",
                            ptable[s][t][e].line, e, t, s));
          end
        end
        for (int e = 0; e < PT_ENTRIES; e++) begin
          check(copies_out[s][BCAST_PACT][e] == 0 && copies_out[s][BCAST_PDEACT][e] == 0, SRC_REF,
                $sformatf("socket %0d: a persistent broadcast of slot %0d left on fewer than three ports", s, e));
        end
      end
    endfunction

  endclass

endpackage
