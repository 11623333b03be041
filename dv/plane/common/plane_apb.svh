// =============================================================================
// plane_apb.svh : clock, APB access and the link-up sequence
// =============================================================================

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned POLL_LIMIT = 4000;
  localparam int unsigned JOIN_POLLS = 20;
  localparam int unsigned APB_WAITS  = 4;

  // ===========================================================================
  // Clock, reset and APB pins
  // ===========================================================================

  logic clk;
  logic rst_n;
  logic link_clear;
  bit   tap_enable;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle                 <= cycle + 1;
    link_plane_pkg::cycle <= link_plane_pkg::cycle + 1;
  end

  logic                  psel      [NUM_INST];
  logic                  penable   [NUM_INST];
  logic                  pwrite    [NUM_INST];
  logic [APB_ADDR_W-1:0] paddr     [NUM_INST];
  logic [APB_DATA_W-1:0] pwdata    [NUM_INST];
  logic [APB_STRB_W-1:0] pstrb     [NUM_INST];
  logic                  pready    [NUM_INST];
  logic [APB_DATA_W-1:0] prdata    [NUM_INST];
  logic                  pslverr   [NUM_INST];
  logic                  irq       [NUM_INST];
  int unsigned           apb_waits [NUM_INST];

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic apb_idle(int unsigned i);
    psel[i]    = 1'b0;
    penable[i] = 1'b0;
    pwrite[i]  = 1'b0;
    paddr[i]   = '0;
    pwdata[i]  = '0;
    pstrb[i]   = '0;
  endtask

  // The setup phase is driven while the clock is low, because a caller that
  // wakes on a rising edge would otherwise race the bridge's sampling of
  // that same edge. The access ends just after the edge that completes it.
  task automatic apb_access(int unsigned s, bit write, int unsigned addr, int unsigned wdata,
                            output int unsigned rdata); /*verilator no_inline_task*/
    int unsigned i;
    int unsigned waits;
    i = inst_of(s);
    if (clk !== 1'b0) begin
      @(negedge clk);
    end
    psel[i]    = 1'b1;
    penable[i] = 1'b0;
    pwrite[i]  = write;
    paddr[i]   = APB_ADDR_W'(addr);
    pwdata[i]  = wdata;
    pstrb[i]   = '1;
    @(posedge clk);
    #1;
    penable[i] = 1'b1;
    waits      = 0;
    forever begin
      @(negedge clk);
      if (pready[i] === 1'b1) begin
        break;
      end
      waits++;
      check(waits < APB_WAITS, SRC_TB, $sformatf("socket %0d: APB access to %h waits %0d cycles", s, addr, waits));
      @(posedge clk);
      #1;
    end
    rdata        = prdata[i];
    apb_waits[i] = waits;
    check(pslverr[i] === 1'b0, SRC_TB, $sformatf("socket %0d: pslverr_o on access to %h", s, addr));
    @(posedge clk);
    #1;
    apb_idle(i);
  endtask

  task automatic reg_read(int unsigned s, int unsigned addr, output int unsigned value); /*verilator no_inline_task*/
    apb_access(s, 1'b0, addr, 0, value);
  endtask

  task automatic reg_write(int unsigned s, int unsigned addr, int unsigned value); /*verilator no_inline_task*/
    int unsigned ignored;
    apb_access(s, 1'b1, addr, value, ignored);
  endtask

  task automatic reg_expect(int unsigned s, string name, int unsigned addr, int unsigned mask,
                            int unsigned expected); /*verilator no_inline_task*/
    int unsigned value;
    reg_read(s, addr, value);
    check((value & mask) == (expected & mask), SRC_TB,
          $sformatf("socket %0d: %s reads %h, expected %h under mask %h", s, name, value, expected, mask));
  endtask

  task automatic set_bits(int unsigned s, int unsigned addr, int unsigned mask); /*verilator no_inline_task*/
    int unsigned value;
    reg_read(s, addr, value);
    reg_write(s, addr, value | mask);
  endtask

  task automatic set_timeout(int unsigned s, int unsigned cycles); /*verilator no_inline_task*/
    reg_write(s, hdr("REQ_TIMEOUT_OFFSET"), cycles);
    reg_expect(s, "REQ_TIMEOUT", hdr("REQ_TIMEOUT_OFFSET"), '1, cycles);
  endtask

  // ===========================================================================
  // Link-up and domain join
  // ===========================================================================

  // Node IDs as the mesh agents use them, then link enable on every port
  task automatic enable_links(int unsigned s); /*verilator no_inline_task*/
    int unsigned node;
    node = mput(0, hdr("MESH_NODE_HOME_NODE_MASK"), HOME_NODE);
    node = mput(node, hdr("MESH_NODE_BRIDGE_NODE_MASK"), BRIDGE_NODE);
    node = mput(node, hdr("MESH_NODE_HOME_LSB_MASK"), HOME_LSB);
    reg_write(s, hdr("MESH_NODE_OFFSET"), node);
    reg_expect(s, "MESH_NODE", hdr("MESH_NODE_OFFSET"), '1, node);
    reg_write(s, hdr("CNT_CTL_OFFSET"), 1);
    for (int d = 0; d < NUM_PORTS; d++) begin
      set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_EN_MASK"));
    end
  endtask

  task automatic request_links(int unsigned s); /*verilator no_inline_task*/
    for (int d = 0; d < NUM_PORTS; d++) begin
      set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_REQ_MASK"));
    end
  endtask

  // LINK_UP on each port once it shows LINK_ACK without LINK_DOWN, with
  // both directions in RUN
  task automatic raise_links(int unsigned s); /*verilator no_inline_task*/
    bit          done [NUM_PORTS];
    int unsigned polls;
    int unsigned status;
    foreach (done[d]) begin
      done[d] = 1'b0;
    end
    polls = 0;
    while (!(done[0] && done[1] && done[2]) && polls < POLL_LIMIT) begin
      for (int d = 0; d < NUM_PORTS; d++) begin
        if (!done[d]) begin
          reg_read(s, hdr("LINK_STATUS_OFFSET", d), status);
          if (mget(status, hdr("LINK_STATUS_LINK_ACK_MASK")) == 1 &&
              mget(status, hdr("LINK_STATUS_LINK_DOWN_MASK")) == 0) begin
            check(mget(status, hdr("LINK_STATUS_TX_STATE_MASK")) == hdr("CXS_RUN") &&
                  mget(status, hdr("LINK_STATUS_RX_STATE_MASK")) == hdr("CXS_RUN"), SRC_TB,
                  $sformatf("socket %0d port %0d: LINK_ACK with LINK_STATUS %h", s, d, status));
            set_bits(s, hdr("LINK_CTL_OFFSET", d), hdr("LINK_CTL_LINK_UP_MASK"));
            done[d] = 1'b1;
          end
        end
      end
      polls++;
    end
    check(polls < POLL_LIMIT, SRC_TB, $sformatf("socket %0d: links never acknowledged", s));
  endtask

  task automatic join_domain(int unsigned s); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned polls;
    reg_expect(s, "DOMAIN_STATUS before the join", hdr("DOMAIN_STATUS_OFFSET"),
               hdr("DOMAIN_STATUS_JOIN_ACK_MASK"), 0);
    set_bits(s, hdr("DOMAIN_CTL_OFFSET"), hdr("DOMAIN_CTL_JOIN_REQ_MASK"));
    polls = 0;
    do begin
      reg_read(s, hdr("DOMAIN_STATUS_OFFSET"), status);
      polls++;
    end while (mget(status, hdr("DOMAIN_STATUS_JOIN_ACK_MASK")) == 0 && polls < JOIN_POLLS);
    check(mget(status, hdr("DOMAIN_STATUS_JOIN_ACK_MASK")) == 1, SRC_TB,
          $sformatf("socket %0d: JOIN_ACK not set after the join request", s));
  endtask

  task automatic software_step(int unsigned s, int unsigned step, int unsigned join_mask);
    fork
      case (step)
        0:       enable_links(s);
        1:       request_links(s);
        2:       raise_links(s);
        default: if (join_mask[s]) join_domain(s);
      endcase
    join_none
  endtask

  // Every socket takes each step before any takes the next, and the
  // sockets of `join_mask` then join the domain
  task bring_up(int unsigned join_mask); /*verilator no_inline_task*/
    longint unsigned start;
    start      = cycle;
    tap_enable = 1'b1;
    for (int step = 0; step < 4; step++) begin
      fork
        begin
          foreach (INST_SOCKET[i]) begin
            software_step(INST_SOCKET[i], step, join_mask);
          end
          wait fork;
        end
      join
    end
    $display("cycle %0d: plane up after %0d cycles", cycle, cycle - start);
  endtask
