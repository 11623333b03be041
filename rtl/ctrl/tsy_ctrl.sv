// =============================================================================
// tsy_ctrl.sv : APB register file, link and domain control
// =============================================================================

`include "tsy_assert.svh"

module tsy_ctrl
  import tsy_pkg::*;
  import tsy_ctrl_pkg::*;
#(
    parameter int unsigned TC_LINES_INST = TC_LINES,
    parameter int unsigned HF_LINES_INST = HF_LINES
) (
    input logic clk_i,
    // Assertions sample the reset in their disable clause
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Straps
    input logic [SOCKET_W-1:0] socket_id_i,
    input logic [ PLANE_W-1:0] plane_id_i,

    // APB completer
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    output logic irq_o,

    // Link agent control
    output logic [      NUM_PORTS-1:0] link_en_o,
    output logic [      NUM_PORTS-1:0] link_req_o,
    output logic [      NUM_PORTS-1:0] link_up_o,
    output logic [      NUM_PORTS-1:0] link_deact_hint_o,
    output logic [DEACT_TIMEOUT_W-1:0] deact_timeout_o,
    output logic [     CFG_BYTE_W-1:0] crd_idle_o,
    output logic [     CFG_BYTE_W-1:0] req_starve_o,

    // Link agent status
    input logic           [NUM_PORTS-1:0] link_ack_i,
    input logic           [NUM_PORTS-1:0] link_down_i,
    input tsy_cxs_state_e [NUM_PORTS-1:0] tx_state_i,
    input tsy_cxs_state_e [NUM_PORTS-1:0] rx_state_i,
    input logic           [NUM_PORTS-1:0] peer_deact_hint_i,
    input logic           [NUM_PORTS-1:0] rx_empty_i,

    // Error events
    input tsy_link_err_t [      NUM_PORTS-1:0] link_err_i,
    input tsy_coh_err_t  [COH_ERR_SOURCES-1:0] coh_err_i,

    // Counter events
    input logic [NUM_PORTS-1:0]                   stat_flit_i,
    input logic [NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_bytes_i,
    input logic [NUM_PORTS-1:0]                   stat_crd_stall_i,
    input logic                                   retry_i,
    input logic                                   escalation_i,
    input logic                                   recall_i,

    // Idle reports for quiesce
    input logic tracker_idle_i,
    input logic engine_idle_i,
    input logic persist_idle_i,
    input logic staged_idle_i,
    input logic mesh_idle_i,

    // Coherence configuration
    output logic [  TIMEOUT_W-1:0] req_timeout_o,
    output logic [WAY_LIMIT_W-1:0] tc_way_limit_o,
    output logic [  NODE_ID_W-1:0] home_node_o,
    output logic [  NODE_ID_W-1:0] bridge_node_o,
    output logic [ HOME_LSB_W-1:0] home_lsb_o,
    output logic                   join_ack_o,
    output logic                   quiesce_req_o
);

  localparam logic [4:0] TcLinesLog2 = 5'($clog2(TC_LINES_INST));
  localparam logic [4:0] HfLinesLog2 = 5'($clog2(HF_LINES_INST));

  // ===========================================================================
  // APB access
  // ===========================================================================

  // Ready rises in the first cycle after reset, so a transfer whose setup
  // phase fell in reset completes one cycle later.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  logic                  access;
  logic                  write;
  logic [APB_ADDR_W-1:0] addr;
  logic                  listed;
  logic [APB_DATA_W-1:0] read_word;
  logic [APB_DATA_W-1:0] write_word;
  logic [           1:0] clear_ones;

  assign access     = psel_i & penable_i & ready_q;
  assign write      = access & pwrite_i;
  assign addr       = {paddr_i[APB_ADDR_W-1:2], 2'b00};
  assign write_word = strobe_merge(read_word, pwdata_i, pstrb_i);
  assign clear_ones = pwdata_i[1:0] & {2{pstrb_i[0]}};

  assign pready_o   = ready_q;
  assign pslverr_o  = access & ~listed;
  assign prdata_o   = (access && !pwrite_i) ? read_word : '0;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  logic                [      NODE_ID_W-1:0] home_node_q;
  logic                [      NODE_ID_W-1:0] bridge_node_q;
  logic                [     HOME_LSB_W-1:0] home_lsb_q;
  logic                                      join_req_q;
  logic                                      quiesce_req_q;
  logic                [      TIMEOUT_W-1:0] req_timeout_q;
  logic                [    WAY_LIMIT_W-1:0] way_limit_q;
  tsy_ctrl_link_cfg_t                        link_cfg_q;
  logic                [DEACT_TIMEOUT_W-1:0] deact_timeout_q;
  tsy_ctrl_link_ctl_t  [      NUM_PORTS-1:0] link_ctl_q;
  logic                [    NUM_RECORDS-1:0] irq_enable_q;
  logic                                      cnt_enable_q;

  logic                [    WAY_LIMIT_W-1:0] way_limit_written;
  // Reserved bits of a write are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  tsy_ctrl_mesh_node_t                       mesh_node_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mesh_node_written = write_word;

  always_comb begin
    way_limit_written = write_word[WAY_LIMIT_W-1:0];
    if (way_limit_written < WAY_LIMIT_MIN) begin
      way_limit_written = WAY_LIMIT_MIN;
    end else if (way_limit_written > WAY_LIMIT_MAX) begin
      way_limit_written = WAY_LIMIT_MAX;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_node_q           <= HOME_NODE_RST;
      bridge_node_q         <= BRIDGE_NODE_RST;
      home_lsb_q            <= HOME_LSB_RST;
      join_req_q            <= 1'b0;
      quiesce_req_q         <= 1'b0;
      req_timeout_q         <= TIMEOUT_W'(TIMEOUT_RST);
      way_limit_q           <= WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
      link_cfg_q.crd_idle   <= CRD_IDLE_RST;
      link_cfg_q.req_starve <= REQ_STARVE_RST;
      deact_timeout_q       <= DEACT_TIMEOUT_RST;
      link_ctl_q            <= '0;
      irq_enable_q          <= '0;
      cnt_enable_q          <= 1'b0;
    end else if (write) begin
      unique case (addr)
        REG_MESH_NODE: begin
          home_node_q   <= mesh_node_written.home_node;
          bridge_node_q <= mesh_node_written.bridge_node;
          home_lsb_q    <= mesh_node_written.home_lsb;
        end
        REG_DOMAIN_CTL: begin
          join_req_q    <= write_word[0];
          quiesce_req_q <= write_word[1];
        end
        REG_REQ_TIMEOUT:   req_timeout_q <= write_word[TIMEOUT_W-1:0];
        REG_TC_WAY_LIMIT:  way_limit_q <= way_limit_written;
        REG_LINK_CFG:      link_cfg_q <= write_word[$bits(tsy_ctrl_link_cfg_t)-1:0];
        REG_DEACT_TIMEOUT: deact_timeout_q <= write_word[DEACT_TIMEOUT_W-1:0];
        REG_IRQ_ENABLE:    irq_enable_q <= write_word[NUM_RECORDS-1:0];
        REG_CNT_CTL:       cnt_enable_q <= write_word[0];
        default: begin
          for (int unsigned d = 0; d < NUM_PORTS; d++) begin
            if (addr == REG_LINK_CTL + APB_ADDR_W'(d * LINK_STRIDE)) begin
              link_ctl_q[d] <= write_word[$bits(tsy_ctrl_link_ctl_t)-1:0];
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Link status and domain
  // ===========================================================================

  tsy_ctrl_link_status_t [NUM_PORTS-1:0] link_status_q;
  logic                                  join_ack_q;
  logic                                  idle_q;
  logic                  [NUM_PORTS-1:0] link_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        link_status_q[d]           <= '0;
        link_status_q[d].link_down <= 1'b1;
        link_status_q[d].tx_state  <= CXS_STOP;
        link_status_q[d].rx_state  <= CXS_STOP;
        link_status_q[d].rx_empty  <= 1'b1;
      end
    end else begin
      for (int unsigned d = 0; d < NUM_PORTS; d++) begin
        link_status_q[d].link_ack        <= link_ack_i[d];
        link_status_q[d].link_down       <= link_down_i[d];
        link_status_q[d].rsvd            <= '0;
        link_status_q[d].tx_state        <= tx_state_i[d];
        link_status_q[d].rx_state        <= rx_state_i[d];
        link_status_q[d].peer_deact_hint <= peer_deact_hint_i[d];
        link_status_q[d].rx_empty        <= rx_empty_i[d];
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NUM_PORTS; d++) begin
      link_ready[d] = link_status_q[d].link_ack & link_ctl_q[d].link_up;
    end
  end

  // Leaving the domain is not supported, so the acknowledge holds until reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_ack_q <= 1'b0;
      idle_q     <= 1'b0;
    end else begin
      join_ack_q <= join_ack_q | (join_req_q & (&link_ready));
      idle_q     <= quiesce_req_q & tracker_idle_i & engine_idle_i & persist_idle_i & staged_idle_i
                    & mesh_idle_i;
    end
  end

  // ===========================================================================
  // Error records
  // ===========================================================================

  logic                 [NUM_RECORDS-1:0]                  err_clear_valid;
  logic                 [NUM_RECORDS-1:0]                  err_clear_overflow;
  logic                 [NUM_RECORDS-1:0]                  err_count_write;
  tsy_ctrl_err_status_t [NUM_RECORDS-1:0]                  err_status;
  tsy_ctrl_err_info_t   [NUM_RECORDS-1:0]                  err_info;
  logic                 [NUM_RECORDS-1:0][LINE_ADDR_W-1:0] err_addr;
  logic                 [NUM_RECORDS-1:0][ERR_COUNT_W-1:0] err_count;
  logic                 [NUM_RECORDS-1:0]                  irq_status;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RECORDS; r++) begin
      err_clear_valid[r] = write && (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS
                           - REG_ERR0_STATUS) + ERR_STATUS) && clear_ones[0];
      err_clear_overflow[r] = write && (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) *
                              (REG_ERR1_STATUS - REG_ERR0_STATUS) + ERR_STATUS) && clear_ones[1];
      err_count_write[r] = write && (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS
                           - REG_ERR0_STATUS) + ERR_COUNT);
      irq_status[r] = err_status[r].valid & irq_enable_q[r];
    end
  end

  tsy_ctrl_errors u_errors (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_err_i      (link_err_i),
      .coh_err_i       (coh_err_i),
      .clear_valid_i   (err_clear_valid),
      .clear_overflow_i(err_clear_overflow),
      .count_write_i   (err_count_write),
      .count_wdata_i   (write_word[ERR_COUNT_W-1:0]),
      .status_o        (err_status),
      .info_o          (err_info),
      .addr_o          (err_addr),
      .count_o         (err_count)
  );

  assign irq_o = |irq_status;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NUM_COUNTERS-1:0]            cnt_write;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] cnt_value;

  always_comb begin
    for (int unsigned d = 0; d < NUM_PORTS; d++) begin
      cnt_write[d*PORT_COUNTERS+CNT_FLITS] = write && (addr == REG_CNT_FLITS
                                             + APB_ADDR_W'(d * LINK_STRIDE));
      cnt_write[d*PORT_COUNTERS+CNT_BYTES] = write && (addr == REG_CNT_BYTES
                                             + APB_ADDR_W'(d * LINK_STRIDE));
      cnt_write[d*PORT_COUNTERS+CNT_STALLS] = write && (addr == REG_CNT_STALLS
                                              + APB_ADDR_W'(d * LINK_STRIDE));
    end
    cnt_write[CNT_RETRIES]     = write && (addr == REG_CNT_RETRIES);
    cnt_write[CNT_ESCALATIONS] = write && (addr == REG_CNT_ESCALATIONS);
    cnt_write[CNT_RECALLS]     = write && (addr == REG_CNT_RECALLS);
  end

  tsy_ctrl_counters u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cnt_enable_q),
      .stat_flit_i     (stat_flit_i),
      .stat_bytes_i    (stat_bytes_i),
      .stat_crd_stall_i(stat_crd_stall_i),
      .retry_i         (retry_i),
      .escalation_i    (escalation_i),
      .recall_i        (recall_i),
      .write_i         (cnt_write),
      .wdata_i         (pwdata_i),
      .wstrb_i         (pstrb_i),
      .count_o         (cnt_value)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  tsy_ctrl_config_t    config_word;
  tsy_ctrl_mesh_node_t mesh_node_word;

  always_comb begin
    mesh_node_word             = '0;
    mesh_node_word.home_node   = home_node_q;
    mesh_node_word.bridge_node = bridge_node_q;
    mesh_node_word.home_lsb    = home_lsb_q;
    config_word                = '0;
    config_word.socket         = socket_id_i;
    config_word.plane          = plane_id_i;
    config_word.tc_lines_log2  = TcLinesLog2;
    config_word.hf_lines_log2  = HfLinesLog2;
  end

  always_comb begin
    listed    = 1'b1;
    read_word = '0;
    unique case (addr)
      REG_ID:              read_word = {ID_PART, ID_MAJOR, ID_MINOR};
      REG_CONFIG:          read_word = config_word;
      REG_MESH_NODE:       read_word = mesh_node_word;
      REG_DOMAIN_CTL:      read_word = {30'd0, quiesce_req_q, join_req_q};
      REG_DOMAIN_STATUS:   read_word = {30'd0, idle_q, join_ack_q};
      REG_REQ_TIMEOUT:     read_word = APB_DATA_W'(req_timeout_q);
      REG_TC_WAY_LIMIT:    read_word = APB_DATA_W'(way_limit_q);
      REG_LINK_CFG:        read_word = APB_DATA_W'(link_cfg_q);
      REG_DEACT_TIMEOUT:   read_word = APB_DATA_W'(deact_timeout_q);
      REG_IRQ_ENABLE:      read_word = APB_DATA_W'(irq_enable_q);
      REG_IRQ_STATUS:      read_word = APB_DATA_W'(irq_status);
      REG_CNT_RETRIES:     read_word = cnt_value[CNT_RETRIES];
      REG_CNT_ESCALATIONS: read_word = cnt_value[CNT_ESCALATIONS];
      REG_CNT_RECALLS:     read_word = cnt_value[CNT_RECALLS];
      REG_CNT_CTL:         read_word = APB_DATA_W'(cnt_enable_q);
      default: begin
        listed = 1'b0;
        for (int unsigned d = 0; d < NUM_PORTS; d++) begin
          if (addr == REG_LINK_CTL + APB_ADDR_W'(d * LINK_STRIDE)) begin
            listed    = 1'b1;
            read_word = APB_DATA_W'(link_ctl_q[d]);
          end
          if (addr == REG_LINK_STATUS + APB_ADDR_W'(d * LINK_STRIDE)) begin
            listed    = 1'b1;
            read_word = APB_DATA_W'(link_status_q[d]);
          end
          if (addr == REG_CNT_FLITS + APB_ADDR_W'(d * LINK_STRIDE)) begin
            listed    = 1'b1;
            read_word = cnt_value[d*PORT_COUNTERS+CNT_FLITS];
          end
          if (addr == REG_CNT_BYTES + APB_ADDR_W'(d * LINK_STRIDE)) begin
            listed    = 1'b1;
            read_word = cnt_value[d*PORT_COUNTERS+CNT_BYTES];
          end
          if (addr == REG_CNT_STALLS + APB_ADDR_W'(d * LINK_STRIDE)) begin
            listed    = 1'b1;
            read_word = cnt_value[d*PORT_COUNTERS+CNT_STALLS];
          end
        end
        for (int unsigned r = 0; r < NUM_RECORDS; r++) begin
          if (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS - REG_ERR0_STATUS)
              + ERR_STATUS) begin
            listed    = 1'b1;
            read_word = err_status[r];
          end
          if (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS - REG_ERR0_STATUS)
              + ERR_INFO) begin
            listed    = 1'b1;
            read_word = err_info[r];
          end
          if (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS - REG_ERR0_STATUS)
              + ERR_ADDR_LO) begin
            listed    = 1'b1;
            read_word = err_addr[r][ADDR_LO_W-1:0];
          end
          if (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS - REG_ERR0_STATUS)
              + ERR_ADDR_HI) begin
            listed    = 1'b1;
            read_word = APB_DATA_W'(err_addr[r][LINE_ADDR_W-1:ADDR_LO_W]);
          end
          if (addr == REG_ERR0_STATUS + APB_ADDR_W'(r) * (REG_ERR1_STATUS - REG_ERR0_STATUS)
              + ERR_COUNT) begin
            listed    = 1'b1;
            read_word = APB_DATA_W'(err_count[r]);
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned d = 0; d < NUM_PORTS; d++) begin
      link_en_o[d]         = link_ctl_q[d].link_en;
      link_req_o[d]        = link_ctl_q[d].link_req;
      link_up_o[d]         = link_ctl_q[d].link_up;
      link_deact_hint_o[d] = link_ctl_q[d].deact_hint;
    end
  end

  assign deact_timeout_o = deact_timeout_q;
  assign crd_idle_o      = link_cfg_q.crd_idle;
  assign req_starve_o    = link_cfg_q.req_starve;
  assign req_timeout_o   = req_timeout_q;
  assign tc_way_limit_o  = way_limit_q;
  assign home_node_o     = home_node_q;
  assign bridge_node_o   = bridge_node_q;
  assign home_lsb_o      = home_lsb_q;
  assign join_ack_o      = join_ack_q;
  assign quiesce_req_o   = quiesce_req_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `TSY_ASSERT(a_apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `TSY_ASSERT(a_apb_stable, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                            && $stable(pwdata_i) && $stable(pstrb_i), clk_i, rst_ni)
  `TSY_ASSERT(a_apb_penable_needs_psel, penable_i |-> psel_i, clk_i, rst_ni)
  `TSY_ASSERT(a_apb_ready_after_reset, !pready_o |=> pready_o, clk_i, rst_ni)
  `TSY_ASSERT(a_apb_slverr_in_access, pslverr_o |-> psel_i && penable_i && pready_o, clk_i, rst_ni)
  `TSY_ASSERT(a_apb_rdata_idle, !(psel_i && penable_i) |-> prdata_o == '0, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_apb_known, {pready_o, pslverr_o, prdata_o}, clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `TSY_ASSERT(a_way_limit_range, way_limit_q >= WAY_LIMIT_MIN && way_limit_q <= WAY_LIMIT_MAX,
              clk_i, rst_ni)
  `TSY_ASSERT(a_join_ack_sticky, join_ack_q |=> join_ack_q, clk_i, rst_ni)
  `TSY_ASSERT(a_idle_needs_quiesce, idle_q |-> $past(quiesce_req_q), clk_i, rst_ni)
  `TSY_ASSERT(a_irq_level, irq_o == (irq_status != '0), clk_i, rst_ni)

endmodule
