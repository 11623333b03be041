// =============================================================================
// tb_rxbuf.sv : receive buffer against a sender and queue model
// =============================================================================

module tb_rxbuf;

  import tsy_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned HDR_CHK_W = tsy_secded_pkg::check_bits(HDR_W);
  localparam int unsigned LINE_CHK_W = tsy_secded_pkg::check_bits(LINE_W);
  localparam int unsigned CXS_CRD = CXS_MAX_CREDIT;
  localparam int unsigned DRAIN_MAX = 20000;
  localparam int unsigned ECC_BURST_CYCLES = 150;

  // Initial credits announced by the receiver
  localparam int unsigned HDR_RSV_INIT[NUM_CQ] = '{
      RXB_HDR_RSV_REQ,
      RXB_HDR_RSV_REQ,
      RXB_HDR_RSV_REQ,
      RXB_HDR_RSV_PER,
      RXB_HDR_RSV_RSP,
      RXB_HDR_RSV_WB
  };
  localparam int unsigned DATA_RSV_INIT[NUM_DQ] = '{RXB_DATA_RSV_RSP, RXB_DATA_RSV_WB};

  typedef struct {
    tsy_hdr_t          hdr;
    logic [LINE_W-1:0] line;
    int                cq;
    bit                stored;
    bit                end_error;
    bit                data_perr;
    int                hdr_flips;
    int                line_flips;
    int unsigned       end_cycle;
  } tb_pkt_t;

  typedef struct {
    int           due;
    tsy_crd_cnt_t amount;
  } tb_return_t;

  typedef struct {
    int unsigned target;
    int unsigned index;
    int unsigned flips;
  } tb_flip_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                link_en;
  logic                                rx_flit_valid;
  logic          [         FLIT_W-1:0] rx_flit_data;
  tsy_cxs_cntl_t                       rx_flit_cntl;
  logic          [CHUNKS_PER_FLIT-1:0] rx_flit_chunk_perr;
  logic                                rx_flit_cntl_perr;
  logic                                rx_slot_free;
  logic          [         NUM_CQ-1:0] pkt_valid;
  tsy_pkt_t      [         NUM_CQ-1:0] pkt;
  logic          [         NUM_CQ-1:0] pkt_pop;
  tsy_crd_cnt_t                        rtn_owed;
  tsy_crd_cnt_t                        rtn_taken;
  logic                                peer_crd_valid;
  tsy_crd_cnt_t                        peer_crd;
  logic                                peer_init_valid;
  tsy_crd_init_t                       peer_init;
  logic                                peer_up;
  tsy_link_err_t                       err;
  logic                                link_down_req;
  logic                                rx_empty;

  tsy_rx_buffer dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .link_en_i           (link_en),
      .rx_flit_valid_i     (rx_flit_valid),
      .rx_flit_data_i      (rx_flit_data),
      .rx_flit_cntl_i      (rx_flit_cntl),
      .rx_flit_chunk_perr_i(rx_flit_chunk_perr),
      .rx_flit_cntl_perr_i (rx_flit_cntl_perr),
      .rx_slot_free_o      (rx_slot_free),
      .pkt_valid_o         (pkt_valid),
      .pkt_o               (pkt),
      .pkt_pop_i           (pkt_pop),
      .rtn_owed_o          (rtn_owed),
      .rtn_taken_i         (rtn_taken),
      .peer_crd_valid_o    (peer_crd_valid),
      .peer_crd_o          (peer_crd),
      .peer_init_valid_o   (peer_init_valid),
      .peer_init_o         (peer_init),
      .peer_up_o           (peer_up),
      .err_o               (err),
      .link_down_req_o     (link_down_req),
      .rx_empty_o          (rx_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Test state
  // ===========================================================================

  string test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;

  // Traffic shape
  int unsigned run_cycles;
  int unsigned flit_pct;
  int unsigned data_pct;
  int unsigned link_pct;
  int unsigned pop_pct;
  int unsigned max_starts;
  int unsigned end_error_pct;
  int unsigned data_perr_pct;
  int unsigned flip_pct;
  bit single_flips;
  bit prefer_bank0;
  bit pops_held;
  bit source_on;

  // Sender credits
  int hdr_rsv[NUM_CQ];
  int hdr_shared;
  int data_rsv[NUM_DQ];
  int data_shared;
  int bank_crd[RXB_HDR_BANKS];
  int cxs_crd;
  tb_return_t returns[$];

  // Packer state
  bit have_next;
  tb_pkt_t next_pkt;
  bit carry_valid;
  tb_pkt_t carry_pkt;
  int carry_left;
  logic [CHUNKS_PER_FLIT-1:0][HDR_W-1:0] carry_chunks;
  logic [CHUNKS_PER_FLIT-1:0] carry_perr;
  bit need_lc_up;
  tsy_crd_init_t lc_up_value;
  bit lc_up_expected;

  // Expected packets per credit queue, with their fate
  tb_pkt_t expect_q[NUM_CQ][$];

  // Statistics and expected counts
  int unsigned flits_sent;
  int unsigned starts_sent;
  int unsigned credit_stalls;
  int unsigned delivered;
  int unsigned dropped_seen;
  longint crd_sent[NUM_CQ + RXB_HDR_BANKS + NUM_DQ];
  longint crd_seen[NUM_CQ + RXB_HDR_BANKS + NUM_DQ];
  int unsigned exp_data_parity;
  int unsigned seen_data_parity;
  int unsigned exp_end_error;
  int unsigned seen_end_error;
  int unsigned most_end_error;
  int unsigned exp_fatal;
  int unsigned seen_fatal;
  int unsigned exp_corrected;
  int unsigned seen_corrected;
  int unsigned most_corrected;
  int unsigned exp_uncorrected;
  int unsigned seen_uncorrected;
  int unsigned inits_seen;
  int unsigned latency_min;
  logic [NUM_CQ-1:0] valid_before;
  bit carry_before;

  // Bit flips waiting for their write
  tb_pkt_t flip_wait[$];
  tb_flip_t flip_now[$];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int pct(int unsigned p);
    return ($urandom_range(0, 99) < p) ? 1 : 0;
  endfunction

  function automatic int dq_index(int cq);
    return (cq == int'(CQ_WB)) ? int'(DQ_WB) : int'(DQ_RSP);
  endfunction

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      fail(text);
    end
  endfunction

  // Sender credits back to the link-up values
  function automatic void credits_init();
    for (int q = 0; q < NUM_CQ; q++) begin
      hdr_rsv[q] = HDR_RSV_INIT[q];
    end
    hdr_shared = RXB_HDR_SHARED;
    for (int d = 0; d < NUM_DQ; d++) begin
      data_rsv[d] = DATA_RSV_INIT[d];
    end
    data_shared = RXB_DATA_SHARED;
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_crd[b] = RXB_HDR_PER_BANK;
    end
    returns.delete();
  endfunction

  function automatic bit credits_full();
    bit full;
    full = (hdr_shared == RXB_HDR_SHARED) && (data_shared == RXB_DATA_SHARED);
    for (int q = 0; q < NUM_CQ; q++) begin
      full &= (hdr_rsv[q] == HDR_RSV_INIT[q]);
    end
    for (int d = 0; d < NUM_DQ; d++) begin
      full &= (data_rsv[d] == DATA_RSV_INIT[d]);
    end
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      full &= (bank_crd[b] == RXB_HDR_PER_BANK);
    end
    return full;
  endfunction

  // Returned credits refill the reserve first, the rest goes to the pool
  function automatic void credits_return(tsy_crd_cnt_t amount);
    for (int q = 0; q < NUM_CQ; q++) begin
      for (int n = 0; n < int'(amount.hdr[q]); n++) begin
        if (hdr_rsv[q] < int'(HDR_RSV_INIT[q])) begin
          hdr_rsv[q]++;
        end else begin
          hdr_shared++;
        end
      end
    end
    for (int d = 0; d < NUM_DQ; d++) begin
      for (int n = 0; n < int'(amount.data[d]); n++) begin
        if (data_rsv[d] < int'(DATA_RSV_INIT[d])) begin
          data_rsv[d]++;
        end else begin
          data_shared++;
        end
      end
    end
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      bank_crd[b] += int'(amount.bank[b]);
    end
    check(hdr_shared <= RXB_HDR_SHARED && data_shared <= RXB_DATA_SHARED,
          "more credits returned than granted");
    check(bank_crd[0] <= RXB_HDR_PER_BANK && bank_crd[1] <= RXB_HDR_PER_BANK,
          "more bank credits returned than granted");
  endfunction

  function automatic bit class_credit_ok(tb_pkt_t p);
    if (!p.stored) begin
      return 1'b1;
    end
    if (hdr_rsv[p.cq] == 0 && hdr_shared == 0) begin
      return 1'b0;
    end
    if (p.hdr.has_data && data_rsv[dq_index(p.cq)] == 0 && data_shared == 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void class_credit_take(tb_pkt_t p);
    if (hdr_rsv[p.cq] > 0) begin
      hdr_rsv[p.cq]--;
    end else begin
      hdr_shared--;
    end
    if (p.hdr.has_data) begin
      if (data_rsv[dq_index(p.cq)] > 0) begin
        data_rsv[dq_index(p.cq)]--;
      end else begin
        data_shared--;
      end
    end
  endfunction

  // ===========================================================================
  // Packet source
  // ===========================================================================

  function automatic tb_pkt_t make_pkt(bit lc_up);
    tb_pkt_t             p;
    logic    [HDR_W-1:0] bits;
    int                  kind;

    for (int w = 0; w < HDR_W / 32; w++) begin
      bits[w*32+:32] = $urandom;
    end
    p.hdr = tsy_hdr_t'(bits);
    for (int w = 0; w < LINE_W / 32; w++) begin
      p.line[w*32+:32] = $urandom;
    end
    p.end_error  = 1'b0;
    p.data_perr  = 1'b0;
    p.hdr_flips  = 0;
    p.line_flips = 0;

    // Credits handed back to the packer of the same port
    for (int f = 0; f < NUM_CQ; f++) begin
      p.hdr.crd.hdr[f] = pct(30) ? CRD_RTN_W'($urandom_range(0, CRD_RTN_MAX)) : '0;
    end
    for (int f = 0; f < RXB_HDR_BANKS; f++) begin
      p.hdr.crd.bank[f] = pct(30) ? CRD_RTN_W'($urandom_range(0, CRD_RTN_MAX)) : '0;
    end
    for (int f = 0; f < NUM_DQ; f++) begin
      p.hdr.crd.data[f] = pct(30) ? CRD_RTN_W'($urandom_range(0, CRD_RTN_MAX)) : '0;
    end

    if (lc_up || pct(link_pct)) begin
      p.hdr.cls      = CLS_LINK;
      p.hdr.opcode   = lc_up ? OP_LC_UP : OP_LC_CREDIT;
      p.hdr.has_data = 1'b0;
      p.stored       = 1'b0;
      p.cq           = 0;
      if (lc_up) begin
        p.hdr.addr[$bits(tsy_crd_init_t)-1:0] = lc_up_value;
        p.hdr.tag = TAG_W'(RXB_HDR_PER_BANK - 1);
      end
      return p;
    end

    kind           = $urandom_range(0, 3);
    p.hdr.cls      = tsy_cls_e'(kind);
    p.hdr.lane     = LANE_W'($urandom_range(0, NUM_LANES - 1));
    p.hdr.opcode   = tsy_op_e'($urandom_range(0, 4));
    p.hdr.poison   = pct(5);
    p.hdr.has_data = (kind == int'(CLS_RSP) || kind == int'(CLS_WB)) && pct(data_pct);
    p.stored       = 1'b1;
    p.cq           = int'(cq_of(p.hdr.cls, p.hdr.lane));
    p.end_error    = pct(end_error_pct);
    p.data_perr    = p.hdr.has_data && pct(data_perr_pct);
    if (pct(flip_pct)) begin
      p.hdr_flips = single_flips ? 1 : $urandom_range(1, 2);
    end
    if (p.hdr.has_data && pct(flip_pct)) begin
      p.line_flips = single_flips ? 1 : $urandom_range(1, 2);
    end
    return p;
  endfunction

  // Bank for a stored start, never the one the other start of the flit took
  function automatic int pick_bank(int taken);
    int options[$];
    for (int b = 0; b < RXB_HDR_BANKS; b++) begin
      if (bank_crd[b] > 0 && b != taken) begin
        options.push_back(b);
      end
    end
    if (options.size() == 0) begin
      return -1;
    end
    if (prefer_bank0 && options[0] == 0) begin
      return 0;
    end
    return options[$urandom_range(0, options.size()-1)];
  endfunction

  // Expected fate once the end of a packet is sent
  function automatic void packet_ended(tb_pkt_t p);
    for (int f = 0; f < NUM_CQ; f++) begin
      crd_sent[f] += longint'(p.hdr.crd.hdr[f]);
    end
    for (int f = 0; f < RXB_HDR_BANKS; f++) begin
      crd_sent[NUM_CQ+f] += longint'(p.hdr.crd.bank[f]);
    end
    for (int f = 0; f < NUM_DQ; f++) begin
      crd_sent[NUM_CQ+RXB_HDR_BANKS+f] += longint'(p.hdr.crd.data[f]);
    end
    if (!p.stored) begin
      if (p.hdr.opcode == OP_LC_UP && !p.end_error) begin
        lc_up_expected = 1'b1;
      end
      return;
    end
    if (p.end_error) begin
      exp_end_error++;
      return;
    end
    if (p.data_perr) begin
      exp_data_parity++;
    end
    p.end_cycle = cycle;
    exp_corrected += int'(p.hdr_flips == 1) + int'(p.line_flips == 1);
    exp_uncorrected += int'(p.hdr_flips == 2) + int'(p.line_flips == 2);
    expect_q[p.cq].push_back(p);
  endfunction

  // One flit of the packed stream; returns 0 when nothing can be sent
  tb_pkt_t ended[$];

  function automatic bit build_flit(output logic [FLIT_W-1:0] data, output tsy_cxs_cntl_t cntl,
                                    output logic [CHUNKS_PER_FLIT-1:0] perr,
                                    output int unsigned starts);
    logic [CHUNKS_PER_FLIT-1:0][HDR_W-1:0] chunk;
    int                                    c;
    int                                    ends;
    int                                    bank_taken;
    bit                                    stalled;

    chunk      = '0;
    perr       = '0;
    cntl       = '0;
    c          = 0;
    ends       = 0;
    starts     = 0;
    bank_taken = -1;
    stalled    = 1'b0;
    ended.delete();

    // Rest of the packet that straddles from the previous flit
    if (carry_valid) begin
      for (int i = 0; i < carry_left; i++) begin
        chunk[i] = carry_chunks[i];
        perr[i]  = carry_perr[i];
      end
      cntl.end_[0]      = 1'b1;
      cntl.end0_ptr     = 4'((carry_left - 1) * 4 + 3);
      cntl.end_error[0] = carry_pkt.end_error;
      ended.push_back(carry_pkt);
      c           = carry_left;
      ends        = 1;
      carry_valid = 1'b0;
    end

    while (source_on && c < CHUNKS_PER_FLIT && starts < max_starts) begin
      int bank;
      if (!have_next) begin
        next_pkt   = make_pkt(need_lc_up);
        have_next  = 1'b1;
        need_lc_up = 1'b0;
      end
      if (!next_pkt.hdr.has_data && ends >= MAX_PKT_PER_FLIT) begin
        break;
      end
      bank = 0;
      if (next_pkt.stored) begin
        bank = pick_bank(bank_taken);
        if (bank < 0 || !class_credit_ok(next_pkt)) begin
          stalled = 1'b1;
          break;
        end
        bank_taken = bank;
        bank_crd[bank]--;
        class_credit_take(next_pkt);
      end
      next_pkt.hdr.bank = 1'(bank);
      have_next         = 1'b0;
      if (next_pkt.stored && (next_pkt.hdr_flips != 0 || next_pkt.line_flips != 0)) begin
        flip_wait.push_back(next_pkt);
      end
      chunk[c] = next_pkt.hdr;
      if (starts == 0) begin
        cntl.start0_ptr = 2'(c);
      end else begin
        cntl.start1_ptr = 2'(c);
      end
      cntl.start[starts] = 1'b1;
      starts++;

      if (!next_pkt.hdr.has_data) begin
        if (ends == 0) begin
          cntl.end0_ptr = 4'(c * 4 + 3);
        end else begin
          cntl.end1_ptr = 4'(c * 4 + 3);
        end
        cntl.end_[ends]      = 1'b1;
        cntl.end_error[ends] = next_pkt.end_error;
        ends++;
        ended.push_back(next_pkt);
        c++;
      end else begin
        // Line chunks run on into the next flit
        int here;
        int pick;
        here = CHUNKS_PER_FLIT - 1 - c;
        pick = next_pkt.data_perr ? $urandom_range(0, CHUNKS_PER_FLIT - 1) : -1;
        for (int k = 0; k < CHUNKS_PER_FLIT; k++) begin
          if (k < here) begin
            chunk[c+1+k] = next_pkt.line[k*HDR_W+:HDR_W];
            perr[c+1+k]  = (k == pick);
          end else begin
            carry_chunks[k-here] = next_pkt.line[k*HDR_W+:HDR_W];
            carry_perr[k-here]   = (k == pick);
          end
        end
        carry_pkt   = next_pkt;
        carry_left  = CHUNKS_PER_FLIT - here;
        carry_valid = 1'b1;
        c           = CHUNKS_PER_FLIT;
      end
    end

    if (stalled && source_on) begin
      credit_stalls++;
    end
    data = chunk;
    return (cntl.start != '0) || (cntl.end_ != '0);
  endfunction

  // ===========================================================================
  // Drive, after each rising edge
  // ===========================================================================

  bit          force_flit;
  bit          hold_flits;
  bit          fatal_pending;
  int unsigned fatal_kind;
  bit          dropping;

  function automatic void drive();
    logic          [         FLIT_W-1:0] data;
    tsy_cxs_cntl_t                       cntl;
    logic          [CHUNKS_PER_FLIT-1:0] perr;
    int unsigned                         starts;
    tsy_crd_cnt_t                        take;

    // Credit returns that have come back on reverse traffic
    while (returns.size() != 0 && returns[0].due <= int'(cycle)) begin
      credits_return(returns[0].amount);
      void'(returns.pop_front());
    end

    // Piggybacked returns, at most one field's worth a packet
    take = '0;
    if (link_en && pct(60)) begin
      for (int q = 0; q < NUM_CQ; q++) begin
        take.hdr[q] = (rtn_owed.hdr[q] > CRD_CNT_W'(CRD_RTN_MAX)) ? CRD_CNT_W'(CRD_RTN_MAX) : rtn_owed.hdr[q];
      end
      for (int b = 0; b < RXB_HDR_BANKS; b++) begin
        take.bank[b] = (rtn_owed.bank[b] > CRD_CNT_W'(CRD_RTN_MAX)) ? CRD_CNT_W'(CRD_RTN_MAX) : rtn_owed.bank[b];
      end
      for (int d = 0; d < NUM_DQ; d++) begin
        take.data[d] = (rtn_owed.data[d] > CRD_CNT_W'(CRD_RTN_MAX)) ? CRD_CNT_W'(CRD_RTN_MAX) : rtn_owed.data[d];
      end
      if (take != '0) begin
        returns.push_back('{due: int'(cycle) + $urandom_range(4, 40), amount: take});
      end
    end
    rtn_taken = take;

    // Router side
    for (int q = 0; q < NUM_CQ; q++) begin
      pkt_pop[q] = pkt_valid[q] && !pops_held && pct(pop_pct);
    end

    // Flit
    rx_flit_valid      = 1'b0;
    rx_flit_data       = '0;
    rx_flit_cntl       = '0;
    rx_flit_chunk_perr = '0;
    rx_flit_cntl_perr  = 1'b0;
    if (link_en && !hold_flits && cxs_crd > 0 && (carry_valid || force_flit || pct(flit_pct))) begin
      if (build_flit(data, cntl, perr, starts)) begin
        rx_flit_valid      = 1'b1;
        rx_flit_data       = data;
        rx_flit_cntl       = cntl;
        rx_flit_chunk_perr = perr;
        cxs_crd--;
        flits_sent++;
        starts_sent += starts;

        if (fatal_pending && !dropping) begin
          // Header or control parity: this flit and all after it are lost.
          // Kind 2 corrupts both headers of a flit with two packet starts.
          if (fatal_kind == 0 && cntl.start != '0) begin
            rx_flit_chunk_perr[cntl.start0_ptr] = 1'b1;
            dropping = 1'b1;
            exp_fatal++;
          end else if (fatal_kind == 2 && cntl.start == 2'b11) begin
            rx_flit_chunk_perr[cntl.start0_ptr] = 1'b1;
            rx_flit_chunk_perr[cntl.start1_ptr] = 1'b1;
            dropping = 1'b1;
            exp_fatal += 2;
          end else if (fatal_kind == 1) begin
            rx_flit_cntl_perr = 1'b1;
            dropping = 1'b1;
            exp_fatal++;
          end
          if (dropping) begin
            fatal_pending = 1'b0;
          end
        end

        if (!dropping) begin
          foreach (ended[i]) begin
            packet_ended(ended[i]);
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Sample, before each rising edge
  // ===========================================================================

  // A packet is held from the cycle after its last flit was sent until its pop,
  // and a partial one from the cycle after its first flit
  function automatic void check_empty();
    bit held;
    held = carry_before && carry_valid && link_en && !dropping;
    for (int q = 0; q < NUM_CQ; q++) begin
      foreach (expect_q[q][i]) begin
        if (expect_q[q][i].hdr_flips != 2 && expect_q[q][i].end_cycle < cycle) begin
          held = 1'b1;
        end
      end
    end
    if (held) begin
      check(!rx_empty, "rx_empty_o high while a packet is held");
    end
    carry_before = carry_valid;
  endfunction

  function automatic void sample ();
    check_empty();
    if (rx_slot_free) begin
      cxs_crd++;
    end
    check(cxs_crd <= int'(CXS_CRD), "landing buffer released more slots than it was given");
    check(cxs_crd + 2 >= int'(CXS_CRD), "landing buffer is not draining");

    // Landing to head, from the cycle the last flit of a packet is offered
    for (int q = 0; q < NUM_CQ; q++) begin
      if (pkt_valid[q] && !valid_before[q]) begin
        for (int i = 0; i < expect_q[q].size(); i++) begin
          if (expect_q[q][i].hdr_flips != 2) begin
            if (cycle - expect_q[q][i].end_cycle < latency_min) begin
              latency_min = cycle - expect_q[q][i].end_cycle;
            end
            break;
          end
        end
      end
    end
    valid_before = pkt_valid & ~pkt_pop;

    for (int q = 0; q < NUM_CQ; q++) begin
      if (pkt_valid[q] && pkt_pop[q]) begin
        tb_pkt_t want;
        tsy_pkt_t got;
        tsy_hdr_t hdr_want;
        logic [LINE_W-1:0] line_want;

        got = pkt[q];
        // Packets whose stored header was lost never come out
        while (expect_q[q].size() != 0 && expect_q[q][0].hdr_flips == 2) begin
          void'(expect_q[q].pop_front());
          dropped_seen++;
        end
        if (expect_q[q].size() == 0) begin
          fail($sformatf("queue %0d delivered an unexpected packet, addr %h", q, got.hdr.addr));
          continue;
        end
        want            = expect_q[q].pop_front();
        hdr_want        = want.hdr;
        hdr_want.crd    = '0;
        hdr_want.poison = want.hdr.poison || want.data_perr || (want.line_flips == 2);
        line_want       = want.hdr.has_data ? want.line : '0;
        check(got.hdr == hdr_want, $sformatf(
              "queue %0d header %h, expected %h", q, got.hdr, hdr_want));
        // A line lost to a double error comes out poisoned, its bits as read
        if (want.line_flips != 2) begin
          check(got.data == line_want, $sformatf(
                "queue %0d line differs, addr %h, flips %0d/%0d",
                q,
                got.hdr.addr,
                want.hdr_flips,
                want.line_flips
                ));
        end
        check(!got.end_error, $sformatf("queue %0d end_error set", q));
        delivered++;
      end
    end

    if (peer_crd_valid) begin
      for (int f = 0; f < NUM_CQ; f++) begin
        crd_seen[f] += longint'(peer_crd.hdr[f]);
      end
      for (int f = 0; f < RXB_HDR_BANKS; f++) begin
        crd_seen[NUM_CQ+f] += longint'(peer_crd.bank[f]);
      end
      for (int f = 0; f < NUM_DQ; f++) begin
        crd_seen[NUM_CQ+RXB_HDR_BANKS+f] += longint'(peer_crd.data[f]);
      end
    end

    if (peer_init_valid) begin
      check(peer_init == lc_up_value, $sformatf(
            "link-up credits %h, expected %h", peer_init, lc_up_value));
      inits_seen++;
    end
    if (!link_en) begin
      check(!peer_up, "peer up while the link is disabled");
      check(rtn_owed == '0, "credits owed while the link is disabled");
    end

    seen_data_parity += int'(err.data_parity);
    seen_end_error += int'(err.end_error);
    if (int'(err.end_error) > most_end_error) begin
      most_end_error = int'(err.end_error);
    end
    seen_fatal += int'(err.hdr_parity) + int'(err.cntl_parity);
    seen_corrected += int'(err.ecc_corrected);
    if (int'(err.ecc_corrected) > most_corrected) begin
      most_corrected = int'(err.ecc_corrected);
    end
    seen_uncorrected += int'(err.ecc_uncorrected) + int'(err.ecc_line_uncorrected);

    if (!dropping && exp_fatal == seen_fatal) begin
      check(!link_down_req, "link down requested without a fatal error");
    end
  endfunction

  // ===========================================================================
  // Stored-bit faults, placed as the packet is written
  // ===========================================================================

  function automatic int match_flip(int target, logic [LINE_W-1:0] word);
    foreach (flip_wait[i]) begin
      tsy_hdr_t h;
      h     = flip_wait[i].hdr;
      h.crd = '0;
      if (target < 2 && flip_wait[i].hdr_flips != 0 && int'(h.bank) == target && word[HDR_W-1:0] == h) begin
        return i;
      end
      if (target == 2 && flip_wait[i].line_flips != 0 && flip_wait[i].hdr.has_data && word == flip_wait[i].line) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void flip_bits(tb_flip_t f);
    int unsigned width;
    int unsigned first;
    int unsigned second;
    width  = (f.target < 2) ? HDR_W + HDR_CHK_W : LINE_W + LINE_CHK_W;
    first  = $urandom_range(0, width - 1);
    second = (first + $urandom_range(1, width - 1)) % width;
    for (int n = 0; n < int'(f.flips); n++) begin
      int unsigned bit_index;
      bit_index = (n == 0) ? first : second;
      if (f.target == 0) begin
        dut.g_bank[0].u_store.u_ram.memory_q[f.index][bit_index] ^= 1'b1;
      end else if (f.target == 1) begin
        dut.g_bank[1].u_store.u_ram.memory_q[f.index][bit_index] ^= 1'b1;
      end else begin
        dut.u_line_store.u_ram.memory_q[f.index][bit_index] ^= 1'b1;
      end
    end
  endfunction

  // Watch the array write ports: the write lands at the next edge, the flip after it
  function automatic void watch_writes();
    while (flip_now.size() != 0) begin
      flip_bits(flip_now.pop_front());
    end
    if (flip_wait.size() == 0) begin
      return;
    end
    for (int t = 0; t < 3; t++) begin
      logic                     wen;
      logic        [LINE_W-1:0] word;
      int unsigned              index;
      int                       hit;
      if (t == 0) begin
        wen   = dut.g_bank[0].u_store.u_ram.write_en_i;
        word  = LINE_W'(dut.g_bank[0].u_store.u_ram.write_data_i[HDR_W-1:0]);
        index = dut.g_bank[0].u_store.u_ram.write_addr_i;
      end else if (t == 1) begin
        wen   = dut.g_bank[1].u_store.u_ram.write_en_i;
        word  = LINE_W'(dut.g_bank[1].u_store.u_ram.write_data_i[HDR_W-1:0]);
        index = dut.g_bank[1].u_store.u_ram.write_addr_i;
      end else begin
        wen   = dut.u_line_store.u_ram.write_en_i;
        word  = dut.u_line_store.u_ram.write_data_i[LINE_W-1:0];
        index = dut.u_line_store.u_ram.write_addr_i;
      end
      if (wen) begin
        hit = match_flip(t, word);
        if (hit >= 0) begin
          flip_now.push_back('{target: t, index: index,
                             flips: (t < 2) ? flip_wait[hit].hdr_flips : flip_wait[hit].line_flips
                             });
          if (t < 2) begin
            flip_wait[hit].hdr_flips = 0;
          end else begin
            flip_wait[hit].line_flips = 0;
          end
          if (flip_wait[hit].hdr_flips == 0 && flip_wait[hit].line_flips == 0) begin
            flip_wait.delete(hit);
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Sequences
  // ===========================================================================

  // Inputs change after the rising edge, outputs are sampled at the falling edge
  always @(posedge clk) begin
    #2;
    if (rst_n) begin
      cycle++;
      drive();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      sample ();
      watch_writes();
    end
  end

  // One cycle; the test changes its settings after the sample
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  // Start of a link session: the peer's link-up packet leads
  function automatic void session_start();
    credits_init();
    have_next      = 1'b0;
    carry_valid    = 1'b0;
    carry_before   = 1'b0;
    need_lc_up     = 1'b1;
    lc_up_value    = tsy_crd_init_t'({$urandom, $urandom});
    lc_up_expected = 1'b0;
    dropping       = 1'b0;
    source_on      = 1'b1;
  endfunction

  function automatic int unsigned expected_left();
    int unsigned left;
    left = 0;
    for (int q = 0; q < NUM_CQ; q++) begin
      left += expect_q[q].size();
    end
    return left;
  endfunction

  // Stop sending, deliver everything, take every credit back
  task automatic drain(string where);
    int unsigned waited;
    source_on = 1'b0;
    pops_held = 1'b0;
    waited    = 0;
    while (carry_valid) begin
      step();
    end
    while (waited < DRAIN_MAX && (pkt_valid != '0 || returns.size() != 0 || rtn_owed != '0
                                  || cxs_crd != int'(CXS_CRD)
                                  || expected_left() != 0 || waited < 30)) begin
      step();
      waited++;
      // Leftover packets whose header was lost are only counted
      if (pkt_valid == '0 && waited > 40) begin
        for (int q = 0; q < NUM_CQ; q++) begin
          while (expect_q[q].size() != 0 && expect_q[q][0].hdr_flips == 2) begin
            void'(expect_q[q].pop_front());
            dropped_seen++;
          end
        end
      end
    end
    check(waited < DRAIN_MAX, $sformatf(
          "%s: drain timed out, %0d packets expected", where, expected_left()));
    check(expected_left() == 0, $sformatf("%s: %0d packets never delivered", where, expected_left()
          ));
    check(cxs_crd == int'(CXS_CRD), $sformatf(
          "%s: %0d of %0d flit credits back", where, cxs_crd, CXS_CRD));
    check(rx_empty, $sformatf("%s: rx_empty_o low after every packet left", where));
    if (!dropping && link_en) begin
      check(credits_full(), $sformatf(
            "%s: class credits lost: shared %0d/%0d data %0d/%0d banks %0d %0d",
            where,
            hdr_shared,
            RXB_HDR_SHARED,
            data_shared,
            RXB_DATA_SHARED,
            bank_crd[0],
            bank_crd[1]
            ));
    end
  endtask

  // Peer credits reported must equal those sent
  function automatic void check_crd(string where);
    for (int f = 0; f < NUM_CQ + RXB_HDR_BANKS + NUM_DQ; f++) begin
      check(crd_seen[f] == crd_sent[f], $sformatf(
            "%s: peer credit field %0d reported %0d, sent %0d", where, f, crd_seen[f], crd_sent[f]
            ));
    end
  endfunction

  task automatic do_reset(int unsigned length);
    #1 rst_n = 1'b0;
    for (int q = 0; q < NUM_CQ; q++) begin
      expect_q[q].delete();
    end
    flip_wait.delete();
    flip_now.delete();
    foreach (crd_sent[f]) begin
      crd_sent[f] = 0;
      crd_seen[f] = 0;
    end
    cxs_crd = CXS_CRD;
    session_start();
    rx_flit_valid = 1'b0;
    pkt_pop       = '0;
    rtn_taken     = '0;
    repeat (length) begin
      @(negedge clk);
      check(pkt_valid == '0 && !rx_slot_free && rtn_owed == '0 && !peer_up && !peer_crd_valid,
            "outputs active in reset");
      check(rx_empty, "rx_empty_o low in reset");
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic run_traffic(int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      step();
    end
  endtask

  // Two starts a flit for thousands of cycles, no credit lost
  task automatic test_dual();
    int unsigned flits_before;
    int unsigned starts_before;
    max_starts = 2;
    flit_pct   = 85;
    pop_pct    = 95;

    // Short packets only: every flit must carry two starts
    data_pct = 0;
    run_traffic(run_cycles);
    check(starts_sent == 2 * flits_sent, $sformatf(
          "%0d starts in %0d flits, not two a flit", starts_sent, flits_sent));
    check(credit_stalls == 0, $sformatf("%0d cycles stalled on class credits", credit_stalls));

    // Then lines mixed in, which straddle flits
    flits_before  = flits_sent;
    starts_before = starts_sent;
    data_pct      = 30;
    run_traffic(run_cycles / 2);
    check(credit_stalls == 0, $sformatf("%0d cycles stalled on class credits", credit_stalls));
    drain("dual");
    $display("dual: %0d starts in %0d flits with lines", starts_sent - starts_before,
             flits_sent - flits_before);
  endtask

  // One start a flit until the credits run out, bank 0 first, then drain
  task automatic test_stall();
    int unsigned idle;
    max_starts   = 1;
    flit_pct     = 100;
    prefer_bank0 = 1'b1;
    data_pct     = 40;
    pops_held    = 1'b1;
    idle         = 0;

    // Link disabled with a line packet half sent: its slot must come back
    pops_held    = 1'b0;
    run_traffic(200);
    while (!carry_valid) begin
      step();
    end
    hold_flits = 1'b1;
    repeat (4) step();
    link_en     = 1'b0;
    carry_valid = 1'b0;
    hold_flits  = 1'b0;
    drain("link cut");
    link_en = 1'b1;
    session_start();
    pops_held = 1'b1;

    while (idle < 200 && cycle < run_cycles) begin
      int unsigned stalls_before;
      stalls_before = credit_stalls;
      step();
      idle = (credit_stalls != stalls_before) ? idle + 1 : 0;
    end
    check(idle >= 200, "source never ran out of credits");
    check(bank_crd[0] == 0, $sformatf("bank 0 still has %0d credits", bank_crd[0]));
    pops_held = 1'b0;
    pop_pct   = 30;
    run_traffic(run_cycles / 4);
    pops_held = 1'b1;
    run_traffic(300);
    pops_held = 1'b0;
    drain("stall");
  endtask

  // Data parity poisons; header and control parity take the link down
  task automatic test_parity();
    data_perr_pct = 20;
    for (int round = 0; round < 3; round++) begin
      run_traffic(run_cycles / 4);
      fatal_pending = 1'b1;
      fatal_kind    = round;
      while (fatal_pending) begin
        step();
      end
      run_traffic(4);
      check(link_down_req, "no link-down request after a fatal parity error");
      check(seen_fatal == exp_fatal, $sformatf(
            "%0d fatal errors seen, %0d expected", seen_fatal, exp_fatal));
      // Link taken down; stored packets drain, then the link comes up again
      source_on   = 1'b0;
      carry_valid = 1'b0;
      link_en     = 1'b0;
      drain("link down");
      check(!link_down_req, "link-down request held with the link disabled");
      check_crd("link down");
      link_en = 1'b1;
      session_start();
    end
    run_traffic(run_cycles / 4);
    drain("parity");
    check(seen_data_parity == exp_data_parity, $sformatf(
          "%0d data parity errors seen, %0d expected", seen_data_parity, exp_data_parity));
    check(exp_data_parity > 0, "no data parity error injected");
  endtask

  // ENDERROR drops the packet and owes its credits
  task automatic test_end_error();
    end_error_pct = 10;
    run_traffic(run_cycles);
    drain("end error");
    check(exp_end_error > 0, "no ENDERROR injected");
    check(seen_end_error == exp_end_error, $sformatf(
          "%0d ENDERROR errors reported, %0d packets", seen_end_error, exp_end_error));
    check(most_end_error == MAX_PKT_PER_FLIT, $sformatf(
          "at most %0d ENDERROR errors reported in one cycle", most_end_error));
  endtask

  // Single and double bit errors in stored headers and lines, then single
  // errors in every packet so that both header banks and the line array
  // report in the same cycle
  task automatic test_ecc();
    flip_pct = 8;
    data_pct = 60;
    pop_pct  = 60;
    run_traffic(run_cycles - ECC_BURST_CYCLES);
    flip_pct     = 100;
    single_flips = 1'b1;
    run_traffic(ECC_BURST_CYCLES);
    drain("ecc");
    check(flip_wait.size() == 0, $sformatf(
          "%0d planned bit flips never found their write", flip_wait.size()));
    check(exp_corrected > 0 && exp_uncorrected > 0, "no stored error injected");
    check(seen_corrected == exp_corrected, $sformatf(
          "%0d corrected errors reported, %0d injected", seen_corrected, exp_corrected));
    check(seen_uncorrected == exp_uncorrected, $sformatf(
          "%0d uncorrected errors reported, %0d injected", seen_uncorrected, exp_uncorrected));
    check(most_corrected == RXB_HDR_BANKS + 1, $sformatf(
          "at most %0d corrected errors reported in one cycle", most_corrected));
  endtask

  // Reset in mid-traffic, a flit in the first cycle after it
  task automatic test_reset();
    data_pct = 40;
    for (int round = 0; round < 2; round++) begin
      run_traffic(run_cycles / 3 + $urandom_range(0, 200));
      do_reset($urandom_range(1, 3));
      // First cycle out of reset: a flit lands and the router side is sampled
      force_flit = 1'b1;
      step();
      force_flit = 1'b0;
      check(rx_flit_valid, "no flit in the first cycle after reset");
    end
    run_traffic(run_cycles / 3);
    drain("reset");
    check(inits_seen >= 1, "no link-up credits reported");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "dual";
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 6000;
    end
    void'($urandom(seed));

    checks           = 0;
    errors           = 0;
    cycle            = 0;
    flit_pct         = 70;
    data_pct         = 30;
    link_pct         = 3;
    pop_pct          = 70;
    max_starts       = 2;
    end_error_pct    = 0;
    data_perr_pct    = 0;
    flip_pct         = 0;
    single_flips     = 1'b0;
    prefer_bank0     = 1'b0;
    pops_held        = 1'b0;
    force_flit       = 1'b0;
    hold_flits       = 1'b0;
    fatal_pending    = 1'b0;
    fatal_kind       = 0;
    flits_sent       = 0;
    starts_sent      = 0;
    credit_stalls    = 0;
    delivered        = 0;
    dropped_seen     = 0;
    exp_data_parity  = 0;
    seen_data_parity = 0;
    exp_end_error    = 0;
    seen_end_error   = 0;
    most_end_error   = 0;
    exp_fatal        = 0;
    seen_fatal       = 0;
    exp_corrected    = 0;
    seen_corrected   = 0;
    most_corrected   = 0;
    exp_uncorrected  = 0;
    seen_uncorrected = 0;
    inits_seen       = 0;
    latency_min      = '1;
    valid_before     = '0;
    carry_before     = 1'b0;
    foreach (crd_sent[f]) begin
      crd_sent[f] = 0;
      crd_seen[f] = 0;
    end

    rst_n              = 1'b0;
    link_en            = 1'b1;
    rx_flit_valid      = 1'b0;
    rx_flit_data       = '0;
    rx_flit_cntl       = '0;
    rx_flit_chunk_perr = '0;
    rx_flit_cntl_perr  = 1'b0;
    pkt_pop            = '0;
    rtn_taken          = '0;
    cxs_crd            = CXS_CRD;
    session_start();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case (test_name)
      "dual":     test_dual();
      "stall":    test_stall();
      "parity":   test_parity();
      "enderror": test_end_error();
      "ecc":      test_ecc();
      "reset":    test_reset();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase

    check_crd("end");
    check(inits_seen >= 1, "link-up credits never reported");
    check(delivered > 0, "nothing delivered");
    $display("%s: %0d flits, %0d starts, %0d delivered, %0d dropped, %0d credit stalls, %0d cycles",
             test_name, flits_sent, starts_sent, delivered, dropped_seen, credit_stalls, cycle);
    $display("%s: landing to head in %0d cycles at the least", test_name, latency_min);
    check(latency_min <= 8, $sformatf("landing to head takes %0d cycles", latency_min));

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * (40 * 1000 + 8 * DRAIN_MAX));
    $error("watchdog at cycle %0d", cycle);
    $display("TEST FAILED watchdog");
    $finish;
  end

  // ===========================================================================
  // Router-side handshake
  // ===========================================================================

  for (genvar q = 0; q < NUM_CQ; q++) begin : g_handshake
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid[q] && !pkt_pop[q] |=> pkt_valid[q] && $stable(
        pkt[q]
    ))
    else $error("queue %0d dropped or changed a packet before the pop", q);
  end

endmodule
