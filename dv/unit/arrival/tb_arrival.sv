// =============================================================================
// tb_arrival.sv : token arrival with real tag arrays and stream models
// =============================================================================

module tb_arrival;

  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_ctrl_pkg::*;
  import tsy_ptable_pkg::*;
  import tsy_coh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned TB_LINES = 1024;
  localparam int unsigned TC_SETUP_PORT = TC_PORT_MISS;
  localparam int unsigned HF_SETUP_PORT = HF_PORT_HOME;
  localparam logic [SOCKET_W-1:0] SOCKET = 3'd2;
  // Home socket is PA[14:12], line address bits [8:6]
  localparam logic [HOME_LSB_BITS-1:0] HOME_LSB = 6'd12;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned WAIT_LIMIT = 5000;
  localparam int unsigned ERR_TOKENS_CODE = 5'h10;
  localparam int unsigned TABLE_LATENCY = 3;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  typedef enum int {
    LINE_REMOTE_TRACKER,
    LINE_REMOTE_FREE,
    LINE_LOCAL_TRACKER,
    LINE_LOCAL_SINK,
    LINE_LOCAL_ENGINE
  } line_kind_e;

  // Active persistent entry of a line in the table model
  typedef struct {
    bit active;
    int socket;
    int slot;
    bit write;
  } table_entry_t;

  typedef struct {
    bit                 valid;
    tsy_ptable_action_t result;
  } table_answer_t;

  typedef struct {
    line_t             addr;
    line_kind_e        kind;
    int                entry;
    int                out_tokens;
    bit                owner_out;
    bit                dirty;
    logic [LINE_W-1:0] data;
    int                got_tokens;
    int                got_owner;
    int                engine_release_at;
    int                packets;
  } line_info_t;

  typedef struct {
    line_t             addr;
    logic [LINE_W-1:0] data;
    bit                poison;
    int                wbuf;
  } write_seen_t;

  // A forced acknowledge is sent at once, held acknowledges or not
  typedef struct {
    int wbuf;
    int due;
    bit forced;
  } ack_due_t;

  // ===========================================================================
  // Device under test and tag arrays
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;

  logic                                   rsp_valid;
  logic                                   rsp_ready;
  tsy_pkt_t                               rsp_pkt;
  logic                                   wb_valid;
  logic                                   wb_ready;
  tsy_pkt_t                               wb_pkt;

  logic               [   TC_NUM_REQ-1:0] tc_req_valid;
  logic               [   TC_NUM_REQ-1:0] tc_req_ready;
  tsy_tc_req_t        [   TC_NUM_REQ-1:0] tc_req;
  logic               [   TC_NUM_REQ-1:0] tc_rsp_valid;
  logic               [   TC_NUM_REQ-1:0] tc_rsp_ready;
  tsy_tc_rsp_t        [   TC_NUM_REQ-1:0] tc_rsp;
  logic                                   tc_ready;
  logic                                   dut_tc_req_valid;
  tsy_tc_req_t                            dut_tc_req;
  logic                                   dut_tc_rsp_ready;
  logic                                   tc_setup_valid;
  tsy_tc_req_t                            tc_setup_req;
  logic                                   tc_setup_rsp_ready;
  tsy_tag_err_t                           tc_err;

  logic               [   HF_NUM_REQ-1:0] hf_req_valid;
  logic               [   HF_NUM_REQ-1:0] hf_req_ready;
  tsy_hf_req_t        [   HF_NUM_REQ-1:0] hf_req;
  logic               [   HF_NUM_REQ-1:0] hf_rsp_valid;
  logic               [   HF_NUM_REQ-1:0] hf_rsp_ready;
  tsy_hf_rsp_t        [   HF_NUM_REQ-1:0] hf_rsp;
  logic                                   hf_ready;
  logic                                   dut_hf_req_valid;
  tsy_hf_req_t                            dut_hf_req;
  logic                                   dut_hf_rsp_ready;
  logic                                   hf_setup_valid;
  tsy_hf_req_t                            hf_setup_req;
  logic                                   hf_setup_rsp_ready;
  tsy_tag_err_t                           hf_err;

  logic                                   tokens_valid;
  logic                                   tokens_ready;
  tsy_trk_tokens_t                        tokens;
  logic                                   inject_valid;
  logic                                   inject_ready;
  tsy_pkt_t                               inject_pkt;

  logic                                   freq_valid;
  logic                                   freq_ready;
  tsy_mesh_freq_t                         freq;
  logic                                   fwdat_valid;
  logic                                   fwdat_ready;
  tsy_mesh_fwdat_t                        fwdat;
  logic                                   ack_valid;
  logic                                   ack_ready;
  logic               [FILTER_WBUF_W-1:0] ack_wbuf;

  logic                                   hw_valid;
  logic                                   hw_ready;
  tsy_home_write_t                        hw;
  logic                                   hw_done_valid;
  logic               [    TRK_IDX_W-1:0] hw_done_entry;

  logic                                   lookup_valid;
  line_t                                  lookup_addr;
  logic                                   lookup_result_valid;
  tsy_ptable_action_t                     lookup_result;
  logic                                   kick_valid;
  logic                                   kick_ready;
  tsy_ptable_action_t                     kick;
  tsy_coh_err_t                           err;
  logic                                   idle;

  tsy_token_arrival u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .socket_id_i              (SOCKET),
      .home_lsb_i               (HOME_LSB),
      .rsp_valid_i              (rsp_valid),
      .rsp_ready_o              (rsp_ready),
      .rsp_i                    (rsp_pkt),
      .wb_valid_i               (wb_valid),
      .wb_ready_o               (wb_ready),
      .wb_i                     (wb_pkt),
      .tc_req_valid_o           (dut_tc_req_valid),
      .tc_req_ready_i           (tc_req_ready[TC_PORT_ARRIVAL]),
      .tc_req_o                 (dut_tc_req),
      .tc_rsp_valid_i           (tc_rsp_valid[TC_PORT_ARRIVAL]),
      .tc_rsp_ready_o           (dut_tc_rsp_ready),
      .tc_rsp_i                 (tc_rsp[TC_PORT_ARRIVAL]),
      .hf_req_valid_o           (dut_hf_req_valid),
      .hf_req_ready_i           (hf_req_ready[HF_PORT_ARRIVAL]),
      .hf_req_o                 (dut_hf_req),
      .hf_rsp_valid_i           (hf_rsp_valid[HF_PORT_ARRIVAL]),
      .hf_rsp_ready_o           (dut_hf_rsp_ready),
      .hf_rsp_i                 (hf_rsp[HF_PORT_ARRIVAL]),
      .tokens_valid_o           (tokens_valid),
      .tokens_ready_i           (tokens_ready),
      .tokens_o                 (tokens),
      .inject_wb_valid_o        (inject_valid),
      .inject_wb_ready_i        (inject_ready),
      .inject_wb_o              (inject_pkt),
      .filter_req_valid_o       (freq_valid),
      .filter_req_ready_i       (freq_ready),
      .filter_req_o             (freq),
      .filter_write_data_valid_o(fwdat_valid),
      .filter_write_data_ready_i(fwdat_ready),
      .filter_write_data_o      (fwdat),
      .filter_write_ack_valid_i (ack_valid),
      .filter_write_ack_ready_o (ack_ready),
      .filter_write_ack_i       (ack_wbuf),
      .home_write_valid_i       (hw_valid),
      .home_write_ready_o       (hw_ready),
      .home_write_i             (hw),
      .home_write_done_valid_o  (hw_done_valid),
      .home_write_done_entry_o  (hw_done_entry),
      .lookup_valid_o           (lookup_valid),
      .lookup_addr_o            (lookup_addr),
      .lookup_result_valid_i    (lookup_result_valid),
      .lookup_active_i          (lookup_result.active),
      .lookup_socket_i          (lookup_result.socket),
      .lookup_slot_i            (lookup_result.slot),
      .lookup_write_i           (lookup_result.write),
      .kick_valid_o             (kick_valid),
      .kick_ready_i             (kick_ready),
      .kick_o                   (kick),
      .err_o                    (err),
      .idle_o                   (idle)
  );

  // The engine's banked intake ports stay idle
  logic        [TC_BANKS-1:0] unused_tc_ik_req_ready;
  logic        [TC_BANKS-1:0] unused_tc_ik_rsp_valid;
  tsy_tc_rsp_t [TC_BANKS-1:0] unused_tc_ik_rsp;
  logic        [HF_BANKS-1:0] unused_hf_ik_req_ready;
  logic        [HF_BANKS-1:0] unused_hf_ik_rsp_valid;
  tsy_hf_rsp_t [HF_BANKS-1:0] unused_hf_ik_rsp;

  tsy_tcache #(
      .LINES(TB_LINES)
  ) u_tcache (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (tc_ready),
      .way_limit_i(TC_WAY_LIMIT_W'(TC_WAYS)),
      .req_valid_i(tc_req_valid),
      .req_ready_o(tc_req_ready),
      .req_i      (tc_req),
      .rsp_valid_o(tc_rsp_valid),
      .rsp_ready_i(tc_rsp_ready),
      .rsp_o      (tc_rsp),
      .tc_ik_req_valid_i('0),
      .tc_ik_req_ready_o(unused_tc_ik_req_ready),
      .tc_ik_req_i('0),
      .tc_ik_rsp_valid_o(unused_tc_ik_rsp_valid),
      .tc_ik_rsp_ready_i('1),
      .tc_ik_rsp_o(unused_tc_ik_rsp),
      .err_o      (tc_err)
  );

  tsy_hfilter #(
      .LINES(TB_LINES)
  ) u_hfilter (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ready_o    (hf_ready),
      .req_valid_i(hf_req_valid),
      .req_ready_o(hf_req_ready),
      .req_i      (hf_req),
      .rsp_valid_o(hf_rsp_valid),
      .rsp_ready_i(hf_rsp_ready),
      .rsp_o      (hf_rsp),
      .hf_ik_req_valid_i('0),
      .hf_ik_req_ready_o(unused_hf_ik_req_ready),
      .hf_ik_req_i('0),
      .hf_ik_rsp_valid_o(unused_hf_ik_rsp_valid),
      .hf_ik_rsp_ready_i('1),
      .hf_ik_rsp_o(unused_hf_ik_rsp),
      .err_o      (hf_err)
  );

  // Unit port, setup port, and idle ports of other units
  for (genvar p = 0; p < TC_NUM_REQ; p++) begin : g_tc_port
    if (p == TC_PORT_ARRIVAL) begin : g_unit
      assign tc_req_valid[p] = dut_tc_req_valid;
      assign tc_req[p]       = dut_tc_req;
      assign tc_rsp_ready[p] = dut_tc_rsp_ready;
    end else if (p == TC_SETUP_PORT) begin : g_setup
      assign tc_req_valid[p] = tc_setup_valid;
      assign tc_req[p]       = tc_setup_req;
      assign tc_rsp_ready[p] = tc_setup_rsp_ready;
    end else begin : g_idle
      assign tc_req_valid[p] = 1'b0;
      assign tc_req[p]       = '0;
      assign tc_rsp_ready[p] = 1'b1;
    end
  end

  for (genvar p = 0; p < HF_NUM_REQ; p++) begin : g_hf_port
    if (p == HF_PORT_ARRIVAL) begin : g_unit
      assign hf_req_valid[p] = dut_hf_req_valid;
      assign hf_req[p]       = dut_hf_req;
      assign hf_rsp_ready[p] = dut_hf_rsp_ready;
    end else if (p == HF_SETUP_PORT) begin : g_setup
      assign hf_req_valid[p] = hf_setup_valid;
      assign hf_req[p]       = hf_setup_req;
      assign hf_rsp_ready[p] = hf_setup_rsp_ready;
    end else begin : g_idle
      assign hf_req_valid[p] = 1'b0;
      assign hf_req[p]       = '0;
      assign hf_rsp_ready[p] = 1'b1;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  string              test_name;
  int unsigned        seed;
  int                 cycle;
  int                 errors;
  int                 checks;
  int                 valid_pct;
  int                 ready_pct;
  int                 ack_min;
  int                 ack_max;
  bit                 hold_acks;
  bit                 hold_requests;
  int                 clears;
  int                 filter_ops;
  int                 filter_returns;
  int                 kick_ready_pct;
  bit                 hold_kicks;

  // Persistent table model: active entry by line, answers after three cycles
  table_entry_t       table_of        [       line_t];
  table_answer_t      table_pipe      [TABLE_LATENCY];
  int                 lookups_of      [       line_t];
  tsy_ptable_action_t seen_kicks      [            $];
  int                 kicks_of_line   [line_t];
  int                 released_of_line[line_t];

  tsy_pkt_t           rsp_queue       [            $];
  tsy_pkt_t           wb_queue        [            $];
  tsy_home_write_t    hw_queue        [            $];
  tsy_tc_req_t        tc_setup_queue  [            $];
  tsy_tc_rsp_t        tc_setup_answers[            $];
  tsy_hf_req_t        hf_setup_queue  [            $];
  tsy_hf_rsp_t        hf_setup_answers[            $];

  tsy_trk_tokens_t    seen_tokens     [            $];
  tsy_pkt_t           seen_injects    [            $];
  write_seen_t        seen_writes     [            $];
  int                 seen_done       [            $];
  tsy_coh_err_t       seen_errors     [            $];
  int                 accepted;
  int                 busy_engine;
  int                 busy_port;
  int                 first_accept;
  int                 last_accept;

  line_t              req_addr        [ FILTER_WBUFS];
  bit                 req_seen        [ FILTER_WBUFS];
  bit                 data_seen       [ FILTER_WBUFS];
  tsy_mesh_fwdat_t    data_of         [ FILTER_WBUFS];
  ack_due_t           acks_due        [            $];

  line_info_t         lines           [            $];

  function automatic void fail(string message);
    errors++;
    $display("%0t cycle %0d ERROR %s", $time, cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic logic [SOCKET_W-1:0] home_socket(line_t addr);
    return home_of(addr, HOME_LSB);
  endfunction

  function automatic line_t random_line(bit local_line); /*verilator no_inline_task*/
    line_t addr;
    addr = line_t'({$urandom, $urandom});
    addr[8:6] = local_line ? SOCKET : 3'(SOCKET + 3'($urandom_range(1, NUM_SOCKETS - 1)));
    return addr;
  endfunction

  function automatic logic [LINE_W-1:0] random_data(); /*verilator no_inline_task*/
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LINE_W / 32; i++) begin
      data[i*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic tsy_pkt_t arrival_pkt(tsy_cls_e cls, line_t addr, int count, bit owner,
                                           bit dirty, logic [LINE_W-1:0] data); /*verilator no_inline_task*/
    logic [SOCKET_W-1:0] source;
    source = 3'(SOCKET + 3'($urandom_range(1, NUM_SOCKETS - 1)));
    return tokens_pkt(
        cls,
        source,
        SOCKET,
        TAG_W'($urandom),
        addr,
        TOKEN_W'(count),
        owner,
        owner && dirty,
        1'b0,
        owner,
        data
    );
  endfunction

  // ===========================================================================
  // Stream models, all on the rising edge
  // ===========================================================================

  // Home filter operations of the unit
  always @(posedge clk) begin
    if (rst_n && dut_hf_req_valid && hf_req_ready[HF_PORT_ARRIVAL]) begin
      filter_ops <= filter_ops + 1;
      if (dut_hf_req.op == TOP_RETURN) begin
        filter_returns <= filter_returns + 1;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rsp_valid          <= 1'b0;
      wb_valid           <= 1'b0;
      hw_valid           <= 1'b0;
      tc_setup_valid     <= 1'b0;
      hf_setup_valid     <= 1'b0;
      tc_setup_rsp_ready <= 1'b0;
      hf_setup_rsp_ready <= 1'b0;
      tokens_ready       <= 1'b0;
      inject_ready       <= 1'b0;
      freq_ready         <= 1'b0;
      fwdat_ready        <= 1'b0;
      ack_valid          <= 1'b0;
      kick_ready         <= 1'b0;
    end else begin
      // Sources hold a packet until it is taken
      if (rsp_valid && rsp_ready || wb_valid && wb_ready || hw_valid && hw_ready) begin
        accepted <= accepted + 1;
        if (first_accept < 0) begin
          first_accept <= cycle;
        end
        last_accept <= cycle;
      end
      if (!rsp_valid || rsp_ready) begin
        rsp_valid <= 1'b0;
        if (rsp_queue.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          rsp_valid <= 1'b1;
          rsp_pkt   <= rsp_queue.pop_front();
        end
      end
      if (!wb_valid || wb_ready) begin
        wb_valid <= 1'b0;
        if (wb_queue.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          wb_valid <= 1'b1;
          wb_pkt   <= wb_queue.pop_front();
        end
      end
      if (!hw_valid || hw_ready) begin
        hw_valid <= 1'b0;
        if (hw_queue.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          hw_valid <= 1'b1;
          hw       <= hw_queue.pop_front();
        end
      end

      // Setup ports, one operation at a time
      if (!tc_setup_valid || tc_req_ready[TC_SETUP_PORT]) begin
        tc_setup_valid <= 1'b0;
        if (tc_setup_queue.size() > 0) begin
          tc_setup_valid <= 1'b1;
          tc_setup_req   <= tc_setup_queue.pop_front();
        end
      end
      tc_setup_rsp_ready <= 1'b1;
      if (tc_rsp_valid[TC_SETUP_PORT] && tc_rsp_ready[TC_SETUP_PORT]) begin
        tc_setup_answers.push_back(tc_rsp[TC_SETUP_PORT]);
      end
      if (!hf_setup_valid || hf_req_ready[HF_SETUP_PORT]) begin
        hf_setup_valid <= 1'b0;
        if (hf_setup_queue.size() > 0) begin
          hf_setup_valid <= 1'b1;
          hf_setup_req   <= hf_setup_queue.pop_front();
        end
      end
      hf_setup_rsp_ready <= 1'b1;
      if (hf_rsp_valid[HF_SETUP_PORT] && hf_rsp_ready[HF_SETUP_PORT]) begin
        hf_setup_answers.push_back(hf_rsp[HF_SETUP_PORT]);
      end

      // Request engine takes kicks, each only after the home filter has
      // answered the write of its tokens, or the engine would find the way
      // still bound to the unit
      kick_ready <= !hold_kicks && ($urandom_range(0, 99) < kick_ready_pct);
      if (kick_valid && kick_ready) begin
        seen_kicks.push_back(kick);
        kicks_of_line[kick.addr] = kicks_of_line.exists(kick.addr) ? kicks_of_line[kick.addr] + 1 : 1;
        check(released_of_line.exists(kick.addr)
                && (kicks_of_line[kick.addr] <= released_of_line[kick.addr]), $sformatf(
              "kick for line %h before its release was answered", kick.addr));
      end
      if (hf_rsp_valid[HF_PORT_ARRIVAL] && hf_rsp_ready[HF_PORT_ARRIVAL]
          && ((hf_rsp[HF_PORT_ARRIVAL].status inside {TRS_OK, TRS_FREED})
              || ((hf_rsp[HF_PORT_ARRIVAL].status == TRS_BUSY)
                  && (hf_rsp[HF_PORT_ARRIVAL].agent.kind == AGK_TRACKER)))) begin
        released_of_line[hf_rsp[HF_PORT_ARRIVAL].addr] =
            released_of_line.exists(hf_rsp[HF_PORT_ARRIVAL].addr) ?
            released_of_line[hf_rsp[HF_PORT_ARRIVAL].addr] + 1 : 1;
      end

      // Tracker and router injection
      tokens_ready <= ($urandom_range(0, 99) < ready_pct);
      inject_ready <= ($urandom_range(0, 99) < ready_pct);
      if (tokens_valid && tokens_ready) begin
        seen_tokens.push_back(tokens);
      end
      if (inject_valid && inject_ready) begin
        seen_injects.push_back(inject_pkt);
      end
      if (hf_rsp_valid[HF_PORT_ARRIVAL] && hf_rsp_ready[HF_PORT_ARRIVAL]
          && hf_rsp[HF_PORT_ARRIVAL].status == TRS_BUSY) begin
        busy_engine <= busy_engine + int'(hf_rsp[HF_PORT_ARRIVAL].agent.kind == AGK_ENGINE);
        busy_port   <= busy_port + int'(hf_rsp[HF_PORT_ARRIVAL].agent.kind == AGK_PORT);
      end
      if (hw_done_valid) begin
        seen_done.push_back(int'(hw_done_entry));
      end
      if (u_dut.clear_valid) begin
        clears <= clears + 1;
      end
      if (err.valid) begin
        seen_errors.push_back(err);
      end

      // Local home: request and data in either order, ack after a delay
      freq_ready  <= !hold_requests && ($urandom_range(0, 99) < ready_pct);
      fwdat_ready <= ($urandom_range(0, 99) < ready_pct);
      if (freq_valid && freq_ready) begin
        check(!req_seen[freq.wbuf], $sformatf("write buffer %0d requested twice", freq.wbuf));
        req_seen[freq.wbuf] = 1'b1;
        req_addr[freq.wbuf] = freq.addr;
      end
      if (fwdat_valid && fwdat_ready) begin
        check(!data_seen[fwdat.wbuf], $sformatf("write buffer %0d data twice", fwdat.wbuf));
        data_seen[fwdat.wbuf] = 1'b1;
        data_of[fwdat.wbuf]   = fwdat;
      end
      for (int w = 0; w < FILTER_WBUFS; w++) begin
        if (req_seen[w] && data_seen[w]) begin
          write_seen_t write;
          ack_due_t    due;
          write.addr   = req_addr[w];
          write.data   = data_of[w].data;
          write.poison = data_of[w].poison;
          write.wbuf   = w;
          check(data_of[w].dirty, $sformatf("write buffer %0d data not dirty", w));
          seen_writes.push_back(write);
          due.wbuf   = w;
          due.due    = cycle + $urandom_range(ack_min, ack_max);
          due.forced = 1'b0;
          acks_due.push_back(due);
          req_seen[w]  = 1'b0;
          data_seen[w] = 1'b0;
        end
      end
      if (ack_valid && ack_ready) begin
        ack_valid <= 1'b0;
      end
      if (!ack_valid || ack_ready) begin
        for (int i = 0; i < acks_due.size(); i++) begin
          if ((acks_due[i].due <= cycle) && (!hold_acks || acks_due[i].forced)) begin
            ack_valid <= 1'b1;
            ack_wbuf  <= FILTER_WBUF_W'(acks_due[i].wbuf);
            acks_due.delete(i);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Persistent table model
  // ===========================================================================

  function automatic tsy_ptable_action_t table_answer(line_t addr);
    tsy_ptable_action_t answer;
    answer      = '0;
    answer.addr = addr;
    if (table_of.exists(addr) && table_of[addr].active) begin
      answer.active = 1'b1;
      answer.socket = SOCKET_W'(table_of[addr].socket);
      answer.slot   = PSLOT_W'(table_of[addr].slot);
      answer.write  = table_of[addr].write;
    end
    return answer;
  endfunction

  // Unknown fields outside a result, as a table leaves them
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (table_pipe[i]) begin
        table_pipe[i].valid <= 1'b0;
      end
    end else begin
      table_pipe[0].valid  <= lookup_valid;
      table_pipe[0].result <= lookup_valid ? table_answer(lookup_addr) : 'x;
      for (int i = 1; i < TABLE_LATENCY; i++) begin
        table_pipe[i] <= table_pipe[i-1];
      end
    end
  end

  assign lookup_result_valid = table_pipe[TABLE_LATENCY-1].valid;
  assign lookup_result       = table_pipe[TABLE_LATENCY-1].result;

  function automatic void set_table(line_t addr, bit active, int socket, int slot, bit write); /*verilator no_inline_task*/
    table_of[addr] = '{active: active, socket: socket, slot: slot, write: write};
  endfunction

  // Kick that a line of the table model gives
  function automatic bit kick_fits(tsy_ptable_action_t seen, line_t addr); /*verilator no_inline_task*/
    tsy_ptable_action_t expected;
    expected = table_answer(addr);
    return seen === expected && expected.active && expected.socket != SOCKET;
  endfunction

  // ===========================================================================
  // Reset rules and output checks
  // ===========================================================================

  // The first edge is skipped, because a reset that starts low has no falling edge
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cycle > 0) begin
        check(
            !rsp_ready && !wb_ready && !hw_ready && !tokens_valid && !inject_valid && !freq_valid
              && !fwdat_valid && !ack_ready && !dut_tc_req_valid && !dut_hf_req_valid
              && !dut_tc_rsp_ready && !dut_hf_rsp_ready && !lookup_valid && !hw_done_valid
              && !kick_valid,
            "an output is high in reset");
      end
    end else begin
      // Only local lines are looked up
      if (lookup_valid) begin
        check(home_socket(lookup_addr) == SOCKET, $sformatf(
              "table lookup of remote line %h", lookup_addr));
        lookups_of[lookup_addr] = lookups_of.exists(lookup_addr) ? lookups_of[lookup_addr] + 1 : 1;
      end
      if (inject_valid && inject_ready) begin
        check(
            inject_pkt.hdr.cls == CLS_WB && inject_pkt.hdr.opcode == OP_TOKENS
              && inject_pkt.hdr.src == SOCKET && !inject_pkt.hdr.bcast
              && inject_pkt.hdr.dst == home_socket(
            inject_pkt.hdr.addr), $sformatf("header of tokens sent home for %h", inject_pkt.hdr.addr
            ));
      end
    end
  end

  // ===========================================================================
  // Setup operations
  // ===========================================================================

  task automatic tc_setup(tsy_tag_op_e op, line_t addr, tsy_agent_kind_e kind, int index,
                          output tsy_tc_rsp_t answer); /*verilator no_inline_task*/
    tsy_tc_req_t req;
    int          waited;
    req             = '0;
    req.op          = op;
    req.addr        = addr;
    req.agent.kind  = kind;
    req.agent.index = AGENT_IDX_W'(index);
    tc_setup_queue.push_back(req);
    waited = 0;
    while (tc_setup_answers.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (tc_setup_answers.size() == 0) begin
      fail("token cache setup got no answer");
      answer = '0;
    end else begin
      answer = tc_setup_answers.pop_front();
    end
  endtask

  task automatic hf_setup(tsy_tag_op_e op, line_t addr, tsy_agent_kind_e kind, int index, int count,
                          bit owner, output tsy_hf_rsp_t answer); /*verilator no_inline_task*/
    tsy_hf_req_t req;
    int          waited;
    req                      = '0;
    req.op                   = op;
    req.addr                 = addr;
    req.agent.kind           = kind;
    req.agent.index          = AGENT_IDX_W'(index);
    req.fields.tokens        = TOKEN_W'(count);
    req.fields.owner         = owner;
    req.fields.write_pending = 1'b0;
    hf_setup_queue.push_back(req);
    waited = 0;
    while (hf_setup_answers.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (hf_setup_answers.size() == 0) begin
      fail("home filter setup got no answer");
      answer = '0;
    end else begin
      answer = hf_setup_answers.pop_front();
    end
  endtask

  // Line at home with count tokens and the owner flag, nobody bound
  task automatic hf_home_count(line_t addr, int count, bit owner, bit keep_engine, int engine); /*verilator no_inline_task*/
    tsy_hf_rsp_t answer;
    hf_setup(TOP_ACQUIRE, addr, AGK_ENGINE, engine, 0, 1'b0, answer);
    check(answer.status == TRS_ALLOCATED, $sformatf(
          "setup allocate %h: %s", addr, answer.status.name()));
    if (keep_engine) begin
      hf_setup(TOP_WRITE, addr, AGK_ENGINE, engine, count, owner, answer);
    end else begin
      hf_setup(TOP_RELEASE, addr, AGK_ENGINE, engine, count, owner, answer);
    end
    check(answer.status == TRS_OK, $sformatf("setup count %h: %s", addr, answer.status.name()));
  endtask

  task automatic hf_expect(line_t addr, tsy_tag_status_e status, int count, bit owner, bit pending); /*verilator no_inline_task*/
    tsy_hf_rsp_t answer;
    hf_setup(TOP_LOOKUP, addr, AGK_NONE, 0, 0, 1'b0, answer);
    if (status == TRS_MISS) begin
      check(answer.status == TRS_MISS, $sformatf(
            "filter %h: %s, expected a miss", addr, answer.status.name()));
    end else begin
      check(
          answer.status == status && int'(answer.fields.tokens) == count
            && answer.fields.owner == owner && answer.fields.write_pending == pending,
          $sformatf(
          "filter %h: %s tokens %0d owner %0d pending %0d, expected %0d %0d %0d",
          addr,
          answer.status.name(),
          answer.fields.tokens,
          answer.fields.owner,
          answer.fields.write_pending,
          count,
          owner,
          pending
          ));
    end
  endtask

  // A double error in way 0 of the line's filter set fences the set at
  // its next access
  int fence_bank;
  int fence_set;

  initial fence_bank = -1;

  for (genvar b = 0; b < HF_BANKS; b++) begin : g_fence
    always @(posedge clk) begin
      if (fence_bank == b) begin
        u_hfilter.u_array.g_bank[b].u_bank.g_way[0].u_ram.memory_q[fence_set] ^= 'b11;
        fence_bank = -1;
      end
    end
  end

  task automatic hf_fence(line_t addr); /*verilator no_inline_task*/
    localparam int unsigned SETS = TB_LINES / (HF_BANKS * HF_WAYS);
    localparam int unsigned BANK_BITS = $clog2(HF_BANKS);
    localparam int unsigned SET_BITS = $clog2(SETS);
    fence_set  = int'((addr >> BANK_BITS) & (SETS - 1));
    fence_bank = int'((addr ^ (addr >> (BANK_BITS + SET_BITS))) & (HF_BANKS - 1));
    while (fence_bank >= 0) @(posedge clk);
  endtask

  task automatic wait_until_idle(string what); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    repeat (4) @(posedge clk);
    while (!(idle && rsp_queue.size() == 0 && wb_queue.size() == 0 && hw_queue.size() == 0
             && !rsp_valid && !wb_valid && !hw_valid && acks_due.size() == 0 && !ack_valid
             && !kick_valid)
           && waited < WAIT_LIMIT * 4) begin
      @(posedge clk);
      waited++;
    end
    check(idle, $sformatf("not idle after %s", what));
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic run_directed(); /*verilator no_inline_task*/
    line_t                    remote_free;
    line_t                    remote_tracked;
    line_t                    local_tracked;
    line_t                    local_sink;
    line_t                    local_engine;
    line_t                    local_over;
    line_t                    local_write;
    line_t                    local_fenced;
    logic        [LINE_W-1:0] data;
    tsy_tc_rsp_t              tc_answer;
    tsy_hf_rsp_t              hf_answer;
    tsy_pkt_t                 pkt;
    int                       waited;
    int                       ops_before;
    int                       returns_before;

    remote_free    = random_line(1'b0);
    remote_tracked = random_line(1'b0);
    local_tracked  = random_line(1'b1);
    local_sink     = random_line(1'b1);
    local_engine   = random_line(1'b1);
    local_over     = random_line(1'b1);
    local_write    = random_line(1'b1);
    local_fenced   = random_line(1'b1);

    // Remote line with no way: home on CLS_WB, fields kept
    data           = random_data();
    pkt            = arrival_pkt(CLS_RSP, remote_free, 3, 1'b1, 1'b1, data);
    rsp_queue.push_back(pkt);
    wait_until_idle("remote, no way");
    check(seen_injects.size() == 1 && seen_tokens.size() == 0, "remote line not sent home");
    if (seen_injects.size() == 1) begin
      check(
          seen_injects[0].hdr.addr == remote_free && seen_injects[0].hdr.tokens == 3
            && seen_injects[0].hdr.owner && seen_injects[0].hdr.dirty
            && seen_injects[0].hdr.has_data && seen_injects[0].data == data
            && seen_injects[0].hdr.tag == pkt.hdr.tag,
          "tokens sent home differ");
    end
    seen_injects.delete();

    // Remote line with a tracker way: to that entry
    tc_setup(TOP_ACQUIRE, remote_tracked, AGK_TRACKER, 37, tc_answer);
    check(tc_answer.status == TRS_ALLOCATED, "tracker way not allocated");
    pkt = arrival_pkt(CLS_WB, remote_tracked, 2, 1'b0, 1'b0, '0);
    wb_queue.push_back(pkt);
    wait_until_idle("remote, tracker");
    check(seen_tokens.size() == 1 && seen_injects.size() == 0, "remote tokens not at tracker");
    if (seen_tokens.size() == 1) begin
      check(seen_tokens[0].entry == 37 && seen_tokens[0].pkt == pkt, "tracker delivery differs");
    end
    seen_tokens.delete();

    // Local line held by a home-snoop tracker
    hf_setup(TOP_ACQUIRE, local_tracked, AGK_TRACKER, TRK_HOME_BASE + 3, 0, 1'b0, hf_answer);
    pkt = arrival_pkt(CLS_RSP, local_tracked, 1, 1'b0, 1'b0, '0);
    rsp_queue.push_back(pkt);
    wait_until_idle("local, tracker");
    check(
        seen_tokens.size() == 1 && seen_tokens[0].entry == TRK_HOME_BASE + 3
          && seen_tokens[0].pkt == pkt,
        "local tokens not at the home-snoop tracker");
    seen_tokens.delete();
    hf_expect(local_tracked, TRS_OK, NUM_TOKENS, 1'b1, 1'b0);

    // Sink: clean tokens in one return, then the owner with dirty data
    hf_home_count(local_sink, 5, 1'b0, 1'b0, 4);
    ops_before = filter_ops;
    returns_before = filter_returns;
    wb_queue.push_back(arrival_pkt(CLS_WB, local_sink, 2, 1'b0, 1'b0, '0));
    wait_until_idle("sink, clean");
    check(filter_ops - ops_before == 1 && filter_returns - returns_before == 1, $sformatf(
          "clean tokens took %0d home filter operations, %0d returns", filter_ops - ops_before,
          filter_returns - returns_before));
    hf_expect(local_sink, TRS_OK, 7, 1'b0, 1'b0);

    // The last token home without data frees the way in the same return
    ops_before = filter_ops;
    wb_queue.push_back(arrival_pkt(CLS_WB, local_sink, 1, 1'b0, 1'b0, '0));
    wait_until_idle("sink, last token");
    check(filter_ops - ops_before == 1, "last clean token took more than one operation");
    hf_expect(local_sink, TRS_MISS, 0, 1'b0, 1'b0);
    hf_home_count(local_sink, 7, 1'b0, 1'b0, 4);
    hold_acks = 1'b1;
    data      = random_data();
    wb_queue.push_back(arrival_pkt(CLS_WB, local_sink, 1, 1'b1, 1'b1, data));
    waited = 0;
    while (seen_writes.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(
        seen_writes.size() == 1 && seen_writes[0].addr == local_sink && seen_writes[0].data == data,
        "dirty line not written home");
    repeat (20) @(posedge clk);
    hf_expect(local_sink, TRS_OK, NUM_TOKENS, 1'b1, 1'b1);
    check(!idle, "idle while a write is pending");
    hold_acks = 1'b0;
    wait_until_idle("sink, dirty");
    hf_expect(local_sink, TRS_MISS, 0, 1'b0, 1'b0);
    seen_writes.delete();

    // Way held by an engine entry: the packet waits, then sinks
    hf_home_count(local_engine, 4, 1'b1, 1'b1, 9);
    rsp_queue.push_back(arrival_pkt(CLS_RSP, local_engine, 3, 1'b0, 1'b0, '0));
    repeat (300) @(posedge clk);
    check(!idle, "idle while a packet waits for an engine way");
    hf_setup(TOP_RELEASE, local_engine, AGK_ENGINE, 9, 4, 1'b1, hf_answer);
    wait_until_idle("engine way");
    hf_expect(local_engine, TRS_OK, 7, 1'b1, 1'b0);

    // Home count over eight: error, count stays at eight
    hf_home_count(local_over, 7, 1'b1, 1'b0, 12);
    rsp_queue.push_back(arrival_pkt(CLS_RSP, local_over, 3, 1'b0, 1'b0, '0));
    wait_until_idle("overflow");
    check(
        seen_errors.size() == 1 && seen_errors[0].code == ERR_TOKENS_CODE
          && seen_errors[0].addr == local_over,
        "overflow not reported");
    hf_expect(local_over, TRS_MISS, 0, 1'b0, 1'b0);
    seen_errors.delete();

    // Packet over eight tokens, counted as eight
    pkt = arrival_pkt(CLS_RSP, remote_free, 8, 1'b0, 1'b0, '0);
    pkt.hdr.tokens = 4'd11;
    rsp_queue.push_back(pkt);
    wait_until_idle("packet over eight");
    check(seen_errors.size() == 1 && seen_errors[0].addr == remote_free,
          "packet over eight not reported");
    check(seen_injects.size() == 1 && seen_injects[0].hdr.tokens == NUM_TOKENS,
          "packet over eight not sent home with eight");
    seen_errors.delete();
    seen_injects.delete();

    // Dirty line of a home-snoop tracker
    begin
      tsy_home_write_t write;
      write.entry  = TRK_IDX_W'(TRK_HOME_BASE + 7);
      write.addr   = local_write;
      write.poison = 1'b0;
      write.data   = random_data();
      hw_queue.push_back(write);
      wait_until_idle("home write");
      check(
          seen_writes.size() == 1 && seen_writes[0].addr == local_write
            && seen_writes[0].data == write.data,
          "home write not written");
      check(seen_done.size() == 1 && seen_done[0] == TRK_HOME_BASE + 7, "home write not done");
      hf_expect(local_write, TRS_MISS, 0, 1'b0, 1'b0);
      seen_writes.delete();
      seen_done.delete();
    end

    // Fenced filter set: dirty data still reaches memory, the tokens are
    // reported. Last, because the set stays fenced.
    hf_home_count(local_fenced, 6, 1'b0, 1'b0, 14);
    hf_fence(local_fenced);
    data = random_data();
    wb_queue.push_back(arrival_pkt(CLS_WB, local_fenced, 2, 1'b1, 1'b1, data));
    wait_until_idle("fenced set");
    check(
        seen_writes.size() == 1 && seen_writes[0].addr == local_fenced
          && seen_writes[0].data == data,
        "dirty line of a fenced set not written home");
    check(
        seen_errors.size() == 1 && seen_errors[0].code == ERR_TOKENS_CODE
          && seen_errors[0].addr == local_fenced,
        "tokens of a fenced set not reported");
    check(seen_tokens.size() == 0 && seen_injects.size() == 0, "tokens of a fenced set went on");
    hf_expect(local_fenced, TRS_POISON, 0, 1'b0, 1'b0);
    seen_writes.delete();
    seen_errors.delete();
    check(seen_errors.size() == 0 && seen_tokens.size() == 0 && seen_injects.size() == 0,
          "unexpected output at the end");
    expect_no_kick("empty table");
  endtask

  // ===========================================================================
  // Rule 5a: tokens of a local line that another socket requests
  // ===========================================================================

  // Wait for a kick or for a number of cycles without one
  task automatic expect_kick(line_t addr, int s, int k, bit write, string what); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (seen_kicks.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(seen_kicks.size() == 1, $sformatf("%s: %0d kicks, expected one", what, seen_kicks.size()
          ));
    if (seen_kicks.size() != 0) begin
      check(
          seen_kicks[0].addr == addr && seen_kicks[0].active
            && seen_kicks[0].socket == SOCKET_W'(s) && seen_kicks[0].slot == PSLOT_W'(k)
            && seen_kicks[0].write == write,
          $sformatf(
          "%s: kick %p, expected line %h socket %0d slot %0d write %0b",
          what,
          seen_kicks[0],
          addr,
          s,
          k,
          write
          ));
    end
    seen_kicks.delete();
  endtask

  task automatic expect_no_kick(string what); /*verilator no_inline_task*/
    check(seen_kicks.size() == 0, $sformatf("%s: unexpected kick", what));
    seen_kicks.delete();
  endtask

  task automatic run_persist(); /*verilator no_inline_task*/
    line_t                    local_other;
    line_t                    local_own;
    line_t                    local_none;
    line_t                    local_tracked;
    line_t                    local_dirty;
    line_t                    local_engine;
    line_t                    remote_other;
    line_t                    full_lines    [4];
    logic        [LINE_W-1:0] data;
    tsy_hf_rsp_t              hf_answer;
    tsy_pkt_t                 pkt;
    int                       waited;

    local_other   = random_line(1'b1);
    local_own     = random_line(1'b1);
    local_none    = random_line(1'b1);
    local_tracked = random_line(1'b1);
    local_dirty   = random_line(1'b1);
    local_engine  = random_line(1'b1);
    remote_other  = random_line(1'b0);
    set_table(local_other, 1'b1, 5, 2, 1'b1);
    set_table(local_own, 1'b1, SOCKET, 1, 1'b1);
    set_table(local_tracked, 1'b1, 0, PT_RECALL_SLOT, 1'b0);
    set_table(local_dirty, 1'b1, 3, 0, 1'b0);
    set_table(local_engine, 1'b1, 7, 3, 1'b1);
    set_table(remote_other, 1'b1, 1, 0, 1'b1);

    // Another socket's write: sunk as usual, then a kick
    hf_home_count(local_other, 3, 1'b0, 1'b0, 4);
    rsp_queue.push_back(arrival_pkt(CLS_RSP, local_other, 2, 1'b0, 1'b0, '0));
    wait_until_idle("local, other socket");
    hf_expect(local_other, TRS_OK, 5, 1'b0, 1'b0);
    expect_kick(local_other, 5, 2, 1'b1, "local, other socket");

    // The own socket's request or none: sunk, no kick
    hf_home_count(local_own, 2, 1'b0, 1'b0, 5);
    wb_queue.push_back(arrival_pkt(CLS_WB, local_own, 1, 1'b0, 1'b0, '0));
    hf_home_count(local_none, 4, 1'b1, 1'b0, 6);
    rsp_queue.push_back(arrival_pkt(CLS_RSP, local_none, 1, 1'b0, 1'b0, '0));
    wait_until_idle("local, own socket or none");
    hf_expect(local_own, TRS_OK, 3, 1'b0, 1'b0);
    hf_expect(local_none, TRS_OK, 5, 1'b1, 1'b0);
    expect_no_kick("local, own socket or none");

    // Way of a home-snoop tracker: handed over, and a kick as well
    hf_setup(TOP_ACQUIRE, local_tracked, AGK_TRACKER, TRK_HOME_BASE + 5, 0, 1'b0, hf_answer);
    pkt = arrival_pkt(CLS_WB, local_tracked, 2, 1'b0, 1'b0, '0);
    wb_queue.push_back(pkt);
    wait_until_idle("local, tracker");
    check(
        seen_tokens.size() == 1 && seen_tokens[0].entry == TRK_HOME_BASE + 5
          && seen_tokens[0].pkt == pkt,
        "tokens not handed to the home-snoop tracker");
    seen_tokens.delete();
    expect_kick(local_tracked, 0, PT_RECALL_SLOT, 1'b0, "local, tracker");

    // Owner token with dirty data: written home as usual, and a kick
    hf_home_count(local_dirty, 6, 1'b0, 1'b0, 7);
    data = random_data();
    rsp_queue.push_back(arrival_pkt(CLS_RSP, local_dirty, 2, 1'b1, 1'b1, data));
    wait_until_idle("local, dirty");
    check(
        seen_writes.size() == 1 && seen_writes[0].addr == local_dirty && seen_writes[0].data == data,
        "dirty line not written home");
    seen_writes.delete();
    hf_expect(local_dirty, TRS_MISS, 0, 1'b0, 1'b0);
    expect_kick(local_dirty, 3, 0, 1'b0, "local, dirty");

    // Way of an engine entry: the kick follows the sink, not the arrival
    hf_home_count(local_engine, 5, 1'b1, 1'b1, 9);
    wb_queue.push_back(arrival_pkt(CLS_WB, local_engine, 1, 1'b0, 1'b0, '0));
    repeat (200) @(posedge clk);
    expect_no_kick("local, engine way held");
    hf_setup(TOP_RELEASE, local_engine, AGK_ENGINE, 9, 5, 1'b1, hf_answer);
    wait_until_idle("local, engine way");
    hf_expect(local_engine, TRS_OK, 6, 1'b1, 1'b0);
    expect_kick(local_engine, 7, 3, 1'b1, "local, engine way");

    // Remote line: no lookup and no kick, sent home by rule 5c
    rsp_queue.push_back(arrival_pkt(CLS_RSP, remote_other, 1, 1'b0, 1'b0, '0));
    wait_until_idle("remote, other socket");
    check(seen_injects.size() == 1 && seen_injects[0].hdr.addr == remote_other,
          "remote line not sent home");
    seen_injects.delete();
    expect_no_kick("remote, other socket");
    check(!lookups_of.exists(remote_other), "remote line looked up");

    // Engine holds off kicks: the packets are sunk meanwhile, and every kick
    // waits in its slot until the engine takes it, one a line
    hold_kicks = 1'b1;
    foreach (full_lines[i]) begin
      full_lines[i] = random_line(1'b1);
      set_table(full_lines[i], 1'b1, (SOCKET + 1 + i) % NUM_SOCKETS, i, 1'(i % 2));
      hf_home_count(full_lines[i], 1, 1'b0, 1'b0, 10 + i);
    end
    foreach (full_lines[i]) begin
      rsp_queue.push_back(arrival_pkt(CLS_RSP, full_lines[i], 3, 1'b0, 1'b0, '0));
    end
    waited = 0;
    while ((rsp_queue.size() != 0 || rsp_valid || !kick_valid) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (100) @(posedge clk);
    foreach (full_lines[i]) begin
      hf_expect(full_lines[i], TRS_OK, 4, 1'b0, 1'b0);
    end
    check(!idle, "idle with kicks waiting");
    hold_kicks = 1'b0;
    wait_until_idle("kicks held");
    check(seen_kicks.size() == $size(full_lines), $sformatf(
          "%0d kicks after the queue was full, expected %0d", seen_kicks.size(), $size(full_lines)));
    foreach (full_lines[j]) begin
      int found;
      found = 0;
      foreach (seen_kicks[i]) begin
        found += int'(kick_fits(seen_kicks[i], full_lines[j]));
      end
      check(found == 1, $sformatf("line %h: %0d kicks after the queue was full, expected one",
                                  full_lines[j], found));
    end
    seen_kicks.delete();
    check(seen_errors.size() == 0 && seen_tokens.size() == 0 && seen_injects.size() == 0,
          "unexpected output at the end");
  endtask

  // ===========================================================================
  // Random traffic against a token count per line
  // ===========================================================================

  task automatic random_setup(int count); /*verilator no_inline_task*/
    tsy_tc_rsp_t tc_answer;
    tsy_hf_rsp_t hf_answer;
    for (int i = 0; i < count; i++) begin
      line_info_t info;
      bit         taken;
      info.kind              = line_kind_e'($urandom_range(0, 4));
      info.addr              = random_line(info.kind >= LINE_LOCAL_TRACKER);
      info.got_tokens        = 0;
      info.got_owner         = 0;
      info.dirty             = 1'($urandom_range(0, 1));
      info.data              = random_data();
      info.engine_release_at = 0;
      info.packets           = 0;
      taken                  = 1'b0;
      foreach (lines[j]) begin
        taken |= (lines[j].addr == info.addr);
      end
      if (taken) begin
        continue;
      end
      unique case (info.kind)
        LINE_REMOTE_TRACKER: begin
          info.entry = $urandom_range(0, TRK_HOME_BASE - 1);
          tc_setup(TOP_ACQUIRE, info.addr, AGK_TRACKER, info.entry, tc_answer);
          if (tc_answer.status != TRS_ALLOCATED) begin
            continue;
          end
          info.out_tokens = $urandom_range(1, 8);
          info.owner_out  = 1'($urandom_range(0, 1));
        end
        LINE_REMOTE_FREE: begin
          info.entry      = 0;
          info.out_tokens = $urandom_range(1, 8);
          info.owner_out  = 1'($urandom_range(0, 1));
        end
        LINE_LOCAL_TRACKER: begin
          info.entry = TRK_HOME_BASE + $urandom_range(0, TRK_SNOOP_RSV - 1);
          hf_setup(TOP_ACQUIRE, info.addr, AGK_TRACKER, info.entry, 0, 1'b0, hf_answer);
          if (hf_answer.status != TRS_ALLOCATED) begin
            continue;
          end
          info.out_tokens = $urandom_range(1, 8);
          info.owner_out  = 1'($urandom_range(0, 1));
        end
        default: begin
          info.entry      = $urandom_range(0, RQE_ENTRIES - 1);
          info.out_tokens = $urandom_range(1, 8);
          info.owner_out  = (info.out_tokens == 8) ? 1'b1 : 1'($urandom_range(0, 1));
          hf_setup(TOP_ACQUIRE, info.addr, AGK_ENGINE, info.entry, 0, 1'b0, hf_answer);
          if (hf_answer.status != TRS_ALLOCATED) begin
            continue;
          end
          if (info.kind == LINE_LOCAL_ENGINE) begin
            hf_setup(TOP_WRITE, info.addr, AGK_ENGINE, info.entry, 8 - info.out_tokens,
                     !info.owner_out, hf_answer);
            info.engine_release_at = $urandom_range(50, 600);
          end else begin
            hf_setup(TOP_RELEASE, info.addr, AGK_ENGINE, info.entry, 8 - info.out_tokens,
                     !info.owner_out, hf_answer);
          end
        end
      endcase

      // Another socket's persistent request, the own socket's, or none
      unique case ($urandom_range(
          0, 4
      ))
        0, 1: begin
          set_table(info.addr, 1'b1, (SOCKET + $urandom_range(1, NUM_SOCKETS - 1)) % NUM_SOCKETS,
                    $urandom_range(0, PT_ENTRIES - 1), 1'($urandom_range(0, 1)));
        end
        2:
        set_table(info.addr, 1'b1, SOCKET, $urandom_range(0, PT_SLOTS - 1), 1'($urandom_range(0, 1
                  )));
        default: begin
        end
      endcase
      lines.push_back(info);
    end
  endtask

  // Each line's tokens come back in one to three packets, shuffled
  task automatic random_traffic(int writes); /*verilator no_inline_task*/
    tsy_pkt_t        all   [$];
    tsy_home_write_t write;
    foreach (lines[i]) begin
      int left;
      int parts;
      int owner_part;
      left       = lines[i].out_tokens;
      parts      = $urandom_range(1, (left < 3) ? left : 3);
      owner_part = $urandom_range(0, parts - 1);
      for (int p = 0; p < parts; p++) begin
        int count;
        bit owner;
        count = (p == parts - 1) ? left : $urandom_range(1, left - (parts - 1 - p));
        left -= count;
        owner = lines[i].owner_out && (p == owner_part);
        lines[i].packets++;
        all.push_back(arrival_pkt(
                      ($urandom_range(
                          0, 1
                      ) != 0) ? CLS_RSP : CLS_WB,
                      lines[i].addr,
                      count,
                      owner,
                      lines[i].dirty,
                      lines[i].data
                      ));
      end
    end
    all.shuffle();
    foreach (all[i]) begin
      if (all[i].hdr.cls == CLS_RSP) begin
        rsp_queue.push_back(all[i]);
      end else begin
        wb_queue.push_back(all[i]);
      end
    end
    for (int i = 0; i < writes; i++) begin
      write.entry  = TRK_IDX_W'(TRK_HOME_BASE + (i % TRK_SNOOP_RSV));
      write.addr   = random_line(1'b1);
      write.poison = 1'($urandom_range(0, 1));
      write.data   = random_data();
      hw_queue.push_back(write);
      lines.push_back('{addr: write.addr, kind: LINE_LOCAL_TRACKER,
                      entry: -1 - int'(write.entry), out_tokens: 0, owner_out: 1'b0,
                      dirty: 1'b1, data: write.data, got_tokens: 0, got_owner: 0,
                      engine_release_at: 0, packets: 0});
    end
  endtask

  function automatic int line_index(line_t addr); /*verilator no_inline_task*/
    foreach (lines[i]) begin
      if (lines[i].addr == addr && lines[i].entry >= -1) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic random_check(int writes); /*verilator no_inline_task*/
    tsy_hf_rsp_t hf_answer;
    int          writes_expected;

    foreach (seen_tokens[i]) begin
      int k;
      k = line_index(seen_tokens[i].pkt.hdr.addr);
      if (k < 0 || !(lines[k].kind inside {LINE_REMOTE_TRACKER, LINE_LOCAL_TRACKER})) begin
        fail($sformatf(
             "tokens for %h at tracker %0d", seen_tokens[i].pkt.hdr.addr, seen_tokens[i].entry));
        continue;
      end
      check(int'(seen_tokens[i].entry) == lines[k].entry, "tracker entry differs");
      lines[k].got_tokens += int'(seen_tokens[i].pkt.hdr.tokens);
      lines[k].got_owner += int'(seen_tokens[i].pkt.hdr.owner);
      if (seen_tokens[i].pkt.hdr.owner) begin
        check(seen_tokens[i].pkt.data == lines[k].data, "tracker data differs");
      end
    end
    foreach (seen_injects[i]) begin
      int k;
      k = line_index(seen_injects[i].hdr.addr);
      if (k < 0 || lines[k].kind != LINE_REMOTE_FREE) begin
        fail($sformatf("tokens for %h sent home", seen_injects[i].hdr.addr));
        continue;
      end
      lines[k].got_tokens += int'(seen_injects[i].hdr.tokens);
      lines[k].got_owner += int'(seen_injects[i].hdr.owner);
      if (seen_injects[i].hdr.owner) begin
        check(seen_injects[i].data == lines[k].data && seen_injects[i].hdr.dirty == lines[k].dirty,
              "data sent home differs");
      end
    end

    // Sunk lines are freed, dirty ones written once
    writes_expected = 0;
    foreach (lines[i]) begin
      if (lines[i].entry < -1) begin
        writes_expected++;
        continue;
      end
      if (lines[i].kind inside {LINE_LOCAL_SINK, LINE_LOCAL_ENGINE}) begin
        hf_expect(lines[i].addr, TRS_MISS, 0, 1'b0, 1'b0);
        writes_expected += int'(lines[i].owner_out && lines[i].dirty);
      end else begin
        check(
            lines[i].got_tokens == lines[i].out_tokens
              && lines[i].got_owner == int'(lines[i].owner_out),
            $sformatf(
            "line %h kind %s: %0d tokens %0d owner, expected %0d %0d",
            lines[i].addr,
            lines[i].kind.name(),
            lines[i].got_tokens,
            lines[i].got_owner,
            lines[i].out_tokens,
            lines[i].owner_out
            ));
      end
    end
    check(seen_writes.size() == writes_expected, $sformatf(
          "%0d writes, expected %0d", seen_writes.size(), writes_expected));
    foreach (seen_writes[i]) begin
      bit found;
      found = 1'b0;
      foreach (lines[j]) begin
        if (lines[j].addr == seen_writes[i].addr && lines[j].data == seen_writes[i].data) begin
          found = 1'b1;
        end
      end
      check(found, $sformatf("write of %h matches no line", seen_writes[i].addr));
    end
    // One lookup for every local packet, and a kick for each one whose line
    // another socket holds
    begin
      int kicks_of[line_t];
      int kicks_expected;
      foreach (seen_kicks[i]) begin
        int k;
        k = line_index(seen_kicks[i].addr);
        if (k < 0 || !kick_fits(
                seen_kicks[i], seen_kicks[i].addr
            ) || lines[k].kind inside {LINE_REMOTE_TRACKER, LINE_REMOTE_FREE}) begin
          fail($sformatf("kick %p fits no line", seen_kicks[i]));
          continue;
        end
        kicks_of[seen_kicks[i].addr] = kicks_of.exists(seen_kicks[i].addr) ?
            kicks_of[seen_kicks[i].addr] + 1 : 1;
      end
      kicks_expected = 0;
      foreach (lines[i]) begin
        int lookups;
        int kicks;
        int wanted;
        bit local_line;
        if (lines[i].entry < -1) begin
          continue;
        end
        local_line = !(lines[i].kind inside {LINE_REMOTE_TRACKER, LINE_REMOTE_FREE});
        lookups = lookups_of.exists(lines[i].addr) ? lookups_of[lines[i].addr] : 0;
        kicks = kicks_of.exists(lines[i].addr) ? kicks_of[lines[i].addr] : 0;
        wanted = (local_line && kick_fits(table_answer(lines[i].addr), lines[i].addr)) ?
            lines[i].packets : 0;
        kicks_expected += wanted;
        check(lookups == (local_line ? lines[i].packets : 0), $sformatf(
              "line %h: %0d table lookups for %0d packets", lines[i].addr, lookups, lines[i].packets
              ));
        check(kicks == wanted, $sformatf(
              "line %h: %0d kicks, expected %0d", lines[i].addr, kicks, wanted));
      end
      $display("kicks %0d of %0d", seen_kicks.size(), kicks_expected);
    end
    check(seen_errors.size() == 0, "error reported in random traffic");
    $display(
        "lines %0d, to trackers %0d, sent home %0d, writes %0d, engine retries %0d, port retries %0d",
        lines.size(), seen_tokens.size(), seen_injects.size(), seen_writes.size(), busy_engine,
        busy_port);
    check(seen_done.size() == writes, $sformatf(
          "%0d home writes done, expected %0d", seen_done.size(), writes));
  endtask

  task automatic run_random(int count, int writes);
    random_setup(count);
    random_traffic(writes);
    // Engine entries let go of their ways at random times
    fork
      begin
        int start;
        start = cycle;
        foreach (lines[i]) begin
          if (lines[i].kind == LINE_LOCAL_ENGINE) begin
            tsy_hf_rsp_t answer;
            while (cycle - start < lines[i].engine_release_at) begin
              @(posedge clk);
            end
            hf_setup(TOP_RELEASE, lines[i].addr, AGK_ENGINE, lines[i].entry,
                     8 - lines[i].out_tokens, !lines[i].owner_out, answer);
            check(answer.status == TRS_OK, "engine release");
          end
        end
      end
    join
    wait_until_idle("random traffic");
    random_check(writes);
  endtask

  // ===========================================================================
  // Two token errors in one cycle
  // ===========================================================================

  // A home count over eight is found when the filter answers, and a packet
  // over eight when it is taken. Each round offsets the second packet by one
  // more cycle, so that some round lands both errors in one cycle.
  localparam int unsigned ERROR_ROUNDS = 48;

  line_t       over_lines    [line_t];
  int          packet_over_at[int];
  int          home_over_at  [int];

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready && (int'(wb_pkt.hdr.tokens) > NUM_TOKENS)) begin
      packet_over_at[cycle] = 1;
    end
    if (rst_n && hf_rsp_valid[HF_PORT_ARRIVAL] && hf_rsp_ready[HF_PORT_ARRIVAL]
        && over_lines.exists(hf_rsp[HF_PORT_ARRIVAL].addr)) begin
      over_lines.delete(hf_rsp[HF_PORT_ARRIVAL].addr);
      home_over_at[cycle] = 1;
    end
  end

  task automatic run_error_count(); /*verilator no_inline_task*/
    int reported;
    int both;
    for (int round = 0; round < ERROR_ROUNDS; round++) begin
      line_t    home_line;
      tsy_pkt_t pkt;
      do begin
        home_line = random_line(1'b1);
      end while (over_lines.exists(home_line));
      hf_home_count(home_line, 7, 1'b1, 1'b0, 12);
      over_lines[home_line] = home_line;
      rsp_queue.push_back(arrival_pkt(CLS_RSP, home_line, 3, 1'b0, 1'b0, '0));
      repeat (round) @(posedge clk);
      pkt            = arrival_pkt(CLS_WB, random_line(1'b0), 8, 1'b0, 1'b0, '0);
      pkt.hdr.tokens = TOKEN_W'(11);
      wb_queue.push_back(pkt);
      wait_until_idle("token errors");
      hf_expect(home_line, TRS_MISS, 0, 1'b0, 1'b0);
    end

    both = 0;
    foreach (home_over_at[c]) begin
      if (packet_over_at.exists(c)) begin
        both++;
      end
    end
    reported = 0;
    foreach (seen_errors[i]) begin
      check(seen_errors[i].code == ERR_TOKENS_CODE, $sformatf(
            "error code %h, expected %h", seen_errors[i].code, ERR_TOKENS_CODE));
      reported += int'(seen_errors[i].extra) + 1;
    end
    $display("token errors: %0d rounds, %0d cycles with both, %0d records, %0d counted",
             ERROR_ROUNDS, both, seen_errors.size(), reported);
    check(home_over_at.size() == ERROR_ROUNDS && packet_over_at.size() == ERROR_ROUNDS,
          "not every error event was seen at the ports");
    check(both > 0, "no round put both errors in one cycle");
    check(reported == 2 * ERROR_ROUNDS, $sformatf(
          "%0d token errors counted, expected %0d", reported, 2 * ERROR_ROUNDS));
    check(seen_injects.size() == ERROR_ROUNDS, "packets over eight not sent home");
    check(seen_tokens.size() == 0, "unexpected tracker delivery");
  endtask

  // ===========================================================================
  // Write acknowledges that match no waiting write buffer
  // ===========================================================================

  task automatic force_ack(int wbuf); /*verilator no_inline_task*/
    acks_due.push_back('{wbuf: wbuf, due: cycle, forced: 1'b1});
  endtask

  task automatic wait_forced_acks(); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while ((acks_due.size() > 0 || ack_valid) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(acks_due.size() == 0 && !ack_valid, "forced acknowledges not taken");
    repeat (20) @(posedge clk);
  endtask

  // The write of the first buffer seen, with its due acknowledge taken back
  task automatic take_write(output int wbuf); /*verilator no_inline_task*/
    int waited;
    waited = 0;
    while (seen_writes.size() == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(seen_writes.size() == 1 && acks_due.size() == 1, "write to the local home not seen");
    wbuf = (seen_writes.size() > 0) ? seen_writes[0].wbuf : 0;
    acks_due.delete();
  endtask

  task automatic run_stray_acks(); /*verilator no_inline_task*/
    line_t           local_sink;
    line_t           local_write;
    line_t           local_early;
    tsy_home_write_t write;
    int              ops_before;
    int              wbuf;
    int              waited;

    // Nothing open
    ops_before = filter_ops;
    force_ack(0);
    force_ack(7);
    force_ack(FILTER_WBUFS - 1);
    wait_forced_acks();
    check(idle && seen_done.size() == 0 && clears == 0 && filter_ops == ops_before
          && seen_errors.size() == 0, "acknowledges to idle write buffers acted on");

    // Sink write acknowledged twice: one write-pending clear
    hold_acks  = 1'b1;
    local_sink = random_line(1'b1);
    hf_home_count(local_sink, 7, 1'b0, 1'b0, 4);
    wb_queue.push_back(arrival_pkt(CLS_WB, local_sink, 1, 1'b1, 1'b1, random_data()));
    take_write(wbuf);
    force_ack(wbuf);
    force_ack(wbuf);
    wait_forced_acks();
    wait_until_idle("sink write acknowledged twice");
    check(clears == 1, $sformatf("%0d write-pending clears for one write", clears));
    check(seen_done.size() == 0 && seen_errors.size() == 0, "sink write gave a done pulse or error");
    hf_expect(local_sink, TRS_MISS, 0, 1'b0, 1'b0);
    seen_writes.delete();

    // Home-snoop write acknowledged twice: one done pulse
    local_write = random_line(1'b1);
    write.entry  = TRK_IDX_W'(TRK_HOME_BASE + 7);
    write.addr   = local_write;
    write.poison = 1'b0;
    write.data   = random_data();
    hw_queue.push_back(write);
    take_write(wbuf);
    force_ack(wbuf);
    force_ack(wbuf);
    wait_forced_acks();
    wait_until_idle("home write acknowledged twice");
    check(seen_done.size() == 1 && seen_done[0] == TRK_HOME_BASE + 7, $sformatf(
          "%0d done pulses for one home write", seen_done.size()));
    check(clears == 1, "home write cleared write-pending");
    seen_writes.delete();
    seen_done.delete();

    // Acknowledge before the request has left: the buffer waits for the real one
    hold_acks     = 1'b0;
    hold_requests = 1'b1;
    local_early   = random_line(1'b1);
    write.entry   = TRK_IDX_W'(TRK_HOME_BASE + 9);
    write.addr    = local_early;
    write.data    = random_data();
    hw_queue.push_back(write);
    waited = 0;
    wbuf   = -1;
    while (wbuf < 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
      foreach (data_seen[w]) begin
        if (data_seen[w]) wbuf = w;
      end
    end
    check(wbuf >= 0, "write data of the held request not seen");
    if (wbuf < 0) return;
    force_ack(wbuf);
    wait_forced_acks();
    check(seen_done.size() == 0 && !idle, "acknowledge before the request ended the write");
    hold_requests = 1'b0;
    wait_until_idle("early acknowledge");
    check(seen_writes.size() == 1 && seen_done.size() == 1 && seen_done[0] == TRK_HOME_BASE + 9,
          $sformatf("early acknowledge: %0d writes, %0d done pulses", seen_writes.size(),
                    seen_done.size()));
    hf_expect(local_write, TRS_MISS, 0, 1'b0, 1'b0);
    hf_expect(local_early, TRS_MISS, 0, 1'b0, 1'b0);
    seen_writes.delete();
    seen_done.delete();
    check(seen_errors.size() == 0 && clears == 1, "stray acknowledges recorded or cleared");
  endtask

  // Remote packets at full rate through the token cache lookup
  task automatic run_throughput(); /*verilator no_inline_task*/
    int  packets;
    real rate;
    packets = 600;
    for (int i = 0; i < packets; i++) begin
      tsy_pkt_t pkt;
      pkt = arrival_pkt(CLS_RSP, random_line(1'b0), 1, 1'b0, 1'b0, '0);
      if (i % 2 == 0) begin
        rsp_queue.push_back(pkt);
      end else begin
        pkt.hdr.cls = CLS_WB;
        wb_queue.push_back(pkt);
      end
    end
    wait_until_idle("throughput");
    rate = real'(accepted) / real'(last_accept - first_accept + 1);
    $display("arrival throughput: %0d packets in %0d cycles, %0.2f a cycle", accepted,
             last_accept - first_accept + 1, rate);
    check(seen_injects.size() == packets, "throughput packets lost");
    check(rate >= 0.9, "fewer than 0.9 packets a cycle through the lookup");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int timeout;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    void'($urandom(seed));
    errors         = 0;
    checks         = 0;
    busy_engine    = 0;
    busy_port      = 0;
    cycle          = 0;
    accepted       = 0;
    first_accept   = -1;
    last_accept    = 0;
    hold_acks      = 1'b0;
    hold_requests  = 1'b0;
    clears         = 0;
    hold_kicks     = 1'b0;
    kick_ready_pct = 100;
    valid_pct      = 100;
    ready_pct      = 100;
    ack_min        = 4;
    ack_max        = 40;
    foreach (req_seen[w]) begin
      req_seen[w]  = 1'b0;
      data_seen[w] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    while (!tc_ready || !hf_ready) begin
      @(posedge clk);
    end

    fork
      begin
        case (test_name)
          "directed": run_directed();
          "persist": run_persist();
          "random": begin
            valid_pct = 80;
            ready_pct = 80;
            run_random(60, 12);
          end
          "stall": begin
            valid_pct = 50;
            ready_pct = 15;
            ack_min = 40;
            ack_max = 300;
            kick_ready_pct = 15;
            run_random(60, 40);
          end
          "throughput": run_throughput();
          "error_count": run_error_count();
          "stray_acks": run_stray_acks();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        timeout = 0;
        while (timeout < WATCHDOG) begin
          @(posedge clk);
          timeout++;
        end
        fail("watchdog");
      end
    join_any

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
