// =============================================================================
// tb_tag_env.sv : token cache or home filter against a cache model
// =============================================================================

module tb_tag_env
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter bit          HF      = 1'b0,
    parameter int unsigned LINES   = 1024,
    parameter int unsigned NUM_REQ = 6
);

  import tsy_tcache_pkg::*;
  import tsy_hfilter_pkg::*;

  // ===========================================================================
  // Geometry, as the specification gives it
  // ===========================================================================

  localparam int unsigned WAYS = 16;
  localparam int unsigned BANKS = HF ? HF_BANKS : TC_BANKS;
  localparam int unsigned SETS = LINES / WAYS / BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_BITS = LINE_ADDR_W - BANK_W - SET_W;
  localparam int unsigned FW = HF ? HF_FIELDS_W : TC_FIELDS_W;
  localparam int unsigned ENTRY_W = TAG_BITS + 2 + 2 + AGENT_IDX_W + FW;
  localparam int unsigned CHECK_W = tsy_secded_pkg::check_bits(ENTRY_W);
  localparam int unsigned WORD_W = ENTRY_W + CHECK_W;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned STUCK_LIMIT = 2000;
  localparam int unsigned FOOT_TAGS = 24;
  localparam int unsigned QUEUE_DEPTH = 2;

  // Requester ports, then the intake port of every bank
  localparam int unsigned TB_PORTS = NUM_REQ + BANKS;

  // Operations per cycle at 0.45 remote reads a cycle
  localparam real TC_DEMAND = 4.5;
  localparam real HF_DEMAND = 1.35;

  typedef logic [LINE_ADDR_W-1:0] addr_t;
  typedef logic [26:0] fields_t;

  typedef struct {
    logic [63:0] tag;
    int          state;
    int          kind;
    int          index;
    fields_t     fields;
  } mentry_t;

  typedef struct {
    int      op;
    int      port;
    int      status;
    addr_t   addr;
    int      way;
    int      state;
    int      kind;
    int      index;
    fields_t fields;
    int      req_kind;
    int      req_index;
    addr_t   req_addr;
  } expect_t;

  typedef struct {
    addr_t addr;
    int    kind;
    int    index;
  } bound_t;

  typedef struct {
    int      op;
    addr_t   addr;
    int      id;
    int      kind;
    int      index;
    fields_t fields;
  } request_t;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                clk;
  logic                                                rst_n;
  logic                                                ready;
  logic            [TC_WAY_LIMIT_W-1:0]                way_limit;
  logic            [      TB_PORTS-1:0]                req_valid;
  logic            [      TB_PORTS-1:0]                req_ready;
  tsy_tag_op_e     [      TB_PORTS-1:0]                req_op;
  addr_t           [      TB_PORTS-1:0]                req_addr;
  logic            [      TB_PORTS-1:0][ TAG_ID_W-1:0] req_id;
  tsy_agent_t      [      TB_PORTS-1:0]                req_agent;
  fields_t         [      TB_PORTS-1:0]                req_fields;
  logic            [      TB_PORTS-1:0]                rsp_valid;
  logic            [      TB_PORTS-1:0]                rsp_ready;
  tsy_tag_status_e [      TB_PORTS-1:0]                rsp_status;
  logic            [      TB_PORTS-1:0][ TAG_ID_W-1:0] rsp_id;
  addr_t           [      TB_PORTS-1:0]                rsp_addr;
  logic            [      TB_PORTS-1:0][TAG_WAY_W-1:0] rsp_way;
  tsy_tag_state_e  [      TB_PORTS-1:0]                rsp_state;
  tsy_agent_t      [      TB_PORTS-1:0]                rsp_agent;
  fields_t         [      TB_PORTS-1:0]                rsp_fields;
  tsy_tag_err_t                                        err;

  if (HF) begin : g_dut
    tsy_hf_req_t [TB_PORTS-1:0] req;
    tsy_hf_rsp_t [TB_PORTS-1:0] rsp;

    for (genvar p = 0; p < TB_PORTS; p++) begin : g_port
      assign req[p].op     = req_op[p];
      assign req[p].addr   = req_addr[p];
      assign req[p].id     = req_id[p];
      assign req[p].agent  = req_agent[p];
      assign req[p].fields = tsy_hf_fields_t'(req_fields[p][FW-1:0]);
      assign rsp_status[p] = rsp[p].status;
      assign rsp_id[p]     = rsp[p].id;
      assign rsp_addr[p]   = rsp[p].addr;
      assign rsp_way[p]    = rsp[p].way;
      assign rsp_state[p]  = rsp[p].state;
      assign rsp_agent[p]  = rsp[p].agent;
      assign rsp_fields[p] = fields_t'(rsp[p].fields);
    end

    tsy_hfilter #(
        .LINES  (LINES),
        .NUM_REQ(NUM_REQ)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .ready_o    (ready),
        .req_valid_i(req_valid[NUM_REQ-1:0]),
        .req_ready_o(req_ready[NUM_REQ-1:0]),
        .req_i      (req[NUM_REQ-1:0]),
        .rsp_valid_o(rsp_valid[NUM_REQ-1:0]),
        .rsp_ready_i(rsp_ready[NUM_REQ-1:0]),
        .rsp_o      (rsp[NUM_REQ-1:0]),
        .hf_ik_req_valid_i(req_valid[TB_PORTS-1:NUM_REQ]),
        .hf_ik_req_ready_o(req_ready[TB_PORTS-1:NUM_REQ]),
        .hf_ik_req_i      (req[TB_PORTS-1:NUM_REQ]),
        .hf_ik_rsp_valid_o(rsp_valid[TB_PORTS-1:NUM_REQ]),
        .hf_ik_rsp_ready_i(rsp_ready[TB_PORTS-1:NUM_REQ]),
        .hf_ik_rsp_o      (rsp[TB_PORTS-1:NUM_REQ]),
        .err_o      (err)
    );
  end else begin : g_dut
    tsy_tc_req_t [TB_PORTS-1:0] req;
    tsy_tc_rsp_t [TB_PORTS-1:0] rsp;

    for (genvar p = 0; p < TB_PORTS; p++) begin : g_port
      assign req[p].op     = req_op[p];
      assign req[p].addr   = req_addr[p];
      assign req[p].id     = req_id[p];
      assign req[p].agent  = req_agent[p];
      assign req[p].fields = tsy_tc_fields_t'(req_fields[p][FW-1:0]);
      assign rsp_status[p] = rsp[p].status;
      assign rsp_id[p]     = rsp[p].id;
      assign rsp_addr[p]   = rsp[p].addr;
      assign rsp_way[p]    = rsp[p].way;
      assign rsp_state[p]  = rsp[p].state;
      assign rsp_agent[p]  = rsp[p].agent;
      assign rsp_fields[p] = fields_t'(rsp[p].fields);
    end

    tsy_tcache #(
        .LINES  (LINES),
        .NUM_REQ(NUM_REQ)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .ready_o    (ready),
        .way_limit_i(way_limit),
        .req_valid_i(req_valid[NUM_REQ-1:0]),
        .req_ready_o(req_ready[NUM_REQ-1:0]),
        .req_i      (req[NUM_REQ-1:0]),
        .rsp_valid_o(rsp_valid[NUM_REQ-1:0]),
        .rsp_ready_i(rsp_ready[NUM_REQ-1:0]),
        .rsp_o      (rsp[NUM_REQ-1:0]),
        .tc_ik_req_valid_i(req_valid[TB_PORTS-1:NUM_REQ]),
        .tc_ik_req_ready_o(req_ready[TB_PORTS-1:NUM_REQ]),
        .tc_ik_req_i      (req[TB_PORTS-1:NUM_REQ]),
        .tc_ik_rsp_valid_o(rsp_valid[TB_PORTS-1:NUM_REQ]),
        .tc_ik_rsp_ready_i(rsp_ready[TB_PORTS-1:NUM_REQ]),
        .tc_ik_rsp_o      (rsp[TB_PORTS-1:NUM_REQ]),
        .err_o      (err)
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Array access from the testbench: bit flips and the final contents
  // ===========================================================================

  logic              flip_request;
  int                flip_bank;
  int                flip_way;
  int                flip_set;
  logic [WORD_W-1:0] flip_mask;
  logic              snap_request;
  logic [WORD_W-1:0] snap         [BANKS][WAYS][SETS];
  bit                stuck_on;
  int                stuck_bank;
  int                stuck_way;
  int                stuck_set;
  int                stuck_bit;
  logic              stuck_value;
  bit                stuck_invert;

  for (genvar b = 0; b < BANKS; b++) begin : g_mem_bank
    for (genvar w = 0; w < WAYS; w++) begin : g_mem_way
      always @(flip_request) begin
        if (flip_bank == b && flip_way == w) begin
          g_dut.u_dut.u_array.g_bank[b].u_bank.g_way[w].u_ram.memory_q[flip_set] =
              g_dut.u_dut.u_array.g_bank[b].u_bank.g_way[w].u_ram.memory_q[flip_set] ^ flip_mask;
        end
      end
      // A stuck cell: the bit returns to its stuck value after every write
      always @(negedge clk) begin
        if (stuck_on && stuck_bank == b && stuck_way == w) begin
          if (stuck_invert) begin
            stuck_value = !g_dut.u_dut.u_array.g_bank[b].u_bank.g_way[w].u_ram.memory_q[
                stuck_set][stuck_bit];
            stuck_invert = 1'b0;
          end
          g_dut.u_dut.u_array.g_bank[b].u_bank.g_way[w].u_ram.memory_q[stuck_set][stuck_bit] =
              stuck_value;
        end
      end
      always @(snap_request) begin
        for (int s = 0; s < SETS; s++) begin
          snap[b][w][s] = g_dut.u_dut.u_array.g_bank[b].u_bank.g_way[w].u_ram.memory_q[s];
        end
      end
    end
  end

  // Operations leaving the port queues of each bank, in the bank's order
  logic [BANKS-1:0][NUM_REQ:0] bank_take;

  for (genvar b = 0; b < BANKS; b++) begin : g_take
    assign bank_take[b] = g_dut.u_dut.u_array.g_bank[b].u_bank.u_issue.take;
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  mentry_t     model            [  BANKS] [SETS] [WAYS];
  int          rr               [  BANKS];
  bit          fenced           [  BANKS] [SETS];
  bit          fence_pending    [  BANKS] [SETS];
  int          fence_way        [  BANKS] [SETS];
  expect_t     expected         [TB_PORTS] [int];
  expect_t     unc_expected     [      $];
  bound_t      bound            [TB_PORTS] [   $];
  request_t    queued           [TB_PORTS] [BANKS] [$];
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;
  int unsigned accepted;
  int unsigned corrected_seen;
  int unsigned status_seen      [     16];
  int          status_of        [TB_PORTS] [int];
  int          way_of           [TB_PORTS] [int];
  addr_t       addr_of          [TB_PORTS] [int];
  int unsigned uncorrected_seen;
  int unsigned stuck_seen;
  int          limit_value;
  bit          errors_allowed;

  function automatic int bank_of(addr_t addr);
    return int'(addr[BANK_W-1:0] ^ addr[BANK_W+SET_W+:BANK_W]);
  endfunction

  function automatic int set_of(addr_t addr);
    return int'(addr[BANK_W+:SET_W]);
  endfunction

  function automatic logic [63:0] tag_of(addr_t addr);
    return 64'(addr >> (BANK_W + SET_W));
  endfunction

  function automatic addr_t make_addr(int bank, int set, logic [63:0] tag);
    addr_t addr;
    addr = addr_t'(tag) << (BANK_W + SET_W);
    addr[BANK_W+:SET_W] = SET_W'(set);
    addr[BANK_W-1:0] = BANK_W'(bank) ^ BANK_W'(tag);
    return addr;
  endfunction

  function automatic bit is_live(int state);
    return state == TST_PENDING || state == TST_VALID;
  endfunction

  function automatic bit frees(fields_t fields);
    if (HF) begin
      return fields[5:2] == 4'd8 && !fields[0];
    end
    return fields[26:23] == 4'd0 && fields[20:5] == 16'd0;
  endfunction

  function automatic fields_t alloc_fields();
    return HF ? fields_t'(6'b1000_1_0) : '0;
  endfunction

  function automatic int effective_limit();
    if (HF) return WAYS;
    if (limit_value < 1) return 1;
    if (limit_value > WAYS) return WAYS;
    return limit_value;
  endfunction

  function automatic void model_clear(); /*verilator no_inline_task*/
    for (int b = 0; b < BANKS; b++) begin
      rr[b] = 0;
      for (int s = 0; s < SETS; s++) begin
        fenced[b][s] = 0;
        fence_pending[b][s] = 0;
        for (int w = 0; w < WAYS; w++) begin
          model[b][s][w] = '{tag: '0, state: TST_INVALID, kind: 0, index: 0, fields: '0};
        end
      end
    end
    for (int p = 0; p < TB_PORTS; p++) begin
      expected[p].delete();
      bound[p].delete();
      for (int b = 0; b < BANKS; b++) queued[p][b].delete();
    end
    unc_expected.delete();
  endfunction

  function automatic void take_entry(ref expect_t e, input mentry_t m, input int way);
    e.way    = way;
    e.state  = m.state;
    e.kind   = m.kind;
    e.index  = m.index;
    e.fields = m.fields;
  endfunction

  // One operation at the moment it is accepted, in acceptance order per set
  function automatic expect_t model_apply(int port, int op, addr_t addr, int kind, int index,
                                          fields_t fields); /*verilator no_inline_task*/
    expect_t        e;
    int             b;
    int             s;
    logic    [63:0] t;
    int             hit;
    int             limit;
    int             free;
    int             victim;
    b = bank_of(addr);
    s = set_of(addr);
    t = tag_of(addr);
    e = '{
        op: op,
        port: port,
        status: TRS_MISS,
        addr: addr,
        way: 0,
        state: TST_INVALID,
        kind: 0,
        index: 0,
        fields: '0,
        req_kind: kind,
        req_index: index,
        req_addr: addr
    };

    if (fence_pending[b][s]) begin
      expect_t u;
      fence_pending[b][s] = 0;
      fenced[b][s] = 1;
      u = e;
      u.way = fence_way[b][s];
      u.state = b;
      u.index = s;
      unc_expected.push_back(u);
    end
    if (fenced[b][s]) begin
      e.status = TRS_POISON;
      return e;
    end

    hit = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (is_live(model[b][s][w].state) && model[b][s][w].tag == t) begin
        hit = w;
      end
    end
    limit = effective_limit();

    case (op)
      TOP_LOOKUP: begin
        if (hit >= 0) begin
          e.status = TRS_OK;
          take_entry(e, model[b][s][hit], hit);
        end
      end
      TOP_ACQUIRE: begin
        if (hit >= 0 && model[b][s][hit].kind != AGK_NONE) begin
          e.status = TRS_BUSY;
          take_entry(e, model[b][s][hit], hit);
        end else if (hit >= 0) begin
          model[b][s][hit].kind = kind;
          model[b][s][hit].index = index;
          e.status = TRS_ACQUIRED;
          take_entry(e, model[b][s][hit], hit);
        end else begin
          free = -1;
          for (int w = limit - 1; w >= 0; w--) begin
            if (model[b][s][w].state == TST_INVALID) free = w;
          end
          victim = -1;
          for (int k = 0; k < WAYS; k++) begin
            int w;
            w = (rr[b] + k) % WAYS;
            if (victim < 0 && w < limit && model[b][s][w].state == TST_VALID
                && model[b][s][w].kind == AGK_NONE) begin
              victim = w;
            end
          end
          if (free >= 0) begin
            model[b][s][free] = '{
                tag: t,
                state: HF ? TST_VALID : TST_PENDING,
                kind: kind,
                index: index,
                fields: alloc_fields()
            };
            e.status = TRS_ALLOCATED;
            take_entry(e, model[b][s][free], free);
          end else if (victim >= 0) begin
            e.status = TRS_SET_FULL;
            e.addr   = make_addr(b, s, model[b][s][victim].tag);
            take_entry(e, model[b][s][victim], victim);
            rr[b] = (victim + 1) % WAYS;
          end else begin
            e.status = TRS_SET_BUSY;
          end
        end
      end
      TOP_FILL: begin
        int live;
        if (hit >= 0 && model[b][s][hit].kind != AGK_NONE) begin
          e.status = TRS_BUSY;
          take_entry(e, model[b][s][hit], hit);
        end else if (hit >= 0) begin
          model[b][s][hit].kind = kind;
          model[b][s][hit].index = index;
          e.status = TRS_ACQUIRED;
          take_entry(e, model[b][s][hit], hit);
        end else begin
          // Any way may be taken, and the victim is a valid unbound way
          free = -1;
          live = 0;
          for (int w = WAYS - 1; w >= 0; w--) begin
            if (model[b][s][w].state == TST_INVALID) free = w;
            if (is_live(model[b][s][w].state)) live++;
          end
          victim = -1;
          for (int k = 0; k < WAYS; k++) begin
            int w;
            w = (rr[b] + k) % WAYS;
            if (victim < 0 && model[b][s][w].state == TST_VALID && model[b][s][w].kind == AGK_NONE)
            begin
              victim = w;
            end
          end
          if (free >= 0) begin
            model[b][s][free] = '{
                tag: t,
                state: HF ? TST_VALID : TST_PENDING,
                kind: kind,
                index: index,
                fields: alloc_fields()
            };
            if (live >= limit && victim >= 0) begin
              e.status = TRS_ALLOC_VICTIM;
              e.addr   = make_addr(b, s, model[b][s][victim].tag);
              take_entry(e, model[b][s][victim], victim);
              rr[b] = (victim + 1) % WAYS;
            end else begin
              e.status = (live >= limit) ? TRS_ALLOC_OVER : TRS_ALLOCATED;
              take_entry(e, model[b][s][free], free);
            end
          end else if (victim >= 0) begin
            e.status = TRS_SET_FULL;
            e.addr   = make_addr(b, s, model[b][s][victim].tag);
            take_entry(e, model[b][s][victim], victim);
            rr[b] = (victim + 1) % WAYS;
          end else begin
            e.status = TRS_SET_BUSY;
          end
        end
      end
      TOP_RETURN: begin
        // Home filter only: tokens back to an unbound way
        int sum;
        if (!HF) begin
          e.status = TRS_NOT_BOUND;
          if (hit >= 0) take_entry(e, model[b][s][hit], hit);
        end else if (hit < 0) begin
          e.status = TRS_MISS;
        end else if (model[b][s][hit].kind != AGK_NONE) begin
          e.status = TRS_BUSY;
          take_entry(e, model[b][s][hit], hit);
        end else begin
          sum = int'(model[b][s][hit].fields[5:2]) + int'(fields[5:2]);
          if (sum > 8) begin
            e.status = TRS_NOT_BOUND;
          end else if (sum == 8 && !model[b][s][hit].fields[0]) begin
            model[b][s][hit] = '{tag: '0, state: TST_INVALID, kind: 0, index: 0, fields: '0};
            e.status = TRS_FREED;
          end else begin
            model[b][s][hit].fields[5:2] = 4'(sum);
            model[b][s][hit].fields[1] = model[b][s][hit].fields[1] | fields[1];
            e.status = TRS_OK;
          end
          take_entry(e, model[b][s][hit], hit);
        end
      end
      default: begin
        if (hit >= 0 && model[b][s][hit].kind != AGK_NONE && model[b][s][hit].kind == kind
            && model[b][s][hit].index == index) begin
          if (op == TOP_WRITE) begin
            model[b][s][hit].fields = fields;
            e.status = TRS_OK;
          end else if (frees(fields)) begin
            model[b][s][hit] = '{tag: '0, state: TST_INVALID, kind: 0, index: 0, fields: '0};
            e.status = TRS_FREED;
          end else begin
            model[b][s][hit].fields = fields;
            model[b][s][hit].state = TST_VALID;
            model[b][s][hit].kind = AGK_NONE;
            model[b][s][hit].index = 0;
            e.status = TRS_OK;
          end
          take_entry(e, model[b][s][hit], hit);
        end else begin
          e.status = TRS_NOT_BOUND;
          if (hit >= 0) take_entry(e, model[b][s][hit], hit);
        end
      end
    endcase
    return e;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  string              test_name;
  int unsigned        seed;
  int                 load_pct;
  int                 lookup_pct;
  int                 ready_pct;
  int                 foot_banks;
  int                 foot_sets;
  int                 set_stride;
  bit                 spread;
  bit                 paused;
  logic        [63:0] tag_base;
  int unsigned        next_id    [TB_PORTS];
  int                 hot_pct;
  int                 fill_pct;
  int                 intake_pct;

  function automatic addr_t pick_addr(); /*verilator no_inline_task*/
    int b;
    int s;
    if (spread) begin
      b = $urandom_range(0, BANKS - 1);
      s = $urandom_range(0, SETS - 1);
      return make_addr(b, s, tag_base + 64'($urandom_range(0, 4095)));
    end
    b = $urandom_range(0, foot_banks - 1);
    s = ($urandom_range(0, foot_sets - 1) * set_stride) % SETS;
    return make_addr(b, s, tag_base + 64'($urandom_range(0, FOOT_TAGS - 1)));
  endfunction

  // A port's line: the intake port of a bank keeps to its bank, and a hot
  // bank draws a share of the other ports' traffic
  function automatic addr_t pick_port_addr(int p); /*verilator no_inline_task*/
    addr_t a;
    a = pick_addr();
    if (p >= NUM_REQ) begin
      return make_addr(p - NUM_REQ, set_of(a), tag_of(a));
    end
    if ($urandom_range(0, 99) < hot_pct) begin
      return make_addr(0, set_of(a), tag_of(a));
    end
    return a;
  endfunction

  function automatic fields_t pick_fields(bit free_bias);
    fields_t f;
    f = fields_t'({$urandom, $urandom});
    if (HF) begin
      f[26:6] = '0;
      f[5:2]  = 4'($urandom_range(0, 8));
      if (free_bias) begin
        f[5:2] = 4'd8;
        f[0]   = 1'b0;
      end
    end else begin
      f[26:23] = 4'($urandom_range(0, 8));
      if ($urandom_range(0, 3) == 0) f[20:5] = '0;
      if (free_bias) begin
        f[26:23] = '0;
        f[20:5]  = '0;
      end
    end
    return f;
  endfunction

  function automatic void drive_port(int p); /*verilator no_inline_task*/
    int     choice;
    int     acquire_end;
    int     agent_slot;
    bound_t pick;
    if (p == 0 && directed_q.size() != 0) begin
      drive_directed();
      return;
    end
    if (paused || $urandom_range(0, 99) >= ((p >= NUM_REQ) ? intake_pct : load_pct)) begin
      req_valid[p] = 1'b0;
      return;
    end
    agent_slot   = $urandom_range(0, 3);
    req_valid[p] = 1'b1;
    req_id[p]    = TAG_ID_W'(next_id[p]);
    next_id[p]++;
    // Agent indices skip 32 to 63, the token cache's eviction slots, whose
    // acquires the line order checker does not model
    req_agent[p] = '{
        kind: tsy_agent_kind_e'((p % 3) + 1),
        index: AGENT_IDX_W'(((p < 8) ? p * 4 : 64 + (p - 8) * 4) + agent_slot)
    };
    req_addr[p] = pick_port_addr(p);
    req_fields[p] = pick_fields(1'b0);
    choice = $urandom_range(0, 99);
    acquire_end = lookup_pct + (100 - lookup_pct) * 35 / 75;
    if (choice < lookup_pct) begin
      req_op[p] = TOP_LOOKUP;
    end else if (choice < acquire_end) begin
      req_op[p] = TOP_ACQUIRE;
      if (fill_pct > 0 && $urandom_range(0, 99) < fill_pct) begin
        req_op[p] = HF ? TOP_RETURN : TOP_FILL;
        if (HF) begin
          req_fields[p][5:2] = 4'($urandom_range(1, 4));
          req_fields[p][1]   = 1'($urandom_range(0, 1));
        end
      end
    end else begin
      req_op[p] = (choice < acquire_end + (100 - acquire_end) * 15 / 40) ? TOP_WRITE : TOP_RELEASE;
      if (bound[p].size() != 0 && $urandom_range(0, 9) < 8) begin
        pick = bound[p][$urandom_range(0, bound[p].size()-1)];
        req_addr[p] = pick.addr;
        req_agent[p] = '{kind: tsy_agent_kind_e'(pick.kind), index: AGENT_IDX_W'(pick.index)};
      end
      if (req_op[p] == TOP_RELEASE) begin
        req_fields[p] = pick_fields($urandom_range(0, 9) < 4);
      end
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic void check_response(int p); /*verilator no_inline_task*/
    expect_t e;
    int      id;
    id = int'(rsp_id[p]);
    if (!expected[p].exists(id)) begin
      fail($sformatf("port %0d: response with id %0d not expected", p, id));
      return;
    end
    e = expected[p][id];
    expected[p].delete(id);
    checks++;
    status_seen[e.status]++;
    status_of[p][id] = int'(rsp_status[p]);
    way_of[p][id] = int'(rsp_way[p]);
    addr_of[p][id] = rsp_addr[p];
    if (int'(rsp_status[p]) != e.status || rsp_addr[p] != e.addr || int'(rsp_way[p]) != e.way
        || int'(rsp_state[p]) != e.state || int'(rsp_agent[p].kind) != e.kind
        || int'(rsp_agent[p].index) != e.index || rsp_fields[p][FW-1:0] != e.fields[FW-1:0]) begin
      fail($sformatf(
           {
             "port %0d id %0d op %0d addr %h: expected status %0d addr %h way %0d ",
             "state %0d agent %0d/%0d fields %h, seen status %0d addr %h way %0d ",
             "state %0d agent %0d/%0d fields %h"
           },
           p,
           id,
           e.op,
           e.req_addr,
           e.status,
           e.addr,
           e.way,
           e.state,
           e.kind,
           e.index,
           e.fields[FW-1:0],
           rsp_status[p],
           rsp_addr[p],
           rsp_way[p],
           rsp_state[p],
           rsp_agent[p].kind,
           rsp_agent[p].index,
           rsp_fields[p][FW-1:0]
           ));
    end

    // Bindings as the agents see them
    if (e.status inside {TRS_ACQUIRED, TRS_ALLOCATED, TRS_ALLOC_VICTIM, TRS_ALLOC_OVER}) begin
      bound[p].push_back('{addr: e.req_addr, kind: e.req_kind, index: e.req_index});
    end else if (e.op == TOP_RELEASE && (e.status == TRS_FREED || e.status == TRS_OK)) begin
      for (int i = bound[p].size() - 1; i >= 0; i--) begin
        if (bound[p][i].addr == e.req_addr) bound[p].delete(i);
      end
    end
  endfunction

  function automatic void check_error_event(); /*verilator no_inline_task*/
    expect_t u;
    if (!err.valid) return;
    checks++;
    if (err.code == ERR_CODE_TAG_CORRECTED) begin
      corrected_seen += 1 + err.extra;
      if (!errors_allowed) fail("corrected error event without an injected error");
      if (stuck_on) begin
        stuck_seen++;
        if (int'(err.bank) != stuck_bank || int'(err.set) != stuck_set
            || int'(err.way) != stuck_way || err.extra != 0) begin
          fail($sformatf(
               "corrected event bank %0d set %0d way %0d extra %0d, stuck bit in bank %0d set %0d way %0d",
               err.bank,
               err.set,
               err.way,
               err.extra,
               stuck_bank,
               stuck_set,
               stuck_way
               ));
        end
      end
      return;
    end
    uncorrected_seen++;
    if (unc_expected.size() == 0) begin
      fail($sformatf("uncorrected error event bank %0d set %0d not expected", err.bank, err.set));
      return;
    end
    u = unc_expected.pop_front();
    if (err.code != (HF ? 5'h0D : 5'h0C) || int'(err.bank) != u.state || int'(err.set) != u.index
        || int'(err.way) != u.way || err.addr != u.req_addr) begin
      fail($sformatf(
           "uncorrected event code %h bank %0d set %0d way %0d addr %h, expected bank %0d set %0d way %0d addr %h",
           err.code,
           err.bank,
           err.set,
           err.way,
           err.addr,
           u.state,
           u.index,
           u.way,
           u.req_addr
           ));
    end
  endfunction

  function automatic logic [CHECK_W-1:0] check_bits(logic [ENTRY_W-1:0] data);
    localparam int unsigned HAM = CHECK_W - 1;
    logic [HAM-1:0] ham;
    int unsigned position;
    ham = '0;
    position = 3;
    for (int i = 0; i < ENTRY_W; i++) begin
      for (int j = 0; j < HAM; j++) begin
        if (((position >> j) & 1) != 0) ham[j] ^= data[i];
      end
      position = tsy_secded_pkg::next_data_position(position);
    end
    return {^{data, ham}, ham};
  endfunction

  // Every stored way against the model, with a clean check code
  task automatic check_contents(); /*verilator no_inline_task*/
    snap_request = !snap_request;
    #1;
    for (int b = 0; b < BANKS; b++) begin /*verilator unroll_disable*/
      for (int s = 0; s < SETS; s++) begin /*verilator unroll_disable*/
        for (int w = 0; w < WAYS; w++) begin
          logic    [ WORD_W-1:0] word;
          logic    [ENTRY_W-1:0] entry;
          mentry_t               m;
          logic    [ENTRY_W-1:0] want;
          /*verilator unroll_disable*/
          word  = snap[b][w][s];
          entry = word[ENTRY_W-1:0];
          m     = model[b][s][w];
          checks++;
          if (word[WORD_W-1:ENTRY_W] != check_bits(entry)) begin
            fail($sformatf(
                 "bank %0d set %0d way %0d: check bits %h do not match",
                 b,
                 s,
                 w,
                 word[WORD_W-1:ENTRY_W]
                 ));
          end
          if (fenced[b][s]) begin
            if (w == fence_way[b][s] && entry[ENTRY_W-TAG_BITS-1-:2] != TST_FENCED) begin
              fail($sformatf("bank %0d set %0d way %0d: not fenced", b, s, w));
            end
            continue;
          end
          want = {TAG_BITS'(m.tag), 2'(m.state), 2'(m.kind), AGENT_IDX_W'(m.index), FW'(m.fields)};
          if (entry != want) begin
            fail($sformatf("bank %0d set %0d way %0d: stored %h, model %h", b, s, w, entry, want));
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Directed operations, taken by port 0 ahead of its random traffic
  // ===========================================================================

  typedef struct {
    int                op;
    addr_t             addr;
    int                agent_index;
    int                id;
    int                flip_bits;
    fields_t           fields;
    logic [WORD_W-1:0] flip_mask;
  } directed_t;

  directed_t directed_q         [$];
  int        directed_flip_bank;
  int        directed_flip_set;
  int        directed_flip_way;

  function automatic int push_directed(int op, addr_t addr, int agent_index, int flip = 0,
                                       fields_t fields = '0, logic [WORD_W-1:0] mask = '0);
    directed_t d;
    d = '{
        op: op,
        addr: addr,
        agent_index: agent_index,
        id: int'(TAG_ID_W'(next_id[0])),
        flip_bits: flip,
        fields: fields,
        flip_mask: mask
    };
    next_id[0]++;
    directed_q.push_back(d);
    return d.id;
  endfunction

  // Bit flips in one stored way, applied between two clock edges
  function automatic void flip_now(int b, int s, int w, int count);
    int first;
    int second;
    first = $urandom_range(0, WORD_W - 1);
    second = (first + $urandom_range(1, WORD_W - 1)) % WORD_W;
    flip_bank = b;
    flip_set = s;
    flip_way = w;
    flip_mask = '0;
    flip_mask[first] = 1'b1;
    if (count > 1) flip_mask[second] = 1'b1;
    flip_request = !flip_request;
  endfunction

  function automatic void drive_directed(); /*verilator no_inline_task*/
    directed_t d;
    d = directed_q.pop_front();
    if (d.flip_bits != 0) begin
      flip_now(directed_flip_bank, directed_flip_set, directed_flip_way, d.flip_bits);
    end else if (d.flip_mask != '0) begin
      flip_bank = directed_flip_bank;
      flip_set = directed_flip_set;
      flip_way = directed_flip_way;
      flip_mask = d.flip_mask;
      flip_request = !flip_request;
    end
    req_valid[0]  = 1'b1;
    req_op[0]     = tsy_tag_op_e'(d.op);
    req_id[0]     = TAG_ID_W'(d.id);
    req_addr[0]   = d.addr;
    req_agent[0]  = '{kind: AGK_TRACKER, index: AGENT_IDX_W'(d.agent_index)};
    req_fields[0] = d.fields;
  endfunction

  // ===========================================================================
  // Cycle engine: drive after the rising edge, observe at the falling edge
  // ===========================================================================

  logic        [TB_PORTS-1:0] taken;
  int unsigned               stuck;
  bit                        engine_on;
  int                        accept_cycle  [int];
  int                        response_cycle[int];

  function automatic int outstanding(); /*verilator no_inline_task*/
    int n;
    n = 0;
    for (int p = 0; p < TB_PORTS; p++) begin
      n += expected[p].num();
      for (int b = 0; b < BANKS; b++) n += queued[p][b].size();
    end
    return n;
  endfunction

  // A request enters its port's queue of its bank, and the model takes it
  // when the bank does
  function automatic void accept_port(int p); /*verilator no_inline_task*/
    int b;
    b = bank_of(req_addr[p]);
    if (expected[p].exists(int'(req_id[p]))) begin
      fail($sformatf("port %0d reuses id %0d", p, req_id[p]));
    end
    for (int i = 0; i < queued[p][b].size(); i++) begin
      if (queued[p][b][i].id == int'(req_id[p])) begin
        fail($sformatf("port %0d reuses id %0d", p, req_id[p]));
      end
    end
    queued[p][b].push_back('{
        op: int'(req_op[p]),
        addr: req_addr[p],
        id: int'(req_id[p]),
        kind: int'(req_agent[p].kind),
        index: int'(req_agent[p].index),
        fields: req_fields[p]
    });
    if (p == 0) accept_cycle[int'(req_id[p])] = cycle;
    taken[p] = 1'b1;
    accepted++;
  endfunction

  function automatic void bank_takes(int b); /*verilator no_inline_task*/
    request_t r;
    int       p;
    for (int local_port = 0; local_port <= NUM_REQ; local_port++) begin
      if (!bank_take[b][local_port]) continue;
      p = (local_port == NUM_REQ) ? NUM_REQ + b : local_port;
      if (queued[p][b].size() == 0) begin
        fail($sformatf("bank %0d took from port %0d, which has nothing queued", b, p));
        continue;
      end
      r = queued[p][b].pop_front();
      expected[p][r.id] = model_apply(p, r.op, r.addr, r.kind, r.index, r.fields);
    end
  endfunction

  // A port's ready depends only on its queue for the bank of its request
  function automatic void check_ready(int p); /*verilator no_inline_task*/
    int b;
    bit want;
    if (!req_valid[p] || taken[p] || !ready) return;
    b = bank_of(req_addr[p]);
    want = (queued[p][b].size() < QUEUE_DEPTH);
    checks++;
    if (req_ready[p] != want) begin
      fail($sformatf("port %0d: ready %0d with %0d queued for bank %0d", p, req_ready[p],
                     queued[p][b].size(), b));
    end
  endfunction

  function automatic void observe(); /*verilator no_inline_task*/
    for (int p = 0; p < TB_PORTS; p++) begin
      check_ready(p);
    end
    for (int p = 0; p < TB_PORTS; p++) begin
      if (req_valid[p] && req_ready[p]) accept_port(p);
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_takes(b);
    end
    stuck++;
    for (int p = 0; p < TB_PORTS; p++) begin
      if (rsp_valid[p] && rsp_ready[p]) begin
        if (p == 0) response_cycle[int'(rsp_id[p])] = cycle;
        check_response(p);
        stuck = 0;
      end
    end
    check_error_event();
    if (outstanding() == 0) stuck = 0;
    if (stuck > STUCK_LIMIT) begin
      fail("no response for too long");
      stuck = 0;
    end
  endfunction

  function automatic void drive_cycle(); /*verilator no_inline_task*/
    cycle++;
    for (int p = 0; p < TB_PORTS; p++) begin
      if (taken[p]) req_valid[p] = 1'b0;
      taken[p] = 1'b0;
      if (!req_valid[p]) drive_port(p);
      rsp_ready[p] = ($urandom_range(0, 99) < ready_pct);
    end
  endfunction

  always begin
    @(posedge clk);
    #1;
    if (engine_on && rst_n) drive_cycle();
    @(negedge clk);
    if (engine_on && rst_n) observe();
  end

  // ===========================================================================
  // Sequencing, entered and left just after a rising edge
  // ===========================================================================

  task automatic wait_cycles(int n); /*verilator no_inline_task*/
    repeat (n) @(posedge clk);
    #2;
  endtask

  // Stop new requests and wait for every response
  task automatic drain(); /*verilator no_inline_task*/
    int saved;
    int quiet;
    paused = 1'b1;
    saved = ready_pct;
    ready_pct = 100;
    quiet = 0;
    for (int i = 0; i < 20000 && quiet < 3; i++) begin
      @(posedge clk);
      #2;
      if (outstanding() == 0 && (req_valid & ~taken) == '0 && directed_q.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 3) fail("drain did not finish");
    ready_pct = saved;
    paused = 1'b0;
  endtask

  // Reset, then a lookup offered from the first cycle after it, refused
  // until the sweep has ended
  task automatic reset_and_sweep(int hold); /*verilator no_inline_task*/
    int waited;
    engine_on = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    req_valid = '0;
    taken = '0;
    directed_q.delete();
    model_clear();
    repeat (hold) @(posedge clk);
    #1 rst_n = 1'b1;
    waited       = 0;
    req_valid[0] = 1'b1;
    req_op[0]    = TOP_LOOKUP;
    req_id[0]    = TAG_ID_W'(next_id[0]);
    next_id[0]++;
    req_addr[0]   = pick_addr();
    req_agent[0]  = '0;
    req_fields[0] = '0;
    for (int i = 0; i < 2 * SETS + 10; i++) begin
      @(negedge clk);
      if (ready) break;
      if (req_ready != '0) fail("request accepted during the sweep");
      waited++;
    end
    checks++;
    if (waited != SETS) fail($sformatf("sweep took %0d cycles, expected %0d", waited, SETS));
    if (!req_ready[0]) fail("first request after the sweep not accepted");
    observe();
    @(posedge clk);
    engine_on = 1'b1;
    #2;
  endtask

  task automatic set_way_limit();
    if (HF) return;
    drain();
    limit_value = $urandom_range(0, 20);
    way_limit   = TC_WAY_LIMIT_W'(limit_value);
    wait_cycles(2);
  endtask

  // A lookup of every set repairs any single-bit error not yet read
  task automatic scrub(); /*verilator no_inline_task*/
    drain();
    paused = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SETS; s++) begin
        void'(push_directed(TOP_LOOKUP, make_addr(b, s, '1), 0));
      end
    end
    drain();
  endtask

  function automatic void expect_status(int id, int status, string what);
    checks++;
    if (!status_of[0].exists(id) || status_of[0][id] != status) begin
      fail($sformatf(
           "%s: status %0d, expected %0d",
           what,
           status_of[0].exists(
               id
           ) ? status_of[0][id] : -1,
           status
           ));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_random(int cycles, bit with_resets); /*verilator no_inline_task*/
    for (int phase = 0; phase < 4; phase++) begin
      wait_cycles(cycles / 4);
      set_way_limit();
      if (with_resets && phase == 1) begin
        // Reset in mid-traffic
        wait_cycles($urandom_range(10, 200));
        reset_and_sweep($urandom_range(1, 4));
      end
    end
  endtask

  task automatic test_ecc_single(int cycles); /*verilator no_inline_task*/
    errors_allowed = 1'b1;
    for (int i = 0; i < cycles / 20; i++) begin
      wait_cycles(20);
      flip_now($urandom_range(0, foot_banks - 1), 0, $urandom_range(0, WAYS - 1), 1);
    end
    scrub();
    checks++;
    if (corrected_seen == 0) fail("no corrected error was reported");
  endtask

  task automatic test_ecc_double(int cycles); /*verilator no_inline_task*/
    int b;
    int s;
    for (int i = 0; i < 3; i++) begin
      wait_cycles(cycles / 4);
      drain();
      b = $urandom_range(0, foot_banks - 1);
      s = ($urandom_range(0, foot_sets - 1) * set_stride) % SETS;
      if (fenced[b][s] || fence_pending[b][s]) continue;
      fence_way[b][s] = $urandom_range(0, WAYS - 1);
      flip_now(b, s, fence_way[b][s], 2);
      fence_pending[b][s] = 1'b1;
    end
    wait_cycles(cycles / 4);
    // Touch every set so that each pending fence is found
    scrub();
    checks++;
    if (unc_expected.size() != 0) fail("an expected uncorrected error event was not seen");
    if (uncorrected_seen == 0) fail("no uncorrected error was reported");
  endtask

  // A bit that a write-back cannot repair, in a way holding live lines,
  // under traffic to its set: in the tag, in the state, or anywhere
  task automatic test_ecc_stuck(int cycles); /*verilator no_inline_task*/
    int kind;
    int field_bit;
    errors_allowed = 1'b1;
    stuck_bank = 0;
    stuck_set = 0;
    stuck_way = $urandom_range(0, effective_limit() - 1);
    kind = seed % 3;
    if (kind == 0) begin
      // High tag bits are those of the tag base, so every live line of the way is hit
      field_bit   = $urandom_range(6, TAG_BITS - 2);
      stuck_bit   = ENTRY_W - TAG_BITS + field_bit;
      stuck_value = !tag_base[field_bit];
    end else if (kind == 1) begin
      stuck_bit   = ENTRY_W - TAG_BITS - 1 - $urandom_range(0, 1);
      stuck_value = 1'b1;
    end else begin
      // Stuck at the opposite of what the cell holds, as some fields never change
      stuck_bit    = $urandom_range(0, WORD_W - 1);
      stuck_invert = 1'b1;
    end
    $display("stuck bit %0d (kind %0d) in bank %0d set %0d way %0d", stuck_bit, kind, stuck_bank,
             stuck_set, stuck_way);
    stuck_on = 1'b1;
    wait_cycles(cycles);
    drain();
    stuck_on = 1'b0;
    stuck_invert = 1'b0;
    checks++;
    if (stuck_seen == 0) fail("the stuck bit was never reported");
    // The stored copy still holds the stuck value until a write-back repairs it
    scrub();
  endtask

  task automatic test_throughput(int cycles); /*verilator no_inline_task*/
    int unsigned start;
    int          id;
    real         rate;
    real         budget;

    // Unloaded latency of one lookup
    drain();
    paused = 1'b1;
    id = push_directed(TOP_LOOKUP, pick_addr(), 0);
    drain();
    checks++;
    if (!accept_cycle.exists(
            id
        ) || !response_cycle.exists(
            id
        ) || response_cycle[id] - accept_cycle[id] != LATENCY) begin
      fail($sformatf(
           "unloaded latency %0d cycles, expected %0d",
           response_cycle[id] - accept_cycle[id],
           LATENCY
           ));
    end

    // Every port offering an operation every cycle, responses always taken,
    // with mostly lookups as in the remote-read budget
    load_pct   = 100;
    intake_pct = 100;
    ready_pct  = 100;
    lookup_pct = 65;
    spread     = 1'b1;
    start      = accepted;
    wait_cycles(cycles);
    rate   = real'(accepted - start) / real'(cycles) / real'(BANKS);
    budget = (HF ? HF_DEMAND : TC_DEMAND) / real'(BANKS);
    $display("throughput: %0.3f operations per cycle per bank, %0.2f per cycle (budget %0.3f)",
             rate, rate * real'(BANKS), budget);
    checks++;
    if (rate < budget) fail($sformatf("throughput %0.3f below %0.2f", rate, budget));
  endtask

  // The two pipeline counterexamples of the protocol model, cycle by cycle
  task automatic test_pipe_cases();
    addr_t a;
    addr_t b;
    int    id[5];
    int    bank;
    int    set;

    // A younger request compared before an older allocation of its line
    drain();
    paused = 1'b1;
    bank = $urandom_range(0, BANKS - 1);
    set  = $urandom_range(0, SETS - 1);
    a    = make_addr(bank, set, tag_base + 1);
    b    = make_addr(bank, set, tag_base + 2);
    id[0] = push_directed(TOP_ACQUIRE, a, 1);
    id[1] = push_directed(TOP_ACQUIRE, b, 2);
    id[2] = push_directed(TOP_ACQUIRE, b, 3);
    id[3] = push_directed(TOP_ACQUIRE, b, 4);
    id[4] = push_directed(TOP_LOOKUP, b, 0);
    drain();
    expect_status(id[0], TRS_ALLOCATED, "stale hit: miss for A");
    expect_status(id[1], TRS_ALLOCATED, "stale hit: miss for B");
    expect_status(id[2], TRS_BUSY, "stale hit: request for B behind the allocation");
    expect_status(id[3], TRS_BUSY, "stale hit: second request for B");
    expect_status(id[4], TRS_OK, "stale hit: lookup of B");

    // A corrected read taken before an older write must not undo that write
    errors_allowed = 1'b1;
    paused = 1'b1;
    set = (set + 1) % SETS;
    a = make_addr(bank, set, tag_base + 1);
    b = make_addr(bank, set, tag_base + 2);
    directed_flip_bank = bank;
    directed_flip_set = set;
    directed_flip_way = WAYS - 1;
    id[0] = push_directed(TOP_ACQUIRE, a, 1);
    id[1] = push_directed(TOP_ACQUIRE, b, 2);
    id[2] = push_directed(TOP_ACQUIRE, a, 3);
    id[3] = push_directed(TOP_ACQUIRE, a, 4, 1);
    id[4] = push_directed(TOP_LOOKUP, b, 0);
    drain();
    expect_status(id[0], TRS_ALLOCATED, "write-back: miss for A");
    expect_status(id[1], TRS_ALLOCATED, "write-back: miss for B");
    expect_status(id[2], TRS_BUSY, "write-back: request for A");
    expect_status(id[3], TRS_BUSY, "write-back: replayed request for A");
    expect_status(id[4], TRS_OK, "write-back: lookup of B");
    checks++;
    if (corrected_seen != 1) fail($sformatf("%0d corrected errors, expected 1", corrected_seen));
  endtask

  // Fills over the way limit of one set (token cache)
  task automatic test_fill_limit();
    addr_t   line     [WAYS + 1];
    int      id       [WAYS + 1];
    int      id_extra;
    int      bank;
    int      set;
    fields_t kept;
    drain();
    limit_value = 4;
    way_limit   = TC_WAY_LIMIT_W'(limit_value);
    wait_cycles(2);
    paused = 1'b1;
    bank = $urandom_range(0, BANKS - 1);
    set  = $urandom_range(0, SETS - 1);
    for (int i = 0; i <= WAYS; i++) line[i] = make_addr(bank, set, tag_base + 64'(100 + i));
    kept = '0;
    kept[26:23] = 4'd1;

    // Four lines fill the set to its limit, three of them valid and unbound
    for (int i = 0; i < 4; i++) id[i] = push_directed(TOP_FILL, line[i], 1 + i);
    for (int i = 0; i < 3; i++) void'(push_directed(TOP_RELEASE, line[i], 1 + i, 0, kept));
    drain();
    for (int i = 0; i < 4; i++) expect_status(id[i], TRS_ALLOCATED, "fill below the limit");

    // At the limit a fill takes a way above it and names a valid unbound victim
    id[4] = push_directed(TOP_FILL, line[4], 5);
    id_extra = push_directed(TOP_LOOKUP, line[4], 0);
    drain();
    expect_status(id[4], TRS_ALLOC_VICTIM, "fill at the limit");
    checks++;
    if (addr_of[0][id[4]] != line[0] && addr_of[0][id[4]] != line[1]
        && addr_of[0][id[4]] != line[2]) begin
      fail($sformatf("fill at the limit named %h, not one of the valid unbound lines",
                     addr_of[0][id[4]]));
    end
    expect_status(id_extra, TRS_OK, "lookup of the line filled at the limit");
    checks++;
    if (way_of[0][id_extra] < limit_value) begin
      fail($sformatf("fill at the limit took way %0d, below the limit of %0d", way_of[0][id_extra],
                     limit_value));
    end

    // Victims bound to an eviction and pending ways are never named
    for (int i = 0; i < 3; i++) void'(push_directed(TOP_ACQUIRE, line[i], 40 + i));
    id[5] = push_directed(TOP_FILL, line[5], 6);
    drain();
    expect_status(id[5], TRS_ALLOC_OVER, "fill over the limit with no free victim");

    // The rest of the ways fill, and then the set is full
    for (int i = 6; i < WAYS; i++) id[i] = push_directed(TOP_FILL, line[i], 1 + i);
    id[WAYS] = push_directed(TOP_FILL, line[WAYS], 30);
    drain();
    for (int i = 6; i < WAYS; i++) expect_status(id[i], TRS_ALLOC_OVER, "fill of a way above the limit");
    expect_status(id[WAYS], TRS_SET_BUSY, "fill of a set with every way bound");
    void'(push_directed(TOP_RELEASE, line[6], 7, 0, kept));
    id_extra = push_directed(TOP_FILL, line[WAYS], 30);
    drain();
    expect_status(id_extra, TRS_SET_FULL, "fill of a set with all 16 ways taken");

    // The token cache takes no token return
    id_extra = push_directed(TOP_RETURN, line[0], 0, 0, kept);
    drain();
    expect_status(id_extra, TRS_NOT_BOUND, "token return to the token cache");
    paused = 1'b0;
  endtask

  // Token returns to the home filter
  task automatic test_return();
    addr_t   line [4];
    int      id   [8];
    int      bank;
    int      set;
    fields_t some;
    fields_t two;
    fields_t one_owner;
    drain();
    paused = 1'b1;
    bank = $urandom_range(0, BANKS - 1);
    set  = $urandom_range(0, SETS - 1);
    for (int i = 0; i < 4; i++) line[i] = make_addr(bank, set, tag_base + 64'(200 + i));
    some = '0;
    some[5:2] = 4'd5;
    two = '0;
    two[5:2] = 4'd2;
    one_owner = '0;
    one_owner[5:2] = 4'd1;
    one_owner[1] = 1'b1;

    // Five tokens home and unbound: two come back, then the last with the owner
    void'(push_directed(TOP_ACQUIRE, line[0], 1));
    void'(push_directed(TOP_RELEASE, line[0], 1, 0, some));
    id[0] = push_directed(TOP_RETURN, line[0], 0, 0, two);
    id[1] = push_directed(TOP_RETURN, line[0], 0, 0, one_owner);
    // A bound way names its agent, and a line without a way misses
    void'(push_directed(TOP_ACQUIRE, line[1], 2));
    id[2] = push_directed(TOP_RETURN, line[1], 0, 0, two);
    id[3] = push_directed(TOP_RETURN, line[2], 0, 0, two);
    // With a write pending the way stays at eight, and a ninth token is refused
    some[0] = 1'b1;
    some[5:2] = 4'd6;
    void'(push_directed(TOP_ACQUIRE, line[3], 3));
    void'(push_directed(TOP_RELEASE, line[3], 3, 0, some));
    id[4] = push_directed(TOP_RETURN, line[3], 0, 0, two);
    id[5] = push_directed(TOP_RETURN, line[3], 0, 0, one_owner);
    drain();
    expect_status(id[0], TRS_OK, "return of two tokens");
    expect_status(id[1], TRS_FREED, "return of the last token");
    expect_status(id[2], TRS_BUSY, "return to a bound way");
    expect_status(id[3], TRS_MISS, "return to a line without a way");
    expect_status(id[4], TRS_OK, "return to eight with a write pending");
    expect_status(id[5], TRS_NOT_BOUND, "return past eight");

    // A fenced set answers poison
    set = (set + 1) % SETS;
    line[0] = make_addr(bank, set, tag_base + 64'(210));
    some = '0;
    some[5:2] = 4'd5;
    void'(push_directed(TOP_ACQUIRE, line[0], 1));
    void'(push_directed(TOP_RELEASE, line[0], 1, 0, some));
    drain();
    directed_flip_bank = bank;
    directed_flip_set = set;
    directed_flip_way = 0;
    if (!fenced[bank][set]) begin
      fence_way[bank][set] = 0;
      fence_pending[bank][set] = 1'b1;
    end
    id[6] = push_directed(TOP_RETURN, line[0], 0, 2, two);
    drain();
    expect_status(id[6], TRS_POISON, "return to a fenced set");
    paused = 1'b0;
  endtask

  // A two-bit upset turns the tag of one way into the line of a younger
  // acquire, between the reads of an older acquire of that way and of the
  // younger one. The older one rewrites the way in stage 5 while the younger
  // one is in stage 4, and the younger one must still find its line.
  task automatic test_double_upset();
    logic    [      63:0] tag;
    logic    [WORD_W-1:0] mask;
    addr_t                line;
    addr_t                other;
    addr_t                elsewhere;
    fields_t              kept;
    int                   id       [6];
    int                   bank;
    int                   set;
    drain();
    paused = 1'b1;

    // A bank and set outside the random footprint, so both lines start alone
    bank = BANKS - 1;
    set = 1;
    tag = tag_base + 64'd512;
    line = make_addr(bank, set, tag);
    other = make_addr(bank, set, tag ^ 64'h0c0);
    elsewhere = make_addr(0, set, tag);
    kept = '0;
    if (HF) kept[5:2] = 4'd5;
    else kept[26:23] = 4'd1;

    id[0] = push_directed(TOP_ACQUIRE, other, 1);
    void'(push_directed(TOP_RELEASE, other, 1, 0, kept));
    id[1] = push_directed(TOP_ACQUIRE, line, 2);
    void'(push_directed(TOP_RELEASE, line, 2, 0, kept));
    drain();
    expect_status(id[0], TRS_ALLOCATED, "double upset: first line");
    expect_status(id[1], TRS_ALLOCATED, "double upset: second line");
    checks++;
    if (way_of[0][id[0]] >= way_of[0][id[1]]) begin
      fail($sformatf("double upset: lines in ways %0d and %0d, the first must be lower",
                     way_of[0][id[0]], way_of[0][id[1]]));
    end

    // Two stored tag bits of the first line's way, applied one cycle after
    // the second acquire is offered, which falls between the two reads
    mask = '0;
    mask[ENTRY_W-TAG_BITS+6] = 1'b1;
    mask[ENTRY_W-TAG_BITS+7] = 1'b1;
    directed_flip_bank = bank;
    directed_flip_set = set;
    directed_flip_way = way_of[0][id[0]];
    id[2] = push_directed(TOP_ACQUIRE, other, 3);
    id[3] = push_directed(TOP_ACQUIRE, line, 4);
    void'(push_directed(TOP_LOOKUP, elsewhere, 0, 0, '0, mask));
    id[4] = push_directed(TOP_LOOKUP, line, 0);
    drain();
    expect_status(id[2], TRS_ACQUIRED, "double upset: acquire of the rewritten way");
    expect_status(id[3], TRS_ACQUIRED, "double upset: acquire behind the upset way");
    expect_status(id[4], TRS_OK, "double upset: lookup of the line");
    checks++;
    if (way_of[0][id[3]] != way_of[0][id[1]] || way_of[0][id[4]] != way_of[0][id[1]]) begin
      fail($sformatf("double upset: line found in ways %0d and %0d, held in way %0d",
                     way_of[0][id[3]], way_of[0][id[4]], way_of[0][id[1]]));
    end

    // The same timing with an upset that makes the way read as fenced: the
    // younger lookup must not be answered with poison
    mask = '0;
    mask[ENTRY_W-TAG_BITS-2] = 1'b1;
    mask[0] = 1'b1;
    id[2] = push_directed(TOP_WRITE, other, 3, 0, kept);
    id[3] = push_directed(TOP_LOOKUP, line, 0);
    void'(push_directed(TOP_LOOKUP, elsewhere, 0, 0, '0, mask));
    drain();
    expect_status(id[2], TRS_OK, "double upset: write of the bound way");
    expect_status(id[3], TRS_OK, "double upset: lookup behind a way read as fenced");
    paused = 1'b0;
  endtask

  // Traffic window of a test, which a plusarg can set
  function automatic int window(int standard);
    int cycles;
    return $value$plusargs("cycles=%d", cycles) ? cycles : standard;
  endfunction

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle = 0;
    accepted = 0;
    corrected_seen = 0;
    uncorrected_seen = 0;
    stuck_seen = 0;
    stuck_on = 1'b0;
    errors_allowed = 1'b0;
    flip_request = 1'b0;
    snap_request = 1'b0;
    paused = 1'b0;
    spread = 1'b0;
    load_pct = 60;
    lookup_pct = 25;
    ready_pct = 75;
    foot_banks = 2;
    foot_sets = 2;
    set_stride = (SETS > 2) ? SETS / 2 + 1 : 1;
    tag_base = {$urandom, $urandom} & ((64'd1 << (TAG_BITS - 6)) - 1);
    tag_base = tag_base << 5;
    limit_value = TC_WAY_LIMIT_RST;
    way_limit = TC_WAY_LIMIT_W'(limit_value);
    for (int p = 0; p < TB_PORTS; p++) next_id[p] = $urandom;
    hot_pct = 0;
    fill_pct = 40;
    intake_pct = 30;
    req_valid = '0;
    rsp_ready = '0;
    req_op = '{default: TOP_LOOKUP};
    req_addr = '0;
    req_id = '0;
    req_agent = '0;
    req_fields = '0;

    taken = '0;
    stuck = 0;
    engine_on = 1'b0;
    reset_and_sweep(3);

    case (test_name)
      "random": test_random(window(2000), 1'b1);
      "stall": begin
        ready_pct = 20;
        load_pct  = 90;
        test_random(window(1500), 1'b1);
      end
      "full": begin
        foot_sets  = 3;
        set_stride = SETS / 3 + 7;
        test_random(window(1000), 1'b1);
      end
      "ecc_single": begin
        foot_banks = BANKS;
        foot_sets  = 1;
        test_ecc_single(window(1500));
      end
      "intake": begin
        // Every bank's intake port busy beside lighter port traffic
        intake_pct = 100;
        load_pct   = 30;
        test_random(window(1500), 1'b0);
      end
      "hot_bank": begin
        // Most port traffic to one bank, which must not hold up the others
        hot_pct   = 70;
        load_pct  = 90;
        ready_pct = 50;
        test_random(window(1500), 1'b0);
      end
      "ecc_double": test_ecc_double(window(1500));
      "ecc_stuck": begin
        // One set per bank, as replays reorder the sets of a bank against the
        // model's shared round-robin pointer
        foot_banks = 2;
        foot_sets  = 1;
        test_ecc_stuck(window(1500));
      end
      "throughput": test_throughput(window(3000));
      "pipe_cases": test_pipe_cases();
      "fill_limit": begin
        if (HF) fail("fill_limit is a token cache test");
        test_fill_limit();
        test_random(window(1000), 1'b0);
      end
      "return": begin
        if (!HF) fail("return is a home filter test");
        test_return();
        test_random(window(1000), 1'b0);
      end
      "double_upset": begin
        test_double_upset();
        test_random(window(500), 1'b0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain();
    check_contents();
    $display(
        "responses: ok %0d miss %0d acquired %0d allocated %0d busy %0d set_full %0d set_busy %0d not_bound %0d freed %0d poison %0d alloc_victim %0d alloc_over %0d",
        status_seen[TRS_OK], status_seen[TRS_MISS], status_seen[TRS_ACQUIRED],
        status_seen[TRS_ALLOCATED], status_seen[TRS_BUSY], status_seen[TRS_SET_FULL],
        status_seen[TRS_SET_BUSY], status_seen[TRS_NOT_BOUND], status_seen[TRS_FREED],
        status_seen[TRS_POISON], status_seen[TRS_ALLOC_VICTIM], status_seen[TRS_ALLOC_OVER]);
    $display("array errors: corrected %0d uncorrected %0d stuck %0d", corrected_seen,
             uncorrected_seen, stuck_seen);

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
