// =============================================================================
// scb_evict.svh : token cache evictions and a recall at full size
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned TC_LOW        = 'h2a4;
  localparam int unsigned HF_LOW        = 'h5d8;
  localparam int unsigned TC_EXTRA      = 4;
  localparam int unsigned FILL_WAIT     = 2000;
  localparam int unsigned QUIET_CYCLES  = 200;
  localparam int unsigned QUIET_LIMIT   = 4000;
  localparam int unsigned RECALL_WAIT   = 2000;
  localparam int unsigned LINK_POLLS    = 400;
  localparam int unsigned JOIN_POLLS    = 40;
  localparam int unsigned PEER_PORT     = 0;
  localparam int unsigned HOME_DISTANCE = 3;

  // Line of `home` on this bridge's plane whose eleven low bits are `low`.
  // Bits 14:11 stay clear, so every variant shares the token cache and home
  // filter set at full size. Bits 41:40 bring the plane hash back.
  function automatic logic [LINE_ADDR_W-1:0] set_line(int unsigned home, int unsigned low,
                                                      int unsigned variant); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] addr;
    addr = '0;
    addr[HOME_LSB-LINE_OFFSET_W+:SOCKET_W] = SOCKET_W'(home);
    addr[10:0]     = 11'(low);
    addr[15+:16]   = 16'(variant);
    addr[41:40]    = plane_of(addr) ^ plane_id;
    return addr;
  endfunction

  function automatic int unsigned home_of(logic [LINE_ADDR_W-1:0] addr);
    return int'(addr[HOME_LSB-LINE_OFFSET_W+:SOCKET_W]);
  endfunction

  function automatic logic [LINE_W-1:0] memory_value(logic [LINE_ADDR_W-1:0] addr);
    return {(LINE_W / 64) {addr[31:0] ^ 32'h5a5a_0000, addr[LINE_ADDR_W-1:32] ^ 14'h1234, 18'h0}};
  endfunction

  // Port on which a unicast from `source` reaches this socket: dimension
  // order corrects the highest differing bit last
  function automatic int unsigned arrival_port(int unsigned source);
    int unsigned diff;
    int unsigned port;
    diff = source ^ int'(socket_id);
    port = 0;
    for (int d = 0; d < NUM_PORTS; d++) begin
      if (diff[d]) begin
        port = d;
      end
    end
    return port;
  endfunction

  // ===========================================================================
  // Mesh agents: clusters and the local home
  // ===========================================================================

  tsy_mreq_t   req_seen       [$];
  tsy_msnp_t   snp_seen       [$];
  tsy_mdat_t   dat_seen       [$];
  tsy_mreq_t   mesh_req_out   [$];
  tsy_mrsp_t   mesh_rsp_out   [$];
  tsy_mdat_t   mesh_dat_out   [$];
  int unsigned rx_held        [4];
  bit          mesh_agents_on;
  longint unsigned last_activity;

  // Copies held by the clusters, and the first cluster snoop of each line
  tsy_mstate_e            copy_state [NUM_CLUSTERS][logic [LINE_ADDR_W-1:0]];
  int unsigned            snoop_at   [logic [LINE_ADDR_W-1:0]];
  logic [LINE_ADDR_W-1:0] home_write [int unsigned];
  logic [LINE_W-1:0]      memory     [logic [LINE_ADDR_W-1:0]];
  int unsigned            home_reads;
  tsy_mdat_t              grants     [$];

  // Credits the bridge holds back for its receive channels, and its flits
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rx_held[ch]) rx_held[ch] = 0;
    end else begin
      rx_held[0] += mesh_rx_req_crd === 1'b1;
      rx_held[1] += mesh_rx_rsp_crd === 1'b1;
      rx_held[2] += mesh_rx_snp_crd === 1'b1;
      rx_held[3] += mesh_rx_dat_crd === 1'b1;
      if (mesh_tx_req_valid === 1'b1) begin
        req_seen.push_back(mesh_tx_req_flit);
      end
      if (mesh_tx_snp_valid === 1'b1) begin
        snp_seen.push_back(mesh_tx_snp_flit);
      end
      if (mesh_tx_dat_valid === 1'b1) begin
        dat_seen.push_back(mesh_tx_dat_flit);
      end
      if (mesh_tx_req_valid === 1'b1 || mesh_tx_snp_valid === 1'b1 || mesh_tx_dat_valid === 1'b1 ||
          mesh_tx_rsp_valid === 1'b1) begin
        last_activity = cycle;
      end
    end
  end

  // One flit a channel a cycle, each on a credit the bridge has returned
  always @(negedge clk) begin
    if (mesh_agents_on) begin
      mesh_rx_req_valid = 1'b0;
      mesh_rx_rsp_valid = 1'b0;
      mesh_rx_dat_valid = 1'b0;
      if (mesh_req_out.size() != 0 && rx_held[0] != 0) begin
        mesh_rx_req_valid = 1'b1;
        mesh_rx_req_flit  = mesh_req_out.pop_front();
        rx_held[0]--;
        last_activity = cycle;
      end
      if (mesh_rsp_out.size() != 0 && rx_held[1] != 0) begin
        mesh_rx_rsp_valid = 1'b1;
        mesh_rx_rsp_flit  = mesh_rsp_out.pop_front();
        rx_held[1]--;
        last_activity = cycle;
      end
      if (mesh_dat_out.size() != 0 && rx_held[3] != 0) begin
        mesh_rx_dat_valid = 1'b1;
        mesh_rx_dat_flit  = mesh_dat_out.pop_front();
        rx_held[3]--;
        last_activity = cycle;
      end
    end
  end

  function automatic tsy_mrsp_t mesh_rsp(int unsigned src, int unsigned tgt, logic [TXN_ID_W-1:0] txn,
                                         tsy_mrsp_op_e opcode, tsy_mstate_e state);
    tsy_mrsp_t rsp;
    rsp        = '0;
    rsp.src    = NODE_ID_W'(src);
    rsp.tgt    = NODE_ID_W'(tgt);
    rsp.txn    = txn;
    rsp.opcode = opcode;
    rsp.state  = state;
    return rsp;
  endfunction

  function automatic logic [LINE_W-1:0] line_value(logic [LINE_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : memory_value(addr);
  endfunction

  // Clusters answer snoops at once, since each access is made at the grant.
  // The local home serves the bridge's reads and writes.
  function automatic void serve_mesh();
    tsy_msnp_t   snp;
    tsy_mdat_t   dat;
    tsy_mreq_t   req;
    tsy_mrsp_t   rsp;
    tsy_mstate_e state;
    while (snp_seen.size() != 0) begin
      snp = snp_seen.pop_front();
      expect_eq($sformatf("snoop of %h: source", snp.addr), snp.src, BRIDGE_NODE);
      checks++;
      if (snp.tgt >= NUM_CLUSTERS) begin
        fail($sformatf("snoop of %h sent to node %0d", snp.addr, snp.tgt));
        continue;
      end
      if (!snoop_at.exists(snp.addr)) begin
        snoop_at[snp.addr] = cycle;
      end
      state = copy_state[snp.tgt].exists(snp.addr) ? copy_state[snp.tgt][snp.addr] : MST_I;
      if (state inside {MST_SO, MST_UC, MST_UD}) begin
        dat        = '0;
        dat.src    = NODE_ID_W'(snp.tgt);
        dat.tgt    = BRIDGE_NODE;
        dat.txn    = snp.txn;
        dat.opcode = MDAT_SNP_RESP_DATA;
        dat.state  = snp.opcode == MSNP_SHARED ? MST_SO : MST_I;
        dat.data   = line_value(snp.addr);
        mesh_dat_out.push_back(dat);
      end else begin
        mesh_rsp_out.push_back(mesh_rsp(snp.tgt, BRIDGE_NODE, snp.txn, MRSP_SNP_RESP,
                                        snp.opcode == MSNP_SHARED ? state : MST_I));
      end
      if (snp.opcode != MSNP_SHARED) begin
        copy_state[snp.tgt].delete(snp.addr);
      end
    end

    while (req_seen.size() != 0) begin
      req = req_seen.pop_front();
      expect_eq($sformatf("bridge request %0d for %h: target", req.opcode, req.addr), req.tgt, HOME_NODE);
      case (req.opcode)
        MREQ_READ_SHARED, MREQ_READ_UNIQUE: begin
          home_reads++;
          dat        = '0;
          dat.src    = HOME_NODE;
          dat.tgt    = BRIDGE_NODE;
          dat.txn    = req.txn;
          dat.opcode = MDAT_COMP_DATA;
          dat.state  = req.opcode == MREQ_READ_SHARED ? MST_SC : MST_UC;
          dat.data   = line_value(req.addr);
          mesh_dat_out.push_back(dat);
        end
        MREQ_WRITE_LINE: home_write[req.txn] = req.addr;
        default: fail($sformatf("bridge request opcode %0d for %h at the local home", req.opcode, req.addr));
      endcase
    end

    while (dat_seen.size() != 0) begin
      dat = dat_seen.pop_front();
      if (dat.opcode == MDAT_WRITE_DATA && dat.tgt == HOME_NODE) begin
        checks++;
        if (!home_write.exists(dat.txn)) begin
          fail($sformatf("write data of txn %0d without its MREQ_WRITE_LINE", dat.txn));
          continue;
        end
        memory[home_write[dat.txn]] = dat.data;
        home_write.delete(dat.txn);
        mesh_rsp_out.push_back(mesh_rsp(HOME_NODE, BRIDGE_NODE, dat.txn, MRSP_WRITE_ACK, MST_I));
      end else if (dat.opcode == MDAT_COMP_DATA && dat.tgt < NUM_CLUSTERS) begin
        grants.push_back(dat);
        mesh_rsp_out.push_back(mesh_rsp(dat.tgt, BRIDGE_NODE, dat.txn, MRSP_COMP_ACK, MST_I));
      end else begin
        fail($sformatf("data flit opcode %0d to node %0d", dat.opcode, dat.tgt));
      end
    end

    while (rsp_seen.size() != 0) begin
      rsp = rsp_seen.pop_front();
      if (rsp.tgt < NUM_CLUSTERS) begin
        fail($sformatf("response opcode %0d to cluster %0d txn %0d", rsp.opcode, rsp.tgt, rsp.txn));
      end
    end
  endfunction

  // A cluster read of a remote line, answered with the home's data
  task automatic cluster_read(int unsigned cluster, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    tsy_mreq_t   req;
    tsy_mdat_t   grant;
    int unsigned waited;
    bit          found;
    req        = '0;
    req.src    = NODE_ID_W'(cluster);
    req.tgt    = BRIDGE_NODE;
    req.txn    = TXN_ID_W'(cluster);
    req.opcode = MREQ_READ_SHARED;
    req.addr   = addr;
    mesh_req_out.push_back(req);
    found  = 0;
    waited = 0;
    while (!found && waited < FILL_WAIT) begin
      @(posedge clk);
      waited++;
      foreach (grants[i]) begin
        if (grants[i].tgt == NODE_ID_W'(cluster) && grants[i].txn == req.txn) begin
          grant = grants[i];
          grants.delete(i);
          found = 1;
          break;
        end
      end
    end
    checks++;
    if (!found) begin
      fail($sformatf("cluster %0d: read of %h not answered within %0d cycles", cluster, addr, FILL_WAIT));
      return;
    end
    expect_eq($sformatf("cluster %0d read of %h: data", cluster, addr), grant.data == line_value(addr), 1);
    expect_eq($sformatf("cluster %0d read of %h: state", cluster, addr), grant.state, MST_SC);
    copy_state[cluster][addr] = grant.state;
  endtask

  // ===========================================================================
  // The other sockets
  // ===========================================================================

  // Tokens of this bridge's lines held by the requester socket, and of the
  // remote lines held by their homes
  int unsigned            away      [logic [LINE_ADDR_W-1:0]];
  int unsigned            home_held [logic [LINE_ADDR_W-1:0]];
  int unsigned            answered  [logic [LINE_ADDR_W-1:0]];
  logic [LINE_ADDR_W-1:0] evicted   [$];
  logic [LINE_ADDR_W-1:0] recalled  [$];
  int unsigned            recall_end [logic [LINE_ADDR_W-1:0]];

  function automatic tsy_pkt_t tokens_packet(int unsigned src, logic [LINE_ADDR_W-1:0] addr,
                                             int unsigned tokens, bit with_data, logic [TAG_W-1:0] tag);
    tsy_pkt_t pkt;
    pkt              = '0;
    pkt.hdr.cls      = CLS_RSP;
    pkt.hdr.opcode   = OP_TOKENS;
    pkt.hdr.src      = SOCKET_W'(src);
    pkt.hdr.dst      = socket_id;
    pkt.hdr.tag      = tag;
    pkt.hdr.addr     = addr;
    pkt.hdr.tokens   = TOKEN_W'(tokens);
    pkt.hdr.has_data = with_data;
    if (with_data) begin
      pkt.data = line_value(addr);
    end
    return pkt;
  endfunction

  function automatic void send_packet(int unsigned src, tsy_pkt_t pkt);
    scb_peer_pkg::to_bridge[arrival_port(src)].push_back(pkt);
    last_activity = cycle;
  endfunction

  // Broadcasts leave on every port, so each is taken from one port only.
  // Copies of the requester's own broadcast, forwarded by the bridge, are
  // left alone.
  function automatic void serve_links();
    tsy_pkt_t    pkt;
    tsy_hdr_t    hdr;
    int unsigned home;
    int unsigned requester;
    requester = int'(socket_id) ^ (1 << PEER_PORT);
    for (int d = 0; d < NUM_PORTS; d++) begin
      while (scb_peer_pkg::from_bridge[d].size() != 0) begin
        pkt = scb_peer_pkg::from_bridge[d].pop_front();
        hdr = pkt.hdr;
        last_activity = cycle;
        if (hdr.src != socket_id || (hdr.bcast && d != PEER_PORT)) begin
          continue;
        end
        home = home_of(hdr.addr);
        case ({hdr.cls, hdr.opcode})
          // The home answers a read with the data and one of its tokens
          {CLS_REQ, OP_GETS}: begin
            checks++;
            if (home == int'(socket_id) || !home_held.exists(hdr.addr) || home_held[hdr.addr] < 2) begin
              fail($sformatf("read of %h broadcast with the tokens at home %0d", hdr.addr, home));
              continue;
            end
            home_held[hdr.addr]--;
            send_packet(home, tokens_packet(home, hdr.addr, 1, 1'b1, hdr.tag));
          end

          // Evicted tokens go home after the clusters' copies were snooped
          {CLS_WB, OP_TOKENS}: begin
            expect_eq($sformatf("eviction of %h: destination", hdr.addr), hdr.dst, home);
            expect_eq($sformatf("eviction of %h: tokens, owner and data", hdr.addr),
                      {hdr.tokens, hdr.owner, hdr.has_data}, {TOKEN_W'(1), 2'b00});
            expect_eq($sformatf("eviction of %h: cluster snooped first", hdr.addr), snoop_at.exists(hdr.addr), 1);
            if (home_held.exists(hdr.addr)) begin
              home_held[hdr.addr] += hdr.tokens;
            end
            evicted.push_back(hdr.addr);
          end

          // The home grants the requester one token with the data
          {CLS_RSP, OP_TOKENS}: begin
            expect_eq($sformatf("answer for %h: destination", hdr.addr), hdr.dst, requester);
            expect_eq($sformatf("answer for %h: tokens, owner and data", hdr.addr),
                      {hdr.tokens, hdr.owner, hdr.has_data}, {TOKEN_W'(1), 2'b01});
            expect_eq($sformatf("answer for %h: line", hdr.addr), pkt.data == line_value(hdr.addr), 1);
            away[hdr.addr]     = (away.exists(hdr.addr) ? away[hdr.addr] : 0) + hdr.tokens;
            answered[hdr.addr] = cycle;
          end

          // A recall is a persistent write, which the holder answers with
          // every token it has
          {CLS_PER, OP_PACT}: begin
            expect_eq($sformatf("OP_PACT of %h: a write of the home", hdr.addr), {hdr.pwrite, home == socket_id},
                      2'b11);
            checks++;
            if (!away.exists(hdr.addr) || away[hdr.addr] == 0) begin
              fail($sformatf("recall of %h, whose tokens are all home", hdr.addr));
              continue;
            end
            recalled.push_back(hdr.addr);
            send_packet(requester, tokens_packet(requester, hdr.addr, away[hdr.addr], 1'b0, '0));
            away[hdr.addr] = 0;
          end

          {CLS_PER, OP_PDEACT}: begin
            expect_eq($sformatf("OP_PDEACT of %h: tokens away", hdr.addr), away.exists(hdr.addr) ? away[hdr.addr] : 0, 0);
            recall_end[hdr.addr] = cycle;
          end

          default: fail($sformatf("packet class %0d opcode %0d for %h from the bridge", hdr.cls, hdr.opcode, hdr.addr));
        endcase
      end
    end
    while (scb_peer_pkg::problems.size() != 0) begin
      fail(scb_peer_pkg::problems.pop_front());
    end
  endfunction

  // A read from the requester socket, broadcast as it would arrive
  function automatic void remote_read(logic [LINE_ADDR_W-1:0] addr, int unsigned tag); /*verilator no_inline_task*/
    tsy_pkt_t pkt;
    pkt            = '0;
    pkt.hdr.cls    = CLS_REQ;
    pkt.hdr.lane   = lane_of(addr);
    pkt.hdr.opcode = OP_GETS;
    pkt.hdr.src    = socket_id ^ SOCKET_W'(1 << PEER_PORT);
    pkt.hdr.bcast  = 1'b1;
    pkt.hdr.tag    = TAG_W'(tag);
    pkt.hdr.addr   = addr;
    scb_peer_pkg::to_bridge[PEER_PORT].push_back(pkt);
    last_activity = cycle;
  endfunction

  always @(negedge clk) begin
    if (mesh_agents_on && test_name == "evict") begin
      serve_mesh();
      serve_links();
    end
  end

  // ===========================================================================
  // Software
  // ===========================================================================

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data); /*verilator no_inline_task*/
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = '1;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      @(posedge clk);
    end
    expect_eq($sformatf("pslverr on the write of %h", addr), pslverr, 1'b0);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data); /*verilator no_inline_task*/
    logic error;
    apb_read(addr, data, error);
    expect_eq($sformatf("pslverr on the read of %h", addr), error, 1'b0);
  endtask

  task automatic set_bits(input logic [11:0] addr, input logic [31:0] mask); /*verilator no_inline_task*/
    logic [31:0] value;
    reg_read(addr, value);
    apb_write(addr, value | mask);
  endtask

  // Counters on, link enable and request on every port, link up once
  // acknowledged, then the domain join
  task automatic bring_up(); /*verilator no_inline_task*/
    logic [31:0] status;
    int unsigned polls;
    bit          done [NUM_PORTS];
    apb_write(12'(hdr("CNT_CTL_OFFSET")), 1);
    for (int d = 0; d < NUM_PORTS; d++) begin
      set_bits(12'(hdr("LINK_CTL_OFFSET", d)), hdr("LINK_CTL_LINK_EN_MASK"));
      done[d] = 0;
    end
    for (int d = 0; d < NUM_PORTS; d++) begin
      set_bits(12'(hdr("LINK_CTL_OFFSET", d)), hdr("LINK_CTL_LINK_REQ_MASK"));
    end
    polls = 0;
    while (!(done[0] && done[1] && done[2]) && polls < LINK_POLLS) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (!done[d]) begin
          reg_read(12'(hdr("LINK_STATUS_OFFSET", d)), status);
          if ((status & hdr("LINK_STATUS_LINK_ACK_MASK")) != 0 &&
              (status & hdr("LINK_STATUS_LINK_DOWN_MASK")) == 0) begin
            set_bits(12'(hdr("LINK_CTL_OFFSET", d)), hdr("LINK_CTL_LINK_UP_MASK"));
            done[d] = 1;
          end
        end
      end
      polls++;
    end
    expect_eq("links acknowledged", done[0] && done[1] && done[2], 1);
    set_bits(12'(hdr("DOMAIN_CTL_OFFSET")), hdr("DOMAIN_CTL_JOIN_REQ_MASK"));
    polls = 0;
    do begin
      reg_read(12'(hdr("DOMAIN_STATUS_OFFSET")), status);
      polls++;
    end while ((status & hdr("DOMAIN_STATUS_JOIN_ACK_MASK")) == 0 && polls < JOIN_POLLS);
    expect_eq("JOIN_ACK", (status & hdr("DOMAIN_STATUS_JOIN_ACK_MASK")) != 0, 1);
    $display("cycle %0d: links up and domain joined", cycle);
  endtask

  // No flit on the mesh or the links for QUIET_CYCLES
  task automatic wait_quiet(string phase); /*verilator no_inline_task*/
    int unsigned start;
    start = cycle;
    while (cycle - last_activity < QUIET_CYCLES && cycle - start < QUIET_LIMIT) begin
      @(posedge clk);
    end
    expect_eq($sformatf("%s: quiet within %0d cycles", phase, QUIET_LIMIT), cycle - last_activity >= QUIET_CYCLES,
              1);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task automatic run_evict(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] tc_lines [$];
    logic [LINE_ADDR_W-1:0] hf_lines [$];
    logic [LINE_ADDR_W-1:0] extra;
    logic [31:0]            value;
    int unsigned            home;
    int unsigned            held;
    int unsigned            waited;
    int unsigned            way_limit;

    mesh_agents_on = 1;
    last_activity  = cycle;
    home_reads     = 0;
    bring_up();
    reg_read(12'(hdr("TC_WAY_LIMIT_OFFSET")), value);
    expect_eq("TC_WAY_LIMIT", value, TC_WAY_LIMIT_RST);
    way_limit = value;

    // Token cache: the clusters read the way limit and four more lines of
    // one set, one after another
    home = int'(socket_id) ^ HOME_DISTANCE;
    for (int i = 0; i < int'(way_limit + TC_EXTRA); i++) begin
      tc_lines.push_back(set_line(home, TC_LOW, 'h40 + i));
      home_held[tc_lines[i]] = NUM_TOKENS;
    end
    foreach (tc_lines[i]) begin
      cluster_read(i, tc_lines[i]);
    end
    wait_quiet("token cache fills");
    held = 0;
    foreach (tc_lines[i]) begin
      held += home_held[tc_lines[i]] < NUM_TOKENS;
    end
    $display("cycle %0d: %0d evictions, %0d lines of the set held, %0d ways", cycle, evicted.size(), held,
             way_limit);
    expect_eq("lines of the token cache set held at the way limit", held <= way_limit, 1);
    expect_eq("evictions", evicted.size() >= TC_EXTRA, 1);
    foreach (evicted[i]) begin
      checks++;
      if (!(evicted[i] inside {tc_lines})) begin
        fail($sformatf("eviction of %h, which is not a line of the set", evicted[i]));
      end
    end

    // Home filter: the neighbor reads sixteen of this socket's lines of one
    // set, and a seventeenth finds the set full
    for (int i = 0; i <= int'(HF_WAYS); i++) begin
      hf_lines.push_back(set_line(socket_id, HF_LOW, 'h80 + i));
    end
    for (int i = 0; i < int'(HF_WAYS); i++) begin
      remote_read(hf_lines[i], i);
      waited = 0;
      while (!answered.exists(hf_lines[i]) && waited < FILL_WAIT) begin
        @(posedge clk);
        waited++;
      end
      expect_eq($sformatf("read of local line %h answered", hf_lines[i]), answered.exists(hf_lines[i]), 1);
    end
    extra = hf_lines[HF_WAYS];
    remote_read(extra, HF_WAYS);
    waited = 0;
    while (recall_end.size() == 0 && waited < RECALL_WAIT) begin
      @(posedge clk);
      waited++;
    end
    $display("cycle %0d: %0d recalls started, %0d ended, the read of the full set %s", cycle, recalled.size(),
             recall_end.size(), answered.exists(extra) ? "answered" : "ignored");
    expect_eq("a recall started and ended", recall_end.size() > 0, 1);
    expect_eq("read of the full set ignored", answered.exists(extra), 0);
    foreach (recalled[i]) begin
      checks++;
      if (!(recalled[i] inside {hf_lines})) begin
        fail($sformatf("recall of %h, which is not a line of the set", recalled[i]));
      end
    end

    // The requester sends its read again and takes the freed way
    remote_read(extra, HF_WAYS + 1);
    waited = 0;
    while (!answered.exists(extra) && waited < FILL_WAIT) begin
      @(posedge clk);
      waited++;
    end
    expect_eq("read of the full set answered once a way was freed", answered.exists(extra), 1);
    wait_quiet("recall");
    reg_read(12'(hdr("CNT_RECALLS_OFFSET")), value);
    expect_eq("CNT_RECALLS", value, recall_end.size());
    expect_eq("local home reads", home_reads, HF_WAYS + 1);
    mesh_agents_on = 0;
  endtask
