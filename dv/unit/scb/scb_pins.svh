// =============================================================================
// scb_pins.svh : directed protocol cases with scripted sockets
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned PINS_SOCKET   = 2;
  localparam int unsigned PINS_LOW      = 'h1c3;
  localparam int unsigned REMOTE_HOME   = 6;
  localparam int unsigned HOP_CYCLES    = 6;
  localparam int unsigned SERVE_CYCLES  = 12;
  localparam int unsigned RETRY_CYCLES  = 20;
  localparam int unsigned SHORT_TIMEOUT = 8;
  localparam int unsigned RACE_CYCLES   = 45;
  localparam int unsigned QUEUE_AT      = 117;
  localparam int unsigned LOWER_DONE_AT = 228;
  localparam int unsigned STEP_LIMIT    = 2000;
  localparam int unsigned DEACT_LIMIT   = 300;
  localparam int unsigned CASE_LIMIT    = 8000;
  localparam int unsigned CREDIT_LIMIT  = 400;
  localparam int unsigned LINK_STEP     = 100;
  localparam int unsigned QUEUE_GAP     = 2;
  localparam int unsigned SLOW_TOKENS   = 150;
  localparam int unsigned LATE_OWNER    = 60;
  localparam int unsigned HOLD_CYCLES   = 300;
  localparam int unsigned ACK_HOLD      = 600;
  localparam int unsigned GETM_DELAY    = 14;
  localparam int unsigned SERVE_CLUSTER = 3;
  localparam int unsigned SERVE_SOCKET  = 5;
  localparam int          NO_SOCKET     = -1;
  localparam int          NO_ENTRY      = -1;
  localparam int          NO_TXN        = -1;

  // Transaction numbers of the bridge at the mesh
  localparam int unsigned ENTRY_TXN_LAST   = 95;
  localparam int unsigned BUFFER_TXN_FIRST = 96;
  localparam int unsigned BUFFER_TXN_LAST  = 127;
  localparam int unsigned SLOT_TXN_FIRST   = 128;
  localparam int unsigned SLOT_TXN_LAST    = 159;

  // Stale acknowledgement of the stale cases
  localparam int          STALE_NONE    = 0;
  localparam int          STALE_OTHER   = 1;
  localparam int          STALE_OWN     = 2;

  // ===========================================================================
  // The seven other sockets
  // ===========================================================================

  // Tokens held per socket. The bridge's count includes tokens on their way
  // to it, and owner_at names the bridge while the owner token is there or
  // on its way.
  int unsigned            held        [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
  bit                     waiting     [NUM_SOCKETS][logic [LINE_ADDR_W-1:0]];
  int unsigned            bridge_held [logic [LINE_ADDR_W-1:0]];
  int unsigned            owner_at    [logic [LINE_ADDR_W-1:0]];
  logic                   owner_dirty [logic [LINE_ADDR_W-1:0]];
  logic [LINE_W-1:0]      owner_line  [logic [LINE_ADDR_W-1:0]];
  logic [LINE_W-1:0]      latest      [logic [LINE_ADDR_W-1:0]];
  logic [LINE_W-1:0]      home_memory [logic [LINE_ADDR_W-1:0]];
  int unsigned            owner_sent  [logic [LINE_ADDR_W-1:0]];
  logic [LINE_ADDR_W-1:0] lines       [$];
  bit                     pins_on;
  bit                     ignore_transient;
  int unsigned            give_delay = HOP_CYCLES;

  // Persistent tables, one view for the seven. The bridge's entries are set
  // when its messages reach the peers.
  bit                     pt_valid  [NUM_SOCKETS][PT_ENTRIES];
  bit                     pt_marked [NUM_SOCKETS][PT_ENTRIES];
  bit                     pt_write  [NUM_SOCKETS][PT_ENTRIES];
  int unsigned            pt_set_at [NUM_SOCKETS][PT_ENTRIES];
  logic [LINE_ADDR_W-1:0] pt_addr   [NUM_SOCKETS][PT_ENTRIES];

  // A socket whose persistent write reaches the other tables just before the
  // bridge's own activation of race_line
  logic [LINE_ADDR_W-1:0] race_line;
  int                     race_socket;
  int unsigned            race_delay;

  // Packets for the bridge, held until due
  typedef struct packed {
    logic [31:0]       due;
    logic [PORT_W-1:0] port;
    tsy_pkt_t          pkt;
  } pins_out_t;

  pins_out_t   outbox        [$];

  // Packets of the bridge, broadcasts once
  tsy_pkt_t    bridge_out    [$];
  int unsigned bridge_out_at [$];

  int unsigned case_start;
  int unsigned case_deadline;

  function automatic string access(bit write);
    if (write) begin
      return "write";
    end
    return "read";
  endfunction

  function automatic string short_line(logic [LINE_W-1:0] data);
    return $sformatf("%h..", data[63:0]);
  endfunction

  function automatic logic [LINE_W-1:0] store_value();
    logic [LINE_W-1:0] data;
    for (int w = 0; w < LINE_W / 32; w++) begin
      data[32*w+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic void track_line(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    lines.push_back(addr);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      held[s][addr]    = 0;
      waiting[s][addr] = 0;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      copy_state[c][addr] = MST_I;
    end
    bridge_held[addr] = 0;
    owner_dirty[addr] = 1'b0;
    owner_sent[addr]  = 0;
  endfunction

  // All eight tokens at a modelled home
  function automatic void track_remote(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    track_line(addr);
    held[home_of(addr)][addr] = NUM_TOKENS;
    owner_at[addr]            = home_of(addr);
    home_memory[addr]         = memory_value(addr);
    owner_line[addr]          = home_memory[addr];
    latest[addr]              = home_memory[addr];
  endfunction

  // All eight tokens at the bridge, the home
  function automatic void track_local(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    track_line(addr);
    bridge_held[addr] = NUM_TOKENS;
    owner_at[addr]    = socket_id;
    latest[addr]      = line_value(addr);
    owner_line[addr]  = latest[addr];
  endfunction

  // ===========================================================================
  // Persistent tables
  // ===========================================================================

  function automatic int active_socket(logic [LINE_ADDR_W-1:0] addr);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int e = 0; e < PT_ENTRIES; e++) begin
        if (pt_valid[s][e] && pt_addr[s][e] == addr) begin
          return s;
        end
      end
    end
    return NO_SOCKET;
  endfunction

  function automatic int table_entry(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
    for (int e = 0; e < PT_ENTRIES; e++) begin
      if (pt_valid[socket][e] && pt_addr[socket][e] == addr) begin
        return e;
      end
    end
    return NO_ENTRY;
  endfunction

  function automatic bit active_write(logic [LINE_ADDR_W-1:0] addr);
    int socket;
    socket = active_socket(addr);
    return socket != NO_SOCKET && pt_write[socket][table_entry(socket, addr)];
  endfunction

  function automatic bit any_marked(logic [LINE_ADDR_W-1:0] addr);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int e = 0; e < PT_ENTRIES; e++) begin
        if (pt_valid[s][e] && pt_marked[s][e] && pt_addr[s][e] == addr) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void table_set(int unsigned socket, int unsigned slot, logic [LINE_ADDR_W-1:0] addr,
                                    bit write);
    checks++;
    if (slot >= PT_ENTRIES || pt_valid[socket][slot] || table_entry(socket, addr) != NO_ENTRY) begin
      fail($sformatf("OP_PACT of %h from socket %0d in slot %0d, which is taken or holds the line", addr, socket,
                     slot));
      return;
    end
    pt_valid[socket][slot]  = 1'b1;
    pt_marked[socket][slot] = 1'b0;
    pt_write[socket][slot]  = write;
    pt_addr[socket][slot]   = addr;
    pt_set_at[socket][slot] = cycle;
  endfunction

  function automatic void table_clear(int unsigned socket, int unsigned slot, logic [LINE_ADDR_W-1:0] addr);
    checks++;
    if (slot >= PT_ENTRIES || !pt_valid[socket][slot] || pt_addr[socket][slot] != addr) begin
      fail($sformatf("OP_PDEACT of %h from socket %0d in slot %0d, which holds no entry of the line", addr, socket,
                     slot));
      return;
    end
    pt_valid[socket][slot] = 1'b0;
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int e = 0; e < PT_ENTRIES; e++) begin
        if (pt_valid[s][e] && pt_addr[s][e] == addr) begin
          pt_marked[s][e] = 1'b1;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Packets of the modelled sockets
  // ===========================================================================

  // Port on which a broadcast from `source` reaches the bridge: the last
  // dimension of its order in which the two sockets differ
  function automatic int unsigned broadcast_port(int unsigned source, tsy_hdr_t hdr);
    int unsigned diff;
    int unsigned dim;
    int unsigned port;
    diff = source ^ int'(socket_id);
    port = 0;
    for (int step = 0; step < NUM_PORTS; step++) begin
      dim = hdr.cls == CLS_REQ ? (int'(hdr.lane) + step) % NUM_PORTS : step;
      if (diff[dim]) begin
        port = dim;
      end
    end
    return port;
  endfunction

  // Port on which a unicast of the bridge leaves: the lowest differing bit
  function automatic int unsigned departure_port(int unsigned target);
    int unsigned diff;
    diff = target ^ int'(socket_id);
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (diff[d]) begin
        return d;
      end
    end
    return 0;
  endfunction

  function automatic void post(int unsigned port, tsy_pkt_t pkt, int unsigned delay);
    pins_out_t item;
    item.due  = cycle + delay;
    item.port = PORT_W'(port);
    item.pkt  = pkt;
    outbox.push_back(item);
  endfunction

  function automatic tsy_pkt_t broadcast_packet(int unsigned src, tsy_cls_e cls, tsy_op_e opcode,
                                                logic [LINE_ADDR_W-1:0] addr);
    tsy_pkt_t pkt;
    pkt            = '0;
    pkt.hdr.cls    = cls;
    pkt.hdr.lane   = cls == CLS_REQ ? lane_of(addr) : '0;
    pkt.hdr.opcode = opcode;
    pkt.hdr.src    = SOCKET_W'(src);
    pkt.hdr.bcast  = 1'b1;
    pkt.hdr.addr   = addr;
    return pkt;
  endfunction

  // Tokens leave a modelled socket. Only the owner's holder sends the line.
  function automatic void give(int unsigned from, int unsigned to, tsy_cls_e cls, logic [LINE_ADDR_W-1:0] addr,
                               int unsigned tokens, bit owner, bit with_data, logic [TAG_W-1:0] tag);
    tsy_pkt_t pkt;
    checks++;
    if (held[from][addr] < tokens || tokens == 0 || (owner && owner_at[addr] != from)) begin
      fail($sformatf("script: socket %0d gives %0d tokens of %h and holds %0d", from, tokens, addr,
                     held[from][addr]));
      return;
    end
    held[from][addr] -= tokens;
    if (owner) begin
      owner_at[addr] = to;
    end
    if (to != int'(socket_id)) begin
      held[to][addr] += tokens;
      return;
    end
    pkt              = '0;
    pkt.hdr.cls      = cls;
    pkt.hdr.opcode   = OP_TOKENS;
    pkt.hdr.src      = SOCKET_W'(from);
    pkt.hdr.dst      = socket_id;
    pkt.hdr.tag      = tag;
    pkt.hdr.addr     = addr;
    pkt.hdr.tokens   = TOKEN_W'(tokens);
    pkt.hdr.owner    = owner;
    pkt.hdr.dirty    = owner && owner_dirty[addr];
    pkt.hdr.has_data = with_data;
    if (with_data) begin
      pkt.data = owner_line[addr];
    end
    bridge_held[addr] += tokens;
    if (owner) begin
      owner_sent[addr] = cycle;
    end
    post(arrival_port(from), pkt, give_delay);
  endfunction

  // The destination of an answer is fixed at hand-over: another socket's
  // active persistent request takes it
  function automatic void answer(int unsigned from, int unsigned requester, logic [LINE_ADDR_W-1:0] addr,
                                 int unsigned tokens, bit owner, bit with_data, logic [TAG_W-1:0] tag);
    int active;
    active = active_socket(addr);
    give(from, active != NO_SOCKET && active != int'(from) ? active : requester, CLS_RSP, addr, tokens, owner,
         with_data, tag);
  endfunction

  // Holders answer a transient request by rules 1 and 2, and ignore it while
  // a persistent request is active or their own request is open
  function automatic void transient(int unsigned requester, logic [LINE_ADDR_W-1:0] addr, bit exclusive,
                                    logic [TAG_W-1:0] tag);
    if (active_socket(addr) != NO_SOCKET) begin
      return;
    end
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (s == int'(socket_id) || s == int'(requester) || held[s][addr] == 0 || waiting[s][addr]) begin
        continue;
      end
      if (exclusive) begin
        answer(s, requester, addr, held[s][addr], owner_at[addr] == s, owner_at[addr] == s, tag);
      end else if (owner_at[addr] == s) begin
        answer(s, requester, addr, 1, held[s][addr] == 1, 1'b1, tag);
      end
    end
  endfunction

  // Rule 7: holders give tokens to another socket's active persistent request
  function automatic void settle(logic [LINE_ADDR_W-1:0] addr);
    int active;
    bit write;
    active = active_socket(addr);
    if (active == NO_SOCKET) begin
      return;
    end
    write = active_write(addr);
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      if (s == int'(socket_id) || s == active || held[s][addr] == 0) begin
        continue;
      end
      if (write) begin
        give(s, active, CLS_RSP, addr, held[s][addr], owner_at[addr] == s, owner_at[addr] == s, '0);
      end else if (owner_at[addr] == s) begin
        give(s, active, CLS_RSP, addr, 1, 1'b1, 1'b1, '0);
      end
    end
  endfunction

  function automatic void model_request(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, bit exclusive,
                                        logic [TAG_W-1:0] tag); /*verilator no_inline_task*/
    tsy_pkt_t pkt;
    pkt         = broadcast_packet(socket, CLS_REQ, exclusive ? OP_GETM : OP_GETS, addr);
    pkt.hdr.tag = tag;
    waiting[socket][addr] = 1'b1;
    post(broadcast_port(socket, pkt.hdr), pkt, HOP_CYCLES);
    transient(socket, addr, exclusive, tag);
  endfunction

  function automatic void model_persist(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, bit activate,
                                        bit write, int unsigned slot, int unsigned delay);
    tsy_pkt_t pkt;
    pkt           = broadcast_packet(socket, CLS_PER, activate ? OP_PACT : OP_PDEACT, addr);
    pkt.hdr.pslot = PSLOT_W'(slot);
    pkt.hdr.pwrite = activate && write;
    if (activate) begin
      checks++;
      if (any_marked(addr)) begin
        fail($sformatf("script: socket %0d would activate %h under a marked entry", socket, addr));
      end
      table_set(socket, slot, addr, write);
    end else begin
      table_clear(socket, slot, addr);
    end
    post(broadcast_port(socket, pkt.hdr), pkt, delay);
    $display("cycle %0d (case %0d): socket %0d %s of %h, slot %0d, %s, reaches the bridge in %0d cycles", cycle,
             cycle - case_start, socket, pkt.hdr.opcode.name(), addr, slot, access(write), delay);
  endfunction

  // A modelled socket writes the line it holds with all eight tokens
  function automatic void model_store(int unsigned socket, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    checks++;
    if (held[socket][addr] != NUM_TOKENS || owner_at[addr] != socket) begin
      fail($sformatf("script: socket %0d stores to %h with %0d tokens", socket, addr, held[socket][addr]));
    end
    latest[addr]      = store_value();
    owner_line[addr]  = latest[addr];
    owner_dirty[addr] = 1'b1;
  endfunction

  // ===========================================================================
  // Packets of the bridge
  // ===========================================================================

  function automatic void check_header(tsy_hdr_t hdr, int unsigned port);
    string what;
    what = $sformatf("%s %s of %h", hdr.cls.name(), hdr.opcode.name(), hdr.addr);
    case (hdr.opcode)
      OP_GETS, OP_GETM: begin
        expect_eq({what, ": class"}, hdr.cls, CLS_REQ);
        expect_eq({what, ": lane"}, hdr.lane, lane_of(hdr.addr));
        expect_eq({what, ": bcast and dst"}, {hdr.bcast, hdr.dst}, {1'b1, SOCKET_W'(0)});
      end
      OP_PACT, OP_PDEACT: begin
        expect_eq({what, ": class"}, hdr.cls, CLS_PER);
        expect_eq({what, ": bcast and dst"}, {hdr.bcast, hdr.dst}, {1'b1, SOCKET_W'(0)});
        expect_eq({what, ": pslot in range"}, hdr.pslot < PT_ENTRIES, 1);
      end
      OP_TOKENS: begin
        expect_eq({what, ": class"}, hdr.cls inside {CLS_RSP, CLS_WB}, 1);
        expect_eq({what, ": bcast"}, hdr.bcast, 1'b0);
        expect_eq({what, ": tokens 1 to 8"}, hdr.tokens >= 1 && hdr.tokens <= NUM_TOKENS, 1);
        expect_eq({what, ": owner only with data"}, hdr.owner && !hdr.has_data, 0);
        expect_eq({what, ": dirty only with owner"}, hdr.dirty && !hdr.owner, 0);
        checks++;
        if (hdr.dst == socket_id || port != departure_port(hdr.dst)) begin
          fail($sformatf("%s: to socket %0d on port %0d", what, hdr.dst, port));
        end
      end
      default: fail({what, ": opcode not sent by a bridge"});
    endcase
  endfunction

  function automatic void bridge_tokens(tsy_pkt_t pkt);
    tsy_hdr_t               hdr;
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            target;
    int unsigned            home;
    hdr    = pkt.hdr;
    addr   = hdr.addr;
    target = hdr.dst;
    home   = home_of(addr);
    checks++;
    if (!bridge_held.exists(addr)) begin
      fail($sformatf("tokens of %h, a line of no case", addr));
      return;
    end
    if (bridge_held[addr] < hdr.tokens) begin
      fail($sformatf("%h: the bridge sends %0d tokens and holds %0d", addr, hdr.tokens, bridge_held[addr]));
      return;
    end
    bridge_held[addr] -= hdr.tokens;
    if (hdr.owner) begin
      checks++;
      if (owner_at[addr] != socket_id) begin
        fail($sformatf("%h: owner token sent by the bridge while socket %0d holds it", addr, owner_at[addr]));
      end
      owner_at[addr]    = target;
      owner_dirty[addr] = hdr.dirty;
      owner_line[addr]  = pkt.data;
    end
    if (hdr.has_data) begin
      checks++;
      if (pkt.data != latest[addr]) begin
        fail($sformatf("%h: line to socket %0d is %s, the latest store is %s", addr, target,
                       short_line(pkt.data), short_line(latest[addr])));
      end
    end
    held[target][addr] += hdr.tokens;

    // The home takes dirty data into memory and answers from memory after
    if (target == home && hdr.owner) begin
      if (hdr.dirty) begin
        home_memory[addr] = pkt.data;
      end
      owner_line[addr]  = home_memory[addr];
      owner_dirty[addr] = 1'b0;
    end

    // Rule 5: tokens that no request of the socket wants go home
    if (hdr.cls == CLS_WB) begin
      expect_eq($sformatf("%h: writeback destination", addr), target, home);
    end else if (target != home && !waiting[target][addr] && table_entry(target, addr) == NO_ENTRY) begin
      give(target, home, CLS_WB, addr, held[target][addr], owner_at[addr] == target, owner_at[addr] == target,
           '0);
    end
  endfunction

  // Broadcasts are taken from port 0. Copies of the modelled sockets'
  // broadcasts that the bridge forwards are left alone.
  function automatic void serve_bridge_links();
    tsy_pkt_t pkt;
    tsy_hdr_t hdr;
    for (int d = 0; d < NUM_PORTS; d++) begin
      while (scb_peer_pkg::from_bridge[d].size() != 0) begin
        pkt           = scb_peer_pkg::from_bridge[d].pop_front();
        hdr           = pkt.hdr;
        last_activity = cycle;
        if (hdr.src != socket_id) begin
          checks++;
          if (!hdr.bcast) begin
            fail($sformatf("unicast from socket %0d to %0d through the bridge, which none sent", hdr.src,
                           hdr.dst));
          end
          continue;
        end
        if (hdr.bcast && d != 0) begin
          continue;
        end
        check_header(hdr, d);
        bridge_out.push_back(pkt);
        bridge_out_at.push_back(cycle);
        if (hdr.cls != CLS_REQ) begin
          $display("cycle %0d (case %0d): bridge %s of %h to %0d, slot %0d pwrite %0d, tokens %0d owner %0d dirty %0d",
                   cycle, cycle - case_start, hdr.opcode.name(), hdr.addr, hdr.bcast ? -1 : int'(hdr.dst), hdr.pslot,
                   hdr.pwrite, hdr.tokens, hdr.owner, hdr.dirty);
        end
        case (hdr.opcode)
          OP_GETS, OP_GETM: begin
            if (!ignore_transient && bridge_held.exists(hdr.addr)) begin
              transient(socket_id, hdr.addr, hdr.opcode == OP_GETM, hdr.tag);
            end
          end
          OP_PACT: begin
            if (race_socket != NO_SOCKET && hdr.addr == race_line) begin
              model_persist(race_socket, race_line, 1'b1, 1'b1, 0, race_delay);
              race_socket = NO_SOCKET;
            end
            table_set(socket_id, hdr.pslot, hdr.addr, hdr.pwrite);
          end
          OP_PDEACT: table_clear(socket_id, hdr.pslot, hdr.addr);
          OP_TOKENS: bridge_tokens(pkt);
          default: ;
        endcase
      end
    end
  endfunction

  // ===========================================================================
  // Clusters and the local home
  // ===========================================================================

  logic [LINE_W-1:0]   cluster_line  [NUM_CLUSTERS][logic [LINE_ADDR_W-1:0]];
  bit                  cluster_dirty [NUM_CLUSTERS][logic [LINE_ADDR_W-1:0]];
  tsy_mreq_t           open_req      [$];
  int unsigned         grant_order   [$];
  logic [LINE_ADDR_W-1:0] grant_addr [$];
  int unsigned         grant_cycle   [$];

  // Requests of a queue case in the order they reached the pins
  int unsigned         queued_cluster [$];
  logic [LINE_ADDR_W-1:0] queued_addr [$];
  int unsigned         queued_at      [$];

  // Grants checked against the grant rules, and clusters that store to
  // their line as soon as it is granted unique
  bit                  strict_grants;
  bit                  store_on_grant [NUM_CLUSTERS];

  // Acknowledgements that a case sends late
  bit                  hold_ack       [NUM_CLUSTERS];
  tsy_mrsp_t           held_ack       [$];

  // Transactions each cluster has started since reset
  bit                  txn_used       [NUM_CLUSTERS][logic [TXN_ID_W-1:0]];

  // Clean-unique grants whose MRSP_COMP_ACK has not reached the pins. No
  // snoop of the line may go to that cluster until it has.
  bit                  ack_owed       [NUM_CLUSTERS];
  logic [LINE_ADDR_W-1:0] ack_line    [NUM_CLUSTERS];
  logic [TXN_ID_W-1:0] ack_txn        [NUM_CLUSTERS];
  int unsigned         acked_at       [NUM_CLUSTERS];

  // Cluster snoops of the bridge as they left the pins
  tsy_msnp_t           snoop_log      [$];
  int unsigned         snoop_log_at   [$];

  // Reads of the local home and cluster snoop answers that a case holds back
  bit                  hold_reads;
  tsy_mdat_t           held_reads     [$];
  bit                  hold_snoops;

  // Flits of the bridge on the four transmit channels, and the interrupt
  // pin watched while a case expects no error
  int unsigned         bridge_flits;
  bit                  irq_watch;

  // Answers of a line must come in arrival order, unless +any_order leaves
  // only the completion checks
  bit                  check_order;
  tsy_mstate_e         granted       [NUM_CLUSTERS];
  bit                  granted_comp  [NUM_CLUSTERS];
  int unsigned         granted_at    [NUM_CLUSTERS];
  logic [TXN_ID_W-1:0] next_txn;

  tsy_msnp_t           mesh_snp_out  [$];
  tsy_mreq_t           home_queue    [$];
  logic [LINE_ADDR_W-1:0] write_addr [logic [TXN_ID_W-1:0]];
  tsy_mdat_t           write_early   [logic [TXN_ID_W-1:0]];
  tsy_msnp_t           snoop_open    [logic [LINE_ADDR_W-1:0]];
  tsy_msnp_t           snoop_again   [logic [LINE_ADDR_W-1:0]];
  int unsigned         snoop_again_at[logic [LINE_ADDR_W-1:0]];
  int unsigned         snoop_done    [logic [LINE_ADDR_W-1:0]];
  int unsigned         snoop_retries;
  logic [TXN_ID_W-1:0] snoop_txn;

  always @(negedge clk) begin
    if (pins_on) begin
      mesh_rx_snp_valid = 1'b0;
      if (mesh_snp_out.size() != 0 && rx_held[2] != 0) begin
        mesh_rx_snp_valid = 1'b1;
        mesh_rx_snp_flit  = mesh_snp_out.pop_front();
        rx_held[2]--;
        last_activity = cycle;
      end
    end
  end

  // A request on the next txn, or on `txn` when one is given
  function automatic void cluster_send(int unsigned cluster, tsy_mreq_op_e opcode, logic [LINE_ADDR_W-1:0] addr,
                                       int txn = NO_TXN); /*verilator no_inline_task*/
    tsy_mreq_t req;
    req        = '0;
    req.src    = NODE_ID_W'(cluster);
    req.tgt    = BRIDGE_NODE;
    req.txn    = txn == NO_TXN ? next_txn : TXN_ID_W'(txn);
    req.opcode = opcode;
    req.addr   = addr;
    if (txn == NO_TXN) begin
      next_txn++;
    end
    txn_used[cluster][req.txn] = 1'b1;
    mesh_req_out.push_back(req);
    if (opcode inside {MREQ_WRITE_BACK, MREQ_EVICT}) begin
      copy_state[cluster][addr] = MST_I;
    end
    open_req.push_back(req);
  endfunction

  function automatic bit is_open(int unsigned cluster); /*verilator no_inline_task*/
    foreach (open_req[i]) begin
      if (open_req[i].src == NODE_ID_W'(cluster)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void cluster_store(int unsigned cluster, logic [LINE_ADDR_W-1:0] addr);
    checks++;
    if (!(copy_state[cluster][addr] inside {MST_UC, MST_UD})) begin
      fail($sformatf("script: cluster %0d stores to %h in state %0d", cluster, addr, copy_state[cluster][addr]));
    end
    latest[addr]                 = store_value();
    cluster_line[cluster][addr]  = latest[addr];
    cluster_dirty[cluster][addr] = 1'b1;
    copy_state[cluster][addr]    = MST_UD;
  endfunction

  // Tokens of the line that have reached the bridge, without those still in
  // the outbox
  function automatic int unsigned tokens_in(logic [LINE_ADDR_W-1:0] addr, output bit owner);
    int unsigned tokens;
    tokens = bridge_held[addr];
    owner  = owner_at[addr] == socket_id;
    foreach (outbox[i]) begin
      if (outbox[i].pkt.hdr.opcode == OP_TOKENS && outbox[i].pkt.hdr.addr == addr &&
          outbox[i].pkt.hdr.dst == socket_id) begin
        tokens -= outbox[i].pkt.hdr.tokens;
        owner &= !outbox[i].pkt.hdr.owner;
      end
    end
    return tokens;
  endfunction

  // Grant rules of the transaction table. A remote line is dirty while its
  // latest store has not reached its home.
  function automatic void check_grant(int unsigned cluster, tsy_mreq_t req, bit with_data, tsy_mstate_e state);
    string       what;
    bit          responsible;
    bit          others;
    bit          owner;
    bit          present;
    bit          dirty;
    int unsigned tokens;
    what        = $sformatf("cluster %0d %s of %h", cluster, req.opcode.name(), req.addr);
    responsible = 1'b0;
    others      = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (c != int'(cluster)) begin
        responsible |= copy_state[c][req.addr] inside {MST_SO, MST_UC, MST_UD};
        others      |= copy_state[c][req.addr] != MST_I;
      end
    end
    tokens  = tokens_in(req.addr, owner);
    present = copy_state[cluster][req.addr] != MST_I;
    dirty   = latest[req.addr] != home_memory[req.addr];

    case (req.opcode)
      MREQ_READ_SHARED: begin
        expect_eq({what, ": answered with data"}, with_data, 1);
        expect_eq($sformatf("%s: state (owner token %0s, a copy with write-back responsibility %0s; 1 is MST_SC)",
                            what, owner ? "here" : "away", responsible ? "held" : "absent"), state,
                  owner && !responsible ? MST_SO : MST_SC);
      end
      MREQ_READ_UNIQUE, MREQ_CLEAN_UNIQUE: begin
        if (req.opcode == MREQ_CLEAN_UNIQUE) begin
          expect_eq($sformatf("%s: with data only when the copy is gone (copy %0s)", what,
                              present ? "present" : "gone"), with_data, !present);
          if (present) begin
            expect_eq($sformatf("%s: state over a %s line (3 is MST_UC)", what, dirty ? "dirty" : "clean"), state,
                      dirty ? MST_UD : MST_UC);
          end
        end else begin
          expect_eq({what, ": answered with data"}, with_data, 1);
        end
        expect_eq({what, ": tokens at the bridge"}, tokens, NUM_TOKENS);
        expect_eq({what, ": other clusters' copies invalid"}, others, 0);
      end
      default: ;
    endcase
  endfunction

  // An answer to a cluster request: data or MRSP_COMP
  function automatic void cluster_answer(int unsigned cluster, logic [TXN_ID_W-1:0] txn, bit with_data,
                                         tsy_mstate_e state, logic [LINE_W-1:0] data);
    tsy_mreq_t req;
    int        found;
    string     what;
    found = NO_ENTRY;
    foreach (open_req[i]) begin
      if (open_req[i].src == NODE_ID_W'(cluster) && open_req[i].txn == txn) begin
        found = i;
        break;
      end
    end
    checks++;
    if (found == NO_ENTRY) begin
      fail($sformatf("answer to cluster %0d txn %0d, which has no request open", cluster, txn));
      return;
    end
    req  = open_req[found];
    what = $sformatf("cluster %0d %s of %h", cluster, req.opcode.name(), req.addr);
    for (int i = 0; i < found; i++) begin
      checks++;
      if (check_order && (open_req[i].addr == req.addr)) begin
        fail($sformatf("%s answered before cluster %0d, which asked earlier", what, open_req[i].src));
      end
    end
    if (strict_grants) begin
      check_grant(cluster, req, with_data, state);
    end
    open_req.delete(found);
    grant_order.push_back(cluster);
    grant_addr.push_back(req.addr);
    grant_cycle.push_back(cycle);
    granted[cluster]      = state;
    granted_comp[cluster] = !with_data;
    granted_at[cluster]   = cycle;
    $display("cycle %0d (case %0d): %s answered, %s%s", cycle, cycle - case_start, what, state.name(),
             with_data ? " with data" : "");

    case (req.opcode)
      MREQ_READ_SHARED: expect_eq({what, ": state"}, state inside {MST_SC, MST_SO}, 1);
      MREQ_READ_UNIQUE, MREQ_CLEAN_UNIQUE: expect_eq({what, ": state"}, state inside {MST_UC, MST_UD}, 1);
      default: begin
        expect_eq({what, ": answered without data"}, with_data, 0);
        return;
      end
    endcase
    if (with_data) begin
      checks++;
      if (data != latest[req.addr]) begin
        fail($sformatf("%s: line %s, the latest store is %s", what, short_line(data), short_line(latest[req.addr])));
      end
      cluster_line[cluster][req.addr] = data;
    end
    cluster_dirty[cluster][req.addr] = state == MST_UD;
    copy_state[cluster][req.addr]    = state;
    if (req.opcode == MREQ_CLEAN_UNIQUE) begin
      ack_owed[cluster] = 1'b1;
      ack_line[cluster] = req.addr;
      ack_txn[cluster]  = txn;
    end
    if (hold_ack[cluster]) begin
      held_ack.push_back(mesh_rsp(cluster, BRIDGE_NODE, txn, MRSP_COMP_ACK, MST_I));
    end else begin
      mesh_rsp_out.push_back(mesh_rsp(cluster, BRIDGE_NODE, txn, MRSP_COMP_ACK, MST_I));
    end
    if (store_on_grant[cluster] && state inside {MST_UC, MST_UD}) begin
      store_on_grant[cluster] = 1'b0;
      cluster_store(cluster, req.addr);
      $display("cycle %0d (case %0d): cluster %0d stores %s to %h", cycle, cycle - case_start, cluster,
               short_line(latest[req.addr]), req.addr);
    end
  endfunction

  function automatic void cluster_snoop(tsy_msnp_t snp);
    tsy_mstate_e state;
    tsy_mdat_t   dat;
    expect_eq($sformatf("snoop of %h: source", snp.addr), snp.src, BRIDGE_NODE);
    expect_eq($sformatf("snoop of %h: cluster snoop opcode", snp.addr),
              snp.opcode inside {MSNP_SHARED, MSNP_UNIQUE, MSNP_CLEAN_INV}, 1);
    checks++;
    if (snp.tgt >= NUM_CLUSTERS || !copy_state[snp.tgt].exists(snp.addr)) begin
      fail($sformatf("snoop of %h sent to node %0d", snp.addr, snp.tgt));
      return;
    end
    state = copy_state[snp.tgt][snp.addr];
    if (state inside {MST_SO, MST_UC, MST_UD}) begin
      dat        = '0;
      dat.src    = NODE_ID_W'(snp.tgt);
      dat.tgt    = BRIDGE_NODE;
      dat.txn    = snp.txn;
      dat.opcode = MDAT_SNP_RESP_DATA;
      dat.state  = snp.opcode == MSNP_SHARED ? MST_SO : MST_I;
      dat.dirty  = cluster_dirty[snp.tgt][snp.addr];
      dat.data   = cluster_line[snp.tgt][snp.addr];
      mesh_dat_out.push_back(dat);
      state = dat.state;
    end else begin
      state = snp.opcode == MSNP_SHARED ? state : MST_I;
      mesh_rsp_out.push_back(mesh_rsp(snp.tgt, BRIDGE_NODE, snp.txn, MRSP_SNP_RESP, state));
    end
    copy_state[snp.tgt][snp.addr] = state;
    if (state == MST_I) begin
      cluster_dirty[snp.tgt][snp.addr] = 1'b0;
    end
  endfunction

  function automatic void home_snoop(tsy_msnp_op_e opcode, logic [LINE_ADDR_W-1:0] addr);
    tsy_msnp_t snp;
    snp        = '0;
    snp.src    = HOME_NODE;
    snp.tgt    = BRIDGE_NODE;
    snp.txn    = snoop_txn;
    snp.opcode = opcode;
    snp.addr   = addr;
    snoop_txn++;
    snoop_open[addr] = snp;
    mesh_snp_out.push_back(snp);
  endfunction

  function automatic void write_done(logic [TXN_ID_W-1:0] txn, tsy_mdat_t dat);
    memory[write_addr[txn]] = dat.data;
    write_addr.delete(txn);
    mesh_rsp_out.push_back(mesh_rsp(HOME_NODE, BRIDGE_NODE, txn, MRSP_WRITE_ACK, MST_I));
  endfunction

  // The local home serves the bridge's reads and writes, one line at a time,
  // so a request of a line under a home snoop waits for its answer
  function automatic void home_request(tsy_mreq_t req);
    tsy_mdat_t dat;
    expect_eq($sformatf("bridge request %0d for %h: target", req.opcode, req.addr), req.tgt, HOME_NODE);
    expect_eq($sformatf("bridge request %0d for %h: a local line", req.opcode, req.addr), home_of(req.addr),
              socket_id);
    if (snoop_open.exists(req.addr)) begin
      home_queue.push_back(req);
      return;
    end
    case (req.opcode)
      MREQ_READ_SHARED, MREQ_READ_UNIQUE: begin
        dat        = '0;
        dat.src    = HOME_NODE;
        dat.tgt    = BRIDGE_NODE;
        dat.txn    = req.txn;
        dat.opcode = MDAT_COMP_DATA;
        dat.state  = req.opcode == MREQ_READ_SHARED ? MST_SC : MST_UC;
        dat.data   = line_value(req.addr);
        if (hold_reads) begin
          held_reads.push_back(dat);
        end else begin
          mesh_dat_out.push_back(dat);
        end
      end
      MREQ_WRITE_LINE: begin
        write_addr[req.txn] = req.addr;
        if (write_early.exists(req.txn)) begin
          write_done(req.txn, write_early[req.txn]);
          write_early.delete(req.txn);
        end
      end
      default: fail($sformatf("bridge request opcode %0d for %h at the local home", req.opcode, req.addr));
    endcase
  endfunction

  function automatic void home_release(logic [LINE_ADDR_W-1:0] addr);
    tsy_mreq_t waiting_req [$];
    snoop_open.delete(addr);
    waiting_req = home_queue;
    home_queue.delete();
    foreach (waiting_req[i]) begin
      home_request(waiting_req[i]);
    end
  endfunction

  // Answers to the local home's snoop follow the table of the bridge's
  // answers. A retry releases the line, and the snoop is sent again.
  function automatic void snoop_answer(logic [TXN_ID_W-1:0] txn, bit with_data, tsy_mrsp_op_e opcode,
                                       tsy_mstate_e state, logic dirty, logic [LINE_W-1:0] data);
    logic [LINE_ADDR_W-1:0] addr;
    tsy_msnp_t              snp;
    bit                     found;
    found = 0;
    foreach (snoop_open[a]) begin
      if (snoop_open[a].txn == txn) begin
        addr  = a;
        found = 1;
      end
    end
    checks++;
    if (!found) begin
      fail($sformatf("snoop answer txn %0d with no home snoop open", txn));
      return;
    end
    snp = snoop_open[addr];
    expect_eq($sformatf("home snoop of %h: dirty", addr), dirty, 1'b0);
    if (with_data) begin
      expect_eq($sformatf("home snoop of %h: data answer state", addr), {snp.opcode, state},
                {MSNP_HOME_SHARED, MST_SC});
      expect_eq($sformatf("home snoop of %h: data is memory", addr), data == line_value(addr), 1);
    end else if (opcode == MRSP_RETRY) begin
      expect_eq($sformatf("home snoop of %h: retry state", addr), state, MST_I);
      snoop_retries++;
      home_release(addr);
      snoop_again[addr]    = snp;
      snoop_again_at[addr] = cycle + RETRY_CYCLES;
      $display("cycle %0d (case %0d): home snoop of %h retried", cycle, cycle - case_start, addr);
      return;
    end else begin
      expect_eq($sformatf("home snoop of %h: answer", addr), opcode, MRSP_SNP_RESP);
      checks++;
      if (!(state == MST_UC || (state == MST_SC && snp.opcode == MSNP_HOME_SHARED))) begin
        fail($sformatf("home snoop of %h: state %0d", addr, state));
      end
    end
    $display("cycle %0d (case %0d): home snoop of %h answered, %s%s", cycle, cycle - case_start, addr,
             state.name(), with_data ? " with data" : "");
    snoop_done[addr] = cycle;
    home_release(addr);
  endfunction

  function automatic void serve_pins_mesh();
    tsy_msnp_t snp;
    tsy_mreq_t req;
    tsy_mdat_t dat;
    tsy_mrsp_t rsp;
    logic [LINE_ADDR_W-1:0] due [$];
    foreach (snoop_again_at[a]) begin
      if (snoop_again_at[a] <= cycle) begin
        due.push_back(a);
      end
    end
    foreach (due[i]) begin
      home_snoop(snoop_again[due[i]].opcode, due[i]);
      snoop_again.delete(due[i]);
      snoop_again_at.delete(due[i]);
    end
    while (snp_seen.size() != 0 && !hold_snoops) begin
      cluster_snoop(snp_seen.pop_front());
    end
    while (req_seen.size() != 0) begin
      home_request(req_seen.pop_front());
    end
    while (dat_seen.size() != 0) begin
      dat = dat_seen.pop_front();
      if (dat.tgt < NUM_CLUSTERS && dat.opcode == MDAT_COMP_DATA) begin
        cluster_answer(dat.tgt, dat.txn, 1'b1, dat.state, dat.data);
      end else if (dat.tgt == HOME_NODE && dat.opcode == MDAT_SNP_RESP_DATA) begin
        snoop_answer(dat.txn, 1'b1, MRSP_SNP_RESP, dat.state, dat.dirty, dat.data);
      end else if (dat.tgt == HOME_NODE && dat.opcode == MDAT_WRITE_DATA) begin
        if (write_addr.exists(dat.txn)) begin
          write_done(dat.txn, dat);
        end else begin
          write_early[dat.txn] = dat;
        end
      end else begin
        fail($sformatf("data flit opcode %0d to node %0d", dat.opcode, dat.tgt));
      end
    end
    while (rsp_seen.size() != 0) begin
      rsp = rsp_seen.pop_front();
      if (rsp.tgt < NUM_CLUSTERS && rsp.opcode == MRSP_COMP) begin
        cluster_answer(rsp.tgt, rsp.txn, 1'b0, rsp.state, '0);
      end else if (rsp.tgt == HOME_NODE && rsp.opcode inside {MRSP_SNP_RESP, MRSP_RETRY}) begin
        snoop_answer(rsp.txn, 1'b0, rsp.opcode, rsp.state, rsp.dirty, '0);
      end else if (!(rsp.tgt == HOME_NODE && rsp.opcode == MRSP_COMP_ACK)) begin
        fail($sformatf("response opcode %0d to node %0d txn %0d", rsp.opcode, rsp.tgt, rsp.txn));
      end
    end
  endfunction

  // ===========================================================================
  // Service and watchdog
  // ===========================================================================

  always @(negedge clk) begin
    if (pins_on) begin
      while (outbox.size() != 0 && outbox[0].due <= cycle) begin
        scb_peer_pkg::to_bridge[outbox[0].port].push_back(outbox[0].pkt);
        last_activity = cycle;
        void'(outbox.pop_front());
      end
      serve_pins_mesh();
      serve_bridge_links();
      foreach (lines[i]) begin
        settle(lines[i]);
      end
      while (scb_peer_pkg::problems.size() != 0) begin
        fail(scb_peer_pkg::problems.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (pins_on && cycle > case_deadline) begin
      fail($sformatf("watchdog: case not done %0d cycles after its first event", cycle - case_start));
      $display("TEST FAILED watchdog errors=%0d checks=%0d", errors, checks);
      $finish;
    end
  end

  // Snoops of a line held under an unacknowledged clean unique, the
  // bridge's flits and the interrupt pin
  always @(posedge clk) begin
    tsy_msnp_t snp;
    tsy_mrsp_t rsp;
    if (pins_on) begin
      bridge_flits += (mesh_tx_req_valid === 1'b1) + (mesh_tx_rsp_valid === 1'b1) + (mesh_tx_snp_valid === 1'b1) +
                      (mesh_tx_dat_valid === 1'b1);
      if (mesh_tx_snp_valid === 1'b1) begin
        snp = mesh_tx_snp_flit;
        snoop_log.push_back(snp);
        snoop_log_at.push_back(cycle);
        if (snp.tgt < NUM_CLUSTERS && ack_owed[snp.tgt] && ack_line[snp.tgt] == snp.addr) begin
          fail($sformatf("%s of %h to cluster %0d before its MRSP_COMP_ACK of the clean unique (txn %0d)",
                         snp.opcode.name(), snp.addr, snp.tgt, ack_txn[snp.tgt]));
        end
      end
      if (mesh_rx_rsp_valid === 1'b1) begin
        rsp = mesh_rx_rsp_flit;
        if (rsp.opcode == MRSP_COMP_ACK && rsp.src < NUM_CLUSTERS && ack_owed[rsp.src] &&
            rsp.txn == ack_txn[rsp.src]) begin
          ack_owed[rsp.src] = 1'b0;
          acked_at[rsp.src] = cycle;
        end
      end
      if (irq_watch && irq === 1'b1) begin
        fail("irq_o raised while no error is expected");
        irq_watch = 1'b0;
      end
    end
  end

  // Once a home snoop of watch_line has its answer, an activation of the
  // bridge for the line ends within DEACT_LIMIT of its owner token
  logic [LINE_ADDR_W-1:0] watch_line;
  bit                     watch_on;

  always @(posedge clk) begin
    int          entry;
    int unsigned since;
    if (pins_on && watch_on && snoop_done.exists(watch_line)) begin
      entry = table_entry(socket_id, watch_line);
      if (entry != NO_ENTRY && pt_set_at[socket_id][entry] > snoop_done[watch_line]) begin
        since = owner_sent[watch_line] > pt_set_at[socket_id][entry] ? owner_sent[watch_line] :
                                                                        pt_set_at[socket_id][entry];
        if (cycle - since > DEACT_LIMIT) begin
          fail($sformatf({"OP_PACT of %h (slot %0d) at case cycle %0d, after the home snoop's answer at %0d: ",
                          "no OP_PDEACT %0d cycles after it had the owner token"}, watch_line, entry,
                         pt_set_at[socket_id][entry] - case_start, snoop_done[watch_line] - case_start,
                         DEACT_LIMIT));
          watch_on = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic start_case(string what, int unsigned limit); /*verilator no_inline_task*/
    case_start    = cycle;
    case_deadline = cycle + limit;
    $display("cycle %0d: case start, %s", cycle, what);
  endtask

  task automatic wait_answered(int unsigned cluster, string what); /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while (is_open(cluster) && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (is_open(cluster)) begin
      fail($sformatf("%s: cluster %0d not answered within %0d cycles", what, cluster, STEP_LIMIT));
    end
  endtask

  // Index of the first packet of the bridge from `from` on that matches
  function automatic int find_out(int unsigned from, tsy_op_e opcode, logic [LINE_ADDR_W-1:0] addr, int dst); /*verilator no_inline_task*/
    for (int i = from; i < bridge_out.size(); i++) begin
      if (bridge_out[i].hdr.opcode == opcode && bridge_out[i].hdr.addr == addr &&
          (dst == NO_SOCKET || int'(bridge_out[i].hdr.dst) == dst)) begin
        return i;
      end
    end
    return NO_ENTRY;
  endfunction

  task automatic cluster_write_back(int unsigned cluster, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    tsy_mdat_t dat;
    dat        = '0;
    dat.src    = NODE_ID_W'(cluster);
    dat.tgt    = BRIDGE_NODE;
    dat.txn    = next_txn;
    dat.opcode = MDAT_WRITE_DATA;
    dat.state  = MST_I;
    dat.dirty  = cluster_dirty[cluster][addr];
    dat.data   = cluster_line[cluster][addr];
    cluster_send(cluster, MREQ_WRITE_BACK, addr);
    while (mesh_req_out.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
    mesh_dat_out.push_back(dat);
  endtask

  // Tokens held everywhere add up to eight, with one owner token
  task automatic check_tokens(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned total;
    total = bridge_held[addr];
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      total += s == int'(socket_id) ? 0 : held[s][addr];
    end
    expect_eq($sformatf("%h: tokens in the plane", addr), total, NUM_TOKENS);
    checks++;
    if (owner_at[addr] != socket_id && held[owner_at[addr]][addr] == 0) begin
      fail($sformatf("%h: owner token at socket %0d, which holds no token", addr, owner_at[addr]));
    end
  endtask

  // No entry of the bridge stays valid for the line
  task automatic check_released(logic [LINE_ADDR_W-1:0] addr, string what); /*verilator no_inline_task*/
    int entry;
    entry = table_entry(socket_id, addr);
    checks++;
    if (entry != NO_ENTRY) begin
      fail($sformatf("%s: the bridge's persistent %s of %h (slot %0d) is still active", what,
                     access(pt_write[socket_id][entry]), addr, entry));
    end
  endtask

  task automatic start_queue(); /*verilator no_inline_task*/
    queued_cluster.delete();
    queued_addr.delete();
    queued_at.delete();
    grant_order.delete();
    grant_addr.delete();
    grant_cycle.delete();
  endtask

  // One request of a queue. Requests reach the request channel with
  // QUEUE_GAP idle cycles between them, because the order of two requests
  // that reach different inputs in one cycle is not defined.
  task automatic queue_request(int unsigned cluster, tsy_mreq_op_e opcode, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    cluster_send(cluster, opcode, addr);
    while (mesh_req_out.size() != 0) begin
      @(posedge clk);
    end
    queued_cluster.push_back(cluster);
    queued_addr.push_back(addr);
    queued_at.push_back(cycle);
    repeat (QUEUE_GAP + 1) @(posedge clk);
  endtask

  function automatic int unsigned open_on(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned count;
    count = 0;
    foreach (open_req[i]) begin
      count += open_req[i].addr == addr;
    end
    return count;
  endfunction

  // Every queued request of the line answered within `limit` cycles of
  // `since`
  task automatic wait_queue(logic [LINE_ADDR_W-1:0] addr, int unsigned since, int unsigned limit, string what); /*verilator no_inline_task*/
    while (open_on(addr) != 0 && cycle - since < limit) begin
      @(posedge clk);
    end
    foreach (open_req[i]) begin
      if (open_req[i].addr == addr) begin
        fail($sformatf("cluster %0d %s of %h not answered within %0d cycles of %s", open_req[i].src,
                       open_req[i].opcode.name(), addr, limit, what));
      end
    end
  endtask

  // Answers of the line in the order its requests arrived
  task automatic check_queue(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned expected [$];
    int unsigned seen     [$];
    int unsigned arrived  [$];
    foreach (queued_addr[i]) begin
      if (queued_addr[i] == addr) begin
        expected.push_back(queued_cluster[i]);
        arrived.push_back(queued_at[i]);
      end
    end
    foreach (grant_addr[i]) begin
      if (grant_addr[i] == addr) begin
        seen.push_back(grant_order[i]);
        $display("%h: cluster %0d answered at case cycle %0d", addr, grant_order[i], grant_cycle[i] - case_start);
      end
    end
    expect_eq($sformatf("%h: requests of the queue answered", addr), seen.size(), expected.size());
    foreach (expected[i]) begin
      if (check_order && i < seen.size()) begin
        expect_eq($sformatf("%h: cluster answered in place %0d (arrived at case cycle %0d)", addr, i,
                            arrived[i] - case_start), seen[i], expected[i]);
      end
    end
  endtask

  // Every persistent request of the bridge for the line ends, the last
  // OP_PDEACT after the last answer of the line
  task automatic check_last_pdeact(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned start;
    int unsigned last;
    bit          seen;
    start = cycle;
    while (table_entry(socket_id, addr) != NO_ENTRY && cycle - start < DEACT_LIMIT) begin
      @(posedge clk);
    end
    check_released(addr, "after the queued requests");
    seen = 1'b0;
    last = 0;
    foreach (bridge_out[i]) begin
      if (bridge_out[i].hdr.opcode == OP_PDEACT && bridge_out[i].hdr.addr == addr) begin
        seen = 1'b1;
        last = bridge_out_at[i];
      end
    end
    if (!seen) begin
      return;
    end
    foreach (grant_addr[i]) begin
      checks++;
      if (grant_addr[i] == addr && grant_cycle[i] > last) begin
        fail($sformatf("%h: cluster %0d answered at case cycle %0d, after the bridge's last OP_PDEACT at %0d", addr,
                       grant_order[i], grant_cycle[i] - case_start, last - case_start));
      end
    end
  endtask

  // The bridge ends a case holding every token of the line, because the
  // last grant of each queue after a unique one leaves the tokens in place
  task automatic check_all_here(logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    check_tokens(addr);
    expect_eq($sformatf("%h: tokens at the bridge after the queue", addr), bridge_held[addr], NUM_TOKENS);
    expect_eq($sformatf("%h: owner token at the bridge after the queue", addr), owner_at[addr], socket_id);
  endtask

  // Socket `socket` takes the line with a persistent write, and its
  // OP_PACT reaches the bridge
  task automatic take_line(int unsigned socket, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned start;
    model_persist(socket, addr, 1'b1, 1'b1, 0, HOP_CYCLES);
    start = cycle;
    while (held[socket][addr] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (held[socket][addr] != NUM_TOKENS) begin
      fail($sformatf("socket %0d's persistent write of %h holds %0d tokens", socket, addr, held[socket][addr]));
    end
    repeat (2 * HOP_CYCLES) @(posedge clk);
  endtask

  // Acknowledgements held back by a case go out
  function automatic void release_acks(int unsigned cluster); /*verilator no_inline_task*/
    hold_ack[cluster] = 1'b0;
    while (held_ack.size() != 0) begin
      mesh_rsp_out.push_back(held_ack.pop_front());
    end
  endfunction

  // Error records as cleared by clear_errors, field by field
  localparam int unsigned RECORD_WORDS = 5;
  logic [31:0] records_cleared [2][RECORD_WORDS];

  function automatic logic [11:0] record_word(int unsigned record, int unsigned word); /*verilator no_inline_task*/
    return 12'(hdr("ERR0_STATUS_OFFSET") + record * hdr("ERR_STRIDE") + 4 * word);
  endfunction

  // Error records unchanged since they were cleared, neither valid nor
  // counting, and no interrupt source set
  task automatic check_no_errors(string what); /*verilator no_inline_task*/
    logic [31:0] value;
    for (int n = 0; n < 2; n++) begin
      for (int w = 0; w < RECORD_WORDS; w++) begin
        reg_read(record_word(n, w), value);
        expect_eq($sformatf("%s: ERR%0d word 0x%0h (STATUS code 0x%0h)", what, n, record_word(n, w),
                            w == 0 ? tb_ctrl_pkg::mget(value, hdr("ERR_STATUS_CODE_MASK")) : 0),
                  value, records_cleared[n][w]);
      end
    end
    reg_read(12'(hdr("IRQ_STATUS_OFFSET")), value);
    expect_eq($sformatf("%s: IRQ_STATUS", what), value, 0);
    expect_eq($sformatf("%s: irq_o", what), irq, 1'b0);
  endtask

  // The smoke checks leave an error recorded. Both records are cleared and
  // their interrupts enabled, so that irq_o shows any later error.
  task automatic clear_errors(); /*verilator no_inline_task*/
    logic [31:0] value;
    for (int n = 0; n < 2; n++) begin
      apb_write(record_word(n, 0), hdr("ERR_STATUS_VALID_MASK") | hdr("ERR_STATUS_OVERFLOW_MASK"));
      apb_write(12'(hdr("ERR0_COUNT_OFFSET") + n * hdr("ERR_STRIDE")), 0);
      for (int w = 0; w < RECORD_WORDS; w++) begin
        reg_read(record_word(n, w), records_cleared[n][w]);
      end
      value = records_cleared[n][0];
      expect_eq($sformatf("ERR%0d_STATUS.VALID and OVERFLOW after the clear", n),
                value & (hdr("ERR_STATUS_VALID_MASK") | hdr("ERR_STATUS_OVERFLOW_MASK")), 0);
      expect_eq($sformatf("ERR%0d_COUNT after the clear", n), records_cleared[n][RECORD_WORDS - 1], 0);
    end
    apb_write(12'(hdr("IRQ_ENABLE_OFFSET")), hdr("IRQ_ENABLE_ERR0_MASK") | hdr("IRQ_ENABLE_ERR1_MASK"));
    check_no_errors("error records cleared");
    irq_watch = 1'b1;
  endtask

  // Every flit of the mesh agents sent, and every receive credit back with
  // the mesh
  task automatic check_credits_back(string what); /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while ((mesh_req_out.size() != 0 || mesh_rsp_out.size() != 0 || mesh_snp_out.size() != 0 ||
            mesh_dat_out.size() != 0) && cycle - start < CREDIT_LIMIT) begin
      @(posedge clk);
    end
    start = cycle;
    while ((rx_held[0] != MESH_CREDITS || rx_held[1] != MESH_CREDITS || rx_held[2] != MESH_CREDITS ||
            rx_held[3] != MESH_CREDITS) && cycle - start < CREDIT_LIMIT) begin
      @(posedge clk);
    end
    expect_eq($sformatf("%s: request credits held by the mesh", what), rx_held[0], MESH_CREDITS);
    expect_eq($sformatf("%s: response credits held by the mesh", what), rx_held[1], MESH_CREDITS);
    expect_eq($sformatf("%s: snoop credits held by the mesh", what), rx_held[2], MESH_CREDITS);
    expect_eq($sformatf("%s: data credits held by the mesh", what), rx_held[3], MESH_CREDITS);
  endtask

  typedef logic [TXN_ID_W-1:0] txn_list_t[$];

  // First, last and a random txn of a range, leaving out `avoid`
  function automatic txn_list_t pick_txns(int unsigned first, int unsigned last, int avoid); /*verilator no_inline_task*/
    txn_list_t   picked;
    int unsigned value;
    picked.push_back(TXN_ID_W'(int'(first) == avoid ? first + 1 : first));
    picked.push_back(TXN_ID_W'(int'(last) == avoid ? last - 1 : last));
    do begin
      value = $urandom_range(last - 1, first + 1);
    end while (int'(value) == avoid);
    picked.push_back(TXN_ID_W'(value));
    return picked;
  endfunction

  // The first txn from `from` on that the cluster has not used since reset
  function automatic logic [TXN_ID_W-1:0] unused_txn(int unsigned cluster, logic [TXN_ID_W-1:0] from); /*verilator no_inline_task*/
    logic [TXN_ID_W-1:0] txn;
    txn = from;
    while (txn_used[cluster].exists(txn)) begin
      txn++;
    end
    return txn;
  endfunction

  function automatic tsy_mdat_t mesh_dat(int unsigned src, logic [TXN_ID_W-1:0] txn, tsy_mdat_op_e opcode,
                                        tsy_mstate_e state); /*verilator no_inline_task*/
    tsy_mdat_t dat;
    dat        = '0;
    dat.src    = NODE_ID_W'(src);
    dat.tgt    = BRIDGE_NODE;
    dat.txn    = txn;
    dat.opcode = opcode;
    dat.state  = state;
    dat.data   = store_value();
    return dat;
  endfunction

  // A flit that matches no transaction: its credit comes back, the bridge
  // sends nothing for it and records no error
  task automatic stray_check(string what); /*verilator no_inline_task*/
    int unsigned flits;
    int unsigned packets;
    flits   = bridge_flits;
    packets = bridge_out.size();
    check_credits_back(what);
    wait_quiet(what);
    expect_eq($sformatf("%s: mesh flits of the bridge", what), bridge_flits - flits, 0);
    expect_eq($sformatf("%s: link packets of the bridge", what), bridge_out.size() - packets, 0);
    check_no_errors(what);
  endtask

  // The bridge still works: a cluster reads a remote line unique, stores
  // and writes it back, and another socket writes a local line and sends it
  // home, where it is written through the local home
  task automatic serve_check(logic [LINE_ADDR_W-1:0] remote, logic [LINE_ADDR_W-1:0] local_line, string what); /*verilator no_inline_task*/
    int unsigned start;
    int unsigned home;
    home = home_of(remote);

    // Remote line
    store_on_grant[SERVE_CLUSTER] = 1'b1;
    cluster_send(SERVE_CLUSTER, MREQ_READ_UNIQUE, remote);
    wait_answered(SERVE_CLUSTER, {what, ": MREQ_READ_UNIQUE of the remote line"});
    expect_eq($sformatf("%s: cluster %0d state after its store (4 is MST_UD)", what, SERVE_CLUSTER),
              copy_state[SERVE_CLUSTER][remote], MST_UD);
    cluster_write_back(SERVE_CLUSTER, remote);
    wait_answered(SERVE_CLUSTER, {what, ": MREQ_WRITE_BACK of the remote line"});
    start = cycle;
    while (held[home][remote] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    expect_eq($sformatf("%s: tokens of %h back at socket %0d", what, remote, home), held[home][remote], NUM_TOKENS);
    expect_eq($sformatf("%s: the store of %h in its home's memory", what, remote),
              home_memory[remote] == latest[remote], 1);

    // Local line
    model_request(SERVE_SOCKET, local_line, 1'b1, 8'h51);
    start = cycle;
    while (held[SERVE_SOCKET][local_line] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    waiting[SERVE_SOCKET][local_line] = 1'b0;
    checks++;
    if (held[SERVE_SOCKET][local_line] != NUM_TOKENS) begin
      fail($sformatf("%s: socket %0d's OP_GETM of %h holds %0d tokens after %0d cycles", what, SERVE_SOCKET,
                     local_line, held[SERVE_SOCKET][local_line], STEP_LIMIT));
    end else begin
      model_store(SERVE_SOCKET, local_line);
      give(SERVE_SOCKET, socket_id, CLS_WB, local_line, NUM_TOKENS, 1'b1, 1'b1, '0);
      start = cycle;
      while (line_value(local_line) != latest[local_line] && cycle - start < STEP_LIMIT) begin
        @(posedge clk);
      end
      expect_eq($sformatf("%s: socket %0d's store of %h written through the local home", what, SERVE_SOCKET,
                          local_line), line_value(local_line) == latest[local_line], 1);
    end
    wait_quiet(what);
    check_tokens(remote);
    check_tokens(local_line);
    expect_eq($sformatf("%s: tokens of %h at the bridge", what, local_line), bridge_held[local_line], NUM_TOKENS);
    check_credits_back(what);
    check_no_errors(what);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A cluster's dirty copy is read by another socket, then made unique again
  // with MREQ_CLEAN_UNIQUE and written back
  task automatic case_clean_unique(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    logic [LINE_W-1:0]      stored;
    int unsigned            reader;
    int unsigned            writer;
    int unsigned            later;
    int unsigned            start;
    int                     index;
    tsy_pkt_t               pkt;

    addr   = set_line(REMOTE_HOME, PINS_LOW, 'h11);
    reader = int'(socket_id) ^ 7;
    writer = 7;
    later  = 9;
    track_remote(addr);
    start_case($sformatf("clean unique of %h after a remote read", addr), CASE_LIMIT);

    // Unique copy and a store
    cluster_send(writer, MREQ_READ_UNIQUE, addr);
    wait_answered(writer, "MREQ_READ_UNIQUE");
    cluster_store(writer, addr);
    stored = latest[addr];

    // Another socket reads: the bridge snoops the writer and sends one token
    // with the line
    model_request(reader, addr, 1'b0, 8'h21);
    start = cycle;
    while (held[reader][addr] == 0 && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    index = find_out(0, OP_TOKENS, addr, reader);
    checks++;
    if (index == NO_ENTRY) begin
      fail($sformatf("OP_GETS of %h from socket %0d not answered within %0d cycles", addr, reader, STEP_LIMIT));
    end else begin
      pkt = bridge_out[index];
      expect_eq($sformatf("answer to socket %0d's OP_GETS of %h: tokens, owner, dirty, data", reader, addr),
                {pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.dirty, pkt.hdr.has_data}, {TOKEN_W'(1), 3'b001});
    end
    waiting[reader][addr] = 1'b0;
    expect_eq($sformatf("cluster %0d state after the snoop of %h", writer, addr), copy_state[writer][addr],
              MST_SO);

    // The writer makes its copy unique again
    cluster_send(writer, MREQ_CLEAN_UNIQUE, addr);
    wait_answered(writer, "MREQ_CLEAN_UNIQUE");
    expect_eq($sformatf("MREQ_CLEAN_UNIQUE of %h with the copy present: answered by MRSP_COMP", addr),
              granted_comp[writer], 1);
    expect_eq($sformatf("MREQ_CLEAN_UNIQUE of %h over the dirty copy: granted state (4 is MST_UD)", addr),
              granted[writer], MST_UD);

    // Write-back: every token goes home with the stored line and dirty set
    cluster_write_back(writer, addr);
    wait_answered(writer, "MREQ_WRITE_BACK");
    start = cycle;
    while (held[REMOTE_HOME][addr] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    index = find_out(0, OP_TOKENS, addr, REMOTE_HOME);
    checks++;
    if (index == NO_ENTRY) begin
      fail($sformatf("write-back of %h: no tokens sent home within %0d cycles", addr, STEP_LIMIT));
    end else begin
      pkt = bridge_out[index];
      $display("cycle %0d (case %0d): tokens of %h home: %0d, owner %0d, dirty %0d, line %s", bridge_out_at[index],
               bridge_out_at[index] - case_start, addr, pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.dirty,
               short_line(pkt.data));
      expect_eq($sformatf("write-back of %h: class", addr), pkt.hdr.cls, CLS_WB);
      expect_eq($sformatf("write-back of %h: tokens, owner, data", addr),
                {pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.has_data}, {TOKEN_W'(NUM_TOKENS), 2'b11});
      expect_eq($sformatf("write-back of %h: dirty", addr), pkt.hdr.dirty, 1'b1);
      expect_eq($sformatf("write-back of %h: the stored line", addr), pkt.data == stored, 1);
    end

    // A later read sees the store
    cluster_send(later, MREQ_READ_SHARED, addr);
    wait_answered(later, "MREQ_READ_SHARED after the write-back");
    wait_quiet("clean unique");
    check_tokens(addr);
  endtask

  // A modelled socket reads and keeps one token
  task automatic model_read(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, logic [TAG_W-1:0] tag); /*verilator no_inline_task*/
    int unsigned start;
    model_request(socket, addr, 1'b0, tag);
    start = cycle;
    while (held[socket][addr] == 0 && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    expect_eq($sformatf("%h: tokens of socket %0d after its OP_GETS", addr, socket), held[socket][addr], 1);
    waiting[socket][addr] = 1'b0;
  endtask

  // A home snoop, a token coming home and another socket's persistent read
  // meet on a local line
  task automatic case_snoop_pact(bit write); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            first;
    int unsigned            second;
    int unsigned            persist;
    int unsigned            start;
    bit                     served;

    addr    = set_line(socket_id, PINS_LOW, write ? 'h23 : 'h22);
    first   = 0;
    second  = 7;
    persist = 5;
    track_local(addr);

    // Two sockets read the line and hold one token each
    model_read(first, addr, 8'h31);
    model_read(second, addr, 8'h32);
    wait_quiet("reads before the home snoop");
    if (held[first][addr] != 1 || held[second][addr] != 1) begin
      return;
    end

    start_case($sformatf("home snoop of %h, token home, persistent %s of socket %0d", addr,
                         access(write), persist), CASE_LIMIT);
    watch_line = addr;
    watch_on   = 1;
    home_snoop(MSNP_HOME_SHARED, addr);
    @(posedge clk);
    give(first, socket_id, CLS_WB, addr, 1, 1'b0, 1'b0, '0);
    outbox[outbox.size() - 1].due = cycle;
    repeat (3) @(posedge clk);
    model_persist(persist, addr, 1'b1, write, 0, 0);

    // The persistent request is served, stores when it writes, and ends
    start = cycle;
    while (!(owner_at[addr] == persist && (!write || held[persist][addr] == NUM_TOKENS)) &&
           cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    served = owner_at[addr] == persist && (!write || held[persist][addr] == NUM_TOKENS);
    checks++;
    if (!served) begin
      fail($sformatf("socket %0d's persistent %s of %h holds %0d tokens, owner %0d, after %0d cycles", persist,
                     access(write), addr, held[persist][addr], owner_at[addr] == persist, STEP_LIMIT));
    end
    repeat (SERVE_CYCLES) @(posedge clk);
    if (served && write) begin
      model_store(persist, addr);
    end
    model_persist(persist, addr, 1'b0, write, 0, 0);

    // A writer takes its line home as it leaves
    if (served && write) begin
      repeat (SERVE_CYCLES) @(posedge clk);
      give(persist, socket_id, CLS_WB, addr, held[persist][addr], 1'b1, 1'b1, '0);
    end

    start = cycle;
    while (!snoop_done.exists(addr) && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (!snoop_done.exists(addr)) begin
      fail($sformatf("home snoop of %h not answered within %0d cycles", addr, STEP_LIMIT));
    end
    wait_quiet("home snoop and persistent request");

    start = cycle;
    while (table_entry(socket_id, addr) != NO_ENTRY && watch_on && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    check_released(addr, "after the home snoop");

    // Another socket's persistent write completes, so the line is not held
    start = cycle;
    while (any_marked(addr) && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (any_marked(addr)) begin
      fail($sformatf("socket %0d cannot activate %h under a marked entry for %0d cycles", second, addr,
                     STEP_LIMIT));
    end else begin
      model_persist(second, addr, 1'b1, 1'b1, 0, 0);
      start = cycle;
      while (held[second][addr] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
        @(posedge clk);
      end
      checks++;
      if (held[second][addr] != NUM_TOKENS) begin
        fail($sformatf("socket %0d's persistent write of %h holds %0d of 8 tokens after %0d cycles", second, addr,
                       held[second][addr], STEP_LIMIT));
      end
      model_persist(second, addr, 1'b0, 1'b1, 0, 0);
    end
    wait_quiet("persistent write after the home snoop");
    check_tokens(addr);
  endtask

  // Requests queued on a line while another socket's persistent write is
  // ahead of the bridge's persistent read
  task automatic case_queue_wake(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            lower;
    int unsigned            order [$];
    int unsigned            start;
    int unsigned            last;

    addr  = set_line(REMOTE_HOME, PINS_LOW, 'h33);
    lower = 0;
    track_remote(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), SHORT_TIMEOUT);
    ignore_transient = 1'b1;
    race_line        = addr;
    race_socket      = lower;
    race_delay       = RACE_CYCLES;
    give_delay       = 2 * HOP_CYCLES;
    start_case($sformatf("requests queued behind socket %0d's persistent write of %h", lower, addr), CASE_LIMIT);

    cluster_send(0, MREQ_READ_SHARED, addr);
    while (race_socket != NO_SOCKET && cycle - case_start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (race_socket != NO_SOCKET) begin
      fail($sformatf("no OP_PACT of %h from the bridge within %0d cycles", addr, STEP_LIMIT));
    end
    while (cycle - case_start < QUEUE_AT) begin
      @(posedge clk);
    end
    cluster_send(14, MREQ_READ_UNIQUE, addr);
    cluster_send(4, MREQ_READ_UNIQUE, addr);
    cluster_send(3, MREQ_READ_SHARED, addr);
    order = '{0, 14, 4, 3};

    // The lower socket writes and deactivates, and gives the owner token to
    // the bridge's read
    while (cycle - case_start < LOWER_DONE_AT) begin
      @(posedge clk);
    end
    checks++;
    if (held[lower][addr] != NUM_TOKENS) begin
      fail($sformatf("socket %0d's persistent write of %h holds %0d tokens", lower, addr, held[lower][addr]));
      return;
    end
    model_store(lower, addr);
    model_persist(lower, addr, 1'b0, 1'b1, 0, HOP_CYCLES);

    start = cycle;
    while (open_req.size() != 0 && cycle - start < CASE_LIMIT / 2) begin
      @(posedge clk);
    end
    checks++;
    if (open_req.size() != 0) begin
      foreach (open_req[i]) begin
        fail($sformatf("cluster %0d %s of %h not answered %0d cycles after the lower socket's OP_PDEACT",
                       open_req[i].src, open_req[i].opcode.name(), addr, cycle - start));
      end
    end
    expect_eq($sformatf("%h: requests answered", addr), grant_order.size(), order.size());
    foreach (grant_order[i]) begin
      if (check_order && (i < order.size())) begin
        expect_eq($sformatf("%h: cluster answered in place %0d", addr, i), grant_order[i], order[i]);
      end
    end

    // The bridge's last request of the line ends once its queue is served
    start = cycle;
    while (table_entry(socket_id, addr) != NO_ENTRY && cycle - start < DEACT_LIMIT) begin
      @(posedge clk);
    end
    check_released(addr, "after the queued requests");
    last = 0;
    foreach (bridge_out[i]) begin
      if (bridge_out[i].hdr.opcode == OP_PDEACT && bridge_out[i].hdr.addr == addr) begin
        last = bridge_out_at[i];
      end
    end
    foreach (grant_order[i]) begin
      checks++;
      if (granted_at[grant_order[i]] > last) begin
        fail($sformatf("%h: cluster %0d answered at case cycle %0d, after the bridge's last OP_PDEACT at %0d", addr,
                       grant_order[i], granted_at[grant_order[i]] - case_start, last - case_start));
      end
    end
    wait_quiet("queued requests");
    check_tokens(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), TIMEOUT_RST);
  endtask

  // A unique request that goes persistent, then OP_PDEACT, whose pwrite is
  // not used and so zero
  task automatic case_pdeact_pwrite(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int                     pact;
    int                     pdeact;
    int unsigned            start;
    tsy_hdr_t               header;
    string                  what;

    addr = set_line(REMOTE_HOME, PINS_LOW, 'h44);
    track_remote(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), SHORT_TIMEOUT);
    ignore_transient = 1'b1;
    start_case($sformatf("persistent write of %h and its OP_PDEACT", addr), CASE_LIMIT);

    cluster_send(9, MREQ_READ_UNIQUE, addr);
    wait_answered(9, "MREQ_READ_UNIQUE with transient requests ignored");
    start = cycle;
    while (find_out(0, OP_PDEACT, addr, NO_SOCKET) == NO_ENTRY && cycle - start < DEACT_LIMIT) begin
      @(posedge clk);
    end

    pact   = find_out(0, OP_PACT, addr, NO_SOCKET);
    pdeact = find_out(0, OP_PDEACT, addr, NO_SOCKET);
    checks++;
    if (pact == NO_ENTRY || pdeact == NO_ENTRY) begin
      fail($sformatf("%h: OP_PACT %s and OP_PDEACT %s", addr, pact == NO_ENTRY ? "missing" : "seen",
                     pdeact == NO_ENTRY ? "missing" : "seen"));
    end else begin
      header = bridge_out[pact].hdr;
      what = $sformatf("OP_PACT of %h", addr);
      expect_eq({what, ": pwrite"}, header.pwrite, 1'b1);
      expect_eq({what, ": a slot of a miss"}, header.pslot < PT_SLOTS, 1);
      expect_eq({what, ": unused fields"}, {header.rsvd, header.poison, header.dirty, header.owner,
                                            header.tokens, header.tag, header.has_data, header.lane}, '0);
      header = bridge_out[pdeact].hdr;
      what = $sformatf("OP_PDEACT of %h at case cycle %0d", addr, bridge_out_at[pdeact] - case_start);
      expect_eq({what, ": pslot of its OP_PACT"}, header.pslot, bridge_out[pact].hdr.pslot);
      expect_eq({what, ": pwrite"}, header.pwrite, 1'b0);
      expect_eq({what, ": other unused fields"}, {header.rsvd, header.poison, header.dirty, header.owner,
                                                  header.tokens, header.tag, header.has_data, header.lane}, '0);
    end
    check_released(addr, "after the grant");
    wait_quiet("persistent write");
    check_tokens(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), TIMEOUT_RST);
  endtask

  // src and dst of link-up and credit packets on every port
  task automatic case_link_dst(); /*verilator no_inline_task*/
    tsy_hdr_t               hdr;
    tsy_pkt_t               pkt;
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            neighbor;
    int unsigned            ups;
    int unsigned            credits;
    int unsigned            start;

    start_case("link-control packets", CASE_LIMIT);
    for (int d = 0; d < NUM_PORTS; d++) begin
      neighbor = int'(socket_id) ^ (1 << d);
      ups      = 0;
      credits  = 0;

      // A read from the neighbor that the bridge does not answer leaves it
      // owing credits on that port alone
      addr = set_line(int'(socket_id) ^ 3, PINS_LOW, 'h50 + d);
      pkt  = broadcast_packet(neighbor, CLS_REQ, OP_GETS, addr);
      scb_peer_pkg::to_bridge[broadcast_port(neighbor, pkt.hdr)].push_back(pkt);
      start = cycle;
      do begin
        while (scb_peer_pkg::link_from_bridge[d].size() != 0) begin
          hdr = scb_peer_pkg::link_from_bridge[d].pop_front();
          ups += hdr.opcode == OP_LC_UP;
          credits += hdr.opcode == OP_LC_CREDIT;
          expect_eq($sformatf("port %0d: %s: src", d, hdr.opcode.name()), hdr.src, socket_id);
          expect_eq($sformatf("port %0d: %s: dst, the neighbor", d, hdr.opcode.name()), hdr.dst, neighbor);
        end
        @(posedge clk);
      end while (credits == 0 && cycle - start < CREDIT_LIMIT);
      expect_eq($sformatf("port %0d: OP_LC_UP at link-up", d), ups, 1);
      expect_eq($sformatf("port %0d: OP_LC_CREDIT for the neighbor's read", d), credits > 0, 1);
      $display("cycle %0d: port %0d, %0d link-up and %0d credit packets", cycle, d, ups, credits);
      repeat (LINK_STEP) @(posedge clk);
    end
    for (int d = 0; d < NUM_PORTS; d++) begin
      scb_peer_pkg::link_from_bridge[d].delete();
    end
  endtask

  // Six requests on a remote line behind the bridge's own transient
  // request, whose tokens come slowly from the home
  task automatic case_queue_slow(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            start;

    addr = set_line(REMOTE_HOME, PINS_LOW, 'h61);
    track_remote(addr);
    strict_grants = 1'b1;
    start_case($sformatf("requests queued on %h behind a transient request with slow tokens", addr), CASE_LIMIT);

    // A shared copy for the first clean unique
    cluster_send(5, MREQ_READ_SHARED, addr);
    wait_answered(5, "MREQ_READ_SHARED before the queue");
    wait_quiet("read before the queue");

    // The queue
    give_delay = SLOW_TOKENS;
    start_queue();
    store_on_grant[5] = 1'b1;
    store_on_grant[8] = 1'b1;
    start = cycle;
    queue_request(5, MREQ_CLEAN_UNIQUE, addr);
    queue_request(1, MREQ_READ_SHARED, addr);
    queue_request(8, MREQ_READ_UNIQUE, addr);
    queue_request(11, MREQ_READ_SHARED, addr);
    queue_request(2, MREQ_CLEAN_UNIQUE, addr);
    queue_request(14, MREQ_READ_SHARED, addr);
    expect_eq($sformatf("%h: requests open before the home's tokens arrive", addr), open_on(addr), 6);

    wait_queue(addr, start, STEP_LIMIT, "the first request");
    check_queue(addr);
    check_released(addr, "after the queue");
    wait_quiet("queue behind slow tokens");
    check_all_here(addr);
    give_delay = HOP_CYCLES;
  endtask

  // A unique request, reads and a unique queued while socket 0's persistent
  // write holds the line. The bridge escalates and is served once socket 0
  // deactivates.
  task automatic case_queue_escalate(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            lower;
    int unsigned            release_at;

    addr  = set_line(REMOTE_HOME, PINS_LOW, 'h62);
    lower = 0;
    track_remote(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), SHORT_TIMEOUT);
    ignore_transient = 1'b1;
    strict_grants    = 1'b1;
    start_case($sformatf("requests queued on %h under socket %0d's persistent write", addr, lower), CASE_LIMIT);
    take_line(lower, addr);

    start_queue();
    store_on_grant[9]  = 1'b1;
    store_on_grant[10] = 1'b1;
    queue_request(9, MREQ_READ_UNIQUE, addr);
    queue_request(3, MREQ_READ_SHARED, addr);
    queue_request(12, MREQ_READ_SHARED, addr);
    queue_request(6, MREQ_READ_SHARED, addr);
    queue_request(10, MREQ_READ_UNIQUE, addr);

    // Socket 0 holds the line a while, stores and deactivates
    repeat (HOLD_CYCLES) @(posedge clk);
    expect_eq($sformatf("%h: requests open under socket %0d's write", addr, lower), open_on(addr), 5);
    model_store(lower, addr);
    model_persist(lower, addr, 1'b0, 1'b1, 0, HOP_CYCLES);
    release_at = cycle;

    wait_queue(addr, release_at, STEP_LIMIT, "socket 0's OP_PDEACT");
    check_queue(addr);
    check_last_pdeact(addr);
    wait_quiet("queue after the escalation");
    check_all_here(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), TIMEOUT_RST);
    ignore_transient = 1'b0;
  endtask

  // A read behind a read unique while the bridge's persistent read of the
  // line waits for the owner token, or, with `served`, holds it and waits
  // for the acknowledgement of its first read
  task automatic case_read_behind_unique(bit served); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            start;
    int                     pact;
    bit                     owner;

    addr = set_line(REMOTE_HOME, PINS_LOW, served ? 'h67 : 'h63);
    track_remote(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), SHORT_TIMEOUT);
    ignore_transient = 1'b1;
    strict_grants    = 1'b1;
    give_delay       = LATE_OWNER;
    start_case($sformatf("read behind a read unique under the bridge's persistent read of %h", addr), CASE_LIMIT);

    start_queue();
    store_on_grant[7] = 1'b1;
    queue_request(4, MREQ_READ_SHARED, addr);
    start = cycle;
    while (find_out(0, OP_PACT, addr, NO_SOCKET) == NO_ENTRY && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    pact = find_out(0, OP_PACT, addr, NO_SOCKET);
    checks++;
    if (pact == NO_ENTRY) begin
      fail($sformatf("no OP_PACT of %h within %0d cycles of the read", addr, STEP_LIMIT));
      return;
    end
    expect_eq($sformatf("OP_PACT of %h for cluster 4's read: pwrite", addr), bridge_out[pact].hdr.pwrite, 1'b0);

    // Both requests reach the bridge before the owner token, or after the
    // first read is answered and before its acknowledgement
    if (served) begin
      hold_ack[4] = 1'b1;
      wait_answered(4, "MREQ_READ_SHARED under the bridge's persistent read");
      queue_request(7, MREQ_READ_UNIQUE, addr);
      queue_request(13, MREQ_READ_SHARED, addr);
      expect_eq($sformatf("%h: the bridge's persistent read still active after the queue", addr),
                table_entry(socket_id, addr) != NO_ENTRY, 1);
      repeat (SERVE_CYCLES) @(posedge clk);
      expect_eq($sformatf("%h: answers while cluster 4's acknowledgement is held", addr), open_on(addr), 2);
      release_acks(4);
    end else begin
      queue_request(7, MREQ_READ_UNIQUE, addr);
      queue_request(13, MREQ_READ_SHARED, addr);
      void'(tokens_in(addr, owner));
      expect_eq($sformatf("%h: owner token still on its way after the queue", addr), owner, 0);
    end

    wait_queue(addr, bridge_out_at[pact], STEP_LIMIT, "the bridge's OP_PACT");
    check_queue(addr);
    check_last_pdeact(addr);
    wait_quiet("read behind a read unique");
    check_all_here(addr);
    apb_write(12'(hdr("REQ_TIMEOUT_OFFSET")), TIMEOUT_RST);
    ignore_transient = 1'b0;
    give_delay       = HOP_CYCLES;
  endtask

  // Requests on a line the bridge holds with every token while cluster 4
  // holds it dirty
  task automatic case_queue_dirty(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned            start;
    int unsigned            sent;

    addr = set_line(REMOTE_HOME, PINS_LOW, 'h64);
    track_remote(addr);
    strict_grants = 1'b1;
    start_case($sformatf("requests queued on %h held dirty by a cluster", addr), CASE_LIMIT);

    // Cluster 4 takes the line unique and stores
    store_on_grant[4] = 1'b1;
    cluster_send(4, MREQ_READ_UNIQUE, addr);
    wait_answered(4, "MREQ_READ_UNIQUE before the queue");
    wait_quiet("unique read before the queue");
    expect_eq($sformatf("%h: tokens at the bridge before the queue", addr), bridge_held[addr], NUM_TOKENS);
    expect_eq($sformatf("%h: cluster 4 state before the queue (4 is MST_UD)", addr), copy_state[4][addr], MST_UD);

    start_queue();
    store_on_grant[1] = 1'b1;
    sent  = bridge_out.size();
    start = cycle;
    queue_request(8, MREQ_READ_SHARED, addr);
    queue_request(13, MREQ_READ_SHARED, addr);
    queue_request(1, MREQ_READ_UNIQUE, addr);
    queue_request(6, MREQ_READ_SHARED, addr);
    queue_request(12, MREQ_READ_UNIQUE, addr);

    wait_queue(addr, start, STEP_LIMIT, "the first request");
    check_queue(addr);
    wait_quiet("queue on a dirty line");
    expect_eq($sformatf("%h: OP_TOKENS of the bridge during the queue", addr), find_out(sent, OP_TOKENS, addr,
              NO_SOCKET), NO_ENTRY);
    check_all_here(addr);
  endtask

  // Requests of two lines interleaved. The first is held by socket 0's
  // persistent write while the second is served.
  task automatic case_two_lines(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] held_line;
    logic [LINE_ADDR_W-1:0] free_line;
    int unsigned            lower;
    int unsigned            start;
    int unsigned            release_at;

    held_line = set_line(REMOTE_HOME, PINS_LOW, 'h65);
    free_line = set_line(REMOTE_HOME, PINS_LOW, 'h66);
    lower     = 0;
    track_remote(held_line);
    track_remote(free_line);
    strict_grants = 1'b1;
    start_case($sformatf("requests of %h and %h interleaved, %h held by socket %0d", held_line, free_line,
                         held_line, lower), CASE_LIMIT);
    take_line(lower, held_line);

    start_queue();
    store_on_grant[2] = 1'b1;
    store_on_grant[3] = 1'b1;
    start = cycle;
    queue_request(0, MREQ_READ_SHARED, held_line);
    queue_request(1, MREQ_READ_SHARED, free_line);
    queue_request(2, MREQ_READ_UNIQUE, held_line);
    queue_request(3, MREQ_READ_UNIQUE, free_line);
    queue_request(4, MREQ_READ_SHARED, held_line);
    queue_request(5, MREQ_READ_SHARED, free_line);

    // The free line is served while the other is held
    wait_queue(free_line, start, STEP_LIMIT, "the first request");
    check_queue(free_line);
    expect_eq($sformatf("%h: requests open under socket %0d's write", held_line, lower), open_on(held_line), 3);

    model_store(lower, held_line);
    model_persist(lower, held_line, 1'b0, 1'b1, 0, HOP_CYCLES);
    release_at = cycle;
    wait_queue(held_line, release_at, STEP_LIMIT, "socket 0's OP_PDEACT");
    check_queue(held_line);
    check_last_pdeact(held_line);
    check_released(free_line, "after the queues");
    wait_quiet("two interleaved queues");
    check_all_here(held_line);
    check_all_here(free_line);
  endtask

  // A stale MRSP_COMP_ACK reaches the bridge while cluster 6 holds back the
  // acknowledgement of its clean unique, and another socket's OP_GETM of
  // the line waits behind it. `stale` names the sender of the stale flit:
  // none, cluster 8 with the txn of its finished read of another line, or
  // cluster 6 with the txn of its own finished read.
  task automatic case_stale(int stale); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] first_line;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            reader;
    int unsigned            writer;
    int unsigned            taker;
    int unsigned            granted_cycle;
    int unsigned            start;
    int unsigned            snoops;
    int unsigned            sent;
    int                     index;
    bit                     snooped;
    tsy_mrsp_t              stale_ack;
    tsy_pkt_t               pkt;

    first_line = set_line(REMOTE_HOME, PINS_LOW, 'h71);
    line       = set_line(REMOTE_HOME, PINS_LOW, 'h72);
    reader     = 8;
    writer     = 6;
    taker      = 5;
    track_remote(first_line);
    track_remote(line);
    clear_errors();
    start_case($sformatf("clean unique of %h acknowledged late, %s", line,
                         stale == STALE_NONE ? "no stale acknowledgement" :
                         stale == STALE_OWN ? "stale acknowledgement of the writer" :
                         "stale acknowledgement of another cluster"), CASE_LIMIT);

    // Two reads, each granted and acknowledged
    cluster_send(reader, MREQ_READ_SHARED, first_line, 2);
    wait_answered(reader, "MREQ_READ_SHARED txn 2");
    wait_quiet("first read");
    cluster_send(writer, MREQ_READ_SHARED, line, 80);
    wait_answered(writer, "MREQ_READ_SHARED txn 80");
    wait_quiet("second read");
    expect_eq($sformatf("cluster %0d state of %h after its read (1 is MST_SC)", writer, line),
              copy_state[writer][line], MST_SC);

    // The clean unique is answered and its acknowledgement held
    hold_ack[writer]       = 1'b1;
    store_on_grant[writer] = 1'b1;
    cluster_send(writer, MREQ_CLEAN_UNIQUE, line, 100);
    wait_answered(writer, "MREQ_CLEAN_UNIQUE txn 100");
    granted_cycle = granted_at[writer];
    expect_eq($sformatf("MREQ_CLEAN_UNIQUE of %h with the copy present: answered by MRSP_COMP", line),
              granted_comp[writer], 1);
    expect_eq($sformatf("MREQ_CLEAN_UNIQUE of %h over a clean line: granted state (3 is MST_UC)", line),
              granted[writer], MST_UC);
    sent   = bridge_out.size();
    snoops = snoop_log.size();

    if (stale != STALE_NONE) begin
      stale_ack = stale == STALE_OWN ? mesh_rsp(writer, BRIDGE_NODE, 80, MRSP_COMP_ACK, MST_I) :
                                       mesh_rsp(reader, BRIDGE_NODE, 2, MRSP_COMP_ACK, MST_I);
      mesh_rsp_out.push_back(stale_ack);
      $display("cycle %0d (case %0d): stale MRSP_COMP_ACK of cluster %0d txn %0d sent, %0d cycles after the grant",
               cycle, cycle - case_start, stale_ack.src, stale_ack.txn, cycle - granted_cycle);
    end

    // Another socket asks for the line, and the grant is acknowledged
    repeat (GETM_DELAY) @(posedge clk);
    model_request(taker, line, 1'b1, 8'h41);
    while (cycle - granted_cycle < ACK_HOLD) begin
      @(posedge clk);
    end
    expect_eq($sformatf("%h: tokens of socket %0d while cluster %0d's acknowledgement is held", line, taker,
                        writer), held[taker][line], 0);
    release_acks(writer);
    start = cycle;
    while (ack_owed[writer] && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    $display("cycle %0d (case %0d): cluster %0d's MRSP_COMP_ACK txn 100 at the pins", acked_at[writer],
             acked_at[writer] - case_start, writer);

    // The OP_GETM is answered by rule 2 once the copy is invalidated
    start = cycle;
    while (held[taker][line] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    waiting[taker][line] = 1'b0;
    index = find_out(sent, OP_TOKENS, line, taker);
    checks++;
    if (index == NO_ENTRY) begin
      fail($sformatf("socket %0d's OP_GETM of %h not answered within %0d cycles of the acknowledgement", taker,
                     line, STEP_LIMIT));
    end else begin
      pkt = bridge_out[index];
      $display("cycle %0d (case %0d): OP_TOKENS of %h to socket %0d", bridge_out_at[index],
               bridge_out_at[index] - case_start, line, taker);
      expect_eq($sformatf("answer to socket %0d's OP_GETM of %h: tokens, owner, data", taker, line),
                {pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.has_data}, {TOKEN_W'(NUM_TOKENS), 2'b11});
      expect_eq($sformatf("answer to socket %0d's OP_GETM of %h: dirty, after cluster %0d's store", taker, line,
                          writer), pkt.hdr.dirty, 1'b1);
    end
    snooped = 1'b0;
    for (int i = snoops; i < snoop_log.size(); i++) begin
      if (snoop_log[i].addr == line && snoop_log[i].tgt == NODE_ID_W'(writer)) begin
        snooped = 1'b1;
        $display("cycle %0d (case %0d): %s of %h to cluster %0d", snoop_log_at[i], snoop_log_at[i] - case_start,
                 snoop_log[i].opcode.name(), line, writer);
        expect_eq($sformatf("snoop of %h to cluster %0d for another socket's OP_GETM (1 is MSNP_UNIQUE)", line,
                            writer), snoop_log[i].opcode, MSNP_UNIQUE);
        expect_eq($sformatf("snoop of %h to cluster %0d after its MRSP_COMP_ACK", line, writer),
                  snoop_log_at[i] > acked_at[writer], 1);
        break;
      end
    end
    expect_eq($sformatf("cluster %0d snooped for %h", writer, line), snooped, 1);
    expect_eq($sformatf("cluster %0d state of %h after the OP_GETM", writer, line), copy_state[writer][line], MST_I);
    wait_quiet("stale acknowledgement");
    check_tokens(first_line);
    check_tokens(line);
    check_credits_back("stale acknowledgement");
    check_no_errors("stale acknowledgement");
    irq_watch = 1'b0;
  endtask

  // One stray answer alone, then the checks and a round of normal work
  task automatic stray_alone(tsy_mrsp_t rsp, tsy_mdat_t dat, bit with_data, logic [LINE_ADDR_W-1:0] remote,
                             logic [LINE_ADDR_W-1:0] local_line); /*verilator no_inline_task*/
    string what;
    if (with_data) begin
      what = $sformatf("stray %s from node %0d txn %0d", dat.opcode.name(), dat.src, dat.txn);
      mesh_dat_out.push_back(dat);
    end else begin
      what = $sformatf("stray %s from node %0d txn %0d", rsp.opcode.name(), rsp.src, rsp.txn);
      mesh_rsp_out.push_back(rsp);
    end
    start_case(what, CASE_LIMIT);
    stray_check(what);
    serve_check(remote, local_line, {"after the ", what});
  endtask

  // Answers that match no transaction, with nothing outstanding
  task automatic case_stray(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] remote;
    logic [LINE_ADDR_W-1:0] local_line;
    txn_list_t              txns;
    int unsigned            cluster;
    tsy_mstate_e            state;

    remote     = set_line(REMOTE_HOME, PINS_LOW, 'h73);
    local_line = set_line(socket_id, PINS_LOW, 'h74);
    track_remote(remote);
    track_local(local_line);
    clear_errors();
    start_case("normal work before the stray answers", CASE_LIMIT);
    serve_check(remote, local_line, "before the stray answers");

    // Local home
    txns = pick_txns(0, ENTRY_TXN_LAST, NO_TXN);
    foreach (txns[i]) begin
      stray_alone(mesh_rsp(HOME_NODE, BRIDGE_NODE, txns[i], MRSP_WRITE_ACK, MST_I), '0, 1'b0, remote, local_line);
    end
    txns = pick_txns(BUFFER_TXN_FIRST, BUFFER_TXN_LAST, NO_TXN);
    foreach (txns[i]) begin
      stray_alone(mesh_rsp(HOME_NODE, BRIDGE_NODE, txns[i], MRSP_WRITE_ACK, MST_I), '0, 1'b0, remote, local_line);
    end
    txns = pick_txns(0, ENTRY_TXN_LAST, NO_TXN);
    foreach (txns[i]) begin
      state = i % 2 ? MST_SC : MST_UC;
      stray_alone('0, mesh_dat(HOME_NODE, txns[i], MDAT_COMP_DATA, state), 1'b1, remote, local_line);
    end

    // Clusters: acknowledgements of transactions never started
    stray_alone(mesh_rsp(NUM_CLUSTERS - 1, BRIDGE_NODE, unused_txn(NUM_CLUSTERS - 1, '1), MRSP_COMP_ACK, MST_I),
                '0, 1'b0, remote, local_line);
    stray_alone(mesh_rsp(0, BRIDGE_NODE, unused_txn(0, '0), MRSP_COMP_ACK, MST_I), '0, 1'b0, remote, local_line);
    cluster = $urandom_range(NUM_CLUSTERS - 1);
    stray_alone(mesh_rsp(cluster, BRIDGE_NODE, unused_txn(cluster, TXN_ID_W'($urandom)), MRSP_COMP_ACK, MST_I),
                '0, 1'b0, remote, local_line);

    // Clusters: write data without a write-back, the serving cluster's
    // included
    stray_alone('0, mesh_dat(SERVE_CLUSTER, unused_txn(SERVE_CLUSTER, TXN_ID_W'($urandom)), MDAT_WRITE_DATA, MST_I),
                1'b1, remote, local_line);
    cluster = $urandom_range(NUM_CLUSTERS - 1);
    stray_alone('0, mesh_dat(cluster, unused_txn(cluster, TXN_ID_W'($urandom)), MDAT_WRITE_DATA, MST_I), 1'b1,
                remote, local_line);

    // Clusters: snoop answers of every kind with no snoop open
    txns = pick_txns(SLOT_TXN_FIRST, SLOT_TXN_LAST, NO_TXN);
    foreach (txns[i]) begin
      cluster = $urandom_range(NUM_CLUSTERS - 1);
      stray_alone(mesh_rsp(cluster, BRIDGE_NODE, txns[i], MRSP_SNP_RESP, i % 2 ? MST_SC : MST_I), '0, 1'b0,
                  remote, local_line);
    end
    cluster = $urandom_range(NUM_CLUSTERS - 1);
    stray_alone('0, mesh_dat(cluster, TXN_ID_W'($urandom_range(SLOT_TXN_LAST, SLOT_TXN_FIRST)),
                             MDAT_SNP_RESP_DATA, MST_I), 1'b1, remote, local_line);
    irq_watch = 1'b0;
  endtask

  // Stray answers while a read through the local home and a cluster snoop
  // are open. Their txns are seen at the pins, and each stray names another
  // txn of the same range.
  task automatic case_stray_open(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] remote;
    logic [LINE_ADDR_W-1:0] local_line;
    txn_list_t              txns;
    tsy_msnp_t              snp;
    tsy_pkt_t               pkt;
    int unsigned            start;
    int unsigned            sent;
    int unsigned            open_txn;
    int unsigned            holder;
    int unsigned            cluster;
    int                     index;
    string                  what;

    remote     = set_line(REMOTE_HOME, PINS_LOW, 'h75);
    local_line = set_line(socket_id, PINS_LOW, 'h76);
    holder     = 4;
    track_remote(remote);
    track_local(local_line);
    clear_errors();
    start_case($sformatf("stray answers while socket %0d's read of %h is at the local home", SERVE_SOCKET,
                         local_line), CASE_LIMIT);

    // The local home holds the bridge's read
    hold_reads = 1'b1;
    sent       = bridge_out.size();
    model_request(SERVE_SOCKET, local_line, 1'b0, 8'h61);
    start = cycle;
    while (held_reads.size() == 0 && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (held_reads.size() == 0) begin
      fail($sformatf("no read of %h at the local home within %0d cycles of socket %0d's OP_GETS", local_line,
                     STEP_LIMIT, SERVE_SOCKET));
      return;
    end
    open_txn = held_reads[0].txn;
    $display("cycle %0d (case %0d): read of %h at the local home, txn %0d", cycle, cycle - case_start, local_line,
             open_txn);
    expect_eq($sformatf("txn of the bridge's read of %h, an entry number", local_line), open_txn <= ENTRY_TXN_LAST,
              1);

    txns = pick_txns(0, ENTRY_TXN_LAST, int'(open_txn));
    foreach (txns[i]) begin
      mesh_dat_out.push_back(mesh_dat(HOME_NODE, txns[i], MDAT_COMP_DATA, MST_SC));
      mesh_rsp_out.push_back(mesh_rsp(HOME_NODE, BRIDGE_NODE, txns[(i + 1) % txns.size()], MRSP_WRITE_ACK, MST_I));
      repeat (QUEUE_GAP + 1) @(posedge clk);
    end
    txns = pick_txns(BUFFER_TXN_FIRST, BUFFER_TXN_LAST, NO_TXN);
    foreach (txns[i]) begin
      mesh_rsp_out.push_back(mesh_rsp(HOME_NODE, BRIDGE_NODE, txns[i], MRSP_WRITE_ACK, MST_I));
      repeat (QUEUE_GAP + 1) @(posedge clk);
    end
    check_credits_back("stray answers of the local home during its read");
    repeat (QUIET_CYCLES) @(posedge clk);
    expect_eq($sformatf("OP_TOKENS of %h before the local home's data", local_line),
              find_out(sent, OP_TOKENS, local_line, NO_SOCKET), NO_ENTRY);

    // The read's own data, and rule 1's answer with it
    hold_reads = 1'b0;
    while (held_reads.size() != 0) begin
      mesh_dat_out.push_back(held_reads.pop_front());
    end
    start = cycle;
    while (held[SERVE_SOCKET][local_line] == 0 && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    waiting[SERVE_SOCKET][local_line] = 1'b0;
    index = find_out(sent, OP_TOKENS, local_line, SERVE_SOCKET);
    checks++;
    if (index == NO_ENTRY) begin
      fail($sformatf("socket %0d's OP_GETS of %h not answered within %0d cycles of the local home's data",
                     SERVE_SOCKET, local_line, STEP_LIMIT));
    end else begin
      pkt = bridge_out[index];
      expect_eq($sformatf("answer to socket %0d's OP_GETS of %h: tokens, owner, data", SERVE_SOCKET, local_line),
                {pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.has_data}, {TOKEN_W'(1), 2'b01});
      give(SERVE_SOCKET, socket_id, CLS_WB, local_line, held[SERVE_SOCKET][local_line], 1'b0, 1'b0, '0);
    end
    wait_quiet("read through the local home");

    // A cluster snoop held open by its cluster
    start_case($sformatf("stray snoop answers while cluster %0d's snoop of %h is open", holder, remote), CASE_LIMIT);
    store_on_grant[holder] = 1'b1;
    cluster_send(holder, MREQ_READ_UNIQUE, remote);
    wait_answered(holder, "MREQ_READ_UNIQUE before the snoop");
    wait_quiet("unique read before the snoop");
    hold_snoops = 1'b1;
    sent        = bridge_out.size();
    model_request(SERVE_SOCKET, remote, 1'b1, 8'h62);
    start = cycle;
    while (snp_seen.size() == 0 && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    checks++;
    if (snp_seen.size() == 0) begin
      fail($sformatf("no snoop of %h to cluster %0d within %0d cycles of socket %0d's OP_GETM", remote, holder,
                     STEP_LIMIT, SERVE_SOCKET));
      hold_snoops = 1'b0;
      return;
    end
    snp = snp_seen[0];
    $display("cycle %0d (case %0d): %s of %h to cluster %0d, txn %0d", cycle, cycle - case_start, snp.opcode.name(),
             snp.addr, snp.tgt, snp.txn);
    expect_eq($sformatf("txn of the snoop of %h, a snoop slot", remote),
              snp.txn >= SLOT_TXN_FIRST && snp.txn <= SLOT_TXN_LAST, 1);
    txns = pick_txns(SLOT_TXN_FIRST, SLOT_TXN_LAST, int'(snp.txn));
    foreach (txns[i]) begin
      cluster = i == 0 ? holder : $urandom_range(NUM_CLUSTERS - 1);
      mesh_rsp_out.push_back(mesh_rsp(cluster, BRIDGE_NODE, txns[i], MRSP_SNP_RESP, MST_I));
      mesh_dat_out.push_back(mesh_dat(cluster, txns[(i + 1) % txns.size()], MDAT_SNP_RESP_DATA, MST_I));
      repeat (QUEUE_GAP + 1) @(posedge clk);
    end
    check_credits_back("stray snoop answers during a snoop");
    repeat (QUIET_CYCLES) @(posedge clk);
    expect_eq($sformatf("OP_TOKENS of %h before cluster %0d's answer", remote, holder),
              find_out(sent, OP_TOKENS, remote, NO_SOCKET), NO_ENTRY);

    // The cluster answers, and the OP_GETM gets its line and every token
    hold_snoops = 1'b0;
    start = cycle;
    while (held[SERVE_SOCKET][remote] != NUM_TOKENS && cycle - start < STEP_LIMIT) begin
      @(posedge clk);
    end
    waiting[SERVE_SOCKET][remote] = 1'b0;
    index = find_out(sent, OP_TOKENS, remote, SERVE_SOCKET);
    checks++;
    if (index == NO_ENTRY) begin
      fail($sformatf("socket %0d's OP_GETM of %h not answered within %0d cycles of cluster %0d's answer",
                     SERVE_SOCKET, remote, STEP_LIMIT, holder));
    end else begin
      pkt = bridge_out[index];
      expect_eq($sformatf("answer to socket %0d's OP_GETM of %h: tokens, owner, data", SERVE_SOCKET, remote),
                {pkt.hdr.tokens, pkt.hdr.owner, pkt.hdr.has_data}, {TOKEN_W'(NUM_TOKENS), 2'b11});
      give(SERVE_SOCKET, home_of(remote), CLS_WB, remote, NUM_TOKENS, 1'b1, 1'b1, '0);
      home_memory[remote] = owner_line[remote];
      owner_dirty[remote] = 1'b0;
    end
    wait_quiet("snoop answered");
    check_tokens(remote);
    check_tokens(local_line);
    check_credits_back("stray answers with traffic open");
    check_no_errors("stray answers with traffic open");
    serve_check(remote, local_line, "after the stray answers with traffic open");
    irq_watch = 1'b0;
  endtask

  task automatic run_pins(); /*verilator no_inline_task*/
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      for (int e = 0; e < PT_ENTRIES; e++) begin
        pt_valid[s][e]  = 1'b0;
        pt_marked[s][e] = 1'b0;
        pt_write[s][e]  = 1'b0;
        pt_addr[s][e]   = '0;
      end
    end
    race_socket      = NO_SOCKET;
    ignore_transient = 1'b0;
    check_order      = !$test$plusargs("any_order");
    strict_grants    = 1'b0;
    foreach (store_on_grant[c]) begin
      store_on_grant[c] = 1'b0;
      hold_ack[c]       = 1'b0;
    end
    next_txn         = '0;
    hold_reads       = 1'b0;
    hold_snoops      = 1'b0;
    irq_watch        = 1'b0;
    bridge_flits     = 0;
    foreach (ack_owed[c]) begin
      ack_owed[c] = 1'b0;
      acked_at[c] = 0;
    end
    txn_used[CLUSTER][REQUEST_TXN] = 1'b1;
    snoop_txn        = 8'h70;
    snoop_retries    = 0;
    last_activity    = cycle;

    // The smoke checks sent a request and a home snoop on credits that the
    // agents have also counted
    rx_held[0]--;
    rx_held[2]--;
    expect_eq("socket of the cases", socket_id, PINS_SOCKET);
    mesh_agents_on = 1;
    pins_on        = 1;
    case_start     = cycle;
    case_deadline  = cycle + CASE_LIMIT;
    bring_up();

    case (test_name)
      "pins_clean_unique":  case_clean_unique();
      "pins_snoop_pact":    case_snoop_pact(1'b0);
      "pins_snoop_pact_wr": case_snoop_pact(1'b1);
      "pins_queue_wake":    case_queue_wake();
      "pins_pdeact_pwrite": case_pdeact_pwrite();
      "pins_link_dst":      case_link_dst();
      "pins_queue_slow":    case_queue_slow();
      "pins_queue_escalate": case_queue_escalate();
      "pins_read_behind_unique": case_read_behind_unique(1'b0);
      "pins_read_behind_served": case_read_behind_unique(1'b1);
      "pins_queue_dirty":   case_queue_dirty();
      "pins_two_lines":     case_two_lines();
      "pins_stale":         case_stale(STALE_OTHER);
      "pins_stale_own":     case_stale(STALE_OWN);
      "pins_stale_control": case_stale(STALE_NONE);
      "pins_stray":         case_stray();
      "pins_stray_open":    case_stray_open();
      default:              fail($sformatf("no case %s", test_name));
    endcase
    expect_eq("cluster requests left open", open_req.size(), 0);
    pins_on        = 0;
    mesh_agents_on = 0;
  endtask
