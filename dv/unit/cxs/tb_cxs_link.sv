// =============================================================================
// tb_cxs_link.sv : two CXS ports back to back through a link model
// =============================================================================

module tb_cxs_link;
  import tsy_pkg::*;

  localparam int unsigned DELAY_DEPTH = 16;
  localparam int unsigned GROUP_W = 2 + FLIT_W + CXS_DATACHK_W + CXS_CNTL_W + CXS_CNTLCHK_W + 2;
  localparam int unsigned DEACT_CYCLES = 300;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned STATE_TIMEOUT = 2000;
  localparam int unsigned DOWN_CYCLES = 80;

  // ===========================================================================
  // Clock, resets and software controls
  // ===========================================================================

  logic clk;
  logic rst_n[2];
  logic link_en[2];
  logic active_req[2];
  logic deact_hint[2];
  logic [DEACT_TIMEOUT_W-1:0] deact_timeout[2];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Port signals, one element a side
  // ===========================================================================

  tsy_cxs_state_e tx_state[2];
  tsy_cxs_state_e rx_state[2];
  wire [1:0] tx_hint_seen;
  wire [1:0] halt;
  tsy_link_err_t err[2];

  logic [1:0] snd_valid;
  wire [1:0] snd_ready;
  logic [1:0][FLIT_W-1:0] snd_data;
  tsy_cxs_cntl_t [1:0] snd_cntl;

  wire [1:0] dlv_valid;
  wire [1:0][FLIT_W-1:0] dlv_data;
  tsy_cxs_cntl_t dlv_cntl[2];
  wire [1:0][CHUNKS_PER_FLIT-1:0] dlv_chunk_perr;
  wire [1:0] dlv_cntl_perr;
  logic [1:0] slot_free;

  // Transmitter pins
  wire [1:0] tx_valid;
  wire [1:0] tx_validchk;
  wire [1:0][FLIT_W-1:0] tx_data;
  wire [1:0][CXS_DATACHK_W-1:0] tx_datachk;
  wire [1:0][CXS_CNTL_W-1:0] tx_cntl;
  wire [1:0][CXS_CNTLCHK_W-1:0] tx_cntlchk;
  logic [1:0] tx_crdgnt;
  logic [1:0] tx_crdgntchk;
  wire [1:0] tx_crdrtn;
  wire [1:0] tx_crdrtnchk;
  wire [1:0] tx_req;
  wire [1:0] tx_reqchk;
  logic [1:0] tx_ack;
  logic [1:0] tx_ackchk;
  logic [1:0] tx_hint;

  // Receiver pins
  logic [1:0] rx_valid;
  logic [1:0] rx_validchk;
  logic [1:0][FLIT_W-1:0] rx_data;
  logic [1:0][CXS_DATACHK_W-1:0] rx_datachk;
  logic [1:0][CXS_CNTL_W-1:0] rx_cntl;
  logic [1:0][CXS_CNTLCHK_W-1:0] rx_cntlchk;
  wire [1:0] rx_crdgnt;
  wire [1:0] rx_crdgntchk;
  logic [1:0] rx_crdrtn;
  logic [1:0] rx_crdrtnchk;
  logic [1:0] rx_req;
  logic [1:0] rx_reqchk;
  wire [1:0] rx_ack;
  wire [1:0] rx_ackchk;
  wire [1:0] rx_hint;

  for (genvar s = 0; s < 2; s++) begin : g_port
    tsy_cxs_port dut (
        .clk_i                (clk),
        .rst_ni               (rst_n[s]),
        .link_en_i            (link_en[s]),
        .tx_active_req_i      (active_req[s]),
        .rx_deact_hint_i      (deact_hint[s]),
        .deact_timeout_i      (deact_timeout[s]),
        .tx_state_o           (tx_state[s]),
        .rx_state_o           (rx_state[s]),
        .tx_deact_hint_o      (tx_hint_seen[s]),
        .halt_o               (halt[s]),
        .err_o                (err[s]),
        .tx_flit_valid_i      (snd_valid[s]),
        .tx_flit_ready_o      (snd_ready[s]),
        .tx_flit_data_i       (snd_data[s]),
        .tx_flit_cntl_i       (snd_cntl[s]),
        .rx_flit_valid_o      (dlv_valid[s]),
        .rx_flit_data_o       (dlv_data[s]),
        .rx_flit_cntl_o       (dlv_cntl[s]),
        .rx_flit_chunk_perr_o (dlv_chunk_perr[s]),
        .rx_flit_cntl_perr_o  (dlv_cntl_perr[s]),
        .rx_slot_free_i       (slot_free[s]),
        .cxs_tx_valid_o       (tx_valid[s]),
        .cxs_tx_validchk_o    (tx_validchk[s]),
        .cxs_tx_data_o        (tx_data[s]),
        .cxs_tx_datachk_o     (tx_datachk[s]),
        .cxs_tx_cntl_o        (tx_cntl[s]),
        .cxs_tx_cntlchk_o     (tx_cntlchk[s]),
        .cxs_tx_crdgnt_i      (tx_crdgnt[s]),
        .cxs_tx_crdgntchk_i   (tx_crdgntchk[s]),
        .cxs_tx_crdrtn_o      (tx_crdrtn[s]),
        .cxs_tx_crdrtnchk_o   (tx_crdrtnchk[s]),
        .cxs_tx_activereq_o   (tx_req[s]),
        .cxs_tx_activereqchk_o(tx_reqchk[s]),
        .cxs_tx_activeack_i   (tx_ack[s]),
        .cxs_tx_activeackchk_i(tx_ackchk[s]),
        .cxs_tx_deacthint_i   (tx_hint[s]),
        .cxs_rx_valid_i       (rx_valid[s]),
        .cxs_rx_validchk_i    (rx_validchk[s]),
        .cxs_rx_data_i        (rx_data[s]),
        .cxs_rx_datachk_i     (rx_datachk[s]),
        .cxs_rx_cntl_i        (rx_cntl[s]),
        .cxs_rx_cntlchk_i     (rx_cntlchk[s]),
        .cxs_rx_crdgnt_o      (rx_crdgnt[s]),
        .cxs_rx_crdgntchk_o   (rx_crdgntchk[s]),
        .cxs_rx_crdrtn_i      (rx_crdrtn[s]),
        .cxs_rx_crdrtnchk_i   (rx_crdrtnchk[s]),
        .cxs_rx_activereq_i   (rx_req[s]),
        .cxs_rx_activereqchk_i(rx_reqchk[s]),
        .cxs_rx_activeack_o   (rx_ack[s]),
        .cxs_rx_activeackchk_o(rx_ackchk[s]),
        .cxs_rx_deacthint_o   (rx_hint[s])
    );
  end

  // ===========================================================================
  // Link model
  // ===========================================================================

  // Latencies per direction (direction d runs from side d to side 1-d)
  int unsigned lat_data[2];
  int unsigned lat_grant[2];
  int unsigned lat_ack[2];
  int unsigned lat_hint[2];
  int unsigned lat_req[2];
  int unsigned lat_reqchk[2];

  // Faults driven by the scenarios
  logic [1:0] cut_crdrtn;
  logic [1:0] stuck_ack;
  logic [1:0] flip_grantchk;
  logic [1:0] flip_ackchk;
  logic [1:0] flip_crdrtnchk;
  logic [1:0] flip_validchk;
  logic [1:0] flip_reqchk;
  logic [1:0] arm_data;
  logic [1:0][FLIT_W-1:0] arm_data_mask;
  logic [1:0][CXS_DATACHK_W-1:0] arm_datachk_mask;
  logic [1:0][CXS_CNTLCHK_W-1:0] arm_cntlchk_mask;

  wire [1:0][GROUP_W-1:0] group_out;
  wire [1:0] grant_out;
  wire [1:0] grantchk_out;
  wire [1:0] ack_out;
  wire [1:0] ackchk_out;
  wire [1:0] hint_out;
  wire [1:0] req_out;
  wire [1:0] reqchk_out;
  wire [1:0] req_stable;
  wire [1:0] reqchk_stable;
  wire [1:0] unused_stable;

  for (genvar d = 0; d < 2; d++) begin : g_dir
    localparam int unsigned R = 1 - d;

    logic                     valid_w;
    logic                     validchk_w;
    logic [       FLIT_W-1:0] data_w;
    logic [CXS_DATACHK_W-1:0] datachk_w;
    logic [   CXS_CNTL_W-1:0] cntl_w;
    logic [CXS_CNTLCHK_W-1:0] cntlchk_w;
    logic                     crdrtn_w;
    logic                     crdrtnchk_w;

    // VALID, DATA, CNTL and CRDRTN share one latency
    tb_cxs_delay #(
        .WIDTH(GROUP_W),
        .DEPTH(DELAY_DEPTH)
    ) u_group (
        .clk_i(clk),
        .delay_i(lat_data[d]),
        .in_i({
          tx_valid[d],
          tx_validchk[d],
          tx_data[d],
          tx_datachk[d],
          tx_cntl[d],
          tx_cntlchk[d],
          tx_crdrtn[d],
          tx_crdrtnchk[d]
        }),
        .out_o(group_out[d]),
        .stable_o()
    );

    assign {valid_w, validchk_w, data_w, datachk_w, cntl_w, cntlchk_w, crdrtn_w, crdrtnchk_w} = group_out[d];

    always_comb begin
      rx_valid[R]     = valid_w;
      rx_validchk[R]  = validchk_w ^ (flip_validchk[d] && !valid_w);
      rx_data[R]      = data_w;
      rx_datachk[R]   = datachk_w;
      rx_cntl[R]      = cntl_w;
      rx_cntlchk[R]   = cntlchk_w;
      rx_crdrtn[R]    = crdrtn_w && !cut_crdrtn[d];
      rx_crdrtnchk[R] = (cut_crdrtn[d] ? 1'b1 : crdrtnchk_w) ^ flip_crdrtnchk[d];
      if (arm_data[d] && valid_w) begin
        rx_data[R]    = data_w ^ arm_data_mask[d];
        rx_datachk[R] = datachk_w ^ arm_datachk_mask[d];
        rx_cntlchk[R] = cntlchk_w ^ arm_cntlchk_mask[d];
      end
    end

    // Grants, ACK and the hint run back from side R to side d
    tb_cxs_delay #(
        .WIDTH(2),
        .DEPTH(DELAY_DEPTH)
    ) u_grant (
        .clk_i   (clk),
        .delay_i (lat_grant[d]),
        .in_i    ({rx_crdgnt[R], rx_crdgntchk[R]}),
        .out_o   ({grant_out[d], grantchk_out[d]}),
        .stable_o()
    );

    tb_cxs_delay #(
        .WIDTH(2),
        .DEPTH(DELAY_DEPTH)
    ) u_ack (
        .clk_i   (clk),
        .delay_i (lat_ack[d]),
        .in_i    ({rx_ack[R], rx_ackchk[R]}),
        .out_o   ({ack_out[d], ackchk_out[d]}),
        .stable_o()
    );

    tb_cxs_delay #(
        .WIDTH(1),
        .DEPTH(DELAY_DEPTH)
    ) u_hint (
        .clk_i   (clk),
        .delay_i (lat_hint[d]),
        .in_i    (rx_hint[R]),
        .out_o   (hint_out[d]),
        .stable_o(unused_stable[d])
    );

    always_comb begin
      tx_crdgnt[d]    = grant_out[d];
      tx_crdgntchk[d] = grantchk_out[d] ^ flip_grantchk[d];
      tx_ack[d]       = stuck_ack[d] ? 1'b1 : ack_out[d];
      tx_ackchk[d]    = (stuck_ack[d] ? 1'b0 : ackchk_out[d]) ^ flip_ackchk[d];
      tx_hint[d]      = hint_out[d];
    end

    // REQ and REQCHK are asynchronous: each bit has its own latency, changed only while quiet
    tb_cxs_delay #(
        .WIDTH(1),
        .DEPTH(DELAY_DEPTH)
    ) u_req (
        .clk_i   (clk),
        .delay_i (lat_req[d]),
        .in_i    (tx_req[d]),
        .out_o   (req_out[d]),
        .stable_o(req_stable[d])
    );

    tb_cxs_delay #(
        .WIDTH(1),
        .DEPTH(DELAY_DEPTH)
    ) u_reqchk (
        .clk_i   (clk),
        .delay_i (lat_reqchk[d]),
        .in_i    (tx_reqchk[d] ^ flip_reqchk[d]),
        .out_o   (reqchk_out[d]),
        .stable_o(reqchk_stable[d])
    );

    assign rx_req[R]    = req_out[d];
    assign rx_reqchk[R] = reqchk_out[d];
  end

  // A VALIDCHK fault waits for a cycle without a flit, then disarms. The
  // receiver hands it on as an empty flit with a control error.
  int unsigned markers_flipped[2];
  int unsigned markers_seen   [2];

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (flip_validchk[d] && !rx_valid[1-d]) begin
        flip_validchk[d] <= 1'b0;
        if (link_en[1-d] && !halt[1-d]) markers_flipped[1-d] <= markers_flipped[1-d] + 1;
      end
    end
  end

  wire [1:0] dlv_marker;

  for (genvar s = 0; s < 2; s++) begin : g_marker
    assign dlv_marker[s] = dlv_valid[s] && dlv_cntl_perr[s] && (dlv_cntl[s] == '0)
                         && (dlv_chunk_perr[s] == '0) && (markers_flipped[s] != markers_seen[s]);
  end

  // Synchronizer jitter: a new REQ latency, and a skew of up to one cycle for REQCHK
  logic jitter_en;

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (jitter_en && req_stable[d] && reqchk_stable[d] && ($urandom_range(0, 15) == 0)) begin
        int unsigned base;
        base = $urandom_range(0, 6);
        lat_req[d]    <= base;
        lat_reqchk[d] <= base + $urandom_range(0, (base > 0) ? 2 : 1) - ((base > 0) ? 1 : 0);
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    tsy_cxs_cntl_t     cntl;
  } flit_t;

  typedef struct packed {
    logic [FLIT_W-1:0]          data_mask;
    logic [CHUNKS_PER_FLIT-1:0] chunk_perr;
    logic                       cntl_perr;
  } fault_t;

  flit_t             expect_q0  [$];
  flit_t             expect_q1  [$];
  fault_t            fault_map  [2] [int unsigned];
  int unsigned       seq        [2];
  int unsigned       delivered  [2];
  int unsigned       checks;
  int unsigned       errors;
  int unsigned       cycle;
  logic              sender_en;
  int unsigned       send_rate;
  int unsigned       drain_rate;
  int unsigned       landing    [2];
  logic              ack_last   [2];
  logic        [1:0] flush;

  task automatic fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  function automatic tsy_cxs_cntl_t random_cntl();
    tsy_cxs_cntl_t c;
    int unsigned   starts;
    int unsigned   ends;
    c      = '0;
    starts = $urandom_range(0, 2);
    ends   = $urandom_range(0, 2);
    if (starts == 2) begin
      c.start      = 2'b11;
      c.start0_ptr = 2'($urandom_range(0, 2));
      c.start1_ptr = 2'($urandom_range(int'(c.start0_ptr) + 1, 3));
    end else if (starts == 1) begin
      c.start      = 2'b01;
      c.start0_ptr = 2'($urandom_range(0, 3));
    end
    if (ends == 2) begin
      c.end_     = 2'b11;
      c.end0_ptr = 4'($urandom_range(0, 14));
      c.end1_ptr = 4'($urandom_range(int'(c.end0_ptr) + 1, 15));
    end else if (ends == 1) begin
      c.end_     = 2'b01;
      c.end0_ptr = 4'($urandom_range(0, 15));
    end
    c.end_error = c.end_ & 2'($urandom_range(0, 3)) & {2{$urandom_range(0, 7) == 0}};
    return c;
  endfunction

  function automatic logic [FLIT_W-1:0] random_data(int unsigned dir, int unsigned number);
    logic [FLIT_W-1:0] d;
    for (int w = 0; w < FLIT_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    d[31:0]  = number;
    d[39:32] = 8'(dir);
    return d;
  endfunction

  // Senders: a flit stays offered until the port takes it
  for (genvar s = 0; s < 2; s++) begin : g_sender
    // The packer sits in a reset domain of its own here, so flits are offered across a port reset
    always @(posedge clk) begin
      begin
        if (snd_valid[s] && snd_ready[s]) begin
          if (s == 0) expect_q0.push_back({snd_data[s], snd_cntl[s]});
          else expect_q1.push_back({snd_data[s], snd_cntl[s]});
        end
        if ((!snd_valid[s] || snd_ready[s]) && sender_en && ($urandom_range(
                0, 99
            ) < send_rate)) begin
          snd_valid[s] <= 1'b1;
          snd_data[s]  <= random_data(s, seq[s]);
          snd_cntl[s]  <= random_cntl();
          seq[s]       <= seq[s] + 1;
        end else if (snd_valid[s] && snd_ready[s]) begin
          snd_valid[s] <= 1'b0;
        end
      end
    end
  end

  // Landing buffers: drain at a random rate, never hold more flits than the
  // credit count, and an empty flit only in the slot above it
  for (genvar s = 0; s < 2; s++) begin : g_landing
    bit kinds[$];

    always @(posedge clk or negedge rst_n[s]) begin
      if (!rst_n[s]) begin
        landing[s]   <= 0;
        slot_free[s] <= 1'b0;
        ack_last[s]  <= 1'b0;
        kinds.delete();
      end else begin
        int unsigned next;
        int unsigned empty;
        next = landing[s] + (dlv_valid[s] ? 1 : 0);
        if (dlv_valid[s]) kinds.push_back(dlv_marker[s]);
        // A slot pulse seen at this edge releases one flit
        if (slot_free[s]) begin
          next--;
          void'(kinds.pop_front());
        end
        slot_free[s] <= 1'b0;
        if (next != 0 && $urandom_range(0, 99) < drain_rate) begin
          slot_free[s] <= 1'b1;
        end
        empty = 0;
        foreach (kinds[i]) empty += kinds[i];
        if (next - empty > CXS_MAX_CREDIT || next > CXS_MAX_CREDIT + 1)
          fail($sformatf("side %0d landing buffer holds %0d flits, %0d of them empty", s, next,
                         empty));
        if (rx_ack[s] && !ack_last[s] && landing[s] != 0) begin
          fail($sformatf("side %0d raised ACK with %0d flits in the landing buffer", s, landing[s]
               ));
        end
        ack_last[s] <= rx_ack[s];
        landing[s]  <= next;
      end
    end
  end

  // Deliveries against the sent order, with injected faults applied
  for (genvar s = 0; s < 2; s++) begin : g_check
    localparam int unsigned D = 1 - s;

    always @(posedge clk) begin
      if (flush[D]) begin
        if (D == 0) expect_q0.delete();
        else expect_q1.delete();
        fault_map[D].delete();
      end else if (rst_n[s] && dlv_marker[s]) begin
        markers_seen[s] <= markers_seen[s] + 1;
        checks++;
      end else if (rst_n[s] && dlv_valid[s]) begin
        flit_t       want;
        fault_t      fault;
        int unsigned number;
        logic        empty;
        empty = (D == 0) ? (expect_q0.size() == 0) : (expect_q1.size() == 0);
        if (empty) begin
          fail($sformatf("side %0d delivered a flit nobody sent: %h", s, dlv_data[s][39:0]));
        end else begin
          want   = (D == 0) ? expect_q0.pop_front() : expect_q1.pop_front();
          number = want.data[31:0];
          fault  = '0;
          if (fault_map[D].exists(number)) begin
            fault = fault_map[D][number];
            fault_map[D].delete(number);
          end
          if (dlv_data[s] !== (want.data ^ fault.data_mask)) begin
            fail($sformatf(
                 "side %0d flit %0d data: seen %h, expected %h",
                 s,
                 number,
                 dlv_data[s][63:0],
                 want.data[63:0]
                 ));
          end
          if (dlv_cntl[s] !== want.cntl) begin
            fail($sformatf(
                 "side %0d flit %0d cntl: seen %h, expected %h", s, number, dlv_cntl[s], want.cntl
                 ));
          end
          if (dlv_chunk_perr[s] !== fault.chunk_perr) begin
            fail($sformatf(
                 "side %0d flit %0d chunk parity flags: seen %b, expected %b",
                 s,
                 number,
                 dlv_chunk_perr[s],
                 fault.chunk_perr
                 ));
          end
          if (dlv_cntl_perr[s] !== fault.cntl_perr) begin
            fail($sformatf(
                 "side %0d flit %0d cntl parity flag: seen %b, expected %b",
                 s,
                 number,
                 dlv_cntl_perr[s],
                 fault.cntl_perr
                 ));
          end
          delivered[s] <= delivered[s] + 1;
          checks++;
        end
      end
    end
  end

  // Data faults are recorded against the flit they hit, at the edge the receiver samples it
  for (genvar d = 0; d < 2; d++) begin : g_fault_log
    always @(posedge clk) begin
      if (arm_data[d] && rx_valid[1-d]) begin
        fault_t      fault;
        int unsigned number;
        number          = g_dir[d].data_w[31:0];
        fault.data_mask = arm_data_mask[d];
        fault.cntl_perr = (arm_cntlchk_mask[d] != '0);
        for (int c = 0; c < CHUNKS_PER_FLIT; c++) begin
          fault.chunk_perr[c] = 1'b0;
          for (int b = 0; b < 16; b++) begin
            if (^{arm_data_mask[d][(c*16+b)*8+:8], arm_datachk_mask[d][c*16+b]}) begin
              fault.chunk_perr[c] = 1'b1;
            end
          end
        end
        fault_map[d][number] = fault;
        arm_data[d] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Protocol monitors and error bookkeeping
  // ===========================================================================

  // Error kinds by index, with the count each carries in one cycle
  localparam int ERR_KINDS = 10;
  localparam int ERR_DEACT_TIMEOUT = 0;
  localparam int ERR_OUT_OF_SEQ = 1;
  localparam int ERR_CTRL_PARITY = 2;
  localparam int ERR_CNTL_PARITY = 3;
  localparam int ERR_DATA_PARITY = 4;
  localparam int ERR_HDR_PARITY = 5;
  localparam int ERR_END_ERROR = 6;
  localparam int ERR_ECC_CORRECTED = 7;
  localparam int ERR_ECC_UNCORRECTED = 8;

  function automatic int kind_count(tsy_link_err_t events, int kind);
    case (kind)
      ERR_DEACT_TIMEOUT:   return int'(events.deact_timeout);
      ERR_OUT_OF_SEQ:      return int'(events.out_of_sequence);
      ERR_CTRL_PARITY:     return int'(events.ctrl_parity);
      ERR_CNTL_PARITY:     return int'(events.cntl_parity);
      ERR_DATA_PARITY:     return int'(events.data_parity);
      ERR_HDR_PARITY:      return int'(events.hdr_parity);
      ERR_END_ERROR:       return int'(events.end_error);
      ERR_ECC_CORRECTED:   return int'(events.ecc_corrected);
      ERR_ECC_UNCORRECTED: return int'(events.ecc_uncorrected);
      default:             return int'(events.ecc_line_uncorrected);
    endcase
  endfunction

  logic          [1:0] monitor_en;
  int                  mon_credits    [2];
  int                  mon_outstanding[2];
  int unsigned         mon_race       [2];
  int unsigned         mon_checks     [2];
  int unsigned         mon_errors     [2];
  tsy_link_err_t       err_allowed    [2];
  int unsigned         err_count      [2] [ERR_KINDS];

  for (genvar d = 0; d < 2; d++) begin : g_monitor
    tb_cxs_monitor #(
        .NAME(d == 0 ? "A to B" : "B to A")
    ) u_monitor (
        .clk_i           (clk),
        .enable_i        (monitor_en[d]),
        .tx_state_i      (tx_state[d]),
        .tx_valid_i      (tx_valid[d]),
        .tx_crdrtn_i     (tx_crdrtn[d]),
        .tx_req_i        (tx_req[d]),
        .tx_ack_i        (tx_ack[d]),
        .tx_grant_i      (tx_crdgnt[d]),
        .rx_state_i      (rx_state[1-d]),
        .rx_valid_i      (rx_valid[1-d]),
        .rx_crdrtn_i     (rx_crdrtn[1-d]),
        .rx_ack_i        (rx_ack[1-d]),
        .rx_grant_i      (rx_crdgnt[1-d]),
        .tx_credits_o    (mon_credits[d]),
        .rx_outstanding_o(mon_outstanding[d]),
        .race_grants_o   (mon_race[d]),
        .checks_o        (mon_checks[d]),
        .errors_o        (mon_errors[d])
    );
  end

  for (genvar s = 0; s < 2; s++) begin : g_errors
    always @(posedge clk) begin
      if (rst_n[s]) begin
        for (int k = 0; k < ERR_KINDS; k++) begin
          if (kind_count(err[s], k) != 0) begin
            err_count[s][k] = err_count[s][k] + kind_count(err[s], k);
            if (kind_count(err_allowed[s], k) == 0) begin
              fail($sformatf("side %0d unexpected error event, kind %0d of %b", s, k, err[s]));
            end
          end
        end
      end
    end
  end

  // The halt rises with a sequence or time-out event, which is reported a
  // cycle after the port acts on it, and holds until the enable is cleared
  for (genvar s = 0; s < 2; s++) begin : g_halt
    logic enable_q;
    logic halt_q;

    always @(posedge clk or negedge rst_n[s]) begin
      if (!rst_n[s]) begin
        enable_q <= 1'b0;
        halt_q   <= 1'b0;
      end else begin
        if (halt[s] !== (enable_q && (halt_q || err[s].out_of_sequence || err[s].deact_timeout))) begin
          fail($sformatf("side %0d halt_o %b after halt %b, enable %b and error %b", s, halt[s],
                         halt_q, enable_q, err[s]));
        end else if (halt_q && halt[s] && (tx_state[s] != CXS_STOP || rx_state[s] != CXS_STOP)) begin
          fail($sformatf("side %0d halted with tx %s rx %s", s, tx_state[s].name(),
                         rx_state[s].name()));
        end else begin
          checks++;
        end
        enable_q <= link_en[s];
        halt_q   <= halt[s];
      end
    end
  end


  // ===========================================================================
  // Scenario steps
  // ===========================================================================

  task automatic step(int unsigned n = 1);
    repeat (n) begin
      @(posedge clk);
      cycle++;
    end
  endtask

  task automatic wait_for_states(tsy_cxs_state_e want, string what);
    int unsigned waited;
    waited = 0;
    while (!(tx_state[0] == want && tx_state[1] == want && rx_state[0] == want && rx_state[1] == want)) begin
      step();
      waited++;
      if (waited > STATE_TIMEOUT) begin
        fail($sformatf(
             "%s: states %s %s %s %s after %0d cycles",
             what,
             tx_state[0].name(),
             rx_state[0].name(),
             tx_state[1].name(),
             rx_state[1].name(),
             waited
             ));
        return;
      end
    end
    checks++;
  endtask

  task automatic bring_up(string what);
    link_en[0]    <= 1'b1;
    link_en[1]    <= 1'b1;
    active_req[0] <= 1'b1;
    active_req[1] <= 1'b1;
    step();
    monitor_en <= 2'b11;
    wait_for_states(CXS_RUN, what);
  endtask

  // Stop offering flits and wait until every sent flit has arrived
  task automatic drain(string what);
    int unsigned waited;
    sender_en  <= 1'b0;
    drain_rate <= 60;
    waited = 0;
    while (snd_valid != 2'b00 || expect_q0.size() != 0 || expect_q1.size() != 0) begin
      step();
      waited++;
      if (waited > STATE_TIMEOUT) begin
        fail($sformatf(
             "%s: %0d and %0d flits never arrived", what, expect_q0.size(), expect_q1.size()));
        return;
      end
    end
    checks++;
  endtask

  // Orderly deactivation of one transmitter, then activation again
  task automatic cycle_direction(int unsigned s);
    int unsigned waited;
    active_req[s] <= 1'b0;
    waited = 0;
    while (!(tx_state[s] == CXS_STOP && rx_state[1-s] == CXS_STOP)) begin
      step();
      waited++;
      if (tx_state[s] == CXS_RUN && waited > 2)
        fail("transmitter stayed in RUN after the request fell");
      if (waited > STATE_TIMEOUT) begin
        fail($sformatf("side %0d deactivation did not reach STOP", s));
        return;
      end
    end
    if (mon_credits[s] != 0)
      fail($sformatf("side %0d kept %0d credits in STOP", s, mon_credits[s]));
    checks++;
    step($urandom_range(0, 30));
    active_req[s] <= 1'b1;
    step();
    wait_for_states(CXS_RUN, "reactivation");
  endtask

  // Software takes both ends down at once and brings them up again
  task automatic link_cycle(string what, logic expect_quiet);
    link_en[0] <= 1'b0;
    link_en[1] <= 1'b0;
    monitor_en <= 2'b00;
    step(2);
    if (tx_state[0] != CXS_STOP || tx_state[1] != CXS_STOP || rx_state[0] != CXS_STOP || rx_state[1] != CXS_STOP) begin
      fail($sformatf("%s: link enable cleared but not every direction is in STOP", what));
    end
    if (expect_quiet && (tx_req != 2'b00 || rx_ack != 2'b00 || rx_crdgnt != 2'b00 || tx_valid != 2'b00)) begin
      fail($sformatf("%s: CXS outputs active with the link disabled", what));
    end
    checks++;
    step(DOWN_CYCLES);
    flush <= 2'b11;
    step();
    flush <= 2'b00;
    err_allowed[0] <= '0;
    err_allowed[1] <= '0;
    step();
    bring_up(what);
  endtask

  task automatic traffic(int unsigned cycles);
    sender_en <= 1'b1;
    for (int unsigned i = 0; i < cycles; i += 50) begin
      send_rate  <= $urandom_range(20, 100);
      drain_rate <= $urandom_range(5, 100);
      step(50);
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic run_traffic();
    traffic(3000);
    for (int i = 0; i < 6; i++) begin
      traffic($urandom_range(50, 400));
      cycle_direction($urandom_range(0, 1));
      deact_hint[0] <= 1'($urandom_range(0, 1));
      deact_hint[1] <= 1'($urandom_range(0, 1));
      step(DELAY_DEPTH + 4);
      for (int s = 0; s < 2; s++) begin
        if (tx_hint_seen[1-s] !== deact_hint[s]) begin
          fail($sformatf(
               "side %0d sees DEACTHINT %b, side %0d drives %b",
               1 - s,
               tx_hint_seen[1-s],
               s,
               deact_hint[s]
               ));
        end
        checks++;
      end
    end
    traffic(1000);
    drain("traffic");
  endtask

  task automatic run_race();
    for (int i = 0; i < 8; i++) begin
      traffic($urandom_range(100, 300));
      cycle_direction(i % 2);
    end
    drain("race");
    if (mon_race[0] == 0 || mon_race[1] == 0) begin
      fail($sformatf(
           "no credit overtook ACK (%0d, %0d grants during ACTIVATE)", mon_race[0], mon_race[1]));
    end
    checks++;
  endtask

  task automatic run_link_enable();
    for (int i = 0; i < 4; i++) begin
      traffic($urandom_range(200, 600));
      link_cycle("link enable cycle", 1'b1);
    end
    traffic(1000);
    drain("link enable");
  endtask

  task automatic run_timeout();
    for (int i = 0; i < 2; i++) begin
      int unsigned s;
      int unsigned waited;
      s = $urandom_range(0, 1);
      traffic($urandom_range(200, 600));

      // Lost returns only hold the receiver up while the transmitter keeps credits
      sender_en  <= 1'b0;
      drain_rate <= 100;
      waited = 0;
      while (mon_credits[s] == 0) begin
        step();
        waited++;
        if (waited > STATE_TIMEOUT) begin
          fail($sformatf("side %0d never held a credit", s));
          break;
        end
      end
      sender_en <= 1'b1;

      err_allowed[0] <= '{out_of_sequence: 1'b1, deact_timeout: 1'b1, default: 1'b0};
      err_allowed[1] <= '{out_of_sequence: 1'b1, deact_timeout: 1'b1, default: 1'b0};
      monitor_en <= 2'b00;
      err_count[0][ERR_DEACT_TIMEOUT] = 0;
      err_count[1][ERR_DEACT_TIMEOUT] = 0;
      if (i == 0) begin
        // Returns lost: the receiver on side 1-s waits for credits. The transmitter on side s
        // gets a longer limit, or it would time out first while it waits for ACK to fall.
        cut_crdrtn[s]    <= 1'b1;
        deact_timeout[s] <= DEACT_TIMEOUT_W'(4 * DEACT_CYCLES);
      end else begin
        // ACK stuck high: the transmitter on side s waits for it to fall
        stuck_ack[s] <= 1'b1;
      end
      active_req[s] <= 1'b0;
      waited = 0;
      while (err_count[(i==0)?1-s : s][ERR_DEACT_TIMEOUT] == 0) begin
        step();
        waited++;
        if (waited > DEACT_CYCLES + STATE_TIMEOUT) begin
          fail($sformatf("no DEACTIVATE time-out on side %0d", (i == 0) ? 1 - s : s));
          break;
        end
      end
      if (waited < DEACT_CYCLES)
        fail($sformatf("time-out after %0d cycles, allowed %0d", waited, DEACT_CYCLES));
      step(4);
      if (tx_state[(i==0)?1-s : s] != CXS_STOP || rx_state[(i==0)?1-s : s] != CXS_STOP) begin
        fail("port did not stop after its DEACTIVATE time-out");
      end
      checks++;
      cut_crdrtn[s]    <= 1'b0;
      stuck_ack[s]     <= 1'b0;
      deact_timeout[s] <= DEACT_TIMEOUT_W'(DEACT_CYCLES);
      step(DEACT_CYCLES + 100);
      link_cycle("after a time-out", 1'b1);
    end
    traffic(1000);
    drain("time-out");
  endtask

  task automatic run_parity();
    int unsigned want_ctrl[2];
    int unsigned want_cntl[2];
    int unsigned want_marker[2];
    want_ctrl   = '{0, 0};
    want_cntl   = '{0, 0};
    want_marker = '{markers_seen[0], markers_seen[1]};
    err_allowed[0] <= '{ctrl_parity: 1'b1, cntl_parity: 1'b1, default: 1'b0};
    err_allowed[1] <= '{ctrl_parity: 1'b1, cntl_parity: 1'b1, default: 1'b0};
    step();
    for (int k = 0; k < ERR_KINDS; k++) begin
      err_count[0][k] = 0;
      err_count[1][k] = 0;
    end
    sender_en  <= 1'b1;
    send_rate  <= 60;
    drain_rate <= 60;
    for (int i = 0; i < 120; i++) begin
      int unsigned d;
      int unsigned kind;
      int unsigned length;
      int unsigned checks_hit;
      d    = $urandom_range(0, 1);
      kind = $urandom_range(0, 6);
      case (kind)
        0, 1: begin
          // Data bits or data check bits of one flit
          logic [FLIT_W-1:0] mask;
          logic [CXS_DATACHK_W-1:0] chk;
          mask = '0;
          chk  = '0;
          if (kind == 0) mask[$urandom_range(0, FLIT_W-1)] = 1'b1;
          if (kind == 1 || $urandom_range(0, 1) == 1)
            chk[$urandom_range(0, CXS_DATACHK_W-1)] = 1'b1;
          arm_data_mask[d]    <= mask;
          arm_datachk_mask[d] <= chk;
          arm_cntlchk_mask[d] <= '0;
          arm_data[d]         <= 1'b1;
        end
        2: begin
          arm_data_mask[d]    <= '0;
          arm_datachk_mask[d] <= '0;
          arm_cntlchk_mask[d] <= CXS_CNTLCHK_W'(1) << $urandom_range(0, CXS_CNTLCHK_W - 1);
          arm_data[d]         <= 1'b1;
          want_cntl[1-d]++;
        end
        3: begin
          // VALIDCHK on a cycle without a flit
          flip_validchk[d] <= 1'b1;
          step();
          while (flip_validchk[d]) step();
          want_cntl[1-d]++;
          want_marker[1-d]++;
        end
        4: begin
          // GRANTCHK, ACKCHK or both in one cycle, each its own event
          checks_hit = $urandom_range(0, 2);
          flip_grantchk[d] <= (checks_hit != 1);
          flip_ackchk[d]   <= (checks_hit != 0);
          step();
          flip_grantchk[d] <= 1'b0;
          flip_ackchk[d]   <= 1'b0;
          want_ctrl[d] += (checks_hit == 2) ? 2 : 1;
        end
        5: begin
          flip_crdrtnchk[d] <= 1'b1;
          step();
          flip_crdrtnchk[d] <= 1'b0;
          want_ctrl[1-d]++;
        end
        default: begin
          // REQCHK: one cycle of disagreement is skew, two or more are an error
          length = $urandom_range(1, 3);
          flip_reqchk[d] <= 1'b1;
          step(length);
          flip_reqchk[d] <= 1'b0;
          if (length >= 2) want_ctrl[1-d]++;
        end
      endcase
      step(24);
      while (arm_data != 2'b00) step();
    end
    drain("parity");
    step(20);
    for (int s = 0; s < 2; s++) begin
      if (err_count[s][ERR_CTRL_PARITY] != want_ctrl[s]) begin
        fail($sformatf(
             "side %0d control parity events: seen %0d, expected %0d",
             s,
             err_count[s][ERR_CTRL_PARITY],
             want_ctrl[s]
             ));
      end
      if (markers_seen[s] != want_marker[s] || markers_flipped[s] != markers_seen[s]) begin
        fail($sformatf(
             "side %0d empty flits for VALIDCHK errors: %0d seen, %0d expected",
             s,
             markers_seen[s],
             want_marker[s]
             ));
      end
      if (err_count[s][ERR_CNTL_PARITY] != want_cntl[s]) begin
        fail($sformatf(
             "side %0d CNTL/VALID parity events: seen %0d, expected %0d",
             s,
             err_count[s][ERR_CNTL_PARITY],
             want_cntl[s]
             ));
      end
      checks += 2;
    end
    err_allowed[0] <= '0;
    err_allowed[1] <= '0;
    traffic(500);
    drain("after parity");
  endtask

  task automatic run_reset();
    for (int i = 0; i < 3; i++) begin
      int unsigned s;
      int unsigned o;
      int unsigned waited;
      s = $urandom_range(0, 1);
      o = 1 - s;
      traffic($urandom_range(200, 800));
      err_allowed[0] <= '{out_of_sequence: 1'b1, deact_timeout: 1'b1, default: 1'b0};
      err_allowed[1] <= '{out_of_sequence: 1'b1, deact_timeout: 1'b1, default: 1'b0};
      monitor_en <= 2'b00;
      err_count[o][ERR_DEACT_TIMEOUT] = 0;
      err_count[o][ERR_OUT_OF_SEQ]    = 0;

      // One side alone in reset, its software state with it
      rst_n[s]      <= 1'b0;
      link_en[s]    <= 1'b0;
      active_req[s] <= 1'b0;
      step($urandom_range(1, 20));
      rst_n[s] <= 1'b1;

      // First cycle after reset: the packer offers a flit and activation is requested, while the
      // link enable waits for the software sequence on both sides
      active_req[s] <= 1'b1;
      step();
      if (snd_ready[s]) fail("flit taken in the first cycle after reset");
      if (tx_req[s] || rx_ack[s] || rx_crdgnt[s] || tx_valid[s])
        fail("CXS output active in the first cycle after reset");
      checks++;

      // The other side must record the error and stop
      waited = 0;
      while (!((err_count[o][ERR_DEACT_TIMEOUT] + err_count[o][ERR_OUT_OF_SEQ]) != 0 &&
               tx_state[o] == CXS_STOP && rx_state[o] == CXS_STOP)) begin
        step();
        waited++;
        if (waited > DEACT_CYCLES + STATE_TIMEOUT) begin
          fail($sformatf("side %0d did not record the reset of side %0d and stop", o, s));
          break;
        end
      end
      checks++;
      step(DEACT_CYCLES + 100);
      link_cycle("after a reset", 1'b1);
    end

    // Both sides reset at once in mid-traffic, enabled again in the first cycle after it
    traffic($urandom_range(200, 800));
    monitor_en <= 2'b00;
    rst_n[0]   <= 1'b0;
    rst_n[1]   <= 1'b0;
    link_en[0] <= 1'b0;
    link_en[1] <= 1'b0;
    step(DELAY_DEPTH + 4);
    flush <= 2'b11;
    step();
    flush          <= 2'b00;
    rst_n[0]       <= 1'b1;
    rst_n[1]       <= 1'b1;
    err_allowed[0] <= '0;
    err_allowed[1] <= '0;
    bring_up("after a reset of both sides");
    traffic(1000);
    drain("reset");
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  string       test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    void'($urandom(seed));

    checks = 0;
    errors = 0;
    cycle  = 0;
    seq    = '{0, 0};
    delivered = '{0, 0};
    markers_flipped = '{0, 0};
    markers_seen    = '{0, 0};
    // A real falling edge on reset, whatever the random start state
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    #1;
    for (int s = 0; s < 2; s++) begin
      rst_n[s]       = 1'b0;
      link_en[s]     = 1'b0;
      active_req[s]  = 1'b0;
      deact_hint[s]  = 1'b0;
      err_allowed[s] = '0;
      for (int k = 0; k < ERR_KINDS; k++) err_count[s][k] = 0;
    end
    deact_timeout[0] = DEACT_TIMEOUT_W'(DEACT_CYCLES);
    deact_timeout[1] = DEACT_TIMEOUT_W'(DEACT_CYCLES);
    sender_en        = 1'b1;
    send_rate        = 50;
    drain_rate       = 50;
    monitor_en       = 2'b00;
    flush            = 2'b00;
    jitter_en        = 1'b1;
    cut_crdrtn       = '0;
    stuck_ack        = '0;
    flip_grantchk    = '0;
    flip_ackchk      = '0;
    flip_crdrtnchk   = '0;
    flip_validchk    = '0;
    flip_reqchk      = '0;
    arm_data         = '0;
    arm_data_mask    = '0;
    arm_datachk_mask = '0;
    arm_cntlchk_mask = '0;
    snd_valid        = '0;
    snd_data         = '0;
    snd_cntl         = '0;

    for (int d = 0; d < 2; d++) begin
      lat_data[d]   = $urandom_range(0, 12);
      lat_grant[d]  = $urandom_range(0, 12);
      lat_ack[d]    = $urandom_range(0, 12);
      lat_hint[d]   = $urandom_range(0, 12);
      lat_req[d]    = $urandom_range(0, 6);
      lat_reqchk[d] = lat_req[d];
      if (test_name == "race") begin
        lat_ack[d]   = $urandom_range(10, 15);
        lat_grant[d] = $urandom_range(0, 2);
      end
    end
    $display("test %s seed %0d latencies data %0d/%0d grant %0d/%0d ack %0d/%0d", test_name, seed,
             lat_data[0], lat_data[1], lat_grant[0], lat_grant[1], lat_ack[0], lat_ack[1]);

    // Long enough for the link delay lines to fill with reset values
    repeat (DELAY_DEPTH + 4) @(posedge clk);

    // First cycle after reset: enable, request and offer a flit at once
    rst_n[0]      <= 1'b1;
    rst_n[1]      <= 1'b1;
    link_en[0]    <= 1'b1;
    link_en[1]    <= 1'b1;
    active_req[0] <= 1'b1;
    active_req[1] <= 1'b1;
    sender_en     <= 1'b1;
    step();
    if (snd_ready != 2'b00) fail("flit taken in the first cycle after reset");
    checks++;
    bring_up("first activation");

    case (test_name)
      "traffic":     run_traffic();
      "race":        run_race();
      "link_enable": run_link_enable();
      "timeout":     run_timeout();
      "parity":      run_parity();
      "reset":       run_reset();
      default:       fail($sformatf("unknown test %s", test_name));
    endcase

    // Orderly shutdown of both directions
    active_req[0] <= 1'b0;
    active_req[1] <= 1'b0;
    step();
    wait_for_states(CXS_STOP, "final deactivation");
    if (mon_credits[0] != 0 || mon_credits[1] != 0)
      fail("credits left after the final deactivation");

    checks += mon_checks[0] + mon_checks[1];
    errors += mon_errors[0] + mon_errors[1];
    $display("delivered %0d and %0d flits, %0d and %0d grants raced ACK", delivered[0],
             delivered[1], mon_race[0], mon_race[1]);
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
