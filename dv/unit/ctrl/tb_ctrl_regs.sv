// =============================================================================
// tb_ctrl_regs.sv : register map against the software header and a model
// =============================================================================

module tb_ctrl_regs;

  import tsy_pkg::*;
  import tsy_ctrl_pkg::tsy_coh_err_t;
  import tsy_ctrl_pkg::COH_ERR_TCACHE;
  import tsy_ctrl_pkg::COH_ERR_HFILTER;
  import tsy_ctrl_pkg::COH_ERR_MESH;
  import tb_ctrl_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 24000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned PORTS = 3;
  localparam int unsigned RECORDS = 2;
  localparam int unsigned COH_SOURCES = 5;
  localparam int unsigned COUNTERS = 12;

  // Link error kinds in code order, and the most of each that one port reports in a cycle
  localparam int LINK_KINDS = 10;
  localparam int LINK_BOUND[LINK_KINDS] = '{
      LINK_CNTL_PARITY_MAX,
      LINK_CTRL_PARITY_MAX,
      LINK_HDR_PARITY_MAX,
      LINK_DATA_PARITY_MAX,
      LINK_END_ERROR_MAX,
      LINK_SEQUENCE_MAX,
      LINK_TIMEOUT_MAX,
      LINK_ECC_CORR_MAX,
      LINK_ECC_UNCORR_MAX,
      LINK_ECC_LINE_MAX
  };
  localparam int LINK_CORRECTED = 7;

  function automatic int link_count(tsy_link_err_t events, int kind);
    case (kind)
      0:       return int'(events.cntl_parity);
      1:       return int'(events.ctrl_parity);
      2:       return int'(events.hdr_parity);
      3:       return int'(events.data_parity);
      4:       return int'(events.end_error);
      5:       return int'(events.out_of_sequence);
      6:       return int'(events.deact_timeout);
      7:       return int'(events.ecc_corrected);
      8:       return int'(events.ecc_uncorrected);
      default: return int'(events.ecc_line_uncorrected);
    endcase
  endfunction

  function automatic tsy_link_err_t link_with(tsy_link_err_t events, int kind, int count);
    case (kind)
      0:       events.cntl_parity = LINK_CNTL_PARITY_W'(count);
      1:       events.ctrl_parity = LINK_CTRL_PARITY_W'(count);
      2:       events.hdr_parity = LINK_HDR_PARITY_W'(count);
      3:       events.data_parity = LINK_DATA_PARITY_W'(count);
      4:       events.end_error = LINK_END_ERROR_W'(count);
      5:       events.out_of_sequence = LINK_SEQUENCE_W'(count);
      6:       events.deact_timeout = LINK_TIMEOUT_W'(count);
      7:       events.ecc_corrected = LINK_ECC_CORR_W'(count);
      8:       events.ecc_uncorrected = LINK_ECC_UNCORR_W'(count);
      default: events.ecc_line_uncorrected = LINK_ECC_LINE_W'(count);
    endcase
    return events;
  endfunction

  // Half the time a single event, otherwise any count up to the bound
  function automatic tsy_link_err_t link_random(tsy_link_err_t events, int kind);
    int count;
    count = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, LINK_BOUND[kind]);
    return link_with(events, kind, count);
  endfunction

  function automatic tsy_link_err_t link_all_max();
    tsy_link_err_t events;
    events = '0;
    for (int k = 0; k < LINK_KINDS; k++) events = link_with(events, k, LINK_BOUND[k]);
    return events;
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic           [       SOCKET_W-1:0]      socket_id;
  logic           [        PLANE_W-1:0]      plane_id;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  logic           [               11:0]      paddr;
  logic           [               31:0]      pwdata;
  logic           [                3:0]      pstrb;
  logic           [                2:0]      pprot;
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
  logic                                      retry;
  logic                                      escalation;
  logic                                      recall;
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

  tsy_ctrl dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (socket_id),
      .plane_id_i       (plane_id),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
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
      .retry_i          (retry),
      .escalation_i     (escalation),
      .recall_i         (recall),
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

  // ===========================================================================
  // Register table from the header
  // ===========================================================================

  typedef enum int {
    RK_ID,
    RK_CONFIG,
    RK_RW,
    RK_DOMAIN_STATUS,
    RK_LINK_STATUS,
    RK_ERR_STATUS,
    RK_ERR_INFO,
    RK_ERR_ADDR_LO,
    RK_ERR_ADDR_HI,
    RK_ERR_COUNT,
    RK_IRQ_STATUS,
    RK_COUNTER
  } reg_kind_e;

  typedef struct {
    string       name;
    int unsigned offset;
    reg_kind_e   kind;
    int unsigned index;
    int unsigned reset;
    int unsigned writable;
  } reg_t;

  reg_t        regs               [      $];
  int          reg_at             [int unsigned];

  // Header values used by the model every cycle
  int unsigned off_tc_way_limit;
  int unsigned off_domain_ctl;
  int unsigned off_irq_enable;
  int unsigned off_cnt_ctl;
  int unsigned off_mesh_node;
  int unsigned off_req_timeout;
  int unsigned off_link_cfg;
  int unsigned off_deact_timeout;
  int unsigned off_link_ctl       [  PORTS];
  int unsigned mask_ways;
  int unsigned ways_min;
  int unsigned ways_max;
  int unsigned mask_join_req;
  int unsigned mask_quiesce_req;
  int unsigned mask_join_ack;
  int unsigned mask_idle;
  int unsigned mask_link_en;
  int unsigned mask_link_req;
  int unsigned mask_link_up;
  int unsigned mask_deact_hint;
  int unsigned mask_link_ack;
  int unsigned mask_link_down;
  int unsigned mask_tx_state;
  int unsigned mask_rx_state;
  int unsigned mask_peer_hint;
  int unsigned mask_rx_empty;
  int unsigned mask_err_valid;
  int unsigned mask_err_overflow;
  int unsigned mask_err_fatal;
  int unsigned mask_err_code;
  int unsigned mask_info_port;
  int unsigned mask_info_way;
  int unsigned mask_info_set;
  int unsigned mask_info_bank;
  int unsigned mask_addr_hi;
  int unsigned mask_count;
  int unsigned mask_irq           [RECORDS];
  int unsigned mask_irq_status    [RECORDS];
  int unsigned mask_cnt_enable;
  int unsigned mask_home_node;
  int unsigned mask_bridge_node;
  int unsigned mask_home_lsb;
  int unsigned mask_crd_idle;
  int unsigned mask_req_starve;
  int unsigned mask_timeout;
  int unsigned mask_deact_timeout;
  int unsigned mask_socket;
  int unsigned mask_plane;
  int unsigned window_bytes;
  int unsigned link_err_code      [LINK_KINDS];
  int unsigned coh_codes          [      $];
  int unsigned fatal_codes        [      $];
  int unsigned corrected_codes    [      $];
  int unsigned mesh_codes         [      $];

  function automatic void add_reg(string name, int unsigned offset, reg_kind_e kind,
                                  int unsigned index, int unsigned reset,
                                  int unsigned writable = 0);
    reg_t entry;
    entry.name = name;
    entry.offset = offset;
    entry.kind = kind;
    entry.index = index;
    entry.reset = reset;
    entry.writable = writable;
    if (reg_at.exists(offset)) begin
      fail($sformatf("header offset 0x%0h given twice", offset));
    end
    reg_at[offset] = regs.size();
    regs.push_back(entry);
  endfunction

  // A field mask whose shift macro agrees with it
  function automatic int unsigned field(string name);
    int unsigned mask;
    mask = hdr({name, "_MASK"});
    expect_eq({name, "_SHIFT"}, hdr({name, "_SHIFT"}), mask_shift(mask));
    return mask;
  endfunction

  // The header itself, to check the package's copy of its values
  import "DPI-C" function int tsy_regs_lookup(
    input  string       name,
    input  int          index,
    output int unsigned value
  );

  function automatic void check_header_copy();
    string       name;
    int unsigned base;
    int unsigned stride;
    int unsigned value;
    int          indices;
    for (int unsigned entry = 0; entry < REGS_ENTRIES; entry++) begin
      regs_entry(entry, name, base, stride);
      indices = (stride != 0) ? 4 : 1;
      for (int index = 0; index < indices; index++) begin
        if (tsy_regs_lookup(name, index, value) == 0) begin
          fail($sformatf("register header has no value %s", name));
        end else begin
          expect_eq($sformatf("header copy of %s(%0d)", name, index), hdr(name, index), value);
        end
      end
    end
  endfunction

  function automatic void load_header();
    int unsigned rw;
    string p;
    window_bytes = hdr("WINDOW_BYTES");
    expect_eq("NUM_PORTS", hdr("NUM_PORTS"), PORTS);
    expect_eq("NUM_ERR_RECORDS", hdr("NUM_ERR_RECORDS"), RECORDS);

    mask_ways          = field("TC_WAY_LIMIT_WAYS");
    ways_min           = hdr("TC_WAY_LIMIT_WAYS_MIN");
    ways_max           = hdr("TC_WAY_LIMIT_WAYS_MAX");
    mask_join_req      = field("DOMAIN_CTL_JOIN_REQ");
    mask_quiesce_req   = field("DOMAIN_CTL_QUIESCE_REQ");
    mask_join_ack      = field("DOMAIN_STATUS_JOIN_ACK");
    mask_idle          = field("DOMAIN_STATUS_IDLE");
    mask_link_en       = field("LINK_CTL_LINK_EN");
    mask_link_req      = field("LINK_CTL_LINK_REQ");
    mask_link_up       = field("LINK_CTL_LINK_UP");
    mask_deact_hint    = field("LINK_CTL_DEACT_HINT");
    mask_link_ack      = field("LINK_STATUS_LINK_ACK");
    mask_link_down     = field("LINK_STATUS_LINK_DOWN");
    mask_tx_state      = field("LINK_STATUS_TX_STATE");
    mask_rx_state      = field("LINK_STATUS_RX_STATE");
    mask_peer_hint     = field("LINK_STATUS_PEER_DEACT_HINT");
    mask_rx_empty      = field("LINK_STATUS_RX_EMPTY");
    mask_err_valid     = field("ERR_STATUS_VALID");
    mask_err_overflow  = field("ERR_STATUS_OVERFLOW");
    mask_err_fatal     = field("ERR_STATUS_FATAL");
    mask_err_code      = field("ERR_STATUS_CODE");
    mask_info_port     = field("ERR_INFO_PORT");
    mask_info_way      = field("ERR_INFO_WAY");
    mask_info_set      = field("ERR_INFO_SET");
    mask_info_bank     = field("ERR_INFO_BANK");
    mask_addr_hi       = field("ERR_ADDR_HI_ADDR");
    mask_count         = field("ERR_COUNT_COUNT");
    mask_irq[0]        = field("IRQ_ENABLE_ERR0");
    mask_irq[1]        = field("IRQ_ENABLE_ERR1");
    mask_irq_status[0] = field("IRQ_STATUS_ERR0");
    mask_irq_status[1] = field("IRQ_STATUS_ERR1");
    mask_cnt_enable    = field("CNT_CTL_ENABLE");
    mask_home_node     = field("MESH_NODE_HOME_NODE");
    mask_bridge_node   = field("MESH_NODE_BRIDGE_NODE");
    mask_home_lsb      = field("MESH_NODE_HOME_LSB");
    mask_crd_idle      = field("LINK_CFG_CRD_IDLE");
    mask_req_starve    = field("LINK_CFG_REQ_STARVE");
    mask_timeout       = field("REQ_TIMEOUT_CYCLES");
    mask_deact_timeout = field("DEACT_TIMEOUT_CYCLES");
    mask_socket        = field("CONFIG_SOCKET");
    mask_plane         = field("CONFIG_PLANE");
    void'(field("ID_MINOR"));
    void'(field("ID_MAJOR"));
    void'(field("ID_PART"));
    void'(field("CONFIG_TC_LINES_LOG2"));
    void'(field("CONFIG_HF_LINES_LOG2"));
    void'(field("ERR_ADDR_LO_ADDR"));

    // Field reset values make up the register reset values
    expect_eq("ID reset from fields", (hdr("ID_MINOR_RESET") << hdr("ID_MINOR_SHIFT")) | (hdr(
              "ID_MAJOR_RESET") << hdr("ID_MAJOR_SHIFT")) | (hdr("ID_PART_RESET") << hdr(
              "ID_PART_SHIFT")), hdr("ID_RESET"));
    expect_eq("MESH_NODE reset from fields", mput(
              mput(
                  mput(
                      0, mask_home_node, hdr("MESH_NODE_HOME_NODE_RESET")
                  ),
                  mask_bridge_node,
                  hdr(
                      "MESH_NODE_BRIDGE_NODE_RESET")
              ),
              mask_home_lsb,
              hdr(
                  "MESH_NODE_HOME_LSB_RESET")
              ), hdr("MESH_NODE_RESET"));
    expect_eq("LINK_CFG reset from fields", mput(
              mput(
                  0, mask_crd_idle, hdr("LINK_CFG_CRD_IDLE_RESET")
              ),
              mask_req_starve,
              hdr(
                  "LINK_CFG_REQ_STARVE_RESET")
              ), hdr("LINK_CFG_RESET"));
    expect_eq("LINK_STATUS reset from fields", mput(
              mput(
                  0, mask_link_down, hdr("LINK_STATUS_LINK_DOWN_RESET")
              ),
              mask_rx_empty,
              hdr(
                  "LINK_STATUS_RX_EMPTY_RESET")
              ), hdr("LINK_STATUS_RESET"));

    // Registers
    add_reg("ID", hdr("ID_OFFSET"), RK_ID, 0, hdr("ID_RESET"));
    add_reg("CONFIG", hdr("CONFIG_OFFSET"), RK_CONFIG, 0, hdr("CONFIG_RESET"));
    off_mesh_node = hdr("MESH_NODE_OFFSET");
    add_reg("MESH_NODE", off_mesh_node, RK_RW, 0, hdr("MESH_NODE_RESET"),
            mask_home_node | mask_bridge_node | mask_home_lsb);
    off_domain_ctl = hdr("DOMAIN_CTL_OFFSET");
    add_reg("DOMAIN_CTL", off_domain_ctl, RK_RW, 0, hdr("DOMAIN_CTL_RESET"),
            mask_join_req | mask_quiesce_req);
    add_reg("DOMAIN_STATUS", hdr("DOMAIN_STATUS_OFFSET"), RK_DOMAIN_STATUS, 0, hdr(
            "DOMAIN_STATUS_RESET"));
    off_req_timeout = hdr("REQ_TIMEOUT_OFFSET");
    add_reg("REQ_TIMEOUT", off_req_timeout, RK_RW, 0, hdr("REQ_TIMEOUT_RESET"), mask_timeout);
    off_tc_way_limit = hdr("TC_WAY_LIMIT_OFFSET");
    add_reg("TC_WAY_LIMIT", off_tc_way_limit, RK_RW, 0, hdr("TC_WAY_LIMIT_RESET"), mask_ways);
    off_link_cfg = hdr("LINK_CFG_OFFSET");
    add_reg("LINK_CFG", off_link_cfg, RK_RW, 0, hdr("LINK_CFG_RESET"),
            mask_crd_idle | mask_req_starve);
    off_deact_timeout = hdr("DEACT_TIMEOUT_OFFSET");
    add_reg("DEACT_TIMEOUT", off_deact_timeout, RK_RW, 0, hdr("DEACT_TIMEOUT_RESET"),
            mask_deact_timeout);
    for (int d = 0; d < PORTS; d++) begin
      p = $sformatf("[%0d]", d);
      off_link_ctl[d] = hdr("LINK_CTL_OFFSET", d);
      add_reg({"LINK_CTL", p}, off_link_ctl[d], RK_RW, d, hdr("LINK_CTL_RESET"),
              mask_link_en | mask_link_req | mask_link_up | mask_deact_hint);
      add_reg({"LINK_STATUS", p}, hdr("LINK_STATUS_OFFSET", d), RK_LINK_STATUS, d, hdr(
              "LINK_STATUS_RESET"));
    end
    for (int r = 0; r < RECORDS; r++) begin
      p = $sformatf("%0d", r);
      expect_eq({"ERR", p, "_STATUS_OFFSET"}, hdr({"ERR", p, "_STATUS_OFFSET"}), hdr(
                "ERR_STATUS_OFFSET", r));
      add_reg({"ERR", p, "_STATUS"}, hdr({"ERR", p, "_STATUS_OFFSET"}), RK_ERR_STATUS, r, hdr(
              "ERR_STATUS_RESET"));
      add_reg({"ERR", p, "_INFO"}, hdr({"ERR", p, "_INFO_OFFSET"}), RK_ERR_INFO, r, hdr(
              "ERR_INFO_RESET"));
      add_reg({"ERR", p, "_ADDR_LO"}, hdr({"ERR", p, "_ADDR_LO_OFFSET"}), RK_ERR_ADDR_LO, r, hdr(
              "ERR_ADDR_LO_RESET"));
      add_reg({"ERR", p, "_ADDR_HI"}, hdr({"ERR", p, "_ADDR_HI_OFFSET"}), RK_ERR_ADDR_HI, r, hdr(
              "ERR_ADDR_HI_RESET"));
      add_reg({"ERR", p, "_COUNT"}, hdr({"ERR", p, "_COUNT_OFFSET"}), RK_ERR_COUNT, r, hdr(
              "ERR_COUNT_RESET"));
    end
    off_irq_enable = hdr("IRQ_ENABLE_OFFSET");
    add_reg("IRQ_ENABLE", off_irq_enable, RK_RW, 0, hdr("IRQ_ENABLE_RESET"),
            mask_irq[0] | mask_irq[1]);
    add_reg("IRQ_STATUS", hdr("IRQ_STATUS_OFFSET"), RK_IRQ_STATUS, 0, hdr("IRQ_STATUS_RESET"));
    for (int d = 0; d < PORTS; d++) begin
      p = $sformatf("[%0d]", d);
      add_reg({"CNT_FLITS", p}, hdr("CNT_FLITS_OFFSET", d), RK_COUNTER, 3 * d, hdr("CNT_RESET"));
      add_reg({"CNT_BYTES", p}, hdr("CNT_BYTES_OFFSET", d), RK_COUNTER, 3 * d + 1, hdr("CNT_RESET"
              ));
      add_reg({"CNT_STALLS", p}, hdr("CNT_STALLS_OFFSET", d), RK_COUNTER, 3 * d + 2, hdr("CNT_RESET"
              ));
    end
    add_reg("CNT_RETRIES", hdr("CNT_RETRIES_OFFSET"), RK_COUNTER, 9, hdr("CNT_RESET"));
    add_reg("CNT_ESCALATIONS", hdr("CNT_ESCALATIONS_OFFSET"), RK_COUNTER, 10, hdr("CNT_RESET"));
    add_reg("CNT_RECALLS", hdr("CNT_RECALLS_OFFSET"), RK_COUNTER, 11, hdr("CNT_RESET"));
    off_cnt_ctl = hdr("CNT_CTL_OFFSET");
    add_reg("CNT_CTL", off_cnt_ctl, RK_RW, 0, hdr("CNT_CTL_RESET"), mask_cnt_enable);

    // Error codes: link error bits in the order of their codes
    link_err_code[0] = hdr("ERR_CODE_CNTL_PARITY");
    link_err_code[1] = hdr("ERR_CODE_CTRL_PARITY");
    link_err_code[2] = hdr("ERR_CODE_HDR_PARITY");
    link_err_code[3] = hdr("ERR_CODE_DATA_PARITY");
    link_err_code[4] = hdr("ERR_CODE_END_ERROR");
    link_err_code[5] = hdr("ERR_CODE_OUT_OF_SEQUENCE");
    link_err_code[6] = hdr("ERR_CODE_DEACT_TIMEOUT");
    link_err_code[7] = hdr("ERR_CODE_STORE_CORRECTED");
    link_err_code[8] = hdr("ERR_CODE_STORE_HDR_UNCORRECTED");
    link_err_code[9] = hdr("ERR_CODE_STORE_LINE_UNCORRECTED");
    coh_codes = '{
        hdr("ERR_CODE_ARRAY_CORRECTED"),
        hdr("ERR_CODE_TC_UNCORRECTED"),
        hdr("ERR_CODE_HF_UNCORRECTED"),
        hdr("ERR_CODE_BAD_TOKENS"),
        hdr("ERR_CODE_BAD_REQUEST"),
        hdr("ERR_CODE_NOT_JOINED")
    };
    fatal_codes = '{
        hdr("ERR_CODE_CNTL_PARITY"),
        hdr("ERR_CODE_CTRL_PARITY"),
        hdr("ERR_CODE_HDR_PARITY"),
        hdr("ERR_CODE_END_ERROR"),
        hdr("ERR_CODE_OUT_OF_SEQUENCE"),
        hdr("ERR_CODE_DEACT_TIMEOUT"),
        hdr("ERR_CODE_STORE_HDR_UNCORRECTED"),
        hdr("ERR_CODE_TC_UNCORRECTED"),
        hdr("ERR_CODE_HF_UNCORRECTED")
    };
    corrected_codes = '{hdr("ERR_CODE_STORE_CORRECTED"), hdr("ERR_CODE_ARRAY_CORRECTED")};
    mesh_codes = '{hdr("ERR_CODE_BAD_REQUEST"), hdr("ERR_CODE_NOT_JOINED")};
    expect_eq("header lookups missing", header_missing, 0);
  endfunction

  function automatic bit in_list(int unsigned value, int unsigned list[$]);
    foreach (list[i]) begin
      if (list[i] == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct {
    int unsigned     code;
    bit              fatal;
    int unsigned     port;
    int unsigned     set;
    int unsigned     way;
    int unsigned     bank;
    longint unsigned addr;
  } detail_t;

  typedef struct {
    int unsigned count;
    detail_t     first;
  } record_event_t;

  int unsigned   m_rw         [int unsigned];
  bit            m_ready;
  int unsigned   m_link_status[      PORTS];
  bit            m_join_ack;
  bit            m_idle;
  bit            m_valid      [    RECORDS];
  bit            m_overflow   [    RECORDS];
  detail_t       m_detail     [    RECORDS];
  int unsigned   m_count      [    RECORDS];
  int unsigned   m_counter    [   COUNTERS];
  int unsigned   m_step       [   COUNTERS];
  tsy_link_err_t m_link_err_q [      PORTS];
  tsy_coh_err_t  m_coh_err_q  [COH_SOURCES];
  record_event_t m_event_q    [    RECORDS];

  function automatic void model_reset();
    foreach (regs[i]) begin
      if (regs[i].kind == RK_RW) begin
        m_rw[regs[i].offset] = regs[i].reset;
      end
    end
    m_ready = 1'b0;
    for (int d = 0; d < PORTS; d++) begin
      m_link_status[d] = hdr("LINK_STATUS_RESET");
      m_link_err_q[d]  = '0;
    end
    m_join_ack = 1'b0;
    m_idle = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      m_valid[r] = 1'b0;
      m_overflow[r] = 1'b0;
      m_detail[r] = '{default: 0};
      m_count[r] = 0;
      m_event_q[r] = '{count: 0, first: '{default: 0}};
    end
    for (int i = 0; i < COUNTERS; i++) begin
      m_counter[i] = 0;
      m_step[i] = 0;
    end
    for (int c = 0; c < COH_SOURCES; c++) begin
      m_coh_err_q[c] = '0;
    end
  endfunction

  function automatic int unsigned model_irq_status();
    int unsigned value;
    value = 0;
    for (int r = 0; r < RECORDS; r++) begin
      if (m_valid[r] && (m_rw[off_irq_enable] & mask_irq[r]) != 0) begin
        value |= mask_irq_status[r];
      end
    end
    return value;
  endfunction

  function automatic int unsigned model_read(int unsigned addr, output bit listed);
    reg_t entry;
    int unsigned value;
    listed = reg_at.exists(addr);
    if (!listed) begin
      return 0;
    end
    entry = regs[reg_at[addr]];
    value = 0;
    case (entry.kind)
      RK_ID: value = entry.reset;
      RK_CONFIG: value = mput(mput(entry.reset, mask_socket, socket_id), mask_plane, plane_id);
      RK_RW: value = m_rw[addr];
      RK_DOMAIN_STATUS: value = mput(mput(0, mask_join_ack, m_join_ack), mask_idle, m_idle);
      RK_LINK_STATUS: value = m_link_status[entry.index];
      RK_ERR_STATUS: begin
        value = mput(value, mask_err_valid, m_valid[entry.index]);
        value = mput(value, mask_err_overflow, m_overflow[entry.index]);
        value = mput(value, mask_err_fatal, m_detail[entry.index].fatal);
        value = mput(value, mask_err_code, m_detail[entry.index].code);
      end
      RK_ERR_INFO: begin
        value = mput(value, mask_info_port, m_detail[entry.index].port);
        value = mput(value, mask_info_way, m_detail[entry.index].way);
        value = mput(value, mask_info_set, m_detail[entry.index].set);
        value = mput(value, mask_info_bank, m_detail[entry.index].bank);
      end
      RK_ERR_ADDR_LO: value = m_detail[entry.index].addr[31:0];
      RK_ERR_ADDR_HI: value = mput(0, mask_addr_hi, m_detail[entry.index].addr[63:32]);
      RK_ERR_COUNT: value = m_count[entry.index];
      RK_IRQ_STATUS: value = model_irq_status();
      RK_COUNTER: value = m_counter[entry.index];
      default: value = 0;
    endcase
    return value;
  endfunction

  // Errors of one cycle sorted into the two records, first error in front
  function automatic void sort_errors(output record_event_t events[RECORDS]);
    detail_t d;
    int unsigned r;
    for (int i = 0; i < RECORDS; i++) begin
      events[i] = '{count: 0, first: '{default: 0}};
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < LINK_KINDS; k++) begin
        if (link_count(m_link_err_q[p], k) != 0) begin
          d = '{default: 0};
          d.code = link_err_code[k];
          d.fatal = in_list(d.code, fatal_codes);
          d.port = p;
          r = in_list(d.code, corrected_codes) ? 1 : 0;
          if (events[r].count == 0) begin
            events[r].first = d;
          end
          events[r].count += link_count(m_link_err_q[p], k);
        end
      end
    end
    for (int c = 0; c < COH_SOURCES; c++) begin
      if (m_coh_err_q[c].valid) begin
        d = '{default: 0};
        d.code = m_coh_err_q[c].code;
        d.fatal = in_list(d.code, fatal_codes);
        d.set = m_coh_err_q[c].set;
        d.way = m_coh_err_q[c].way;
        d.bank = m_coh_err_q[c].bank;
        d.addr = m_coh_err_q[c].addr;
        r = in_list(d.code, corrected_codes) ? 1 : 0;
        if (events[r].count == 0) begin
          events[r].first = d;
        end
        events[r].count += 1 + m_coh_err_q[c].extra;
      end
    end
  endfunction

  // One clock edge of the model, from the state and inputs of this cycle
  function automatic void model_edge(bit access, bit is_write, int unsigned addr,
                                     int unsigned wdata, int unsigned wstrb);
    int unsigned   bytes;
    int unsigned   old_value;
    int unsigned   merged;
    int unsigned   ones;
    bit            listed;
    bit            writing;
    reg_t          entry;
    bit            all_ready;
    record_event_t sorted          [RECORDS];
    int unsigned   link_status_next[  PORTS];

    bytes   = strobe_bytes(wstrb);
    writing = access && is_write && reg_at.exists(addr);
    old_value = model_read(addr, listed);
    merged  = (old_value & ~bytes) | (wdata & bytes);
    ones    = wdata & bytes;
    if (writing) begin
      entry = regs[reg_at[addr]];
    end

    // Records take the errors of two cycles ago after this cycle's writes
    for (int r = 0; r < RECORDS; r++) begin
      bit valid_kept;
      bit overflow_kept;
      valid_kept = m_valid[r];
      overflow_kept = m_overflow[r];
      if (writing && entry.kind == RK_ERR_STATUS && entry.index == r) begin
        if ((ones & mask_err_valid) != 0) valid_kept = 1'b0;
        if ((ones & mask_err_overflow) != 0) overflow_kept = 1'b0;
      end
      if (m_event_q[r].count != 0) begin
        if (valid_kept) begin
          overflow_kept = 1'b1;
        end else begin
          m_detail[r] = m_event_q[r].first;
          if (m_event_q[r].count > 1) overflow_kept = 1'b1;
        end
        valid_kept = 1'b1;
      end
      m_valid[r] = valid_kept;
      m_overflow[r] = overflow_kept;
      if (writing && entry.kind == RK_ERR_COUNT && entry.index == r) begin
        m_count[r] = mget(merged, mask_count);
      end else begin
        m_count[r] = m_count[r] + m_event_q[r].count;
        if (m_count[r] > mask_count) m_count[r] = mask_count;
      end
    end
    sort_errors(sorted);
    m_event_q = sorted;
    for (int p = 0; p < PORTS; p++) m_link_err_q[p] = link_err[p];
    for (int c = 0; c < COH_SOURCES; c++) m_coh_err_q[c] = coh_err[c];

    // Counters count the events of the previous cycle
    for (int i = 0; i < COUNTERS; i++) begin
      if (writing && entry.kind == RK_COUNTER && entry.index == i) begin
        m_counter[i] = merged;
      end else if ((m_rw[off_cnt_ctl] & mask_cnt_enable) != 0) begin
        m_counter[i] = m_counter[i] + m_step[i];
      end
    end
    for (int d = 0; d < PORTS; d++) begin
      m_step[3*d]   = stat_flit[d];
      m_step[3*d+1] = stat_flit[d] ? stat_bytes[d] : 0;
      m_step[3*d+2] = stat_crd_stall[d];
    end
    m_step[9]  = retry;
    m_step[10] = escalation;
    m_step[11] = recall;

    // Domain
    all_ready  = 1'b1;
    for (int d = 0; d < PORTS; d++) begin
      if ((m_link_status[d] & mask_link_ack) == 0 || (m_rw[off_link_ctl[d]] & mask_link_up) == 0)
        all_ready = 1'b0;
    end
    if ((m_rw[off_domain_ctl] & mask_join_req) != 0 && all_ready) m_join_ack = 1'b1;
    m_idle = (m_rw[off_domain_ctl] & mask_quiesce_req) != 0 && tracker_idle && engine_idle
             && persist_idle && staged_idle && mesh_idle;
    for (int d = 0; d < PORTS; d++) begin
      link_status_next[d] = 0;
      link_status_next[d] = mput(link_status_next[d], mask_link_ack, link_ack[d]);
      link_status_next[d] = mput(link_status_next[d], mask_link_down, link_down[d]);
      link_status_next[d] = mput(link_status_next[d], mask_tx_state, tx_state[d]);
      link_status_next[d] = mput(link_status_next[d], mask_rx_state, rx_state[d]);
      link_status_next[d] = mput(link_status_next[d], mask_peer_hint, peer_deact_hint[d]);
      link_status_next[d] = mput(link_status_next[d], mask_rx_empty, rx_empty[d]);
      m_link_status[d] = link_status_next[d];
    end

    // Control registers, with the way limit held to its range
    if (writing && entry.kind == RK_RW) begin
      m_rw[addr] = merged & entry.writable;
      if (addr == off_tc_way_limit) begin
        if (m_rw[addr] < ways_min) m_rw[addr] = ways_min;
        if (m_rw[addr] > ways_max) m_rw[addr] = ways_max;
      end
    end
    m_ready = 1'b1;
  endfunction

  // ===========================================================================
  // APB requester
  // ===========================================================================

  typedef struct {
    bit          write;
    int unsigned addr;
    int unsigned data;
    int unsigned strb;
    bit          check;
    int unsigned expected;
  } op_t;

  typedef enum int {
    RQ_IDLE,
    RQ_SETUP,
    RQ_ACCESS
  } rq_state_e;

  op_t         ops          [$];
  op_t         current;
  rq_state_e   rq_state;
  int unsigned rq_gap;
  int unsigned accesses;
  int unsigned slverrs;
  int unsigned last_read;
  int unsigned back_to_back;

  function automatic void queue_op(bit write, int unsigned addr, int unsigned data = 0,
                                   int unsigned strb = 4'hF, bit check = 0,
                                   int unsigned expected = 0);
    op_t op;
    op = '{write, addr, data, strb, check, expected};
    ops.push_back(op);
  endfunction

  function automatic int unsigned random_data();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return 32'hFFFF_FFFF;
      2: return 32'hFFFF_FFFF - $urandom_range(0, 40);
      3: return mask_count - $urandom_range(0, 8);
      4: return $urandom_range(0, 40);
      default: return $urandom;
    endcase
  endfunction

  function automatic void queue_random_op();
    int unsigned addr;
    int unsigned data;
    if ($urandom_range(0, 99) < 85) begin
      addr = regs[$urandom_range(0, regs.size()-1)].offset;
    end else begin
      addr = $urandom_range(0, window_bytes / 4 - 1) * 4;
    end
    data = random_data();
    queue_op($urandom_range(0, 1), addr + $urandom_range(0, 3), data, ($urandom_range(0, 9
             ) < 7) ? 4'hF : $urandom_range(0, 15));
  endfunction

  task automatic drive_apb(); /*verilator no_inline_task*/
    case (rq_state)
      RQ_SETUP, RQ_ACCESS: begin
        psel    = 1'b1;
        penable = (rq_state == RQ_ACCESS);
        pwrite  = current.write;
        paddr   = current.addr[11:0];
        pwdata  = current.data;
        pstrb   = current.strb[3:0];
        pprot   = 3'($urandom);
      end
      default: begin
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'($urandom);
        paddr   = 12'($urandom);
        pwdata  = $urandom;
        pstrb   = 4'($urandom);
        pprot   = 3'($urandom);
      end
    endcase
  endtask

  function automatic void start_next();
    current  = ops.pop_front();
    rq_state = RQ_SETUP;
  endfunction

  function automatic void advance_apb();
    case (rq_state)
      RQ_SETUP: rq_state = RQ_ACCESS;
      RQ_ACCESS: begin
        if (pready) begin
          if (ops.size() != 0 && $urandom_range(0, 1) == 0) begin
            back_to_back++;
            start_next();
          end else begin
            rq_state = RQ_IDLE;
            rq_gap   = $urandom_range(0, 3);
          end
        end
      end
      default: begin
        if (rq_gap != 0) begin
          rq_gap--;
        end else if (ops.size() != 0) begin
          start_next();
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Event stimulus
  // ===========================================================================

  int unsigned   error_rate;
  bit            status_noise;
  bit            inject_valid;
  tsy_link_err_t inject_link  [      PORTS];
  tsy_coh_err_t  inject_coh   [COH_SOURCES];

  function automatic tsy_coh_err_t random_coh_error(int unsigned code);
    tsy_coh_err_t err;
    err.valid = 1'b1;
    err.code  = 5'(code);
    err.set   = 11'($urandom);
    err.way   = 4'($urandom);
    err.bank  = 4'($urandom);
    err.addr  = {14'($urandom), 32'($urandom)};
    err.extra = ($urandom_range(0, 3) == 0) ? 4'($urandom) : '0;
    return err;
  endfunction

  // Several errors of one record in a single cycle
  function automatic void plan_burst(int unsigned record, int unsigned errors_wanted);
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    for (int n = 0; n < errors_wanted; n++) begin
      int unsigned pick;
      pick = $urandom_range(0, PORTS + COH_SOURCES - 1);
      if (pick < PORTS) begin
        if (record == 1) begin
          inject_link[pick] = link_random(inject_link[pick], LINK_CORRECTED);
        end else begin
          inject_link[pick] = link_random(inject_link[pick], $urandom_range(0, 6));
          if ($urandom_range(0, 2) == 0) inject_link[pick] = link_random(inject_link[pick], 8);
          if ($urandom_range(0, 2) == 0) inject_link[pick] = link_random(inject_link[pick], 9);
        end
      end else if (record == 1) begin
        inject_coh[pick-PORTS] = random_coh_error(coh_codes[0]);
      end else begin
        inject_coh[pick-PORTS] = random_coh_error(coh_codes[$urandom_range(1, coh_codes.size()-1)]);
      end
    end
    inject_valid = 1'b1;
  endfunction

  task automatic drive_events(); /*verilator no_inline_task*/
    for (int d = 0; d < PORTS; d++) begin
      link_err[d] = '0;
      if ($urandom_range(0, 999) < error_rate) begin
        link_err[d] = link_random('0, $urandom_range(0, LINK_KINDS - 1));
        if ($urandom_range(0, 3) == 0) begin
          link_err[d] = link_random(link_err[d], $urandom_range(0, LINK_KINDS - 1));
        end
        if ($urandom_range(0, 49) == 0) begin
          link_err[d] = link_all_max();
        end
      end
      stat_flit[d]      = 1'($urandom);
      stat_bytes[d]     = 7'($urandom_range(0, 64));
      stat_crd_stall[d] = 1'($urandom);
      if (status_noise && $urandom_range(0, 19) == 0) begin
        link_ack[d]        = 1'($urandom);
        link_down[d]       = 1'($urandom);
        tx_state[d]        = tsy_cxs_state_e'($urandom);
        rx_state[d]        = tsy_cxs_state_e'($urandom);
        peer_deact_hint[d] = 1'($urandom);
        rx_empty[d]        = 1'($urandom);
      end
    end
    for (int c = 0; c < COH_SOURCES; c++) begin
      coh_err[c] = '0;
      if ($urandom_range(0, 999) < error_rate) begin
        coh_err[c] = random_coh_error(coh_codes[$urandom_range(0, coh_codes.size()-1)]);
      end
    end
    if (inject_valid) begin
      for (int d = 0; d < PORTS; d++) link_err[d] = inject_link[d];
      for (int c = 0; c < COH_SOURCES; c++) coh_err[c] = inject_coh[c];
      inject_valid = 1'b0;
    end
    retry        = 1'($urandom);
    escalation   = ($urandom_range(0, 3) == 0);
    recall       = ($urandom_range(0, 7) == 0);
    tracker_idle = ($urandom_range(0, 3) != 0);
    engine_idle  = ($urandom_range(0, 3) != 0);
    persist_idle = ($urandom_range(0, 3) != 0);
    staged_idle  = ($urandom_range(0, 3) != 0);
    mesh_idle    = ($urandom_range(0, 3) != 0);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_outputs(); /*verilator no_inline_task*/
    int unsigned expected;
    bit listed;
    for (int d = 0; d < PORTS; d++) begin
      expect_eq($sformatf("link_en_o[%0d]", d), link_en[d], mget(m_rw[off_link_ctl[d]], mask_link_en
                ));
      expect_eq($sformatf("link_req_o[%0d]", d), link_req[d], mget(
                m_rw[off_link_ctl[d]], mask_link_req));
      expect_eq($sformatf("link_up_o[%0d]", d), link_up[d], mget(m_rw[off_link_ctl[d]], mask_link_up
                ));
      expect_eq($sformatf("link_deact_hint_o[%0d]", d), link_deact_hint[d], mget(
                m_rw[off_link_ctl[d]], mask_deact_hint));
    end
    expect_eq("deact_timeout_o", deact_timeout, mget(m_rw[off_deact_timeout], mask_deact_timeout));
    expect_eq("crd_idle_o", crd_idle, mget(m_rw[off_link_cfg], mask_crd_idle));
    expect_eq("req_starve_o", req_starve, mget(m_rw[off_link_cfg], mask_req_starve));
    expect_eq("req_timeout_o", req_timeout, mget(m_rw[off_req_timeout], mask_timeout));
    expect_eq("tc_way_limit_o", tc_way_limit, mget(m_rw[off_tc_way_limit], mask_ways));
    expect_eq("home_node_o", home_node, mget(m_rw[off_mesh_node], mask_home_node));
    expect_eq("bridge_node_o", bridge_node, mget(m_rw[off_mesh_node], mask_bridge_node));
    expect_eq("home_lsb_o", home_lsb, mget(m_rw[off_mesh_node], mask_home_lsb));
    expect_eq("quiesce_req_o", quiesce_req, mget(m_rw[off_domain_ctl], mask_quiesce_req));
    expect_eq("join_ack_o", join_ack, m_join_ack);
    expect_eq("irq_o", irq, model_irq_status() != 0);
    expect_eq("pready_o", pready, m_ready);

    if (rq_state == RQ_ACCESS) begin
      accesses++;
      expected = model_read({current.addr[11:2], 2'b00}, listed);
      expect_eq($sformatf("pslverr_o at 0x%03h", current.addr), pslverr, !listed);
      if (!listed) begin
        slverrs++;
      end
      if (current.write) begin
        expect_eq("prdata_o in a write", prdata, 0);
      end else begin
        expect_eq($sformatf("prdata_o at 0x%03h", current.addr), prdata, expected);
        last_read = prdata;
        if (current.check) begin
          expect_eq($sformatf("reset value at 0x%03h", current.addr), prdata, current.expected);
        end
      end
    end else begin
      expect_eq("pslverr_o outside access", pslverr, 0);
      expect_eq("prdata_o outside access", prdata, 0);
    end
  endtask

  task automatic check_in_reset(); /*verilator no_inline_task*/
    expect_eq("pready_o in reset", pready, 0);
    expect_eq("irq_o in reset", irq, 0);
    expect_eq("link_en_o in reset", link_en, 0);
    expect_eq("join_ack_o in reset", join_ack, 0);
  endtask

  // ===========================================================================
  // Directed error cases
  // ===========================================================================

  // Read one register at once and compare it with a fixed value
  task automatic expect_read(string what, int unsigned addr, int unsigned expected); /*verilator no_inline_task*/
    queue_op(0, addr);
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    expect_eq(what, last_read, expected);
  endtask

  // Every error record cleared, valid, overflow and count
  task automatic clear_records(); /*verilator no_inline_task*/
    for (int r = 0; r < RECORDS; r++) begin
      queue_op(1, hdr("ERR_STATUS_OFFSET", r), mask_err_valid | mask_err_overflow);
      queue_op(1, hdr("ERR_COUNT_OFFSET", r), 0);
    end
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
  endtask

  // One mesh error into a cleared record 0, then every field it must show
  task automatic check_mesh_error(int unsigned code); /*verilator no_inline_task*/
    tsy_coh_err_t    err;
    longint unsigned addr;
    int unsigned     status;
    clear_records();
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    err                      = '0;
    err.valid                = 1'b1;
    err.code                 = 5'(code);
    err.addr                 = {14'($urandom), 32'($urandom)};
    addr                     = 64'(err.addr);
    inject_coh[COH_ERR_MESH] = err;
    inject_valid             = 1'b1;
    repeat (4) run_cycle();
    status = mput(mput(0, mask_err_valid, 1), mask_err_code, code);
    expect_read($sformatf("mesh code 0x%02h ERR0_STATUS", code), hdr("ERR_STATUS_OFFSET", 0),
                status);
    expect_read($sformatf("mesh code 0x%02h ERR0_INFO", code), hdr("ERR_INFO_OFFSET", 0), 0);
    expect_read($sformatf("mesh code 0x%02h ERR0_ADDR_LO", code), hdr("ERR_ADDR_LO_OFFSET", 0),
                addr[31:0]);
    expect_read($sformatf("mesh code 0x%02h ERR0_ADDR_HI", code), hdr("ERR_ADDR_HI_OFFSET", 0),
                mget(addr[63:32], mask_addr_hi));
    expect_read($sformatf("mesh code 0x%02h ERR0_COUNT", code), hdr("ERR_COUNT_OFFSET", 0), 1);
    expect_read($sformatf("mesh code 0x%02h IRQ_STATUS", code), hdr("IRQ_STATUS_OFFSET"),
                mask_irq_status[0]);
    queue_op(0, hdr("ERR_STATUS_OFFSET", 1));
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    expect_eq($sformatf("mesh code 0x%02h in the corrected record", code), m_valid[1], 0);
    expect_eq($sformatf("mesh code 0x%02h irq_o", code), irq, 1);
  endtask

  // Several events of one source in a cycle, counted by their extras
  task automatic check_extra_count(); /*verilator no_inline_task*/
    tsy_coh_err_t tcache;
    tsy_coh_err_t hfilter;
    int unsigned  status;
    int unsigned  info;

    clear_records();

    // One source alone: five events, so the record overflows at once
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    tcache = random_coh_error(hdr("ERR_CODE_ARRAY_CORRECTED"));
    tcache.extra = 4'd4;
    inject_coh[COH_ERR_TCACHE] = tcache;
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    status = mput(
        mput(
            mput(0, mask_err_valid, 1), mask_err_overflow, 1
        ),
        mask_err_code,
        hdr(
            "ERR_CODE_ARRAY_CORRECTED")
    );
    info = mput(
        mput(
            mput(0, mask_info_way, tcache.way), mask_info_set, tcache.set
        ),
        mask_info_bank,
        tcache.bank
    );
    expect_read("extras alone ERR1_STATUS", hdr("ERR_STATUS_OFFSET", 1), status);
    expect_read("extras alone ERR1_INFO", hdr("ERR_INFO_OFFSET", 1), info);
    expect_read("extras alone ERR1_COUNT", hdr("ERR_COUNT_OFFSET", 1), 5);

    // A link error first, then two sources with extras: 1 + 6 + 3 more
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    inject_link[0].ecc_corrected = 1'b1;
    tcache.extra = 4'd5;
    hfilter = random_coh_error(hdr("ERR_CODE_ARRAY_CORRECTED"));
    hfilter.extra = 4'd2;
    inject_coh[COH_ERR_TCACHE] = tcache;
    inject_coh[COH_ERR_HFILTER] = hfilter;
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    expect_read("extras of two sources ERR1_COUNT", hdr("ERR_COUNT_OFFSET", 1), 15);

    // Uncorrected: a fenced set with extras beside a refused request
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    inject_coh[COH_ERR_HFILTER] = random_coh_error(hdr("ERR_CODE_HF_UNCORRECTED"));
    inject_coh[COH_ERR_HFILTER].extra = 4'd3;
    inject_coh[COH_ERR_MESH] = random_coh_error(hdr("ERR_CODE_BAD_REQUEST"));
    inject_coh[COH_ERR_MESH].extra = '0;
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    expect_read("uncorrected extras ERR0_COUNT", hdr("ERR_COUNT_OFFSET", 0), 5);
    queue_op(0, hdr("ERR_STATUS_OFFSET", 0));
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    expect_eq("uncorrected extras first code", m_detail[0].code, hdr("ERR_CODE_HF_UNCORRECTED"));

    // Sixteen events into a count four below the top saturate it
    queue_op(1, hdr("ERR_COUNT_OFFSET", 1), mask_count - 4);
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    tcache.extra = 4'd15;
    inject_coh[COH_ERR_TCACHE] = tcache;
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    expect_read("extras saturate ERR1_COUNT", hdr("ERR_COUNT_OFFSET", 1), mask_count);
  endtask

  // Several link errors of one code on one port in a cycle, each counted
  task automatic check_link_counts(); /*verilator no_inline_task*/
    int unsigned status;
    int unsigned uncorrected;

    clear_records();

    // One code alone: both packet starts of a flit with bad header parity
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    for (int c = 0; c < COH_SOURCES; c++) inject_coh[c] = '0;
    inject_link[1].hdr_parity = LINK_HDR_PARITY_W'(2);
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    status = mput(mput(mput(mput(0, mask_err_valid, 1), mask_err_overflow, 1), mask_err_fatal, 1),
                  mask_err_code, hdr("ERR_CODE_HDR_PARITY"));
    expect_read("two header faults ERR0_STATUS", hdr("ERR_STATUS_OFFSET", 0), status);
    expect_read("two header faults ERR0_INFO", hdr("ERR_INFO_OFFSET", 0), mput(0, mask_info_port, 1));
    expect_read("two header faults ERR0_COUNT", hdr("ERR_COUNT_OFFSET", 0), 2);

    // Corrected errors of both header banks and the line array of one port
    for (int d = 0; d < PORTS; d++) inject_link[d] = '0;
    inject_link[2].ecc_corrected = LINK_ECC_CORR_W'(3);
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    status = mput(mput(mput(0, mask_err_valid, 1), mask_err_overflow, 1), mask_err_code,
                  hdr("ERR_CODE_STORE_CORRECTED"));
    expect_read("three corrected ERR1_STATUS", hdr("ERR_STATUS_OFFSET", 1), status);
    expect_read("three corrected ERR1_INFO", hdr("ERR_INFO_OFFSET", 1), mput(0, mask_info_port, 2));
    expect_read("three corrected ERR1_COUNT", hdr("ERR_COUNT_OFFSET", 1), 3);

    // Every kind at its bound on every port
    uncorrected = 0;
    for (int k = 0; k < LINK_KINDS; k++) begin
      if (k != LINK_CORRECTED) uncorrected += LINK_BOUND[k];
    end
    for (int d = 0; d < PORTS; d++) inject_link[d] = link_all_max();
    inject_valid = 1'b1;
    repeat (4) run_cycle();
    expect_read("all kinds ERR0_COUNT", hdr("ERR_COUNT_OFFSET", 0), 2 + PORTS * uncorrected);
    expect_read("all kinds ERR1_COUNT", hdr("ERR_COUNT_OFFSET", 1),
                3 + PORTS * LINK_BOUND[LINK_CORRECTED]);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic run_cycle(); /*verilator no_inline_task*/
    bit access;
    drive_apb();
    drive_events();
    @(negedge clk);
    check_outputs();
    access = (rq_state == RQ_ACCESS) && pready;
    model_edge(access, current.write, {current.addr[11:2], 2'b00}, current.data, current.strb);
    advance_apb();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // Reset in mid-traffic, then a transfer whose setup phase is the first cycle after it
  task automatic reset_pulse(int unsigned length); /*verilator no_inline_task*/
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    socket_id = 3'($urandom);
    plane_id = 2'($urandom);
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      check_in_reset();
      @(posedge clk);
      #1;
      cycle++;
    end
    model_reset();
    rst_n = 1'b1;
    if (rq_state != RQ_IDLE) begin
      ops.push_front(current);
    end
    if (ops.size() == 0 || $urandom_range(0, 1) == 0) begin
      op_t op;
      queue_random_op();
      op = ops.pop_back();
      ops.push_front(op);
    end
    start_next();
  endtask

  int unsigned reset_at[2];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle = 0;
    accesses = 0;
    slverrs = 0;
    back_to_back = 0;
    error_rate = 0;
    status_noise = 1'b0;
    inject_valid = 1'b0;
    rst_n = 1'b0;
    socket_id = 3'($urandom);
    plane_id = 2'($urandom);
    link_ack = '0;
    link_down = '1;
    tx_state = {PORTS{CXS_STOP}};
    rx_state = {PORTS{CXS_STOP}};
    peer_deact_hint = '0;
    rx_empty = '1;
    rq_state = RQ_IDLE;
    rq_gap = 0;
    current = '{0, 0, 0, 0, 0, 0};
    drive_apb();
    drive_events();
    load_header();
    check_header_copy();
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Reset values of every listed register
    foreach (regs[i]) begin
      int unsigned expected;
      expected = regs[i].reset;
      if (regs[i].kind == RK_CONFIG) begin
        expected = mput(mput(expected, mask_socket, socket_id), mask_plane, plane_id);
      end
      queue_op(0, regs[i].offset, 0, 4'hF, 1, expected);
    end
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();

    // Access types: all ones, then zeros, to every listed register
    status_noise = 1'b1;
    foreach (regs[i]) begin
      queue_op(1, regs[i].offset, 32'hFFFF_FFFF);
      queue_op(0, regs[i].offset);
      queue_op(1, regs[i].offset, 0);
      queue_op(0, regs[i].offset);
    end
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();

    // Every word of the window, listed or not
    for (int unsigned a = 0; a < window_bytes; a += 4) begin
      queue_op(0, a);
      if (!reg_at.exists(a)) begin
        queue_op(1, a, $urandom);
        queue_op(0, a);
      end
    end
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();

    // Bursts of errors in one cycle into a cleared record, then its registers
    for (int n = 0; n < 60; n++) begin
      int unsigned record;
      record = n % RECORDS;
      queue_op(1, hdr("ERR_STATUS_OFFSET", record), mask_err_valid | mask_err_overflow);
      while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
      plan_burst(record, (n < 20) ? 1 : $urandom_range(1, 4));
      repeat (4) run_cycle();
      queue_op(0, hdr("ERR_STATUS_OFFSET", record));
      queue_op(0, hdr("ERR_INFO_OFFSET", record));
      queue_op(0, hdr("ERR_ADDR_LO_OFFSET", record));
      queue_op(0, hdr("ERR_ADDR_HI_OFFSET", record));
      queue_op(0, hdr("ERR_COUNT_OFFSET", record));
      queue_op(0, hdr("IRQ_STATUS_OFFSET"));
      while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    end

    // Refused cluster requests from the mesh interface, each code on its own
    queue_op(1, off_irq_enable, mask_irq[0] | mask_irq[1]);
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();
    foreach (mesh_codes[i]) begin
      check_mesh_error(mesh_codes[i]);
    end
    check_extra_count();
    check_link_counts();
    queue_op(1, off_irq_enable, 0);
    while (ops.size() != 0 || rq_state != RQ_IDLE) run_cycle();

    // Random traffic with events and two resets
    error_rate  = 30;
    reset_at[0] = $urandom_range(RANDOM_CYCLES / 4, RANDOM_CYCLES / 2);
    reset_at[1] = $urandom_range(RANDOM_CYCLES / 2 + 1, RANDOM_CYCLES - 100);
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      if (i == RANDOM_CYCLES / 3) begin
        error_rate = 300;
      end
      if (i == RANDOM_CYCLES / 3 + 2000) begin
        error_rate = 30;
      end
      while (ops.size() < 4) queue_random_op();
      if (i == reset_at[0] || i == reset_at[1]) begin
        reset_pulse($urandom_range(1, 3));
      end
      run_cycle();
    end
    ops.delete();
    while (rq_state != RQ_IDLE) run_cycle();

    $display("accesses=%0d slverr=%0d back_to_back=%0d", accesses, slverrs, back_to_back);
    if (accesses < 1000 || slverrs == 0 || back_to_back == 0) begin
      fail("traffic too thin");
    end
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
