// =============================================================================
// tb_ctrl_linkup.sv : link-up sequence and domain join against link models
// =============================================================================

module tb_ctrl_linkup;

  import tsy_pkg::*;
  import tsy_ctrl_pkg::tsy_coh_err_t;
  import tb_ctrl_pkg::*;

  localparam int unsigned PORTS = 3;
  localparam int unsigned COH_SOURCES = 5;
  localparam int unsigned POLL_LIMIT = 200;
  localparam int unsigned WATCHDOG = 400000;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic           [               11:0]      paddr;
  logic           [               31:0]      pwdata;
  logic           [                3:0]      pstrb;
  logic                                      pready;
  logic           [               31:0]      prdata;
  logic                                      pslverr;
  logic                                      irq;
  logic           [          PORTS-1:0]      link_en;
  logic           [          PORTS-1:0]      link_req;
  logic           [          PORTS-1:0]      link_up;
  logic           [          PORTS-1:0]      link_deact_hint;
  logic           [DEACT_TIMEOUT_W-1:0]      deact_timeout;
  logic           [                7:0]      crd_idle;
  logic           [                7:0]      req_starve;
  logic           [          PORTS-1:0]      link_ack;
  logic           [          PORTS-1:0]      link_down;
  tsy_cxs_state_e [          PORTS-1:0]      tx_state;
  tsy_cxs_state_e [          PORTS-1:0]      rx_state;
  logic           [          PORTS-1:0]      peer_deact_hint;
  logic           [          PORTS-1:0]      rx_empty;
  tsy_link_err_t  [          PORTS-1:0]      link_err;
  tsy_coh_err_t   [    COH_SOURCES-1:0]      coh_err;
  logic           [          PORTS-1:0]      stat_flit;
  logic           [          PORTS-1:0][6:0] stat_bytes;
  logic           [          PORTS-1:0]      stat_crd_stall;
  logic                                      tracker_idle;
  logic                                      engine_idle;
  logic                                      persist_idle;
  logic                                      staged_idle;
  logic                                      mesh_idle;
  logic           [      TIMEOUT_W-1:0]      req_timeout;
  logic           [                4:0]      tc_way_limit;
  logic           [      NODE_ID_W-1:0]      home_node;
  logic           [      NODE_ID_W-1:0]      bridge_node;
  logic           [                5:0]      home_lsb;
  logic                                      join_ack;
  logic                                      quiesce_req;

  assign link_err       = '0;
  assign coh_err        = '0;
  assign stat_flit      = '0;
  assign stat_bytes     = '0;
  assign stat_crd_stall = '0;

  tsy_ctrl dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (3'd5),
      .plane_id_i       (2'd2),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'd0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .link_en_o        (link_en),
      .link_req_o       (link_req),
      .link_up_o        (link_up),
      .link_deact_hint_o(link_deact_hint),
      .deact_timeout_o  (deact_timeout),
      .crd_idle_o       (crd_idle),
      .req_starve_o     (req_starve),
      .link_ack_i       (link_ack),
      .link_down_i      (link_down),
      .tx_state_i       (tx_state),
      .rx_state_i       (rx_state),
      .peer_deact_hint_i(peer_deact_hint),
      .rx_empty_i       (rx_empty),
      .link_err_i       (link_err),
      .coh_err_i        (coh_err),
      .stat_flit_i      (stat_flit),
      .stat_bytes_i     (stat_bytes),
      .stat_crd_stall_i (stat_crd_stall),
      .retry_i          (1'b0),
      .escalation_i     (1'b0),
      .recall_i         (1'b0),
      .tracker_idle_i   (tracker_idle),
      .engine_idle_i    (engine_idle),
      .persist_idle_i   (persist_idle),
      .staged_idle_i    (staged_idle),
      .mesh_idle_i      (mesh_idle),
      .req_timeout_o    (req_timeout),
      .tc_way_limit_o   (tc_way_limit),
      .home_node_o      (home_node),
      .bridge_node_o    (bridge_node),
      .home_lsb_o       (home_lsb),
      .join_ack_o       (join_ack),
      .quiesce_req_o    (quiesce_req)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  int unsigned cycle;

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic void expect_eq(string what, longint unsigned seen, longint unsigned expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  always @(posedge clk) cycle++;

  // Own generator for the link models, seeded from +seed
  int unsigned lfsr;

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    lfsr ^= lfsr << 13;
    lfsr ^= lfsr >> 17;
    lfsr ^= lfsr << 5;
    return low + (lfsr % (high - low + 1));
  endfunction

  // ===========================================================================
  // Header values
  // ===========================================================================

  int unsigned off_domain_ctl;
  int unsigned off_domain_status;
  int unsigned off_link_ctl[PORTS];
  int unsigned off_link_status[PORTS];
  int unsigned mask_join_req;
  int unsigned mask_quiesce_req;
  int unsigned mask_join_ack;
  int unsigned mask_idle;
  int unsigned mask_link_en;
  int unsigned mask_link_req;
  int unsigned mask_link_up;
  int unsigned mask_link_ack;
  int unsigned mask_link_down;
  int unsigned mask_tx_state;
  int unsigned mask_rx_state;
  int unsigned mask_peer_hint;
  int unsigned mask_rx_empty;
  int unsigned state_stop;
  int unsigned state_run;
  int unsigned link_status_reset;

  function automatic void load_header();
    off_domain_ctl    = hdr("DOMAIN_CTL_OFFSET");
    off_domain_status = hdr("DOMAIN_STATUS_OFFSET");
    for (int d = 0; d < PORTS; d++) begin
      off_link_ctl[d]    = hdr("LINK_CTL_OFFSET", d);
      off_link_status[d] = hdr("LINK_STATUS_OFFSET", d);
    end
    mask_join_req     = hdr("DOMAIN_CTL_JOIN_REQ_MASK");
    mask_quiesce_req  = hdr("DOMAIN_CTL_QUIESCE_REQ_MASK");
    mask_join_ack     = hdr("DOMAIN_STATUS_JOIN_ACK_MASK");
    mask_idle         = hdr("DOMAIN_STATUS_IDLE_MASK");
    mask_link_en      = hdr("LINK_CTL_LINK_EN_MASK");
    mask_link_req     = hdr("LINK_CTL_LINK_REQ_MASK");
    mask_link_up      = hdr("LINK_CTL_LINK_UP_MASK");
    mask_link_ack     = hdr("LINK_STATUS_LINK_ACK_MASK");
    mask_link_down    = hdr("LINK_STATUS_LINK_DOWN_MASK");
    mask_tx_state     = hdr("LINK_STATUS_TX_STATE_MASK");
    mask_rx_state     = hdr("LINK_STATUS_RX_STATE_MASK");
    mask_peer_hint    = hdr("LINK_STATUS_PEER_DEACT_HINT_MASK");
    mask_rx_empty     = hdr("LINK_STATUS_RX_EMPTY_MASK");
    state_stop        = hdr("CXS_STOP");
    state_run         = hdr("CXS_RUN");
    link_status_reset = hdr("LINK_STATUS_RESET");
    expect_eq("header lookups missing", header_missing, 0);
  endfunction

  // ===========================================================================
  // Link agent model: both directions of each port and the peer's link-up
  // ===========================================================================

  tsy_cxs_state_e [PORTS-1:0] m_tx;
  tsy_cxs_state_e [PORTS-1:0] m_rx;
  logic           [PORTS-1:0] m_peer_req;
  logic           [PORTS-1:0] m_peer_up;
  logic           [PORTS-1:0] m_ack;
  logic           [PORTS-1:0] m_down;
  int unsigned                m_wait_tx  [PORTS];
  int unsigned                m_wait_rx  [PORTS];
  int unsigned                m_wait_peer[PORTS];
  int unsigned                m_wait_up  [PORTS];
  logic           [PORTS-1:0] m_drop;

  // The peer's software follows this side's link request after its own delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < PORTS; d++) begin
        m_tx[d] <= CXS_STOP;
        m_rx[d] <= CXS_STOP;
        m_wait_tx[d] <= 0;
        m_wait_rx[d] <= 0;
        m_wait_peer[d] <= 0;
        m_wait_up[d] <= 0;
      end
      m_peer_req <= '0;
      m_peer_up  <= '0;
      m_down     <= '1;
      m_drop     <= '0;
    end else begin
      for (int d = 0; d < PORTS; d++) begin
        if (!link_en[d] || m_drop[d]) begin
          m_tx[d]        <= CXS_STOP;
          m_rx[d]        <= CXS_STOP;
          m_peer_req[d]  <= 1'b0;
          m_peer_up[d]   <= 1'b0;
          m_down[d]      <= 1'b1;
          m_drop[d]      <= 1'b0;
          m_wait_tx[d]   <= draw(1, 12);
          m_wait_rx[d]   <= draw(1, 12);
          m_wait_peer[d] <= draw(1, 30);
          m_wait_up[d]   <= draw(1, 10);
        end else begin
          // Peer request
          if (m_peer_req[d] != link_req[d]) begin
            if (m_wait_peer[d] == 0) begin
              m_peer_req[d]  <= link_req[d];
              m_wait_peer[d] <= draw(1, 30);
            end else begin
              m_wait_peer[d] <= m_wait_peer[d] - 1;
            end
          end

          // Transmitter
          if (m_wait_tx[d] != 0) begin
            m_wait_tx[d] <= m_wait_tx[d] - 1;
          end else begin
            case (m_tx[d])
              CXS_STOP: if (link_req[d]) m_tx[d] <= CXS_ACTIVATE;
              CXS_ACTIVATE: m_tx[d] <= CXS_RUN;
              CXS_RUN: if (!link_req[d]) m_tx[d] <= CXS_DEACTIVATE;
              default: m_tx[d] <= CXS_STOP;
            endcase
            m_wait_tx[d] <= draw(0, 12);
          end

          // Receiver
          if (m_wait_rx[d] != 0) begin
            m_wait_rx[d] <= m_wait_rx[d] - 1;
          end else begin
            case (m_rx[d])
              CXS_STOP: if (m_peer_req[d]) m_rx[d] <= CXS_ACTIVATE;
              CXS_ACTIVATE: m_rx[d] <= CXS_RUN;
              CXS_RUN: if (!m_peer_req[d]) m_rx[d] <= CXS_DEACTIVATE;
              default: m_rx[d] <= CXS_STOP;
            endcase
            m_wait_rx[d] <= draw(0, 12);
          end

          // Peer link-up packet after the receiver is in RUN
          if (m_rx[d] == CXS_RUN && !m_peer_up[d]) begin
            if (m_wait_up[d] == 0) begin
              m_peer_up[d] <= 1'b1;
            end else begin
              m_wait_up[d] <= m_wait_up[d] - 1;
            end
          end

          if (m_ack[d]) begin
            m_down[d] <= 1'b0;
          end else if (m_tx[d] == CXS_STOP && m_rx[d] == CXS_STOP) begin
            m_down[d] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < PORTS; d++) begin
      m_ack[d] = (m_tx[d] == CXS_RUN) && (m_rx[d] == CXS_RUN) && m_peer_up[d];
    end
  end

  assign link_ack  = m_ack;
  assign link_down = m_down;
  assign tx_state  = m_tx;
  assign rx_state  = m_rx;

  // Receive buffer: packets land while the receiver runs and drain at random,
  // also after the link enable is cleared
  int unsigned m_held[PORTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < PORTS; d++) m_held[d] <= 0;
    end else begin
      for (int d = 0; d < PORTS; d++) begin
        if (m_rx[d] == CXS_RUN && m_held[d] < 40 && draw(0, 3) == 0) begin
          m_held[d] <= m_held[d] + 1;
        end else if (m_held[d] != 0 && draw(0, 7) == 0) begin
          m_held[d] <= m_held[d] - 1;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < PORTS; d++) rx_empty[d] = (m_held[d] == 0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_deact_hint <= '0;
    end else if (draw(0, 49) == 0) begin
      peer_deact_hint <= 3'(draw(0, 7));
    end
  end

  // ===========================================================================
  // Expected status, built from this side's writes and the link model
  // ===========================================================================

  int unsigned             shadow_domain_ctl;
  int unsigned             shadow_link_ctl   [PORTS];
  int unsigned             prev_status       [PORTS];
  logic        [PORTS-1:0] ack_seen;
  logic                    exp_join;
  logic                    exp_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < PORTS; d++) prev_status[d] <= link_status_reset;
      ack_seen <= '0;
      exp_join <= 1'b0;
      exp_idle <= 1'b0;
    end else begin
      logic all_up;
      all_up = 1'b1;
      for (int d = 0; d < PORTS; d++) begin
        int unsigned word;
        word = 0;
        word = mput(word, mask_link_ack, m_ack[d]);
        word = mput(word, mask_link_down, m_down[d]);
        word = mput(word, mask_tx_state, m_tx[d]);
        word = mput(word, mask_rx_state, m_rx[d]);
        word = mput(word, mask_peer_hint, peer_deact_hint[d]);
        word = mput(word, mask_rx_empty, rx_empty[d]);
        prev_status[d] <= word;
        if (!ack_seen[d] || (shadow_link_ctl[d] & mask_link_up) == 0) all_up = 1'b0;
      end
      ack_seen <= m_ack;
      if ((shadow_domain_ctl & mask_join_req) != 0 && all_up) exp_join <= 1'b1;
      exp_idle <= (shadow_domain_ctl & mask_quiesce_req) != 0 && tracker_idle && engine_idle
                  && persist_idle && staged_idle && mesh_idle;
    end
  end

  // Outputs every cycle
  always @(negedge clk) begin
    if (cycle == 0) begin
      // Nothing is settled before the first edge
    end else if (rst_n) begin
      expect_eq("join_ack_o", join_ack, exp_join);
      expect_eq("quiesce_req_o", quiesce_req, mget(shadow_domain_ctl, mask_quiesce_req));
      for (int d = 0; d < PORTS; d++) begin
        expect_eq($sformatf("link_en_o[%0d]", d), link_en[d], mget(shadow_link_ctl[d], mask_link_en
                  ));
        expect_eq($sformatf("link_req_o[%0d]", d), link_req[d], mget(
                  shadow_link_ctl[d], mask_link_req));
        expect_eq($sformatf("link_up_o[%0d]", d), link_up[d], mget(shadow_link_ctl[d], mask_link_up
                  ));
      end
      expect_eq("irq_o", irq, 0);
    end else begin
      expect_eq("link_en_o in reset", link_en, 0);
      expect_eq("pready_o in reset", pready, 0);
    end
  end

  // ===========================================================================
  // APB requester
  // ===========================================================================

  int unsigned reads;

  task automatic apb_idle(); /*verilator no_inline_task*/
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
  endtask

  // Setup, access and check; the last read value goes to rdata
  task automatic apb(bit write, int unsigned addr, int unsigned wdata, output int unsigned rdata,
                     input bit gap = 1); /*verilator no_inline_task*/
    int unsigned expected;
    if (gap) begin
      repeat ($urandom_range(
          0, 3
      )) begin
        @(posedge clk);
        #1;
      end
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr[11:0];
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    expect_eq("pready_o in access", pready, 1);
    expect_eq("pslverr_o", pslverr, 0);
    rdata = prdata;

    // Status reads against the expected values of the cycle before
    if (!write) begin
      reads++;
      if (addr == off_domain_status) begin
        expect_eq("DOMAIN_STATUS", rdata, mput(mput(0, mask_join_ack, exp_join), mask_idle, exp_idle
                  ));
      end
      for (int d = 0; d < PORTS; d++) begin
        if (addr == off_link_status[d]) begin
          expect_eq($sformatf("LINK_STATUS[%0d]", d), rdata, prev_status[d]);
        end
        if (addr == off_link_ctl[d]) begin
          expect_eq($sformatf("LINK_CTL[%0d]", d), rdata, shadow_link_ctl[d]);
        end
      end
      if (addr == off_domain_ctl) begin
        expect_eq("DOMAIN_CTL", rdata, shadow_domain_ctl);
      end
    end
    @(posedge clk);
    #1;
    if (write) begin
      if (addr == off_domain_ctl) shadow_domain_ctl = wdata & (mask_join_req | mask_quiesce_req);
      for (int d = 0; d < PORTS; d++) begin
        if (addr == off_link_ctl[d])
          shadow_link_ctl[d] = wdata & (mask_link_en | mask_link_req | mask_link_up | hdr(
              "LINK_CTL_DEACT_HINT_MASK"
          ));
      end
    end
    apb_idle();
  endtask

  task automatic read(int unsigned addr, output int unsigned rdata); /*verilator no_inline_task*/
    apb(0, addr, 0, rdata);
  endtask

  task automatic write(int unsigned addr, int unsigned wdata); /*verilator no_inline_task*/
    int unsigned ignored;
    apb(1, addr, wdata, ignored, $urandom_range(0, 1));
  endtask

  // Read, change the masked bits, write back
  task automatic modify(int unsigned addr, int unsigned mask, bit value); /*verilator no_inline_task*/
    int unsigned word;
    read(addr, word);
    write(addr, value ? (word | mask) : (word & ~mask));
  endtask

  // ===========================================================================
  // Software sequences
  // ===========================================================================

  task automatic shuffle(output int unsigned order[PORTS]); /*verilator no_inline_task*/
    for (int d = 0; d < PORTS; d++) order[d] = d;
    for (int d = PORTS - 1; d > 0; d--) begin
      int unsigned j;
      int unsigned t;
      j = $urandom_range(0, d);
      t = order[d];
      order[d] = order[j];
      order[j] = t;
    end
  endtask

  // Link enable, link request, wait for acknowledge, link up
  task automatic bring_up(output bit ok); /*verilator no_inline_task*/
    int unsigned order [PORTS];
    int unsigned word;
    bit          done  [PORTS];
    int unsigned polls;
    ok = 1'b1;
    shuffle(order);
    foreach (order[i]) modify(off_link_ctl[order[i]], mask_link_en, 1'b1);
    shuffle(order);
    foreach (order[i]) modify(off_link_ctl[order[i]], mask_link_req, 1'b1);
    for (int d = 0; d < PORTS; d++) done[d] = 1'b0;
    polls = 0;
    while (!(done[0] && done[1] && done[2])) begin
      for (int d = 0; d < PORTS; d++) begin
        if (!done[d]) begin
          read(off_link_status[d], word);
          if ((word & mask_link_ack) != 0 && (word & mask_link_down) == 0) begin
            expect_eq("TX_STATE with LINK_ACK", mget(word, mask_tx_state), state_run);
            expect_eq("RX_STATE with LINK_ACK", mget(word, mask_rx_state), state_run);
            expect_eq("JOIN_ACK before all links up", join_ack, 0);
            modify(off_link_ctl[d], mask_link_up, 1'b1);
            done[d] = 1'b1;
          end
        end
      end
      polls++;
      if (polls > POLL_LIMIT) begin
        fail("link acknowledge never seen");
        ok = 1'b0;
        return;
      end
    end
  endtask

  task automatic join_domain(); /*verilator no_inline_task*/
    int unsigned word;
    int unsigned polls;
    polls = 0;
    do begin
      read(off_domain_status, word);
      polls++;
    end while ((word & mask_join_ack) == 0 && polls < 10);
    expect_eq("JOIN_ACK after all links up", mget(word, mask_join_ack), 1);

    // Leaving is not supported, so the acknowledge holds
    modify(off_domain_ctl, mask_join_req, 1'b0);
    read(off_domain_status, word);
    expect_eq("JOIN_ACK after JOIN_REQ cleared", mget(word, mask_join_ack), 1);
  endtask

  task automatic quiesce(); /*verilator no_inline_task*/
    int unsigned word;
    modify(off_domain_ctl, mask_quiesce_req, 1'b1);
    repeat (20) begin
      tracker_idle = 1'($urandom);
      engine_idle  = 1'($urandom);
      persist_idle = 1'($urandom);
      staged_idle  = ($urandom_range(0, 3) != 0);
      mesh_idle    = ($urandom_range(0, 3) != 0);
      read(off_domain_status, word);
    end
    tracker_idle = 1'b1;
    engine_idle  = 1'b1;
    persist_idle = 1'b1;
    staged_idle  = 1'b1;
    mesh_idle    = 1'b1;
    read(off_domain_status, word);
    read(off_domain_status, word);
    expect_eq("IDLE when every unit is idle", mget(word, mask_idle), 1);
  endtask

  // Link up and request cleared, wait for link down, then link enable cleared
  task automatic take_down(int unsigned d); /*verilator no_inline_task*/
    int unsigned word;
    int unsigned polls;
    read(off_link_ctl[d], word);
    write(off_link_ctl[d], word & ~(mask_link_up | mask_link_req));
    polls = 0;
    do begin
      read(off_link_status[d], word);
      polls++;
    end while ((word & mask_link_down) == 0 && polls < POLL_LIMIT);
    expect_eq("LINK_DOWN after link request cleared", mget(word, mask_link_down), 1);
    expect_eq("TX_STATE at link down", mget(word, mask_tx_state), state_stop);
    modify(off_link_ctl[d], mask_link_en, 1'b0);
    read(off_link_status[d], word);
    expect_eq("LINK_ACK after link enable cleared", mget(word, mask_link_ack), 0);

    // Stored packets leave before the link may be enabled again
    polls = 0;
    while ((word & mask_rx_empty) == 0 && polls < POLL_LIMIT) begin
      read(off_link_status[d], word);
      polls++;
    end
    expect_eq("RX_EMPTY after link enable cleared", mget(word, mask_rx_empty), 1);
  endtask

  task automatic reset_pulse(); /*verilator no_inline_task*/
    rst_n = 1'b0;
    apb_idle();
    repeat ($urandom_range(
        1, 3
    )) begin
      @(posedge clk);
      #1;
    end
    shadow_domain_ctl = hdr("DOMAIN_CTL_RESET");
    for (int d = 0; d < PORTS; d++) shadow_link_ctl[d] = hdr("LINK_CTL_RESET");
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    int unsigned word;
    bit ok;
    bit early;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    lfsr = seed * 32'h9E37_79B9 + 1;
    checks = 0;
    errors = 0;
    reads = 0;
    tracker_idle = 1'b0;
    engine_idle = 1'b0;
    persist_idle = 1'b0;
    staged_idle = 1'b0;
    mesh_idle   = 1'b0;
    load_header();
    shadow_domain_ctl = hdr("DOMAIN_CTL_RESET");
    for (int d = 0; d < PORTS; d++) shadow_link_ctl[d] = hdr("LINK_CTL_RESET");
    rst_n = 1'b0;
    apb_idle();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int round = 0; round < 4; round++) begin
      // Access in the first cycle after reset
      apb(0, off_link_status[$urandom_range(0, PORTS-1)], 0, word, 0);
      expect_eq("LINK_STATUS after reset", word, link_status_reset);
      read(off_domain_status, word);
      expect_eq("DOMAIN_STATUS after reset", word, 0);

      // Join requested before the links are up in some rounds
      early = (round % 2 == 1);
      if (early) begin
        modify(off_domain_ctl, mask_join_req, 1'b1);
      end
      bring_up(ok);
      if (!ok) break;
      if (!early) begin
        repeat (5) read(off_domain_status, word);
        expect_eq("JOIN_ACK without JOIN_REQ", mget(word, mask_join_ack), 0);
        modify(off_domain_ctl, mask_join_req, 1'b1);
      end
      join_domain();
      quiesce();
      take_down($urandom_range(0, PORTS - 1));

      // A link that drops while joined leaves the acknowledge set
      read(off_domain_status, word);
      expect_eq("JOIN_ACK after a link went down", mget(word, mask_join_ack), 1);

      // Reset in mid-sequence in the odd rounds, else after it
      if (round % 2 == 1) begin
        for (int d = 0; d < PORTS; d++) modify(off_link_ctl[d], mask_link_en, 1'b1);
        modify(off_link_ctl[0], mask_link_req, 1'b1);
        repeat ($urandom_range(0, 40)) @(posedge clk);
        #1;
      end
      tracker_idle = 1'b0;
      reset_pulse();
    end

    if (reads < 50) fail("too few reads");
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
