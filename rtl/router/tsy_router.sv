// =============================================================================
// tsy_router.sv : cube router with copy masks per head
// =============================================================================

`include "tsy_assert.svh"

module tsy_router
  import tsy_pkg::*;
#(
  // Local sinks in use per request lane, 1 leaves the second sinks idle
  parameter int unsigned REQ_SINKS = LANE_SINKS
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [SOCKET_W-1:0] socket_id_i,

  // Ports able to take copies, a port held down being treated as absent
  input logic [NUM_PORTS-1:0] port_up_i,

  // From the receive buffers
  input  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_valid_i,
  input  tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pkt_i,
  output logic     [NUM_PORTS-1:0][NUM_CQ-1:0] rx_pop_o,

  // To the flit packers
  output logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_valid_o,
  output tsy_pkt_t [NUM_PORTS-1:0][NUM_CQ-1:0] tx_pkt_o,
  input  logic     [NUM_PORTS-1:0][NUM_CQ-1:0] tx_ready_i,

  // Local injection, one port per class
  input  logic     [NUM_CLS-1:0] inj_valid_i,
  output logic     [NUM_CLS-1:0] inj_ready_o,
  input  tsy_pkt_t [NUM_CLS-1:0] inj_pkt_i,
  output logic                   inj_idle_o,

  // Local delivery, one sink per credit queue
  output logic     [NUM_CQ-1:0] dlv_valid_o,
  input  logic     [NUM_CQ-1:0] dlv_ready_i,
  output tsy_pkt_t [NUM_CQ-1:0] dlv_pkt_o,

  // Second local sink of each request lane
  output logic     [NUM_LANES-1:0] dlv_req2_valid_o,
  input  logic     [NUM_LANES-1:0] dlv_req2_ready_i,
  output tsy_pkt_t [NUM_LANES-1:0] dlv_req2_pkt_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Sources of each credit queue: the three arrival ports, then local injection
  localparam int unsigned NUM_SRC = NUM_PORTS + 1;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned SRC_INJ = NUM_PORTS;

  // Destinations of a copy: the three ports, then the local sink of its queue
  localparam int unsigned NUM_DEST = NUM_PORTS + 1;
  localparam int unsigned DEST_LOCAL = NUM_PORTS;

  // Injection staging, one two-entry queue per credit queue
  localparam int unsigned PKT_W = $bits(tsy_pkt_t);
  localparam int unsigned HDR_PKT_W = HDR_W + 1;

  // Injection ports and sinks by class
  localparam int unsigned PORT_REQ = int'(CLS_REQ);
  localparam int unsigned PORT_PER = int'(CLS_PER);
  localparam int unsigned PORT_RSP = int'(CLS_RSP);
  localparam int unsigned PORT_WB = int'(CLS_WB);

  typedef logic [NUM_DEST-1:0] dest_mask_t;

  // ===========================================================================
  // Routing functions
  // ===========================================================================

  // Place of a dimension in the tree order that starts at base
  function automatic int unsigned tree_place(int unsigned dim, int unsigned base);
    return (dim >= base) ? dim - base : dim + NUM_PORTS - base;
  endfunction

  // First dimension of the tree order of a credit queue
  function automatic int unsigned tree_base(int unsigned cq);
    return (cq < NUM_LANES) ? cq : 0;
  endfunction

  // Class carried by a credit queue
  function automatic tsy_cls_e cls_of_cq(int unsigned cq);
    if (cq < NUM_LANES) begin
      return CLS_REQ;
    end else if (cq == int'(CQ_PER)) begin
      return CLS_PER;
    end else if (cq == int'(CQ_RSP)) begin
      return CLS_RSP;
    end
    return CLS_WB;
  endfunction

  // Copies a head needs; the arrival port itself is included so that a check can see it
  function automatic dest_mask_t route_of(logic bcast, logic [SOCKET_W-1:0] dst,
                                          logic [SOCKET_W-1:0] socket, int unsigned arrival,
                                          int unsigned base);
    dest_mask_t                route;
    logic       [SOCKET_W-1:0] diff;
    route = '0;
    diff  = socket ^ dst;
    if (bcast) begin
      if (arrival == SRC_INJ) begin
        route[NUM_PORTS-1:0] = '1;
      end else begin
        route[DEST_LOCAL] = 1'b1;
        for (int unsigned dim = 0; dim < NUM_PORTS; dim++) begin
          if (tree_place(dim, base) > tree_place(arrival, base)) begin
            route[dim] = 1'b1;
          end
        end
      end
    end else if (diff == '0) begin
      route[DEST_LOCAL] = 1'b1;
    end else if (diff[0]) begin
      route[0] = 1'b1;
    end else if (diff[1]) begin
      route[1] = 1'b1;
    end else begin
      route[2] = 1'b1;
    end
    return route;
  endfunction

  // ===========================================================================
  // Out of reset
  // ===========================================================================

  // Keeps every valid and ready low in reset and in the first cycle after it
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Injection staging
  // ===========================================================================

  logic       [NUM_CQ-1:0] inj_push_valid;
  logic       [NUM_CQ-1:0] inj_push_ready;
  logic       [NUM_CQ-1:0] inj_head_valid;
  logic       [NUM_CQ-1:0] inj_head_pop;
  tsy_pkt_t   [NUM_CQ-1:0] inj_head_pkt;
  dest_mask_t [NUM_CQ-1:0] inj_head_route;
  tsy_hdr_t                inj_req_hdr;
  logic       [LANE_W-1:0] inj_req_lane;

  // Request lane from the address
  always_comb begin
    inj_req_lane     = lane_of(inj_pkt_i[PORT_REQ].hdr.addr);
    inj_req_hdr      = inj_pkt_i[PORT_REQ].hdr;
    inj_req_hdr.lane = inj_req_lane;
  end

  // The copy mask of an injected packet is worked out as it is staged and
  // kept beside it, so a staged head needs no routing logic.
  for (genvar q = 0; q < NUM_CQ; q++) begin : g_inj
    localparam tsy_cls_e CLS = cls_of_cq(q);
    localparam int unsigned PORT = int'(CLS);

    dest_mask_t push_route;

    if (q < NUM_LANES) begin : g_lane
      assign inj_push_valid[q] = active_q && inj_valid_i[PORT_REQ] && (inj_req_lane == LANE_W'(q));
    end else begin : g_class
      assign inj_push_valid[q] = active_q && inj_valid_i[PORT];
    end

    assign push_route = route_of(inj_pkt_i[PORT].hdr.bcast, inj_pkt_i[PORT].hdr.dst, socket_id_i,
                                 SRC_INJ, tree_base(q));

    // Requests and persistent messages carry no line, so only the header is staged
    if (CLS == CLS_RSP || CLS == CLS_WB) begin : g_line
      logic [NUM_DEST+PKT_W-1:0] head;

      tsy_router_inj_queue #(
        .WIDTH(NUM_DEST + PKT_W)
      ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(inj_push_valid[q]),
        .push_ready_o(inj_push_ready[q]),
        .push_data_i ({push_route, inj_pkt_i[PORT]}),
        .pop_valid_o (inj_head_valid[q]),
        .pop_ready_i (inj_head_pop[q]),
        .pop_data_o  (head)
      );

      assign inj_head_pkt[q]   = tsy_pkt_t'(head[PKT_W-1:0]);
      assign inj_head_route[q] = head[PKT_W+:NUM_DEST];
    end else begin : g_header
      logic [HDR_PKT_W-1:0] push;
      logic [NUM_DEST+HDR_PKT_W-1:0] head;

      if (CLS == CLS_REQ) begin : g_req
        assign push = {inj_pkt_i[PORT_REQ].end_error, inj_req_hdr};
      end else begin : g_per
        assign push = {inj_pkt_i[PORT].end_error, inj_pkt_i[PORT].hdr};
      end

      tsy_router_inj_queue #(
        .WIDTH(NUM_DEST + HDR_PKT_W)
      ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(inj_push_valid[q]),
        .push_ready_o(inj_push_ready[q]),
        .push_data_i ({push_route, push}),
        .pop_valid_o (inj_head_valid[q]),
        .pop_ready_i (inj_head_pop[q]),
        .pop_data_o  (head)
      );

      always_comb begin
        inj_head_pkt[q]           = '0;
        inj_head_pkt[q].hdr       = tsy_hdr_t'(head[HDR_W-1:0]);
        inj_head_pkt[q].end_error = head[HDR_W];
      end

      assign inj_head_route[q] = head[HDR_PKT_W+:NUM_DEST];
    end
  end

  // Ready per class; a request is taken when the queue of its own lane has room
  // Padded to a power of two; lane_of never returns 3
  logic [2**LANE_W-1:0] inj_lane_ready;

  always_comb begin
    inj_lane_ready        = (2 ** LANE_W)'(inj_push_ready[NUM_LANES-1:0]);
    inj_ready_o           = '0;
    inj_ready_o[PORT_REQ] = active_q && inj_lane_ready[inj_req_lane];
    inj_ready_o[PORT_PER] = active_q && inj_push_ready[CQ_PER];
    inj_ready_o[PORT_RSP] = active_q && inj_push_ready[CQ_RSP];
    inj_ready_o[PORT_WB]  = active_q && inj_push_ready[CQ_WB];
  end

  assign inj_idle_o = (inj_head_valid == '0);

  logic unused_inj_data;
  assign unused_inj_data = ^{inj_pkt_i[PORT_REQ].data, inj_pkt_i[PORT_PER].data};

  // ===========================================================================
  // Heads and their copy masks
  // ===========================================================================

  logic       [NUM_SRC-1:0][NUM_CQ-1:0] src_valid;
  tsy_pkt_t   [NUM_SRC-1:0][NUM_CQ-1:0] src_pkt;
  dest_mask_t [NUM_SRC-1:0][NUM_CQ-1:0] src_route_raw;
  dest_mask_t [NUM_SRC-1:0][NUM_CQ-1:0] src_route;
  dest_mask_t [NUM_SRC-1:0][NUM_CQ-1:0] src_pending;
  dest_mask_t [NUM_SRC-1:0][NUM_CQ-1:0] src_accept;
  dest_mask_t [NUM_SRC-1:0][NUM_CQ-1:0] sent_d, sent_q;
  logic [NUM_SRC-1:0][NUM_CQ-1:0] src_pop;
  dest_mask_t dest_up;

  // Copies for a port that is down are dropped at once, as if accepted. The
  // dead port's packer queue would otherwise hold the head, and with it the
  // copies of that credit queue for every other port.
  assign dest_up = {1'b1, port_up_i};

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    for (genvar q = 0; q < NUM_CQ; q++) begin : g_cq
      if (s < NUM_PORTS) begin : g_rx
        assign src_valid[s][q] = active_q && rx_valid_i[s][q];
        assign src_pkt[s][q]   = rx_pkt_i[s][q];
      end else begin : g_inj
        assign src_valid[s][q] = active_q && inj_head_valid[q];
        assign src_pkt[s][q]   = inj_head_pkt[q];
      end

      // A legal arrival never routes back to its own port; the copy is dropped if it would
      always_comb begin
        if (s < NUM_PORTS) begin
          src_route_raw[s][q] = route_of(src_pkt[s][q].hdr.bcast, src_pkt[s][q].hdr.dst,
                                         socket_id_i, s, tree_base(q));
        end else begin
          src_route_raw[s][q] = inj_head_route[q];
        end
        src_route[s][q] = src_route_raw[s][q];
        if (s < NUM_PORTS) begin
          src_route[s][q][s] = 1'b0;
        end
      end

      assign src_pending[s][q] =
          src_valid[s][q] ? (src_route[s][q] & dest_up & ~sent_q[s][q]) : '0;
      assign src_pop[s][q]     = src_valid[s][q] && ((src_pending[s][q] & ~src_accept[s][q]) == '0);

      // Copies already accepted for the current head
      always_comb begin
        if (!src_valid[s][q] || src_pop[s][q]) begin
          sent_d[s][q] = '0;
        end else begin
          sent_d[s][q] = sent_q[s][q] | src_accept[s][q];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sent_q[s][q] <= '0;
        end else begin
          sent_q[s][q] <= sent_d[s][q];
        end
      end

      `TSY_ASSERT(a_sent_in_route, (sent_q[s][q] & ~src_route[s][q]) == '0 || !src_valid[s][q],
                  clk_i, rst_ni)
      `TSY_ASSERT(a_mask_empties, (src_pop[s][q] || !src_valid[s][q]) |=> sent_q[s][q] == '0, clk_i,
                  rst_ni)
      `TSY_ASSERT(
          a_head_held,
          (src_valid[s][q] && !src_pop[s][q]) |=> (src_valid[s][q] && $stable(src_pkt[s][q])),
          clk_i, rst_ni)
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_pop
    for (genvar q = 0; q < NUM_CQ; q++) begin : g_cq
      assign rx_pop_o[p][q] = src_pop[p][q];

      `TSY_ASSERT(a_no_return, !(src_valid[p][q] && src_route_raw[p][q][p]), clk_i, rst_ni)
      `TSY_ASSERT(a_queue_of_head, !rx_valid_i[p][q] || cq_of(
                  rx_pkt_i[p][q].hdr.cls, rx_pkt_i[p][q].hdr.lane) == tsy_cq_e'(q), clk_i, rst_ni)
    end
  end

  assign inj_head_pop = src_pop[SRC_INJ];

  // ===========================================================================
  // Packer queues
  // ===========================================================================

  logic [NUM_PORTS-1:0][NUM_CQ-1:0][NUM_SRC-1:0] port_request;
  logic [NUM_PORTS-1:0][NUM_CQ-1:0][NUM_SRC-1:0] port_grant;
  logic [NUM_PORTS-1:0][NUM_CQ-1:0]              port_accept;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_port
    for (genvar q = 0; q < NUM_CQ; q++) begin : g_cq
      logic [NUM_SRC-1:0] arb_grant;
      logic [  SRC_W-1:0] arb_index;
      logic               unused_arb_valid;
      logic hold_d, hold_q;
      logic [SRC_W-1:0] hold_src_d, hold_src_q;
      logic             use_hold;
      logic [SRC_W-1:0] select;

      for (genvar s = 0; s < NUM_SRC; s++) begin : g_req
        assign port_request[o][q][s] = src_pending[s][q][o];
      end

      tsy_rr_arb #(
        .N(NUM_SRC)
      ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (port_request[o][q]),
        .advance_i  (port_accept[o][q]),
        .gnt_o      (arb_grant),
        .gnt_idx_o  (arb_index),
        .gnt_valid_o(unused_arb_valid)
      );

      // A copy on show stays until it is accepted
      assign use_hold = hold_q && port_request[o][q][hold_src_q];
      assign select   = use_hold ? hold_src_q : arb_index;

      always_comb begin
        port_grant[o][q]  = use_hold ? NUM_SRC'(1) << hold_src_q : arb_grant;
        tx_valid_o[o][q]  = (port_request[o][q] != '0);
        tx_pkt_o[o][q]    = src_pkt[select][q];
        port_accept[o][q] = tx_valid_o[o][q] && tx_ready_i[o][q];
        hold_d            = tx_valid_o[o][q] && !tx_ready_i[o][q];
        hold_src_d        = select;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hold_q     <= 1'b0;
          hold_src_q <= '0;
        end else begin
          hold_q     <= hold_d;
          hold_src_q <= hold_src_d;
        end
      end

      `TSY_ASSERT(a_tx_held, (tx_valid_o[o][q] && !tx_ready_i[o][q]) |=> (!port_up_i[o] || (
                  tx_valid_o[o][q] && $stable(tx_pkt_o[o][q]))), clk_i, rst_ni)
      `TSY_ASSERT(a_tx_down_idle, !tx_valid_o[o][q] || port_up_i[o], clk_i, rst_ni)
      `TSY_ASSERT(a_tx_queue, !tx_valid_o[o][q] || cq_of(
                  tx_pkt_o[o][q].hdr.cls, tx_pkt_o[o][q].hdr.lane) == tsy_cq_e'(q), clk_i, rst_ni)
    end
  end

  // ===========================================================================
  // Local sinks
  // ===========================================================================

  // Each credit queue has its own sink, so a stalled request lane never holds
  // back another lane or class. A request lane has a second sink, and its two
  // sinks are independent streams, because requests need no order.
  logic [NUM_CQ-1:0][NUM_SRC-1:0] sink_taken;

  for (genvar q = 0; q < NUM_LANES; q++) begin : g_lane_sink
    logic [   NUM_SRC-1:0]            request;
    logic [LANE_SINKS-1:0]            valid;
    logic [LANE_SINKS-1:0]            ready;
    logic [LANE_SINKS-1:0][SRC_W-1:0] select;

    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      assign request[s] = src_pending[s][q][DEST_LOCAL];
    end

    tsy_router_lane_sink #(
      .N    (NUM_SRC),
      .SINKS(REQ_SINKS)
    ) u_sink (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .valid_o  (valid),
      .ready_i  (ready),
      .select_o (select),
      .taken_o  (sink_taken[q])
    );

    assign ready               = {dlv_req2_ready_i[q], dlv_ready_i[q]};
    assign dlv_valid_o[q]      = valid[0];
    assign dlv_pkt_o[q]        = src_pkt[select[0]][q];
    assign dlv_req2_valid_o[q] = valid[1];
    assign dlv_req2_pkt_o[q]   = src_pkt[select[1]][q];

    `TSY_ASSERT(a_dlv_held,
                (dlv_valid_o[q] && !dlv_ready_i[q]) |=> (dlv_valid_o[q] && $stable(dlv_pkt_o[q])),
                clk_i, rst_ni)
    `TSY_ASSERT(a_dlv2_held, (dlv_req2_valid_o[q] && !dlv_req2_ready_i[q]) |=> (
                dlv_req2_valid_o[q] && $stable(dlv_req2_pkt_o[q])), clk_i, rst_ni)
    `TSY_ASSERT(a_dlv_queue, !dlv_valid_o[q] || cq_of(dlv_pkt_o[q].hdr.cls, dlv_pkt_o[q].hdr.lane
                ) == tsy_cq_e'(q), clk_i, rst_ni)
    `TSY_ASSERT(a_dlv2_queue, !dlv_req2_valid_o[q] || cq_of(
                dlv_req2_pkt_o[q].hdr.cls, dlv_req2_pkt_o[q].hdr.lane) == tsy_cq_e'(q), clk_i,
                rst_ni)
  end

  for (genvar q = NUM_LANES; q < NUM_CQ; q++) begin : g_sink
    logic [NUM_SRC-1:0] request;
    logic [NUM_SRC-1:0] arb_grant;
    logic [  SRC_W-1:0] arb_index;
    logic               unused_arb_valid;
    logic [NUM_SRC-1:0] grant;
    logic               accept;
    logic hold_d, hold_q;
    logic [SRC_W-1:0] hold_src_d, hold_src_q;
    logic             use_hold;
    logic [SRC_W-1:0] select;

    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      assign request[s] = src_pending[s][q][DEST_LOCAL];
    end

    tsy_rr_arb #(
      .N(NUM_SRC)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .advance_i  (accept),
      .gnt_o      (arb_grant),
      .gnt_idx_o  (arb_index),
      .gnt_valid_o(unused_arb_valid)
    );

    // A copy on show stays until it is accepted
    assign use_hold = hold_q && request[hold_src_q];
    assign select   = use_hold ? hold_src_q : arb_index;

    always_comb begin
      grant          = use_hold ? NUM_SRC'(1) << hold_src_q : arb_grant;
      dlv_valid_o[q] = (request != '0);
      dlv_pkt_o[q]   = src_pkt[select][q];
      accept         = dlv_valid_o[q] && dlv_ready_i[q];
      sink_taken[q]  = accept ? grant : '0;
      hold_d         = dlv_valid_o[q] && !dlv_ready_i[q];
      hold_src_d     = select;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q     <= 1'b0;
        hold_src_q <= '0;
      end else begin
        hold_q     <= hold_d;
        hold_src_q <= hold_src_d;
      end
    end

    `TSY_ASSERT(a_dlv_held,
                (dlv_valid_o[q] && !dlv_ready_i[q]) |=> (dlv_valid_o[q] && $stable(dlv_pkt_o[q])),
                clk_i, rst_ni)
    `TSY_ASSERT(a_dlv_queue, !dlv_valid_o[q] || cq_of(dlv_pkt_o[q].hdr.cls, dlv_pkt_o[q].hdr.lane
                ) == tsy_cq_e'(q), clk_i, rst_ni)
    `TSY_ASSERT(a_grant_onehot, $onehot0(grant), clk_i, rst_ni)
  end

  // ===========================================================================
  // Accepted copies per head
  // ===========================================================================

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_accept
    for (genvar q = 0; q < NUM_CQ; q++) begin : g_cq
      for (genvar o = 0; o < NUM_PORTS; o++) begin : g_port
        assign src_accept[s][q][o] = port_accept[o][q] && port_grant[o][q][s];
      end
      assign src_accept[s][q][DEST_LOCAL] = sink_taken[q][s];

      `TSY_ASSERT(a_accept_pending, (src_accept[s][q] & ~src_pending[s][q]) == '0, clk_i, rst_ni)
    end
  end

  // Injected packets carry no line on the request and persistent classes
  `TSY_ASSERT(a_inj_req_no_line, !inj_valid_i[PORT_REQ] || !inj_pkt_i[PORT_REQ].hdr.has_data,
              clk_i, rst_ni)
  `TSY_ASSERT(a_inj_per_no_line, !inj_valid_i[PORT_PER] || !inj_pkt_i[PORT_PER].hdr.has_data,
              clk_i, rst_ni)

endmodule
