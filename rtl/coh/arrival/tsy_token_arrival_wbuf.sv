// =============================================================================
// tsy_token_arrival_wbuf.sv : write buffers to the local home
// =============================================================================

`include "tsy_assert.svh"

module tsy_token_arrival_wbuf
  import tsy_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_token_arrival_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lines from a home-snoop tracker and from the sink
    input logic                  home_valid_i,
    input logic [ TRK_IDX_W-1:0] home_entry_i,
    input logic [ARR_SLOT_W-1:0] home_slot_i,
    input logic                  sink_valid_i,
    input logic [ARR_SLOT_W-1:0] sink_slot_i,

    input tsy_arr_meta_t [ARR_SLOTS-1:0] meta_i,

    output logic           filter_req_valid_o,
    input  logic           filter_req_ready_i,
    output tsy_mesh_freq_t filter_req_o,

    // Slot to read into the write data
    output logic          fill_valid_o,
    input  logic          fill_ready_i,
    output tsy_arr_fill_t fill_o,

    // Write data that has left for the local home
    input logic                     data_sent_valid_i,
    input logic [FILTER_WBUF_W-1:0] data_sent_wbuf_i,

    input  logic                     filter_write_ack_valid_i,
    output logic                     filter_write_ack_ready_o,
    input  logic [FILTER_WBUF_W-1:0] filter_write_ack_i,

    // Write-pending clear of a sink write
    output logic                     clear_valid_o,
    output logic [FILTER_WBUF_W-1:0] clear_wbuf_o,
    input  logic                     clear_done_valid_i,
    input  logic [FILTER_WBUF_W-1:0] clear_done_wbuf_i,

    output logic [FILTER_WBUFS-1:0][LINE_ADDR_W-1:0] wbuf_addr_o,

    output logic                 home_write_done_valid_o,
    output logic [TRK_IDX_W-1:0] home_write_done_entry_o,

    output logic idle_o
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_HOME = 0;
  localparam int unsigned SOURCE_SINK = 1;

  logic                         run_q;

  tsy_arr_write_t               home_in;
  tsy_arr_write_t               sink_in;
  logic           [SOURCES-1:0] push_ready;
  logic           [SOURCES-1:0] head_valid;
  logic           [SOURCES-1:0] head_pop;
  tsy_arr_write_t [SOURCES-1:0] head;

  logic                         req_push_ready;
  tsy_mesh_freq_t               req_in;
  logic                         fill_push_ready;
  tsy_arr_fill_t                fill_in;

  logic           [SOURCES-1:0] grant;
  logic                         grant_idx;
  logic                         grant_valid;
  tsy_arr_write_t               chosen;
  logic                         start;

  logic [FILTER_WBUFS-1:0] busy_d, busy_q;
  logic [             FILTER_WBUFS-1:0]                  home_q;
  logic [             FILTER_WBUFS-1:0][  TRK_IDX_W-1:0] entry_q;
  logic [             FILTER_WBUFS-1:0][LINE_ADDR_W-1:0] addr_q;
  logic                                                  free_any;
  logic [            FILTER_WBUF_W-1:0]                  free_idx;

  logic [             FILTER_WBUFS-1:0]                  requested_d, requested_q;
  logic [             FILTER_WBUFS-1:0]                  written_d, written_q;
  logic                                                  request_sent;
  logic                                                  ack_fire;
  logic                                                  ack_take;

  logic [      $clog2(ARR_SLOTS+1)-1:0]                  home_count;
  logic [      $clog2(ARR_SLOTS+1)-1:0]                  sink_count;
  logic [$clog2(ARR_ISSUE_DEPTH+1)-1:0]                  req_count;
  logic [$clog2(ARR_ISSUE_DEPTH+1)-1:0]                  fill_count;
  logic                                                  unused_counts;
  logic                                                  done_valid_q;
  logic [                TRK_IDX_W-1:0]                  done_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Waiting lines
  // ===========================================================================

  always_comb begin
    home_in       = '0;
    home_in.home  = 1'b1;
    home_in.entry = home_entry_i;
    home_in.slot  = home_slot_i;
    sink_in       = '0;
    sink_in.slot  = sink_slot_i;
  end

  // One entry a slot, so a push always finds room
  tsy_fifo #(
      .WIDTH($bits(tsy_arr_write_t)),
      .DEPTH(ARR_SLOTS)
  ) u_home_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(home_valid_i),
      .push_ready_o(push_ready[SOURCE_HOME]),
      .push_data_i (home_in),
      .pop_valid_o (head_valid[SOURCE_HOME]),
      .pop_ready_i (head_pop[SOURCE_HOME]),
      .pop_data_o  (head[SOURCE_HOME]),
      .count_o     (home_count)
  );

  tsy_fifo #(
      .WIDTH($bits(tsy_arr_write_t)),
      .DEPTH(ARR_SLOTS)
  ) u_sink_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sink_valid_i),
      .push_ready_o(push_ready[SOURCE_SINK]),
      .push_data_i (sink_in),
      .pop_valid_o (head_valid[SOURCE_SINK]),
      .pop_ready_i (head_pop[SOURCE_SINK]),
      .pop_data_o  (head[SOURCE_SINK]),
      .count_o     (sink_count)
  );

  assign unused_counts = ^{home_count, sink_count, req_count, fill_count};

  // ===========================================================================
  // Buffer allocation
  // ===========================================================================

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int i = FILTER_WBUFS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_any = 1'b1;
        free_idx = FILTER_WBUF_W'(i);
      end
    end
  end

  tsy_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (head_valid),
      .advance_i  (start),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign chosen   = head[grant_idx];
  assign start    = grant_valid && free_any && req_push_ready && fill_push_ready;
  assign head_pop = start ? grant : '0;

  always_comb begin
    req_in       = '0;
    req_in.wbuf  = free_idx;
    req_in.addr  = meta_i[chosen.slot].addr;
    fill_in      = '0;
    fill_in.wbuf = free_idx;
    fill_in.slot = chosen.slot;
  end

  tsy_fifo #(
      .WIDTH($bits(tsy_mesh_freq_t)),
      .DEPTH(ARR_ISSUE_DEPTH)
  ) u_req_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(start),
      .push_ready_o(req_push_ready),
      .push_data_i (req_in),
      .pop_valid_o (filter_req_valid_o),
      .pop_ready_i (filter_req_ready_i),
      .pop_data_o  (filter_req_o),
      .count_o     (req_count)
  );

  tsy_fifo #(
      .WIDTH($bits(tsy_arr_fill_t)),
      .DEPTH(ARR_ISSUE_DEPTH)
  ) u_fill_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(start),
      .push_ready_o(fill_push_ready),
      .push_data_i (fill_in),
      .pop_valid_o (fill_valid_o),
      .pop_ready_i (fill_ready_i),
      .pop_data_o  (fill_o),
      .count_o     (fill_count)
  );

  // ===========================================================================
  // Buffer table
  // ===========================================================================

  assign request_sent = filter_req_valid_o && filter_req_ready_i;

  // A buffer waits for its ack once both its request and its data have left,
  // and until the ack is taken. Any other ack is taken and dropped, because
  // its buffer may be free, already acked or serving a newer write.
  always_comb begin
    requested_d = requested_q;
    written_d   = written_q;
    if (request_sent) begin
      requested_d[filter_req_o.wbuf] = 1'b1;
    end
    if (data_sent_valid_i) begin
      written_d[data_sent_wbuf_i] = 1'b1;
    end
    if (ack_take) begin
      requested_d[filter_write_ack_i] = 1'b0;
      written_d[filter_write_ack_i]   = 1'b0;
    end
  end

  assign filter_write_ack_ready_o = run_q;
  assign ack_fire                 = filter_write_ack_valid_i && filter_write_ack_ready_o;
  assign ack_take                 = ack_fire && requested_q[filter_write_ack_i]
                                    && written_q[filter_write_ack_i];

  // A home-snoop write ends at its ack, a sink write once write-pending is clear
  assign clear_valid_o            = ack_take && !home_q[filter_write_ack_i];
  assign clear_wbuf_o             = filter_write_ack_i;

  always_comb begin
    busy_d = busy_q;
    if (ack_take && home_q[filter_write_ack_i]) begin
      busy_d[filter_write_ack_i] = 1'b0;
    end
    if (clear_done_valid_i) begin
      busy_d[clear_done_wbuf_i] = 1'b0;
    end
    if (start) begin
      busy_d[free_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      requested_q  <= '0;
      written_q    <= '0;
      done_valid_q <= 1'b0;
    end else begin
      busy_q       <= busy_d;
      requested_q  <= requested_d;
      written_q    <= written_d;
      done_valid_q <= ack_take && home_q[filter_write_ack_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      home_q[free_idx]  <= chosen.home;
      entry_q[free_idx] <= chosen.entry;
      addr_q[free_idx]  <= meta_i[chosen.slot].addr;
    end
    if (ack_take) begin
      done_entry_q <= entry_q[filter_write_ack_i];
    end
  end

  assign wbuf_addr_o = addr_q;
  assign home_write_done_valid_o = done_valid_q;
  assign home_write_done_entry_o = done_entry_q;

  assign idle_o = (busy_q == '0) && (head_valid == '0) && !filter_req_valid_o && !fill_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT_IF(a_home_room, home_valid_i, push_ready[SOURCE_HOME], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_sink_room, sink_valid_i, push_ready[SOURCE_SINK], clk_i, rst_ni)
  `TSY_ASSERT(a_waiting_busy, ((requested_q | written_q) & ~busy_q) == '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_request_once, request_sent, !requested_q[filter_req_o.wbuf], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_data_once, data_sent_valid_i, !written_q[data_sent_wbuf_i], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_clear_busy, clear_done_valid_i,
                 busy_q[clear_done_wbuf_i] && !home_q[clear_done_wbuf_i]
                 && !requested_q[clear_done_wbuf_i], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_ack_known, filter_write_ack_valid_i, !$isunknown(filter_write_ack_i), clk_i,
                 rst_ni)
  `TSY_ASSERT(a_req_hold,
              filter_req_valid_o && !filter_req_ready_i |=> filter_req_valid_o && $stable
              (filter_req_o), clk_i, rst_ni)

endmodule
