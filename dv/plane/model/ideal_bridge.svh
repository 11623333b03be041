// =============================================================================
// ideal_bridge.svh : transaction-level bridge for the plane self-test
// =============================================================================

// =============================================================================
// Bridge side of one socket's mesh port
// =============================================================================

class bridge_port;

  int unsigned          socket;
  virtual plane_mesh_if vif;
  mailbox #(mesh_msg)   inbox;
  mflit_t               tx_queue   [NUM_CH][$];
  longint unsigned      tx_pushed  [NUM_CH];
  longint unsigned      tx_sent    [NUM_CH];
  int                   tx_credits [NUM_CH];
  int                   rx_owed    [NUM_CH];

  function new(int unsigned socket, virtual plane_mesh_if vif);
    this.socket = socket;
    this.vif    = vif;
    inbox       = new();
    reset_state();
  endfunction

  function void reset_state();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tx_sent[ch]   += tx_queue[ch].size();
      tx_queue[ch].delete();
      tx_credits[ch] = 0;
      rx_owed[ch]    = MESH_CREDITS;
    end
  endfunction

  function void send(int unsigned channel, mflit_t flit);
    tx_queue[channel].push_back(flit);
    tx_pushed[channel]++;
  endfunction

  // Sends and waits until the flit has left, so nothing sent later on
  // another channel can overtake it
  task send_out(int unsigned channel, mflit_t flit);
    longint unsigned number;
    send(channel, flit);
    number = tx_pushed[channel];
    while (tx_sent[channel] < number) begin
      @(posedge vif.clk);
    end
  endtask

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset_state();
      end else begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (vif.tx_crd[ch] === 1'b1) begin
            tx_credits[ch]++;
          end
          if (vif.rx_valid[ch] === 1'b1) begin
            mesh_msg msg;
            msg = new(ch, vif.rx_flit[ch]);
            void'(inbox.try_put(msg));
            rx_owed[ch]++;
          end
        end
      end
      @(negedge vif.clk);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        vif.tx_valid[ch] = 1'b0;
        vif.tx_flit[ch]  = '0;
        vif.rx_crd[ch]   = 1'b0;
        if (vif.rst_n) begin
          if (tx_credits[ch] > 0 && tx_queue[ch].size() > 0) begin
            vif.tx_valid[ch] = 1'b1;
            vif.tx_flit[ch]  = tx_queue[ch].pop_front();
            tx_credits[ch]--;
            tx_sent[ch]++;
          end
          if (rx_owed[ch] > 0) begin
            vif.rx_crd[ch] = 1'b1;
            rx_owed[ch]--;
          end
        end
      end
    end
  endtask

endclass

// =============================================================================
// Line state as the ideal bridge knows it
// =============================================================================

class pending_writeback;
  int unsigned cluster;
  int unsigned txn;
  bit          with_data;
  bit          done;
endclass

class ideal_line;
  int                    tokens      [NUM_SOCKETS];
  int                    owner;
  bit                    dirty;
  bit [NUM_CLUSTERS-1:0] presence    [NUM_SOCKETS];
  int                    responsible [NUM_SOCKETS];
  pending_writeback      leaving     [NUM_SOCKETS][$];
  bit                    locked;
  bit                    home_waiting;
  int unsigned           waiters;
  semaphore              turn;

  function new();
    turn = new(1);
  endfunction
  bit                    write_pending;
endclass

// Planted faults, one at a time
typedef enum int {
  FAULT_NONE,
  FAULT_LOST_TOKEN,
  FAULT_STALE_DATA,
  FAULT_SEVEN_TOKENS
} bridge_fault_e;

// =============================================================================
// The bridge of all eight sockets
// =============================================================================

class ideal_bridge;

  bridge_port      ports   [NUM_SOCKETS];
  answer_board     answers [NUM_SOCKETS];
  plane_ref_model  ref_model;
  ideal_line       lines   [logic [LINE_ADDR_W-1:0]];
  int unsigned     next_txn[NUM_SOCKETS];
  bit              txn_busy[NUM_SOCKETS][256];
  int unsigned     tag_count;

  // Cycles each packet spends on one link hop
  int unsigned     hop_latency;

  bridge_fault_e   fault;
  int unsigned     faults_applied;

  longint unsigned transactions;
  longint unsigned home_retries;
  longint unsigned packets;

  function new(plane_ref_model ref_model);
    this.ref_model = ref_model;
    hop_latency    = 0;
    fault          = FAULT_NONE;
  endfunction

  function void attach(int unsigned socket, virtual plane_mesh_if vif);
    ports[socket]   = new(socket, vif);
    answers[socket] = new();
  endfunction

  function ideal_line line_of(logic [LINE_ADDR_W-1:0] addr);
    if (!lines.exists(addr)) begin
      ideal_line line;
      line = new();
      for (int s = 0; s < NUM_SOCKETS; s++) begin
        line.tokens[s]      = 0;
        line.presence[s]    = '0;
        line.responsible[s] = -1;
      end
      line.tokens[home_of(addr)] = NUM_TOKENS;
      line.owner                 = home_of(addr);
      lines[addr]                = line;
    end
    return lines[addr];
  endfunction

  // A txn stays taken until its answer is in
  function int unsigned new_txn(int unsigned socket);
    do begin
      next_txn[socket] = (next_txn[socket] + 1) % 256;
    end while (txn_busy[socket][next_txn[socket]]);
    txn_busy[socket][next_txn[socket]] = 1;
    return next_txn[socket];
  endfunction

  function void free_txn(int unsigned socket, int unsigned txn);
    txn_busy[socket][txn] = 0;
  endfunction

  task tick();
    @(posedge ports[0].vif.clk);
  endtask

  task wait_answer(int unsigned socket, int unsigned node, int unsigned txn, answer_kind_e kind,
                   output mesh_msg msg);
    answers[socket].get(node, txn, kind, msg);
  endtask

  task run();
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      start_socket(s);
    end
  endtask

  // Forks from a task of their own, so each process keeps its own arguments
  task start_socket(int unsigned socket);
    fork
      ports[socket].run();
      dispatch(socket);
    join_none
  endtask

  task spawn_writeback(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
    fork
      writeback_task(socket, addr);
    join_none
  endtask

  task spawn_request(int unsigned socket, tsy_mreq_t req);
    fork
      cluster_request(socket, req);
    join_none
  endtask

  task spawn_home_snoop(int unsigned socket, tsy_msnp_t snp);
    fork
      home_snoop(socket, snp);
    join_none
  endtask

  task spawn_write_ack(logic [LINE_ADDR_W-1:0] addr, int unsigned txn);
    fork
      write_ack(addr, txn);
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Link packets, reported hop by hop to the reference model
  // ---------------------------------------------------------------------------

  task unicast(tsy_hdr_t hdr, logic [LINE_W-1:0] data);
    tsy_pkt_t    pkt;
    int unsigned at;
    int unsigned port;
    pkt.hdr       = hdr;
    pkt.data      = hdr.has_data ? data : '0;
    pkt.end_error = 0;
    at            = hdr.src;
    packets++;
    while (at != hdr.dst) begin
      port = 0;
      while (!(((at ^ hdr.dst) >> port) & 1)) begin
        port++;
      end
      ref_model.observe_packet(at, port, 1, pkt);
      #(hop_latency * CLOCK_PERIOD);
      at = at ^ (1 << port);
      ref_model.observe_packet(at, port, 0, pkt);
    end
  endtask

  function void broadcast(tsy_hdr_t hdr);
    tsy_pkt_t    pkt;
    int unsigned order [3];
    int unsigned lane;
    pkt.hdr       = hdr;
    pkt.data      = '0;
    pkt.end_error = 0;
    lane          = hdr.cls == CLS_REQ ? hdr.lane : 0;
    for (int i = 0; i < 3; i++) begin
      order[i] = (lane + i) % 3;
    end
    packets++;
    tree(hdr.src, -1, order, pkt);
  endfunction

  function void tree(int unsigned at, int arrived, int unsigned order [3], tsy_pkt_t pkt);
    int first;
    first = 0;
    if (arrived >= 0) begin
      for (int i = 0; i < 3; i++) begin
        if (order[i] == arrived) begin
          first = i + 1;
        end
      end
    end
    for (int i = first; i < 3; i++) begin
      ref_model.observe_packet(at, order[i], 1, pkt);
      ref_model.observe_packet(at ^ (1 << order[i]), order[i], 0, pkt);
      tree(at ^ (1 << order[i]), order[i], order, pkt);
    end
  endfunction

  function tsy_hdr_t header(tsy_op_e opcode, int unsigned src, int unsigned dst,
                            logic [LINE_ADDR_W-1:0] addr);
    tsy_hdr_t hdr;
    hdr        = '0;
    hdr.opcode = opcode;
    hdr.src    = SOCKET_W'(src);
    hdr.dst    = SOCKET_W'(dst);
    hdr.addr   = addr;
    hdr.tag    = TAG_W'(tag_count++);
    return hdr;
  endfunction

  function void request(tsy_op_e opcode, int unsigned src, logic [LINE_ADDR_W-1:0] addr);
    tsy_hdr_t hdr;
    hdr       = header(opcode, src, 0, addr);
    hdr.cls   = CLS_REQ;
    hdr.bcast = 1;
    hdr.lane  = lane_of(addr);
    broadcast(hdr);
  endfunction

  // Moves tokens between sockets, with the data when `with_data` is set
  task move_tokens(logic [LINE_ADDR_W-1:0] addr, int unsigned from, int unsigned to, int count,
                   bit owner, bit dirty, bit with_data, logic [LINE_W-1:0] data, bit writeback);
    tsy_hdr_t  hdr;
    ideal_line line;
    int        sent;
    line = line_of(addr);
    sent = count;
    if (fault == FAULT_LOST_TOKEN && writeback && count > 1 && faults_applied == 0) begin
      sent = count - 1;
      faults_applied++;
    end
    hdr          = header(OP_TOKENS, from, to, addr);
    hdr.cls      = writeback ? CLS_WB : CLS_RSP;
    hdr.tokens   = TOKEN_W'(sent);
    hdr.owner    = owner;
    hdr.dirty    = owner && dirty;
    hdr.has_data = with_data;
    line.tokens[from] -= count;
    line.tokens[to]   += count;
    if (owner) begin
      line.owner = to;
    end
    unicast(hdr, data);
  endtask

  // ---------------------------------------------------------------------------
  // Mesh requests, snoops and answers
  // ---------------------------------------------------------------------------

  task dispatch(int unsigned socket);
    mesh_msg msg;
    forever begin
      ports[socket].inbox.get(msg);
      case (msg.channel)
        CH_REQ: begin
          tsy_mreq_t req;
          req = tsy_mreq_t'(msg.flit[$bits(tsy_mreq_t)-1:0]);
          check(req.src < NUM_CLUSTERS && home_of(req.addr) != socket, SRC_TB,
                $sformatf("ideal bridge %0d: request for %h from node %0d", socket, req.addr, req.src));
          if (req.opcode inside {MREQ_WRITE_BACK, MREQ_EVICT}) begin
            pending_writeback entry;
            entry           = new();
            entry.cluster   = req.src;
            entry.txn       = req.txn;
            entry.with_data = req.opcode == MREQ_WRITE_BACK;
            begin
              ideal_line line;
              line = line_of(req.addr);
              line.leaving[socket].push_back(entry);
            end
            spawn_writeback(socket, req.addr);
          end else begin
            spawn_request(socket, req);
          end
        end
        CH_SNP: begin
          spawn_home_snoop(socket, tsy_msnp_t'(msg.flit[$bits(tsy_msnp_t)-1:0]));
        end
        default: begin
          answers[socket].post(msg);
        end
      endcase
    end
  endtask

  // The semaphore queues waiters in arrival order, so waits stay bounded on
  // a hot line
  task lock(logic [LINE_ADDR_W-1:0] addr, bit yield_to_home);
    ideal_line line;
    line = line_of(addr);
    while (yield_to_home && line.home_waiting) begin
      tick();
    end
    line.waiters++;
    line.turn.get(1);
    line.waiters--;
    line.locked = 1;
  endtask

  // A home snoop never queues, because the holder may be waiting on the
  // local home, which is holding the line for this snoop
  function bit try_lock(ideal_line line);
    if (line.locked || line.waiters > 0 || !line.turn.try_get(1)) begin
      return 0;
    end
    line.locked = 1;
    return 1;
  endfunction

  function void unlock(logic [LINE_ADDR_W-1:0] addr);
    ideal_line line;
    line        = line_of(addr);
    line.locked = 0;
    line.turn.put(1);
  endfunction

  // Writes dirty data home; the line is write-pending until the ack
  task write_home(logic [LINE_ADDR_W-1:0] addr, logic [LINE_W-1:0] data);
    int unsigned h;
    int unsigned txn;
    ideal_line   line;
    h    = home_of(addr);
    txn  = new_txn(h);
    line = line_of(addr);
    line.write_pending = 1;
    line.dirty         = 0;
    trace(addr, "bridge writes home");
    ports[h].send(CH_REQ, req_flit(BRIDGE_NODE, HOME_NODE, txn, MREQ_WRITE_LINE, addr));
    ports[h].send(CH_DAT, dat_flit(BRIDGE_NODE, HOME_NODE, txn, MDAT_WRITE_DATA, MST_I, 1, data));
    spawn_write_ack(addr, txn);
  endtask

  task write_ack(logic [LINE_ADDR_W-1:0] addr, int unsigned txn);
    mesh_msg   msg;
    ideal_line line;
    line = line_of(addr);
    wait_answer(home_of(addr), HOME_NODE, txn, ANS_COMPLETION, msg);
    free_txn(home_of(addr), txn);
    check(opcode_of(msg.flit) == MRSP_WRITE_ACK, SRC_TB,
          $sformatf("ideal bridge: write of %h answered with opcode %0d", addr, opcode_of(msg.flit)));
    line.write_pending = 0;
  endtask

  // Tokens that reach the home socket go to the filter, dirty data to memory
  task tokens_home(logic [LINE_ADDR_W-1:0] addr, int unsigned from, int count, bit owner, bit dirty,
                   logic [LINE_W-1:0] data);
    move_tokens(addr, from, home_of(addr), count, owner, dirty, owner, data, 1);
    if (owner && dirty) begin
      write_home(addr, data);
    end
  endtask

  // Runs the cluster write-backs and evictions of `socket` that have arrived
  task settle(logic [LINE_ADDR_W-1:0] addr, int unsigned socket);
    ideal_line        line;
    pending_writeback entry;
    mesh_msg          msg;
    logic [LINE_W-1:0] data;
    bit               dirty;
    line = line_of(addr);
    while (line.leaving[socket].size() > 0) begin
      entry = line.leaving[socket].pop_front();
      trace(addr, $sformatf("bridge %0d settles %0d from cluster %0d", socket, entry.with_data, entry.cluster));
      dirty = 0;
      data  = '0;
      if (entry.with_data) begin
        tsy_mdat_t dat;
        wait_answer(socket, entry.cluster, entry.txn, ANS_WRITE_DATA, msg);
        dat   = tsy_mdat_t'(msg.flit);
        data  = dat.data;
        dirty = dat.dirty;
      end
      line.presence[socket][entry.cluster] = 0;
      if (line.responsible[socket] == int'(entry.cluster)) begin
        line.responsible[socket] = -1;

        // With the owner token alone, the shared copies go too
        if (line.presence[socket] != '0 && line.tokens[socket] == 1) begin
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            if (line.presence[socket][c]) begin
              int unsigned txn;
              txn = new_txn(socket);
              ports[socket].send(CH_SNP, snp_flit(BRIDGE_NODE, c, txn, MSNP_CLEAN_INV, addr));
              wait_answer(socket, c, txn, ANS_SNOOP, msg);
              free_txn(socket, txn);
              line.presence[socket][c] = 0;
            end
          end
        end
        if (line.presence[socket] == '0) begin
          tokens_home(addr, socket, line.tokens[socket], 1, dirty, data);
        end else begin
          tokens_home(addr, socket, 1, 1, dirty, data);
        end
      end else if (line.presence[socket] == '0 && line.tokens[socket] > 0) begin
        check(line.owner != int'(socket), SRC_TB,
              $sformatf("ideal bridge %0d: last copy of %h leaves without the data of the owner token",
                        socket, addr));
        tokens_home(addr, socket, line.tokens[socket], 0, 0, '0);
      end
      ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, entry.cluster, entry.txn, MRSP_COMP, MST_I, 0));
    end
  endtask

  task writeback_task(int unsigned socket, logic [LINE_ADDR_W-1:0] addr);
    lock(addr, 0);
    settle(addr, socket);
    unlock(addr);
  endtask

  // Snoops one cluster. Returns 0 when the cluster has already let the line
  // go, after its write-back has been settled.
  task snoop(int unsigned socket, int unsigned cluster, logic [LINE_ADDR_W-1:0] addr,
             tsy_msnp_op_e opcode, output bit answered, output bit with_data,
             output logic [LINE_W-1:0] data, output bit dirty);
    int unsigned txn;
    mesh_msg     msg;
    ideal_line   line;
    line      = line_of(addr);
    txn       = new_txn(socket);
    with_data = 0;
    dirty     = 0;
    answered  = 1;
    ports[socket].send(CH_SNP, snp_flit(BRIDGE_NODE, cluster, txn, opcode, addr));
    trace(addr, $sformatf("bridge %0d snoops cluster %0d with %0d", socket, cluster, opcode));
    wait_answer(socket, cluster, txn, ANS_SNOOP, msg);
    free_txn(socket, txn);
    trace(addr, $sformatf("bridge %0d snoop answer channel %0d opcode %0d", socket, msg.channel, opcode_of(msg.flit)));
    if (msg.channel == CH_DAT) begin
      tsy_mdat_t dat;
      dat       = tsy_mdat_t'(msg.flit);
      with_data  = 1;
      data       = dat.data;
      dirty      = dat.dirty;
      line.dirty = dat.dirty;
    end else begin
      tsy_mrsp_t rsp;
      rsp = tsy_mrsp_t'(msg.flit[$bits(tsy_mrsp_t)-1:0]);
      if (rsp.state == MST_I && opcode == MSNP_SHARED) begin
        answered = 0;
      end
      if (rsp.state == MST_I && line.responsible[socket] == int'(cluster)) begin
        answered = 0;
      end
    end
    if (!answered) begin
      // The write-back is on its way; wait for its request
      while (line.leaving[socket].size() == 0) begin
        tick();
      end
      settle(addr, socket);
      return;
    end
    if (opcode != MSNP_SHARED) begin
      line.presence[socket][cluster] = 0;
      if (line.responsible[socket] == int'(cluster)) begin
        line.responsible[socket] = -1;
      end
    end
  endtask

  // Invalidates every copy in `socket` but `keep`. Returns 0 when a
  // write-back moved tokens meanwhile, so the caller looks again.
  task invalidate(int unsigned socket, logic [LINE_ADDR_W-1:0] addr, int keep, output bit ok,
                  inout bit have_data, inout logic [LINE_W-1:0] data);
    ideal_line         line;
    bit                answered;
    bit                with_data;
    bit                dirty;
    logic [LINE_W-1:0] snooped;
    line = line_of(addr);
    ok   = 1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (line.presence[socket][c] && c != keep) begin
        snoop(socket, c, addr, MSNP_UNIQUE, answered, with_data, snooped, dirty);
        if (!answered) begin
          ok = 0;
          return;
        end
        if (with_data) begin
          have_data = 1;
          data      = snooped;
        end
      end
    end
  endtask

  // Local home reads on behalf of a remote request
  task home_read(logic [LINE_ADDR_W-1:0] addr, bit unique_copy, output logic [LINE_W-1:0] data);
    int unsigned h;
    int unsigned txn;
    mesh_msg     msg;
    tsy_mdat_t   dat;
    h = home_of(addr);
    while (line_of(addr).write_pending) begin
      tick();
    end
    txn = new_txn(h);
    trace(addr, $sformatf("bridge home read %0d", unique_copy));
    ports[h].send(CH_REQ, req_flit(BRIDGE_NODE, HOME_NODE, txn,
                                   unique_copy ? MREQ_READ_UNIQUE : MREQ_READ_SHARED, addr));
    wait_answer(h, HOME_NODE, txn, ANS_COMPLETION, msg);
    trace(addr, $sformatf("bridge home read answered txn %0d", txn));
    dat  = tsy_mdat_t'(msg.flit);
    data = dat.data;
    if (dat.dirty) begin
      ideal_line line;
      line       = line_of(addr);
      line.dirty = 1;
    end
    ports[h].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, txn, MRSP_COMP_ACK, MST_I, 0));
    free_txn(h, txn);
  endtask

  // ---------------------------------------------------------------------------
  // Token collection
  // ---------------------------------------------------------------------------

  // One token and the data from the owner to `to` (rule 1)
  task get_shared(logic [LINE_ADDR_W-1:0] addr, int unsigned to, output logic [LINE_W-1:0] data);
    ideal_line line;
    bit        ok;
    bit        have_data;
    bit        answered;
    bit        dirty;
    line = line_of(addr);
    forever begin
      int o;
      o = line.owner;
      if (o == int'(to) && to == home_of(addr)) begin
        return;
      end else if (o == int'(to)) begin
        if (line.responsible[to] < 0) begin
          fail(SRC_TB, $sformatf("ideal bridge %0d: owner token of %h with no responsible copy", to, addr));
          return;
        end
        snoop(to, line.responsible[to], addr, MSNP_SHARED, answered, have_data, data, dirty);
        if (answered) begin
          return;
        end
      end else if (o == int'(home_of(addr))) begin
        if (line.tokens[o] >= 2) begin
          home_read(addr, 0, data);
          move_tokens(addr, o, to, 1, 0, 0, 1, data, 0);
        end else begin
          home_read(addr, 1, data);
          move_tokens(addr, o, to, 1, 1, line.dirty, 1, data, 0);
        end
        return;
      end else if (line.tokens[o] >= 2) begin
        snoop(o, line.responsible[o], addr, MSNP_SHARED, answered, have_data, data, dirty);
        if (answered) begin
          if (fault == FAULT_STALE_DATA && line.dirty && faults_applied == 0) begin
            data = initial_value(addr);
            faults_applied++;
          end
          move_tokens(addr, o, to, 1, 0, 0, 1, data, 0);
          return;
        end
      end else begin
        have_data = 0;
        invalidate(o, addr, -1, ok, have_data, data);
        if (ok) begin
          move_tokens(addr, o, to, 1, 1, line.dirty, 1, data, 0);
          return;
        end
      end
    end
  endtask

  // Every token and the data to `to`, every copy but `keep` invalidated (rule 2)
  task get_all(logic [LINE_ADDR_W-1:0] addr, int unsigned to, int keep,
               inout bit have_data, inout logic [LINE_W-1:0] data);
    ideal_line line;
    bit        ok;
    line = line_of(addr);
    forever begin
      bit again;
      again = 0;
      for (int o = 0; o < NUM_SOCKETS && !again; o++) begin
        if (o != int'(to) && line.tokens[o] > 0) begin
          bit owner;
          int count;
          owner = line.owner == o;
          if (o == int'(home_of(addr))) begin
            logic [LINE_W-1:0] read_data;
            home_read(addr, 1, read_data);
            if (owner) begin
              data      = read_data;
              have_data = 1;
            end
          end else begin
            bit got;
            got = 0;
            invalidate(o, addr, -1, ok, got, data);
            if (!ok) begin
              again = 1;
              continue;
            end
            have_data |= got;
          end
          count = line.tokens[o];
          if (fault == FAULT_SEVEN_TOKENS && count > 1 && faults_applied == 0) begin
            // The sender keeps one token in the packets but not in the state
            tsy_hdr_t hdr;
            faults_applied++;
            hdr          = header(OP_TOKENS, o, to, addr);
            hdr.cls      = CLS_RSP;
            hdr.tokens   = TOKEN_W'(count - 1);
            hdr.owner    = owner;
            hdr.dirty    = owner && line.dirty;
            hdr.has_data = owner;
            line.tokens[o]  -= count;
            line.tokens[to] += count;
            if (owner) begin
              line.owner = to;
            end
            unicast(hdr, data);
          end else begin
            move_tokens(addr, o, to, count, owner, line.dirty, owner, data, 0);
          end
        end
      end
      if (again) begin
        continue;
      end
      if (to != home_of(addr)) begin
        bit got;
        got = 0;
        invalidate(to, addr, keep, ok, got, data);
        if (!ok) begin
          continue;
        end
        have_data |= got;
      end
      if (line.tokens[to] == NUM_TOKENS) begin
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cluster requests for remote lines
  // ---------------------------------------------------------------------------

  task cluster_request(int unsigned socket, tsy_mreq_t req);
    ideal_line         line;
    logic [LINE_W-1:0] data;
    bit                have_data;
    tsy_mstate_e       state;
    mesh_msg           msg;
    line = line_of(req.addr);
    lock(req.addr, 1);
    transactions++;
    trace(req.addr, $sformatf("bridge %0d request %0d from cluster %0d", socket, req.opcode, req.src));
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      settle(req.addr, s);
    end

    if (req.opcode == MREQ_READ_SHARED) begin
      if (line.owner != int'(socket) || line.responsible[socket] < 0) begin
        request(OP_GETS, socket, req.addr);
      end
      get_shared(req.addr, socket, data);
      if (line.owner == int'(socket) && line.responsible[socket] < 0) begin
        state                    = MST_SO;
        line.responsible[socket] = req.src;
      end else begin
        state = MST_SC;
      end
      line.presence[socket][req.src] = 1;
      ports[socket].send(CH_DAT, dat_flit(BRIDGE_NODE, req.src, req.txn, MDAT_COMP_DATA, state,
                                          state == MST_SO && line.dirty, data));
      wait_answer(socket, req.src, req.txn, ANS_ACK, msg);
    end else begin
      bit present;
      have_data = 0;
      if (line.tokens[socket] < NUM_TOKENS) begin
        request(OP_GETM, socket, req.addr);
      end
      get_all(req.addr, socket, req.src, have_data, data);
      present = req.opcode == MREQ_CLEAN_UNIQUE && line.presence[socket][req.src];
      state                          = line.dirty ? MST_UD : MST_UC;
      line.presence[socket]          = '0;
      line.presence[socket][req.src] = 1;
      line.responsible[socket]       = req.src;
      if (present) begin
        ports[socket].send_out(CH_RSP, rsp_flit(BRIDGE_NODE, req.src, req.txn, MRSP_COMP, state, line.dirty));
        wait_answer(socket, req.src, req.txn, ANS_ACK, msg);
      end else begin
        if (!have_data) begin
          fail(SRC_TB, $sformatf("ideal bridge %0d: unique grant of %h without data", socket, req.addr));
        end
        ports[socket].send(CH_DAT, dat_flit(BRIDGE_NODE, req.src, req.txn, MDAT_COMP_DATA, state,
                                            line.dirty, data));
        wait_answer(socket, req.src, req.txn, ANS_ACK, msg);
      end
    end
    unlock(req.addr);
  endtask

  function void report();
    foreach (lines[addr]) begin
      if (lines[addr].locked || lines[addr].write_pending || lines[addr].home_waiting) begin
        $display("ideal bridge: line %h locked %0d write-pending %0d home waiting %0d owner %0d",
                 addr, lines[addr].locked, lines[addr].write_pending, lines[addr].home_waiting,
                 lines[addr].owner);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Home snoops of local lines
  // ---------------------------------------------------------------------------

  task home_snoop(int unsigned socket, tsy_msnp_t snp);
    ideal_line         line;
    logic [LINE_W-1:0] data;
    bit                have_data;
    line = line_of(snp.addr);
    check(snp.src == HOME_NODE && home_of(snp.addr) == socket &&
          snp.opcode inside {MSNP_HOME_SHARED, MSNP_HOME_UNIQUE}, SRC_TB,
          $sformatf("ideal bridge %0d: snoop %0d of %h from node %0d", socket, snp.opcode, snp.addr, snp.src));

    if (line.write_pending || !try_lock(line)) begin
      line.home_waiting = !line.write_pending;
      home_retries++;
      ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
      return;
    end
    line.home_waiting = 0;
    transactions++;
    trace(snp.addr, $sformatf("bridge %0d home snoop %0d", socket, snp.opcode));
    for (int s = 0; s < NUM_SOCKETS; s++) begin
      settle(snp.addr, s);
    end

    // A write-back settled just now may have left a write pending
    if (line.write_pending) begin
      ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
    end else if (snp.opcode == MSNP_HOME_SHARED) begin
      if (line.owner == int'(socket)) begin
        ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_SNP_RESP,
                                            line.tokens[socket] == NUM_TOKENS ? MST_UC : MST_SC, 0));
      end else begin
        request(OP_GETS, socket, snp.addr);
        get_shared(snp.addr, socket, data);
        if (line.owner == int'(socket) && line.dirty) begin
          write_home(snp.addr, data);
          ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
        end else if (line.write_pending) begin
          ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
        end else if (line.owner == int'(socket)) begin
          ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_SNP_RESP, MST_SC, 0));
        end else begin
          ports[socket].send(CH_DAT, dat_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MDAT_SNP_RESP_DATA,
                                              MST_SC, 0, data));
        end
      end
    end else begin
      if (line.tokens[socket] < NUM_TOKENS) begin
        request(OP_GETM, socket, snp.addr);
      end
      have_data = 0;
      get_all(snp.addr, socket, -1, have_data, data);
      if (line.dirty) begin
        write_home(snp.addr, data);
        ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
      end else if (line.write_pending) begin
        ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_RETRY, MST_I, 0));
      end else begin
        ports[socket].send(CH_RSP, rsp_flit(BRIDGE_NODE, HOME_NODE, snp.txn, MRSP_SNP_RESP, MST_UC, 0));
      end
    end
    unlock(snp.addr);
  endtask

endclass
