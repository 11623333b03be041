// =============================================================================
// tb_scb_smoke.sv : one full-size bridge with link peers
// =============================================================================

// Full-size tag arrays unless a wrapper asks for less. A netlist has no
// parameters, so a gate-level run defines the size it was synthesized at.
module tb_scb_smoke
  import tsy_pkg::*;
#(
`ifdef SCB_NETLIST_LINES
  parameter int unsigned TC_LINES_TB = `SCB_NETLIST_LINES,
  parameter int unsigned HF_LINES_TB = `SCB_NETLIST_LINES
`else
  parameter int unsigned TC_LINES_TB = TC_LINES,
  parameter int unsigned HF_LINES_TB = HF_LINES
`endif
);

  import tb_ctrl_pkg::hdr;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 40;
  localparam int unsigned MESH_CREDITS = 15;
  localparam int unsigned CREDIT_WAIT = 64;
  localparam int unsigned ANSWER_WAIT = 400;
  localparam int unsigned WATCHDOG = 40000;

  // Register offsets and reset values
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [31:0] ID_RESET = 32'h5343_0100;
  localparam logic [6:0] BRIDGE_NODE = 7'h20;
  localparam int unsigned CLUSTER = 5;
  localparam logic [7:0] REQUEST_TXN = 8'h3c;
  localparam logic [6:0] HOME_NODE = 7'h10;
  localparam logic [7:0] SNOOP_TXN = 8'h5a;
  localparam int unsigned HOME_LSB = 49;
  localparam int unsigned SWEEP_WAIT = 4000;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                         clk;
  logic                                         rst_n;
  logic      [ SOCKET_W-1:0]                    socket_id;
  logic      [  PLANE_W-1:0]                    plane_id;
  logic                                         irq;

  logic                                         mesh_rx_req_valid;
  tsy_mreq_t                                    mesh_rx_req_flit;
  logic                                         mesh_rx_req_crd;
  logic                                         mesh_rx_rsp_valid;
  tsy_mrsp_t                                    mesh_rx_rsp_flit;
  logic                                         mesh_rx_rsp_crd;
  logic                                         mesh_rx_snp_valid;
  tsy_msnp_t                                    mesh_rx_snp_flit;
  logic                                         mesh_rx_snp_crd;
  logic                                         mesh_rx_dat_valid;
  tsy_mdat_t                                    mesh_rx_dat_flit;
  logic                                         mesh_rx_dat_crd;
  logic                                         mesh_tx_req_valid;
  tsy_mreq_t                                    mesh_tx_req_flit;
  logic                                         mesh_tx_req_crd;
  logic                                         mesh_tx_rsp_valid;
  tsy_mrsp_t                                    mesh_tx_rsp_flit;
  logic                                         mesh_tx_rsp_crd;
  logic                                         mesh_tx_snp_valid;
  tsy_msnp_t                                    mesh_tx_snp_flit;
  logic                                         mesh_tx_snp_crd;
  logic                                         mesh_tx_dat_valid;
  tsy_mdat_t                                    mesh_tx_dat_flit;
  logic                                         mesh_tx_dat_crd;

  logic      [NUM_PORTS-1:0]                    cxs_tx_valid;
  logic      [NUM_PORTS-1:0]                    cxs_tx_validchk;
  logic      [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_tx_data;
  logic      [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_tx_datachk;
  logic      [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_tx_cntl;
  logic      [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_tx_cntlchk;
  logic      [NUM_PORTS-1:0]                    cxs_tx_crdgnt;
  logic      [NUM_PORTS-1:0]                    cxs_tx_crdgntchk;
  logic      [NUM_PORTS-1:0]                    cxs_tx_crdrtn;
  logic      [NUM_PORTS-1:0]                    cxs_tx_crdrtnchk;
  logic      [NUM_PORTS-1:0]                    cxs_tx_activereq;
  logic      [NUM_PORTS-1:0]                    cxs_tx_activereqchk;
  logic      [NUM_PORTS-1:0]                    cxs_tx_activeack;
  logic      [NUM_PORTS-1:0]                    cxs_tx_activeackchk;
  logic      [NUM_PORTS-1:0]                    cxs_tx_deacthint;
  logic      [NUM_PORTS-1:0]                    cxs_rx_valid;
  logic      [NUM_PORTS-1:0]                    cxs_rx_validchk;
  logic      [NUM_PORTS-1:0][       FLIT_W-1:0] cxs_rx_data;
  logic      [NUM_PORTS-1:0][CXS_DATACHK_W-1:0] cxs_rx_datachk;
  logic      [NUM_PORTS-1:0][   CXS_CNTL_W-1:0] cxs_rx_cntl;
  logic      [NUM_PORTS-1:0][CXS_CNTLCHK_W-1:0] cxs_rx_cntlchk;
  logic      [NUM_PORTS-1:0]                    cxs_rx_crdgnt;
  logic      [NUM_PORTS-1:0]                    cxs_rx_crdgntchk;
  logic      [NUM_PORTS-1:0]                    cxs_rx_crdrtn;
  logic      [NUM_PORTS-1:0]                    cxs_rx_crdrtnchk;
  logic      [NUM_PORTS-1:0]                    cxs_rx_activereq;
  logic      [NUM_PORTS-1:0]                    cxs_rx_activereqchk;
  logic      [NUM_PORTS-1:0]                    cxs_rx_activeack;
  logic      [NUM_PORTS-1:0]                    cxs_rx_activeackchk;
  logic      [NUM_PORTS-1:0]                    cxs_rx_deacthint;

  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic      [         11:0]                    paddr;
  logic      [         31:0]                    pwdata;
  logic      [          3:0]                    pstrb;
  logic      [          2:0]                    pprot;
  logic                                         pready;
  logic      [         31:0]                    prdata;
  logic                                         pslverr;

  tsy_scb #(
`ifndef SCB_NETLIST_LINES
    .TC_LINES_INST(TC_LINES_TB),
    .HF_LINES_INST(HF_LINES_TB)
`endif
  ) dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .socket_id_i          (socket_id),
    .plane_id_i           (plane_id),
    .irq_o                (irq),
    .mesh_rx_req_valid_i  (mesh_rx_req_valid),
    .mesh_rx_req_flit_i   (mesh_rx_req_flit),
    .mesh_rx_req_crd_o    (mesh_rx_req_crd),
    .mesh_rx_rsp_valid_i  (mesh_rx_rsp_valid),
    .mesh_rx_rsp_flit_i   (mesh_rx_rsp_flit),
    .mesh_rx_rsp_crd_o    (mesh_rx_rsp_crd),
    .mesh_rx_snp_valid_i  (mesh_rx_snp_valid),
    .mesh_rx_snp_flit_i   (mesh_rx_snp_flit),
    .mesh_rx_snp_crd_o    (mesh_rx_snp_crd),
    .mesh_rx_dat_valid_i  (mesh_rx_dat_valid),
    .mesh_rx_dat_flit_i   (mesh_rx_dat_flit),
    .mesh_rx_dat_crd_o    (mesh_rx_dat_crd),
    .mesh_tx_req_valid_o  (mesh_tx_req_valid),
    .mesh_tx_req_flit_o   (mesh_tx_req_flit),
    .mesh_tx_req_crd_i    (mesh_tx_req_crd),
    .mesh_tx_rsp_valid_o  (mesh_tx_rsp_valid),
    .mesh_tx_rsp_flit_o   (mesh_tx_rsp_flit),
    .mesh_tx_rsp_crd_i    (mesh_tx_rsp_crd),
    .mesh_tx_snp_valid_o  (mesh_tx_snp_valid),
    .mesh_tx_snp_flit_o   (mesh_tx_snp_flit),
    .mesh_tx_snp_crd_i    (mesh_tx_snp_crd),
    .mesh_tx_dat_valid_o  (mesh_tx_dat_valid),
    .mesh_tx_dat_flit_o   (mesh_tx_dat_flit),
    .mesh_tx_dat_crd_i    (mesh_tx_dat_crd),
    .cxs_tx_valid_o       (cxs_tx_valid),
    .cxs_tx_validchk_o    (cxs_tx_validchk),
    .cxs_tx_data_o        (cxs_tx_data),
    .cxs_tx_datachk_o     (cxs_tx_datachk),
    .cxs_tx_cntl_o        (cxs_tx_cntl),
    .cxs_tx_cntlchk_o     (cxs_tx_cntlchk),
    .cxs_tx_crdgnt_i      (cxs_tx_crdgnt),
    .cxs_tx_crdgntchk_i   (cxs_tx_crdgntchk),
    .cxs_tx_crdrtn_o      (cxs_tx_crdrtn),
    .cxs_tx_crdrtnchk_o   (cxs_tx_crdrtnchk),
    .cxs_tx_activereq_o   (cxs_tx_activereq),
    .cxs_tx_activereqchk_o(cxs_tx_activereqchk),
    .cxs_tx_activeack_i   (cxs_tx_activeack),
    .cxs_tx_activeackchk_i(cxs_tx_activeackchk),
    .cxs_tx_deacthint_i   (cxs_tx_deacthint),
    .cxs_rx_valid_i       (cxs_rx_valid),
    .cxs_rx_validchk_i    (cxs_rx_validchk),
    .cxs_rx_data_i        (cxs_rx_data),
    .cxs_rx_datachk_i     (cxs_rx_datachk),
    .cxs_rx_cntl_i        (cxs_rx_cntl),
    .cxs_rx_cntlchk_i     (cxs_rx_cntlchk),
    .cxs_rx_crdgnt_o      (cxs_rx_crdgnt),
    .cxs_rx_crdgntchk_o   (cxs_rx_crdgntchk),
    .cxs_rx_crdrtn_i      (cxs_rx_crdrtn),
    .cxs_rx_crdrtnchk_i   (cxs_rx_crdrtnchk),
    .cxs_rx_activereq_i   (cxs_rx_activereq),
    .cxs_rx_activereqchk_i(cxs_rx_activereqchk),
    .cxs_rx_activeack_o   (cxs_rx_activeack),
    .cxs_rx_activeackchk_o(cxs_rx_activeackchk),
    .cxs_rx_deacthint_o   (cxs_rx_deacthint),
    .psel_i               (psel),
    .penable_i            (penable),
    .pwrite_i             (pwrite),
    .paddr_i              (paddr),
    .pwdata_i             (pwdata),
    .pstrb_i              (pstrb),
    .pprot_i              (pprot),
    .pready_o             (pready),
    .prdata_o             (prdata),
    .pslverr_o            (pslverr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Link peers
  // ===========================================================================

  string test_name;
  logic  peers_on;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    peers_on = test_name != "smoke";
  end

  for (genvar d = 0; d < NUM_PORTS; d++) begin : g_peer
    scb_link_peer #(
      .PORT(d)
    ) u_peer (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enable_i         (peers_on),
      .socket_i         (socket_id),
      .tx_valid_i       (cxs_tx_valid[d]),
      .tx_data_i        (cxs_tx_data[d]),
      .tx_cntl_i        (cxs_tx_cntl[d]),
      .tx_crdrtn_i      (cxs_tx_crdrtn[d]),
      .tx_activereq_i   (cxs_tx_activereq[d]),
      .tx_crdgnt_o      (cxs_tx_crdgnt[d]),
      .tx_crdgntchk_o   (cxs_tx_crdgntchk[d]),
      .tx_activeack_o   (cxs_tx_activeack[d]),
      .tx_activeackchk_o(cxs_tx_activeackchk[d]),
      .tx_deacthint_o   (cxs_tx_deacthint[d]),
      .rx_valid_o       (cxs_rx_valid[d]),
      .rx_validchk_o    (cxs_rx_validchk[d]),
      .rx_data_o        (cxs_rx_data[d]),
      .rx_datachk_o     (cxs_rx_datachk[d]),
      .rx_cntl_o        (cxs_rx_cntl[d]),
      .rx_cntlchk_o     (cxs_rx_cntlchk[d]),
      .rx_crdrtn_o      (cxs_rx_crdrtn[d]),
      .rx_crdrtnchk_o   (cxs_rx_crdrtnchk[d]),
      .rx_activereq_o   (cxs_rx_activereq[d]),
      .rx_activereqchk_o(cxs_rx_activereqchk[d]),
      .rx_crdgnt_i      (cxs_rx_crdgnt[d]),
      .rx_activeack_i   (cxs_rx_activeack[d])
    );
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;

  always @(posedge clk) cycle++;

  function automatic void fail(string what); /*verilator no_inline_task*/
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic void expect_eq(string what, longint unsigned seen, longint unsigned expected); /*verilator no_inline_task*/
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  // Odd parity per byte of a check group
  function automatic logic odd_parity(logic [7:0] bits); /*verilator no_inline_task*/
    return ~^bits;
  endfunction

  // Every output known, and the check outputs odd parity of their signals
  task automatic check_outputs(string when); /*verilator no_inline_task*/
    logic [CXS_DATACHK_W-1:0] data_chk;
    logic [CXS_CNTLCHK_W-1:0] cntl_chk;
    logic [             31:0] control_bits;
    checks++;
    if ($isunknown(
            {irq, mesh_rx_req_crd, mesh_rx_rsp_crd, mesh_rx_snp_crd, mesh_rx_dat_crd}
        ) || $isunknown(
            {mesh_tx_req_valid, mesh_tx_rsp_valid, mesh_tx_snp_valid, mesh_tx_dat_valid}
        ) || $isunknown(
            {pready, prdata, pslverr}
        )) begin
      fail($sformatf("%s: mesh, APB or interrupt output unknown", when));
    end
    control_bits = {cxs_tx_valid, cxs_tx_validchk, cxs_tx_crdrtn, cxs_tx_crdrtnchk};
    control_bits = {control_bits, cxs_tx_activereq, cxs_tx_activereqchk, cxs_rx_deacthint};
    if ($isunknown(
            control_bits
        ) || $isunknown(
            {cxs_rx_crdgnt, cxs_rx_crdgntchk, cxs_rx_activeack, cxs_rx_activeackchk}
        )) begin
      fail($sformatf("%s: CXS control output unknown", when));
    end
    for (int d = 0; d < NUM_PORTS; d++) begin
      expect_eq($sformatf("%s: port %0d VALIDCHK", when, d), cxs_tx_validchk[d], !cxs_tx_valid[d]);
      expect_eq($sformatf("%s: port %0d TX CRDRTNCHK", when, d), cxs_tx_crdrtnchk[d],
                !cxs_tx_crdrtn[d]);
      expect_eq($sformatf("%s: port %0d ACTIVEREQCHK", when, d), cxs_tx_activereqchk[d],
                !cxs_tx_activereq[d]);
      expect_eq($sformatf("%s: port %0d RX CRDGNTCHK", when, d), cxs_rx_crdgntchk[d],
                !cxs_rx_crdgnt[d]);
      expect_eq($sformatf("%s: port %0d ACTIVEACKCHK", when, d), cxs_rx_activeackchk[d],
                !cxs_rx_activeack[d]);

      checks++;
      if ($isunknown({cxs_tx_data[d], cxs_tx_datachk[d], cxs_tx_cntl[d], cxs_tx_cntlchk[d]})) begin
        fail($sformatf("%s: port %0d CXS payload or its check bits unknown", when, d));
      end
      for (int b = 0; b < CXS_DATACHK_W; b++) begin
        data_chk[b] = odd_parity(cxs_tx_data[d][8*b+:8]);
      end
      cntl_chk[0] = odd_parity(cxs_tx_cntl[d][7:0]);
      cntl_chk[1] = odd_parity(cxs_tx_cntl[d][15:8]);
      cntl_chk[2] = odd_parity({6'b0, cxs_tx_cntl[d][17:16]});
      expect_eq($sformatf("%s: port %0d DATACHK", when, d), cxs_tx_datachk[d], data_chk);
      expect_eq($sformatf("%s: port %0d CNTLCHK", when, d), cxs_tx_cntlchk[d], cntl_chk);
    end
  endtask

  // Every valid, credit and ready output low
  task automatic check_quiet(string when); /*verilator no_inline_task*/
    expect_eq({when, ": mesh valid and credit outputs"}, {
              mesh_rx_req_crd,
              mesh_rx_rsp_crd,
              mesh_rx_snp_crd,
              mesh_rx_dat_crd,
              mesh_tx_req_valid,
              mesh_tx_rsp_valid,
              mesh_tx_snp_valid,
              mesh_tx_dat_valid
              }, '0);
    expect_eq({when, ": CXS valid, credit and activation outputs"}, {
              cxs_tx_valid,
              cxs_tx_crdrtn,
              cxs_tx_activereq,
              cxs_rx_crdgnt,
              cxs_rx_activeack,
              cxs_rx_deacthint
              }, '0);
    expect_eq({when, ": pready_o"}, pready, 1'b0);
    expect_eq({when, ": irq_o"}, irq, 1'b0);
  endtask

  // ===========================================================================
  // Mesh agent
  // ===========================================================================

  // Credits the bridge has returned on the request channel
  int unsigned req_credits;
  int unsigned rsp_credit_returns;
  int unsigned snp_credit_returns;
  int unsigned dat_credit_returns;
  tsy_mrsp_t   rsp_seen           [$];
  bit          tx_crd_on;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mesh_rx_req_crd === 1'b1) begin
        req_credits++;
      end
      if (mesh_rx_rsp_crd === 1'b1) begin
        rsp_credit_returns++;
      end
      if (mesh_rx_snp_crd === 1'b1) begin
        snp_credit_returns++;
      end
      if (mesh_rx_dat_crd === 1'b1) begin
        dat_credit_returns++;
      end
      if (mesh_tx_rsp_valid === 1'b1) begin
        rsp_seen.push_back(mesh_tx_rsp_flit);
      end
      if (!peers_on) begin
        checks++;
        if (mesh_tx_req_valid !== 1'b0 || mesh_tx_snp_valid !== 1'b0 || mesh_tx_dat_valid !== 1'b0)
        begin
          fail("request, snoop or data flit sent with no transaction open");
        end
      end
    end
  end

  // The mesh grants the bridge its transmit credits one a cycle after reset,
  // and a credit again for every flit it takes
  int unsigned tx_granted [4];
  logic [3:0]  tx_crd;
  logic [3:0]  tx_used;

  assign tx_used = {mesh_tx_dat_valid, mesh_tx_snp_valid, mesh_tx_rsp_valid, mesh_tx_req_valid};

  // Credits the bridge holds after an edge that took a grant and a flit
  function automatic int unsigned credits_after(int unsigned held, logic granted, logic used);
    return held + (granted === 1'b1) - (used === 1'b1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (tx_granted[ch]) tx_granted[ch] <= 0;
      tx_crd <= '0;
    end else begin
      for (int ch = 0; ch < 4; ch++) begin
        tx_granted[ch] <= credits_after(tx_granted[ch], tx_crd[ch], tx_used[ch]);
        tx_crd[ch]     <= tx_crd_on && credits_after(tx_granted[ch], tx_crd[ch], tx_used[ch]) < MESH_CREDITS;
      end
    end
  end

  assign mesh_tx_req_crd = tx_crd[0];
  assign mesh_tx_rsp_crd = tx_crd[1];
  assign mesh_tx_snp_crd = tx_crd[2];
  assign mesh_tx_dat_crd = tx_crd[3];

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error); /*verilator no_inline_task*/
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      @(posedge clk);
    end
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  `include "scb_evict.svh"
  `include "scb_pins.svh"

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic        [31:0] data;
    logic               error;
    logic        [31:0] config_expected;
    tsy_mreq_t          request;
    tsy_mrsp_t          answer;
    tsy_msnp_t          snoop;
    int unsigned        waited;
    int unsigned        seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors              = 0;
    checks              = 0;
    cycle               = 0;
    req_credits         = 0;
    rsp_credit_returns  = 0;
    snp_credit_returns  = 0;
    dat_credit_returns  = 0;
    tx_crd_on           = 1'b0;
    if (!$value$plusargs("socket=%d", socket_id)) begin
      socket_id = SOCKET_W'($urandom_range(0, NUM_SOCKETS - 1));
    end
    plane_id            = PLANE_W'($urandom_range(0, 3));

    // Mesh and APB inputs idle
    mesh_rx_req_valid   = 1'b0;
    mesh_rx_req_flit    = '0;
    mesh_rx_rsp_valid   = 1'b0;
    mesh_rx_rsp_flit    = '0;
    mesh_rx_snp_valid   = 1'b0;
    mesh_rx_snp_flit    = '0;
    mesh_rx_dat_valid   = 1'b0;
    mesh_rx_dat_flit    = '0;
    psel                = 1'b0;
    penable             = 1'b0;
    pwrite              = 1'b0;
    paddr               = '0;
    pwdata              = '0;
    pstrb               = '0;
    pprot               = '0;
    $display("socket %0d plane %0d", socket_id, plane_id);

    // Reset falls after time zero so that every asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_outputs("in reset");
      check_quiet("in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Out of reset the links stay in STOP and no transfer is offered
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset");
      expect_eq("CXS valid and activation after reset", {
                cxs_tx_valid, cxs_tx_activereq, cxs_rx_activeack}, '0);
    end
    expect_eq("request credits returned after reset", req_credits, MESH_CREDITS);
    expect_eq("response credits returned after reset", rsp_credit_returns, MESH_CREDITS);
    expect_eq("snoop credits returned after reset", snp_credit_returns, MESH_CREDITS);
    expect_eq("data credits returned after reset", dat_credit_returns, MESH_CREDITS);
    tx_crd_on = 1'b1;

    // Identification and configuration
    apb_read(REG_ID, data, error);
    expect_eq("ID", data, ID_RESET);
    expect_eq("ID pslverr", error, 1'b0);
    config_expected        = '0;
    config_expected[2:0]   = socket_id;
    config_expected[5:4]   = plane_id;
    config_expected[20:16] = 5'($clog2(TC_LINES_TB));
    config_expected[28:24] = 5'($clog2(HF_LINES_TB));
    apb_read(REG_CONFIG, data, error);
    expect_eq("CONFIG", data, config_expected);
    expect_eq("CONFIG pslverr", error, 1'b0);

    // A cluster request before the domain join is refused
    request        = '0;
    request.src    = NODE_ID_W'(CLUSTER);
    request.tgt    = BRIDGE_NODE;
    request.txn    = REQUEST_TXN;
    request.opcode = MREQ_READ_SHARED;
    request.addr   = LINE_ADDR_W'({$urandom, $urandom});
    @(negedge clk);
    mesh_rx_req_valid = 1'b1;
    mesh_rx_req_flit  = request;
    @(negedge clk);
    mesh_rx_req_valid = 1'b0;
    mesh_rx_req_flit  = '0;
    waited            = 0;
    while (rsp_seen.size() == 0 && waited < ANSWER_WAIT) begin
      @(negedge clk);
      check_outputs("request");
      waited++;
    end
    checks++;
    if (rsp_seen.size() == 0) begin
      fail($sformatf("no answer to the request within %0d cycles", ANSWER_WAIT));
    end else begin
      answer = rsp_seen.pop_front();
      expect_eq("answer opcode", answer.opcode, MRSP_ERROR);
      expect_eq("answer target", answer.tgt, NODE_ID_W'(CLUSTER));
      expect_eq("answer source", answer.src, BRIDGE_NODE);
      expect_eq("answer txn", answer.txn, REQUEST_TXN);
      $display("request answered after %0d cycles", waited + 1);
    end

    // The request credit comes back as well
    repeat (CREDIT_WAIT) @(negedge clk);
    expect_eq("request credits after the answer", req_credits, MESH_CREDITS + 1);
    expect_eq("further answers", rsp_seen.size(), 0);

    // A home snoop of a local line finds every token home, once the arrays
    // have been cleared
    snoop        = '0;
    snoop.src    = HOME_NODE;
    snoop.tgt    = BRIDGE_NODE;
    snoop.txn    = SNOOP_TXN;
    snoop.opcode = MSNP_HOME_UNIQUE;
    snoop.addr   = LINE_ADDR_W'({$urandom, $urandom});
    snoop.addr[HOME_LSB-LINE_OFFSET_W+:SOCKET_W] = socket_id;
    snoop.addr[PLANE_W-1:0] = snoop.addr[PLANE_W-1:0] ^ plane_of(snoop.addr) ^ plane_id;
    @(negedge clk);
    mesh_rx_snp_valid = 1'b1;
    mesh_rx_snp_flit  = snoop;
    @(negedge clk);
    mesh_rx_snp_valid = 1'b0;
    mesh_rx_snp_flit  = '0;
    waited            = 0;
    while (rsp_seen.size() == 0 && waited < SWEEP_WAIT) begin
      @(negedge clk);
      check_outputs("home snoop");
      waited++;
    end
    checks++;
    if (rsp_seen.size() == 0) begin
      fail($sformatf("no answer to the home snoop within %0d cycles", SWEEP_WAIT));
    end else begin
      answer = rsp_seen.pop_front();
      expect_eq("snoop answer opcode", answer.opcode, MRSP_SNP_RESP);
      expect_eq("snoop answer state", answer.state, MST_UC);
      expect_eq("snoop answer target", answer.tgt, HOME_NODE);
      expect_eq("snoop answer txn", answer.txn, SNOOP_TXN);
      $display("home snoop answered after %0d cycles", waited + 1);
    end

    if (test_name == "evict") begin
      run_evict();
    end else if (test_name.substr(0, 4) == "pins_") begin
      run_pins();
    end

    if (errors == 0 && checks > 0 && tb_ctrl_pkg::header_missing == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
