// =============================================================================
// plane_agents.svh : mesh fabric, cluster and local home models
// =============================================================================

// =============================================================================
// Mesh messages
// =============================================================================

class mesh_msg;
  int unsigned channel;
  mflit_t      flit;

  function new(int unsigned channel, mflit_t flit);
    this.channel = channel;
    this.flit    = flit;
  endfunction
endclass

function automatic int unsigned tgt_of(mflit_t flit);
  return flit[7 +: NODE_ID_W];
endfunction

function automatic int unsigned src_of(mflit_t flit);
  return flit[0 +: NODE_ID_W];
endfunction

function automatic int unsigned txn_of(mflit_t flit);
  return flit[14 +: TXN_ID_W];
endfunction

function automatic int unsigned opcode_of(mflit_t flit);
  return flit[22 +: 4];
endfunction

function automatic mflit_t req_flit(int unsigned src, int unsigned tgt, int unsigned txn,
                                    tsy_mreq_op_e opcode, logic [LINE_ADDR_W-1:0] addr);
  tsy_mreq_t req;
  req        = '0;
  req.src    = NODE_ID_W'(src);
  req.tgt    = NODE_ID_W'(tgt);
  req.txn    = TXN_ID_W'(txn);
  req.opcode = opcode;
  req.addr   = addr;
  return mflit_t'(req);
endfunction

function automatic mflit_t rsp_flit(int unsigned src, int unsigned tgt, int unsigned txn,
                                    tsy_mrsp_op_e opcode, tsy_mstate_e state, bit dirty);
  tsy_mrsp_t rsp;
  rsp        = '0;
  rsp.src    = NODE_ID_W'(src);
  rsp.tgt    = NODE_ID_W'(tgt);
  rsp.txn    = TXN_ID_W'(txn);
  rsp.opcode = opcode;
  rsp.state  = state;
  rsp.dirty  = dirty;
  return mflit_t'(rsp);
endfunction

function automatic mflit_t snp_flit(int unsigned src, int unsigned tgt, int unsigned txn,
                                    tsy_msnp_op_e opcode, logic [LINE_ADDR_W-1:0] addr);
  tsy_msnp_t snp;
  snp        = '0;
  snp.src    = NODE_ID_W'(src);
  snp.tgt    = NODE_ID_W'(tgt);
  snp.txn    = TXN_ID_W'(txn);
  snp.opcode = opcode;
  snp.addr   = addr;
  return mflit_t'(snp);
endfunction

function automatic mflit_t dat_flit(int unsigned src, int unsigned tgt, int unsigned txn,
                                    tsy_mdat_op_e opcode, tsy_mstate_e state, bit dirty,
                                    logic [LINE_W-1:0] data);
  tsy_mdat_t dat;
  dat        = '0;
  dat.src    = NODE_ID_W'(src);
  dat.tgt    = NODE_ID_W'(tgt);
  dat.txn    = TXN_ID_W'(txn);
  dat.opcode = opcode;
  dat.state  = state;
  dat.dirty  = dirty;
  dat.data   = data;
  return mflit_t'(dat);
endfunction

// Answers waited for by transaction, keyed by sender node, txn and kind. The
// kind keeps the answers to a node's own transactions apart from the flits
// that continue a transaction the other side started with the same txn.
typedef enum int {
  ANS_SNOOP,
  ANS_ACK,
  ANS_WRITE_DATA,
  ANS_COMPLETION
} answer_kind_e;

function automatic bit answer_is(mesh_msg msg, answer_kind_e kind);
  int unsigned opcode;
  opcode = opcode_of(msg.flit);
  case (kind)
    ANS_SNOOP:      return msg.channel == CH_RSP ? opcode inside {MRSP_SNP_RESP, MRSP_RETRY}
                                                 : msg.channel == CH_DAT && opcode == MDAT_SNP_RESP_DATA;
    ANS_ACK:        return msg.channel == CH_RSP && opcode == MRSP_COMP_ACK;
    ANS_WRITE_DATA: return msg.channel == CH_DAT && opcode == MDAT_WRITE_DATA;
    default:        return msg.channel == CH_RSP ? opcode inside {MRSP_COMP, MRSP_ERROR, MRSP_RETRY, MRSP_WRITE_ACK}
                                                 : msg.channel == CH_DAT && opcode == MDAT_COMP_DATA;
  endcase
endfunction

class answer_board;
  mailbox #(mesh_msg) boxes [int unsigned];

  // A retry answers a home snoop at the local home and a request elsewhere
  bit                 retry_is_snoop;

  function int unsigned key(int unsigned node, int unsigned txn, answer_kind_e kind);
    return (int'(kind) << 16) | (node << 8) | txn;
  endfunction

  function mailbox #(mesh_msg) box(int unsigned k);
    if (!boxes.exists(k)) begin
      boxes[k] = new();
    end
    return boxes[k];
  endfunction

  function void post(mesh_msg msg);
    answer_kind_e kind;
    kind = ANS_COMPLETION;
    if (answer_is(msg, ANS_ACK)) begin
      kind = ANS_ACK;
    end else if (answer_is(msg, ANS_WRITE_DATA)) begin
      kind = ANS_WRITE_DATA;
    end else if (answer_is(msg, ANS_SNOOP) &&
                 (retry_is_snoop || !(msg.channel == CH_RSP && opcode_of(msg.flit) == MRSP_RETRY))) begin
      kind = ANS_SNOOP;
    end
    void'(box(key(src_of(msg.flit), txn_of(msg.flit), kind)).try_put(msg));
  endfunction

  task get(int unsigned node, int unsigned txn, answer_kind_e kind, output mesh_msg msg);
    mailbox #(mesh_msg) waiting;
    waiting = box(key(node, txn, kind));
    waiting.get(msg);
  endtask
endclass

// =============================================================================
// Mesh of one socket
// =============================================================================

class plane_mesh;

  int unsigned            socket;
  virtual plane_mesh_if   vif;
  plane_ref_model         ref_model;

  mailbox #(mesh_msg)     cluster_inbox [NUM_CLUSTERS];
  mailbox #(mesh_msg)     home_inbox;

  // Mesh to bridge
  mflit_t                 to_bridge     [NUM_CH][$];
  int                     rx_credits    [NUM_CH];

  // Bridge to mesh
  int                     tx_owed       [NUM_CH];
  int                     tx_granted    [NUM_CH];

  // Local deliveries, in order per target and channel
  mesh_msg                local_queue   [$];
  longint unsigned        local_due     [$];
  int unsigned            local_latency;

  // Percent of cycles in which a credit return to the bridge is held back,
  // and the returns held back so far
  int unsigned            backpressure  [NUM_CH];
  longint unsigned        credits_held;

  longint unsigned        flits_to_bridge;
  longint unsigned        flits_from_bridge;

  function new(int unsigned socket, virtual plane_mesh_if vif, plane_ref_model ref_model);
    this.socket    = socket;
    this.vif       = vif;
    this.ref_model = ref_model;
    home_inbox     = new();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_inbox[c] = new();
    end
    local_latency = 3;
    credits_held  = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      backpressure[ch] = 0;
    end
    reset_state();
  endfunction

  function void reset_state();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      to_bridge[ch].delete();
      rx_credits[ch] = 0;
      tx_owed[ch]    = MESH_CREDITS;
      tx_granted[ch] = 0;
    end
  endfunction

  function void deliver(mesh_msg msg);
    int unsigned tgt;
    tgt = tgt_of(msg.flit);
    if (tgt < NUM_CLUSTERS) begin
      void'(cluster_inbox[tgt].try_put(msg));
    end else if (tgt == HOME_NODE) begin
      void'(home_inbox.try_put(msg));
    end else begin
      fail(SRC_AGENT, $sformatf("socket %0d: mesh flit on channel %0d for unknown node %0d",
                                socket, msg.channel, tgt));
    end
  endfunction

  // Agents send here; the target node decides the path
  function void send(int unsigned channel, mflit_t flit);
    mesh_msg         msg;
    longint unsigned due;
    msg = new(channel, flit);
    if (tgt_of(flit) == BRIDGE_NODE) begin
      ref_model.observe_mesh(socket, channel, DIR_TO_BRIDGE, flit);
      to_bridge[channel].push_back(flit);
    end else begin
      ref_model.observe_mesh(socket, channel, DIR_LOCAL, flit);
      // Keep local deliveries in order, so a completion is never overtaken
      // by a later snoop to the same node
      due = cycle + local_latency + rand_range(0, 2);
      if (local_due.size() > 0 && local_due[$] > due) begin
        due = local_due[$];
      end
      local_queue.push_back(msg);
      local_due.push_back(due);
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset_state();
      end else begin
        sample();
      end
      @(negedge vif.clk);
      drive();
    end
  endtask

  function void sample();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (vif.rx_crd[ch] === 1'b1) begin
        rx_credits[ch]++;
        check(rx_credits[ch] <= int'(MESH_CREDITS), SRC_AGENT,
              $sformatf("socket %0d: bridge returns more than %0d credits on channel %0d",
                        socket, MESH_CREDITS, ch));
      end
      if (vif.tx_valid[ch] === 1'b1) begin
        mesh_msg msg;
        check(tx_granted[ch] > 0, SRC_AGENT,
              $sformatf("socket %0d: bridge sends on channel %0d without a credit", socket, ch));
        if (tx_granted[ch] > 0) begin
          tx_granted[ch]--;
        end
        tx_owed[ch]++;
        flits_from_bridge++;
        ref_model.observe_mesh(socket, ch, DIR_FROM_BRIDGE, vif.tx_flit[ch]);
        msg = new(ch, vif.tx_flit[ch]);
        deliver(msg);
      end else begin
        check(vif.tx_valid[ch] === 1'b0, SRC_AGENT,
              $sformatf("socket %0d: unknown valid on transmit channel %0d", socket, ch));
      end
    end
    while (local_due.size() > 0 && local_due[0] <= cycle) begin
      deliver(local_queue.pop_front());
      void'(local_due.pop_front());
    end
  endfunction

  // Write-back data whose MREQ_WRITE_BACK still waits for a request credit
  function bit request_waiting(mflit_t data);
    if (opcode_of(data) != MDAT_WRITE_DATA || src_of(data) >= NUM_CLUSTERS) begin
      return 0;
    end
    foreach (to_bridge[CH_REQ][i]) begin
      if (src_of(to_bridge[CH_REQ][i]) == src_of(data) && txn_of(to_bridge[CH_REQ][i]) == txn_of(data) &&
          opcode_of(to_bridge[CH_REQ][i]) == MREQ_WRITE_BACK) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Channels are driven in order, so a write-back's data may leave in the
  // cycle its request leaves, never before
  function void drive();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      vif.rx_valid[ch] = 1'b0;
      vif.rx_flit[ch]  = '0;
      vif.tx_crd[ch]   = 1'b0;
      if (vif.rst_n) begin
        if (rx_credits[ch] > 0 && to_bridge[ch].size() > 0 &&
            !(ch == CH_DAT && request_waiting(to_bridge[ch][0]))) begin
          vif.rx_valid[ch] = 1'b1;
          vif.rx_flit[ch]  = to_bridge[ch].pop_front();
          rx_credits[ch]--;
          flits_to_bridge++;
        end
        if (tx_owed[ch] > 0) begin
          if (!chance(backpressure[ch])) begin
            vif.tx_crd[ch] = 1'b1;
            tx_owed[ch]--;
            tx_granted[ch]++;
          end else begin
            credits_held++;
          end
        end
      end
    end
  endfunction

endclass

// =============================================================================
// Cluster
// =============================================================================

class cache_line;
  tsy_mstate_e       state;
  bit                dirty;
  bit                accessed;
  logic [LINE_W-1:0] data;
endclass

class plane_cluster;

  int unsigned        socket;
  int unsigned        id;
  plane_mesh          mesh;
  plane_ref_model     ref_model;

  cache_line          cache     [logic [LINE_ADDR_W-1:0]];
  int unsigned        capacity;
  bit                 leaving   [logic [LINE_ADDR_W-1:0]];
  answer_board        answers;
  int unsigned        next_txn;
  int unsigned        store_sequence;

  // Traffic shape, set by the test
  logic [LINE_ADDR_W-1:0] footprint [$];
  int unsigned        store_percent;
  int unsigned        idle_max;
  int unsigned        snoop_delay;
  bit                 hold_ack;
  bit                 ack_held;
  bit                 stop;
  bit                 busy;

  longint unsigned    loads;
  longint unsigned    stores;
  longint unsigned    evictions;
  longint unsigned    snoops;
  longint unsigned    snoops_crossed;

  function new(int unsigned socket, int unsigned id, plane_mesh mesh, plane_ref_model ref_model);
    this.socket    = socket;
    this.id        = id;
    this.mesh      = mesh;
    this.ref_model = ref_model;
    answers        = new();
    capacity       = 64;
    store_percent  = 30;
    idle_max       = 20;
    snoop_delay    = 0;
    hold_ack       = 0;
    ack_held       = 0;
    snoops_crossed = 0;
    next_txn       = 0;
  endfunction

  function int unsigned home_node(logic [LINE_ADDR_W-1:0] addr);
    return home_of(addr) == socket ? HOME_NODE : BRIDGE_NODE;
  endfunction

  function int unsigned new_txn();
    next_txn = (next_txn + 1) % 256;
    return next_txn;
  endfunction

  task tick();
    @(posedge mesh.vif.clk);
  endtask

  // Long waits use a delay, which costs one wake-up instead of one a cycle
  task idle(int unsigned cycles);
    #(cycles * CLOCK_PERIOD);
  endtask

  task wait_answer(int unsigned node, int unsigned txn, answer_kind_e kind, output mesh_msg msg);
    answers.get(node, txn, kind, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Inbox: snoops run at once, answers wait on the board
  // ---------------------------------------------------------------------------

  task dispatch();
    mesh_msg msg;
    forever begin
      mesh.cluster_inbox[id].get(msg);
      if (msg.channel == CH_SNP) begin
        spawn_snoop(msg);
      end else begin
        answers.post(msg);
      end
    end
  endtask

  task spawn_snoop(mesh_msg msg);
    fork
      handle_snoop(msg);
    join_none
  endtask

  task handle_snoop(mesh_msg msg);
    tsy_msnp_t   snp;
    cache_line   line;
    tsy_mstate_e left;
    bit          with_data;
    snp = tsy_msnp_t'(msg.flit[$bits(tsy_msnp_t)-1:0]);
    snoops++;

    // The request that takes a completion may run after this snoop in the
    // same cycle, so wait two cycles to apply a completion that came first
    repeat (2) tick();

    // A stalled cluster holds every snoop back
    if (snoop_delay > 0) begin
      idle(snoop_delay);
    end
    check(snp.opcode inside {MSNP_SHARED, MSNP_UNIQUE, MSNP_CLEAN_INV}, SRC_AGENT,
          $sformatf("socket %0d cluster %0d: snoop opcode %0d", socket, id, snp.opcode));
    check(snp.src == home_node(snp.addr), SRC_AGENT,
          $sformatf("socket %0d cluster %0d: snoop of line %h from node %0d", socket, id, snp.addr, snp.src));

    if (leaving.exists(snp.addr) || !cache.exists(snp.addr)) begin
      if (leaving.exists(snp.addr)) begin
        snoops_crossed++;
      end
      mesh.send(CH_RSP, rsp_flit(id, snp.src, snp.txn, MRSP_SNP_RESP, MST_I, 0));
      return;
    end

    // One access before the answer
    while (cache.exists(snp.addr) && !cache[snp.addr].accessed) begin
      tick();
    end
    if (leaving.exists(snp.addr) || !cache.exists(snp.addr)) begin
      mesh.send(CH_RSP, rsp_flit(id, snp.src, snp.txn, MRSP_SNP_RESP, MST_I, 0));
      return;
    end

    line      = cache[snp.addr];
    with_data = has_responsibility(line.state);
    if (snp.opcode == MSNP_SHARED) begin
      left = with_data ? MST_SO : line.state;
    end else begin
      left = MST_I;
    end
    ref_model.copy_left(socket, id, snp.addr, left);
    if (with_data) begin
      mesh.send(CH_DAT, dat_flit(id, snp.src, snp.txn, MDAT_SNP_RESP_DATA, left, line.dirty, line.data));
    end else begin
      mesh.send(CH_RSP, rsp_flit(id, snp.src, snp.txn, MRSP_SNP_RESP, left, 0));
    end
    if (left == MST_I) begin
      cache.delete(snp.addr);
    end else begin
      line.state = left;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  task evict(logic [LINE_ADDR_W-1:0] addr);
    int unsigned txn;
    int unsigned node;
    cache_line   line;
    mesh_msg     msg;
    tsy_mrsp_t   rsp;
    if (!cache.exists(addr)) begin
      return;
    end
    while (cache.exists(addr) && !cache[addr].accessed) begin
      tick();
    end
    if (!cache.exists(addr)) begin
      return;
    end
    line = cache[addr];
    txn  = new_txn();
    node = home_node(addr);
    leaving[addr] = 1;
    cache.delete(addr);
    evictions++;
    if (has_responsibility(line.state)) begin
      mesh.send(CH_REQ, req_flit(id, node, txn, MREQ_WRITE_BACK, addr));
      mesh.send(CH_DAT, dat_flit(id, node, txn, MDAT_WRITE_DATA, line.state, line.dirty, line.data));
    end else begin
      mesh.send(CH_REQ, req_flit(id, node, txn, MREQ_EVICT, addr));
    end
    wait_answer(node, txn, ANS_COMPLETION, msg);
    rsp = tsy_mrsp_t'(msg.flit[$bits(tsy_mrsp_t)-1:0]);
    check(rsp.opcode == MRSP_COMP, SRC_AGENT,
          $sformatf("socket %0d cluster %0d: eviction of %h answered with opcode %0d",
                    socket, id, addr, rsp.opcode));
    leaving.delete(addr);
  endtask

  // A held acknowledge keeps the bridge's request for the line open, and
  // with it a persistent request that serves it
  task acknowledge(int unsigned node, int unsigned txn);
    ack_held = hold_ack;
    while (hold_ack) begin
      tick();
    end
    ack_held = 0;
    mesh.send(CH_RSP, rsp_flit(id, node, txn, MRSP_COMP_ACK, MST_I, 0));
  endtask

  // Makes room, then fetches `addr` with a read or a unique request
  task fetch(logic [LINE_ADDR_W-1:0] addr, bit unique_copy);
    int unsigned  txn;
    int unsigned  node;
    tsy_mreq_op_e opcode;
    mesh_msg      msg;
    tsy_mrsp_t    rsp;
    tsy_mdat_t    dat;
    cache_line    line;
    bit           had_copy;

    if (!cache.exists(addr) && cache.size() >= capacity) begin
      logic [LINE_ADDR_W-1:0] victims [$];
      foreach (cache[a]) begin
        victims.push_back(a);
      end
      evict(victims[rand32() % victims.size()]);
    end

    had_copy = cache.exists(addr);
    opcode   = !unique_copy ? MREQ_READ_SHARED : (had_copy ? MREQ_CLEAN_UNIQUE : MREQ_READ_UNIQUE);
    txn      = new_txn();
    node     = home_node(addr);
    mesh.send(CH_REQ, req_flit(id, node, txn, opcode, addr));

    wait_answer(node, txn, ANS_COMPLETION, msg);
    if (msg.channel == CH_RSP) begin
      rsp = tsy_mrsp_t'(msg.flit[$bits(tsy_mrsp_t)-1:0]);
      check(rsp.opcode != MRSP_ERROR, SRC_AGENT,
            $sformatf("socket %0d cluster %0d: request for %h answered with an error", socket, id, addr));
      check(opcode == MREQ_CLEAN_UNIQUE && rsp.opcode == MRSP_COMP && rsp.state inside {MST_UC, MST_UD},
            SRC_AGENT, $sformatf("socket %0d cluster %0d: request %0d for %h answered by response %0d state %s",
                                 socket, id, opcode, addr, rsp.opcode, state_name(rsp.state)));
      check(cache.exists(addr), SRC_AGENT,
            $sformatf("socket %0d cluster %0d: clean unique of %h granted without data after the copy was snooped away",
                      socket, id, addr));
      if (cache.exists(addr)) begin
        line       = cache[addr];
        line.state = rsp.state;
        line.dirty = line.dirty || rsp.state == MST_UD;
        ref_model.copy_granted(socket, id, addr, rsp.state, 0, '0);
      end
      acknowledge(node, txn);
    end else begin
      dat = tsy_mdat_t'(msg.flit);
      check(dat.opcode == MDAT_COMP_DATA && !dat.poison, SRC_AGENT,
            $sformatf("socket %0d cluster %0d: data answer %0d for %h", socket, id, dat.opcode, addr));
      if (unique_copy) begin
        check(dat.state inside {MST_UC, MST_UD}, SRC_AGENT,
              $sformatf("socket %0d cluster %0d: unique request for %h granted %s",
                        socket, id, addr, state_name(dat.state)));
      end else begin
        check(dat.state inside {MST_SC, MST_SO}, SRC_AGENT,
              $sformatf("socket %0d cluster %0d: read of %h granted %s",
                        socket, id, addr, state_name(dat.state)));
      end
      line          = new();
      line.state    = dat.state;
      line.dirty    = dat.dirty;
      line.data     = dat.data;
      line.accessed = 0;
      cache[addr]   = line;
      ref_model.copy_granted(socket, id, addr, dat.state, 1, dat.data);
      acknowledge(node, txn);
    end
  endtask

  task load(logic [LINE_ADDR_W-1:0] addr);
    if (!cache.exists(addr)) begin
      fetch(addr, 0);
    end
    if (!cache.exists(addr)) begin
      return;
    end
    cache[addr].accessed = 1;
    ref_model.load_completed(socket, id, addr, cache[addr].data);
    loads++;
  endtask

  task store(logic [LINE_ADDR_W-1:0] addr);
    int unsigned word;
    word = (socket * NUM_CLUSTERS + id) % (LINE_W / 64);
    for (int attempt = 0; attempt < 4; attempt++) begin
      if (!cache.exists(addr) || !(cache[addr].state inside {MST_UC, MST_UD})) begin
        fetch(addr, 1);
      end
      if (cache.exists(addr) && cache[addr].state inside {MST_UC, MST_UD}) begin
        store_sequence++;
        cache[addr].data[word * 64 +: 64] = store_value(socket, id, store_sequence)[63:0];
        cache[addr].state    = MST_UD;
        cache[addr].dirty    = 1;
        cache[addr].accessed = 1;
        ref_model.store_performed(socket, id, addr, cache[addr].data);
        stores++;
        return;
      end
    end
  endtask

  task run(int unsigned operations);
    busy = 1;
    for (int n = 0; n < operations && !stop; n++) begin
      logic [LINE_ADDR_W-1:0] addr;
      addr = footprint[rand32() % footprint.size()];
      if (chance(store_percent)) begin
        store(addr);
      end else begin
        load(addr);
      end
      if (chance(5) && cache.size() > 0) begin
        logic [LINE_ADDR_W-1:0] held [$];
        foreach (cache[a]) begin
          held.push_back(a);
        end
        evict(held[rand32() % held.size()]);
      end
      idle(rand_range(0, idle_max));
    end
    busy = 0;
  endtask

  task flush();
    logic [LINE_ADDR_W-1:0] held [$];
    foreach (cache[a]) begin
      held.push_back(a);
    end
    foreach (held[i]) begin
      evict(held[i]);
    end
  endtask

endclass

// =============================================================================
// Local home with memory
// =============================================================================

class home_request;
  int unsigned            src;
  int unsigned            txn;
  tsy_mreq_op_e           opcode;
  logic [LINE_ADDR_W-1:0] addr;
  bit                     absorbed;
  longint unsigned        arrived;
endclass

class home_line;
  bit [NUM_CLUSTERS-1:0] sharers;
  int                    responsible;
  int                    permission;
  bit                    busy;
  home_request           queue [$];
endclass

class plane_home;

  localparam int PERM_NONE   = 0;
  localparam int PERM_SHARED = 1;
  localparam int PERM_UNIQUE = 2;

  int unsigned        socket;
  plane_mesh          mesh;
  plane_ref_model     ref_model;

  logic [LINE_W-1:0]  memory [logic [LINE_ADDR_W-1:0]];
  home_line           lines  [logic [LINE_ADDR_W-1:0]];
  answer_board        answers;
  int unsigned        next_txn;
  bit                 txn_busy [256];
  int unsigned        memory_latency;
  int unsigned        write_latency;

  // A stalled home leaves every queued request unserved
  bit                 stalled;

  longint unsigned    home_snoops;
  longint unsigned    retries;
  longint unsigned    bridge_reads;
  longint unsigned    bridge_writes;

  function new(int unsigned socket, plane_mesh mesh, plane_ref_model ref_model);
    this.socket    = socket;
    this.mesh      = mesh;
    this.ref_model = ref_model;
    answers        = new();
    answers.retry_is_snoop = 1;
    memory_latency = 80;
    write_latency  = 4;
    stalled        = 0;
  endfunction

  function home_line line_of(logic [LINE_ADDR_W-1:0] addr);
    if (!lines.exists(addr)) begin
      lines[addr] = new();
      lines[addr].responsible = -1;
      lines[addr].permission  = PERM_NONE;
    end
    return lines[addr];
  endfunction

  function logic [LINE_W-1:0] read_memory(logic [LINE_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : initial_value(addr);
  endfunction

  // Snoops of many lines are outstanding at once, so a txn stays taken
  // until its answer is in
  function int unsigned new_txn();
    do begin
      next_txn = (next_txn + 1) % 256;
    end while (txn_busy[next_txn]);
    txn_busy[next_txn] = 1;
    return next_txn;
  endfunction

  function void free_txn(int unsigned txn);
    txn_busy[txn] = 0;
  endfunction

  task tick();
    @(posedge mesh.vif.clk);
  endtask

  // Long waits use a delay, which costs one wake-up instead of one a cycle
  task idle(int unsigned cycles);
    #(cycles * CLOCK_PERIOD);
  endtask

  task wait_answer(int unsigned node, int unsigned txn, answer_kind_e kind, output mesh_msg msg);
    answers.get(node, txn, kind, msg);
  endtask

  function void report();
    foreach (lines[addr]) begin
      if (lines[addr].busy) begin
        $display("socket %0d home: line %h busy with %0d queued, first opcode %0d from node %0d",
                 socket, addr, lines[addr].queue.size(),
                 lines[addr].queue.size() > 0 ? lines[addr].queue[0].opcode : 0,
                 lines[addr].queue.size() > 0 ? lines[addr].queue[0].src : 0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Inbox: requests queue per line in arrival order
  // ---------------------------------------------------------------------------

  task dispatch();
    mesh_msg msg;
    forever begin
      mesh.home_inbox.get(msg);
      if (msg.channel == CH_REQ) begin
        tsy_mreq_t   req;
        home_request entry;
        home_line    line;
        req            = tsy_mreq_t'(msg.flit[$bits(tsy_mreq_t)-1:0]);
        entry          = new();
        entry.src      = req.src;
        entry.txn      = req.txn;
        entry.opcode   = req.opcode;
        entry.addr     = req.addr;
        entry.absorbed = 0;
        entry.arrived  = cycle;
        check(home_of(req.addr) == socket, SRC_AGENT,
              $sformatf("socket %0d home: request for remote line %h from node %0d", socket, req.addr, req.src));
        line = line_of(req.addr);
        line.queue.push_back(entry);
        if (!line.busy) begin
          line.busy = 1;
          spawn_line(req.addr);
        end
      end else if (msg.channel == CH_SNP) begin
        fail(SRC_AGENT, $sformatf("socket %0d home: snoop from node %0d", socket, src_of(msg.flit)));
      end else begin
        answers.post(msg);
      end
    end
  endtask

  task spawn_line(logic [LINE_ADDR_W-1:0] addr);
    fork
      serve_line(addr);
    join_none
  endtask

  task serve_line(logic [LINE_ADDR_W-1:0] addr);
    home_line    line;
    home_request entry;
    bit          done;
    line = line_of(addr);
    while (line.queue.size() > 0) begin
      while (stalled) begin
        tick();
      end
      entry = line.queue.pop_front();
      serve(entry, done);
      if (!done) begin
        line.queue.push_back(entry);
      end
    end
    line.busy = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Snoops of clusters and of the bridge
  // ---------------------------------------------------------------------------

  // Takes the data of a write-back queued behind the current request
  task absorb(logic [LINE_ADDR_W-1:0] addr, int unsigned cluster);
    home_line line;
    mesh_msg  msg;
    line = line_of(addr);
    while (!leaving(line, cluster)) begin
      tick();
    end
    foreach (line.queue[i]) begin
      if (line.queue[i].src == cluster && !line.queue[i].absorbed &&
          line.queue[i].opcode inside {MREQ_WRITE_BACK, MREQ_EVICT}) begin
        if (line.queue[i].opcode == MREQ_WRITE_BACK) begin
          tsy_mdat_t dat;
          wait_answer(cluster, line.queue[i].txn, ANS_WRITE_DATA, msg);
          dat = tsy_mdat_t'(msg.flit);
          memory[addr] = dat.data;
        end
        line.queue[i].absorbed = 1;
        line.sharers[cluster]  = 0;
        if (line.responsible == int'(cluster)) begin
          line.responsible = -1;
        end
        return;
      end
    end
  endtask

  function bit leaving(home_line line, int unsigned cluster);
    foreach (line.queue[i]) begin
      if (line.queue[i].src == cluster && !line.queue[i].absorbed &&
          line.queue[i].opcode inside {MREQ_WRITE_BACK, MREQ_EVICT}) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task snoop_cluster(logic [LINE_ADDR_W-1:0] addr, int unsigned cluster, tsy_msnp_op_e opcode);
    int unsigned txn;
    mesh_msg     msg;
    home_line    line;
    line = line_of(addr);
    txn  = new_txn();
    mesh.send(CH_SNP, snp_flit(HOME_NODE, cluster, txn, opcode, addr));
    trace(addr, $sformatf("home %0d snoops cluster %0d with %0d", socket, cluster, opcode));
    wait_answer(cluster, txn, ANS_SNOOP, msg);
    free_txn(txn);
    trace(addr, $sformatf("home %0d snoop answer channel %0d opcode %0d", socket, msg.channel, opcode_of(msg.flit)));
    if (msg.channel == CH_DAT) begin
      tsy_mdat_t dat;
      dat = tsy_mdat_t'(msg.flit);
      memory[addr] = dat.data;
    end else begin
      tsy_mrsp_t rsp;
      rsp = tsy_mrsp_t'(msg.flit[$bits(tsy_mrsp_t)-1:0]);
      // A responsible copy answers without data only while it is leaving
      if (rsp.state == MST_I && (line.responsible == int'(cluster) || opcode == MSNP_SHARED)) begin
        absorb(addr, cluster);
      end
    end
    if (opcode != MSNP_SHARED) begin
      line.sharers[cluster] = 0;
      if (line.responsible == int'(cluster)) begin
        line.responsible = -1;
      end
    end
  endtask

  task invalidate_clusters(logic [LINE_ADDR_W-1:0] addr, int except);
    home_line line;
    line = line_of(addr);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (line.sharers[c] && c != except) begin
        snoop_cluster(addr, c, MSNP_UNIQUE);
      end
    end
  endtask

  // Asks the bridge for global permission. Returns 0 on a retry, and the data
  // of a shared answer with a copy in `data`, `with_data` set.
  task snoop_bridge(logic [LINE_ADDR_W-1:0] addr, bit unique_copy, output bit granted,
                    output bit with_data, output logic [LINE_W-1:0] data);
    int unsigned txn;
    mesh_msg     msg;
    home_line    line;
    line      = line_of(addr);
    txn       = new_txn();
    with_data = 0;
    granted   = 0;
    home_snoops++;
    mesh.send(CH_SNP, snp_flit(HOME_NODE, BRIDGE_NODE, txn,
                               unique_copy ? MSNP_HOME_UNIQUE : MSNP_HOME_SHARED, addr));
    wait_answer(BRIDGE_NODE, txn, ANS_SNOOP, msg);
    free_txn(txn);
    trace(addr, $sformatf("home %0d snoop %0d answered channel %0d opcode %0d", socket, unique_copy,
                          msg.channel, opcode_of(msg.flit)));
    if (msg.channel == CH_DAT) begin
      tsy_mdat_t dat;
      dat = tsy_mdat_t'(msg.flit);
      check(dat.opcode == MDAT_SNP_RESP_DATA && dat.state == MST_SC && !unique_copy && !dat.dirty,
            SRC_AGENT, $sformatf("socket %0d home: snoop of %h answered with data, state %s, dirty %0d",
                                 socket, addr, state_name(dat.state), dat.dirty));
      granted   = 1;
      with_data = 1;
      data      = dat.data;
    end else begin
      tsy_mrsp_t rsp;
      rsp = tsy_mrsp_t'(msg.flit[$bits(tsy_mrsp_t)-1:0]);
      if (rsp.opcode == MRSP_RETRY) begin
        retries++;
        return;
      end
      check(rsp.opcode == MRSP_SNP_RESP, SRC_AGENT,
            $sformatf("socket %0d home: snoop of %h answered with opcode %0d", socket, addr, rsp.opcode));
      if (unique_copy) begin
        check(rsp.state == MST_UC, SRC_AGENT,
              $sformatf("socket %0d home: unique snoop of %h answered %s", socket, addr, state_name(rsp.state)));
        line.permission = PERM_UNIQUE;
      end else begin
        check(rsp.state inside {MST_SC, MST_UC}, SRC_AGENT,
              $sformatf("socket %0d home: shared snoop of %h answered %s", socket, addr, state_name(rsp.state)));
        line.permission = rsp.state == MST_UC ? PERM_UNIQUE : PERM_SHARED;
      end
      granted = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // One request of a line; `done` clear sends it to the back of the queue
  // ---------------------------------------------------------------------------

  task serve(home_request entry, output bit done);
    home_line          line;
    logic [LINE_W-1:0] data;
    bit                granted;
    bit                with_data;
    mesh_msg           msg;
    line = line_of(entry.addr);
    done = 1;
    trace(entry.addr, $sformatf("home %0d serves opcode %0d from node %0d perm %0d", socket,
                                entry.opcode, entry.src, line.permission));

    case (entry.opcode)
      MREQ_READ_SHARED: begin
        with_data = 0;
        if (entry.src < NUM_CLUSTERS && line.permission == PERM_NONE) begin
          snoop_bridge(entry.addr, 0, granted, with_data, data);
          if (!granted) begin
            done = 0;
            return;
          end
        end
        if (line.responsible >= 0) begin
          snoop_cluster(entry.addr, line.responsible, MSNP_SHARED);
        end
        if (!with_data) begin
          idle(memory_latency);
          data = read_memory(entry.addr);
        end
        if (entry.src < NUM_CLUSTERS) begin
          line.sharers[entry.src] = 1;
          mesh.send(CH_DAT, dat_flit(HOME_NODE, entry.src, entry.txn, MDAT_COMP_DATA, MST_SC, 0, data));
        end else begin
          bridge_reads++;
          ref_model.home_data(socket, entry.addr, data, entry.arrived);
          if (line.permission == PERM_UNIQUE) begin
            line.permission = PERM_SHARED;
          end
          mesh.send(CH_DAT, dat_flit(HOME_NODE, entry.src, entry.txn, MDAT_COMP_DATA, MST_SC, 0, data));
        end
        wait_answer(entry.src, entry.txn, ANS_ACK, msg);
        check(opcode_of(msg.flit) == MRSP_COMP_ACK, SRC_AGENT,
              $sformatf("socket %0d home: read of %h acknowledged with opcode %0d",
                        socket, entry.addr, opcode_of(msg.flit)));
      end

      MREQ_READ_UNIQUE, MREQ_CLEAN_UNIQUE: begin
        bit stale;
        if (entry.src < NUM_CLUSTERS && line.permission != PERM_UNIQUE) begin
          snoop_bridge(entry.addr, 1, granted, with_data, data);
          if (!granted) begin
            done = 0;
            return;
          end
        end
        if (entry.src < NUM_CLUSTERS) begin
          bit present;
          present = line.sharers[entry.src];
          invalidate_clusters(entry.addr, entry.src);
          line.sharers              = '0;
          line.sharers[entry.src]   = 1;
          line.responsible          = entry.src;
          if (entry.opcode == MREQ_CLEAN_UNIQUE && present) begin
            mesh.send(CH_RSP, rsp_flit(HOME_NODE, entry.src, entry.txn, MRSP_COMP, MST_UC, 0));
            wait_answer(entry.src, entry.txn, ANS_ACK, msg);
          end else begin
            idle(memory_latency);
            data = read_memory(entry.addr);
            mesh.send(CH_DAT, dat_flit(HOME_NODE, entry.src, entry.txn, MDAT_COMP_DATA, MST_UC, 0, data));
            wait_answer(entry.src, entry.txn, ANS_ACK, msg);
          end
        end else begin
          // Every copy goes, and snooped dirty data reaches memory first
          invalidate_clusters(entry.addr, -1);
          line.sharers     = '0;
          line.responsible = -1;
          line.permission  = PERM_NONE;
          idle(memory_latency);
          data = read_memory(entry.addr);
          bridge_reads++;
          ref_model.home_data(socket, entry.addr, data, entry.arrived);
          trace(entry.addr, $sformatf("home %0d gives the bridge the line, txn %0d", socket, entry.txn));
          mesh.send(CH_DAT, dat_flit(HOME_NODE, entry.src, entry.txn, MDAT_COMP_DATA, MST_UC, 0, data));
          wait_answer(entry.src, entry.txn, ANS_ACK, msg);
        end
      end

      MREQ_WRITE_BACK, MREQ_EVICT: begin
        if (!entry.absorbed) begin
          if (entry.opcode == MREQ_WRITE_BACK) begin
            tsy_mdat_t dat;
            wait_answer(entry.src, entry.txn, ANS_WRITE_DATA, msg);
            dat = tsy_mdat_t'(msg.flit);
            memory[entry.addr] = dat.data;
          end
          line.sharers[entry.src] = 0;
          if (line.responsible == int'(entry.src)) begin
            line.responsible = -1;
          end
        end
        mesh.send(CH_RSP, rsp_flit(HOME_NODE, entry.src, entry.txn, MRSP_COMP, MST_I, 0));
      end

      MREQ_WRITE_LINE: begin
        tsy_mdat_t dat;
        check(entry.src == BRIDGE_NODE, SRC_AGENT,
              $sformatf("socket %0d home: write of %h from node %0d", socket, entry.addr, entry.src));
        wait_answer(entry.src, entry.txn, ANS_WRITE_DATA, msg);
        dat = tsy_mdat_t'(msg.flit);
        memory[entry.addr] = dat.data;
        bridge_writes++;
        trace(entry.addr, $sformatf("home %0d memory written by the bridge", socket));
        idle(write_latency);
        mesh.send(CH_RSP, rsp_flit(HOME_NODE, entry.src, entry.txn, MRSP_WRITE_ACK, MST_I, 0));
      end

      default: begin
        fail(SRC_AGENT, $sformatf("socket %0d home: request opcode %0d", socket, entry.opcode));
      end
    endcase
  endtask

endclass
