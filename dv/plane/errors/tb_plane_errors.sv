// =============================================================================
// tb_plane_errors.sv : error paths of three bridges over APB
// =============================================================================

module tb_plane_errors #(
  parameter int unsigned TC_LINES_INST = 4096,
  parameter int unsigned HF_LINES_INST = 4096
);

  import tsy_pkg::*;
  import plane_pkg::*;
  import tb_ctrl_pkg::hdr;
  import tb_ctrl_pkg::mget;
  import tb_ctrl_pkg::mput;

  `include "plane_agents.svh"

  // Sockets 0 and 1 share port 0, sockets 1 and 3 port 1. The five other
  // ports end in absent peers, which link up and take packets but hold no
  // tokens and never request.
  localparam int unsigned NUM_INST            = 3;
  localparam int unsigned INST_SOCKET [NUM_INST] = '{0, 1, 3};
  localparam int unsigned NUM_LINKS           = NUM_SOCKETS * NUM_PORTS;
  localparam int unsigned MAX_LATENCY         = 64;
  localparam int unsigned PROBE               = NUM_CLUSTERS - 1;
  localparam int unsigned BACKGROUND_CLUSTERS = 4;
  localparam int unsigned LINES_PER_GROUP     = 3;
  localparam int unsigned ANSWER_LIMIT        = 4000;
  localparam int unsigned LONG_TIMEOUT        = 60000;
  localparam int unsigned SHORT_TIMEOUT       = 300;
  localparam int unsigned RECORD_DELAY        = 20;
  localparam int unsigned RECORD_POLLS        = 20;
  localparam int unsigned SETTLE_LIMIT        = 3000;
  localparam int unsigned SETTLE_QUIET        = 8;
  localparam int unsigned QUIET_CYCLES        = 24;
  localparam int unsigned LEAN_QUIET_CYCLES   = 80;
  localparam int unsigned QUIET_LIMIT         = 20000;
  localparam int unsigned DEACT_CYCLES        = 100;
  localparam int unsigned RETRY_TIMEOUT       = 20;
  localparam int unsigned DEFAULT_TIMEOUT     = 1000;
  localparam int unsigned IDLE_POLLS          = 400;
  localparam int unsigned OPEN_WAIT           = 3000;
  localparam int unsigned QUIESCE_DELAY       = 40;
  localparam int unsigned CREDIT_SETTLE       = 8;
  localparam int unsigned CHUNK_BYTES         = HDR_W / 8;
  localparam int unsigned MEMORY_LATENCY      = 10;

  // Home filter recall: clusters of socket 0 read more lines of one home
  // filter set at socket 1 than the set has ways
  localparam int unsigned RECALL_CLUSTER      = 4;
  localparam int unsigned RECALL_CLUSTERS     = 4;
  localparam int unsigned RECALL_LINES        = 20;

  // Credit stall burst towards the lean peer
  localparam int unsigned STALL_CLUSTER       = 8;
  localparam int unsigned STALL_LINES         = 4;
  localparam int unsigned STALL_BASE          = 'h2a00;

  // Sets per bank of the reduced arrays
  localparam int unsigned TC_SETS   = TC_LINES_INST / TC_WAYS / TC_BANKS;
  localparam int unsigned HF_SETS   = HF_LINES_INST / HF_WAYS / HF_BANKS;
  localparam int unsigned TC_BANK_W = $clog2(TC_BANKS);
  localparam int unsigned HF_BANK_W = $clog2(HF_BANKS);
  localparam int unsigned TC_SET_W  = $clog2(TC_SETS);
  localparam int unsigned HF_SET_W  = $clog2(HF_SETS);

  // Two bits of a stored word give a double error, one bit a single error
  localparam int unsigned DOUBLE_FLIP = 'b11;
  localparam int unsigned SINGLE_FLIP = 'b1;

  // Links of port 0 between sockets 0 and 1, by sending socket
  localparam int unsigned LINK_0_TO_1 = 0 * NUM_PORTS + 0;
  localparam int unsigned LINK_1_TO_0 = 1 * NUM_PORTS + 0;

  // Links into absent peers: socket 0 port 1 and socket 3 port 0
  localparam int unsigned LINK_0_TO_2 = 0 * NUM_PORTS + 1;
  localparam int unsigned LINK_3_TO_2 = 3 * NUM_PORTS + 0;

  // Traffic groups: port 0 lines, port 1 lines, and lines of the own home
  localparam int unsigned GROUP_PORT0 = 1;
  localparam int unsigned GROUP_PORT1 = 2;
  localparam int unsigned GROUP_LOCAL = 4;
  localparam int unsigned GROUP_ALL   = 7;

  // Error codes of section 9
  localparam int unsigned CODE_CNTL_PARITY   = 'h01;
  localparam int unsigned CODE_CTRL_PARITY   = 'h02;
  localparam int unsigned CODE_HDR_PARITY    = 'h03;
  localparam int unsigned CODE_DATA_PARITY   = 'h04;
  localparam int unsigned CODE_END_ERROR     = 'h05;
  localparam int unsigned CODE_SEQUENCE      = 'h06;
  localparam int unsigned CODE_DEACT_TIMEOUT = 'h07;
  localparam int unsigned CODE_STORE_SINGLE  = 'h08;
  localparam int unsigned CODE_HDR_DOUBLE    = 'h09;
  localparam int unsigned CODE_LINE_DOUBLE   = 'h0A;
  localparam int unsigned CODE_TAG_SINGLE    = 'h0B;
  localparam int unsigned CODE_TC_DOUBLE     = 'h0C;
  localparam int unsigned CODE_HF_DOUBLE     = 'h0D;
  localparam int unsigned CODE_TOKENS        = 'h10;
  localparam int unsigned CODE_BAD_REQUEST   = 'h11;
  localparam int unsigned CODE_NOT_JOINED    = 'h12;

  function automatic int inst_of(int unsigned socket);
    for (int i = 0; i < NUM_INST; i++) begin
      if (INST_SOCKET[i] == socket) begin
        return i;
      end
    end
    return -1;
  endfunction

  `include "plane_apb.svh"

  // ===========================================================================
  // Test settings, agents and the model
  // ===========================================================================

  int unsigned     seed;
  string           test_name;
  int unsigned     operations;
  int unsigned     recall_operations;
  int unsigned     memory_latency;
  longint unsigned watchdog;
  bit              irq_quiet [NUM_INST];

  plane_ref_model  ref_model;
  plane_mesh       meshes   [NUM_SOCKETS];
  plane_home       homes    [NUM_SOCKETS];
  plane_cluster    clusters [NUM_SOCKETS][NUM_CLUSTERS];

  // Lines of each background cluster, by traffic group
  logic [LINE_ADDR_W-1:0] group_lines [NUM_SOCKETS][BACKGROUND_CLUSTERS][GROUP_ALL + 1][$];

  // Lines of the probe and the lines the test gives up on
  logic [LINE_ADDR_W-1:0] probe_line;
  logic [LINE_ADDR_W-1:0] probe_other;
  logic [LINE_ADDR_W-1:0] lost_lines [$];
  int unsigned            probe_txn  [NUM_SOCKETS];

  // ===========================================================================
  // CXS pins, per instance and port
  // ===========================================================================

  `include "plane_cxs_pins.svh"

  int unsigned fwd_latency  [NUM_LINKS];
  int unsigned rev_latency  [NUM_LINKS];
  int unsigned fault_req    [NUM_LINKS];
  int unsigned fault_count  [NUM_LINKS];
  bit          arrive_check [NUM_LINKS];

  // Backdoor requests, held until the flip is done: flip bits of way 0 of
  // one tag set, or of the next header or line stored on a port
  logic        tc_flip       [NUM_INST];
  logic        hf_flip       [NUM_INST];
  logic        rx_flip       [NUM_INST];
  wire  [31:0] rx_flip_count [NUM_INST];
  int unsigned flip_bank;
  int unsigned flip_set;
  int unsigned flip_mask;
  int unsigned flip_rx_port;
  bit          flip_rx_line;
  int          flip_rx_inst;
  int unsigned flip_rx_base;

  // Check bits inverted at the bridge inputs
  logic [NUM_PORTS-1:0] crdgnt_flip    [NUM_INST];
  logic [NUM_PORTS-1:0] activereq_flip [NUM_INST];

  // Absent peers told to misbehave, by link
  logic     peer_drop_ack     [NUM_LINKS];
  logic     peer_drop_req     [NUM_LINKS];
  logic     peer_lean         [NUM_LINKS];
  logic     peer_inject_valid [NUM_LINKS];
  logic     peer_inject_pair  [NUM_LINKS];
  tsy_hdr_t peer_inject_hdr   [NUM_LINKS];
  wire      peer_inject_done  [NUM_LINKS];

  // Counts kept at the bridge pins
  longint unsigned flits_sent    [NUM_INST][NUM_PORTS];
  longint unsigned bytes_sent    [NUM_INST][NUM_PORTS];
  int unsigned     requests_sent [NUM_INST][logic [LINE_ADDR_W-1:0]];
  int unsigned     quiet_count;

  // Request credits the bridges return to their mesh, and how many of them
  // came back while a quiesce held them
  int unsigned     requests_in       [NUM_INST];
  int unsigned     credits_out       [NUM_INST];
  int              credit_base       [NUM_INST];
  bit              credit_hold       [NUM_INST];
  int unsigned     credits_in_hold   [NUM_INST];

  // ===========================================================================
  // Three bridges and their mesh ports
  // ===========================================================================

  virtual plane_mesh_if mesh_vif [NUM_SOCKETS];

  for (genvar i = 0; i < NUM_INST; i++) begin : g_socket
    localparam int unsigned S = INST_SOCKET[i];

    plane_mesh_if mesh_if (
      .clk   (clk),
      .rst_n (rst_n)
    );

    initial begin
      mesh_vif[S] = mesh_if;
    end

    plane_bridge #(
      .TC_LINES_INST (TC_LINES_INST),
      .HF_LINES_INST (HF_LINES_INST)
    ) u_bridge (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .socket_id_i           (SOCKET_W'(S)),
      .irq_o                 (irq[i]),
      .mesh                  (mesh_if),
      .cxs_tx_valid_o        (tx_valid[i]),
      .cxs_tx_validchk_o     (tx_validchk[i]),
      .cxs_tx_data_o         (tx_data[i]),
      .cxs_tx_datachk_o      (tx_datachk[i]),
      .cxs_tx_cntl_o         (tx_cntl[i]),
      .cxs_tx_cntlchk_o      (tx_cntlchk[i]),
      .cxs_tx_crdgnt_i       (tx_crdgnt[i]),
      .cxs_tx_crdgntchk_i    (tx_crdgntchk[i] ^ crdgnt_flip[i]),
      .cxs_tx_crdrtn_o       (tx_crdrtn[i]),
      .cxs_tx_crdrtnchk_o    (tx_crdrtnchk[i]),
      .cxs_tx_activereq_o    (tx_activereq[i]),
      .cxs_tx_activereqchk_o (tx_activereqchk[i]),
      .cxs_tx_activeack_i    (tx_activeack[i]),
      .cxs_tx_activeackchk_i (tx_activeackchk[i]),
      .cxs_tx_deacthint_i    (tx_deacthint[i]),
      .cxs_rx_valid_i        (rx_valid[i]),
      .cxs_rx_validchk_i     (rx_validchk[i]),
      .cxs_rx_data_i         (rx_data[i]),
      .cxs_rx_datachk_i      (rx_datachk[i]),
      .cxs_rx_cntl_i         (rx_cntl[i]),
      .cxs_rx_cntlchk_i      (rx_cntlchk[i]),
      .cxs_rx_crdgnt_o       (rx_crdgnt[i]),
      .cxs_rx_crdgntchk_o    (rx_crdgntchk[i]),
      .cxs_rx_crdrtn_i       (rx_crdrtn[i]),
      .cxs_rx_crdrtnchk_i    (rx_crdrtnchk[i]),
      .cxs_rx_activereq_i    (rx_activereq[i]),
      .cxs_rx_activereqchk_i (rx_activereqchk[i] ^ activereq_flip[i]),
      .cxs_rx_activeack_o    (rx_activeack[i]),
      .cxs_rx_activeackchk_o (rx_activeackchk[i]),
      .cxs_rx_deacthint_o    (rx_deacthint[i]),
      .psel_i                (psel[i]),
      .penable_i             (penable[i]),
      .pwrite_i              (pwrite[i]),
      .paddr_i               (paddr[i]),
      .pwdata_i              (pwdata[i]),
      .pstrb_i               (pstrb[i]),
      .pready_o              (pready[i]),
      .prdata_o              (prdata[i]),
      .pslverr_o             (pslverr[i]),
      .tc_flip_i             (tc_flip[i]),
      .hf_flip_i             (hf_flip[i]),
      .tag_flip_bank_i       (flip_bank),
      .tag_flip_set_i        (flip_set),
      .rx_flip_i             (rx_flip[i]),
      .rx_flip_port_i        (flip_rx_port),
      .rx_flip_line_i        (flip_rx_line),
      .flip_mask_i           (flip_mask),
      .rx_flip_count_o       (rx_flip_count[i])
    );

    always @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        requests_in[i]     <= 0;
        credits_out[i]     <= 0;
        credits_in_hold[i] <= 0;
      end else begin
        if (mesh_if.rx_valid[CH_REQ] === 1'b1) begin
          requests_in[i] <= requests_in[i] + 1;
        end
        if (mesh_if.rx_crd[CH_REQ] === 1'b1) begin
          credits_out[i] <= credits_out[i] + 1;
          if (credit_hold[i]) begin
            credits_in_hold[i] <= credits_in_hold[i] + 1;
          end
        end
      end
    end

    // Interrupt stays low where it is not enabled
    always @(posedge clk) begin
      if (rst_n === 1'b1 && irq_quiet[i]) begin
        check(irq[i] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high with IRQ_ENABLE clear", S));
      end
    end
  end

  // ===========================================================================
  // Links between present sockets, absent peers elsewhere
  // ===========================================================================

  for (genvar i = 0; i < NUM_INST; i++) begin : g_source
    for (genvar d = 0; d < NUM_PORTS; d++) begin : g_port
      localparam int unsigned S = INST_SOCKET[i];
      localparam int unsigned N = S ^ (1 << d);
      localparam int          J = inst_of(N);
      localparam int unsigned K = S * NUM_PORTS + d;

      link_plane_pkg::flit_parser leaving;
      tsy_pkt_t                   sent [$];

      initial begin
        leaving = new();
      end

      // Packets leave at the sender's pins on every port. Flits and their
      // packet chunks are counted as the counters count them, and the own
      // transient requests on port 0 stand for every port.
      always @(posedge clk) begin
        if (rst_n !== 1'b1 || !tap_enable) begin
          leaving.clear();
          sent.delete();
        end else if (tx_valid[i][d] === 1'b1) begin
          leaving.feed(tx_data[i][d], tsy_cxs_cntl_t'(tx_cntl[i][d]));
          flits_sent[i][d]++;
          bytes_sent[i][d] += leaving.packet_chunks * CHUNK_BYTES;
          while (leaving.done_q.size() != 0) begin
            tsy_pkt_t pkt;
            pkt = leaving.done_q.pop_front();
            if (d == 0 && pkt.hdr.cls == CLS_REQ && pkt.hdr.src == S) begin
              if (requests_sent[i].exists(pkt.hdr.addr)) begin
                requests_sent[i][pkt.hdr.addr]++;
              end else begin
                requests_sent[i][pkt.hdr.addr] = 1;
              end
            end
            if (pkt.hdr.cls != CLS_LINK) begin
              ref_model.observe_packet(S, d, 1'b1, pkt);
              if (J >= 0) begin
                sent.push_back(pkt);
              end
            end
          end
          leaving.problems.delete();
        end
      end

      if (J >= 0) begin : g_link
        localparam int unsigned FROM = i;
        localparam int unsigned TO   = J;

        link_plane_pkg::flit_parser arriving;

        initial begin
          arriving = new();
        end

        `include "plane_link.svh"

        // Packets arrive at the receiver's pins in the order they left. A
        // line that differs from the one sent is taken as poisoned, as the
        // receiver marks it, and a packet cut by ENDERROR never arrives.
        always @(posedge clk) begin
          if (rst_n !== 1'b1 || !tap_enable) begin
            arriving.clear();
          end else if (rx_valid[J][d] === 1'b1 && arrive_check[K]) begin
            arriving.feed(rx_data[J][d], tsy_cxs_cntl_t'(rx_cntl[J][d]));
            while (arriving.done_q.size() != 0) begin
              tsy_pkt_t pkt;
              tsy_pkt_t original;
              pkt = arriving.done_q.pop_front();
              if (pkt.hdr.cls != CLS_LINK) begin
                check(sent.size() != 0, SRC_TB,
                      $sformatf("link %0d->%0d: packet arrives that never left", S, N));
                if (sent.size() != 0) begin
                  original = sent.pop_front();
                  if (pkt.hdr.has_data && pkt.data != original.data) begin
                    pkt.hdr.poison = 1'b1;
                  end
                  if (!pkt.end_error) begin
                    ref_model.observe_packet(N, d, 1'b0, pkt);
                  end
                end
              end
            end
            arriving.problems.delete();
          end
        end
      end else begin : g_absent
        absent_peer u_absent (
          .clk_i             (clk),
          .rst_ni            (rst_n),
          .socket_i          (S),
          .neighbor_i        (N),
          .drop_ack_i        (peer_drop_ack[K]),
          .drop_req_i        (peer_drop_req[K]),
          .lean_i            (peer_lean[K]),
          .inject_valid_i    (peer_inject_valid[K]),
          .inject_pair_i     (peer_inject_pair[K]),
          .inject_hdr_i      (peer_inject_hdr[K]),
          .inject_done_o     (peer_inject_done[K]),
          .tx_valid_i        (tx_valid[i][d]),
          .tx_data_i         (tx_data[i][d]),
          .tx_cntl_i         (tx_cntl[i][d]),
          .tx_crdrtn_i       (tx_crdrtn[i][d]),
          .tx_activereq_i    (tx_activereq[i][d]),
          .tx_crdgnt_o       (tx_crdgnt[i][d]),
          .tx_crdgntchk_o    (tx_crdgntchk[i][d]),
          .tx_activeack_o    (tx_activeack[i][d]),
          .tx_activeackchk_o (tx_activeackchk[i][d]),
          .tx_deacthint_o    (tx_deacthint[i][d]),
          .rx_valid_o        (rx_valid[i][d]),
          .rx_validchk_o     (rx_validchk[i][d]),
          .rx_data_o         (rx_data[i][d]),
          .rx_datachk_o      (rx_datachk[i][d]),
          .rx_cntl_o         (rx_cntl[i][d]),
          .rx_cntlchk_o      (rx_cntlchk[i][d]),
          .rx_crdrtn_o       (rx_crdrtn[i][d]),
          .rx_crdrtnchk_o    (rx_crdrtnchk[i][d]),
          .rx_activereq_o    (rx_activereq[i][d]),
          .rx_activereqchk_o (rx_activereqchk[i][d]),
          .rx_crdgnt_i       (rx_crdgnt[i][d]),
          .rx_activeack_i    (rx_activeack[i][d])
        );
      end
    end
  end

  // Cycles since any bridge sent a flit
  always @(posedge clk) begin
    bit busy;
    busy = 1'b0;
    for (int i = 0; i < NUM_INST; i++) begin
      busy |= tx_valid[i] != '0;
    end
    quiet_count <= busy ? 0 : quiet_count + 1;
  end

  // ===========================================================================
  // Configuration and line plan
  // ===========================================================================

  function void configure();
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "bad_request";
    end
    void'($value$plusargs("trace=%h", trace_addr));
    rng_seed(seed);
    link_plane_pkg::rng_seed(seed);
    operations = 2;
    // Reads of the recall test wait behind recalls of their set
    watchdog   = test_name == "recalls" ? 12_000 : 8_000;
    recall_operations = 2;
    memory_latency    = MEMORY_LATENCY;
    void'($value$plusargs("ops=%d", operations));
    void'($value$plusargs("recall_ops=%d", recall_operations));
    void'($value$plusargs("memory=%d", memory_latency));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (!(test_name inside {"cntl_parity", "ctrl_parity", "hdr_parity", "data_parity", "end_error",
                            "sequence", "deact_timeout", "store_single", "hdr_double", "line_double",
                            "tc_single", "hf_single", "tc_double", "hf_double", "tokens", "bad_request",
                            "not_joined", "counters", "recalls", "quiesce", "hdr_parity_pair"})) begin
      fail(SRC_TB, $sformatf("unknown test %s", test_name));
    end
    for (int k = 0; k < NUM_LINKS; k++) begin
      fwd_latency[k]  = 1;
      rev_latency[k]  = 1;
      fault_req[k]    = link_plane_pkg::FAULT_NONE;
      arrive_check[k] = 1'b1;
      peer_drop_ack[k]     = 1'b0;
      peer_drop_req[k]     = 1'b0;
      peer_lean[k]         = 1'b0;
      peer_inject_valid[k] = 1'b0;
      peer_inject_pair[k]  = 1'b0;
      peer_inject_hdr[k]   = '0;
    end
    peer_lean[LINK_0_TO_2] = test_name == "counters";
    for (int i = 0; i < NUM_INST; i++) begin
      irq_quiet[i]      = 1'b1;
      credit_hold[i]    = 1'b0;
      crdgnt_flip[i]    = '0;
      activereq_flip[i] = '0;
      tc_flip[i]        = 1'b0;
      hf_flip[i]        = 1'b0;
      rx_flip[i]        = 1'b0;
      for (int d = 0; d < NUM_PORTS; d++) begin
        flits_sent[i][d] = 0;
        bytes_sent[i][d] = 0;
      end
    end
    flip_bank    = 0;
    flip_set     = 0;
    flip_rx_port = 0;
    flip_rx_line = 1'b0;
    flip_rx_inst = 0;
    flip_rx_base = 0;
    flip_mask    = DOUBLE_FLIP;
  endfunction

  function automatic void tc_location(logic [LINE_ADDR_W-1:0] addr, output int unsigned bank,
                                      output int unsigned set);
    bank = (addr[TC_BANK_W-1:0] ^ (addr >> (TC_BANK_W + TC_SET_W))) & (TC_BANKS - 1);
    set  = (addr >> TC_BANK_W) & (TC_SETS - 1);
  endfunction

  function automatic void hf_location(logic [LINE_ADDR_W-1:0] addr, output int unsigned bank,
                                      output int unsigned set);
    bank = (addr[HF_BANK_W-1:0] ^ (addr >> (HF_BANK_W + HF_SET_W))) & (HF_BANKS - 1);
    set  = (addr >> HF_BANK_W) & (HF_SETS - 1);
  endfunction

  // Same sets in both arrays as the probe, which a fenced set would swallow
  function automatic bit near_probe(logic [LINE_ADDR_W-1:0] addr);
    int unsigned bank;
    int unsigned set;
    int unsigned probe_bank;
    int unsigned probe_set;
    tc_location(addr, bank, set);
    tc_location(probe_line, probe_bank, probe_set);
    if (bank == probe_bank && set == probe_set) begin
      return 1'b1;
    end
    hf_location(addr, bank, set);
    hf_location(probe_line, probe_bank, probe_set);
    return bank == probe_bank && set == probe_set;
  endfunction

  // A line of the same sets as the probe line, with the same plane: two
  // tag bits of different two-bit groups above the bank hash flip together
  function automatic logic [LINE_ADDR_W-1:0] set_neighbor(logic [LINE_ADDR_W-1:0] addr);
    return addr ^ (LINE_ADDR_W'(1) << 12) ^ (LINE_ADDR_W'(1) << 14);
  endfunction

  // Every background cluster owns its lines, so no two requesters meet
  function void plan_lines();
    int unsigned next_index;
    probe_line  = make_addr(1, 'h2345, 0);
    probe_other = set_neighbor(probe_line);
    next_index  = 16;
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        for (int g = 0; g <= GROUP_ALL; g++) begin
          group_lines[s][c][g].delete();
        end
      end
    end
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        for (int g = GROUP_PORT0; g <= GROUP_LOCAL; g = g * 2) begin
          int home;
          home = -1;
          case (g)
            GROUP_PORT0: home = s == 0 ? 1 : (s == 1 ? 0 : -1);
            GROUP_PORT1: home = s == 1 ? 3 : (s == 3 ? 1 : -1);
            default:     home = int'(s);
          endcase
          if (home < 0) begin
            continue;
          end
          for (int n = 0; n < int'(LINES_PER_GROUP); n++) begin
            logic [LINE_ADDR_W-1:0] addr;
            do begin
              addr = make_addr(home, next_index * 13 + 5, 0);
              next_index++;
            end while (near_probe(addr));
            group_lines[s][c][g].push_back(addr);
          end
        end
      end
    end
  endfunction

  function void build();
    ref_model = new();
    ref_model.check_bound = 1;
    ref_model.wait_bound  = 8000;
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      meshes[s] = new(s, mesh_vif[s], ref_model);
      homes[s]  = new(s, meshes[s], ref_model);
      homes[s].memory_latency = memory_latency;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        clusters[s][c] = new(s, c, meshes[s], ref_model);
        clusters[s][c].capacity = 2 * LINES_PER_GROUP * 3;
      end
      probe_txn[s] = 0;
    end
  endfunction

  // Forks sit in tasks of their own, so each process keeps its arguments
  task automatic start_socket(int unsigned s);
    fork
      meshes[s].run();
      homes[s].dispatch();
    join_none
    for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
      start_cluster(s, c);
    end
  endtask

  task automatic start_cluster(int unsigned s, int unsigned c);
    fork
      clusters[s][c].dispatch();
    join_none
  endtask

  // ===========================================================================
  // Background traffic
  // ===========================================================================

  // The cluster model clears its own busy flag after its run, before the
  // flush, so the flush is tracked here
  bit background_active [NUM_SOCKETS][BACKGROUND_CLUSTERS];

  task automatic start_run(int unsigned s, int unsigned c);
    background_active[s][c] = 1'b1;
    fork
      begin
        clusters[s][c].run(operations);
        clusters[s][c].flush();
        background_active[s][c] = 1'b0;
      end
    join_none
  endtask

  function bit background_busy();
    foreach (INST_SOCKET[i]) begin
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        if (background_active[INST_SOCKET[i]][c]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Random loads and stores on the chosen groups, every cache emptied after
  task automatic start_background(int unsigned groups, int unsigned socket_mask); /*verilator no_inline_task*/
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      if (!socket_mask[s]) begin
        continue;
      end
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        clusters[s][c].footprint.delete();
        for (int g = GROUP_PORT0; g <= GROUP_LOCAL; g = g * 2) begin
          if ((groups & g) != 0) begin
            foreach (group_lines[s][c][g][n]) begin
              clusters[s][c].footprint.push_back(group_lines[s][c][g][n]);
            end
          end
        end
        if (clusters[s][c].footprint.size() != 0) begin
          start_run(s, c);
        end
      end
    end
  endtask

  // Tokens on a link, or held by a socket that keeps no copy and is not the home
  function bit tokens_unsettled();
    foreach (ref_model.lines[addr]) begin
      if (ref_model.lines[addr].flight != 0) begin
        return 1'b1;
      end
      foreach (INST_SOCKET[i]) begin
        int unsigned s;
        bit          copy;
        s    = INST_SOCKET[i];
        copy = 1'b0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          copy |= ref_model.lines[addr].copy[s][c] != MST_I;
        end
        if (s != home_of(addr) && ref_model.lines[addr].held[s] != 0 && !copy) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task wait_background(string phase, int unsigned quiet = SETTLE_QUIET); /*verilator no_inline_task*/
    longint unsigned start;
    int unsigned     waited;
    start = cycle;
    while (background_busy()) begin
      @(posedge clk);
    end
    waited = 0;
    while ((tokens_unsettled() || quiet_count < quiet) && waited < SETTLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < SETTLE_LIMIT, SRC_TB, $sformatf("%s traffic: tokens unsettled or links busy after %0d cycles",
                                                   phase, waited));
    $display("cycle %0d: %s traffic done after %0d cycles, settled in %0d", cycle, phase, cycle - start, waited);
  endtask

  function longint unsigned operations_done();
    longint unsigned total;
    total = 0;
    foreach (INST_SOCKET[i]) begin
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        total += clusters[INST_SOCKET[i]][c].loads + clusters[INST_SOCKET[i]][c].stores;
      end
    end
    return total;
  endfunction

  // ===========================================================================
  // Error records and interrupt
  // ===========================================================================

  task automatic enable_irq(int unsigned s); /*verilator no_inline_task*/
    irq_quiet[inst_of(s)] = 1'b0;
    reg_write(s, hdr("IRQ_ENABLE_OFFSET"), hdr("IRQ_ENABLE_ERR0_MASK"));
  endtask

  // Location fields that a record is expected to hold
  typedef struct {
    int unsigned record;
    int unsigned code;
    bit          fatal;
    bit          port_only;
    int          port;
    int          way;
    int          set;
    int          bank;
    bit          check_addr;
    logic [LINE_ADDR_W-1:0] addr;
    int unsigned count;
  } record_t;

  function automatic record_t link_record(int unsigned code, bit fatal, int unsigned port);
    record_t expected;
    expected            = '{default: 0};
    expected.code       = code;
    expected.fatal      = fatal;
    expected.port       = port;
    expected.way        = -1;
    expected.check_addr = 1'b1;
    expected.addr       = '0;
    expected.count      = 1;
    return expected;
  endfunction

  function automatic int unsigned record_reg(int unsigned record, string field);
    return hdr($sformatf("ERR%0d_%s_OFFSET", record, field));
  endfunction

  task automatic wait_record(int unsigned s, int unsigned limit, int unsigned record = 0); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned polls;
    polls = 0;
    do begin
      reg_read(s, record_reg(record, "STATUS"), status);
      polls++;
    end while (mget(status, hdr("ERR_STATUS_VALID_MASK")) == 0 && polls < limit);
  endtask

  task automatic check_record(int unsigned s, record_t expected); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned info;
    int unsigned count;
    int unsigned addr_lo;
    int unsigned addr_hi;
    string       where;
    where = $sformatf("socket %0d ERR%0d", s, expected.record);
    reg_read(s, record_reg(expected.record, "STATUS"), status);
    reg_read(s, record_reg(expected.record, "INFO"), info);
    reg_read(s, record_reg(expected.record, "COUNT"), count);
    reg_read(s, record_reg(expected.record, "ADDR_LO"), addr_lo);
    reg_read(s, record_reg(expected.record, "ADDR_HI"), addr_hi);
    $display("cycle %0d: %s status %h info %h count %0d addr %h_%h", cycle, where, status, info, count,
             addr_hi, addr_lo);
    check(mget(status, hdr("ERR_STATUS_VALID_MASK")) == 1, SRC_TB, $sformatf("%s: VALID clear", where));
    check(mget(status, hdr("ERR_STATUS_CODE_MASK")) == expected.code, SRC_TB,
          $sformatf("%s: CODE %h, expected %h", where, mget(status, hdr("ERR_STATUS_CODE_MASK")),
                    expected.code));
    check(mget(status, hdr("ERR_STATUS_FATAL_MASK")) == expected.fatal, SRC_TB,
          $sformatf("%s: FATAL %0d, expected %0d", where, mget(status, hdr("ERR_STATUS_FATAL_MASK")),
                    expected.fatal));
    check(mget(status, hdr("ERR_STATUS_OVERFLOW_MASK")) == (expected.count > 1), SRC_TB,
          $sformatf("%s: OVERFLOW %0d after %0d errors", where, mget(status, hdr("ERR_STATUS_OVERFLOW_MASK")),
                    expected.count));
    check(mget(count, hdr("ERR_COUNT_COUNT_MASK")) == expected.count, SRC_TB,
          $sformatf("%s: COUNT %0d, expected %0d", where, mget(count, hdr("ERR_COUNT_COUNT_MASK")),
                    expected.count));
    if (expected.port_only) begin
      check(mget(info, hdr("ERR_INFO_PORT_MASK")) == expected.port, SRC_TB,
            $sformatf("%s: INFO.PORT %0d, expected %0d", where, mget(info, hdr("ERR_INFO_PORT_MASK")),
                      expected.port));
    end else if (expected.way >= 0) begin
      check(mget(info, hdr("ERR_INFO_WAY_MASK")) == expected.way &&
            mget(info, hdr("ERR_INFO_SET_MASK")) == expected.set &&
            mget(info, hdr("ERR_INFO_BANK_MASK")) == expected.bank, SRC_TB,
            $sformatf("%s: INFO way %0d set %0d bank %0d, expected way %0d set %0d bank %0d", where,
                      mget(info, hdr("ERR_INFO_WAY_MASK")), mget(info, hdr("ERR_INFO_SET_MASK")),
                      mget(info, hdr("ERR_INFO_BANK_MASK")), expected.way, expected.set, expected.bank));
    end else begin
      check(info == (expected.port << hdr("ERR_INFO_PORT_SHIFT")), SRC_TB,
            $sformatf("%s: INFO %h, expected port %0d only", where, info, expected.port));
    end
    if (expected.check_addr) begin
      check(addr_lo == expected.addr[31:0] && addr_hi == 32'(expected.addr[LINE_ADDR_W-1:32]), SRC_TB,
            $sformatf("%s: line address %h_%h, expected %h", where, addr_hi, addr_lo, expected.addr));
    end
  endtask

  // Status, then the write that clears the record and lowers the interrupt
  task automatic check_interrupt(int unsigned s, int unsigned record = 0); /*verilator no_inline_task*/
    int unsigned i;
    int unsigned source;
    i      = inst_of(s);
    source = hdr($sformatf("IRQ_STATUS_ERR%0d_MASK", record));
    check(irq[i] === 1'b1, SRC_TB, $sformatf("socket %0d: irq_o low with a valid enabled record", s));
    reg_expect(s, "IRQ_STATUS", hdr("IRQ_STATUS_OFFSET"), '1, source);
    reg_write(s, record_reg(record, "STATUS"), hdr("ERR_STATUS_VALID_MASK") | hdr("ERR_STATUS_OVERFLOW_MASK"));
    reg_expect(s, $sformatf("ERR%0d_STATUS after the clear", record), record_reg(record, "STATUS"),
               hdr("ERR_STATUS_VALID_MASK") | hdr("ERR_STATUS_OVERFLOW_MASK"), 0);
    reg_expect(s, "IRQ_STATUS after the clear", hdr("IRQ_STATUS_OFFSET"), '1, 0);
    check(irq[i] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high after the record was cleared", s));
    reg_write(s, record_reg(record, "COUNT"), 0);
    reg_expect(s, $sformatf("ERR%0d_COUNT after the write", record), record_reg(record, "COUNT"), '1, 0);
  endtask

  // A record that was not enabled holds VALID and raises nothing
  task automatic check_quiet_record(int unsigned s, int unsigned code, int unsigned port); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned info;
    reg_read(s, hdr("ERR0_STATUS_OFFSET"), status);
    reg_read(s, hdr("ERR0_INFO_OFFSET"), info);
    $display("cycle %0d: socket %0d ERR0 status %h info %h", cycle, s, status, info);
    check(mget(status, hdr("ERR_STATUS_VALID_MASK")) == 1 &&
          mget(status, hdr("ERR_STATUS_CODE_MASK")) == code &&
          mget(info, hdr("ERR_INFO_PORT_MASK")) == port, SRC_TB,
          $sformatf("socket %0d ERR0: status %h info %h, expected code %h on port %0d", s, status, info,
                    code, port));
    reg_expect(s, "IRQ_STATUS with the interrupt disabled", hdr("IRQ_STATUS_OFFSET"), '1, 0);
    check(irq[inst_of(s)] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high while disabled", s));
  endtask

  task automatic check_no_record(int unsigned s, int unsigned record); /*verilator no_inline_task*/
    int unsigned status;
    reg_read(s, hdr($sformatf("ERR%0d_STATUS_OFFSET", record)), status);
    check(mget(status, hdr("ERR_STATUS_VALID_MASK")) == 0, SRC_TB,
          $sformatf("socket %0d: ERR%0d_STATUS %h, expected no error", s, record, status));
  endtask

  task automatic link_status(int unsigned s, int unsigned d, output bit ack, output bit down); /*verilator no_inline_task*/
    int unsigned status;
    reg_read(s, hdr("LINK_STATUS_OFFSET", d), status);
    ack  = mget(status, hdr("LINK_STATUS_LINK_ACK_MASK"));
    down = mget(status, hdr("LINK_STATUS_LINK_DOWN_MASK"));
  endtask

  // ===========================================================================
  // Probe cluster, driven by the test
  // ===========================================================================

  // The probe is a cluster without an agent, so an answer that the cluster
  // model would reject reaches the test instead
  task automatic probe_send(int unsigned s, tsy_mreq_op_e opcode, logic [LINE_ADDR_W-1:0] addr,
                            output int unsigned txn); /*verilator no_inline_task*/
    probe_txn[s] = (probe_txn[s] + 1) % 256;
    txn          = probe_txn[s];
    meshes[s].send(CH_REQ, req_flit(PROBE, BRIDGE_NODE, txn, opcode, addr));
  endtask

  // The answer of one transaction, or null after `limit` cycles
  task automatic probe_answer(int unsigned s, int unsigned txn, int unsigned limit, output mesh_msg answer); /*verilator no_inline_task*/
    mesh_msg msg;
    answer = null;
    for (int unsigned waited = 0; waited < limit && answer == null; waited++) begin
      while (meshes[s].cluster_inbox[PROBE].try_get(msg)) begin
        if (msg.channel == CH_SNP) begin
          tsy_msnp_t snp;
          snp = tsy_msnp_t'(msg.flit[$bits(tsy_msnp_t)-1:0]);
          meshes[s].send(CH_RSP, rsp_flit(PROBE, snp.src, snp.txn, MRSP_SNP_RESP, MST_I, 0));
        end else if (txn_of(msg.flit) == txn) begin
          answer = msg;
        end
      end
      if (answer == null) begin
        @(posedge clk);
      end
    end
  endtask

  task automatic probe_request(int unsigned s, tsy_mreq_op_e opcode, logic [LINE_ADDR_W-1:0] addr,
                               output mesh_msg answer); /*verilator no_inline_task*/
    int unsigned txn;
    probe_send(s, opcode, addr, txn);
    probe_answer(s, txn, ANSWER_LIMIT, answer);
    check(answer != null, SRC_TB, $sformatf("socket %0d probe: request %0d for line %h not answered",
                                            s, opcode, addr));
  endtask

  // A read of a remote line; the data answer is acknowledged and returned
  task automatic probe_read(int unsigned s, logic [LINE_ADDR_W-1:0] addr, output bit answered,
                            output tsy_mdat_t data_answer, output tsy_mrsp_t rsp_answer); /*verilator no_inline_task*/
    mesh_msg answer;
    answered    = 1'b0;
    data_answer = '0;
    rsp_answer  = '0;
    probe_request(s, MREQ_READ_SHARED, addr, answer);
    if (answer == null) begin
      return;
    end
    answered = 1'b1;
    if (answer.channel == CH_DAT) begin
      data_answer = tsy_mdat_t'(answer.flit);
      meshes[s].send(CH_RSP, rsp_flit(PROBE, BRIDGE_NODE, data_answer.txn, MRSP_COMP_ACK, MST_I, 0));
    end else begin
      rsp_answer = tsy_mrsp_t'(answer.flit[$bits(tsy_mrsp_t)-1:0]);
    end
  endtask

  // A clean copy leaves with an evict, a responsible one with its data
  task automatic probe_release(int unsigned s, logic [LINE_ADDR_W-1:0] addr, tsy_mdat_t held); /*verilator no_inline_task*/
    mesh_msg   answer;
    tsy_mdat_t write;
    int unsigned txn;
    if (has_responsibility(held.state)) begin
      probe_send(s, MREQ_WRITE_BACK, addr, txn);
      write        = tsy_mdat_t'(dat_flit(PROBE, BRIDGE_NODE, txn, MDAT_WRITE_DATA, held.state, held.dirty,
                                          held.data));
      write.poison = held.poison;
      meshes[s].send(CH_DAT, mflit_t'(write));
    end else begin
      probe_send(s, MREQ_EVICT, addr, txn);
    end
    probe_answer(s, txn, ANSWER_LIMIT, answer);
    check(answer != null && answer.channel == CH_RSP && opcode_of(answer.flit) == MRSP_COMP, SRC_TB,
          $sformatf("socket %0d probe: release of %h not completed with MRSP_COMP", s, addr));
  endtask

  // A clean read: the data is checked by the model and the copy released
  task automatic probe_clean_read(int unsigned s, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    bit        answered;
    tsy_mdat_t data_answer;
    tsy_mrsp_t rsp_answer;
    probe_read(s, addr, answered, data_answer, rsp_answer);
    if (!answered) begin
      return;
    end
    check(data_answer.opcode == MDAT_COMP_DATA && data_answer.tgt == PROBE && !data_answer.poison, SRC_TB,
          $sformatf("socket %0d probe: read of %h answered with response %0d, data poison %0d", s, addr,
                    rsp_answer.opcode, data_answer.poison));
    if (data_answer.tgt == PROBE) begin
      ref_model.copy_granted(s, PROBE, addr, data_answer.state, 1'b1, data_answer.data);
      probe_release(s, addr, data_answer);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic wait_fault(int unsigned link, int unsigned limit); /*verilator no_inline_task*/
    int unsigned waited;
    waited = 0;
    while (fault_count[link] == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    fault_req[link] = link_plane_pkg::FAULT_NONE;
    check(fault_count[link] == 1, SRC_TB, $sformatf("link %0d: %0d faults applied, expected 1", link,
                                                    fault_count[link]));
  endtask

  // A control or header parity error on port 0 from socket 0 to socket 1.
  // The read that carries it is lost with the link, and its timeout is set
  // beyond the end of the test so that it never escalates.
  task automatic test_link_down(int unsigned code, int unsigned fault); /*verilator no_inline_task*/
    record_t     expected;
    bit          ack;
    bit          down;
    int unsigned polls;
    int unsigned txn;
    enable_irq(1);
    arrive_check[LINK_0_TO_1] = 1'b0;
    fault_req[LINK_0_TO_1]    = fault;
    probe_send(0, MREQ_READ_SHARED, probe_line, txn);
    wait_fault(LINK_0_TO_1, 2000);
    wait_record(1, RECORD_POLLS);

    // The receiver records the error and takes its port down at once
    expected = link_record(code, 1'b1, 0);
    check_record(1, expected);
    link_status(1, 0, ack, down);
    check(!ack && down, SRC_TB, $sformatf("socket 1 port 0: LINK_ACK %0d LINK_DOWN %0d after the error", ack,
                                          down));
    check_interrupt(1);

    // The sender sees the acknowledge fall in RUN
    polls = 0;
    do begin
      link_status(0, 0, ack, down);
      polls++;
    end while (!down && polls < 50);
    check(!ack && down, SRC_TB, $sformatf("socket 0 port 0: LINK_ACK %0d LINK_DOWN %0d after the peer went down",
                                          ack, down));
    check_quiet_record(0, CODE_SEQUENCE, 0);
  endtask

  // Data parity on the answer from socket 1 to socket 0
  task automatic test_data_parity(); /*verilator no_inline_task*/
    bit        answered;
    tsy_mdat_t data_answer;
    tsy_mrsp_t rsp_answer;
    record_t   expected;
    enable_irq(0);
    fault_req[LINK_1_TO_0] = link_plane_pkg::FAULT_DATA;
    probe_read(0, probe_line, answered, data_answer, rsp_answer);
    wait_fault(LINK_1_TO_0, 100);
    if (answered) begin
      check(data_answer.opcode == MDAT_COMP_DATA && data_answer.tgt == PROBE && data_answer.poison, SRC_TB,
            $sformatf("socket 0 probe: read of %h answered with response %0d, data poison %0d", probe_line,
                      rsp_answer.opcode, data_answer.poison));
      if (data_answer.tgt == PROBE) begin
        ref_model.copy_granted(0, PROBE, probe_line, data_answer.state, 1'b0, '0);
        probe_release(0, probe_line, data_answer);
      end
    end
    wait_record(0, RECORD_POLLS);
    expected = link_record(CODE_DATA_PARITY, 1'b0, 0);
    check_record(0, expected);
    check_interrupt(0);
  endtask

  // ENDERROR on the read from socket 0 to socket 1, recovered by the timeout
  task automatic test_end_error(); /*verilator no_inline_task*/
    record_t     expected;
    int unsigned retries_before;
    int unsigned retries_after;
    enable_irq(1);
    reg_read(0, hdr("CNT_RETRIES_OFFSET"), retries_before);
    fault_req[LINK_0_TO_1] = link_plane_pkg::FAULT_END;
    probe_clean_read(0, probe_line);
    wait_fault(LINK_0_TO_1, 100);
    wait_record(1, RECORD_POLLS);
    expected = link_record(CODE_END_ERROR, 1'b1, 0);
    check_record(1, expected);
    check_interrupt(1);
    reg_read(0, hdr("CNT_RETRIES_OFFSET"), retries_after);
    check(retries_after > retries_before, SRC_TB,
          $sformatf("socket 0: CNT_RETRIES %0d before and %0d after the lost read", retries_before,
                    retries_after));
  endtask

  // Flips way 0 of the probe line's set in the token cache or the home
  // filter of socket s with the bits of flip_mask
  task automatic flip_tag_set(bit filter, int unsigned s, output int unsigned bank,
                              output int unsigned set); /*verilator no_inline_task*/
    int unsigned i;
    i = inst_of(s);
    if (filter) begin
      hf_location(probe_line, bank, set);
    end else begin
      tc_location(probe_line, bank, set);
    end
    flip_bank = bank;
    flip_set  = set;
    if (filter) begin
      hf_flip[i] = 1'b1;
    end else begin
      tc_flip[i] = 1'b1;
    end
    repeat (2) @(posedge clk);
    hf_flip[i] = 1'b0;
    tc_flip[i] = 1'b0;
  endtask

  // Two reads that meet the fenced token cache set at socket 0, or two home
  // snoops that meet the fenced home filter set at socket 1
  task automatic test_tag_double(bit filter); /*verilator no_inline_task*/
    record_t     expected;
    int unsigned s;
    int unsigned bank;
    int unsigned set;
    s = filter ? 1 : 0;
    enable_irq(s);
    flip_tag_set(filter, s, bank, set);
    foreach (lost_lines[n]) begin
      if (filter) begin
        fenced_home_snoop(s, lost_lines[n]);
      end else begin
        poisoned_read(s, lost_lines[n]);
      end
      if (n == 0) begin
        wait_record(s, RECORD_POLLS);
        expected            = link_record(filter ? CODE_HF_DOUBLE : CODE_TC_DOUBLE, 1'b1, 0);
        expected.way        = 0;
        expected.set        = set;
        expected.bank       = bank;
        expected.check_addr = 1'b1;
        expected.addr       = probe_line;
        check_record(s, expected);
      end
    end
    repeat (RECORD_DELAY) @(posedge clk);
    reg_expect(s, filter ? "ERR0_COUNT after the second snoop" : "ERR0_COUNT after the second read",
               hdr("ERR0_COUNT_OFFSET"), '1, 1);
    check_interrupt(s);
  endtask

  // A read of a line in a fenced token cache set completes with poison
  task automatic poisoned_read(int unsigned s, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    bit        answered;
    tsy_mdat_t data_answer;
    tsy_mrsp_t rsp_answer;
    probe_read(s, addr, answered, data_answer, rsp_answer);
    if (!answered) begin
      return;
    end
    check(data_answer.opcode == MDAT_COMP_DATA && data_answer.tgt == PROBE && data_answer.poison, SRC_TB,
          $sformatf("socket %0d probe: read of %h in a fenced set answered with response %0d, data poison %0d",
                    s, addr, rsp_answer.opcode, data_answer.poison));
    if (data_answer.tgt == PROBE) begin
      probe_release(s, addr, data_answer);
    end
  endtask

  // The snoop goes out under the home model's own transaction numbers
  task automatic fenced_home_snoop(int unsigned s, logic [LINE_ADDR_W-1:0] addr); /*verilator no_inline_task*/
    int unsigned txn;
    mesh_msg     answer;
    tsy_mdat_t   data_answer;
    mailbox #(mesh_msg) box;
    txn = homes[s].new_txn();
    box = homes[s].answers.box(homes[s].answers.key(BRIDGE_NODE, txn, ANS_SNOOP));
    meshes[s].send(CH_SNP, snp_flit(HOME_NODE, BRIDGE_NODE, txn, MSNP_HOME_SHARED, addr));
    answer = null;
    for (int unsigned waited = 0; waited < ANSWER_LIMIT && answer == null; waited++) begin
      if (!box.try_get(answer)) begin
        answer = null;
        @(posedge clk);
      end
    end
    homes[s].free_txn(txn);
    check(answer != null, SRC_TB, $sformatf("socket %0d: home snoop of %h not answered", s, addr));
    if (answer == null) begin
      return;
    end
    data_answer = tsy_mdat_t'(answer.flit);
    check(answer.channel == CH_DAT && data_answer.opcode == MDAT_SNP_RESP_DATA && data_answer.state == MST_SC &&
          data_answer.poison, SRC_TB,
          $sformatf("socket %0d: home snoop of %h in a fenced set answered on channel %0d with opcode %0d, state %s, poison %0d",
                    s, addr, answer.channel, opcode_of(answer.flit), state_name(data_answer.state),
                    data_answer.poison));
  endtask

  // A read of a local line and a cluster's line write, both refused
  task automatic test_bad_request(); /*verilator no_inline_task*/
    mesh_msg   answer;
    record_t   expected;
    logic [LINE_ADDR_W-1:0] local_line;
    enable_irq(0);
    local_line = make_addr(0, 'h3456, 0);
    probe_request(0, MREQ_READ_SHARED, local_line, answer);
    expect_error_answer(0, answer, "read of a local line");
    probe_request(0, MREQ_WRITE_LINE, probe_line, answer);
    expect_error_answer(0, answer, "line write from a cluster");
    repeat (RECORD_DELAY) @(posedge clk);
    expected            = link_record(CODE_BAD_REQUEST, 1'b0, 0);
    expected.check_addr = 1'b1;
    expected.addr       = local_line;
    expected.count      = 2;
    check_record(0, expected);
    check_interrupt(0);
  endtask

  function automatic void expect_error_answer(int unsigned s, mesh_msg answer, string what);
    if (answer == null) begin
      return;
    end
    check(answer.channel == CH_RSP && opcode_of(answer.flit) == MRSP_ERROR && tgt_of(answer.flit) == PROBE,
          SRC_TB, $sformatf("socket %0d probe: %s answered on channel %0d with opcode %0d", s, what,
                            answer.channel, opcode_of(answer.flit)));
  endfunction

  // Socket 3 is linked but has not joined
  task automatic test_not_joined(); /*verilator no_inline_task*/
    mesh_msg answer;
    record_t expected;
    enable_irq(3);
    probe_request(3, MREQ_READ_SHARED, probe_line, answer);
    expect_error_answer(3, answer, "read before the join");
    probe_request(3, MREQ_EVICT, probe_other, answer);
    expect_error_answer(3, answer, "evict before the join");
    repeat (RECORD_DELAY) @(posedge clk);
    expected            = link_record(CODE_NOT_JOINED, 1'b0, 0);
    expected.check_addr = 1'b1;
    expected.addr       = probe_line;
    expected.count      = 2;
    check_record(3, expected);
    check_interrupt(3);
    join_domain(3);
  endtask

  // ===========================================================================
  // Pin faults and misbehaving peers
  // ===========================================================================

  // Check bits inverted from one falling edge for a number of cycles
  task automatic flip_crdgnt_check(int unsigned s, int unsigned d, int unsigned cycles); /*verilator no_inline_task*/
    @(negedge clk);
    crdgnt_flip[inst_of(s)][d] = 1'b1;
    repeat (cycles) @(negedge clk);
    crdgnt_flip[inst_of(s)][d] = 1'b0;
  endtask

  task automatic flip_activereq_check(int unsigned s, int unsigned d, int unsigned cycles); /*verilator no_inline_task*/
    @(negedge clk);
    activereq_flip[inst_of(s)][d] = 1'b1;
    repeat (cycles) @(negedge clk);
    activereq_flip[inst_of(s)][d] = 1'b0;
  endtask

  task automatic expect_port_running(int unsigned s, int unsigned d, string when); /*verilator no_inline_task*/
    bit ack;
    bit down;
    link_status(s, d, ack, down);
    check(ack && !down, SRC_TB, $sformatf("socket %0d port %0d: LINK_ACK %0d LINK_DOWN %0d %s", s, d, ack, down,
                                          when));
  endtask

  // Credit grant and activation request parity on port 0 of socket 0. One
  // cycle of a bad ACTIVEREQ check is tolerated, two are an error.
  task automatic test_ctrl_parity(); /*verilator no_inline_task*/
    record_t expected;
    enable_irq(0);
    flip_crdgnt_check(0, 0, 1);
    wait_record(0, RECORD_POLLS);
    expected = link_record(CODE_CTRL_PARITY, 1'b1, 0);
    check_record(0, expected);
    expect_port_running(0, 0, "after a CRDGNT check error");
    check_interrupt(0);
    probe_clean_read(0, probe_line);

    flip_activereq_check(0, 0, 1);
    repeat (RECORD_DELAY) @(posedge clk);
    check_no_record(0, 0);
    flip_activereq_check(0, 0, 2);
    wait_record(0, RECORD_POLLS);
    check_record(0, expected);
    expect_port_running(0, 0, "after an ACTIVEREQ check error");
    check_interrupt(0);
    probe_clean_read(0, probe_line);
  endtask

  // Software takes a port through LINK_EN and brings it up again
  task automatic relink_port(int unsigned s, int unsigned d, int unsigned link); /*verilator no_inline_task*/
    bit          ack;
    bit          down;
    int unsigned polls;
    reg_write(s, hdr("LINK_CTL_OFFSET", d), 0);
    repeat (20) @(posedge clk);
    peer_drop_ack[link] = 1'b0;
    peer_drop_req[link] = 1'b0;
    set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_EN_MASK"));
    set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_REQ_MASK"));
    polls = 0;
    do begin
      link_status(s, d, ack, down);
      polls++;
    end while (!(ack && !down) && polls < 200);
    check(ack && !down, SRC_TB, $sformatf("socket %0d port %0d: not acknowledged after the link-up sequence", s, d));
    set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_UP_MASK"));
  endtask

  task automatic expect_states(int unsigned s, int unsigned d, int unsigned tx_state, int unsigned rx_state); /*verilator no_inline_task*/
    int unsigned status;
    reg_read(s, hdr("LINK_STATUS_OFFSET", d), status);
    check(mget(status, hdr("LINK_STATUS_TX_STATE_MASK")) == tx_state &&
          mget(status, hdr("LINK_STATUS_RX_STATE_MASK")) == rx_state &&
          mget(status, hdr("LINK_STATUS_LINK_DOWN_MASK")) == 1, SRC_TB,
          $sformatf("socket %0d port %0d: LINK_STATUS %h, expected TX_STATE %0d RX_STATE %0d and LINK_DOWN", s, d,
                    status, tx_state, rx_state));
  endtask

  // The absent peer of socket 3 port 0 drops its acknowledge in RUN
  task automatic test_sequence(); /*verilator no_inline_task*/
    record_t expected;
    enable_irq(3);
    peer_drop_ack[LINK_3_TO_2] = 1'b1;
    wait_record(3, 50);
    repeat (RECORD_DELAY) @(posedge clk);
    expected = link_record(CODE_SEQUENCE, 1'b1, 0);
    check_record(3, expected);
    reg_expect(3, "LINK_STATUS.TX_STATE after the acknowledge fell", hdr("LINK_STATUS_OFFSET", 0),
               hdr("LINK_STATUS_TX_STATE_MASK") | hdr("LINK_STATUS_LINK_DOWN_MASK"),
               hdr("LINK_STATUS_LINK_DOWN_MASK"));
    check_interrupt(3);
    relink_port(3, 0, LINK_3_TO_2);
  endtask

  // The absent peer of socket 3 port 0 deactivates and keeps its credits
  task automatic test_deact_timeout(); /*verilator no_inline_task*/
    record_t         expected;
    longint unsigned start;
    int unsigned     status;
    enable_irq(3);
    reg_write(3, hdr("DEACT_TIMEOUT_OFFSET"), DEACT_CYCLES);
    @(negedge clk);
    peer_drop_req[LINK_3_TO_2] = 1'b1;
    start = cycle;
    while (cycle < start + DEACT_CYCLES - 20) begin
      @(posedge clk);
    end
    check_no_record(3, 0);
    reg_expect(3, "LINK_STATUS.RX_STATE while the peer deactivates", hdr("LINK_STATUS_OFFSET", 0),
               hdr("LINK_STATUS_RX_STATE_MASK"), hdr("CXS_DEACTIVATE") << hdr("LINK_STATUS_RX_STATE_SHIFT"));
    wait_record(3, 60);
    $display("cycle %0d: socket 3 DEACTIVATE timeout recorded %0d cycles after the request fell", cycle,
             cycle - start);
    repeat (RECORD_DELAY) @(posedge clk);
    expected = link_record(CODE_DEACT_TIMEOUT, 1'b1, 0);
    check_record(3, expected);
    reg_read(3, hdr("LINK_STATUS_OFFSET", 0), status);
    check(mget(status, hdr("LINK_STATUS_RX_STATE_MASK")) == hdr("CXS_STOP") &&
          mget(status, hdr("LINK_STATUS_LINK_DOWN_MASK")) == 1, SRC_TB,
          $sformatf("socket 3 port 0: LINK_STATUS %h after the timeout, expected RX_STATE STOP and LINK_DOWN", status));
    check_interrupt(3);
    reg_write(3, hdr("DEACT_TIMEOUT_OFFSET"), hdr("DEACT_TIMEOUT_CYCLES_RESET"));
    relink_port(3, 0, LINK_3_TO_2);
  endtask

  // One header from an absent peer, or the same header twice in one flit
  // with a parity error in each
  task automatic peer_send(int unsigned link, tsy_hdr_t packet, bit pair, string what); /*verilator no_inline_task*/
    int unsigned waited;
    peer_inject_hdr[link]   = packet;
    peer_inject_pair[link]  = pair;
    peer_inject_valid[link] = 1'b1;
    waited = 0;
    while (peer_inject_done[link] !== 1'b1 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    peer_inject_valid[link] = 1'b0;
    peer_inject_pair[link]  = 1'b0;
    check(waited < 200, SRC_TB, $sformatf("absent peer of link %0d: %s never sent", link, what));
  endtask

  // Both packet starts of one flit from the absent peer of socket 0 port 1
  // fail their header parity. Each counts, the second sets OVERFLOW, and the
  // port goes down until LINK_EN is cleared.
  task automatic test_hdr_parity_pair(); /*verilator no_inline_task*/
    record_t  expected;
    tsy_hdr_t packet;
    bit       ack;
    bit       down;
    enable_irq(0);
    packet        = '0;
    packet.cls    = CLS_LINK;
    packet.opcode = OP_LC_CREDIT;
    packet.src    = SOCKET_W'(2);
    packet.dst    = SOCKET_W'(0);
    peer_send(LINK_0_TO_2, packet, 1'b1, "header pair");
    wait_record(0, RECORD_POLLS);
    expected       = link_record(CODE_HDR_PARITY, 1'b1, 1);
    expected.count = 2;
    check_record(0, expected);
    link_status(0, 1, ack, down);
    check(!ack && down, SRC_TB, $sformatf("socket 0 port 1: LINK_ACK %0d LINK_DOWN %0d after the error", ack,
                                          down));
    check_interrupt(0);
    relink_port(0, 1, LINK_0_TO_2);
    probe_clean_read(0, probe_line);
  endtask

  // OP_TOKENS from the absent peer of socket 0 port 1 for a local line of
  // socket 0 that has no home filter way
  task automatic test_tokens(); /*verilator no_inline_task*/
    record_t                expected;
    tsy_hdr_t               packet;
    logic [LINE_ADDR_W-1:0] line;
    enable_irq(0);
    line            = make_addr(0, 'h3457, 0);
    packet          = '0;
    packet.cls      = CLS_WB;
    packet.opcode   = OP_TOKENS;
    packet.src      = SOCKET_W'(2);
    packet.dst      = SOCKET_W'(0);
    packet.addr     = line;
    packet.tokens   = TOKEN_W'(1);
    peer_send(LINK_0_TO_2, packet, 1'b0, "tokens");
    wait_record(0, RECORD_POLLS);
    expected            = link_record(CODE_TOKENS, 1'b0, 0);
    expected.check_addr = 1'b1;
    expected.addr       = line;
    check_record(0, expected);
    check_interrupt(0);
    probe_clean_read(0, probe_line);
  endtask

  // ===========================================================================
  // Stored headers and lines
  // ===========================================================================

  task automatic arm_rx_flip(int unsigned s, int unsigned d, bit line, int unsigned mask); /*verilator no_inline_task*/
    flip_mask             = mask;
    flip_rx_port          = d;
    flip_rx_line          = line;
    flip_rx_inst          = inst_of(s);
    flip_rx_base          = rx_flip_count[flip_rx_inst];
    rx_flip[flip_rx_inst] = 1'b1;
  endtask

  task automatic wait_rx_flip(int unsigned limit); /*verilator no_inline_task*/
    int unsigned waited;
    waited = 0;
    while (rx_flip_count[flip_rx_inst] == flip_rx_base && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    rx_flip[flip_rx_inst] = 1'b0;
    check(rx_flip_count[flip_rx_inst] - flip_rx_base == 1, SRC_TB,
          $sformatf("%0d stored words flipped, expected 1", rx_flip_count[flip_rx_inst] - flip_rx_base));
  endtask

  function automatic record_t store_record(int unsigned record, int unsigned code, bit fatal, int unsigned port);
    record_t expected;
    expected            = link_record(code, fatal, port);
    expected.record     = record;
    expected.port_only  = 1'b1;
    expected.check_addr = 1'b0;
    return expected;
  endfunction

  // One bit of the read request stored at socket 1 port 0
  task automatic test_store_single(); /*verilator no_inline_task*/
    record_t expected;
    irq_quiet[inst_of(1)] = 1'b0;
    reg_write(1, hdr("IRQ_ENABLE_OFFSET"), hdr("IRQ_ENABLE_ERR1_MASK"));
    arm_rx_flip(1, 0, 1'b0, SINGLE_FLIP);
    probe_clean_read(0, probe_line);
    wait_rx_flip(100);
    repeat (RECORD_DELAY) @(posedge clk);
    expected = store_record(1, CODE_STORE_SINGLE, 1'b0, 0);
    check_record(1, expected);
    check_no_record(1, 0);
    check_interrupt(1, 1);
  endtask

  // Two bits of the same request: it is dropped and sent again after the
  // timeout, and the port keeps running
  task automatic test_hdr_double(); /*verilator no_inline_task*/
    record_t expected;
    enable_irq(1);
    arm_rx_flip(1, 0, 1'b0, DOUBLE_FLIP);
    probe_clean_read(0, probe_line);
    wait_rx_flip(100);
    wait_record(1, RECORD_POLLS);
    expected = store_record(0, CODE_HDR_DOUBLE, 1'b1, 0);
    check_record(1, expected);
    expect_port_running(1, 0, "after a dropped header");
    check_interrupt(1);
  endtask

  // Two bits of the line that answers the read at socket 0 port 0
  task automatic test_line_double(); /*verilator no_inline_task*/
    bit        answered;
    tsy_mdat_t data_answer;
    tsy_mrsp_t rsp_answer;
    record_t   expected;
    enable_irq(0);
    arm_rx_flip(0, 0, 1'b1, DOUBLE_FLIP);
    probe_read(0, probe_line, answered, data_answer, rsp_answer);
    wait_rx_flip(100);
    if (answered) begin
      check(data_answer.opcode == MDAT_COMP_DATA && data_answer.tgt == PROBE && data_answer.poison, SRC_TB,
            $sformatf("socket 0 probe: read of %h answered with response %0d, data poison %0d", probe_line,
                      rsp_answer.opcode, data_answer.poison));
      if (data_answer.tgt == PROBE) begin
        ref_model.copy_granted(0, PROBE, probe_line, data_answer.state, 1'b0, '0);
        probe_release(0, probe_line, data_answer);
      end
    end
    wait_record(0, RECORD_POLLS);
    expected = store_record(0, CODE_LINE_DOUBLE, 1'b0, 0);
    check_record(0, expected);
    expect_port_running(0, 0, "after a poisoned line");
    check_interrupt(0);
  endtask

  // ===========================================================================
  // Corrected tag errors and the interrupt controls
  // ===========================================================================

  // One bit of way 0 of the probe's token cache set at socket 0 or home
  // filter set at socket 1. The read goes on with the corrected set.
  task automatic test_tag_single(bit filter); /*verilator no_inline_task*/
    record_t     expected;
    int unsigned s;
    int unsigned i;
    int unsigned bank;
    int unsigned set;
    s = filter ? 1 : 0;
    i = inst_of(s);
    flip_mask = SINGLE_FLIP;
    flip_tag_set(filter, s, bank, set);
    probe_clean_read(0, probe_line);
    repeat (RECORD_DELAY) @(posedge clk);
    expected            = link_record(CODE_TAG_SINGLE, 1'b0, 0);
    expected.record     = 1;
    expected.way        = 0;
    expected.set        = set;
    expected.bank       = bank;
    expected.check_addr = 1'b1;
    expected.addr       = probe_line;
    check_record(s, expected);
    check_no_record(s, 0);

    // Disabled, then enabled for the other record only, then for this one
    check(irq[i] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high with IRQ_ENABLE clear", s));
    reg_expect(s, "IRQ_STATUS with IRQ_ENABLE clear", hdr("IRQ_STATUS_OFFSET"), '1, 0);
    reg_write(s, hdr("IRQ_ENABLE_OFFSET"), hdr("IRQ_ENABLE_ERR0_MASK"));
    repeat (2) @(posedge clk);
    check(irq[i] === 1'b0, SRC_TB, $sformatf("socket %0d: irq_o high with only ERR0 enabled", s));
    reg_expect(s, "IRQ_STATUS with only ERR0 enabled", hdr("IRQ_STATUS_OFFSET"), '1, 0);
    irq_quiet[i] = 1'b0;
    reg_write(s, hdr("IRQ_ENABLE_OFFSET"), hdr("IRQ_ENABLE_ERR0_MASK") | hdr("IRQ_ENABLE_ERR1_MASK"));
    repeat (2) @(posedge clk);
    check_interrupt(s, 1);
    reg_write(s, hdr("IRQ_ENABLE_OFFSET"), 0);
    irq_quiet[i] = 1'b1;
  endtask

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A port behind the lean peer can wait most of its credit gap with a
  // flit queued, so the links must stay quiet for longer than that gap
  task automatic wait_quiet(); /*verilator no_inline_task*/
    int unsigned waited;
    int unsigned quiet;
    quiet  = peer_lean[LINK_0_TO_2] ? LEAN_QUIET_CYCLES : QUIET_CYCLES;
    waited = 0;
    while ((quiet_count < quiet || tokens_unsettled()) && waited < QUIET_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < QUIET_LIMIT, SRC_TB, $sformatf("links never quiet for %0d cycles", quiet));
  endtask

  task automatic counter_expect(int unsigned s, string name, int unsigned addr, longint unsigned expected); /*verilator no_inline_task*/
    int unsigned value;
    reg_read(s, addr, value);
    check(value == 32'(expected), SRC_TB,
          $sformatf("socket %0d: %s reads %0d, the testbench counted %0d", s, name, value, expected));
  endtask

  // Flits, bytes, escalations and recalls against the pins and the model
  task automatic check_counters(string phase); /*verilator no_inline_task*/
    $display("cycle %0d: counters %s", cycle, phase);
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      for (int d = 0; d < NUM_PORTS; d++) begin
        counter_expect(s, $sformatf("CNT_FLITS[%0d]", d), hdr("CNT_FLITS_OFFSET", d), flits_sent[i][d]);
        counter_expect(s, $sformatf("CNT_BYTES[%0d]", d), hdr("CNT_BYTES_OFFSET", d), bytes_sent[i][d]);
      end
      counter_expect(s, "CNT_ESCALATIONS", hdr("CNT_ESCALATIONS_OFFSET"), ref_model.escalated[s]);
      counter_expect(s, "CNT_RECALLS", hdr("CNT_RECALLS_OFFSET"), ref_model.recalled[s]);
    end
  endtask

  // Only the port into the lean peer waits for class credit
  task automatic check_stalls(); /*verilator no_inline_task*/
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      for (int d = 0; d < NUM_PORTS; d++) begin
        int unsigned value;
        reg_read(s, hdr("CNT_STALLS_OFFSET", d), value);
        $display("cycle %0d: socket %0d CNT_STALLS[%0d] %0d", cycle, s, d, value);
        if (s * NUM_PORTS + d == LINK_0_TO_2) begin
          check(value > 0 && value <= cycle, SRC_TB,
                $sformatf("socket %0d: CNT_STALLS[%0d] %0d behind a lean peer after %0d cycles", s, d, value,
                          cycle));
        end else begin
          check(value == 0, SRC_TB, $sformatf("socket %0d: CNT_STALLS[%0d] %0d with ample credit", s, d, value));
        end
      end
    end
  endtask

  function automatic int unsigned repeated_requests(int unsigned i);
    int unsigned total;
    total = 0;
    foreach (requests_sent[i][addr]) begin
      total += requests_sent[i][addr] - 1;
    end
    return total;
  endfunction

  // A read of socket 0 under a short timeout, the only request in flight,
  // so every repeat of its address on the link is a retry
  task automatic check_retries(); /*verilator no_inline_task*/
    int unsigned retries_start;
    int unsigned retries_end;
    int unsigned seen;
    int unsigned i;
    i = inst_of(0);
    reg_read(0, hdr("CNT_RETRIES_OFFSET"), retries_start);
    requests_sent[i].delete();
    set_timeout(0, RETRY_TIMEOUT);
    probe_clean_read(0, probe_line);
    wait_quiet();
    set_timeout(0, DEFAULT_TIMEOUT);
    reg_read(0, hdr("CNT_RETRIES_OFFSET"), retries_end);
    seen = repeated_requests(i);
    $display("cycle %0d: socket 0 sent %0d retries under a timeout of %0d", cycle, seen, RETRY_TIMEOUT);
    check(seen > 0, SRC_TB, $sformatf("socket 0: no retry under a timeout of %0d cycles", RETRY_TIMEOUT));
    check(retries_end - retries_start == seen, SRC_TB,
          $sformatf("socket 0: CNT_RETRIES rose by %0d, the testbench saw %0d retries", retries_end - retries_start,
                    seen));
    counter_expect(0, "CNT_ESCALATIONS", hdr("CNT_ESCALATIONS_OFFSET"), ref_model.escalated[0]);
  endtask

  // Nothing counts while CNT_CTL.ENABLE is clear, and a write sets the count
  task automatic check_counter_enable(); /*verilator no_inline_task*/
    int unsigned     frozen_flits [NUM_PORTS];
    int unsigned     frozen_bytes [NUM_PORTS];
    longint unsigned sent_before;
    int unsigned     i;
    i = inst_of(0);
    reg_write(0, hdr("CNT_CTL_OFFSET"), 0);
    sent_before = flits_sent[i][0];
    for (int d = 0; d < NUM_PORTS; d++) begin
      reg_read(0, hdr("CNT_FLITS_OFFSET", d), frozen_flits[d]);
      reg_read(0, hdr("CNT_BYTES_OFFSET", d), frozen_bytes[d]);
    end
    probe_clean_read(0, probe_line);
    wait_quiet();
    check(flits_sent[i][0] > sent_before, SRC_TB, "socket 0: no flit sent while the counters were disabled");
    for (int d = 0; d < NUM_PORTS; d++) begin
      counter_expect(0, $sformatf("CNT_FLITS[%0d] while disabled", d), hdr("CNT_FLITS_OFFSET", d), frozen_flits[d]);
      counter_expect(0, $sformatf("CNT_BYTES[%0d] while disabled", d), hdr("CNT_BYTES_OFFSET", d), frozen_bytes[d]);
      reg_write(0, hdr("CNT_FLITS_OFFSET", d), 32'(flits_sent[i][d]));
      reg_write(0, hdr("CNT_BYTES_OFFSET", d), 32'(bytes_sent[i][d]));
    end
    reg_write(0, hdr("CNT_CTL_OFFSET"), hdr("CNT_CTL_ENABLE_MASK"));
    for (int d = 0; d < NUM_PORTS; d++) begin
      counter_expect(0, $sformatf("CNT_FLITS[%0d] after the write", d), hdr("CNT_FLITS_OFFSET", d),
                     flits_sent[i][d]);
      counter_expect(0, $sformatf("CNT_BYTES[%0d] after the write", d), hdr("CNT_BYTES_OFFSET", d),
                     bytes_sent[i][d]);
    end
  endtask

  // Lines of one home filter set at socket 1 that fall in two token cache
  // sets at socket 0. Bits 12 to 22 in steps of two change only the tags of
  // both arrays, and an even number of them keeps the plane. Bit 11 moves the
  // token cache bank, whose fold takes one more tag bit than the home
  // filter's, and bit 13 beside it keeps the plane.
  function automatic void recall_lines(output logic [LINE_ADDR_W-1:0] lines [$]);
    logic [LINE_ADDR_W-1:0] base;
    base = make_addr(1, 'h1357, 0);
    lines.delete();
    for (int pick = 0; pick < 64 && lines.size() < RECALL_LINES; pick++) begin
      logic [LINE_ADDR_W-1:0] addr;
      if ($countones(6'(pick)) % 2 == 1) begin
        continue;
      end
      addr = base;
      for (int b = 0; b < 6; b++) begin
        if (pick[b]) begin
          addr ^= LINE_ADDR_W'(1) << (12 + 2 * b);
        end
      end
      if (pick[1]) begin
        addr ^= (LINE_ADDR_W'(1) << 11) | (LINE_ADDR_W'(1) << 13);
      end
      lines.push_back(addr);
    end
  endfunction

  bit recall_active [RECALL_CLUSTERS];

  // Every recall cluster loads each of its lines once, so the set overflows
  // however the random operations fall, then runs them and empties its cache
  task automatic start_recall(int unsigned index, logic [LINE_ADDR_W-1:0] own [$]);
    plane_cluster cluster;
    cluster               = clusters[0][RECALL_CLUSTER + index];
    recall_active[index]  = 1'b1;
    cluster.store_percent = 10;
    cluster.footprint     = own;
    fork
      begin
        foreach (own[n]) begin
          cluster.load(own[n]);
        end
        cluster.run(recall_operations);
        cluster.flush();
        recall_active[index] = 1'b0;
      end
    join_none
  endtask

  function bit recall_busy();
    foreach (recall_active[k]) begin
      if (recall_active[k]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_recalls(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] lines [$];
    longint unsigned        recalled_start;
    longint unsigned        recall_done;
    recall_lines(lines);
    recalled_start = ref_model.recalled[1];
    reg_write(0, hdr("TC_WAY_LIMIT_OFFSET"), TC_WAYS);

    // A read that meets the full set is dropped and sent again on the
    // requester's timeout, so socket 0 runs with the short timeout meanwhile
    set_timeout(0, SHORT_TIMEOUT);

    // Lines dealt out in turn, so each cluster has lines of both token
    // cache sets
    for (int k = 0; k < RECALL_CLUSTERS; k++) begin
      logic [LINE_ADDR_W-1:0] own [$];
      for (int n = k; n < lines.size(); n += RECALL_CLUSTERS) begin
        own.push_back(lines[n]);
      end
      start_cluster(0, RECALL_CLUSTER + k);
      start_recall(k, own);
    end
    while (recall_busy()) begin
      @(posedge clk);
    end
    recall_done = 0;
    for (int k = 0; k < RECALL_CLUSTERS; k++) begin
      recall_done += clusters[0][RECALL_CLUSTER + k].loads + clusters[0][RECALL_CLUSTER + k].stores;
    end
    $display("cycle %0d: recall clusters done, %0d loads and stores", cycle, recall_done);
    wait_quiet();
    $display("cycle %0d: socket 1 recalled %0d lines", cycle, ref_model.recalled[1] - recalled_start);
    check(ref_model.recalled[1] > recalled_start, SRC_TB,
          $sformatf("socket 1: no recall with %0d lines in one home filter set", RECALL_LINES));
    counter_expect(1, "CNT_RECALLS", hdr("CNT_RECALLS_OFFSET"), ref_model.recalled[1]);
    reg_write(0, hdr("TC_WAY_LIMIT_OFFSET"), hdr("TC_WAY_LIMIT_WAYS_RESET"));
    set_timeout(0, DEFAULT_TIMEOUT);
  endtask

  // Reads of socket 0 on one request lane, all at once. The lean peer
  // behind port 1 offers that lane one header slot, so every read after the
  // first waits for class credit there whatever the background traffic did.
  task automatic stall_burst(); /*verilator no_inline_task*/
    logic [LINE_ADDR_W-1:0] lines [$];
    for (int index = STALL_BASE; lines.size() < STALL_LINES; index++) begin
      logic [LINE_ADDR_W-1:0] addr;
      addr = make_addr(1, index, 0);
      if (!near_probe(addr) && (lines.size() == 0 || lane_of(addr) == lane_of(lines[0]))) begin
        lines.push_back(addr);
      end
    end
    foreach (lines[k]) begin
      start_cluster(0, STALL_CLUSTER + k);
    end
    fork
      begin
        foreach (lines[k]) begin
          start_stall_read(STALL_CLUSTER + k, lines[k]);
        end
        wait fork;
      end
    join
    $display("cycle %0d: socket 0 read %0d lines of lane %0d at once", cycle, STALL_LINES, lane_of(lines[0]));
  endtask

  task automatic start_stall_read(int unsigned c, logic [LINE_ADDR_W-1:0] addr);
    fork
      begin
        clusters[0][c].load(addr);
        clusters[0][c].flush();
      end
    join_none
  endtask

  task automatic test_counters(); /*verilator no_inline_task*/
    stall_burst();
    wait_quiet();
    check_counters("after the first traffic");
    check_stalls();
    check_retries();
    check_counter_enable();
    $display("cycle %0d: counters held while disabled and set by writes", cycle);
  endtask

  task automatic test_recalls(); /*verilator no_inline_task*/
    wait_quiet();
    check_counters("before the recalls");
    check_recalls();
  endtask

  // ===========================================================================
  // Quiesce
  // ===========================================================================

  task automatic set_quiesce(int unsigned s, bit value); /*verilator no_inline_task*/
    int unsigned control;
    reg_read(s, hdr("DOMAIN_CTL_OFFSET"), control);
    control = mput(control, hdr("DOMAIN_CTL_QUIESCE_REQ_MASK"), value);
    reg_write(s, hdr("DOMAIN_CTL_OFFSET"), control);
  endtask

  // The outer fork keeps the wait away from the agents forked at the start
  task automatic quiesce_all(bit value); /*verilator no_inline_task*/
    fork
      begin
        foreach (INST_SOCKET[i]) begin
          start_quiesce(INST_SOCKET[i], value);
        end
        wait fork;
      end
    join
  endtask

  task automatic start_quiesce(int unsigned s, bit value);
    fork
      set_quiesce(s, value);
    join_none
  endtask

  task automatic wait_idle(int unsigned s); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned polls;
    polls = 0;
    do begin
      reg_read(s, hdr("DOMAIN_STATUS_OFFSET"), status);
      polls++;
    end while (mget(status, hdr("DOMAIN_STATUS_IDLE_MASK")) == 0 && polls < IDLE_POLLS);
    check(mget(status, hdr("DOMAIN_STATUS_IDLE_MASK")) == 1, SRC_TB,
          $sformatf("socket %0d: DOMAIN_STATUS.IDLE not set after %0d polls", s, polls));
  endtask

  function automatic int unsigned open_requests();
    int unsigned total;
    total = 0;
    foreach (INST_SOCKET[i]) begin
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        total += ref_model.request_open[INST_SOCKET[i]][c];
      end
    end
    return total;
  endfunction

  task automatic expect_retry(int unsigned s, logic [LINE_ADDR_W-1:0] addr, string when); /*verilator no_inline_task*/
    mesh_msg answer;
    probe_request(s, MREQ_READ_SHARED, addr, answer);
    if (answer != null) begin
      check(answer.channel == CH_RSP && opcode_of(answer.flit) == MRSP_RETRY, SRC_TB,
            $sformatf("socket %0d probe: read %s answered on channel %0d with opcode %0d, expected MRSP_RETRY", s,
                      when, answer.channel, opcode_of(answer.flit)));
    end
  endtask

  // A read of a remote line while quiesced is either held in the mesh for
  // want of a credit or refused. It is sent only while the mesh holds a
  // credit, because a held read would be answered after the resume.
  task automatic probe_quiesced(int unsigned s, logic [LINE_ADDR_W-1:0] addr, string when); /*verilator no_inline_task*/
    if (meshes[s].rx_credits[CH_REQ] == 0 || meshes[s].to_bridge[CH_REQ].size() != 0) begin
      $display("cycle %0d: socket %0d mesh holds no request credit %s", cycle, s, when);
      return;
    end
    expect_retry(s, addr, when);
  endtask

  // The clusters stop starting operations and every socket is quiesced
  // while some requests are open. Requests taken before complete, and the
  // write-backs and evicts of the flushes that follow wait for credits.
  task automatic test_quiesce(); /*verilator no_inline_task*/
    bit              open_at_quiesce  [NUM_SOCKETS][BACKGROUND_CLUSTERS];
    longint unsigned start_at_quiesce [NUM_SOCKETS][BACKGROUND_CLUSTERS];
    int unsigned     waited;
    int unsigned     open_count;
    bit              pending;
    repeat (QUIESCE_DELAY) @(posedge clk);
    waited = 0;
    while (open_requests() < 2 && waited < OPEN_WAIT) begin
      @(posedge clk);
      waited++;
    end
    foreach (INST_SOCKET[i]) begin
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        clusters[INST_SOCKET[i]][c].stop = 1'b1;
      end
    end
    repeat (CREDIT_SETTLE) @(posedge clk);
    foreach (INST_SOCKET[i]) begin
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        open_at_quiesce[INST_SOCKET[i]][c]  = ref_model.request_open[INST_SOCKET[i]][c];
        start_at_quiesce[INST_SOCKET[i]][c] = ref_model.request_start[INST_SOCKET[i]][c];
      end
    end
    open_count = open_requests();
    quiesce_all(1'b1);
    repeat (CREDIT_SETTLE) @(posedge clk);
    foreach (INST_SOCKET[i]) begin
      credit_hold[i] = 1'b1;
    end
    $display("cycle %0d: quiesce requested with %0d cluster requests open", cycle, open_count);
    check(open_count > 0, SRC_TB, "no cluster request open when quiesce was requested");
    probe_quiesced(0, probe_line, "while quiesced");

    // Every request open at the quiesce completes
    waited = 0;
    do begin
      pending = 1'b0;
      foreach (INST_SOCKET[i]) begin
        for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
          pending |= open_at_quiesce[INST_SOCKET[i]][c] && ref_model.request_open[INST_SOCKET[i]][c] &&
                     ref_model.request_start[INST_SOCKET[i]][c] == start_at_quiesce[INST_SOCKET[i]][c];
        end
      end
      @(posedge clk);
      waited++;
    end while (pending && waited < ANSWER_LIMIT);
    check(!pending, SRC_TB, $sformatf("requests open at the quiesce still open after %0d cycles", waited));
    foreach (INST_SOCKET[i]) begin
      wait_idle(INST_SOCKET[i]);
    end
    probe_quiesced(0, probe_line, "while idle");
    probe_quiesced(1, make_addr(0, 'h2345, 0), "while idle");
    foreach (INST_SOCKET[i]) begin
      wait_idle(INST_SOCKET[i]);
      check_no_record(INST_SOCKET[i], 0);
      $display("cycle %0d: socket %0d idle with %0d requests waiting in the mesh", cycle, INST_SOCKET[i],
               meshes[INST_SOCKET[i]].to_bridge[CH_REQ].size());
    end

    // Credits popped while quiesced are owed and come back after the resume
    foreach (INST_SOCKET[i]) begin
      credit_hold[i] = 1'b0;
      check(credits_in_hold[i] == 0, SRC_TB,
            $sformatf("socket %0d: %0d request credits returned to the mesh while quiesced", INST_SOCKET[i],
                      credits_in_hold[i]));
    end
    quiesce_all(1'b0);
    foreach (INST_SOCKET[i]) begin
      reg_expect(INST_SOCKET[i], "DOMAIN_STATUS after the resume", hdr("DOMAIN_STATUS_OFFSET"),
                 hdr("DOMAIN_STATUS_IDLE_MASK") | hdr("DOMAIN_STATUS_JOIN_ACK_MASK"),
                 hdr("DOMAIN_STATUS_JOIN_ACK_MASK"));
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        clusters[INST_SOCKET[i]][c].stop = 1'b0;
      end
    end
    probe_clean_read(0, probe_line);
  endtask

  // Every request credit is back with the mesh once the links are quiet
  task automatic check_mesh_credits(); /*verilator no_inline_task*/
    foreach (INST_SOCKET[i]) begin
      check(int'(credits_out[i] - requests_in[i]) == credit_base[i], SRC_TB,
            $sformatf("socket %0d: the mesh holds %0d request credits at the end, %0d before the traffic",
                      INST_SOCKET[i], int'(credits_out[i] - requests_in[i]), credit_base[i]));
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  function bit link_down_test();
    return test_name inside {"cntl_parity", "hdr_parity"};
  endfunction

  task run_probe(); /*verilator no_inline_task*/
    case (test_name)
      "cntl_parity":     test_link_down(CODE_CNTL_PARITY, link_plane_pkg::FAULT_CNTL);
      "ctrl_parity":     test_ctrl_parity();
      "hdr_parity":      test_link_down(CODE_HDR_PARITY, link_plane_pkg::FAULT_HDR);
      "hdr_parity_pair": test_hdr_parity_pair();
      "data_parity":     test_data_parity();
      "end_error":       test_end_error();
      "sequence":        test_sequence();
      "deact_timeout":   test_deact_timeout();
      "store_single":    test_store_single();
      "hdr_double":      test_hdr_double();
      "line_double":     test_line_double();
      "tc_single":       test_tag_single(1'b0);
      "hf_single":       test_tag_single(1'b1);
      "tc_double":       test_tag_double(1'b0);
      "hf_double":       test_tag_double(1'b1);
      "tokens":          test_tokens();
      "bad_request":     test_bad_request();
      "counters":        test_counters();
      "recalls":         test_recalls();
      "quiesce":         test_quiesce();
      default:           test_not_joined();
    endcase
  endtask

  // Sockets whose records the test leaves clear at the end
  task check_final_records(); /*verilator no_inline_task*/
    foreach (INST_SOCKET[i]) begin
      int unsigned s;
      s = INST_SOCKET[i];
      check_no_record(s, 1);
      // The sender of the lost link may still time out its DEACTIVATE
      if (!(link_down_test() && s == 0)) begin
        check_no_record(s, 0);
      end
    end
  endtask

  task finish_test(string reason); /*verilator no_inline_task*/
    $display("test %s seed %0d: %0d cycles, %0d background loads and stores, %0d packets seen",
             test_name, seed, cycle, operations_done(), ref_model.packets_seen);
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED checks=%0d", check_count);
    end else begin
      if (error_count != 0) begin
        $display("FAILURE CASE test %s seed %0d cycle %0d: %s", test_name, seed, first_error_cycle,
                 first_error);
      end
      $display("TEST FAILED errors=%0d checks=%0d %s", error_count, check_count, reason);
    end
    $finish;
  endtask

  initial begin
    #2;
    while (cycle < watchdog) begin
      @(posedge clk);
    end
    fail(SRC_TB, $sformatf("watchdog: %0d cycles", watchdog));
    for (int k = RECALL_CLUSTER; k < RECALL_CLUSTER + RECALL_CLUSTERS; k++) begin
      if (ref_model.request_open[0][k]) begin
        $display("socket 0 recall cluster %0d waiting for line %h since cycle %0d", k, ref_model.request_addr[0][k],
                 ref_model.request_start[0][k]);
      end
    end
    foreach (INST_SOCKET[i]) begin
      homes[INST_SOCKET[i]].report();
      for (int c = 0; c < BACKGROUND_CLUSTERS; c++) begin
        if (background_active[INST_SOCKET[i]][c]) begin
          $display("socket %0d cluster %0d still busy, %s line %h (home %0d) since cycle %0d", INST_SOCKET[i], c,
                   ref_model.request_open[INST_SOCKET[i]][c] ? "waiting for" : "last request",
                   ref_model.request_addr[INST_SOCKET[i]][c], home_of(ref_model.request_addr[INST_SOCKET[i]][c]),
                   ref_model.request_start[INST_SOCKET[i]][c]);
        end
      end
    end
    finish_test("watchdog");
  end

  initial begin
    int unsigned all_mask;
    int unsigned early_mask;
    int unsigned before_groups;
    int unsigned beside_groups;
    int unsigned after_groups;
    cycle      = 0;
    rst_n      = 1'b1;
    link_clear = 1'b1;
    tap_enable = 1'b0;
    for (int i = 0; i < NUM_INST; i++) begin
      apb_idle(i);
    end

    // Reset falls after time zero, so the asynchronous reset sees an edge
    // even where flops start from random values. The interface handles are
    // taken in the generate loop at time zero.
    #1;
    rst_n = 1'b0;
    configure();
    plan_lines();
    build();
    foreach (INST_SOCKET[i]) begin
      start_socket(INST_SOCKET[i]);
    end
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    link_clear = 1'b0;

    all_mask = 0;
    foreach (INST_SOCKET[i]) begin
      all_mask |= 1 << INST_SOCKET[i];
    end
    early_mask = test_name == "not_joined" ? all_mask & ~(1 << 3) : all_mask;
    bring_up(early_mask);
    foreach (INST_SOCKET[i]) begin
      credit_base[i] = int'(credits_out[i] - requests_in[i]);
    end
    case (test_name)
      "cntl_parity", "hdr_parity": set_timeout(0, LONG_TIMEOUT);
      "end_error", "hdr_double":   set_timeout(0, SHORT_TIMEOUT);
      default: ;
    endcase
    lost_lines.delete();
    if (test_name inside {"tc_double", "hf_double"}) begin
      lost_lines.push_back(probe_line);
      lost_lines.push_back(probe_other);
    end

    // Port 0 carries only the probe while a link fault or a stored word
    // flip is armed, socket 3 gets no request before it has joined, and no
    // traffic runs while a port is down for good or counted alone
    case (test_name)
      "cntl_parity", "hdr_parity", "data_parity", "end_error", "store_single", "hdr_double",
      "line_double", "hdr_parity_pair": begin
        before_groups = GROUP_ALL;
        beside_groups = GROUP_PORT1 | GROUP_LOCAL;
      end
      "sequence", "deact_timeout", "counters", "recalls": begin
        before_groups = GROUP_ALL;
        beside_groups = 0;
      end
      "not_joined": begin
        before_groups = GROUP_PORT0 | GROUP_LOCAL;
        beside_groups = GROUP_PORT0 | GROUP_LOCAL;
      end
      default: begin
        before_groups = GROUP_ALL;
        beside_groups = GROUP_ALL;
      end
    endcase
    after_groups = link_down_test() ? GROUP_PORT1 | GROUP_LOCAL : GROUP_ALL;

    // Owed link credits ride on the next packet, and ENDERROR is planted only
    // on a packet that returns none, so the fault waits until every port has
    // sent its owed credits alone
    start_background(before_groups, early_mask);
    wait_background("before the fault", hdr("LINK_CFG_CRD_IDLE_RESET") + SETTLE_QUIET);

    start_background(beside_groups, early_mask);
    run_probe();
    wait_background("beside the fault");

    start_background(after_groups, all_mask);
    if (test_name inside {"data_parity", "line_double"}) begin
      probe_clean_read(0, probe_line);
    end
    wait_background("after the fault");
    if (test_name == "quiesce") begin
      wait_quiet();
      check_mesh_credits();
    end
    if (test_name inside {"counters", "recalls"}) begin
      wait_quiet();
      check_counters("at the end");
    end

    check_final_records();
    foreach (lost_lines[n]) begin
      ref_model.lines.delete(lost_lines[n]);
    end
    ref_model.drain_check();
    foreach (INST_SOCKET[i]) begin
      foreach (homes[INST_SOCKET[i]].lines[a]) begin
        check(homes[INST_SOCKET[i]].lines[a].queue.size() == 0, SRC_AGENT,
              $sformatf("socket %0d home: requests of %h left at the end", INST_SOCKET[i], a));
      end
    end
    finish_test("");
  end

endmodule
