// =============================================================================
// tb_mesh_if.sv : mesh interface against mesh agents and a scoreboard
// =============================================================================

module tb_mesh_if;
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned REQ_BITS = $bits(tsy_mreq_t);
  localparam int unsigned RSP_BITS = $bits(tsy_mrsp_t);
  localparam int unsigned SNP_BITS = $bits(tsy_msnp_t);
  localparam int unsigned DAT_BITS = $bits(tsy_mdat_t);
  localparam int unsigned FLIT_BITS = DAT_BITS;
  localparam int unsigned ITEM_BITS = DAT_BITS;

  // Mesh channels
  localparam int unsigned CH_REQ = 0;
  localparam int unsigned CH_RSP = 1;
  localparam int unsigned CH_SNP = 2;
  localparam int unsigned CH_DAT = 3;
  localparam int unsigned NUM_CH = 4;

  // Internal sources of outbound flits, and the bridge's own refusals
  localparam int unsigned SRC_ENGINE_REQ = 0;
  localparam int unsigned SRC_FILTER_REQ = 1;
  localparam int unsigned SRC_TRACKER_RSP = 2;
  localparam int unsigned SRC_TRACKER_HOME_RSP = 3;
  localparam int unsigned SRC_ENGINE_ACK = 4;
  localparam int unsigned SRC_TRACKER_DATA = 5;
  localparam int unsigned SRC_TRACKER_HOME_DATA = 6;
  localparam int unsigned SRC_ENGINE_WRITE_DATA = 7;
  localparam int unsigned SRC_FILTER_WRITE_DATA = 8;
  localparam int unsigned NUM_DRIVEN = 9;
  localparam int unsigned SRC_REFUSAL = 9;
  localparam int unsigned NUM_SRC = 10;

  // Internal destinations of inbound flits
  localparam int unsigned DST_TRACKER_REQ = 0;
  localparam int unsigned DST_HOME_SNOOP = 1;
  localparam int unsigned DST_TRACKER_ACK = 2;
  localparam int unsigned DST_TRACKER_WRITE_DATA = 3;
  localparam int unsigned DST_ENGINE_READ_DATA = 4;
  localparam int unsigned DST_ENGINE_WRITE_ACK = 5;
  localparam int unsigned DST_FILTER_WRITE_ACK = 6;
  localparam int unsigned DST_TRACKER_DONE = 7;
  localparam int unsigned DST_ENGINE_DONE = 8;
  localparam int unsigned NUM_DST = 9;

  // Snoop requesters
  localparam int unsigned RQ_TRACKER = 0;
  localparam int unsigned RQ_ENGINE = 1;

  localparam int unsigned TXN_SNOOP_FIRST = 128;
  localparam int unsigned TXN_SNOOP_LAST = 159;
  localparam int unsigned TXN_FILTER_FIRST = 96;

  localparam int unsigned WAIT_LIMIT = 3000;
  localparam int unsigned DRAIN_LIMIT = 6000;
  localparam int unsigned WATCHDOG = 60000;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;
  logic               [     SOCKET_W-1:0] socket_id;
  logic               [      PLANE_W-1:0] plane_id;
  logic               [    NODE_ID_W-1:0] home_node;
  logic               [    NODE_ID_W-1:0] bridge_node;
  logic               [HOME_LSB_BITS-1:0] home_lsb;
  logic                                   join_ack;
  logic                                   quiesce_req;

  logic               [       NUM_CH-1:0] rx_valid;
  logic               [       NUM_CH-1:0] rx_crd;
  logic               [       NUM_CH-1:0] tx_valid;
  logic               [       NUM_CH-1:0] tx_crd;
  tsy_mreq_t                              rx_req_flit;
  tsy_mrsp_t                              rx_rsp_flit;
  tsy_msnp_t                              rx_snp_flit;
  tsy_mdat_t                              rx_dat_flit;
  tsy_mreq_t                              tx_req_flit;
  tsy_mrsp_t                              tx_rsp_flit;
  tsy_msnp_t                              tx_snp_flit;
  tsy_mdat_t                              tx_dat_flit;

  // Inbound outputs
  logic               [      NUM_DST-1:0] dst_valid;
  logic               [      NUM_DST-1:0] dst_ready;
  tsy_mesh_creq_t                         tracker_req;
  tsy_mesh_hsnp_t                         tracker_home_snoop;
  tsy_mesh_cack_t                         tracker_ack;
  tsy_mesh_cwdat_t                        tracker_write_data;
  tsy_mesh_erdat_t                        engine_read_data;
  logic               [    RQE_IDX_W-1:0] engine_write_ack;
  logic               [FILTER_WBUF_W-1:0] filter_write_ack;
  tsy_mesh_snp_done_t                     tracker_snoop_done;
  tsy_mesh_snp_done_t                     engine_snoop_done;

  // Outbound inputs
  logic               [   NUM_DRIVEN-1:0] src_valid;
  logic                                   idle;
  int unsigned                            requests_sent_now;
  int unsigned                            snoops_sent_now;
  int unsigned                            idle_cycles;
  logic               [   NUM_DRIVEN-1:0] src_ready;
  logic               [   NUM_DRIVEN-1:0] src_taken;
  tsy_mesh_ereq_t                         engine_req;
  tsy_mesh_freq_t                         filter_req;
  tsy_mesh_crsp_t                         tracker_rsp;
  tsy_mesh_hrsp_t                         tracker_home_rsp;
  logic               [    RQE_IDX_W-1:0] engine_ack;
  tsy_mesh_cdat_t                         tracker_data;
  tsy_mesh_hdat_t                         tracker_home_data;
  tsy_mesh_ewdat_t                        engine_write_data;
  tsy_mesh_fwdat_t                        filter_write_data;

  // Snoop requests
  logic               [              1:0] snoop_valid;
  logic               [              1:0] snoop_ready;
  logic               [              1:0] snoop_taken;
  tsy_mesh_snp_req_t  [              1:0] snoop_req;

  tsy_mesh_err_t                          err;

  tsy_mesh_if dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .socket_id_i               (socket_id),
      .plane_id_i                (plane_id),
      .home_node_i               (home_node),
      .bridge_node_i             (bridge_node),
      .home_lsb_i                (home_lsb),
      .join_ack_i                (join_ack),
      .quiesce_req_i             (quiesce_req),
      .mesh_rx_req_valid_i       (rx_valid[CH_REQ]),
      .mesh_rx_req_flit_i        (rx_req_flit),
      .mesh_rx_req_crd_o         (rx_crd[CH_REQ]),
      .mesh_rx_rsp_valid_i       (rx_valid[CH_RSP]),
      .mesh_rx_rsp_flit_i        (rx_rsp_flit),
      .mesh_rx_rsp_crd_o         (rx_crd[CH_RSP]),
      .mesh_rx_snp_valid_i       (rx_valid[CH_SNP]),
      .mesh_rx_snp_flit_i        (rx_snp_flit),
      .mesh_rx_snp_crd_o         (rx_crd[CH_SNP]),
      .mesh_rx_dat_valid_i       (rx_valid[CH_DAT]),
      .mesh_rx_dat_flit_i        (rx_dat_flit),
      .mesh_rx_dat_crd_o         (rx_crd[CH_DAT]),
      .mesh_tx_req_valid_o       (tx_valid[CH_REQ]),
      .mesh_tx_req_flit_o        (tx_req_flit),
      .mesh_tx_req_crd_i         (tx_crd[CH_REQ]),
      .mesh_tx_rsp_valid_o       (tx_valid[CH_RSP]),
      .mesh_tx_rsp_flit_o        (tx_rsp_flit),
      .mesh_tx_rsp_crd_i         (tx_crd[CH_RSP]),
      .mesh_tx_snp_valid_o       (tx_valid[CH_SNP]),
      .mesh_tx_snp_flit_o        (tx_snp_flit),
      .mesh_tx_snp_crd_i         (tx_crd[CH_SNP]),
      .mesh_tx_dat_valid_o       (tx_valid[CH_DAT]),
      .mesh_tx_dat_flit_o        (tx_dat_flit),
      .mesh_tx_dat_crd_i         (tx_crd[CH_DAT]),
      .tracker_req_valid_o       (dst_valid[DST_TRACKER_REQ]),
      .tracker_req_ready_i       (dst_ready[DST_TRACKER_REQ]),
      .tracker_req_o             (tracker_req),
      .tracker_home_snoop_valid_o(dst_valid[DST_HOME_SNOOP]),
      .tracker_home_snoop_ready_i(dst_ready[DST_HOME_SNOOP]),
      .tracker_home_snoop_o      (tracker_home_snoop),
      .tracker_ack_valid_o       (dst_valid[DST_TRACKER_ACK]),
      .tracker_ack_ready_i       (dst_ready[DST_TRACKER_ACK]),
      .tracker_ack_o             (tracker_ack),
      .tracker_write_data_valid_o(dst_valid[DST_TRACKER_WRITE_DATA]),
      .tracker_write_data_ready_i(dst_ready[DST_TRACKER_WRITE_DATA]),
      .tracker_write_data_o      (tracker_write_data),
      .engine_read_data_valid_o  (dst_valid[DST_ENGINE_READ_DATA]),
      .engine_read_data_ready_i  (dst_ready[DST_ENGINE_READ_DATA]),
      .engine_read_data_o        (engine_read_data),
      .engine_write_ack_valid_o  (dst_valid[DST_ENGINE_WRITE_ACK]),
      .engine_write_ack_ready_i  (dst_ready[DST_ENGINE_WRITE_ACK]),
      .engine_write_ack_o        (engine_write_ack),
      .filter_write_ack_valid_o  (dst_valid[DST_FILTER_WRITE_ACK]),
      .filter_write_ack_ready_i  (dst_ready[DST_FILTER_WRITE_ACK]),
      .filter_write_ack_o        (filter_write_ack),
      .engine_req_valid_i        (src_valid[SRC_ENGINE_REQ]),
      .engine_req_ready_o        (src_ready[SRC_ENGINE_REQ]),
      .engine_req_i              (engine_req),
      .filter_req_valid_i        (src_valid[SRC_FILTER_REQ]),
      .filter_req_ready_o        (src_ready[SRC_FILTER_REQ]),
      .filter_req_i              (filter_req),
      .tracker_rsp_valid_i       (src_valid[SRC_TRACKER_RSP]),
      .tracker_rsp_ready_o       (src_ready[SRC_TRACKER_RSP]),
      .tracker_rsp_i             (tracker_rsp),
      .tracker_home_rsp_valid_i  (src_valid[SRC_TRACKER_HOME_RSP]),
      .tracker_home_rsp_ready_o  (src_ready[SRC_TRACKER_HOME_RSP]),
      .tracker_home_rsp_i        (tracker_home_rsp),
      .engine_ack_valid_i        (src_valid[SRC_ENGINE_ACK]),
      .engine_ack_ready_o        (src_ready[SRC_ENGINE_ACK]),
      .engine_ack_i              (engine_ack),
      .tracker_data_valid_i      (src_valid[SRC_TRACKER_DATA]),
      .tracker_data_ready_o      (src_ready[SRC_TRACKER_DATA]),
      .tracker_data_i            (tracker_data),
      .tracker_home_data_valid_i (src_valid[SRC_TRACKER_HOME_DATA]),
      .tracker_home_data_ready_o (src_ready[SRC_TRACKER_HOME_DATA]),
      .tracker_home_data_i       (tracker_home_data),
      .engine_write_data_valid_i (src_valid[SRC_ENGINE_WRITE_DATA]),
      .engine_write_data_ready_o (src_ready[SRC_ENGINE_WRITE_DATA]),
      .engine_write_data_i       (engine_write_data),
      .filter_write_data_valid_i (src_valid[SRC_FILTER_WRITE_DATA]),
      .filter_write_data_ready_o (src_ready[SRC_FILTER_WRITE_DATA]),
      .filter_write_data_i       (filter_write_data),
      .tracker_snoop_valid_i     (snoop_valid[RQ_TRACKER]),
      .tracker_snoop_ready_o     (snoop_ready[RQ_TRACKER]),
      .tracker_snoop_i           (snoop_req[RQ_TRACKER]),
      .engine_snoop_valid_i      (snoop_valid[RQ_ENGINE]),
      .engine_snoop_ready_o      (snoop_ready[RQ_ENGINE]),
      .engine_snoop_i            (snoop_req[RQ_ENGINE]),
      .tracker_snoop_done_valid_o(dst_valid[DST_TRACKER_DONE]),
      .tracker_snoop_done_ready_i(dst_ready[DST_TRACKER_DONE]),
      .tracker_snoop_done_o      (tracker_snoop_done),
      .engine_snoop_done_valid_o (dst_valid[DST_ENGINE_DONE]),
      .engine_snoop_done_ready_i (dst_ready[DST_ENGINE_DONE]),
      .engine_snoop_done_o       (engine_snoop_done),
      .err_o                     (err),
      .idle_o                    (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  typedef logic [ITEM_BITS-1:0] item_t;

  // A flit waiting in a mesh agent, sent when its cycle has come
  typedef struct {
    item_t       flit;
    int          dst;
    item_t       item;
    int unsigned due;
    bit          refused;
    bit          bad;
    item_t       refusal;
    int          err_code;
  } send_t;

  // One snoop request from its acceptance to its completion
  typedef struct {
    bit                             live;
    logic [LINE_ADDR_W-1:0]         addr;
    tsy_msnp_op_e                   opcode;
    logic [NUM_CLUSTERS-1:0]        presence;
    logic [NUM_CLUSTERS-1:0]        snooped;
    logic [NUM_CLUSTERS-1:0]        answered;
    int                             txn;
    int                             holder;
    logic                           dirty;
    logic                           poison;
    logic [LINE_W-1:0]              data;
    tsy_mstate_e [NUM_CLUSTERS-1:0] states;
  } snoop_t;

  typedef struct {
    int unsigned code;
    logic [NODE_ID_W-1:0] node;
    logic [LINE_ADDR_W-1:0] addr;
  } err_expect_t;

  item_t       expect_out         [       NUM_SRC] [  $];
  item_t       expect_in          [       NUM_DST] [  $];
  err_expect_t expect_err         [             $];
  send_t       send_q             [        NUM_CH] [  $];
  send_t       answer_q           [        NUM_CH] [  $];
  snoop_t      snoops             [             2] [256];
  int unsigned snoops_live;

  int unsigned mesh_held          [        NUM_CH];
  int unsigned bridge_held        [        NUM_CH];
  int unsigned crd_rate           [        NUM_CH];
  int unsigned send_rate          [        NUM_CH];
  int unsigned ready_rate         [       NUM_DST];
  int unsigned src_rate;
  int unsigned snoop_rate;
  int unsigned req_rate;
  int unsigned wait_cycles        [NUM_DRIVEN + 2];
  bit          generate_on;
  bit          requests_on;
  bit          requests_paused;
  int unsigned quiesce_age;
  int unsigned held_back;
  bit          in_reset;
  int unsigned since_reset;
  int unsigned completions;
  int unsigned engine_completions;
  int unsigned data_completions;
  int unsigned refusals;

  // Snoop answers that match no snoop of the bridge
  item_t       stray_q            [NUM_CH] [$];
  int unsigned stray_rate;
  int unsigned strays_sent;
  int unsigned strays_busy;

  bit          slow;
  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  int unsigned cycle;
  string       test;

  // ===========================================================================
  // Reference functions
  // ===========================================================================

  function automatic logic [PLANE_W-1:0] model_plane(logic [LINE_ADDR_W-1:0] addr);
    logic [PLANE_W-1:0] fold = '0;
    for (int i = 0; i < LINE_ADDR_W; i += 2) begin
      fold = fold ^ addr[i+:2];
    end
    return fold;
  endfunction

  function automatic logic [SOCKET_W-1:0] model_home(logic [LINE_ADDR_W-1:0] addr);
    logic [PA_W-1:0] pa;
    pa = {addr, 6'b0};
    return SOCKET_W'(pa >> home_lsb);
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) begin
      line[w*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] random_addr();
    return {14'($urandom()), 32'($urandom())};
  endfunction

  // A line of this plane homed at another socket
  function automatic logic [LINE_ADDR_W-1:0] remote_addr(bit local_line, bit other_plane);
    logic [LINE_ADDR_W-1:0] addr;
    logic [SOCKET_W-1:0]    home;
    addr = random_addr();
    home = SOCKET_W'($urandom_range(0, NUM_SOCKETS - 1));
    if (local_line) begin
      home = socket_id;
    end else if (home == socket_id) begin
      home = home + 1'b1;
    end
    for (int b = 0; b < SOCKET_W; b++) begin
      addr[int'(home_lsb)-LINE_OFFSET_W+b] = home[b];
    end
    addr[1:0] = addr[1:0] ^ model_plane(addr) ^ plane_id;
    if (other_plane) begin
      addr[1:0] = addr[1:0] ^ PLANE_W'($urandom_range(1, 3));
    end
    return addr;
  endfunction

  function automatic tsy_mstate_e random_state();
    return tsy_mstate_e'($urandom_range(0, 4));
  endfunction

  // ===========================================================================
  // Mesh agents: cluster and home traffic into the bridge
  // ===========================================================================

  function automatic void queue_send(int ch, item_t flit, int dst, item_t item);
    send_t entry;
    entry.flit     = flit;
    entry.dst      = dst;
    entry.item     = item;
    entry.due      = cycle;
    entry.refused  = 1'b0;
    entry.refusal  = '0;
    entry.err_code = 0;
    send_q[ch].push_back(entry);
  endfunction

  // The checks of a cluster request, taken when it is sent. The testbench
  // changes the join and quiesce inputs only while no request is on its way.
  function automatic void decide_request(ref send_t entry);
    tsy_mreq_t flit;
    tsy_mrsp_t refusal;
    flit           = tsy_mreq_t'(entry.flit[REQ_BITS-1:0]);
    refusal        = '0;
    refusal.src    = bridge_node;
    refusal.tgt    = flit.src;
    refusal.txn    = flit.txn;
    refusal.state  = MST_I;
    entry.refused  = 1'b0;
    entry.err_code = 0;
    if (!join_ack) begin
      refusal.opcode = MRSP_ERROR;
      entry.refused  = 1'b1;
      entry.err_code = 'h12;
    end else if (entry.bad) begin
      refusal.opcode = MRSP_ERROR;
      entry.refused  = 1'b1;
      entry.err_code = 'h11;
    end else if (quiesce_req && (flit.opcode inside {MREQ_READ_SHARED, MREQ_READ_UNIQUE,
                                                      MREQ_CLEAN_UNIQUE})) begin
      refusal.opcode = MRSP_RETRY;
      entry.refused  = 1'b1;
    end
    entry.refusal = ITEM_BITS'(refusal);
  endfunction

  // A cluster request with its expected outcome
  function automatic void make_cluster_request();
    tsy_mreq_t       flit;
    tsy_mesh_creq_t  item;
    send_t           entry;
    int unsigned     kind;
    bit              bad;
    tsy_mdat_t       wdat;
    tsy_mesh_cwdat_t witem;

    kind        = $urandom_range(0, 99);
    flit        = '0;
    flit.src    = NODE_ID_W'($urandom_range(0, NUM_CLUSTERS - 1));
    flit.tgt    = bridge_node;
    flit.txn    = TXN_ID_W'($urandom());
    flit.opcode = tsy_mreq_op_e'($urandom_range(0, 4));
    flit.addr   = remote_addr(1'b0, 1'b0);
    bad         = 1'b0;
    if (kind < 6) begin
      flit.addr = remote_addr(1'b0, 1'b1);
      bad       = 1'b1;
    end else if (kind < 12) begin
      flit.addr = remote_addr(1'b1, 1'b0);
      bad       = 1'b1;
    end else if (kind < 15) begin
      flit.opcode = MREQ_WRITE_LINE;
      bad         = 1'b1;
    end else if (kind < 17) begin
      flit.opcode = tsy_mreq_op_e'($urandom_range(6, 15));
      bad         = 1'b1;
    end else if (kind < 19) begin
      flit.src = NODE_ID_W'($urandom_range(NUM_CLUSTERS, 127));
      bad      = 1'b1;
    end

    entry.flit     = ITEM_BITS'(flit);
    entry.due      = cycle;
    entry.refused  = 1'b0;
    entry.err_code = 0;
    entry.dst      = DST_TRACKER_REQ;
    item.cluster   = flit.src[CLUSTER_W-1:0];
    item.txn       = flit.txn;
    item.opcode    = flit.opcode;
    item.addr      = flit.addr;
    entry.item     = ITEM_BITS'(item);

    entry.bad      = bad;
    entry.refusal  = '0;
    send_q[CH_REQ].push_back(entry);

    // A write-back is followed by its data whatever the answer
    if (flit.opcode == MREQ_WRITE_BACK) begin
      wdat          = '0;
      wdat.src      = flit.src;
      wdat.tgt      = bridge_node;
      wdat.txn      = flit.txn;
      wdat.opcode   = MDAT_WRITE_DATA;
      wdat.dirty    = 1'($urandom());
      wdat.poison   = ($urandom_range(0, 15) == 0);
      wdat.data     = random_line();
      witem.cluster = flit.src[CLUSTER_W-1:0];
      witem.txn     = flit.txn;
      witem.dirty   = wdat.dirty;
      witem.poison  = wdat.poison;
      witem.data    = wdat.data;
      queue_send(CH_DAT, ITEM_BITS'(wdat), DST_TRACKER_WRITE_DATA, ITEM_BITS'(witem));
    end
  endfunction

  // Home snoops, CompAcks, write acknowledges and read data
  function automatic void make_other_traffic();
    int unsigned     kind;
    tsy_msnp_t       snp;
    tsy_mesh_hsnp_t  hsnp;
    tsy_mrsp_t       rsp;
    tsy_mesh_cack_t  cack;
    tsy_mdat_t       dat;
    tsy_mesh_erdat_t erdat;
    int unsigned     txn;

    kind = $urandom_range(0, 3);
    case (kind)
      0: begin
        snp         = '0;
        snp.src     = home_node;
        snp.tgt     = bridge_node;
        snp.txn     = TXN_ID_W'($urandom());
        snp.opcode  = $urandom_range(0, 1) ? MSNP_HOME_SHARED : MSNP_HOME_UNIQUE;
        snp.addr    = random_addr();
        hsnp.txn    = snp.txn;
        hsnp.opcode = snp.opcode;
        hsnp.addr   = snp.addr;
        queue_send(CH_SNP, ITEM_BITS'(snp), DST_HOME_SNOOP, ITEM_BITS'(hsnp));
      end
      1: begin
        rsp          = '0;
        rsp.src      = NODE_ID_W'($urandom_range(0, NUM_CLUSTERS - 1));
        rsp.tgt      = bridge_node;
        rsp.txn      = TXN_ID_W'($urandom());
        rsp.opcode   = MRSP_COMP_ACK;
        cack.cluster = rsp.src[CLUSTER_W-1:0];
        cack.txn     = rsp.txn;
        queue_send(CH_RSP, ITEM_BITS'(rsp), DST_TRACKER_ACK, ITEM_BITS'(cack));
      end
      2: begin
        txn        = $urandom_range(0, RQE_ENTRIES + FILTER_WBUFS - 1);
        rsp        = '0;
        rsp.src    = home_node;
        rsp.tgt    = bridge_node;
        rsp.txn    = TXN_ID_W'(txn);
        rsp.opcode = MRSP_WRITE_ACK;
        if (txn < RQE_ENTRIES) begin
          queue_send(CH_RSP, ITEM_BITS'(rsp), DST_ENGINE_WRITE_ACK, ITEM_BITS'(txn));
        end else begin
          queue_send(CH_RSP, ITEM_BITS'(rsp), DST_FILTER_WRITE_ACK,
                     ITEM_BITS'(txn - TXN_FILTER_FIRST));
        end
      end
      default: begin
        dat          = '0;
        dat.src      = home_node;
        dat.tgt      = bridge_node;
        dat.txn      = TXN_ID_W'($urandom_range(0, RQE_ENTRIES - 1));
        dat.opcode   = MDAT_COMP_DATA;
        dat.state    = random_state();
        dat.dirty    = 1'($urandom());
        dat.poison   = ($urandom_range(0, 15) == 0);
        dat.data     = random_line();
        erdat.entry  = RQE_IDX_W'(dat.txn);
        erdat.state  = dat.state;
        erdat.dirty  = dat.dirty;
        erdat.poison = dat.poison;
        erdat.data   = dat.data;
        queue_send(CH_DAT, ITEM_BITS'(dat), DST_ENGINE_READ_DATA, ITEM_BITS'(erdat));
      end
    endcase
  endfunction

  // A cluster answers a snoop some cycles later
  function automatic void answer_snoop(int rq, int id, tsy_msnp_t snp);
    int          cluster;
    send_t       entry;
    tsy_mrsp_t   rsp;
    tsy_mdat_t   dat;
    tsy_mstate_e state;

    cluster = int'(snp.tgt);
    state = (snp.opcode == MSNP_SHARED) ? tsy_mstate_e'($urandom_range(0, 2)) : MST_I;
    entry.due = cycle + $urandom_range(2, 40);
    entry.dst = -1;
    entry.item = '0;
    entry.refused = 1'b0;
    entry.refusal = '0;
    entry.err_code = 0;
    snoops[rq][id].states[cluster] = state;
    if (snoops[rq][id].holder == cluster) begin
      dat                            = '0;
      dat.src                        = NODE_ID_W'(cluster);
      dat.tgt                        = bridge_node;
      dat.txn                        = snp.txn;
      dat.opcode                     = MDAT_SNP_RESP_DATA;
      dat.state                      = (snp.opcode == MSNP_SHARED) ? MST_SO : MST_I;
      dat.dirty                      = 1'($urandom());
      dat.poison                     = ($urandom_range(0, 7) == 0);
      dat.data                       = random_line();
      snoops[rq][id].states[cluster] = dat.state;
      snoops[rq][id].dirty           = dat.dirty;
      snoops[rq][id].poison          = dat.poison;
      snoops[rq][id].data            = dat.data;
      entry.flit                     = ITEM_BITS'(dat);
      answer_q[CH_DAT].push_back(entry);
    end else begin
      rsp        = '0;
      rsp.src    = NODE_ID_W'(cluster);
      rsp.tgt    = bridge_node;
      rsp.txn    = snp.txn;
      rsp.opcode = MRSP_SNP_RESP;
      rsp.state  = state;
      rsp.dirty  = 1'($urandom());
      entry.flit = ITEM_BITS'(rsp);
      answer_q[CH_RSP].push_back(entry);
    end
  endfunction

  // An answer from a cluster to a snoop transaction of the bridge
  function automatic item_t stray_flit(int ch, int txn, int cluster);
    tsy_mrsp_t rsp;
    tsy_mdat_t dat;
    if (ch == CH_RSP) begin
      rsp        = '0;
      rsp.src    = NODE_ID_W'(cluster);
      rsp.tgt    = bridge_node;
      rsp.txn    = TXN_ID_W'(txn);
      rsp.opcode = MRSP_SNP_RESP;
      rsp.state  = random_state();
      rsp.dirty  = 1'($urandom());
      return ITEM_BITS'(rsp);
    end
    dat        = '0;
    dat.src    = NODE_ID_W'(cluster);
    dat.tgt    = bridge_node;
    dat.txn    = TXN_ID_W'(txn);
    dat.opcode = MDAT_SNP_RESP_DATA;
    dat.state  = random_state();
    dat.dirty  = 1'($urandom());
    dat.poison = 1'($urandom());
    dat.data   = random_line();
    return ITEM_BITS'(dat);
  endfunction

  // A stray answer for a snoop still in the bridge, from a cluster it did not
  // snoop. Some present cluster has not yet been sent its answer, so the slot
  // is still taken when the stray arrives.
  function automatic bit busy_stray(int ch, output item_t flit);
    int candidates[$];
    int pick;
    int cluster;
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 256; i++) begin
        if (snoops[r][i].live && snoops[r][i].txn >= 0 && snoops[r][i].presence != '1
            && (snoops[r][i].presence & ~snoops[r][i].answered) != '0) begin
          candidates.push_back(r * 256 + i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return 1'b0;
    end
    pick = candidates[$urandom_range(0, candidates.size() - 1)];
    do begin
      cluster = $urandom_range(0, NUM_CLUSTERS - 1);
    end while (snoops[pick/256][pick%256].presence[cluster]);
    flit = stray_flit(ch, snoops[pick/256][pick%256].txn, cluster);
    return 1'b1;
  endfunction

  // Strays go on a channel left free by the mesh agents in this cycle
  task automatic drive_stray(int ch); /*verilator no_inline_task*/
    item_t flit;
    bit    busy;
    if (in_reset || rx_valid[ch] || mesh_held[ch] == 0) begin
      return;
    end
    busy = 1'b0;
    if (stray_q[ch].size() != 0) begin
      flit = stray_q[ch].pop_front();
    end else if ($urandom_range(1, 100) <= stray_rate && busy_stray(ch, flit)) begin
      busy = 1'b1;
    end else begin
      return;
    end
    mesh_held[ch]--;
    rx_valid[ch] = 1'b1;
    if (ch == CH_RSP) begin
      rx_rsp_flit = tsy_mrsp_t'(flit[RSP_BITS-1:0]);
    end else begin
      rx_dat_flit = tsy_mdat_t'(flit[DAT_BITS-1:0]);
    end
    strays_sent++;
    strays_busy += busy;
  endtask

  // With no snoop in the bridge, answers to every snoop transaction
  task automatic idle_strays(); /*verilator no_inline_task*/
    int unsigned waited;
    int unsigned sent_before;
    snoop_rate = 0;
    waited     = 0;
    while ((snoops_live != 0 || snoop_valid != '0) && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    checks++;
    if (snoops_live != 0 || snoop_valid != '0) begin
      fail($sformatf("%0d snoops still live before the stray answers", snoops_live));
    end
    sent_before = strays_sent;
    for (int txn = TXN_SNOOP_FIRST; txn <= TXN_SNOOP_LAST; txn++) begin
      stray_q[CH_DAT].push_back(stray_flit(CH_DAT, txn, $urandom_range(0, NUM_CLUSTERS - 1)));
      stray_q[CH_RSP].push_back(stray_flit(CH_RSP, txn, $urandom_range(0, NUM_CLUSTERS - 1)));
    end
    waited = 0;
    while ((stray_q[CH_DAT].size() + stray_q[CH_RSP].size() != 0) && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    repeat (40) step();
    checks++;
    if (strays_sent - sent_before != 2 * (TXN_SNOOP_LAST - TXN_SNOOP_FIRST + 1)) begin
      fail($sformatf("%0d stray answers sent of %0d", strays_sent - sent_before,
                     2 * (TXN_SNOOP_LAST - TXN_SNOOP_FIRST + 1)));
    end
  endtask

  // ===========================================================================
  // Internal requesters
  // ===========================================================================

  // Expected flit of the item now offered by a source
  function automatic item_t source_flit(int src);
    tsy_mreq_t req;
    tsy_mrsp_t rsp;
    tsy_mdat_t dat;
    req     = '0;
    rsp     = '0;
    dat     = '0;
    req.src = bridge_node;
    req.tgt = home_node;
    rsp.src = bridge_node;
    rsp.tgt = home_node;
    dat.src = bridge_node;
    dat.tgt = home_node;
    case (src)
      SRC_ENGINE_REQ: begin
        req.txn    = TXN_ID_W'(engine_req.entry);
        req.opcode = engine_req.opcode;
        req.addr   = engine_req.addr;
        return ITEM_BITS'(req);
      end
      SRC_FILTER_REQ: begin
        req.txn    = TXN_ID_W'(TXN_FILTER_FIRST + filter_req.wbuf);
        req.opcode = MREQ_WRITE_LINE;
        req.addr   = filter_req.addr;
        return ITEM_BITS'(req);
      end
      SRC_TRACKER_RSP: begin
        rsp.tgt    = NODE_ID_W'(tracker_rsp.cluster);
        rsp.txn    = tracker_rsp.txn;
        rsp.opcode = tracker_rsp.opcode;
        rsp.state  = tracker_rsp.state;
        rsp.dirty  = tracker_rsp.dirty;
        return ITEM_BITS'(rsp);
      end
      SRC_TRACKER_HOME_RSP: begin
        rsp.txn    = tracker_home_rsp.txn;
        rsp.opcode = tracker_home_rsp.opcode;
        rsp.state  = tracker_home_rsp.state;
        rsp.dirty  = tracker_home_rsp.dirty;
        return ITEM_BITS'(rsp);
      end
      SRC_ENGINE_ACK: begin
        rsp.txn    = TXN_ID_W'(engine_ack);
        rsp.opcode = MRSP_COMP_ACK;
        rsp.state  = MST_I;
        return ITEM_BITS'(rsp);
      end
      SRC_TRACKER_DATA: begin
        dat.tgt    = NODE_ID_W'(tracker_data.cluster);
        dat.txn    = tracker_data.txn;
        dat.opcode = MDAT_COMP_DATA;
        dat.state  = tracker_data.state;
        dat.dirty  = tracker_data.dirty;
        dat.poison = tracker_data.poison;
        dat.data   = tracker_data.data;
        return ITEM_BITS'(dat);
      end
      SRC_TRACKER_HOME_DATA: begin
        dat.txn    = tracker_home_data.txn;
        dat.opcode = MDAT_SNP_RESP_DATA;
        dat.state  = tracker_home_data.state;
        dat.dirty  = tracker_home_data.dirty;
        dat.poison = tracker_home_data.poison;
        dat.data   = tracker_home_data.data;
        return ITEM_BITS'(dat);
      end
      SRC_ENGINE_WRITE_DATA: begin
        dat.txn    = TXN_ID_W'(engine_write_data.entry);
        dat.opcode = MDAT_WRITE_DATA;
        dat.state  = MST_I;
        dat.dirty  = engine_write_data.dirty;
        dat.poison = engine_write_data.poison;
        dat.data   = engine_write_data.data;
        return ITEM_BITS'(dat);
      end
      default: begin
        dat.txn    = TXN_ID_W'(TXN_FILTER_FIRST + filter_write_data.wbuf);
        dat.opcode = MDAT_WRITE_DATA;
        dat.state  = MST_I;
        dat.dirty  = filter_write_data.dirty;
        dat.poison = filter_write_data.poison;
        dat.data   = filter_write_data.data;
        return ITEM_BITS'(dat);
      end
    endcase
  endfunction

  function automatic int channel_of(int src);
    case (src)
      SRC_ENGINE_REQ, SRC_FILTER_REQ: return CH_REQ;
      SRC_TRACKER_RSP, SRC_TRACKER_HOME_RSP, SRC_ENGINE_ACK, SRC_REFUSAL: return CH_RSP;
      default: return CH_DAT;
    endcase
  endfunction

  // A new random item on one source
  task automatic new_source_item(int src); /*verilator no_inline_task*/
    case (src)
      SRC_ENGINE_REQ: begin
        engine_req.entry = RQE_IDX_W'($urandom_range(0, RQE_ENTRIES - 1));
        engine_req.opcode =
            tsy_mreq_op_e'($urandom_range(0, 2) == 2 ? MREQ_WRITE_LINE : $urandom_range(0, 1));
        engine_req.addr = random_addr();
      end
      SRC_FILTER_REQ: begin
        filter_req.wbuf = FILTER_WBUF_W'($urandom());
        filter_req.addr = random_addr();
      end
      SRC_TRACKER_RSP: begin
        tracker_rsp.cluster = CLUSTER_W'($urandom());
        tracker_rsp.txn = TXN_ID_W'($urandom());
        tracker_rsp.opcode =
            tsy_mrsp_op_e'($urandom_range(0, 1) ? MRSP_COMP : $urandom_range(3, 5));
        tracker_rsp.state = random_state();
        tracker_rsp.dirty = 1'($urandom());
      end
      SRC_TRACKER_HOME_RSP: begin
        tracker_home_rsp.txn    = TXN_ID_W'($urandom());
        tracker_home_rsp.opcode = $urandom_range(0, 3) == 0 ? MRSP_RETRY : MRSP_SNP_RESP;
        tracker_home_rsp.state  = random_state();
        tracker_home_rsp.dirty  = 1'b0;
      end
      SRC_ENGINE_ACK: begin
        engine_ack = RQE_IDX_W'($urandom_range(0, RQE_ENTRIES - 1));
      end
      SRC_TRACKER_DATA: begin
        tracker_data.cluster = CLUSTER_W'($urandom());
        tracker_data.txn     = TXN_ID_W'($urandom());
        tracker_data.state   = random_state();
        tracker_data.dirty   = 1'($urandom());
        tracker_data.poison  = ($urandom_range(0, 15) == 0);
        tracker_data.data    = random_line();
      end
      SRC_TRACKER_HOME_DATA: begin
        tracker_home_data.txn    = TXN_ID_W'($urandom());
        tracker_home_data.state  = random_state();
        tracker_home_data.dirty  = 1'($urandom());
        tracker_home_data.poison = ($urandom_range(0, 15) == 0);
        tracker_home_data.data   = random_line();
      end
      SRC_ENGINE_WRITE_DATA: begin
        engine_write_data.entry  = RQE_IDX_W'($urandom_range(0, RQE_ENTRIES - 1));
        engine_write_data.dirty  = 1'($urandom());
        engine_write_data.poison = ($urandom_range(0, 15) == 0);
        engine_write_data.data   = random_line();
      end
      default: begin
        filter_write_data.wbuf   = FILTER_WBUF_W'($urandom());
        filter_write_data.dirty  = 1'($urandom());
        filter_write_data.poison = ($urandom_range(0, 15) == 0);
        filter_write_data.data   = random_line();
      end
    endcase
  endtask

  // A new snoop request with a line no other live request uses
  function automatic bit new_snoop(int rq);
    int                      id;
    int                      limit;
    logic [ LINE_ADDR_W-1:0] addr;
    logic [NUM_CLUSTERS-1:0] presence;
    bit                      unique_addr;
    int                      present     [$];

    limit = (rq == RQ_TRACKER) ? TRK_ENTRIES : RQE_ENTRIES;
    id    = $urandom_range(0, limit - 1);
    if (snoops[rq][id].live) begin
      return 1'b0;
    end
    do begin
      addr        = random_addr();
      unique_addr = 1'b1;
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < 256; i++) begin
          if (snoops[r][i].live && snoops[r][i].addr == addr) begin
            unique_addr = 1'b0;
          end
        end
      end
    end while (!unique_addr);

    case ($urandom_range(
        0, 9
    ))
      0:       presence = '0;
      1, 2, 3: presence = NUM_CLUSTERS'(1) << $urandom_range(0, NUM_CLUSTERS - 1);
      9:       presence = '1;
      default: presence = NUM_CLUSTERS'($urandom());
    endcase

    snoop_req[rq].id       = AGENT_IDX_W'(id);
    snoop_req[rq].addr     = addr;
    snoop_req[rq].presence = presence;
    snoop_req[rq].opcode   = tsy_msnp_op_e'($urandom_range(0, 2));

    // Pick the cluster that answers with data, or none
    snoops[rq][id].holder  = -1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (presence[c]) begin
        present.push_back(c);
      end
    end
    if (present.size() > 0 && $urandom_range(0, 2) != 0) begin
      snoops[rq][id].holder = present[$urandom_range(0, present.size()-1)];
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Cycle: check before the edge, drive after it
  // ===========================================================================

  // Everything inside the bridge is lost in a reset
  task automatic clear_model(); /*verilator no_inline_task*/
    for (int s = 0; s < NUM_SRC; s++) begin
      expect_out[s].delete();
    end
    for (int d = 0; d < NUM_DST; d++) begin
      expect_in[d].delete();
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      send_q[ch].delete();
      answer_q[ch].delete();
      stray_q[ch].delete();
      mesh_held[ch]   = 0;
      bridge_held[ch] = 0;
    end
    expect_err.delete();
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 256; i++) begin
        snoops[r][i].live = 1'b0;
      end
    end
    snoops_live = 0;
    rx_valid    = '0;
    tx_crd      = '0;
  endtask

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Outputs of the bridge in reset
  function automatic void check_reset_outputs();
    checks++;
    if (tx_valid != '0 || rx_crd != '0 || dst_valid != '0 || src_ready != '0
        || snoop_ready != '0 || err.valid) begin
      fail($sformatf(
           "output high in reset: tx_valid %b rx_crd %b dst_valid %b src_ready %b",
           tx_valid,
           rx_crd,
           dst_valid,
           src_ready
           ));
    end
  endfunction

  // A flit from the bridge on one channel must head the queue of one source
  function automatic void check_outbound(int ch, item_t flit);
    bit found;
    found = 1'b0;
    checks++;
    for (int s = 0; s < NUM_SRC && !found; s++) begin
      if (channel_of(s) == ch && expect_out[s].size() > 0 && expect_out[s][0] == flit) begin
        void'(expect_out[s].pop_front());
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("channel %0d: unexpected flit %h", ch, flit));
    end
  endfunction

  // A snoop from the bridge to one cluster
  function automatic void check_snoop(tsy_msnp_t snp);
    int rq;
    int id;
    int cluster;
    checks++;
    rq = -1;
    id = -1;
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 256; i++) begin
        if (snoops[r][i].live && snoops[r][i].addr == snp.addr) begin
          rq = r;
          id = i;
        end
      end
    end
    if (rq < 0) begin
      fail($sformatf("snoop for line %h that no request asked for", snp.addr));
      return;
    end
    cluster = int'(snp.tgt);
    if (snp.src != bridge_node || cluster >= NUM_CLUSTERS || snp.opcode != snoops[rq][id].opcode) begin
      fail($sformatf("snoop fields wrong: src %0d tgt %0d opcode %0d", snp.src, snp.tgt, snp.opcode
           ));
      return;
    end
    if (!snoops[rq][id].presence[cluster] || snoops[rq][id].snooped[cluster]) begin
      fail($sformatf("snoop to cluster %0d not present or snooped twice, line %h", cluster, snp.addr
           ));
      return;
    end
    if (int'(snp.txn) < TXN_SNOOP_FIRST || int'(snp.txn) > TXN_SNOOP_LAST) begin
      fail($sformatf("snoop txn %0d outside the snoop range", snp.txn));
      return;
    end
    if (snoops[rq][id].txn < 0) begin
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < 256; i++) begin
          // A txn is free again once every answer of its request has been sent
          if (snoops[r][i].live && snoops[r][i].txn == int'(snp.txn)
              && snoops[r][i].answered != snoops[r][i].presence) begin
            fail($sformatf("snoop txn %0d already used by a request still waiting", snp.txn));
          end
        end
      end
      snoops[rq][id].txn = int'(snp.txn);
    end else if (snoops[rq][id].txn != int'(snp.txn)) begin
      fail($sformatf("snoops of one request carry txn %0d and %0d", snoops[rq][id].txn, snp.txn));
    end
    snoops[rq][id].snooped[cluster] = 1'b1;
    answer_snoop(rq, id, snp);
  endfunction

  // One completion against the merged answers
  function automatic void check_done(int rq, tsy_mesh_snp_done_t done);
    int id;
    bit has_data;
    checks++;
    id = int'(done.id);
    if (!snoops[rq][id].live) begin
      fail($sformatf("completion for requester %0d id %0d with no request", rq, id));
      return;
    end
    if (snoops[rq][id].answered != snoops[rq][id].presence) begin
      fail($sformatf(
           "completion of id %0d before every answer: presence %h answered %h",
           id,
           snoops[rq][id].presence,
           snoops[rq][id].answered
           ));
    end
    has_data = (snoops[rq][id].holder >= 0);
    if (done.addr != snoops[rq][id].addr || done.has_data != has_data
        || done.states != snoops[rq][id].states
        || (has_data && (done.dirty != snoops[rq][id].dirty || done.poison != snoops[rq][id].poison
                         || done.data != snoops[rq][id].data))) begin
      fail($sformatf(
           "completion of id %0d wrong: has_data %b (exp %b) states %h (exp %h)",
           id,
           done.has_data,
           has_data,
           done.states,
           snoops[rq][id].states
           ));
    end
    if (has_data) begin
      data_completions++;
    end
    completions++;
    if (rq == RQ_ENGINE) engine_completions++;
    snoops[rq][id].live = 1'b0;
    snoops_live--;
  endfunction

  function automatic item_t inbound_item(int dst);
    case (dst)
      DST_TRACKER_REQ:        return ITEM_BITS'(tracker_req);
      DST_HOME_SNOOP:         return ITEM_BITS'(tracker_home_snoop);
      DST_TRACKER_ACK:        return ITEM_BITS'(tracker_ack);
      DST_TRACKER_WRITE_DATA: return ITEM_BITS'(tracker_write_data);
      DST_ENGINE_READ_DATA:   return ITEM_BITS'(engine_read_data);
      DST_ENGINE_WRITE_ACK:   return ITEM_BITS'(engine_write_ack);
      default:                return ITEM_BITS'(filter_write_ack);
    endcase
  endfunction

  // Sample every transfer of this cycle
  task automatic sample (); /*verilator no_inline_task*/
    tsy_mrsp_t rsp;
    tsy_mdat_t dat;

    if (!rst_n) begin
      check_reset_outputs();
      return;
    end

    // Credits returned by the bridge, usable from the next cycle
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (rx_crd[ch]) begin
        mesh_held[ch]++;
        checks++;
        if (mesh_held[ch] > MESH_CREDITS) begin
          fail($sformatf("channel %0d: bridge returned more than 15 credits", ch));
        end
      end
      if (since_reset >= 1 && since_reset <= MESH_CREDITS) begin
        checks++;
        if (!rx_crd[ch]) begin
          fail($sformatf("channel %0d: no initial credit in cycle %0d after reset", ch, since_reset
               ));
        end
      end
    end

    // No request credit leaves from the cycle after quiesce is requested
    if (quiesce_req && quiesce_age >= 1) begin
      checks++;
      if (rx_crd[CH_REQ]) begin
        fail($sformatf("request credit returned %0d cycles into the quiesce", quiesce_age));
      end
    end
    quiesce_age = quiesce_req ? quiesce_age + 1 : 0;
    held_back += (quiesce_req && mesh_held[CH_REQ] == 0 && send_q[CH_REQ].size() != 0);

    // Items offered through the reset are taken in the first cycle after it
    if (since_reset == 1) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit offered;
        bit taken;
        offered = 1'b0;
        taken   = 1'b0;
        for (int s = 0; s < NUM_DRIVEN; s++) begin
          if (channel_of(s) == ch) begin
            offered |= src_valid[s];
            taken |= src_valid[s] && src_ready[s];
          end
        end
        checks++;
        if (offered && !taken) begin
          fail($sformatf("channel %0d: nothing taken in the first cycle after reset", ch));
        end
      end
      checks++;
      if (snoop_valid != '0 && (snoop_valid & snoop_ready) == '0) begin
        fail("no snoop request taken in the first cycle after reset");
      end
    end

    // Idle for quiesce: no accepted request or home snoop left for the tracker
    // and no unit offering a flit. Flits sent in this cycle reach the bridge at
    // the next edge.
    checks++;
    if (idle !== ((expect_in[DST_TRACKER_REQ].size() == requests_sent_now)
                  && (expect_in[DST_HOME_SNOOP].size() == snoops_sent_now) && (src_valid == '0))) begin
      fail($sformatf("idle_o %b with %0d accepted requests and %0d home snoops waiting, sources %b",
                     idle, expect_in[DST_TRACKER_REQ].size() - requests_sent_now,
                     expect_in[DST_HOME_SNOOP].size() - snoops_sent_now, src_valid));
    end
    idle_cycles += (idle === 1'b1);

    // Flits from the bridge, each on a credit granted in an earlier cycle
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tx_valid[ch]) begin
        checks++;
        if (bridge_held[ch] == 0) begin
          fail($sformatf("channel %0d: bridge sent without a credit", ch));
        end else begin
          bridge_held[ch]--;
        end
      end
      if (tx_crd[ch]) begin
        bridge_held[ch]++;
      end
    end
    if (tx_valid[CH_REQ]) check_outbound(CH_REQ, ITEM_BITS'(tx_req_flit));
    if (tx_valid[CH_RSP]) check_outbound(CH_RSP, ITEM_BITS'(tx_rsp_flit));
    if (tx_valid[CH_DAT]) check_outbound(CH_DAT, ITEM_BITS'(tx_dat_flit));
    if (tx_valid[CH_SNP]) check_snoop(tx_snp_flit);

    // Inbound transfers to the units
    for (int d = 0; d < DST_TRACKER_DONE; d++) begin
      if (dst_valid[d] && dst_ready[d]) begin
        checks++;
        if (expect_in[d].size() == 0) begin
          fail($sformatf("destination %0d: unexpected item %h", d, inbound_item(d)));
        end else if (expect_in[d][0] != inbound_item(d)) begin
          fail($sformatf(
               "destination %0d: item %h, expected %h", d, inbound_item(d), expect_in[d][0]));
          void'(expect_in[d].pop_front());
        end else begin
          void'(expect_in[d].pop_front());
        end
      end
    end
    if (dst_valid[DST_TRACKER_DONE] && dst_ready[DST_TRACKER_DONE]) begin
      check_done(RQ_TRACKER, tracker_snoop_done);
    end
    if (dst_valid[DST_ENGINE_DONE] && dst_ready[DST_ENGINE_DONE]) begin
      check_done(RQ_ENGINE, engine_snoop_done);
    end

    // Error events of refused requests
    if (err.valid) begin
      checks++;
      if (expect_err.size() == 0) begin
        fail("error event with no refused request");
      end else begin
        if (int'(err.code) != expect_err[0].code || err.node != expect_err[0].node
            || err.addr != expect_err[0].addr) begin
          fail($sformatf(
               "error event code %0h node %0d, expected code %0h node %0d",
               err.code,
               err.node,
               expect_err[0].code,
               expect_err[0].node
               ));
        end
        void'(expect_err.pop_front());
      end
    end

    // Items taken from the internal requesters
    for (int s = 0; s < NUM_DRIVEN; s++) begin
      if (src_valid[s] && src_ready[s]) begin
        expect_out[s].push_back(source_flit(s));
        src_taken[s]   = 1'b1;
        wait_cycles[s] = 0;
      end else if (src_valid[s]) begin
        wait_cycles[s]++;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (snoop_valid[r] && snoop_ready[r]) begin
        snoops[r][snoop_req[r].id].live     = 1'b1;
        snoops[r][snoop_req[r].id].addr     = snoop_req[r].addr;
        snoops[r][snoop_req[r].id].opcode   = snoop_req[r].opcode;
        snoops[r][snoop_req[r].id].presence = snoop_req[r].presence;
        snoops[r][snoop_req[r].id].snooped  = '0;
        snoops[r][snoop_req[r].id].answered = '0;
        snoops[r][snoop_req[r].id].txn      = -1;
        snoops[r][snoop_req[r].id].states   = {NUM_CLUSTERS{MST_I}};
        snoops_live++;
        snoop_taken[r]            = 1'b1;
        wait_cycles[NUM_DRIVEN+r] = 0;
      end else if (snoop_valid[r]) begin
        wait_cycles[NUM_DRIVEN+r]++;
      end
    end
    // A snoop requester that takes no completions waits by its own choice
    if (ready_rate[DST_TRACKER_DONE] == 0) wait_cycles[NUM_DRIVEN+RQ_TRACKER] = 0;
    if (ready_rate[DST_ENGINE_DONE] == 0) wait_cycles[NUM_DRIVEN+RQ_ENGINE] = 0;
    for (int s = 0; s < NUM_DRIVEN + 2; s++) begin
      checks++;
      if (wait_cycles[s] > WAIT_LIMIT) begin
        fail($sformatf("requester %0d waited over %0d cycles", s, WAIT_LIMIT));
        wait_cycles[s] = 0;
      end
    end
  endtask

  // Send one flit of a channel, snoop answers first
  task automatic drive_channel(int ch); /*verilator no_inline_task*/
    send_t     entry;
    bit        from_answer;
    tsy_mreq_t request;
    rx_valid[ch] = 1'b0;
    if (in_reset || mesh_held[ch] == 0 || $urandom_range(1, 100) > send_rate[ch]) begin
      return;
    end
    if (ch == CH_REQ && requests_paused) begin
      return;
    end
    from_answer = (answer_q[ch].size() > 0) && (answer_q[ch][0].due <= cycle);
    if (!from_answer && send_q[ch].size() == 0) begin
      return;
    end
    entry = from_answer ? answer_q[ch].pop_front() : send_q[ch].pop_front();
    mesh_held[ch]--;
    rx_valid[ch] = 1'b1;
    case (ch)
      CH_REQ:  rx_req_flit = tsy_mreq_t'(entry.flit[REQ_BITS-1:0]);
      CH_RSP:  rx_rsp_flit = tsy_mrsp_t'(entry.flit[RSP_BITS-1:0]);
      CH_SNP:  rx_snp_flit = tsy_msnp_t'(entry.flit[SNP_BITS-1:0]);
      default: rx_dat_flit = tsy_mdat_t'(entry.flit[DAT_BITS-1:0]);
    endcase

    // Expected results of the flit, from the moment it is sent
    if (ch == CH_REQ && !from_answer) begin
      decide_request(entry);
    end
    if (from_answer) begin
      mark_answered(ch, entry.flit);
    end else if (entry.refused) begin
      expect_out[SRC_REFUSAL].push_back(entry.refusal);
      refusals++;
      if (entry.err_code != 0) begin
        request = tsy_mreq_t'(entry.flit[REQ_BITS-1:0]);
        expect_err.push_back('{code: entry.err_code, node: request.src, addr: request.addr});
      end
    end else begin
      expect_in[entry.dst].push_back(entry.item);
      if (entry.dst == DST_TRACKER_REQ) begin
        requests_sent_now++;
      end else if (entry.dst == DST_HOME_SNOOP) begin
        snoops_sent_now++;
      end
    end
  endtask

  function automatic void mark_answered(int ch, item_t flit);
    int        txn;
    int        cluster;
    tsy_mrsp_t rsp;
    tsy_mdat_t dat;
    rsp = tsy_mrsp_t'(flit[RSP_BITS-1:0]);
    dat = tsy_mdat_t'(flit[DAT_BITS-1:0]);
    if (ch == CH_RSP) begin
      txn     = int'(rsp.txn);
      cluster = int'(rsp.src);
    end else begin
      txn     = int'(dat.txn);
      cluster = int'(dat.src);
    end
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 256; i++) begin
        if (snoops[r][i].live && snoops[r][i].txn == txn && snoops[r][i].snooped[cluster]
            && !snoops[r][i].answered[cluster]) begin
          snoops[r][i].answered[cluster] = 1'b1;
        end
      end
    end
  endfunction

  // New inputs after the edge
  task automatic drive(); /*verilator no_inline_task*/
    requests_sent_now = 0;
    snoops_sent_now   = 0;

    // Credits the mesh grants to the bridge, never more than 15 outstanding
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tx_crd[ch] = 1'b0;
      if (!in_reset && bridge_held[ch] < MESH_CREDITS && $urandom_range(
              1, 100
          ) <= crd_rate[ch]) begin
        tx_crd[ch] = 1'b1;
      end
    end

    // Mesh agents
    if (generate_on && requests_on && $urandom_range(
            1, 100
        ) <= req_rate && send_q[CH_REQ].size() < 4) begin
      make_cluster_request();
    end
    if (generate_on && $urandom_range(1, 100) <= req_rate) begin
      make_other_traffic();
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      drive_channel(ch);
    end
    drive_stray(CH_RSP);
    drive_stray(CH_DAT);

    // Items taken at the edge leave, and requesters keep theirs through a reset
    src_valid   = src_valid & ~src_taken;
    snoop_valid = snoop_valid & ~snoop_taken;
    src_taken   = '0;
    snoop_taken = '0;
    for (int s = 0; s < NUM_DRIVEN; s++) begin
      if (!src_valid[s] && generate_on && $urandom_range(1, 100) <= src_rate) begin
        new_source_item(s);
        src_valid[s] = 1'b1;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (!snoop_valid[r] && generate_on && $urandom_range(1, 100) <= snoop_rate) begin
        snoop_valid[r] = new_snoop(r);
      end
    end

    for (int d = 0; d < NUM_DST; d++) begin
      dst_ready[d] = ($urandom_range(1, 100) <= ready_rate[d]);
    end
  endtask

  task automatic step(); /*verilator no_inline_task*/
    @(negedge clk);
    sample ();
    @(posedge clk);
    #1;
    cycle++;
    if (rst_n) begin
      since_reset++;
    end
    drive();
  endtask

  // Reset in the middle of traffic, the requesters keep offering
  task automatic reset_now(int unsigned cycles); /*verilator no_inline_task*/
    rst_n    = 1'b0;
    in_reset = 1'b1;
    clear_model();
    repeat (cycles) step();
    rst_n       = 1'b1;
    in_reset    = 1'b0;
    since_reset = 0;
  endtask

  // ===========================================================================
  // Knobs
  // ===========================================================================

  // A slow run caps every credit and ready rate
  task automatic randomize_rates(int unsigned ready_min, int unsigned credit_min); /*verilator no_inline_task*/
    for (int ch = 0; ch < NUM_CH; ch++) begin
      crd_rate[ch]  = $urandom_range(credit_min, slow ? 30 : 100);
      send_rate[ch] = $urandom_range(30, 100);
    end
    for (int d = 0; d < NUM_DST; d++) begin
      ready_rate[d] = $urandom_range(ready_min, slow ? 40 : 100);
    end
    // Answer sinks may be slow but never stop, because their flits share the
    // channel credits with the snoop answers.
    for (int d = DST_TRACKER_ACK; d < NUM_DST; d++) begin
      ready_rate[d] = $urandom_range(2, slow ? 40 : 100);
    end
    src_rate   = $urandom_range(10, 60);
    snoop_rate = $urandom_range(10, 60);
    req_rate   = $urandom_range(10, 60);
  endtask

  function automatic int unsigned outstanding();
    int unsigned total = 0;
    for (int s = 0; s < NUM_SRC; s++) total += expect_out[s].size();
    for (int d = 0; d < NUM_DST; d++) total += expect_in[d].size();
    for (int ch = 0; ch < NUM_CH; ch++) total += send_q[ch].size() + answer_q[ch].size();
    return total + expect_err.size() + snoops_live + $countones(
        src_valid
    ) + $countones(
        snoop_valid
    );
  endfunction

  // Lets every cluster request already sent come out before the checks change
  task automatic drain_requests(); /*verilator no_inline_task*/
    requests_on = 1'b0;
    for (
        int unsigned i = 0;
        i < DRAIN_LIMIT
         && (send_q[CH_REQ].size() + expect_in[DST_TRACKER_REQ].size()
             + expect_out[SRC_REFUSAL].size() != 0);
        i++
    ) begin
      step();
    end
    repeat (4) step();
    requests_on = 1'b1;
  endtask

  // Stops sending requests and lets those already sent come out, so that the
  // join and quiesce inputs can change while none is on its way
  task automatic settle_requests(); /*verilator no_inline_task*/
    requests_paused = 1'b1;
    for (
        int unsigned i = 0;
        i < DRAIN_LIMIT
         && (expect_in[DST_TRACKER_REQ].size() + expect_out[SRC_REFUSAL].size() != 0);
        i++
    ) begin
      step();
    end
    repeat (4) step();
  endtask

  task automatic run_phase(int unsigned cycles, int unsigned ready_min, int unsigned credit_min); /*verilator no_inline_task*/
    randomize_rates(ready_min, credit_min);
    repeat (cycles) step();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned stall_done;
  int unsigned resets;
  int unsigned phase_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("resets=%d", resets)) resets = 1;
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 1000;
    slow = $test$plusargs("slow");
    void'($urandom(seed));

    checks             = 0;
    errors             = 0;
    cycle              = 0;
    since_reset        = 0;
    completions        = 0;
    engine_completions = 0;
    data_completions   = 0;
    refusals           = 0;
    stray_rate         = 0;
    strays_sent        = 0;
    strays_busy        = 0;
    idle_cycles        = 0;
    requests_paused    = 1'b0;
    quiesce_age        = 0;
    held_back          = 0;
    generate_on        = 1'b0;
    requests_on        = 1'b1;
    in_reset           = 1'b1;
    rst_n              = 1'b0;

    // Configuration of this run
    socket_id          = SOCKET_W'($urandom_range(0, NUM_SOCKETS - 1));
    plane_id           = PLANE_W'($urandom_range(0, NUM_PLANES - 1));
    home_node          = NODE_ID_W'($urandom_range(NUM_CLUSTERS, 63));
    bridge_node        = NODE_ID_W'($urandom_range(64, 127));
    home_lsb           = HOME_LSB_BITS'($urandom_range(12, 49));
    join_ack           = 1'b0;
    quiesce_req        = 1'b0;
    $display("socket %0d plane %0d home node %0d bridge node %0d home lsb %0d", socket_id,
             plane_id, home_node, bridge_node, home_lsb);

    src_valid   = '0;
    snoop_valid = '0;
    src_taken   = '0;
    snoop_taken = '0;
    dst_ready   = '0;
    rx_req_flit = '0;
    rx_rsp_flit = '0;
    rx_snp_flit = '0;
    rx_dat_flit = '0;
    for (int s = 0; s < NUM_DRIVEN + 2; s++) wait_cycles[s] = 0;
    for (int s = 0; s < NUM_DRIVEN; s++) new_source_item(s);
    for (int r = 0; r < 2; r++) snoop_req[r] = '0;
    clear_model();
    randomize_rates(20, 20);

    // Requesters offer during reset and in the first cycle after it
    generate_on = 1'b1;
    reset_now($urandom_range(2, 5));

    // Before the domain join every cluster request is refused
    run_phase(phase_cycles, 20, 20);
    drain_requests();
    join_ack = 1'b1;

    // Answers that match no snoop: none in the bridge, then strays beside
    // the answers of live snoops
    if (test == "unmatched") begin
      run_phase(phase_cycles / 2, 20, 20);
      idle_strays();
      run_phase(phase_cycles, 20, 20);
      stray_rate = 30;
      for (int p = 0; p < 3; p++) begin
        run_phase(phase_cycles, 0, 5);
      end
      stray_rate = 0;
      checks++;
      if (strays_busy == 0) begin
        fail("no stray answer reached a snoop slot in use");
      end
      $display("stray answers %0d, %0d of them to a snoop slot in use", strays_sent, strays_busy);
    end

    // Random traffic with backpressure
    for (int p = 0; p < 3; p++) begin
      run_phase(phase_cycles, 0, 5);
    end

    // Quiesce: the request credits are held back, so requests wait in the
    // mesh, and a read that arrives on an earlier credit is retried
    drain_requests();
    quiesce_req = 1'b1;
    run_phase(phase_cycles, 20, 20);
    settle_requests();
    checks++;
    if (held_back == 0) begin
      fail("no request waited for a credit while quiesced");
    end
    quiesce_req     = 1'b0;
    requests_paused = 1'b0;
    $display("quiesce: %0d cycles with requests waiting for a credit", held_back);

    // Credit starvation on every transmit channel
    randomize_rates(20, 20);
    for (int ch = 0; ch < NUM_CH; ch++) crd_rate[ch] = 0;
    repeat (phase_cycles / 2) step();

    // The request sinks stall, and snoop answers still get through
    randomize_rates(20, 50);
    ready_rate[DST_TRACKER_REQ] = 0;
    ready_rate[DST_HOME_SNOOP] = 0;
    ready_rate[DST_TRACKER_DONE] = 100;
    ready_rate[DST_ENGINE_DONE] = 100;
    stall_done = completions;
    repeat (phase_cycles / 2) step();
    checks++;
    if (completions - stall_done < 4) begin
      fail($sformatf(
           "only %0d snoop completions while the request sinks stalled", completions - stall_done));
    end

    // The tracker leaves its completions waiting, and the engine's snoops go on
    ready_rate[DST_TRACKER_DONE] = 0;
    repeat (phase_cycles / 4) step();
    stall_done = engine_completions;
    repeat (phase_cycles / 2) step();
    checks++;
    if (engine_completions - stall_done < 4) begin
      fail($sformatf(
           "only %0d engine snoop completions while the tracker held its own",
           engine_completions - stall_done
           ));
    end

    // Reset in mid-traffic, then more traffic
    for (int unsigned r = 0; r < resets; r++) begin
      run_phase(phase_cycles / 2 + $urandom_range(0, 100), 0, 10);
      reset_now($urandom_range(1, 4));
    end
    run_phase(phase_cycles, 10, 10);

    // Drain with every consumer ready
    generate_on = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      crd_rate[ch]  = 100;
      send_rate[ch] = 100;
    end
    for (int d = 0; d < NUM_DST; d++) ready_rate[d] = 100;
    for (int unsigned i = 0; i < DRAIN_LIMIT && outstanding() != 0; i++) begin
      step();
    end
    repeat (20) step();
    checks++;
    if (outstanding() != 0) begin
      fail($sformatf("drain: %0d items never completed", outstanding()));
      for (int s = 0; s < NUM_SRC; s++) begin
        if (expect_out[s].size() != 0) $display("  source %0d: %0d left", s, expect_out[s].size());
      end
      for (int d = 0; d < NUM_DST; d++) begin
        if (expect_in[d].size() != 0)
          $display("  destination %0d: %0d left", d, expect_in[d].size());
      end
      $display("  snoops live %0d, errors expected %0d", snoops_live, expect_err.size());
    end

    // Every credit back with the mesh at rest
    for (int ch = 0; ch < NUM_CH; ch++) begin
      checks++;
      if (mesh_held[ch] != MESH_CREDITS) begin
        fail($sformatf("channel %0d: mesh holds %0d credits at rest", ch, mesh_held[ch]));
      end
    end

    $display("snoop completions %0d (with data %0d), refusals %0d, idle cycles %0d", completions,
             data_completions, refusals, idle_cycles);
    checks++;
    if (completions == 0 || data_completions == 0 || refusals == 0 || idle_cycles == 0) begin
      fail("traffic did not reach every case");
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

  // ===========================================================================
  // Handshake assertions on the internal outputs
  // ===========================================================================

  for (genvar d = 0; d < NUM_DST; d++) begin : g_output_held
    a_output_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dst_valid[d] && !dst_ready[d] |=> dst_valid[d])
    else $error("destination %0d dropped valid before it was taken", d);
  end

  a_tracker_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dst_valid[DST_TRACKER_REQ] && !dst_ready[DST_TRACKER_REQ]
                   |=> $stable(
      tracker_req
  ))
  else $error("tracker request changed before it was taken");

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dst_valid[DST_TRACKER_DONE] && !dst_ready[DST_TRACKER_DONE]
                   |=> $stable(
      tracker_snoop_done
  ))
  else $error("snoop completion changed before it was taken");

  a_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid[CH_DAT] |-> !$isunknown(
      tx_dat_flit
  ))
  else $error("data flit unknown");

endmodule
