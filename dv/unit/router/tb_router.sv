// =============================================================================
// tb_router.sv : router against a routing reference model
// =============================================================================

module tb_router;
  import tsy_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Order is kept per credit queue, so injected requests are keyed by lane
  localparam int unsigned NUM_SRC_KEYS = NUM_PORTS * NUM_CQ + NUM_CQ;
  localparam int unsigned NUM_DEST_KEYS = NUM_PORTS * NUM_CQ + NUM_CQ;
  localparam int unsigned PKT_W = $bits(tsy_pkt_t);
  localparam int unsigned SEQ_W = 20;

  localparam int unsigned UNLOADED_CYCLES = 1500;
  localparam int unsigned LOADED_CYCLES = 4000;
  localparam int unsigned SATURATE_CYCLES = 2000;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned POP_LAG_LIMIT = 2;
  localparam int unsigned LANE_CYCLES = 2000;
  localparam int unsigned LANE_WARMUP = 20;
  localparam real LANE_RATE_MIN = 5.0;
  localparam int unsigned DOWN_CYCLES = 3000;
  localparam int unsigned WATCHDOG = 40000;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic     [ SOCKET_W-1:0]             socket;
  logic     [NUM_PORTS-1:0]             port_up;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_valid;
  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pkt;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pop;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_valid;
  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] tx_pkt;
  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_ready;
  logic     [  NUM_CLS-1:0]             inj_valid;
  logic     [  NUM_CLS-1:0]             inj_ready;
  tsy_pkt_t [  NUM_CLS-1:0]             inj_pkt;
  logic                                 inj_idle;
  logic     [   NUM_CQ-1:0]             dlv_valid;
  logic     [   NUM_CQ-1:0]             dlv_ready;
  tsy_pkt_t [   NUM_CQ-1:0]             dlv_pkt;
  logic     [NUM_LANES-1:0]             dlv2_valid;
  logic     [NUM_LANES-1:0]             dlv2_ready;
  tsy_pkt_t [NUM_LANES-1:0]             dlv2_pkt;

  tsy_router dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .socket_id_i(socket),
    .port_up_i  (port_up),
    .rx_valid_i (rx_valid),
    .rx_pkt_i   (rx_pkt),
    .rx_pop_o   (rx_pop),
    .tx_valid_o (tx_valid),
    .tx_pkt_o   (tx_pkt),
    .tx_ready_i (tx_ready),
    .inj_valid_i(inj_valid),
    .inj_ready_o(inj_ready),
    .inj_pkt_i  (inj_pkt),
    .inj_idle_o (inj_idle),
    .dlv_valid_o(dlv_valid),
    .dlv_ready_i(dlv_ready),
    .dlv_pkt_o  (dlv_pkt),
    .dlv_req2_valid_o(dlv2_valid),
    .dlv_req2_ready_i(dlv2_ready),
    .dlv_req2_pkt_o  (dlv2_pkt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef struct {
    tsy_pkt_t    pkt;
    int unsigned born;
    int          head;
  } expect_t;

  // Expected copies per output and source, in order
  expect_t                      expect_q       [NUM_DEST_KEYS] [NUM_SRC_KEYS] [$];

  int unsigned                  seq            [ NUM_SRC_KEYS];
  int unsigned                  head_left      [    NUM_PORTS] [      NUM_CQ];
  int unsigned                  head_done_for  [    NUM_PORTS] [      NUM_CQ];

  int unsigned                  checks;
  int unsigned                  errors;
  int unsigned                  seed;
  int unsigned                  cycle;

  // Loop bounds held in variables keep Verilator from unrolling the loops of
  // every inlined step, which multiplies its build time.
  int              port_count = NUM_PORTS;
  int              queue_count = NUM_CQ;
  int              class_count = NUM_CLS;

  // Traffic knobs of the current phase
  int unsigned                  rx_rate;
  int unsigned                  inj_rate;
  int unsigned                  ready_max;
  int unsigned                  loaded_cycles;
  int unsigned                  ready_rate     [NUM_DEST_KEYS];
  int unsigned                  ready2_rate    [    NUM_LANES];
  bit                           generate_on;

  // Measurements
  int unsigned                  pass_count;
  longint unsigned              pass_sum;
  int unsigned                  pass_min;
  int unsigned                  pass_max;
  bit                           measure_pass;
  int unsigned                  link_out_count;
  int unsigned                  link_in_count;
  bit                           measure_rate;
  int unsigned                  lane_count;
  int unsigned                  lane2_count;
  bit                           measure_lanes;

  // Request lanes only, every packet a broadcast, for the local delivery rate
  bit                           lanes_only;
  bit              [NUM_CQ-1:0] rx_queue_on;
  string                        test_name;

  // ===========================================================================
  // Model routing
  // ===========================================================================

  // Copies expected for a packet that arrived on arrival (or was injected when negative)
  function automatic void model_route(input tsy_hdr_t hdr, input int arrival,
                                      output bit [NUM_PORTS-1:0] ports, output bit local_copy);
    int unsigned order[NUM_PORTS];
    int unsigned base;
    int unsigned diff;
    ports      = '0;
    local_copy = 1'b0;
    if (hdr.bcast) begin
      base = (hdr.cls == CLS_REQ) ? int'(hdr.lane) : 0;
      for (int i = 0; i < port_count; i++) begin
        order[i] = (base + i) % NUM_PORTS;
      end
      if (arrival < 0) begin
        ports = '1;
      end else begin
        local_copy = 1'b1;
        for (int i = 0; i < port_count; i++) begin
          if (order[i] == arrival) begin
            for (int j = i + 1; j < NUM_PORTS; j++) begin
              ports[order[j]] = 1'b1;
            end
          end
        end
      end
    end else begin
      diff = socket ^ hdr.dst;
      if (diff == 0) begin
        local_copy = 1'b1;
      end else begin
        for (int d = NUM_PORTS - 1; d >= 0; d--) begin
          if (diff[d]) begin
            ports    = '0;
            ports[d] = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic tsy_cls_e class_of_queue(int unsigned q);
    case (q)
      0, 1, 2: return CLS_REQ;
      3:       return CLS_PER;
      4:       return CLS_RSP;
      default: return CLS_WB;
    endcase
  endfunction

  // Random packet with its identity in the reserved field
  function automatic tsy_pkt_t random_pkt(int unsigned src_key, tsy_cls_e cls);
    logic     [PKT_W-1:0] bits;
    tsy_pkt_t             pkt;
    for (int i = 0; i < PKT_W; i += 32) begin
      bits[i+:32] = $urandom;
    end
    pkt              = tsy_pkt_t'(bits);
    pkt.end_error    = ($urandom_range(0, 15) == 0);
    pkt.hdr.cls      = cls;
    pkt.hdr.rsvd     = {5'(src_key), SEQ_W'(seq[src_key])};
    seq[src_key]     = seq[src_key] + 1;
    pkt.hdr.has_data = (cls == CLS_RSP || cls == CLS_WB) && ($urandom_range(0, 1) == 1);
    case (cls)
      CLS_REQ: pkt.hdr.opcode = ($urandom_range(0, 1) == 1) ? OP_GETM : OP_GETS;
      CLS_PER: pkt.hdr.opcode = ($urandom_range(0, 1) == 1) ? OP_PDEACT : OP_PACT;
      default: pkt.hdr.opcode = OP_TOKENS;
    endcase
    if (!pkt.hdr.has_data) begin
      pkt.data = '0;
    end
    return pkt;
  endfunction

  // A packet that socket s ^ (1 << port) may legally send on that link
  function automatic tsy_pkt_t arrival_pkt(int unsigned port, int unsigned q);
    tsy_pkt_t    pkt;
    int unsigned base;
    int unsigned place;
    int unsigned origin;
    int unsigned above;
    pkt = random_pkt(port * NUM_CQ + q, class_of_queue(q));
    if (q < NUM_LANES) begin
      pkt.hdr.lane = LANE_W'(q);
    end
    pkt.hdr.bcast = (q <= int'(CQ_PER)) && (lanes_only || $urandom_range(0, 4) != 0);
    if (pkt.hdr.bcast) begin
      // Origin differs from here in this port and maybe in the dimensions before it
      base   = (q < NUM_LANES) ? q : 0;
      place  = (port + NUM_PORTS - base) % NUM_PORTS;
      origin = socket ^ (1 << port);
      for (int i = 0; i < place; i++) begin
        if ($urandom_range(0, 1) == 1) begin
          origin ^= 1 << ((base + i) % NUM_PORTS);
        end
      end
      pkt.hdr.src = SOCKET_W'(origin);
    end else begin
      // Unicast target: the dimensions up to this port already agree
      above       = $urandom_range(0, 7) & ~((2 << port) - 1);
      pkt.hdr.dst = socket ^ SOCKET_W'(above);
      pkt.hdr.src = socket ^ SOCKET_W'(1 << port);
    end
    return pkt;
  endfunction

  function automatic tsy_pkt_t injected_pkt(int unsigned c);
    tsy_pkt_t                      pkt;
    logic        [LINE_ADDR_W-1:0] addr;
    int unsigned                   key;
    addr          = {$urandom, $urandom};
    key           = NUM_PORTS * NUM_CQ + cq_of(tsy_cls_e'(c), lane_of(addr));
    pkt           = random_pkt(key, tsy_cls_e'(c));
    pkt.hdr.addr  = addr;
    pkt.hdr.src   = socket;
    pkt.hdr.bcast = (c <= int'(CLS_PER)) && ($urandom_range(0, 6) != 0);
    return pkt;
  endfunction

  // Queue every copy that the model expects
  function automatic int unsigned expect_copies(tsy_pkt_t pkt, int arrival, int unsigned src_key,
                                                int head);
    bit          [NUM_PORTS-1:0] ports;
    bit                          local_copy;
    int unsigned                 q;
    int unsigned                 copies;
    expect_t                     entry;
    model_route(pkt.hdr, arrival, ports, local_copy);
    q          = cq_of(pkt.hdr.cls, pkt.hdr.lane);
    entry.pkt  = pkt;
    entry.born = cycle;
    entry.head = head;
    copies     = 0;
    for (int o = 0; o < port_count; o++) begin
      if (ports[o] && port_up[o]) begin
        if (o == arrival) begin
          $error("cycle %0d: model routes a packet back to port %0d", cycle, o);
          errors++;
        end
        expect_q[o*NUM_CQ+q][src_key].push_back(entry);
        copies++;
      end
    end
    if (local_copy) begin
      expect_q[NUM_PORTS*NUM_CQ+q][src_key].push_back(entry);
      copies++;
    end
    return copies;
  endfunction

  // ===========================================================================
  // Checks at the outputs
  // ===========================================================================

  task automatic check_copy(int unsigned dest_key, tsy_pkt_t pkt, string where);
    int unsigned src_key;
    expect_t     entry;
    int          head;
    src_key = pkt.hdr.rsvd[SEQ_W+:5];
    checks++;
    if (src_key >= NUM_SRC_KEYS || expect_q[dest_key][src_key].size() == 0) begin
      $error("cycle %0d: %s: unexpected packet src %0d seq %0d", cycle, where, src_key,
             pkt.hdr.rsvd[SEQ_W-1:0]);
      errors++;
      return;
    end
    entry = expect_q[dest_key][src_key].pop_front();
    if (pkt !== entry.pkt) begin
      $error("cycle %0d: %s: seen src %0d seq %0d, expected seq %0d (hdr %h, expected %h)", cycle,
             where, src_key, pkt.hdr.rsvd[SEQ_W-1:0], entry.pkt.hdr.rsvd[SEQ_W-1:0], pkt.hdr,
             entry.pkt.hdr);
      errors++;
    end
    head = entry.head;
    if (head >= 0) begin
      head_left[head/NUM_CQ][head%NUM_CQ]--;
      if (measure_pass && dest_key < NUM_PORTS * NUM_CQ) begin
        pass_count++;
        pass_sum += cycle - entry.born;
        if (cycle - entry.born < pass_min) pass_min = cycle - entry.born;
        if (cycle - entry.born > pass_max) pass_max = cycle - entry.born;
      end
    end
  endtask

  // A copy on show must stay, unchanged, until it is taken
  bit       [NUM_PORTS-1:0][NUM_CQ-1:0] tx_waiting;
  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] tx_shown;
  bit       [   NUM_CQ-1:0]             dlv_waiting;
  tsy_pkt_t [   NUM_CQ-1:0]             dlv_shown;
  bit       [NUM_LANES-1:0]             dlv2_waiting;
  tsy_pkt_t [NUM_LANES-1:0]             dlv2_shown;

  task automatic check_held();
    for (int o = 0; o < port_count; o++) begin
      for (int q = 0; q < queue_count; q++) begin
        if (tx_waiting[o][q]) begin
          checks++;
          if (!tx_valid[o][q] || tx_pkt[o][q] !== tx_shown[o][q]) begin
            $error("cycle %0d: port %0d queue %0d dropped or changed a copy on show", cycle, o, q);
            errors++;
          end
        end
        tx_waiting[o][q] = tx_valid[o][q] && !tx_ready[o][q];
        tx_shown[o][q]   = tx_pkt[o][q];
      end
    end
    for (int q = 0; q < queue_count; q++) begin
      if (dlv_waiting[q]) begin
        checks++;
        if (!dlv_valid[q] || dlv_pkt[q] !== dlv_shown[q]) begin
          $error("cycle %0d: sink %0d dropped or changed a copy on show", cycle, q);
          errors++;
        end
      end
      dlv_waiting[q] = dlv_valid[q] && !dlv_ready[q];
      dlv_shown[q]   = dlv_pkt[q];
    end
    for (int q = 0; q < NUM_LANES; q++) begin
      if (dlv2_waiting[q]) begin
        checks++;
        if (!dlv2_valid[q] || dlv2_pkt[q] !== dlv2_shown[q]) begin
          $error("cycle %0d: second sink %0d dropped or changed a copy on show", cycle, q);
          errors++;
        end
      end
      dlv2_waiting[q] = dlv2_valid[q] && !dlv2_ready[q];
      dlv2_shown[q]   = dlv2_pkt[q];
    end
  endtask

  // Sampled before the edge; transfers happen at the edge
  task automatic check_edge();
    check_held();
    for (int o = 0; o < port_count; o++) begin
      for (int q = 0; q < queue_count; q++) begin
        if (tx_valid[o][q] && tx_ready[o][q]) begin
          check_copy(o * NUM_CQ + q, tx_pkt[o][q], $sformatf("port %0d queue %0d", o, q));
          if (measure_rate) link_out_count++;
        end
        if (tx_valid[o][q] && tx_pkt[o][q].hdr.rsvd[SEQ_W+:5] == o * NUM_CQ + q) begin
          $error("cycle %0d: packet from port %0d sent back on it", cycle, o);
          errors++;
        end
      end
    end
    for (int q = 0; q < queue_count; q++) begin
      if (dlv_valid[q] && dlv_ready[q]) begin
        check_copy(NUM_PORTS * NUM_CQ + q, dlv_pkt[q], $sformatf("sink %0d", q));
      end
    end

    // The two sinks of a lane share its expected copies; one head's copy
    // may show on only one of them
    for (int q = 0; q < NUM_LANES; q++) begin
      if (dlv2_valid[q] && dlv_valid[q]) begin
        checks++;
        if (dlv2_pkt[q].hdr.rsvd == dlv_pkt[q].hdr.rsvd) begin
          $error("cycle %0d: lane %0d shows one copy on both sinks", cycle, q);
          errors++;
        end
      end
      if (dlv2_valid[q] && dlv2_ready[q]) begin
        check_copy(NUM_PORTS * NUM_CQ + q, dlv2_pkt[q], $sformatf("second sink %0d", q));
      end
    end
    if (measure_lanes) begin
      lane_count += $countones(dlv_valid[NUM_LANES-1:0] & dlv_ready[NUM_LANES-1:0]);
      lane2_count += $countones(dlv2_valid & dlv2_ready);
    end

    // Heads leave exactly when their last copy has gone
    for (int p = 0; p < port_count; p++) begin
      for (int q = 0; q < queue_count; q++) begin
        if (rx_pop[p][q]) begin
          checks++;
          if (!rx_valid[p][q]) begin
            $error("cycle %0d: pop of empty head port %0d queue %0d", cycle, p, q);
            errors++;
          end else if (head_left[p][q] != 0) begin
            $error("cycle %0d: head port %0d queue %0d popped with %0d copies left", cycle, p, q,
                   head_left[p][q]);
            errors++;
          end
          if (measure_rate) link_in_count++;
        end else if (rx_valid[p][q] && head_left[p][q] == 0) begin
          head_done_for[p][q]++;
          if (head_done_for[p][q] > POP_LAG_LIMIT) begin
            $error("cycle %0d: head port %0d queue %0d not popped after its copies left", cycle, p,
                   q);
            errors++;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus after the edge
  // ===========================================================================

  // Handshakes are taken from the values sampled before the edge
  bit [NUM_PORTS-1:0][NUM_CQ-1:0] popped;
  bit [  NUM_CLS-1:0]             injected;

  task automatic sample_handshakes();
    popped   = rx_pop & rx_valid;
    injected = inj_valid & inj_ready;
  endtask

  task automatic present_rx(int unsigned p, int unsigned q);
    rx_pkt[p][q]        = arrival_pkt(p, q);
    rx_valid[p][q]      = 1'b1;
    head_left[p][q]     = expect_copies(rx_pkt[p][q], p, p * NUM_CQ + q, p * NUM_CQ + q);
    head_done_for[p][q] = 0;
  endtask

  task automatic present_inj(int unsigned c);
    inj_pkt[c]   = injected_pkt(c);
    inj_valid[c] = 1'b1;
  endtask

  task automatic update_inputs();
    tsy_pkt_t sent;
    for (int p = 0; p < port_count; p++) begin
      for (int q = 0; q < queue_count; q++) begin
        if (popped[p][q]) begin
          rx_valid[p][q] = 1'b0;
        end
        if (!rx_valid[p][q] && generate_on && rx_queue_on[q] && $urandom_range(
                0, 99
            ) < rx_rate) begin
          present_rx(p, q);
        end
      end
    end
    for (int c = 0; c < class_count; c++) begin
      if (injected[c]) begin
        // The router writes the lane of an injected request
        sent = inj_pkt[c];
        if (sent.hdr.cls == CLS_REQ) begin
          sent.hdr.lane = lane_of(sent.hdr.addr);
        end
        void'(expect_copies(sent, -1, sent.hdr.rsvd[SEQ_W+:5], -1));
        inj_valid[c] = 1'b0;
      end
      if (!inj_valid[c] && generate_on && !lanes_only && $urandom_range(0, 99) < inj_rate) begin
        present_inj(c);
      end
    end
    for (int o = 0; o < port_count; o++) begin
      for (int q = 0; q < queue_count; q++) begin
        tx_ready[o][q] = port_up[o] && $urandom_range(0, 99) < ready_rate[o*NUM_CQ+q];
      end
    end
    for (int q = 0; q < queue_count; q++) begin
      dlv_ready[q] = $urandom_range(0, 99) < ready_rate[NUM_PORTS*NUM_CQ+q];
    end
    for (int q = 0; q < NUM_LANES; q++) begin
      dlv2_ready[q] = $urandom_range(0, 99) < ready2_rate[q];
    end
  endtask

  // ===========================================================================
  // Model bookkeeping
  // ===========================================================================

  function automatic int unsigned outstanding();
    int unsigned total;
    total = 0;
    for (int d = 0; d < NUM_DEST_KEYS; d++) begin
      for (int s = 0; s < NUM_SRC_KEYS; s++) begin
        total += expect_q[d][s].size();
      end
    end
    return total + $countones(rx_valid) + $countones(inj_valid);
  endfunction

  // Everything inside the router is lost in a reset
  task automatic clear_model();
    for (int d = 0; d < NUM_DEST_KEYS; d++) begin
      for (int s = 0; s < NUM_SRC_KEYS; s++) begin
        expect_q[d][s].delete();
      end
    end
    rx_valid    = '0;
    inj_valid   = '0;
    popped      = '0;
    tx_waiting   = '0;
    dlv_waiting  = '0;
    dlv2_waiting = '0;
    injected     = '0;
  endtask

  task automatic set_ready_rates(int unsigned low, int unsigned high);
    for (int d = 0; d < NUM_DEST_KEYS; d++) begin
      ready_rate[d] = $urandom_range(low, high);
    end
    for (int q = 0; q < NUM_LANES; q++) begin
      ready2_rate[q] = $urandom_range(low, high);
    end
  endtask

  // One clock cycle: check before the edge, then drive after it
  task automatic step();
    @(negedge clk);
    check_edge();
    sample_handshakes();
    @(posedge clk);
    #1;
    cycle++;
    update_inputs();
  endtask

  // Injections wait through the reset, so they are taken in the first cycles after it
  task automatic reset_now(int unsigned cycles);
    rst_n = 1'b0;
    clear_model();
    tx_ready   = '1;
    dlv_ready  = '1;
    dlv2_ready = '1;
    for (int c = 0; c < class_count; c++) begin
      present_inj(c);
    end
    repeat (cycles) begin
      @(negedge clk);
      checks++;
      if (inj_ready != '0 || tx_valid != '0 || dlv_valid != '0 || dlv2_valid != '0
          || rx_pop != '0) begin
        $error("cycle %0d: handshake output high in reset", cycle);
        errors++;
      end
      @(posedge clk);
    end
    #1;
  endtask

  // ===========================================================================
  // Port taken down under traffic
  // ===========================================================================

  // Called after the edge, so the copies taken at that edge are already
  // checked. The packer of a dead port never takes a copy again.
  task automatic take_port_down(int unsigned port);
    expect_t entry;
    for (int q = 0; q < queue_count; q++) begin
      for (int s = 0; s < NUM_SRC_KEYS; s++) begin
        while (expect_q[port*NUM_CQ+q][s].size() != 0) begin
          entry = expect_q[port*NUM_CQ+q][s].pop_front();
          if (entry.head >= 0) begin
            head_left[entry.head/NUM_CQ][entry.head%NUM_CQ]--;
          end
        end
      end
      tx_ready[port][q]   = 1'b0;
      tx_waiting[port][q] = 1'b0;
    end
    port_up[port] = 1'b0;
  endtask

  // Copies for the dead port must be dropped at once, so the heads they
  // belong to leave with their other copies and no queue waits on the port.
  task automatic run_link_down();
    int unsigned port;
    port        = $urandom_range(0, NUM_PORTS - 1);
    rx_rate     = 60;
    inj_rate    = 60;
    generate_on = 1'b1;
    set_ready_rates(20, ready_max);
    update_inputs();
    repeat (1000) step();
    $display("cycle %0d: port %0d down", cycle, port);
    take_port_down(port);
    repeat (DOWN_CYCLES) step();
  endtask

  // ===========================================================================
  // Local delivery rate of the request lanes
  // ===========================================================================

  // Every arrival port offers a broadcast on every request lane in every
  // cycle, so each lane has a local copy ready from three heads at once.
  task automatic run_lanes();
    int unsigned warmup;
    int unsigned cycles;
    real         rate;
    warmup      = LANE_WARMUP;
    cycles      = LANE_CYCLES;
    rx_rate     = 100;
    lanes_only  = 1'b1;
    rx_queue_on = NUM_CQ'((1 << NUM_LANES) - 1);
    generate_on = 1'b1;
    set_ready_rates(100, 100);
    update_inputs();
    repeat (warmup) step();
    measure_lanes = 1'b1;
    repeat (cycles) step();
    measure_lanes = 1'b0;
    rate = real'(lane_count + lane2_count) / LANE_CYCLES;
    $display("local request delivery: %0d in %0d cycles, %0.2f a cycle (%0d on second sinks)",
             lane_count + lane2_count, LANE_CYCLES, rate, lane2_count);
    checks++;
    if (rate < LANE_RATE_MIN) begin
      $error("local request delivery %0.2f a cycle, below %0.2f", rate, LANE_RATE_MIN);
      errors++;
    end
  endtask

  // Drain with every output ready, then the verdict
  task automatic finish_test();
    generate_on = 1'b0;
    set_ready_rates(100, 100);
    for (int unsigned i = 0; i < DRAIN_LIMIT && outstanding() != 0; i++) begin
      step();
    end
    checks++;
    if (outstanding() != 0) begin
      $error("drain: %0d packets or copies never left", outstanding());
      errors++;
    end
    checks++;
    if (inj_idle !== 1'b1) begin
      $error("drain: injection staging not idle");
      errors++;
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("ready_max=%d", ready_max)) begin
      ready_max = 100;
    end
    if (!$value$plusargs("cycles=%d", loaded_cycles)) begin
      loaded_cycles = LOADED_CYCLES;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "traffic";
    end
    void'($urandom(seed));
    checks         = 0;
    errors         = 0;
    cycle          = 0;
    pass_count     = 0;
    pass_sum       = 0;
    pass_min       = '1;
    pass_max       = 0;
    link_out_count = 0;
    link_in_count  = 0;
    measure_pass   = 1'b0;
    measure_rate   = 1'b0;
    lane_count     = 0;
    lane2_count    = 0;
    measure_lanes  = 1'b0;
    lanes_only     = 1'b0;
    rx_queue_on    = '1;
    generate_on    = 1'b0;
    socket         = SOCKET_W'($urandom_range(0, NUM_SOCKETS - 1));
    port_up        = '1;
    tx_waiting     = '0;
    dlv_waiting    = '0;
    dlv2_waiting   = '0;
    for (int p = 0; p < port_count; p++) begin
      for (int q = 0; q < queue_count; q++) begin
        rx_pkt[p][q] = '0;
      end
    end
    for (int c = 0; c < class_count; c++) begin
      inj_pkt[c] = '0;
    end
    for (int s = 0; s < NUM_SRC_KEYS; s++) begin
      seq[s] = 0;
    end
    $display("socket %0d", socket);

    reset_now(3);
    rst_n = 1'b1;

    if (test_name == "lanes") begin
      run_lanes();
      finish_test();
    end
    if (test_name == "linkdown") begin
      run_link_down();
      finish_test();
    end

    // Unloaded pass-through
    rx_rate      = 10;
    inj_rate     = 10;
    generate_on  = 1'b1;
    measure_pass = 1'b1;
    set_ready_rates(100, 100);
    update_inputs();
    repeat (UNLOADED_CYCLES) step();
    measure_pass = 1'b0;
    if (pass_count > 0) begin
      $display("pass-through latency: %0d copies, min %0d, mean %0.2f, max %0d cycles", pass_count,
               pass_min, real'(pass_sum) / pass_count, pass_max);
    end

    // Saturated: every head and packer queue busy
    rx_rate      = 100;
    inj_rate     = 100;
    measure_rate = 1'b1;
    repeat (SATURATE_CYCLES) step();
    measure_rate = 1'b0;
    $display("saturated: %0.2f packets per cycle per link out, %0.2f in",
             real'(link_out_count) / (SATURATE_CYCLES * NUM_PORTS),
             real'(link_in_count) / (SATURATE_CYCLES * NUM_PORTS));
    checks++;
    if (real'(link_out_count) / (SATURATE_CYCLES * NUM_PORTS) < 1.6
        || real'(link_in_count) / (SATURATE_CYCLES * NUM_PORTS) < 1.6) begin
      $error("saturated rate below 1.6 packets per cycle per link");
      errors++;
    end

    // Random traffic and backpressure, reset in the middle
    for (int unsigned phase = 0; phase < loaded_cycles / 1000; phase++) begin
      rx_rate  = $urandom_range(20, 100);
      inj_rate = $urandom_range(20, 100);
      set_ready_rates(0, ready_max);
      if (phase == loaded_cycles / 2000) begin
        // Reset in mid-traffic, then an access in the first cycle after it
        reset_now($urandom_range(1, 4));
        rst_n = 1'b1;
        for (int q = 0; q < queue_count; q++) begin
          present_rx($urandom_range(0, NUM_PORTS - 1), q);
        end
      end
      repeat (1000) step();
    end

    finish_test();
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
