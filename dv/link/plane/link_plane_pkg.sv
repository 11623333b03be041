// =============================================================================
// link_plane_pkg.sv : plane reference model, scoreboard and flit parser
// =============================================================================

package link_plane_pkg;

  import tsy_pkg::*;

  // ===========================================================================
  // Plane geometry and shared counters
  // ===========================================================================

  localparam int unsigned NUM_LINKS  = NUM_SOCKETS * NUM_PORTS;
  localparam int unsigned ID_LSB     = 23;
  localparam int unsigned ID_W       = LINE_ADDR_W - ID_LSB;

  typedef bit [NUM_LINKS-1:0]   link_mask_t;
  typedef bit [NUM_SOCKETS-1:0] socket_mask_t;

  // Faults a link model applies to the next flit that allows them
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_DATA = 1;
  localparam int unsigned FAULT_HDR  = 2;
  localparam int unsigned FAULT_CNTL = 3;
  localparam int unsigned FAULT_END  = 4;
  localparam int unsigned FAULT_VALID = 5;

  int unsigned     error_count;
  int unsigned     check_count;
  longint unsigned cycle;

  // Per directed link, from the monitors and the agents' counters
  longint unsigned link_flits     [NUM_LINKS];
  longint unsigned link_bytes     [NUM_LINKS];
  longint unsigned link_control   [NUM_LINKS];
  longint unsigned link_class     [NUM_LINKS][NUM_CLS];
  longint unsigned stat_flits     [NUM_LINKS];
  longint unsigned stat_bytes     [NUM_LINKS];

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    error_count++;
  endfunction

  function automatic void passed_check();
    check_count++;
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // One xorshift generator seeded from +seed, so every process draws from the
  // same reproducible stream in both simulators.
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ ({32'd0, seed} << 20) ^ {32'd0, seed};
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
  // Routing rules
  // ===========================================================================

  function automatic int unsigned link_index(int unsigned socket, int unsigned port);
    return socket * NUM_PORTS + port;
  endfunction

  function automatic int unsigned link_source(int unsigned link);
    return link / NUM_PORTS;
  endfunction

  function automatic int unsigned link_port(int unsigned link);
    return link % NUM_PORTS;
  endfunction

  function automatic int unsigned link_sink(int unsigned link);
    return link_source(link) ^ (1 << link_port(link));
  endfunction

  // Dimension taken at step i: lane rotation for requests, 0, 1, 2 otherwise
  function automatic int unsigned dim_at(tsy_hdr_t hdr, int unsigned step);
    if (hdr.cls == CLS_REQ) begin
      return (int'(lane_of(hdr.addr)) + step) % NUM_PORTS;
    end
    return step;
  endfunction

  function automatic link_mask_t path_links(tsy_hdr_t hdr, int unsigned src, int unsigned dst);
    link_mask_t  mask;
    int unsigned node;
    int unsigned dim;
    mask = '0;
    node = src;
    for (int unsigned step = 0; step < NUM_PORTS; step++) begin
      dim = dim_at(hdr, step);
      if (((src ^ dst) >> dim) & 1) begin
        mask[link_index(node, dim)] = 1'b1;
        node ^= (1 << dim);
      end
    end
    return mask;
  endfunction

  function automatic socket_mask_t destinations(tsy_hdr_t hdr, int unsigned src);
    socket_mask_t mask;
    mask = '0;
    if (hdr.bcast) begin
      mask = '1;
      mask[src] = 1'b0;
    end else begin
      mask[hdr.dst] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int unsigned packet_id(tsy_hdr_t hdr);
    return int'(hdr.addr[LINE_ADDR_W-1:ID_LSB]);
  endfunction

  // Odd parity of each byte of the 18-bit CXSCNTL
  function automatic logic [CXS_CNTLCHK_W-1:0] cntl_parity(logic [CXS_CNTL_W-1:0] cntl);
    logic [23:0] wide;
    wide = {6'd0, cntl};
    return {~^wide[23:16], ~^wide[15:8], ~^wide[7:0]};
  endfunction

  // ===========================================================================
  // Class credits of a test peer
  // ===========================================================================

  // Credits of a receive buffer out of reset, as its OP_LC_UP announces them
  function automatic tsy_crd_init_t reset_credits();
    tsy_crd_init_t init;
    init                  = '0;
    init.hdr_rsv[CQ_REQ0] = 4'(RXB_HDR_RSV_REQ);
    init.hdr_rsv[CQ_REQ1] = 4'(RXB_HDR_RSV_REQ);
    init.hdr_rsv[CQ_REQ2] = 4'(RXB_HDR_RSV_REQ);
    init.hdr_rsv[CQ_PER]  = 4'(RXB_HDR_RSV_PER);
    init.hdr_rsv[CQ_RSP]  = 4'(RXB_HDR_RSV_RSP);
    init.hdr_rsv[CQ_WB]   = 4'(RXB_HDR_RSV_WB);
    init.hdr_shared       = 8'(RXB_HDR_SHARED);
    init.data_rsv[DQ_RSP] = 4'(RXB_DATA_RSV_RSP);
    init.data_rsv[DQ_WB]  = 4'(RXB_DATA_RSV_WB);
    init.data_shared      = 6'(RXB_DATA_SHARED);
    return init;
  endfunction

  // Credits a peer owes for the packets it has stored, returned in the
  // credit fields of the headers it sends
  class owed_credits;
    int unsigned hdr_slots  [NUM_CQ];
    int unsigned bank_slots [RXB_HDR_BANKS];
    int unsigned data_slots [NUM_DQ];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (hdr_slots[q]) hdr_slots[q] = 0;
      foreach (bank_slots[b]) bank_slots[b] = 0;
      foreach (data_slots[q]) data_slots[q] = 0;
    endfunction

    // A link-control packet owes nothing
    function void owe(tsy_pkt_t pkt);
      if (pkt.hdr.cls == CLS_LINK) begin
        return;
      end
      hdr_slots[cq_of(pkt.hdr.cls, pkt.hdr.lane)]++;
      bank_slots[pkt.hdr.bank]++;
      if (pkt.hdr.has_data) begin
        data_slots[pkt.hdr.cls == CLS_RSP ? DQ_RSP : DQ_WB]++;
      end
    endfunction

    function bit any();
      foreach (hdr_slots[q]) if (hdr_slots[q] != 0) return 1'b1;
      foreach (bank_slots[b]) if (bank_slots[b] != 0) return 1'b1;
      foreach (data_slots[q]) if (data_slots[q] != 0) return 1'b1;
      return 1'b0;
    endfunction

    // The header with as many owed credits as its return fields hold
    function tsy_hdr_t returned(tsy_hdr_t packet_hdr);
      tsy_hdr_t hdr;
      hdr = packet_hdr;
      for (int q = 0; q < NUM_CQ; q++) begin
        hdr.crd.hdr[q] = CRD_RTN_W'(take(hdr_slots[q]));
      end
      for (int b = 0; b < RXB_HDR_BANKS; b++) begin
        hdr.crd.bank[b] = CRD_RTN_W'(take(bank_slots[b]));
      end
      for (int q = 0; q < NUM_DQ; q++) begin
        hdr.crd.data[q] = CRD_RTN_W'(take(data_slots[q]));
      end
      return hdr;
    endfunction

    local function int unsigned take(inout int unsigned owed);
      int unsigned amount;
      amount = owed > CRD_RTN_MAX ? CRD_RTN_MAX : owed;
      owed -= amount;
      return amount;
    endfunction
  endclass

  // ===========================================================================
  // Flit parser
  // ===========================================================================

  // Splits flits of one link into chunks and packets, carrying a packet that
  // straddles flits, and notes every layout rule the flit breaks.
  class flit_parser;
    int unsigned       line_left;
    int unsigned       line_index;
    tsy_hdr_t          open_hdr;
    logic [LINE_W-1:0] open_line;

    bit                role_hdr   [CHUNKS_PER_FLIT];
    bit                role_line  [CHUNKS_PER_FLIT];
    tsy_hdr_t          owner      [CHUNKS_PER_FLIT];
    int                end_slot   [CHUNKS_PER_FLIT];
    int unsigned       packet_chunks;
    tsy_pkt_t          done_q[$];
    string             problems[$];

    function new();
      clear();
    endfunction

    function void clear();
      line_left  = 0;
      line_index = 0;
      open_hdr   = '0;
      open_line  = '0;
    endfunction

    function void feed(logic [FLIT_W-1:0] data, tsy_cxs_cntl_t cntl);
      bit               start_at [CHUNKS_PER_FLIT];
      int unsigned      ends_seen;
      logic [3:0]       end_ptr  [MAX_PKT_PER_FLIT];
      logic [HDR_W-1:0] chunk;
      bit               finished;
      tsy_pkt_t         pkt;

      end_ptr[0] = cntl.end0_ptr;
      end_ptr[1] = cntl.end1_ptr;
      for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
        start_at[i] = 1'b0;
      end
      if (cntl.start[0]) begin
        start_at[cntl.start0_ptr] = 1'b1;
      end
      if (cntl.start[1]) begin
        if (cntl.start1_ptr == cntl.start0_ptr) begin
          problems.push_back($sformatf("two starts at chunk %0d", cntl.start0_ptr));
        end
        start_at[cntl.start1_ptr] = 1'b1;
      end

      ends_seen     = 0;
      packet_chunks = 0;
      for (int i = 0; i < CHUNKS_PER_FLIT; i++) begin
        role_hdr[i]  = 1'b0;
        role_line[i] = 1'b0;
        end_slot[i]  = -1;
        owner[i]     = '0;
        chunk        = data[i*HDR_W +: HDR_W];
        finished     = 1'b0;

        if (line_left != 0) begin
          if (start_at[i]) begin
            problems.push_back($sformatf("start at chunk %0d inside a packet", i));
          end
          role_line[i] = 1'b1;
          owner[i]     = open_hdr;
          open_line[line_index*HDR_W +: HDR_W] = chunk;
          line_index++;
          line_left--;
          packet_chunks++;
          finished = (line_left == 0);
        end else if (start_at[i]) begin
          role_hdr[i] = 1'b1;
          open_hdr    = tsy_hdr_t'(chunk);
          owner[i]    = open_hdr;
          open_line   = '0;
          line_index  = 0;
          line_left   = open_hdr.has_data ? 4 : 0;
          packet_chunks++;
          finished    = !open_hdr.has_data;
        end else if (chunk != '0) begin
          problems.push_back($sformatf("idle chunk %0d is not zero", i));
        end

        if (finished) begin
          pkt       = '0;
          pkt.hdr   = open_hdr;
          pkt.data  = open_line;
          if (ends_seen < MAX_PKT_PER_FLIT) begin
            end_slot[i]   = ends_seen;
            pkt.end_error = cntl.end_error[ends_seen];
            if (!cntl.end_[ends_seen]) begin
              problems.push_back($sformatf("packet ends at chunk %0d without END[%0d]", i, ends_seen));
            end else if (end_ptr[ends_seen] != 4'(i * 4 + 3)) begin
              problems.push_back($sformatf("END%0dPTR %0d, packet ends at word %0d",
                                           ends_seen, end_ptr[ends_seen], i * 4 + 3));
            end
          end else begin
            problems.push_back("more than two packet ends in one flit");
          end
          ends_seen++;
          done_q.push_back(pkt);
        end
      end

      if (ends_seen < MAX_PKT_PER_FLIT && cntl.end_[ends_seen]) begin
        problems.push_back($sformatf("END[%0d] set, but only %0d packets end in the flit",
                                     ends_seen, ends_seen));
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class pkt_record;
    int unsigned     id;
    int unsigned     src;
    int unsigned     seq;
    longint unsigned inject_cycle;
    tsy_pkt_t        pkt;
    socket_mask_t    dst_mask;
    socket_mask_t    got_mask;
    socket_mask_t    excused_mask;
    link_mask_t      link_mask;
    link_mask_t      seen_mask;
    bit              disturbed;
    bit              poison_expected;
    longint unsigned depart [NUM_LINKS];
  endclass

  class plane_scoreboard;
    pkt_record   by_id [int unsigned];
    int unsigned next_id;
    int unsigned per_seq      [NUM_SOCKETS];
    int          last_per_seq [NUM_SOCKETS][NUM_SOCKETS];
    int unsigned pending;
    int unsigned injected_count;
    int unsigned delivered_count;
    int unsigned delivered_class [NUM_CLS];
    int unsigned excused_marked;
    int unsigned poison_count;
    int unsigned end_error_count [NUM_LINKS];
    int unsigned data_flip_count [NUM_LINKS];

    // Links whose ports are absent: copies routed over them are dropped
    link_mask_t  dead_links;

    function new();
      next_id    = 1;
      pending    = 0;
      dead_links = '0;
      foreach (per_seq[s]) begin
        per_seq[s] = 0;
      end
      foreach (last_per_seq[s, t]) begin
        last_per_seq[s][t] = -1;
      end
      foreach (end_error_count[k]) begin
        end_error_count[k] = 0;
        data_flip_count[k] = 0;
      end
      foreach (delivered_class[c]) begin
        delivered_class[c] = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------

    // Fresh packet of one class; the identity sits in the top address bits,
    // and the bits that pick the request lane are random.
    function tsy_pkt_t make_packet(int unsigned src, tsy_cls_e cls, bit line, int unsigned dst);
      tsy_pkt_t pkt;
      pkt = '0;
      pkt.hdr.cls      = cls;
      pkt.hdr.src      = SOCKET_W'(src);
      pkt.hdr.dst      = SOCKET_W'(dst);
      pkt.hdr.tag      = TAG_W'(rand32());
      pkt.hdr.addr     = {ID_W'(next_id), ID_LSB'({rand32(), rand32()})};
      pkt.hdr.tokens   = TOKEN_W'(rand_range(0, 8));
      pkt.hdr.owner    = rand32() % 2;
      pkt.hdr.dirty    = rand32() % 2;
      pkt.hdr.pslot    = PSLOT_W'(rand32());
      pkt.hdr.pwrite   = rand32() % 2;
      next_id++;
      unique case (cls)
        CLS_REQ: begin
          pkt.hdr.opcode = (rand32() % 2) ? OP_GETM : OP_GETS;
          pkt.hdr.bcast  = 1'b1;
        end
        CLS_PER: begin
          pkt.hdr.opcode = (rand32() % 2) ? OP_PDEACT : OP_PACT;
          pkt.hdr.bcast  = 1'b1;
        end
        default: begin
          pkt.hdr.opcode   = OP_TOKENS;
          pkt.hdr.has_data = line;
          if (line) begin
            for (int w = 0; w < LINE_W / 32; w++) begin
              pkt.data[w*32 +: 32] = rand32();
            end
          end
        end
      endcase
      return pkt;
    endfunction

    // Unicast destination other than the source
    function int unsigned other_socket(int unsigned src);
      return src ^ rand_range(1, NUM_SOCKETS - 1);
    endfunction

    function tsy_pkt_t random_packet(int unsigned src, int unsigned line_percent);
      int unsigned pick;
      tsy_cls_e    cls;
      pick = rand32() % 8;
      cls  = (pick < 2) ? CLS_REQ : (pick < 3) ? CLS_PER : (pick < 6) ? CLS_RSP : CLS_WB;
      return make_packet(src, cls, chance(line_percent), other_socket(src));
    endfunction

    // -------------------------------------------------------------------------
    // Events from the testbench and the monitors
    // -------------------------------------------------------------------------

    function void injected(int unsigned src, int unsigned port, tsy_pkt_t pkt);
      pkt_record rec;
      int unsigned id;
      id = packet_id(pkt.hdr);
      if (int'(pkt.hdr.cls) != port) begin
        fail($sformatf("socket %0d: packet %0d of class %0d injected on port %0d",
                       src, id, pkt.hdr.cls, port));
      end
      if (by_id.exists(id)) begin
        fail($sformatf("socket %0d: packet %0d injected twice", src, id));
        return;
      end
      rec              = new();
      rec.id           = id;
      rec.src          = src;
      rec.inject_cycle = cycle;
      rec.pkt          = pkt;
      if (pkt.hdr.cls == CLS_REQ) begin
        rec.pkt.hdr.lane = lane_of(pkt.hdr.addr);
      end
      rec.dst_mask     = destinations(pkt.hdr, src);
      rec.got_mask     = '0;
      rec.excused_mask = '0;
      rec.link_mask    = '0;
      rec.seen_mask    = '0;
      for (int unsigned t = 0; t < NUM_SOCKETS; t++) begin
        if (rec.dst_mask[t]) begin
          rec.link_mask |= path_links(rec.pkt.hdr, src, t);
        end
      end
      if (pkt.hdr.cls == CLS_PER) begin
        rec.seq = per_seq[src];
        per_seq[src]++;
      end
      by_id[id] = rec;
      pending += $countones(rec.dst_mask);
      injected_count++;
      if ((rec.link_mask & dead_links) != '0) begin
        for (int unsigned k = 0; k < NUM_LINKS; k++) begin
          if (dead_links[k]) begin
            excuse(rec, beyond(rec, k));
          end
        end
        rec.disturbed = 1'b1;
      end
    endfunction

    function void saw_on_link(int unsigned link, tsy_hdr_t hdr);
      pkt_record   rec;
      int unsigned id;
      if (hdr.cls == CLS_LINK) begin
        return;
      end
      id = packet_id(hdr);
      if (!by_id.exists(id)) begin
        fail($sformatf("link %0d->%0d: unknown packet %0d (class %0d)",
                       link_source(link), link_sink(link), id, hdr.cls));
        return;
      end
      rec = by_id[id];
      if (!rec.link_mask[link]) begin
        fail($sformatf("link %0d->%0d port %0d: packet %0d from %0d (class %0d, bcast %0b, dst %0d) is off its route",
                       link_source(link), link_sink(link), link_port(link), id, rec.src,
                       hdr.cls, hdr.bcast, hdr.dst));
      end else if (rec.seen_mask[link] && !rec.disturbed) begin
        fail($sformatf("link %0d->%0d: packet %0d crossed twice",
                       link_source(link), link_sink(link), id));
      end else begin
        passed_check();
      end
      if (!rec.seen_mask[link]) begin
        rec.depart[link] = cycle;
      end
      rec.seen_mask[link] = 1'b1;
    endfunction

    function void delivered(int unsigned socket, int unsigned queue, tsy_pkt_t pkt);
      pkt_record   rec;
      int unsigned id;
      tsy_hdr_t    want;
      tsy_hdr_t    seen;
      id = packet_id(pkt.hdr);
      if (!by_id.exists(id)) begin
        fail($sformatf("socket %0d: delivered unknown packet %0d (class %0d)", socket, id, pkt.hdr.cls));
        return;
      end
      rec = by_id[id];
      if (int'(cq_of(pkt.hdr.cls, pkt.hdr.lane)) != queue) begin
        fail($sformatf("socket %0d: packet %0d of class %0d lane %0d delivered on sink %0d",
                       socket, id, pkt.hdr.cls, pkt.hdr.lane, queue));
      end
      if (!rec.dst_mask[socket]) begin
        fail($sformatf("socket %0d: packet %0d from %0d delivered here (dst %0d, bcast %0b)",
                       socket, id, rec.src, rec.pkt.hdr.dst, rec.pkt.hdr.bcast));
        return;
      end
      if (rec.got_mask[socket]) begin
        fail($sformatf("socket %0d: packet %0d from %0d delivered twice", socket, id, rec.src));
        return;
      end
      rec.got_mask[socket] = 1'b1;
      if (!rec.excused_mask[socket]) begin
        pending--;
      end
      delivered_count++;
      delivered_class[pkt.hdr.cls]++;

      // Header fields kept end to end
      want = rec.pkt.hdr;
      seen = pkt.hdr;
      want.crd    = '0;
      want.bank   = seen.bank;
      want.rsvd   = seen.rsvd;
      want.poison = rec.poison_expected;
      if (seen != want) begin
        fail($sformatf("socket %0d: packet %0d from %0d header %h, expected %h",
                       socket, id, rec.src, seen, want));
      end else begin
        passed_check();
      end
      if (pkt.end_error) begin
        fail($sformatf("socket %0d: packet %0d delivered with end_error", socket, id));
      end
      if (want.has_data && !rec.poison_expected) begin
        if (pkt.data != rec.pkt.data) begin
          fail($sformatf("socket %0d: packet %0d from %0d line %h, expected %h",
                         socket, id, rec.src, pkt.data, rec.pkt.data));
        end else begin
          passed_check();
        end
      end
      if (rec.poison_expected && seen.poison) begin
        poison_count++;
      end

      // Persistent order between every pair of sockets
      if (rec.pkt.hdr.cls == CLS_PER) begin
        if (int'(rec.seq) <= last_per_seq[rec.src][socket]) begin
          fail($sformatf("socket %0d: persistent packet %0d (number %0d from %0d) after number %0d",
                         socket, id, rec.seq, rec.src, last_per_seq[rec.src][socket]));
        end else begin
          passed_check();
        end
        last_per_seq[rec.src][socket] = rec.seq;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Faults
    // -------------------------------------------------------------------------

    // Destinations of a packet whose path crosses the link
    function socket_mask_t beyond(pkt_record rec, int unsigned link);
      socket_mask_t mask;
      link_mask_t   path;
      mask = '0;
      for (int unsigned t = 0; t < NUM_SOCKETS; t++) begin
        path = path_links(rec.pkt.hdr, rec.src, t);
        if (rec.dst_mask[t] && path[link]) begin
          mask[t] = 1'b1;
        end
      end
      return mask;
    endfunction

    function void excuse(pkt_record rec, socket_mask_t mask);
      for (int unsigned t = 0; t < NUM_SOCKETS; t++) begin
        if (mask[t] && !rec.excused_mask[t]) begin
          rec.excused_mask[t] = 1'b1;
          excused_marked++;
          if (!rec.got_mask[t]) begin
            pending--;
          end
        end
      end
    endfunction

    function void note_poison(int unsigned link, tsy_hdr_t hdr);
      int unsigned id;
      id = packet_id(hdr);
      if (by_id.exists(id)) begin
        by_id[id].poison_expected = 1'b1;
        data_flip_count[link]++;
      end else begin
        fail($sformatf("link %0d: data fault on unknown packet %0d", link, id));
      end
    endfunction

    function void note_end_error(int unsigned link, tsy_hdr_t hdr);
      int unsigned id;
      id = packet_id(hdr);
      if (by_id.exists(id)) begin
        by_id[id].disturbed = 1'b1;
        excuse(by_id[id], beyond(by_id[id], link));
        end_error_count[link]++;
      end else begin
        fail($sformatf("link %0d: end error on unknown packet %0d", link, id));
      end
    endfunction

    // A link taken down or a socket reset: every delivery routed over one of
    // the links and still undelivered may be lost. The testbench calls this
    // when the links go down and again just before software sets LINK_EN,
    // so the window ends there.
    function int unsigned excuse_links(link_mask_t links);
      int unsigned count;
      socket_mask_t mask;
      count = 0;
      foreach (by_id[id]) begin
        if ((by_id[id].link_mask & links) != '0) begin
          mask = '0;
          for (int unsigned k = 0; k < NUM_LINKS; k++) begin
            if (links[k]) begin
              mask |= beyond(by_id[id], k);
            end
          end
          mask &= ~by_id[id].got_mask;
          if (mask != '0) begin
            by_id[id].disturbed = 1'b1;
            excuse(by_id[id], mask);
            count += $countones(mask);
          end
        end
      end
      return count;
    endfunction

    // One line on where a packet has got to
    function void describe(int unsigned id);
      pkt_record rec;
      if (!by_id.exists(id)) begin
        $display("  packet %0d: not yet taken at its injection port", id);
        return;
      end
      rec = by_id[id];
      $display("  packet %0d: class %0d src %0d dst %0d bcast %0b line %0b, taken at cycle %0d, delivered at %b of %b, links crossed %h of %h",
               id, rec.pkt.hdr.cls, rec.src, rec.pkt.hdr.dst, rec.pkt.hdr.bcast, rec.pkt.hdr.has_data,
               rec.inject_cycle, rec.got_mask, rec.dst_mask, rec.seen_mask, rec.link_mask);
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    function int unsigned final_check();
      int unsigned missing;
      int unsigned excused_missing;
      socket_mask_t lost;
      missing         = 0;
      excused_missing = 0;
      foreach (by_id[id]) begin
        lost = by_id[id].dst_mask & ~by_id[id].got_mask;
        excused_missing += $countones(lost & by_id[id].excused_mask);
        lost &= ~by_id[id].excused_mask;
        if (lost != '0) begin
          missing += $countones(lost);
          if (missing <= 20) begin
            fail($sformatf("packet %0d (class %0d) from %0d, injected at cycle %0d, never delivered at sockets %b",
                           id, by_id[id].pkt.hdr.cls, by_id[id].src, by_id[id].inject_cycle, lost));
            describe(id);
          end
        end else begin
          passed_check();
        end
        if (!by_id[id].disturbed) begin
          if (by_id[id].seen_mask != by_id[id].link_mask) begin
            fail($sformatf("packet %0d from %0d crossed links %h, route is %h",
                           id, by_id[id].src, by_id[id].seen_mask, by_id[id].link_mask));
          end else begin
            passed_check();
          end
        end else if ((by_id[id].seen_mask & ~by_id[id].link_mask) != '0) begin
          fail($sformatf("packet %0d from %0d crossed links %h, route is %h",
                         id, by_id[id].src, by_id[id].seen_mask, by_id[id].link_mask));
        end
      end
      if (missing > 20) begin
        fail($sformatf("%0d deliveries missing in all", missing));
      end
      return excused_missing;
    endfunction
  endclass

  plane_scoreboard sb;

endpackage
