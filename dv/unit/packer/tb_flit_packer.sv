// =============================================================================
// tb_flit_packer.sv : flit packer against an unpacker and a peer model
// =============================================================================

module tb_flit_packer;

  import tsy_pkg::*;

  localparam int unsigned FIELDS = NUM_CQ + RXB_HDR_BANKS + NUM_DQ;
  localparam int unsigned CHUNK_W = CHUNK_BYTES * 8;
  localparam int unsigned LINE_RAM_N = 6;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned DRAIN_LIMIT = 20000;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  logic          [SOCKET_W-1:0] socket_id;
  logic          [SOCKET_W-1:0] peer_id;
  logic                         link_en_next;
  logic                         link_en;
  logic                         lc_up_req;
  logic                         link_up_next;
  logic                         link_up;
  logic          [         7:0] crd_idle;
  logic          [         7:0] req_starve;
  logic          [  NUM_CQ-1:0] pkt_valid;
  logic          [  NUM_CQ-1:0] pkt_ready;
  tsy_pkt_t      [  NUM_CQ-1:0] pkt;
  tsy_crd_cnt_t                 rtn_owed;
  tsy_crd_cnt_t                 rtn_taken;
  logic                         peer_crd_valid;
  tsy_crd_cnt_t                 peer_crd;
  logic                         peer_init_valid;
  tsy_crd_init_t                peer_init;
  logic                         tx_valid;
  logic                         tx_ready;
  logic          [  FLIT_W-1:0] tx_data;
  tsy_cxs_cntl_t                tx_cntl;
  logic                         tx_packet_open;
  logic                         stat_flit;
  logic          [         6:0] stat_bytes;
  logic                         stat_crd_stall;

  tsy_flit_packer dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .socket_id_i      (socket_id),
      .peer_id_i        (peer_id),
      .link_en_next_i   (link_en_next),
      .lc_up_req_i      (lc_up_req),
      .link_up_next_i   (link_up_next),
      .crd_idle_i       (crd_idle),
      .req_starve_i     (req_starve),
      .pkt_valid_i      (pkt_valid),
      .pkt_ready_o      (pkt_ready),
      .pkt_i            (pkt),
      .rtn_owed_i       (rtn_owed),
      .rtn_taken_o      (rtn_taken),
      .peer_crd_valid_i (peer_crd_valid),
      .peer_crd_i       (peer_crd),
      .peer_init_valid_i(peer_init_valid),
      .peer_init_i      (peer_init),
      .tx_flit_valid_o  (tx_valid),
      .tx_flit_ready_i  (tx_ready),
      .tx_flit_data_o   (tx_data),
      .tx_flit_cntl_o   (tx_cntl),
      .tx_packet_open_o (tx_packet_open),
      .stat_flit_o      (stat_flit),
      .stat_bytes_o     (stat_bytes),
      .stat_crd_stall_o (stat_crd_stall)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The packer registers its link enable and LINK_UP from their next values,
  // so the models follow these copies of what it sees
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_en <= 1'b0;
      link_up <= 1'b0;
    end else begin
      link_en <= link_en_next;
      link_up <= link_up_next;
    end
  end

  // ===========================================================================
  // Run settings
  // ===========================================================================

  string                    mode;
  int unsigned              seed;
  int unsigned              cycles;
  int unsigned              checks;
  int unsigned              errors;
  int unsigned              cycle;

  // Traffic knobs, drawn per run
  int unsigned              offer_pct         [NUM_CQ];
  int unsigned              line_pct;
  int unsigned              end_error_pct;
  int unsigned              ready_pct;
  int unsigned              release_pct;
  int unsigned              owe_pct;
  bit                       hold_banks;
  bit                       traffic_on;
  bit                       all_queues;
  bit                       hold_ready;

  // Progress and timing kept across the checkers
  int unsigned              stall_seen;
  int unsigned              port_wait;
  logic        [NUM_CQ-1:0] accepted;
  int unsigned              last_start_cycle;
  bit                       ready_since_start;
  int unsigned              high_run;
  int unsigned              high_run_max;
  bit                       check_starve;
  bit                       running;
  int unsigned              flits_since_down;
  int unsigned              bank_peak;

  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // ===========================================================================
  // Credit field helpers
  // ===========================================================================

  function automatic int unsigned cnt_get(tsy_crd_cnt_t value, int unsigned f);
    if (f < NUM_CQ) return value.hdr[f];
    if (f < NUM_CQ + RXB_HDR_BANKS) return value.bank[f-NUM_CQ];
    return value.data[f-NUM_CQ-RXB_HDR_BANKS];
  endfunction

  function automatic tsy_crd_cnt_t cnt_set(tsy_crd_cnt_t value, int unsigned f,
                                           int unsigned amount);
    if (f < NUM_CQ) value.hdr[f] = CRD_CNT_W'(amount);
    else if (f < NUM_CQ + RXB_HDR_BANKS) value.bank[f-NUM_CQ] = CRD_CNT_W'(amount);
    else value.data[f-NUM_CQ-RXB_HDR_BANKS] = CRD_CNT_W'(amount);
    return value;
  endfunction

  function automatic int unsigned rtn_get(tsy_crd_rtn_t value, int unsigned f);
    if (f < NUM_CQ) return value.hdr[f];
    if (f < NUM_CQ + RXB_HDR_BANKS) return value.bank[f-NUM_CQ];
    return value.data[f-NUM_CQ-RXB_HDR_BANKS];
  endfunction

  // Own initial credits, as the link-up packet must announce them
  function automatic tsy_crd_init_t own_init();
    tsy_crd_init_t value;
    value.data_shared      = 6'(RXB_DATA_SHARED);
    value.data_rsv[DQ_RSP] = 4'(RXB_DATA_RSV_RSP);
    value.data_rsv[DQ_WB]  = 4'(RXB_DATA_RSV_WB);
    value.hdr_shared       = 8'(RXB_HDR_SHARED);
    for (int q = 0; q < 3; q++) value.hdr_rsv[q] = 4'(RXB_HDR_RSV_REQ);
    value.hdr_rsv[CQ_PER] = 4'(RXB_HDR_RSV_PER);
    value.hdr_rsv[CQ_RSP] = 4'(RXB_HDR_RSV_RSP);
    value.hdr_rsv[CQ_WB]  = 4'(RXB_HDR_RSV_WB);
    return value;
  endfunction

  // ===========================================================================
  // Packet sources
  // ===========================================================================

  typedef struct {
    tsy_pkt_t    pkt;
    bit          expect_error;
    int unsigned id;
    int unsigned cycle_in;
  } expect_t;

  expect_t     expected        [NUM_CQ] [$];
  int unsigned next_id;
  int unsigned accepted_count;
  int unsigned delivered_count;
  bit          poison_next     [NUM_CQ];

  // Efficiency stream: one global order, each packet bound to a queue
  typedef struct {
    int unsigned queue;
    tsy_pkt_t    pkt;
  } stream_t;

  stream_t stream[$];

  function automatic tsy_pkt_t make_pkt(int unsigned q, bit with_line);
    tsy_pkt_t value;
    value.hdr = {$urandom, $urandom, $urandom, $urandom};
    for (int w = 0; w < LINE_W / 32; w++) value.data[w*32+:32] = $urandom;
    value.end_error    = ($urandom_range(0, 99) < end_error_pct);
    value.hdr.has_data = with_line;
    value.hdr.opcode   = tsy_op_e'($urandom_range(0, 4));
    value.hdr.addr[LINE_ADDR_W-1-:24] = 24'(next_id);
    next_id++;
    unique case (q)
      CQ_REQ0, CQ_REQ1, CQ_REQ2: begin
        value.hdr.cls  = CLS_REQ;
        value.hdr.lane = LANE_W'(q);
      end
      CQ_PER:  value.hdr.cls = CLS_PER;
      CQ_RSP:  value.hdr.cls = CLS_RSP;
      default: value.hdr.cls = CLS_WB;
    endcase
    return value;
  endfunction

  function automatic bit random_line(int unsigned q);
    return (q >= CQ_RSP) && ($urandom_range(0, 99) < line_pct);
  endfunction

  // Present new packets; a presented packet is held until accepted
  task automatic drive_sources();
    if (mode == "efficiency") begin
      bit busy[NUM_CQ];
      for (int q = 0; q < NUM_CQ; q++) busy[q] = pkt_valid[q];
      while (stream.size() != 0 && !busy[stream[0].queue]) begin
        pkt[stream[0].queue]       = stream[0].pkt;
        pkt_valid[stream[0].queue] = 1'b1;
        busy[stream[0].queue]      = 1'b1;
        void'(stream.pop_front());
      end
      return;
    end
    for (int q = 0; q < NUM_CQ; q++) begin
      if (!pkt_valid[q] && traffic_on && ($urandom_range(0, 99) < offer_pct[q])) begin
        pkt[q]       = make_pkt(q, random_line(q));
        pkt_valid[q] = 1'b1;
      end
    end
  endtask

  // ===========================================================================
  // Peer model: credits, stored packets and returns
  // ===========================================================================

  tsy_crd_init_t init_sent;
  bit            init_given;
  int unsigned   hdr_out    [       NUM_CQ];
  int unsigned   bank_out   [RXB_HDR_BANKS];
  int unsigned   data_out   [       NUM_DQ];
  int unsigned   pending_rtn[       FIELDS];
  int unsigned   held_banks [RXB_HDR_BANKS];

  typedef struct {
    int unsigned queue;
    int unsigned bank;
    bit          line;
  } stored_t;

  stored_t stored[$];

  function automatic tsy_crd_init_t draw_init();
    tsy_crd_init_t value;
    if (mode == "efficiency" || hold_banks || $urandom_range(0, 3) == 0) return own_init();
    value.hdr_shared  = 8'($urandom_range(0, 6));
    value.data_shared = 6'($urandom_range(0, 3));
    for (int q = 0; q < NUM_CQ; q++) begin
      value.hdr_rsv[q] = 4'($urandom_range(value.hdr_shared == 0 ? 1 : 0, 3));
    end
    for (int d = 0; d < NUM_DQ; d++) begin
      value.data_rsv[d] = 4'($urandom_range(value.data_shared == 0 ? 1 : 0, 2));
    end
    return value;
  endfunction

  function automatic int unsigned hdr_total(tsy_crd_init_t value);
    int unsigned total;
    total = value.hdr_shared;
    for (int q = 0; q < NUM_CQ; q++) total += value.hdr_rsv[q];
    return total;
  endfunction

  task automatic peer_clear();
    init_given = 1'b0;
    stored.delete();
    for (int q = 0; q < NUM_CQ; q++) hdr_out[q] = 0;
    for (int b = 0; b < RXB_HDR_BANKS; b++) bank_out[b] = 0;
    for (int b = 0; b < RXB_HDR_BANKS; b++) held_banks[b] = 0;
    for (int d = 0; d < NUM_DQ; d++) data_out[d] = 0;
    for (int f = 0; f < FIELDS; f++) pending_rtn[f] = 0;
  endtask

  // A stored packet took its credits when it was started
  task automatic peer_store(tsy_hdr_t hdr);
    int unsigned q;
    int unsigned total;
    int unsigned data_total;
    stored_t     entry;
    q = cq_of(hdr.cls, hdr.lane);
    if (!init_given) fail("class packet sent before the peer announced credits");
    hdr_out[q]++;
    bank_out[hdr.bank]++;
    if (bank_out[hdr.bank] > bank_peak) bank_peak = bank_out[hdr.bank];
    if (hdr.has_data) data_out[q==CQ_WB]++;
    total = 0;
    for (int i = 0; i < NUM_CQ; i++) total += hdr_out[i];
    data_total = data_out[0] + data_out[1];
    if (hdr_out[q] > init_sent.hdr_rsv[q] + init_sent.hdr_shared) begin
      fail($sformatf(
           "queue %0d holds %0d header credits, limit %0d",
           q,
           hdr_out[q],
           init_sent.hdr_rsv[q] + init_sent.hdr_shared
           ));
    end
    if (total > hdr_total(init_sent)) begin
      fail($sformatf("%0d header credits in use, limit %0d", total, hdr_total(init_sent)));
    end
    if (bank_out[hdr.bank] > RXB_HDR_PER_BANK) begin
      fail($sformatf("bank %0d over its %0d slots", hdr.bank, RXB_HDR_PER_BANK));
    end
    if (hdr.has_data && data_out[q == CQ_WB] > init_sent.data_rsv[q == CQ_WB] + init_sent.data_shared) begin
      fail($sformatf("data queue %0d over its credits", q == CQ_WB));
    end
    if (data_total > init_sent.data_rsv[0] + init_sent.data_rsv[1] + init_sent.data_shared) begin
      fail("data credits over the peer total");
    end
    checks++;
    entry.queue = q;
    entry.bank  = hdr.bank;
    entry.line  = hdr.has_data;
    stored.push_back(entry);
  endtask

  // Release stored packets at random and hand their credits back
  task automatic peer_release();
    int unsigned count;
    count = (mode == "efficiency") ? stored.size() : 0;
    if (mode != "efficiency" && stored.size() != 0 && $urandom_range(0, 99) < release_pct) begin
      count = $urandom_range(1, stored.size() < 3 ? stored.size() : 3);
    end
    repeat (count) begin
      int unsigned index;
      stored_t     entry;
      index = $urandom_range(0, stored.size() - 1);
      entry = stored[index];
      stored.delete(index);
      hdr_out[entry.queue]--;
      data_out[entry.queue==CQ_WB] -= entry.line;
      pending_rtn[entry.queue]++;
      if (entry.line) pending_rtn[NUM_CQ+RXB_HDR_BANKS+(entry.queue==CQ_WB)]++;
      if (hold_banks) begin
        held_banks[entry.bank]++;
      end else begin
        bank_out[entry.bank]--;
        pending_rtn[NUM_CQ+entry.bank]++;
      end
    end

    // Held bank credits come back in one burst now and then
    if (hold_banks && $urandom_range(0, 1999) == 0) begin
      for (int b = 0; b < RXB_HDR_BANKS; b++) begin
        bank_out[b] -= held_banks[b];
        pending_rtn[NUM_CQ+b] += held_banks[b];
        held_banks[b] = 0;
      end
    end
  endtask

  task automatic drive_returns();
    peer_crd_valid = 1'b0;
    peer_crd       = '0;
    if (!link_en || !init_given) return;
    if (mode == "efficiency" || $urandom_range(0, 2) == 0) begin
      for (int f = 0; f < FIELDS; f++) begin
        int unsigned amount;
        amount   = pending_rtn[f] > 40 ? 40 : pending_rtn[f];
        peer_crd = cnt_set(peer_crd, f, amount);
        pending_rtn[f] -= amount;
      end
      peer_crd_valid = (peer_crd != '0) || ($urandom_range(0, 3) == 0);
    end
  endtask

  // ===========================================================================
  // Own receive side: credits this side owes the peer
  // ===========================================================================

  int unsigned owed         [FIELDS];
  longint      taken_total  [FIELDS];
  longint      carried_total[FIELDS];
  bit          owing;

  task automatic owed_clear();
    for (int f = 0; f < FIELDS; f++) begin
      owed[f]          = 0;
      taken_total[f]   = 0;
      carried_total[f] = 0;
    end
  endtask

  task automatic drive_owed();
    if (owing && link_en && $urandom_range(0, 99) < owe_pct) begin
      int unsigned f;
      f = $urandom_range(0, FIELDS - 1);
      owed[f] += $urandom_range(1, 5);
    end
    rtn_owed = '0;
    for (int f = 0; f < FIELDS; f++) rtn_owed = cnt_set(rtn_owed, f, owed[f]);
  endtask

  // Cycles at which the credits of one field became owed, oldest first
  int unsigned owed_since [$];
  bit          track_age;
  int unsigned track_field;
  int unsigned age_limit;
  int unsigned age_max;

  task automatic check_taken();
    for (int f = 0; f < FIELDS; f++) begin
      int unsigned amount;
      amount = cnt_get(rtn_taken, f);
      if (amount > owed[f]) begin
        fail($sformatf("field %0d: %0d taken, %0d owed", f, amount, owed[f]));
        amount = owed[f];
      end
      owed[f] -= amount;
      taken_total[f] += amount;
      if (track_age && f == track_field) begin
        repeat (amount) begin
          int unsigned age;
          age = cycle - owed_since.pop_front();
          if (age > age_max) age_max = age;
          if (age > age_limit) begin
            fail($sformatf("field %0d: credit returned %0d cycles after it was owed, limit %0d",
                           f, age, age_limit));
          end
        end
      end
      if (amount != 0) last_take_cycle = cycle;
    end
  endtask

  // ===========================================================================
  // Link-control expectations
  // ===========================================================================

  int unsigned last_take_cycle;
  int unsigned lc_up_expected;
  int unsigned lc_up_seen;
  int unsigned lc_up_hold;
  int unsigned lc_credit_seen;
  bit          lc_up_wait;

  task automatic check_link_control(tsy_hdr_t hdr, bit error_end);
    tsy_hdr_t clean;
    bit       any;
    if (hdr.has_data) fail("link-control packet with a line");
    if (error_end) fail("link-control packet ended with ENDERROR");
    clean     = '0;
    clean.cls = CLS_LINK;
    clean.src = socket_id;
    clean.dst = peer_id;
    if (hdr.opcode == OP_LC_UP) begin
      lc_up_seen++;
      lc_up_wait = 1'b0;
      if (lc_up_seen > lc_up_expected) fail("link-up packet without a request");
      clean.opcode = OP_LC_UP;
      clean.addr   = LINE_ADDR_W'(own_init());
      clean.tag    = TAG_W'(RXB_HDR_PER_BANK - 1);
    end else if (hdr.opcode == OP_LC_CREDIT) begin
      lc_credit_seen++;

      // Only a few queued flits can close the gap that the idle count opened
      if (ready_since_start && cycle + 6 < last_start_cycle + crd_idle) begin
        fail($sformatf(
             "credit packet %0d cycles after a packet, idle limit %0d",
             cycle - last_start_cycle,
             crd_idle
             ));
      end
      clean.opcode = OP_LC_CREDIT;
      any = 1'b0;
      for (int f = 0; f < FIELDS; f++) any |= (rtn_get(hdr.crd, f) != 0);
      if (!any) fail("credit packet carries no credit");
    end else begin
      fail($sformatf("link-control opcode %0h", hdr.opcode));
    end
    clean.crd = hdr.crd;
    if (hdr != clean) fail($sformatf("link-control header %h, expected %h", hdr, clean));
    checks++;
  endtask

  // ===========================================================================
  // Arbitration: a waiting request lane is not passed over for long
  // ===========================================================================


  // Counted only while a request packet has been staged long enough to be
  // offered, and only where class credits never run short.
  task automatic check_starvation(int unsigned q);
    bit waiting;
    if (q <= CQ_REQ2) begin
      high_run = 0;
      return;
    end
    waiting = 1'b0;
    for (int r = 0; r <= CQ_REQ2; r++) begin
      if (expected[r].size() != 0 && expected[r][0].cycle_in + 10 < cycle) waiting = 1'b1;
    end
    if (!waiting) begin
      high_run = 0;
      return;
    end
    high_run++;
    if (high_run > high_run_max) high_run_max = high_run;
    if (check_starve && high_run > req_starve + 4) begin
      fail($sformatf("request lane passed over by %0d starts, limit %0d", high_run, req_starve));
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // A line that ends with ENDERROR may be anything
  function automatic bit same_packet(expect_t sent, tsy_hdr_t hdr, logic [LINE_W-1:0] line);
    tsy_hdr_t want;
    want      = sent.pkt.hdr;
    want.bank = hdr.bank;
    want.crd  = hdr.crd;
    if (hdr != want) return 1'b0;
    return !hdr.has_data || sent.expect_error || (line == sent.pkt.data);
  endfunction

  task automatic deliver(tsy_hdr_t hdr, logic [LINE_W-1:0] line, bit error_end);
    int unsigned q;
    for (int f = 0; f < FIELDS; f++) carried_total[f] += rtn_get(hdr.crd, f);
    if (hdr.cls == CLS_LINK) begin
      check_link_control(hdr, error_end);
      return;
    end
    if (hdr.cls > CLS_WB) begin
      fail($sformatf("class %0d", hdr.cls));
      return;
    end
    peer_store(hdr);
    q = cq_of(hdr.cls, hdr.lane);
    last_start_cycle = cycle;
    ready_since_start = 1'b1;
    check_starvation(q);

    if (expected[q].size() == 0) begin
      fail($sformatf("queue %0d: packet %h not sent", q, hdr));
      return;
    end
    if (!same_packet(expected[q][0], hdr, line)) begin
      fail($sformatf("queue %0d: packet %h, expected %h", q, hdr, expected[q][0].pkt.hdr));
    end
    if (error_end != (expected[q][0].pkt.end_error || expected[q][0].expect_error)) begin
      fail($sformatf(
           "queue %0d id %0d: ENDERROR %0b, expected %0b",
           q,
           expected[q][0].id,
           error_end,
           expected[q][0].pkt.end_error || expected[q][0].expect_error
           ));
    end
    void'(expected[q].pop_front());
    delivered_count++;
    checks++;
  endtask

  // ===========================================================================
  // Unpacker
  // ===========================================================================

  bit                             open_packet;
  int unsigned                    open_length;
  int unsigned                    open_count;
  logic        [4:0][CHUNK_W-1:0] open_chunks;
  bit                             continue_next;
  longint                         measured_flits;
  longint                         measured_bytes;
  bit                             measuring;

  task automatic unpack_clear();
    open_packet   = 1'b0;
    open_count    = 0;
    continue_next = 1'b0;
  endtask

  int unsigned            flit_ends;
  int unsigned            flit_end_index;
  logic        [1:0][3:0] flit_end_ptr;
  logic        [1:0]      flit_end_error;

  task automatic finish_packet(int unsigned chunk_index);
    bit error_end;
    error_end = 1'b0;
    if (flit_end_index >= flit_ends) begin
      fail($sformatf("packet ends at chunk %0d without END", chunk_index));
    end else begin
      if (flit_end_ptr[flit_end_index] != 4'(chunk_index * 4 + 3)) begin
        fail($sformatf(
             "END%0dPTR %0d, packet ends at word %0d",
             flit_end_index,
             flit_end_ptr[flit_end_index],
             chunk_index * 4 + 3
             ));
      end
      error_end = flit_end_error[flit_end_index];
    end
    flit_end_index++;
    open_packet = 1'b0;
    deliver(tsy_hdr_t'(open_chunks[0]), {
            open_chunks[4], open_chunks[3], open_chunks[2], open_chunks[1]}, error_end);
  endtask

  task automatic unpack_flit(logic [FLIT_W-1:0] data, tsy_cxs_cntl_t cntl, int unsigned bytes);
    int unsigned            starts;
    int unsigned            start_index;
    int unsigned            used;
    int unsigned            class_starts;
    int unsigned            banks        [2];
    logic        [1:0][1:0] start_ptr;

    // Field rules
    if (cntl.start == 2'b10) fail("START[1] without START[0]");
    if (cntl.end_ == 2'b10) fail("END[1] without END[0]");
    if ((cntl.end_error & ~cntl.end_) != 2'b00) fail("ENDERROR without END");
    starts         = cntl.start[1] ? 2 : cntl.start[0];
    flit_ends      = cntl.end_[1] ? 2 : cntl.end_[0];
    start_ptr      = {cntl.start1_ptr, cntl.start0_ptr};
    flit_end_ptr   = {cntl.end1_ptr, cntl.end0_ptr};
    flit_end_error = cntl.end_error;
    if (starts == 2 && cntl.start1_ptr <= cntl.start0_ptr) fail("start pointers not ascending");
    if (flit_ends == 2 && cntl.end1_ptr <= cntl.end0_ptr) fail("end pointers not ascending");
    checks++;

    // Walk the chunks
    start_index    = 0;
    flit_end_index = 0;
    used           = 0;
    class_starts   = 0;
    for (int unsigned i = 0; i < CHUNKS_PER_FLIT; i++) begin
      logic [CHUNK_W-1:0] chunk;
      chunk = data[i*CHUNK_W+:CHUNK_W];
      if (open_packet) begin
        if (start_index < starts && start_ptr[start_index] == 2'(i)) begin
          fail($sformatf("start at chunk %0d inside an open packet", i));
          start_index++;
        end
        open_chunks[open_count] = chunk;
        open_count++;
        used++;
        if (open_count == open_length) finish_packet(i);
      end else if (start_index < starts && start_ptr[start_index] == 2'(i)) begin
        tsy_hdr_t hdr;
        hdr = tsy_hdr_t'(chunk);
        start_index++;
        used++;
        open_packet    = 1'b1;
        open_chunks[0] = chunk;
        open_count     = 1;
        open_length    = hdr.has_data ? PKT_CHUNKS_LINE : PKT_CHUNKS_HDR;
        // Flits queued before link_up fell are the only ones that may start stored packets
        if (hdr.cls != CLS_LINK && !link_up && flits_since_down >= 5) begin
          fail($sformatf("stored packet started %0d flits after link_up fell", flits_since_down));
        end
        if (hdr.cls != CLS_LINK) begin
          if (class_starts < 2) banks[class_starts] = hdr.bank;
          class_starts++;
        end
        if (open_length == 1) finish_packet(i);
      end else if (chunk != '0) begin
        fail($sformatf("idle chunk %0d not zero", i));
      end
    end
    if (start_index != starts) fail($sformatf("%0d starts used of %0d", start_index, starts));
    if (flit_end_index != flit_ends) begin
      fail($sformatf("%0d ends used of %0d", flit_end_index, flit_ends));
    end
    if (used == 0) fail("flit carries no packet chunk");
    if (class_starts == 2 && banks[0] == banks[1]) fail("two stored starts name one bank");
    if (bytes != used * CHUNK_BYTES)
      fail($sformatf("stat_bytes %0d, flit holds %0d", bytes, used * CHUNK_BYTES));
    if (measuring) begin
      measured_flits++;
      measured_bytes += used * CHUNK_BYTES;
    end
    continue_next = open_packet;
  endtask

  // ===========================================================================
  // Error injection into the staged lines
  // ===========================================================================

  task automatic corrupt_lines(bit double);
    for (int a = 0; a < LINE_RAM_N; a++) begin
      dut.gen_stage[CQ_RSP].u_stage.gen_line.u_line_ram.memory_q[a][5] =
          ~dut.gen_stage[CQ_RSP].u_stage.gen_line.u_line_ram.memory_q[a][5];
      if (double) begin
        dut.gen_stage[CQ_RSP].u_stage.gen_line.u_line_ram.memory_q[a][9] =
            ~dut.gen_stage[CQ_RSP].u_stage.gen_line.u_line_ram.memory_q[a][9];
      end
    end
  endtask

  // ===========================================================================
  // Cycle: drive after the edge, check before the next one
  // ===========================================================================

  int unsigned init_delay;
  int unsigned lc_up_delay;

  task automatic models_clear();
    for (int q = 0; q < NUM_CQ; q++) expected[q].delete();
    peer_clear();
    owed_clear();
    unpack_clear();
    lc_up_expected = 0;
    lc_up_seen     = 0;
    lc_up_wait     = 1'b0;
  endtask

  task automatic drive();
    drive_sources();
    drive_returns();
    drive_owed();
    // The port takes no flit while the link is off or coming up
    tx_ready = (mode == "efficiency") ? 1'b1 : ($urandom_range(0, 99) < ready_pct);
    if (!link_en || port_wait != 0 || hold_ready) tx_ready = 1'b0;
    if (port_wait != 0) port_wait--;

    // Peer link-up packet some cycles after the link is enabled
    peer_init_valid = 1'b0;
    if (!rst_n) begin
      lc_up_req  = 1'b0;
      lc_up_wait = 1'b0;
      return;
    end
    if (link_en && !init_given) begin
      if (init_delay == 0) begin
        peer_init       = draw_init();
        init_sent       = peer_init;
        peer_init_valid = 1'b1;
        init_given      = 1'b1;
      end else begin
        init_delay--;
      end
    end

    // Own link-up request, held until its packet is seen
    if (!link_en) begin
      if (lc_up_req && lc_up_wait) lc_up_expected--;
      lc_up_req  = 1'b0;
      lc_up_wait = 1'b0;
    end else if (!lc_up_req) begin
      if (lc_up_delay == 0) begin
        lc_up_req   = 1'b1;
        lc_up_wait  = 1'b1;
        lc_up_hold  = $urandom_range(0, 20);
        lc_up_delay = $urandom_range(50, 3000);
        lc_up_expected++;
      end else begin
        lc_up_delay--;
      end
    end else if (!lc_up_wait) begin
      if (lc_up_hold == 0) lc_up_req = 1'b0;
      else lc_up_hold--;
    end
  endtask

  task automatic monitor();
    if (!rst_n) begin
      if (rtn_taken != '0) fail("rtn_taken_o nonzero in reset");
      if (pkt_ready != '0) fail("pkt_ready_o high in reset");
      if (tx_valid) fail("tx_flit_valid_o high in reset");
      return;
    end

    if (!tx_ready) ready_since_start = 1'b0;

    // Continuous data: an open packet goes on in the next cycle the port takes a flit
    if (continue_next && tx_ready && !tx_valid && link_en) fail("gap inside a packet");
    if (tx_valid && tx_ready) continue_next = 1'b0;

    // Counter events
    if (stat_flit != (tx_valid && tx_ready)) fail("stat_flit_o differs from the transfer");
    if (!stat_flit && stat_bytes != 0) fail("stat_bytes_o without a flit");
    if (stat_crd_stall) stall_seen++;

    check_taken();

    // Open packet as the unpacker has seen it, up to the previous flit
    if (tx_packet_open !== open_packet) begin
      fail($sformatf(
           "tx_packet_open_o %b, unpacker has a packet %s",
           tx_packet_open,
           open_packet ? "open" : "closed"
           ));
    end

    if (tx_valid && tx_ready) begin
      unpack_flit(tx_data, tx_cntl, stat_bytes);
      flits_since_down++;
    end
    if (link_up) flits_since_down = 0;

    for (int q = 0; q < NUM_CQ; q++) begin
      if (pkt_valid[q] && pkt_ready[q]) begin
        expect_t entry;
        accepted[q]        = 1'b1;
        entry.pkt          = pkt[q];
        entry.expect_error = poison_next[q] && pkt[q].hdr.has_data;
        entry.cycle_in     = cycle;
        entry.id           = pkt[q].hdr.addr[LINE_ADDR_W-1-:24];
        expected[q].push_back(entry);
        accepted_count++;
      end
    end
  endtask

  task automatic retire_accepted();
    for (int q = 0; q < NUM_CQ; q++) begin
      if (accepted[q]) pkt_valid[q] = 1'b0;
    end
    accepted = '0;
  endtask

  // Checks sample before the edge, stimulus changes just after it
  always @(negedge clk) begin
    if (running) begin
      monitor();
      peer_release();
    end
  end

  always @(posedge clk) begin
    if (running) begin
      #1;
      cycle++;
      retire_accepted();
      drive();
    end
  end

  // Control flow resumes after the stimulus of the cycle is in place
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  // ===========================================================================
  // Disturbances
  // ===========================================================================

  task automatic reset_pulse();
    rst_n     = 1'b0;
    lc_up_req = 1'b0;
    models_clear();
    repeat ($urandom_range(1, 4)) step();
    rst_n = 1'b1;

    // An access in the first cycle after reset
    if (!pkt_valid[CQ_RSP]) begin
      pkt[CQ_RSP]       = make_pkt(CQ_RSP, 1'b1);
      pkt_valid[CQ_RSP] = 1'b1;
    end
    init_delay  = $urandom_range(0, 30);
    lc_up_delay = $urandom_range(0, 10);
  endtask

  task automatic link_drop();
    // Every staged packet is discarded, so none of them may be sent after the link returns
    link_en_next = 1'b0;
    // Packets taken until the packer sees the drop are discarded with the rest
    step();
    for (int q = 0; q < NUM_CQ; q++) expected[q].delete();
    repeat ($urandom_range(
        2, 20
    )) begin
      step();
      peer_clear();
      owed_clear();
      unpack_clear();
    end
    link_en_next = 1'b1;
    port_wait    = $urandom_range(0, 30);
    init_delay   = $urandom_range(0, 40);
    lc_up_delay  = $urandom_range(0, 20);
  endtask

  task automatic link_up_gap();
    link_up_next = 1'b0;
    repeat ($urandom_range(20, 200)) step();
    link_up_next = 1'b1;
  endtask

  // Lines with bit errors: link_up low keeps them staged while the RAM is hit
  task automatic inject_round(bit double);
    int unsigned lines;
    int unsigned left;
    int unsigned waited;

    // Empty the staging queues first
    traffic_on = 1'b0;
    waited     = 0;
    do begin
      step();
      waited++;
      left = 0;
      for (int q = 0; q < NUM_CQ; q++) left += expected[q].size() + pkt_valid[q];
    end while (left != 0 && waited < DRAIN_LIMIT);

    link_up_next = 1'b0;
    repeat (10) step();
    poison_next[CQ_RSP] = double;
    lines = $urandom_range(1, 5);
    for (int n = 0; n < lines; n++) begin
      pkt[CQ_RSP]           = make_pkt(CQ_RSP, 1'b1);
      pkt[CQ_RSP].end_error = 1'b0;
      pkt_valid[CQ_RSP]     = 1'b1;
      do step(); while (pkt_valid[CQ_RSP]);
    end
    repeat (5) step();
    corrupt_lines(double);
    poison_next[CQ_RSP] = 1'b0;
    repeat (3) step();
    link_up_next = 1'b1;
    traffic_on   = 1'b1;
  endtask

  // Stop new work and wait for every staged packet and owed credit to leave
  task automatic drain();
    int unsigned waited;
    int unsigned left;
    traffic_on = 1'b0;
    owing      = 1'b0;
    ready_pct  = 100;
    stream.delete();
    waited = 0;
    do begin
      step();
      waited++;
      left = 0;
      for (int q = 0; q < NUM_CQ; q++) left += expected[q].size() + pkt_valid[q];
      for (int f = 0; f < FIELDS; f++) left += owed[f];
      left += lc_up_wait;
    end while (left != 0 && waited < DRAIN_LIMIT);
    repeat (50) step();

    if (left != 0) begin
      for (int q = 0; q < NUM_CQ; q++) begin
        if (expected[q].size() != 0) begin
          fail($sformatf(
               "queue %0d: %0d packets never sent, first id %0d",
               q,
               expected[q].size(),
               expected[q][0].id
               ));
        end
      end
      for (int f = 0; f < FIELDS; f++) begin
        if (owed[f] != 0) fail($sformatf("field %0d: %0d credits still owed", f, owed[f]));
      end
      if (lc_up_wait) fail("requested link-up packet never sent");
    end
    for (int f = 0; f < FIELDS; f++) begin
      if (carried_total[f] != taken_total[f]) begin
        fail($sformatf(
             "field %0d: %0d carried in headers, %0d reported taken",
             f,
             carried_total[f],
             taken_total[f]
             ));
      end
    end
    if (lc_up_seen != lc_up_expected) begin
      fail($sformatf("%0d link-up packets, %0d requested", lc_up_seen, lc_up_expected));
    end
    checks++;
  endtask

  // A line packet always straddles two flits. The port stalls between them
  // and the packer must report the packet open until its last flit is taken.
  task automatic open_round(int unsigned shorts);
    int unsigned waited;
    int unsigned gap;

    for (int n = 0; n < int'(shorts); n++) begin
      pkt[CQ_PER]           = make_pkt(CQ_PER, 1'b0);
      pkt[CQ_PER].end_error = 1'b0;
      pkt_valid[CQ_PER]     = 1'b1;
      do step(); while (pkt_valid[CQ_PER]);
    end
    pkt[CQ_RSP]           = make_pkt(CQ_RSP, 1'b1);
    pkt[CQ_RSP].end_error = 1'b0;
    pkt_valid[CQ_RSP]     = 1'b1;

    waited                = 0;
    while (!open_packet && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (!open_packet) fail("line packet never left a flit open");

    // The stimulus of this cycle is already driven, so the port is held here too
    hold_ready = 1'b1;
    tx_ready   = 1'b0;
    gap        = $urandom_range(1, 20);
    for (int unsigned n = 0; n < gap; n++) begin
      if (!tx_packet_open) fail($sformatf("packet reported closed %0d cycles into the stall", n));
      checks++;
      step();
    end
    hold_ready = 1'b0;

    waited = 0;
    while (open_packet && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    step();
    if (tx_packet_open) fail("packet reported open after its last flit");
    checks++;
    repeat ($urandom_range(0, 10)) step();
  endtask

  // ===========================================================================
  // Credit returns with no class traffic
  // ===========================================================================

  function automatic int unsigned owed_sum();
    int unsigned total;
    total = 0;
    for (int f = 0; f < FIELDS; f++) total += owed[f];
    return total;
  endfunction

  // Credits of 45 packets with lines, freed at once. After the idle wait the
  // credit packets follow back to back, three credits a field each.
  task automatic credit_burst(int unsigned idle_limit);
    int unsigned packets;
    int unsigned wait_cycles;
    int unsigned first_cycle;
    int unsigned credit_packets;
    int unsigned waited;
    packets     = 45;
    wait_cycles = (idle_limit == 0) ? 1 : idle_limit;
    crd_idle    = 8'(idle_limit);
    repeat (4) step();

    owed[CQ_RSP] += packets;
    owed[NUM_CQ] += (packets + 1) / 2;
    owed[NUM_CQ+1] += packets / 2;
    owed[NUM_CQ+RXB_HDR_BANKS+DQ_RSP] += packets;
    first_cycle     = cycle + 1;
    credit_packets  = lc_credit_seen;
    last_take_cycle = 0;
    waited          = 0;
    while (owed_sum() != 0 && waited < DRAIN_LIMIT) begin
      step();
      waited++;
      if (last_take_cycle != 0 && last_take_cycle < first_cycle + wait_cycles) begin
        fail($sformatf("credits returned %0d cycles after they were owed, idle limit %0d",
                       last_take_cycle - first_cycle, idle_limit));
      end
    end
    if (owed_sum() != 0) fail($sformatf("%0d credits never returned", owed_sum()));
    if (last_take_cycle > first_cycle + wait_cycles + (packets + 2) / 3 + 1) begin
      fail($sformatf("last of %0d credits returned %0d cycles after they were owed, idle limit %0d",
                     packets, last_take_cycle - first_cycle, idle_limit));
    end
    repeat (10) step();
    $display("burst at idle limit %0d: returned in %0d cycles by %0d credit packets", idle_limit,
             last_take_cycle - first_cycle + 1, lc_credit_seen - credit_packets);
    checks++;
  endtask

  // Write-backs with lines leave the own buffer one every other cycle, and
  // nothing goes back. A credit waits the idle limit, then at most one credit
  // packet for every six cycles that it has waited, and two cycles of latency.
  task automatic credit_stream(int unsigned idle_limit, int unsigned cycles);
    int unsigned wait_cycles;
    int unsigned bank;
    int unsigned waited;
    wait_cycles = (idle_limit == 0) ? 1 : idle_limit;
    crd_idle    = 8'(idle_limit);
    repeat (4) step();

    track_field = CQ_WB;
    age_limit   = wait_cycles + wait_cycles / 4 + 4;
    age_max     = 0;
    track_age   = 1'b1;
    bank        = 0;
    for (int unsigned n = 0; n < cycles; n++) begin
      step();
      if (n % 2 == 0) begin
        owed[CQ_WB]++;
        owed_since.push_back(cycle + 1);
        owed[NUM_CQ+bank]++;
        owed[NUM_CQ+RXB_HDR_BANKS+DQ_WB]++;
        bank = 1 - bank;
      end
    end
    waited = 0;
    while (owed_sum() != 0 && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (owed_sum() != 0) fail($sformatf("%0d credits never returned", owed_sum()));
    track_age = 1'b0;
    owed_since.delete();
    $display("stream at idle limit %0d: oldest credit returned after %0d cycles (limit %0d)",
             idle_limit, age_max, age_limit);
    checks++;
  endtask

  // ===========================================================================
  // Link-control headers on every port of every socket
  // ===========================================================================

  task automatic link_ids_round(int unsigned socket, int unsigned port);
    int unsigned up_before;
    int unsigned credit_before;
    int unsigned waited;

    // The identities are straps, changed only while the link is disabled
    link_en_next = 1'b0;
    repeat (4) begin
      step();
      peer_clear();
      owed_clear();
      unpack_clear();
    end
    socket_id    = SOCKET_W'(socket);
    peer_id      = SOCKET_W'(socket ^ (1 << port));
    link_en_next = 1'b1;
    init_delay   = 2;
    lc_up_delay  = 2;

    up_before = lc_up_seen;
    waited    = 0;
    while (lc_up_seen == up_before && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (lc_up_seen == up_before) fail($sformatf("socket %0d port %0d: no link-up packet", socket,
                                                port));

    // Owed only now, so that the link-up packet does not carry them
    credit_before = lc_credit_seen;
    owed[CQ_PER] += 2;
    waited = 0;
    while (lc_credit_seen == credit_before && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (lc_credit_seen == credit_before) begin
      fail($sformatf("socket %0d port %0d: no credit packet", socket, port));
    end
    checks++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  int unsigned idle_limits[4] = '{32, 64, 1, 0};

  task automatic draw_knobs();
    for (int q = 0; q < NUM_CQ; q++) offer_pct[q] = $urandom_range(5, 60);
    line_pct      = $urandom_range(20, 80);
    end_error_pct = $urandom_range(0, 4);
    ready_pct     = $urandom_range(40, 100);
    release_pct   = $urandom_range(20, 90);
    owe_pct       = $urandom_range(0, 40);
    crd_idle      = 8'($urandom_range(0, 40));
    req_starve    = 8'($urandom_range(0, 12));
  endtask

  task automatic build_stream(int unsigned packets);
    for (int n = 0; n < packets; n++) begin
      stream_t item;
      bit      with_line;
      with_line = (n % 2 == 0);
      if (with_line || !all_queues) item.queue = $urandom_range(CQ_RSP, CQ_WB);
      else item.queue = $urandom_range(0, NUM_CQ - 1);
      item.pkt = make_pkt(item.queue, with_line);
      stream.push_back(item);
    end

    // Shuffle sizes within pairs so that the stream is 1:1 but not alternating
    for (int n = 0; n + 1 < stream.size(); n += 2) begin
      if ($urandom_range(0, 1) == 1) begin
        stream_t swap;
        swap        = stream[n];
        stream[n]   = stream[n+1];
        stream[n+1] = swap;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    all_queues = !$test$plusargs("data_queues");
    hold_ready = 1'b0;
    hold_banks = $test$plusargs("hold_banks");
    track_age  = 1'b0;
    track_field = 0;
    age_limit  = 0;
    age_max    = 0;
    last_take_cycle = 0;
    void'($urandom(seed));

    checks          = 0;
    errors          = 0;
    cycle           = 0;
    next_id         = 0;
    accepted_count  = 0;
    delivered_count = 0;
    stall_seen      = 0;
    measured_flits  = 0;
    measured_bytes  = 0;
    measuring       = 1'b0;
    for (int q = 0; q < NUM_CQ; q++) poison_next[q] = 1'b0;
    accepted          = '0;
    running           = 1'b0;
    bank_peak         = 0;
    port_wait         = 0;
    last_start_cycle  = 0;
    ready_since_start = 1'b0;
    high_run          = 0;
    high_run_max      = 0;
    check_starve      = (mode == "efficiency");
    draw_knobs();

    socket_id       = SOCKET_W'($urandom);
    peer_id         = socket_id ^ SOCKET_W'(1 << $urandom_range(0, NUM_PORTS - 1));
    link_en_next    = 1'b1;
    link_up_next    = 1'b1;
    lc_up_req       = 1'b0;
    pkt_valid       = '0;
    pkt             = '0;
    peer_crd_valid  = 1'b0;
    peer_crd        = '0;
    peer_init_valid = 1'b0;
    peer_init       = '0;
    rtn_owed        = '0;
    tx_ready        = 1'b0;
    traffic_on      = 1'b1;
    owing           = 1'b1;
    init_delay      = 5;
    lc_up_delay     = 3;
    models_clear();

    if (mode == "efficiency") begin
      owe_pct    = 10;
      req_starve = 8'd6;
      build_stream(16000);
    end

    rst_n   = 1'b0;
    running = 1'b1;
    repeat (3) step();
    rst_n = 1'b1;

    if (mode == "efficiency") begin
      repeat (200) step();
      measuring = 1'b1;
      while (measured_flits < 6000 && stream.size() != 0) step();
      measuring = 1'b0;
      drain();
      if (measured_flits < 5000) fail($sformatf("only %0d flits measured", measured_flits));
      begin
        real efficiency;
        efficiency = (measured_flits == 0) ? 0.0 : real'(measured_bytes) / real'(measured_flits);
        $display("packing efficiency: %0.2f bytes per valid flit (target 56)", efficiency);
        if (efficiency < 56.0) fail($sformatf("packing efficiency %0.2f below 56", efficiency));
        checks++;
      end
    end else if (mode == "credits") begin
      traffic_on = 1'b0;
      owing      = 1'b0;
      ready_pct  = 100;
      repeat (200) step();

      // No further link-up packet, which would carry credits before the idle wait
      lc_up_delay = 32'hffff_ffff;
      foreach (idle_limits[i]) begin
        credit_burst(idle_limits[i]);
        credit_stream(idle_limits[i], 600);
      end
      drain();
    end else if (mode == "link_ids") begin
      traffic_on = 1'b0;
      owing      = 1'b0;
      ready_pct  = 100;
      crd_idle   = 8'd4;
      repeat (50) step();
      for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          link_ids_round(socket, port);
        end
      end
      drain();
    end else if (mode == "open") begin
      // No credit packets, whose idle check counts from the end of a packet
      traffic_on = 1'b0;
      owing      = 1'b0;
      ready_pct  = 100;
      repeat (200) step();
      for (int round = 0; round < 40; round++) open_round($urandom_range(0, 3));
      drain();
    end else if (mode == "ecc") begin
      repeat (500) step();
      for (int round = 0; round < 6; round++) begin
        inject_round(round % 2 == 0);
        repeat ($urandom_range(100, 600)) step();
      end
      drain();
    end else begin
      for (int unsigned n = 0; n < cycles; n++) begin
        step();
        if (n == cycles / 3) reset_pulse();
        if (n == cycles / 2) link_drop();
        if (n % 4000 == 1000) link_up_gap();
      end
      drain();
      if (stall_seen == 0) fail("no credit stall seen");
    end

    $display("accepted %0d delivered %0d link-up %0d credit packets %0d stalls %0d",
             accepted_count, delivered_count, lc_up_seen, lc_credit_seen, stall_seen);
    $display("most slots in use in one bank: %0d", bank_peak);
    $display("longest run of other classes past a waiting request: %0d (limit %0d)", high_run_max,
             req_starve);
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
