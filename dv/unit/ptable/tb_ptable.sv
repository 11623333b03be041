// =============================================================================
// tb_ptable.sv : persistent-request table against a table model
// =============================================================================

module tb_ptable;

  import tsy_pkg::*;
  import tsy_ptable_pkg::*;

  localparam int unsigned LOOKUP_LATENCY = 3;
  localparam int unsigned RANDOM_CYCLES = 3000;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned HOLD_LIMIT = 3000;
  localparam int unsigned DRAIN_LIMIT = 400;
  localparam int unsigned RANDOM_LINES = 4;
  localparam int unsigned RESEND_PERIOD = 128;
  // Cycles from a re-send falling due to its action at the output
  localparam int unsigned RESEND_SLACK = 8;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef struct {
    bit found;
    int socket;
    int slot;
    bit write;
  } active_t;

  typedef struct {
    int      due;
    line_t   addr;
    active_t active;
    bit      marked;
  } lookup_expect_t;

  // Active entry of a line after message number seq
  typedef struct {
    int      seq;
    active_t active;
  } history_t;

  typedef struct {
    int                 seq;
    tsy_ptable_action_t action;
  } action_expect_t;

  typedef struct {
    int                 cycle;
    tsy_ptable_action_t action;
  } resend_seen_t;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                              clk;
  logic                                              rst_n;
  logic               [  SOCKET_W-1:0]               socket_id;

  logic                                              persist_valid;
  logic                                              persist_ready;
  tsy_pkt_t                                          persist_pkt;
  logic                                              inject_valid;
  logic                                              inject_ready;
  tsy_pkt_t                                          inject_pkt;

  logic                                              miss_valid;
  logic                                              miss_ready;
  logic                                              miss_deactivate;
  logic               [   PSLOT_W-1:0]               miss_slot;
  logic                                              miss_write;
  line_t                                             miss_addr;

  logic                                              recall_valid;
  logic                                              recall_ready;
  logic                                              recall_deactivate;
  line_t                                             recall_addr;

  logic               [PT_LOOKUPS-1:0]               lookup_valid;
  line_t              [PT_LOOKUPS-1:0]               lookup_addr;
  logic               [PT_LOOKUPS-1:0]               lookup_result_valid;
  logic               [PT_LOOKUPS-1:0]               lookup_active;
  logic               [PT_LOOKUPS-1:0][SOCKET_W-1:0] lookup_socket;
  logic               [PT_LOOKUPS-1:0][ PSLOT_W-1:0] lookup_slot;
  logic               [PT_LOOKUPS-1:0]               lookup_write;

  logic                                              query_valid;
  line_t                                             query_addr;
  logic                                              query_result_valid;
  logic                                              query_marked;

  logic                                              action_valid;
  logic                                              action_ready;
  tsy_ptable_action_t                                action;
  logic                                              idle;

  tsy_ptable #(
      .RESEND_PERIOD(RESEND_PERIOD)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .socket_id_i          (socket_id),
      .persist_valid_i      (persist_valid),
      .persist_ready_o      (persist_ready),
      .persist_pkt_i        (persist_pkt),
      .inject_valid_o       (inject_valid),
      .inject_ready_i       (inject_ready),
      .inject_pkt_o         (inject_pkt),
      .miss_valid_i         (miss_valid),
      .miss_ready_o         (miss_ready),
      .miss_deactivate_i    (miss_deactivate),
      .miss_slot_i          (miss_slot),
      .miss_write_i         (miss_write),
      .miss_addr_i          (miss_addr),
      .recall_valid_i       (recall_valid),
      .recall_ready_o       (recall_ready),
      .recall_deactivate_i  (recall_deactivate),
      .recall_addr_i        (recall_addr),
      .lookup_valid_i       (lookup_valid),
      .lookup_addr_i        (lookup_addr),
      .lookup_result_valid_o(lookup_result_valid),
      .lookup_active_o      (lookup_active),
      .lookup_socket_o      (lookup_socket),
      .lookup_slot_o        (lookup_slot),
      .lookup_write_o       (lookup_write),
      .query_valid_i        (query_valid),
      .query_addr_i         (query_addr),
      .query_result_valid_o (query_result_valid),
      .query_marked_o       (query_marked),
      .action_valid_o       (action_valid),
      .action_ready_i       (action_ready),
      .action_o             (action),
      .idle_o               (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Table model
  // ===========================================================================

  bit                 model_valid       [NUM_SOCKETS] [PT_ENTRIES];
  bit                 model_write       [NUM_SOCKETS] [PT_ENTRIES];
  bit                 model_marked      [NUM_SOCKETS] [PT_ENTRIES];
  line_t              model_addr        [NUM_SOCKETS] [PT_ENTRIES];

  action_expect_t     expected_actions  [          $];
  tsy_pkt_t           expected_injects  [          $];
  lookup_expect_t     expected_lookups  [ PT_LOOKUPS] [         $];
  lookup_expect_t     expected_queries  [          $];
  tsy_ptable_action_t seen_actions      [          $];
  resend_seen_t       seen_resends      [          $];
  tsy_hdr_t           seen_injects      [          $];

  // Every message gets a number, and each line keeps its active entry after
  // every message that named it, so a re-send can be matched to the table
  // as it stood between the actions around it.
  history_t           history           [     line_t] [         $];
  int                 applied;
  int                 matched_seq;
  int                 last_resend_cycle;
  int                 resend_total;
  int                 accept_cycle      [          $];

  line_t              updated_line;
  int                 updated_cycle;
  int unsigned        checks;
  int unsigned        errors;
  int unsigned        seed;
  int                 cycle;
  string              test_name;
  int                 stall_option;
  int                 random_cycles;

  function automatic void model_clear();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        model_valid[s][k]  = 1'b0;
        model_write[s][k]  = 1'b0;
        model_marked[s][k] = 1'b0;
        model_addr[s][k]   = '0;
      end
    end
    expected_actions.delete();
    expected_injects.delete();
    foreach (expected_lookups[port]) begin
      expected_lookups[port].delete();
    end
    expected_queries.delete();
    seen_actions.delete();
    seen_resends.delete();
    seen_injects.delete();
    history.delete();
    applied           = 0;
    matched_seq       = 0;
    last_resend_cycle = -1;
  endfunction

  // Lowest socket wins, then the lowest slot of that socket
  function automatic active_t model_active(line_t addr);
    active_t result;
    result = '{found: 1'b0, socket: 0, slot: 0, write: 1'b0};
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (!result.found && model_valid[s][k] && model_addr[s][k] == addr) begin
          result = '{found: 1'b1, socket: s, slot: k, write: model_write[s][k]};
        end
      end
    end
    return result;
  endfunction

  function automatic bit model_line_marked(line_t addr);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (model_valid[s][k] && model_marked[s][k] && model_addr[s][k] == addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A socket holds at most one entry per line
  function automatic bit model_socket_holds(int s, line_t addr);
    for (int k = 0; k < PT_ENTRIES; k++) begin
      if (model_valid[s][k] && model_addr[s][k] == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Own activates offered but not yet taken
  function automatic bit own_offered(line_t addr);
    return (miss_valid && !miss_deactivate && miss_addr == addr)
        || (recall_valid && !recall_deactivate && recall_addr == addr);
  endfunction

  function automatic tsy_pkt_t make_packet(bit deactivate, int s, int k, bit write, line_t addr);
    tsy_pkt_t packet;
    packet            = '0;
    packet.hdr.cls    = CLS_PER;
    packet.hdr.opcode = deactivate ? OP_PDEACT : OP_PACT;
    packet.hdr.src    = SOCKET_W'(s);
    packet.hdr.bcast  = 1'b1;
    packet.hdr.addr   = addr;
    packet.hdr.pslot  = PSLOT_W'(k);
    packet.hdr.pwrite = write && !deactivate;
    return packet;
  endfunction

  // One accepted activate or deactivate
  function automatic void model_apply(bit deactivate, int s, int k, bit write, line_t addr_in,
                                      bit own);
    line_t          addr;
    active_t        old_active;
    active_t        new_active;
    action_expect_t expected;
    history_t       step;

    addr = deactivate ? model_addr[s][k] : addr_in;
    updated_line = addr;
    updated_cycle = cycle;
    if (deactivate && !model_valid[s][k]) begin
      $error("cycle %0d: testbench deactivated free entry %0d.%0d", cycle, s, k);
      errors++;
    end
    if (!deactivate && model_valid[s][k]) begin
      $error("cycle %0d: testbench activated held entry %0d.%0d", cycle, s, k);
      errors++;
    end
    if (own) begin
      expected_injects.push_back(make_packet(
                                 deactivate, s, k, deactivate ? model_write[s][k] : write, addr));
    end

    old_active = model_active(addr);
    if (deactivate) begin
      model_valid[s][k]  = 1'b0;
      model_marked[s][k] = 1'b0;
      for (int t = 0; t < NUM_SOCKETS; t++) begin
        for (int j = 0; j < PT_ENTRIES; j++) begin
          if (model_valid[t][j] && model_addr[t][j] == addr) begin
            model_marked[t][j] = 1'b1;
          end
        end
      end
    end else begin
      model_valid[s][k]  = 1'b1;
      model_write[s][k]  = write;
      model_marked[s][k] = 1'b0;
      model_addr[s][k]   = addr;
    end
    new_active = model_active(addr);
    applied++;
    step.seq    = applied;
    step.active = new_active;
    history[addr].push_back(step);

    if (old_active.found != new_active.found || old_active.socket != new_active.socket
        || old_active.slot != new_active.slot) begin
      expected.seq           = applied;
      expected.action        = '0;
      expected.action.addr   = addr;
      expected.action.active = new_active.found;
      expected.action.socket = SOCKET_W'(new_active.socket);
      expected.action.slot   = PSLOT_W'(new_active.slot);
      expected.action.write  = new_active.write;
      expected_actions.push_back(expected);
    end
  endfunction

  // Active entry of a line after the first seq messages
  function automatic active_t history_active(line_t addr, int seq);
    active_t result;
    result = '{found: 1'b0, socket: 0, slot: 0, write: 1'b0};
    if (history.exists(addr)) begin
      for (int i = 0; i < history[addr].size(); i++) begin
        if (history[addr][i].seq <= seq) begin
          result = history[addr][i].active;
        end
      end
    end
    return result;
  endfunction

  // A re-send names the active entry of another socket, as the table held it
  // at some point after the last action and before the next expected one
  function automatic bit resend_fits(tsy_ptable_action_t seen);
    int      last;
    active_t state;
    if (!seen.active || seen.socket == socket_id) begin
      return 1'b0;
    end
    last = (expected_actions.size() != 0) ? expected_actions[0].seq - 1 : applied;
    for (int seq = matched_seq; seq <= last; seq++) begin
      state = history_active(seen.addr, seq);
      if (state.found && SOCKET_W'(state.socket) == seen.socket
          && PSLOT_W'(state.slot) == seen.slot && state.write == seen.write) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Monitor: checks sample before the edge, the model moves with it
  // ===========================================================================

  int unsigned persist_hold;
  int unsigned miss_hold;
  int unsigned recall_hold;

  task automatic check_reset_outputs();
    if (persist_ready || miss_ready || recall_ready || action_valid || inject_valid
        || (lookup_result_valid != '0) || query_result_valid || idle) begin
      $error("cycle %0d: handshake output high in reset", cycle);
      errors++;
    end
    checks++;
  endtask

  task automatic check_results();
    lookup_expect_t head;
    bit             lookup_due;
    bit             query_due;

    for (int port = 0; port < PT_LOOKUPS; port++) begin
      lookup_due = expected_lookups[port].size() != 0 && expected_lookups[port][0].due == cycle;
      if (lookup_result_valid[port] != lookup_due) begin
        $error("cycle %0d: port %0d lookup result valid %0b, expected %0b", cycle, port,
               lookup_result_valid[port], lookup_due);
        errors++;
      end else if (lookup_due) begin
        head = expected_lookups[port].pop_front();
        if (lookup_active[port] !== head.active.found
            || lookup_socket[port] !== SOCKET_W'(head.active.socket)
            || lookup_slot[port] !== PSLOT_W'(head.active.slot)
            || lookup_write[port] !== head.active.write) begin
          $error(
              "cycle %0d: port %0d lookup %h gave active %0b socket %0d slot %0d write %0b, expected %0b %0d %0d %0b",
              cycle, port, head.addr, lookup_active[port], lookup_socket[port], lookup_slot[port],
              lookup_write[port], head.active.found, head.active.socket, head.active.slot,
              head.active.write);
          errors++;
        end
        checks++;
      end
    end

    query_due = expected_queries.size() != 0 && expected_queries[0].due == cycle;
    if (query_result_valid != query_due) begin
      $error("cycle %0d: query result valid %0b, expected %0b", cycle, query_result_valid,
             query_due);
      errors++;
    end else if (query_due) begin
      head = expected_queries.pop_front();
      if (query_marked !== head.marked) begin
        $error("cycle %0d: query %h gave marked %0b, expected %0b", cycle, head.addr, query_marked,
               head.marked);
        errors++;
      end
      checks++;
    end
  endtask

  task automatic check_outputs();
    tsy_ptable_action_t expected_action;
    tsy_pkt_t           expected_packet;

    // An action that is not the next expected one must be a re-send
    if (action_valid && action_ready) begin
      if (expected_actions.size() != 0 && action === expected_actions[0].action) begin
        matched_seq = expected_actions.pop_front().seq;
        seen_actions.push_back(action);
      end else if (resend_fits(action)) begin
        if (last_resend_cycle >= 0 && cycle - last_resend_cycle < RESEND_PERIOD) begin
          $error("cycle %0d: re-send %0d cycles after the last one", cycle,
                 cycle - last_resend_cycle);
          errors++;
        end
        last_resend_cycle = cycle;
        seen_resends.push_back('{cycle: cycle, action: action});
        resend_total++;
      end else if (expected_actions.size() == 0) begin
        $error("cycle %0d: unexpected action line %h active %0b socket %0d slot %0d", cycle,
               action.addr, action.active, action.socket, action.slot);
        errors++;
      end else begin
        expected_action = expected_actions.pop_front().action;
        seen_actions.push_back(action);
        $error("cycle %0d: action %p, expected %p", cycle, action, expected_action);
        errors++;
      end
      checks++;
    end

    // Idle only with both queues empty and no message taken in two cycles
    if (idle) begin
      if (action_valid || inject_valid
          || (accept_cycle.size() != 0 && cycle - accept_cycle[$] <= 2)) begin
        $error("cycle %0d: idle with a message in the table", cycle);
        errors++;
      end
      checks++;
    end

    if (inject_valid && inject_ready) begin
      if (test_name == "broadcast_fields") begin
        seen_injects.push_back(inject_pkt.hdr);
      end
      if (expected_injects.size() == 0) begin
        $error("cycle %0d: unexpected broadcast %p", cycle, inject_pkt.hdr);
        errors++;
      end else begin
        expected_packet = expected_injects.pop_front();
        if (inject_pkt !== expected_packet) begin
          $error("cycle %0d: broadcast %p, expected %p", cycle, inject_pkt.hdr,
                 expected_packet.hdr);
          errors++;
        end
      end
      checks++;
    end
  endtask

  // Lookups and queries see every update accepted in an earlier cycle
  task automatic accept_searches();
    lookup_expect_t entry;
    for (int port = 0; port < PT_LOOKUPS; port++) begin
      if (lookup_valid[port]) begin
        entry.due    = cycle + LOOKUP_LATENCY;
        entry.addr   = lookup_addr[port];
        entry.active = model_active(lookup_addr[port]);
        entry.marked = 1'b0;
        expected_lookups[port].push_back(entry);
      end
    end
    if (query_valid) begin
      entry.due    = cycle + LOOKUP_LATENCY;
      entry.addr   = query_addr;
      entry.active = '{found: 1'b0, socket: 0, slot: 0, write: 1'b0};
      entry.marked = model_line_marked(query_addr);
      expected_queries.push_back(entry);
    end
  endtask

  task automatic accept_updates();
    int accepted;
    accepted = 0;
    if (persist_valid && persist_ready) begin
      model_apply(persist_pkt.hdr.opcode == OP_PDEACT, int'(persist_pkt.hdr.src),
                  int'(persist_pkt.hdr.pslot), persist_pkt.hdr.pwrite, persist_pkt.hdr.addr, 1'b0);
      accepted++;
    end
    if (miss_valid && miss_ready) begin
      model_apply(miss_deactivate, int'(socket_id), int'(miss_slot), miss_write, miss_addr, 1'b1);
      accepted++;
    end
    if (recall_valid && recall_ready) begin
      model_apply(recall_deactivate, int'(socket_id), PT_RECALL_SLOT, 1'b1, recall_addr, 1'b1);
      accepted++;
    end
    if (accepted > 1) begin
      $error("cycle %0d: %0d updates accepted in one cycle", cycle, accepted);
      errors++;
    end
    if (accepted != 0) begin
      accept_cycle.delete();
      accept_cycle.push_back(cycle);
    end

    // No source waits for ever
    persist_hold = (persist_valid && !persist_ready) ? persist_hold + 1 : 0;
    miss_hold    = (miss_valid && !miss_ready) ? miss_hold + 1 : 0;
    recall_hold  = (recall_valid && !recall_ready) ? recall_hold + 1 : 0;
    if (persist_hold > HOLD_LIMIT || miss_hold > HOLD_LIMIT || recall_hold > HOLD_LIMIT) begin
      $error("cycle %0d: a source waited over %0d cycles", cycle, HOLD_LIMIT);
      errors++;
      persist_hold = 0;
      miss_hold    = 0;
      recall_hold  = 0;
    end
  endtask

  // Flops see the reset level at the first edge, not at time zero
  int unsigned edges_in_reset;

  always @(posedge clk) begin
    edges_in_reset = rst_n ? 0 : edges_in_reset + 1;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      model_clear();
      accept_cycle.delete();
      persist_hold = 0;
      miss_hold    = 0;
      recall_hold  = 0;
      if (edges_in_reset > 0) begin
        check_reset_outputs();
      end
    end else begin
      check_results();
      check_outputs();
      accept_searches();
      accept_updates();
    end
    cycle++;
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  line_t lines[$];
  bit    stall_mode;
  bit    full_rate;
  int    action_stall;
  int    inject_stall;

  task automatic idle_inputs();
    persist_valid     = 1'b0;
    persist_pkt       = '0;
    miss_valid        = 1'b0;
    miss_deactivate   = 1'b0;
    miss_slot         = '0;
    miss_write        = 1'b0;
    miss_addr         = '0;
    recall_valid      = 1'b0;
    recall_deactivate = 1'b0;
    recall_addr       = '0;
    lookup_valid      = '0;
    lookup_addr       = '0;
    query_valid       = 1'b0;
    query_addr        = '0;
  endtask

  // Output backpressure, in bursts when stalling
  task automatic drive_readies();
    if (full_rate) begin
      action_ready = 1'b1;
      inject_ready = 1'b1;
    end else if (stall_mode) begin
      if (action_stall > 0) begin
        action_stall--;
        action_ready = 1'b0;
      end else begin
        action_ready = 1'b1;
        if ($urandom_range(0, 99) < 3) begin
          action_stall = $urandom_range(10, 120);
        end
      end
      if (inject_stall > 0) begin
        inject_stall--;
        inject_ready = 1'b0;
      end else begin
        inject_ready = 1'b1;
        if ($urandom_range(0, 99) < 3) begin
          inject_stall = $urandom_range(10, 80);
        end
      end
    end else begin
      action_ready = ($urandom_range(0, 3) != 0);
      inject_ready = ($urandom_range(0, 3) != 0);
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    drive_readies();
  endtask

  // Sources keep offering during reset, and no port may take them
  task automatic reset_for(int cycles);
    #1 rst_n = 1'b0;
    persist_valid = 1'b1;
    persist_pkt   = make_packet(1'b0, random_remote(), 0, 1'b1, line_t'({$urandom, $urandom}));
    miss_valid    = 1'b1;
    recall_valid  = 1'b1;
    lookup_valid  = '1;
    query_valid   = 1'b1;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    idle_inputs();
  endtask

  function automatic line_t random_line();
    return lines[$urandom_range(0, lines.size()-1)];
  endfunction

  function automatic int random_remote();
    int s;
    do begin
      s = $urandom_range(0, NUM_SOCKETS - 1);
    end while (s == int'(socket_id));
    return s;
  endfunction

  // Next remote message, obeying the protocol as seen from this table
  function automatic bit pick_remote(output tsy_pkt_t packet);
    int    s;
    int    k;
    line_t addr;
    for (int attempt = 0; attempt < 8; attempt++) begin
      s = random_remote();
      k = $urandom_range(0, PT_ENTRIES - 1);
      if (model_valid[s][k]) begin
        packet = make_packet(1'b1, s, k, model_write[s][k], model_addr[s][k]);
        return 1'b1;
      end
      addr = random_line();
      if (!model_line_marked(addr) && !model_socket_holds(s, addr)) begin
        packet = make_packet(1'b0, s, k, 1'($urandom_range(0, 1)), addr);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_random_miss();
    int    k;
    int    s;
    line_t addr;
    s = int'(socket_id);
    k = $urandom_range(0, PT_SLOTS - 1);
    if (model_valid[s][k]) begin
      miss_valid      = 1'b1;
      miss_deactivate = 1'b1;
      miss_slot       = PSLOT_W'(k);
      miss_write      = 1'($urandom_range(0, 1));
      miss_addr       = '0;
    end else begin
      addr = random_line();
      if (!model_line_marked(addr) && !model_socket_holds(s, addr) && !own_offered(addr)) begin
        miss_valid      = 1'b1;
        miss_deactivate = 1'b0;
        miss_slot       = PSLOT_W'(k);
        miss_write      = 1'($urandom_range(0, 1));
        miss_addr       = addr;
      end
    end
  endtask

  task automatic drive_random_recall();
    int    s;
    line_t addr;
    s = int'(socket_id);
    if (model_valid[s][PT_RECALL_SLOT]) begin
      recall_valid      = 1'b1;
      recall_deactivate = 1'b1;
      recall_addr       = '0;
    end else begin
      addr = random_line();
      if (!model_line_marked(addr) && !model_socket_holds(s, addr) && !own_offered(addr)) begin
        recall_valid      = 1'b1;
        recall_deactivate = 1'b0;
        recall_addr       = addr;
      end
    end
  endtask

  // A source offers a new message only after the last one was taken, so each
  // message is chosen from the model as it stands when it is offered.
  bit persist_taken;
  bit miss_taken;
  bit recall_taken;

  task automatic drive_random(bit first_after_reset);
    tsy_pkt_t packet;
    int       rate;
    rate = first_after_reset ? 100 : 60;

    if (persist_taken || !persist_valid) begin
      persist_valid = 1'b0;
      if ($urandom_range(1, 100) <= rate && pick_remote(packet)) begin
        persist_valid = 1'b1;
        persist_pkt = packet;
        persist_pkt.data = {(LINE_W / 32) {$urandom}};
      end
    end
    if (miss_taken || !miss_valid) begin
      miss_valid = 1'b0;
      if ($urandom_range(1, 100) <= rate / 4 || first_after_reset) begin
        drive_random_miss();
      end
    end
    if (recall_taken || !recall_valid) begin
      recall_valid = 1'b0;
      if ($urandom_range(1, 100) <= rate / 10 || first_after_reset) begin
        drive_random_recall();
      end
    end

    // Every update is followed by a lookup on one port and a query of its
    // line, and the other ports look up lines at random
    query_valid = 1'b1;
    query_addr  = (updated_cycle == cycle - 1) ? updated_line : random_line();
    for (int port = 0; port < PT_LOOKUPS; port++) begin
      lookup_valid[port] = ($urandom_range(0, 3) != 0);
      lookup_addr[port] = ($urandom_range(0, 9) == 0) ? line_t'({$urandom, $urandom}) :
          random_line();
    end
    if (updated_cycle == cycle - 1) begin
      int port;
      port               = $urandom_range(0, PT_LOOKUPS - 1);
      lookup_valid[port] = 1'b1;
      lookup_addr[port]  = updated_line;
    end
  endtask

  always @(negedge clk) begin
    persist_taken = persist_valid && persist_ready;
    miss_taken    = miss_valid && miss_ready;
    recall_taken  = recall_valid && recall_ready;
  end

  // Lines one bit apart catch a compare that ignores a bit
  task automatic choose_lines();
    line_t base;
    base = line_t'({$urandom, $urandom});
    lines.push_back(base);
    for (int i = 1; i < RANDOM_LINES; i++) begin
      lines.push_back(base ^ (line_t'(1) << $urandom_range(0, LINE_ADDR_W - 1)));
    end
  endtask

  task automatic run_random();
    for (int i = 0; i < random_cycles; i++) begin
      // Reset in mid-traffic, then traffic in the first cycle after it
      if (i == random_cycles / 3 || i == 2 * random_cycles / 3) begin
        reset_for($urandom_range(1, 4));
        drive_readies();
        drive_random(1'b1);
      end else begin
        drive_random(1'b0);
      end
      step();
    end
  endtask

  // ===========================================================================
  // Directed steps
  // ===========================================================================

  task automatic send_remote(bit deactivate, int s, int k, bit write, line_t addr);
    bit accepted;
    persist_valid = 1'b1;
    persist_pkt = make_packet(deactivate, s, k, write, addr);
    accepted = 1'b0;
    while (!accepted) begin
      @(negedge clk);
      accepted = persist_valid && persist_ready;
      step();
    end
    persist_valid = 1'b0;
  endtask

  task automatic send_miss(bit deactivate, int k, bit write, line_t addr);
    bit accepted;
    miss_valid      = 1'b1;
    miss_deactivate = deactivate;
    miss_slot       = PSLOT_W'(k);
    miss_write      = write;
    miss_addr       = addr;
    accepted        = 1'b0;
    while (!accepted) begin
      @(negedge clk);
      accepted = miss_valid && miss_ready;
      step();
    end
    miss_valid = 1'b0;
  endtask

  task automatic send_recall(bit deactivate, line_t addr);
    bit accepted;
    recall_valid      = 1'b1;
    recall_deactivate = deactivate;
    recall_addr       = addr;
    accepted          = 1'b0;
    while (!accepted) begin
      @(negedge clk);
      accepted = recall_valid && recall_ready;
      step();
    end
    recall_valid = 1'b0;
  endtask

  // Active entry of a line, against values written into the test
  task automatic check_active(line_t addr, bit found, int s, int k, bit write);
    lookup_valid = '1;
    for (int port = 0; port < PT_LOOKUPS; port++) begin
      lookup_addr[port] = addr;
    end
    step();
    lookup_valid = '0;
    repeat (LOOKUP_LATENCY) @(negedge clk);
    for (int port = 0; port < PT_LOOKUPS; port++) begin
      if (!lookup_result_valid[port] || lookup_active[port] !== found
          || (found && (lookup_socket[port] !== SOCKET_W'(s) || lookup_slot[port] !== PSLOT_W'(k)
                        || lookup_write[port] !== write))) begin
        $error(
            "cycle %0d: port %0d line %h active %0b socket %0d slot %0d write %0b, test expects %0b %0d %0d %0b",
            cycle, port, addr, lookup_active[port], lookup_socket[port], lookup_slot[port],
            lookup_write[port], found, s, k, write);
        errors++;
      end
      checks++;
    end
    step();
  endtask

  task automatic check_marked(line_t addr, bit marked);
    query_valid = 1'b1;
    query_addr  = addr;
    step();
    query_valid = 1'b0;
    repeat (LOOKUP_LATENCY) @(negedge clk);
    if (!query_result_valid || query_marked !== marked) begin
      $error("cycle %0d: line %h marked %0b, test expects %0b", cycle, addr, query_marked, marked);
      errors++;
    end
    checks++;
    step();
  endtask

  // Next forwarding action, against values written into the test
  task automatic take_action(line_t addr, bit found, int s, int k, bit write);
    tsy_ptable_action_t seen;
    int                 waited;
    waited = 0;
    while (seen_actions.size() == 0 && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (seen_actions.size() == 0) begin
      $error("cycle %0d: no action for line %h", cycle, addr);
      errors++;
    end else begin
      seen = seen_actions.pop_front();
      if (seen.addr !== addr || seen.active !== found
          || (found && (seen.socket !== SOCKET_W'(s) || seen.slot !== PSLOT_W'(k)
                        || seen.write !== write))) begin
        $error(
            "cycle %0d: action %p, test expects line %h active %0b socket %0d slot %0d write %0b",
            cycle, seen, addr, found, s, k, write);
        errors++;
      end
    end
    checks++;
  endtask

  task automatic expect_no_action(int cycles);
    repeat (cycles) step();
    if (seen_actions.size() != 0) begin
      $error("cycle %0d: unexpected action %p", cycle, seen_actions[0]);
      errors++;
      seen_actions.delete();
    end
    checks++;
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // The lower socket is served first, and its next request waits for the mark
  task automatic run_two_requests();
    line_t line_a;
    line_a    = line_t'({$urandom, $urandom});
    socket_id = 3'd1;
    step();

    send_miss(1'b0, 0, 1'b1, line_a);
    take_action(line_a, 1'b1, 1, 0, 1'b1);
    send_remote(1'b0, 5, 2, 1'b0, line_a);
    expect_no_action(10);
    check_active(line_a, 1'b1, 1, 0, 1'b1);
    check_marked(line_a, 1'b0);

    send_miss(1'b1, 0, 1'b0, '0);
    take_action(line_a, 1'b1, 5, 2, 1'b0);
    check_marked(line_a, 1'b1);

    // The tracker holds its next request while the query shows the mark
    for (int i = 0; i < 4; i++) begin
      check_marked(line_a, 1'b1);
      check_active(line_a, 1'b1, 5, 2, 1'b0);
    end

    send_remote(1'b1, 5, 2, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    check_marked(line_a, 1'b0);

    send_miss(1'b0, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, 1, 1, 1'b1);
    send_miss(1'b1, 1, 1'b0, '0);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
  endtask

  // Marks from successive deactivates with three sockets
  task automatic run_marking_order();
    line_t line_a;
    line_t line_b;
    line_a    = line_t'({$urandom, $urandom});
    line_b    = line_a ^ line_t'(1);
    socket_id = 3'd4;
    step();

    send_remote(1'b0, 6, 0, 1'b0, line_a);
    take_action(line_a, 1'b1, 6, 0, 1'b0);
    send_miss(1'b0, 3, 1'b1, line_a);
    take_action(line_a, 1'b1, 4, 3, 1'b1);
    send_remote(1'b0, 2, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, 2, 1, 1'b1);
    send_remote(1'b0, 3, 0, 1'b0, line_b);
    take_action(line_b, 1'b1, 3, 0, 1'b0);
    check_marked(line_a, 1'b0);

    send_remote(1'b1, 2, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, 4, 3, 1'b1);
    check_marked(line_a, 1'b1);
    check_marked(line_b, 1'b0);

    send_miss(1'b1, 3, 1'b0, '0);
    take_action(line_a, 1'b1, 6, 0, 1'b0);
    check_marked(line_a, 1'b1);

    send_remote(1'b1, 6, 0, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    check_marked(line_a, 1'b0);

    // A request that arrives after the marks is not marked itself
    send_remote(1'b0, 5, 1, 1'b0, line_a);
    take_action(line_a, 1'b1, 5, 1, 1'b0);
    send_remote(1'b0, 7, 2, 1'b0, line_a);
    check_marked(line_a, 1'b0);
    send_remote(1'b1, 5, 1, 1'b0, line_a);
    take_action(line_a, 1'b1, 7, 2, 1'b0);
    check_marked(line_a, 1'b1);
    send_remote(1'b1, 7, 2, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    send_remote(1'b1, 3, 0, 1'b0, line_b);
    take_action(line_b, 1'b0, 0, 0, 1'b0);
  endtask

  // Read and write requests on one line
  task automatic run_read_write();
    line_t line_a;
    line_a    = line_t'({$urandom, $urandom});
    socket_id = 3'd0;
    step();

    send_remote(1'b0, 3, 1, 1'b0, line_a);
    take_action(line_a, 1'b1, 3, 1, 1'b0);
    send_remote(1'b0, 1, 0, 1'b1, line_a);
    take_action(line_a, 1'b1, 1, 0, 1'b1);
    check_active(line_a, 1'b1, 1, 0, 1'b1);
    send_remote(1'b1, 1, 0, 1'b1, line_a);
    take_action(line_a, 1'b1, 3, 1, 1'b0);
    check_active(line_a, 1'b1, 3, 1, 1'b0);
    send_remote(1'b1, 3, 1, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);

    // One slot reused for a write after a read
    send_remote(1'b0, 3, 1, 1'b0, line_a);
    take_action(line_a, 1'b1, 3, 1, 1'b0);
    send_remote(1'b1, 3, 1, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    send_remote(1'b0, 3, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, 3, 1, 1'b1);
    send_remote(1'b1, 3, 1, 1'b1, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);

    // Own read then write, back to back
    send_miss(1'b0, 2, 1'b0, line_a);
    send_miss(1'b1, 2, 1'b0, '0);
    send_miss(1'b0, 2, 1'b1, line_a);
    take_action(line_a, 1'b1, 0, 2, 1'b0);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    take_action(line_a, 1'b1, 0, 2, 1'b1);
    check_active(line_a, 1'b1, 0, 2, 1'b1);
    send_miss(1'b1, 2, 1'b0, '0);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
  endtask

  // The recall entry beside the miss slots
  task automatic run_recall();
    line_t line_a;
    line_a    = line_t'({$urandom, $urandom});
    socket_id = 3'd2;
    step();

    send_recall(1'b0, line_a);
    take_action(line_a, 1'b1, 2, PT_RECALL_SLOT, 1'b1);
    send_miss(1'b0, 1, 1'b0, line_a);
    take_action(line_a, 1'b1, 2, 1, 1'b0);
    send_remote(1'b0, 6, PT_RECALL_SLOT, 1'b1, line_a);
    expect_no_action(10);
    send_remote(1'b0, 0, PT_RECALL_SLOT, 1'b1, line_a);
    take_action(line_a, 1'b1, 0, PT_RECALL_SLOT, 1'b1);
    check_marked(line_a, 1'b0);

    send_remote(1'b1, 0, PT_RECALL_SLOT, 1'b1, line_a);
    take_action(line_a, 1'b1, 2, 1, 1'b0);
    check_marked(line_a, 1'b1);
    send_miss(1'b1, 1, 1'b0, '0);
    take_action(line_a, 1'b1, 2, PT_RECALL_SLOT, 1'b1);
    send_recall(1'b1, '0);
    take_action(line_a, 1'b1, 6, PT_RECALL_SLOT, 1'b1);
    check_marked(line_a, 1'b1);
    send_remote(1'b1, 6, PT_RECALL_SLOT, 1'b1, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    check_marked(line_a, 1'b0);
  endtask

  // All 40 entries valid, with the action stream stalled while they fill
  task automatic run_full_table();
    line_t base;
    line_t line_of[NUM_SOCKETS][PT_ENTRIES];
    base      = line_t'({$urandom, $urandom});
    socket_id = 3'($urandom_range(0, NUM_SOCKETS - 1));
    step();

    // Every entry on a line of its own
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        line_of[s][k] = base + line_t'(s * PT_ENTRIES + k);
      end
    end
    stall_mode   = 1'b1;
    action_stall = 200;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (s != int'(socket_id)) begin
          send_remote(1'b0, s, k, 1'(k), line_of[s][k]);
        end else if (k == PT_RECALL_SLOT) begin
          send_recall(1'b0, line_of[s][k]);
        end else begin
          send_miss(1'b0, k, 1'(k), line_of[s][k]);
        end
      end
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        take_action(line_of[s][k], 1'b1, s, k,
                    (s == int'(socket_id) && k == PT_RECALL_SLOT) ? 1'b1 : 1'(k));
      end
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        check_active(line_of[s][k], 1'b1, s, k,
                     (s == int'(socket_id) && k == PT_RECALL_SLOT) ? 1'b1 : 1'(k));
      end
    end
    check_active(base + line_t'(NUM_SOCKETS * PT_ENTRIES), 1'b0, 0, 0, 1'b0);

    // Empty it, highest socket first
    for (int s = NUM_SOCKETS - 1; s >= 0; s--) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (s != int'(socket_id)) begin
          send_remote(1'b1, s, k, 1'(k), line_of[s][k]);
        end else if (k == PT_RECALL_SLOT) begin
          send_recall(1'b1, '0);
        end else begin
          send_miss(1'b1, k, 1'b0, '0);
        end
        take_action(line_of[s][k], 1'b0, 0, 0, 1'b0);
      end
    end

    // Every socket on the five lines, slot k on line k
    action_stall = 100;
    for (int s = NUM_SOCKETS - 1; s >= 0; s--) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (s != int'(socket_id)) begin
          send_remote(1'b0, s, k, 1'b1, line_of[0][k]);
        end else if (k == PT_RECALL_SLOT) begin
          send_recall(1'b0, line_of[0][k]);
        end else begin
          send_miss(1'b0, k, 1'b1, line_of[0][k]);
        end
      end
    end
    for (int k = 0; k < PT_ENTRIES; k++) begin
      check_active(line_of[0][k], 1'b1, 0, k, 1'b1);
      check_marked(line_of[0][k], 1'b0);
    end

    // Socket 0 leaves every line, which marks the 35 others
    for (int k = 0; k < PT_ENTRIES; k++) begin
      if (int'(socket_id) != 0) begin
        send_remote(1'b1, 0, k, 1'b1, line_of[0][k]);
      end else if (k == PT_RECALL_SLOT) begin
        send_recall(1'b1, '0);
      end else begin
        send_miss(1'b1, k, 1'b0, '0);
      end
    end
    for (int k = 0; k < PT_ENTRIES; k++) begin
      check_active(line_of[0][k], 1'b1, 1, k, 1'b1);
      check_marked(line_of[0][k], 1'b1);
    end

    // The rest leave in a random order
    for (int i = 0; i < 200; i++) begin
      int s;
      int k;
      s = $urandom_range(1, NUM_SOCKETS - 1);
      k = $urandom_range(0, PT_ENTRIES - 1);
      if (model_valid[s][k]) begin
        if (s != int'(socket_id)) begin
          send_remote(1'b1, s, k, 1'b1, line_of[0][k]);
        end else if (k == PT_RECALL_SLOT) begin
          send_recall(1'b1, '0);
        end else begin
          send_miss(1'b1, k, 1'b0, '0);
        end
      end
    end
    for (int s = 1; s < NUM_SOCKETS; s++) begin
      for (int k = 0; k < PT_ENTRIES; k++) begin
        if (model_valid[s][k]) begin
          if (s != int'(socket_id)) begin
            send_remote(1'b1, s, k, 1'b1, line_of[0][k]);
          end else if (k == PT_RECALL_SLOT) begin
            send_recall(1'b1, '0);
          end else begin
            send_miss(1'b1, k, 1'b0, '0);
          end
        end
      end
    end
    for (int k = 0; k < PT_ENTRIES; k++) begin
      check_active(line_of[0][k], 1'b0, 0, 0, 1'b0);
      check_marked(line_of[0][k], 1'b0);
    end
  endtask

  // Back-to-back remote messages are taken one a cycle
  task automatic run_sink_rate();
    line_t base;
    int    first_cycle;
    int    messages;
    base      = line_t'({$urandom, $urandom});
    socket_id = 3'd7;
    full_rate = 1'b1;
    step();

    for (int pass = 0; pass < 2; pass++) begin
      first_cycle = cycle;
      messages    = 0;
      for (int s = 0; s < NUM_SOCKETS - 1; s++) begin
        for (int k = 0; k < PT_ENTRIES; k++) begin
          send_remote(pass == 1, s, k, 1'b1, base + line_t'(s * PT_ENTRIES + k));
          messages++;
        end
      end
      if (cycle - first_cycle != messages) begin
        $error("cycle %0d: %0d messages took %0d cycles", cycle, messages, cycle - first_cycle);
        errors++;
      end
      checks++;
    end
    full_rate = 1'b0;
  endtask

  // Next re-send, against values written into the test
  task automatic take_resend(line_t addr, int s, int k, bit write, int limit);
    resend_seen_t seen;
    int           waited;
    waited = 0;
    while (seen_resends.size() == 0 && waited < limit) begin
      step();
      waited++;
    end
    if (seen_resends.size() == 0) begin
      $error("cycle %0d: no re-send within %0d cycles, test expects line %h", cycle, limit, addr);
      errors++;
    end else begin
      seen = seen_resends.pop_front();
      if (seen.action.addr !== addr || !seen.action.active
          || seen.action.socket !== SOCKET_W'(s) || seen.action.slot !== PSLOT_W'(k)
          || seen.action.write !== write) begin
        $error("cycle %0d: re-send %p, test expects line %h socket %0d slot %0d write %0b", cycle,
               seen.action, addr, s, k, write);
        errors++;
      end
    end
    checks++;
  endtask

  // Drop re-sends until one of the given line arrives
  task automatic skip_resends_until(line_t addr, int limit);
    int waited;
    waited = 0;
    while ((seen_resends.size() == 0 || seen_resends[0].action.addr != addr) && waited < limit) begin
      if (seen_resends.size() != 0) begin
        void'(seen_resends.pop_front());
      end
      step();
      waited++;
    end
  endtask

  // Own broadcasts carry the fields of their opcode and zeros elsewhere
  task automatic expect_broadcast(bit deactivate, int k, bit write, line_t addr);
    tsy_hdr_t want;
    int       waited;
    waited = 0;
    while (seen_injects.size() == 0 && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    want        = '0;
    want.cls    = CLS_PER;
    want.opcode = deactivate ? OP_PDEACT : OP_PACT;
    want.src    = socket_id;
    want.bcast  = 1'b1;
    want.addr   = addr;
    want.pslot  = PSLOT_W'(k);
    if (!deactivate) begin
      want.pwrite = write;
    end
    if (seen_injects.size() == 0) begin
      $error("cycle %0d: no broadcast for line %h", cycle, addr);
      errors++;
    end else if (seen_injects[0] !== want) begin
      $error("cycle %0d: broadcast %p, expected %p", cycle, seen_injects[0], want);
      errors++;
      void'(seen_injects.pop_front());
    end else begin
      void'(seen_injects.pop_front());
    end
    checks++;
  endtask

  task automatic run_broadcast_fields();
    line_t line_a;
    line_t line_b;
    line_a    = line_t'({$urandom, $urandom});
    line_b    = line_a ^ line_t'(2);
    socket_id = 3'($urandom_range(0, NUM_SOCKETS - 1));
    step();

    // Persistent write and read of the own misses
    send_miss(1'b0, 1, 1'b1, line_a);
    expect_broadcast(1'b0, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, int'(socket_id), 1, 1'b1);
    send_miss(1'b1, 1, 1'b0, '0);
    expect_broadcast(1'b1, 1, 1'b0, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    send_miss(1'b0, 3, 1'b0, line_b);
    expect_broadcast(1'b0, 3, 1'b0, line_b);
    take_action(line_b, 1'b1, int'(socket_id), 3, 1'b0);
    send_miss(1'b1, 3, 1'b1, '0);
    expect_broadcast(1'b1, 3, 1'b0, line_b);
    take_action(line_b, 1'b0, 0, 0, 1'b0);

    // The recall entry is always a write
    send_recall(1'b0, line_b);
    expect_broadcast(1'b0, PT_RECALL_SLOT, 1'b1, line_b);
    take_action(line_b, 1'b1, int'(socket_id), PT_RECALL_SLOT, 1'b1);
    send_recall(1'b1, '0);
    expect_broadcast(1'b1, PT_RECALL_SLOT, 1'b0, line_b);
    take_action(line_b, 1'b0, 0, 0, 1'b0);
    expect_no_action(10);
    if (seen_injects.size() != 0) begin
      $error("cycle %0d: %0d broadcasts more than the test sent", cycle, seen_injects.size());
      errors++;
    end
    checks++;
  endtask

  // Re-sends take the lines whose active entry another socket holds in turn,
  // by socket and slot, and skip lines that the own socket holds
  task automatic run_resend();
    line_t line_a;
    line_t line_b;
    line_t line_c;
    line_t line_d;
    int    period;
    line_a    = line_t'({$urandom, $urandom});
    line_b    = line_a ^ line_t'(2);
    line_c    = line_a ^ line_t'(4);
    line_d    = line_a ^ line_t'(8);
    period    = RESEND_PERIOD + RESEND_SLACK;
    socket_id = 3'd4;
    full_rate = 1'b1;
    step();

    send_remote(1'b0, 2, 1, 1'b1, line_a);
    take_action(line_a, 1'b1, 2, 1, 1'b1);
    send_remote(1'b0, 6, 0, 1'b0, line_b);
    take_action(line_b, 1'b1, 6, 0, 1'b0);
    send_miss(1'b0, 2, 1'b0, line_c);
    take_action(line_c, 1'b1, 4, 2, 1'b0);
    send_remote(1'b0, 7, 3, 1'b1, line_c);
    send_remote(1'b0, 5, 2, 1'b0, line_d);
    take_action(line_d, 1'b1, 5, 2, 1'b0);
    send_remote(1'b0, 1, PT_RECALL_SLOT, 1'b1, line_d);
    take_action(line_d, 1'b1, 1, PT_RECALL_SLOT, 1'b1);
    expect_no_action(4);

    // Lines D (1.4), A (2.1) and B (6.0) in that order, from wherever the
    // turn stands
    skip_resends_until(line_d, 4 * period);
    for (int turn = 0; turn < 2; turn++) begin
      take_resend(line_d, 1, PT_RECALL_SLOT, 1'b1, period);
      take_resend(line_a, 2, 1, 1'b1, period);
      take_resend(line_b, 6, 0, 1'b0, period);
    end

    // Socket 1 leaves D, whose active entry becomes 5.2, after A
    send_remote(1'b1, 1, PT_RECALL_SLOT, 1'b1, line_d);
    take_action(line_d, 1'b1, 5, 2, 1'b0);
    seen_resends.delete();
    skip_resends_until(line_a, 4 * period);
    take_resend(line_a, 2, 1, 1'b1, period);
    take_resend(line_d, 5, 2, 1'b0, period);
    take_resend(line_b, 6, 0, 1'b0, period);

    // The own socket takes B, so A and D alternate
    send_miss(1'b0, 1, 1'b1, line_b);
    take_action(line_b, 1'b1, 4, 1, 1'b1);
    seen_resends.delete();
    skip_resends_until(line_a, 4 * period);
    for (int turn = 0; turn < 2; turn++) begin
      take_resend(line_a, 2, 1, 1'b1, period);
      take_resend(line_d, 5, 2, 1'b0, period);
    end

    // No line held by another socket: nothing for three periods, and idle
    send_remote(1'b1, 2, 1, 1'b1, line_a);
    take_action(line_a, 1'b0, 0, 0, 1'b0);
    send_remote(1'b1, 5, 2, 1'b0, line_d);
    take_action(line_d, 1'b0, 0, 0, 1'b0);
    repeat (4) step();
    seen_resends.delete();
    repeat (3 * period) step();
    if (seen_resends.size() != 0) begin
      $error("cycle %0d: re-send %p with no line of another socket active", cycle,
             seen_resends[0].action);
      errors++;
    end
    if (!idle) begin
      $error("cycle %0d: table not idle with nothing to send", cycle);
      errors++;
    end
    checks += 2;

    // The own socket leaves C, so 7.3 becomes active and is sent again
    send_miss(1'b1, 2, 1'b0, '0);
    take_action(line_c, 1'b1, 7, 3, 1'b1);
    check_marked(line_c, 1'b1);
    take_resend(line_c, 7, 3, 1'b1, period);
    take_resend(line_c, 7, 3, 1'b1, period);

    send_remote(1'b1, 7, 3, 1'b1, line_c);
    take_action(line_c, 1'b0, 0, 0, 1'b0);
    send_remote(1'b1, 6, 0, 1'b0, line_b);
    send_miss(1'b1, 1, 1'b0, '0);
    take_action(line_b, 1'b0, 0, 0, 1'b0);
    full_rate = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("stall=%d", stall_option)) begin
      stall_option = 0;
    end
    if (!$value$plusargs("cycles=%d", random_cycles)) begin
      random_cycles = RANDOM_CYCLES;
    end
    stall_mode = (stall_option != 0);
    void'($urandom(seed));
    checks         = 0;
    resend_total   = 0;
    full_rate      = 1'b0;
    updated_cycle  = -2;
    edges_in_reset = 0;
    errors         = 0;
    cycle          = 0;
    action_stall   = 0;
    inject_stall   = 0;
    socket_id      = 3'($urandom_range(0, NUM_SOCKETS - 1));
    rst_n          = 1'b0;
    idle_inputs();
    drive_readies();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // An access in the first cycle after reset
    if (test_name == "random") begin
      choose_lines();
      drive_random(1'b1);
      step();
      run_random();
    end else begin
      lookup_valid = '1;
      query_valid  = 1'b1;
      query_addr   = line_t'({$urandom, $urandom});
      for (int port = 0; port < PT_LOOKUPS; port++) begin
        lookup_addr[port] = query_addr;
      end
      step();
      idle_inputs();
      case (test_name)
        "two_requests":  run_two_requests();
        "marking_order": run_marking_order();
        "read_write":    run_read_write();
        "recall":        run_recall();
        "full_table":    run_full_table();
        "sink_rate":     run_sink_rate();
        "resend":        run_resend();
        "broadcast_fields": run_broadcast_fields();
        default: begin
          $error("unknown test %s", test_name);
          errors++;
        end
      endcase
    end

    // Drain, then every expected output must have been seen
    stall_mode   = 1'b0;
    lookup_valid = '0;
    query_valid  = 1'b0;
    for (int i = 0; i < DRAIN_LIMIT; i++) begin
      if (persist_taken) begin
        persist_valid = 1'b0;
      end
      if (miss_taken) begin
        miss_valid = 1'b0;
      end
      if (recall_taken) begin
        recall_valid = 1'b0;
      end
      step();
      action_ready = 1'b1;
      inject_ready = 1'b1;
    end
    if (persist_valid || miss_valid || recall_valid) begin
      $error("drain: a source still waits");
      errors++;
    end
    begin
      int lookups_left;
      lookups_left = 0;
      foreach (expected_lookups[port]) begin
        lookups_left += expected_lookups[port].size();
      end
      if (expected_actions.size() != 0 || expected_injects.size() != 0 || lookups_left != 0
          || expected_queries.size() != 0) begin
        $error("drain: %0d actions, %0d broadcasts, %0d lookups, %0d queries missing",
               expected_actions.size(), expected_injects.size(), lookups_left,
               expected_queries.size());
        errors++;
      end
      for (int i = 0; i < RESEND_SLACK && !idle; i++) begin
        step();
      end
      if (!idle) begin
        $error("drain: table not idle");
        errors++;
      end
    end
    checks++;

    $display("re-sends seen %0d", resend_total);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
