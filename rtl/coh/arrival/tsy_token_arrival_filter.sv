// =============================================================================
// tsy_token_arrival_filter.sv : home filter port of the writeback sink
// =============================================================================

`include "tsy_assert.svh"

module tsy_token_arrival_filter
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
  import tsy_hfilter_pkg::*;
  import tsy_mesh_pkg::*;
  import tsy_coh_pkg::*;
  import tsy_token_arrival_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Local packets to sink or hand over
    input  logic                  acquire_valid_i,
    output logic                  acquire_ready_o,
    input  logic [ARR_SLOT_W-1:0] acquire_slot_i,

    // Write-pending clears once a sink write is acknowledged
    input  logic                     clear_valid_i,
    input  logic [FILTER_WBUF_W-1:0] clear_wbuf_i,
    output logic                     clear_done_valid_o,
    output logic [FILTER_WBUF_W-1:0] clear_done_wbuf_o,

    input tsy_arr_meta_t [   ARR_SLOTS-1:0]                  meta_i,
    input logic          [FILTER_WBUFS-1:0][LINE_ADDR_W-1:0] wbuf_addr_i,

    output logic        hf_req_valid_o,
    input  logic        hf_req_ready_i,
    output tsy_hf_req_t hf_req_o,
    input  logic        hf_rsp_valid_i,
    output logic        hf_rsp_ready_o,
    input  tsy_hf_rsp_t hf_rsp_i,

    // Packets for a home-snoop tracker
    output logic             deliver_valid_o,
    input  logic             deliver_ready_i,
    output tsy_arr_deliver_t deliver_o,

    // Tokens added at home or handed to a tracker, and slots whose release
    // is still in flight
    output logic                  taken_valid_o,
    output logic [ARR_SLOT_W-1:0] taken_slot_o,
    output logic [ ARR_SLOTS-1:0] open_o,

    // Dirty lines to write, slots done with
    output logic                  write_valid_o,
    output logic [ARR_SLOT_W-1:0] write_slot_o,
    output logic                  free_valid_o,
    output logic [ARR_SLOT_W-1:0] free_slot_o,

    // Home count over eight
    output logic                   err_valid_o,
    output logic [LINE_ADDR_W-1:0] err_addr_o,

    output logic idle_o
);

  localparam int unsigned OPS_W = 8;
  localparam tsy_agent_t PORT_AGENT = '{kind: AGK_PORT, index: AGENT_IDX_W'(HF_PORT_ARRIVAL)};

  logic                                 run_q;
  logic             [  ARR_STAMP_W-1:0] now_q;

  logic                                 acquire_head_valid;
  logic                                 acquire_pop;
  logic             [   ARR_SLOT_W-1:0] acquire_head;
  logic                                 clear_push_ready;
  logic                                 clear_head_valid;
  logic                                 clear_pop;
  logic             [FILTER_WBUF_W-1:0] clear_head;
  logic                                 retry_push;
  logic                                 retry_push_ready;
  tsy_arr_retry_t                       retry_in;
  logic                                 retry_head_valid;
  logic                                 retry_pop;
  tsy_arr_retry_t                       retry_head;
  logic                                 retry_ripe;
  logic                                 release_push;
  logic                                 release_push_ready;
  tsy_arr_release_t                     release_in;
  logic                                 release_head_valid;
  logic                                 release_pop;
  tsy_arr_release_t                     release_head;
  logic                                 deliver_push;
  logic                                 deliver_push_ready;
  tsy_arr_deliver_t                     deliver_in;

  logic [ARR_CREDIT_W-1:0] credit_d, credit_q;
  logic credit_ok;
  logic credit_take;
  logic credit_back_rsp;

  logic req_valid_d, req_valid_q;
  tsy_hf_req_t req_d, req_q;
  logic load;
  logic pick_release, pick_clear, pick_retry, pick_acquire;

  logic [OPS_W-1:0] ops_d, ops_q;

  logic           [$clog2(ARR_ISSUE_DEPTH+1)-1:0] acquire_count;
  logic           [   $clog2(FILTER_WBUFS+1)-1:0] clear_count;
  logic           [$clog2(ARR_RETRY_DEPTH+1)-1:0] retry_count;
  logic           [$clog2(ARR_ACQ_CREDITS+1)-1:0] release_count;
  logic           [$clog2(ARR_ACQ_CREDITS+1)-1:0] deliver_count;
  logic                                           unused_counts;

  logic                                           rsp_fire;
  tsy_arr_id_t                                    rsp_id;
  logic           [               ARR_SLOT_W-1:0] rsp_slot;
  tsy_arr_meta_t                                  rsp_meta;
  logic           [                    TOKEN_W:0] rsp_sum;
  logic                                           rsp_over;
  logic                                           rsp_held;
  logic                                           rsp_busy;
  tsy_hf_fields_t                                 sink_fields;
  tsy_hf_fields_t                                 clear_fields;
  logic                                           open_set;
  logic                                           open_clear;
  logic           [                ARR_SLOTS-1:0] open_q;

  // ===========================================================================
  // Run flag and retry clock
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      now_q <= '0;
    end else begin
      run_q <= 1'b1;
      now_q <= now_q + 1'b1;
    end
  end

  // ===========================================================================
  // Queues
  // ===========================================================================

  tsy_fifo #(
      .WIDTH(ARR_SLOT_W),
      .DEPTH(ARR_ISSUE_DEPTH)
  ) u_acquire_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(acquire_valid_i),
      .push_ready_o(acquire_ready_o),
      .push_data_i (acquire_slot_i),
      .pop_valid_o (acquire_head_valid),
      .pop_ready_i (acquire_pop),
      .pop_data_o  (acquire_head),
      .count_o     (acquire_count)
  );

  // One entry a write buffer, so a push always finds room
  tsy_fifo #(
      .WIDTH(FILTER_WBUF_W),
      .DEPTH(FILTER_WBUFS)
  ) u_clear_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(clear_valid_i),
      .push_ready_o(clear_push_ready),
      .push_data_i (clear_wbuf_i),
      .pop_valid_o (clear_head_valid),
      .pop_ready_i (clear_pop),
      .pop_data_o  (clear_head),
      .count_o     (clear_count)
  );

  // One entry a slot and a write buffer
  tsy_fifo #(
      .WIDTH($bits(tsy_arr_retry_t)),
      .DEPTH(ARR_RETRY_DEPTH)
  ) u_retry_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retry_push),
      .push_ready_o(retry_push_ready),
      .push_data_i (retry_in),
      .pop_valid_o (retry_head_valid),
      .pop_ready_i (retry_pop),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  // Releases and deliveries share the acquire credits, so neither overflows
  tsy_fifo #(
      .WIDTH($bits(tsy_arr_release_t)),
      .DEPTH(ARR_ACQ_CREDITS)
  ) u_release_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(release_push),
      .push_ready_o(release_push_ready),
      .push_data_i (release_in),
      .pop_valid_o (release_head_valid),
      .pop_ready_i (release_pop),
      .pop_data_o  (release_head),
      .count_o     (release_count)
  );

  tsy_fifo #(
      .WIDTH($bits(tsy_arr_deliver_t)),
      .DEPTH(ARR_ACQ_CREDITS)
  ) u_deliver_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(deliver_push),
      .push_ready_o(deliver_push_ready),
      .push_data_i (deliver_in),
      .pop_valid_o (deliver_valid_o),
      .pop_ready_i (deliver_ready_i),
      .pop_data_o  (deliver_o),
      .count_o     (deliver_count)
  );

  assign unused_counts = ^{acquire_count, clear_count, retry_count, release_count, deliver_count,
                           rsp_meta.addr};

  // ===========================================================================
  // Issue
  // ===========================================================================

  // The queue is in push order, so only its head can be ripe first
  assign retry_ripe = (ARR_STAMP_W'(now_q - retry_head.stamp) >= ARR_STAMP_W'(ARR_RETRY_DELAY));

  // A packet without dirty data returns its tokens in one operation, and a
  // dirty one takes the way for the sink's write
  logic          [ARR_SLOT_W-1:0] sink_slot;
  tsy_arr_meta_t                  sink_meta;

  assign sink_slot = pick_retry ? retry_head.index[ARR_SLOT_W-1:0] : acquire_head;
  assign sink_meta = meta_i[sink_slot];

  assign credit_ok = (credit_q != '0);
  assign load = !req_valid_q || hf_req_ready_i;

  // Releases first, because they unbind ways that others wait for
  assign pick_release = release_head_valid;
  assign pick_clear = !pick_release && clear_head_valid && credit_ok;
  assign pick_retry = !pick_release && !pick_clear && retry_head_valid && retry_ripe && credit_ok;
  assign pick_acquire = !pick_release && !pick_clear && !pick_retry && acquire_head_valid
                        && credit_ok;

  assign release_pop = load && pick_release;
  assign clear_pop = load && pick_clear;
  assign retry_pop = load && pick_retry;
  assign acquire_pop = load && pick_acquire;
  assign credit_take = load && (pick_clear || pick_retry || pick_acquire);

  always_comb begin
    tsy_arr_id_t id;

    req_valid_d = req_valid_q;
    req_d       = req_q;
    id          = '0;

    if (load) begin
      req_valid_d = pick_release || pick_clear || pick_retry || pick_acquire;
      req_d       = '0;
      req_d.op    = TOP_ACQUIRE;
      req_d.agent = PORT_AGENT;
      if (pick_release) begin
        req_d.op     = TOP_RELEASE;
        req_d.addr   = release_head.addr;
        req_d.fields = release_head.fields;
        id           = release_head.id;
      end else if (pick_clear) begin
        req_d.addr = wbuf_addr_i[clear_head];
        id.kind    = ID_CLEAR_ACQUIRE;
        id.index   = ARR_INDEX_W'(clear_head);
      end else if (pick_retry && retry_head.clear) begin
        req_d.addr = wbuf_addr_i[retry_head.index[FILTER_WBUF_W-1:0]];
        id.kind    = ID_CLEAR_ACQUIRE;
        id.index   = retry_head.index;
      end else begin
        req_d.addr = sink_meta.addr;
        id.kind    = ID_SINK_ACQUIRE;
        id.index   = ARR_INDEX_W'(sink_slot);
        if (!sink_meta.dirty && !(pick_retry && retry_head.acquire)) begin
          req_d.op            = TOP_RETURN;
          req_d.fields.tokens = sink_meta.tokens;
          req_d.fields.owner  = sink_meta.owner;
          id.kind             = ID_SINK_RETURN;
        end
      end
      req_d.id = TAG_ID_W'(id);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  assign hf_req_valid_o = req_valid_q;
  assign hf_req_o       = req_q;

  // ===========================================================================
  // Responses
  // ===========================================================================

  assign hf_rsp_ready_o = run_q;
  assign rsp_fire       = hf_rsp_valid_i && hf_rsp_ready_o;
  assign rsp_id         = tsy_arr_id_t'(hf_rsp_i.id);
  assign rsp_slot       = rsp_id.index[ARR_SLOT_W-1:0];
  assign rsp_meta       = meta_i[rsp_slot];
  assign rsp_sum        = {1'b0, hf_rsp_i.fields.tokens} + {1'b0, rsp_meta.tokens};
  assign rsp_over       = (rsp_sum > (TOKEN_W + 1)'(NUM_TOKENS));
  assign rsp_held       = (hf_rsp_i.status == TRS_ACQUIRED) || (hf_rsp_i.status == TRS_ALLOCATED);
  assign rsp_busy       = (hf_rsp_i.status == TRS_BUSY);

  // Add the tokens, keep the count at eight on an overflow
  always_comb begin
    sink_fields                = hf_rsp_i.fields;
    sink_fields.tokens         = rsp_over ? TOKEN_W'(NUM_TOKENS) : rsp_sum[TOKEN_W-1:0];
    sink_fields.owner          = hf_rsp_i.fields.owner || rsp_meta.owner;
    sink_fields.write_pending  = hf_rsp_i.fields.write_pending || rsp_meta.dirty;

    clear_fields               = hf_rsp_i.fields;
    clear_fields.write_pending = 1'b0;
  end

  always_comb begin
    retry_push         = 1'b0;
    retry_in           = '0;
    retry_in.index     = rsp_id.index;
    retry_in.stamp     = now_q;
    release_push       = 1'b0;
    release_in         = '0;
    release_in.addr    = hf_rsp_i.addr;
    deliver_push       = 1'b0;
    deliver_in         = '0;
    deliver_in.tracker = 1'b1;
    deliver_in.entry   = TRK_IDX_W'(hf_rsp_i.agent.index);
    deliver_in.slot    = rsp_slot;
    taken_valid_o      = 1'b0;
    taken_slot_o       = rsp_slot;
    write_valid_o      = 1'b0;
    write_slot_o       = rsp_slot;
    free_valid_o       = 1'b0;
    free_slot_o        = rsp_slot;
    clear_done_valid_o = 1'b0;
    clear_done_wbuf_o  = rsp_id.index[FILTER_WBUF_W-1:0];
    err_valid_o        = 1'b0;
    err_addr_o         = hf_rsp_i.addr;
    open_set           = 1'b0;
    open_clear         = 1'b0;

    if (rsp_fire) begin
      unique case (rsp_id.kind)
        ID_SINK_ACQUIRE: begin
          if (rsp_busy && (hf_rsp_i.agent.kind == AGK_TRACKER)) begin
            deliver_push  = 1'b1;
            taken_valid_o = 1'b1;
          end else if (rsp_busy) begin
            retry_push = 1'b1;
          end else if (rsp_held) begin
            open_set            = 1'b1;
            release_push        = 1'b1;
            release_in.id.kind  = ID_SINK_RELEASE;
            release_in.id.index = rsp_id.index;
            release_in.fields   = sink_fields;
            write_valid_o       = rsp_meta.dirty;
            free_valid_o        = !rsp_meta.dirty;
            err_valid_o         = rsp_over;
          end else if (hf_rsp_i.status == TRS_POISON) begin
            // A fenced set cannot count the tokens, so they are reported.
            // Dirty data still reaches memory, and the write-pending clear
            // that follows finds the set fenced and ends there.
            write_valid_o = rsp_meta.dirty;
            free_valid_o  = !rsp_meta.dirty;
            err_valid_o   = (rsp_meta.tokens != '0);
          end else begin
            // No way means all eight tokens are home already
            free_valid_o = 1'b1;
            err_valid_o  = (rsp_meta.tokens != '0);
          end
        end
        ID_SINK_RETURN: begin
          unique case (hf_rsp_i.status)
            TRS_BUSY: begin
              if (hf_rsp_i.agent.kind == AGK_TRACKER) begin
                deliver_push  = 1'b1;
                taken_valid_o = 1'b1;
              end else begin
                retry_push = 1'b1;
              end
            end
            TRS_OK, TRS_FREED: begin
              taken_valid_o = 1'b1;
              free_valid_o  = 1'b1;
            end
            TRS_NOT_BOUND: begin
              // The home count would pass eight, which the acquire path
              // reports and sets to eight
              retry_push       = 1'b1;
              retry_in.acquire = 1'b1;
            end
            default: begin
              // No way means all eight tokens are home already, and a
              // fenced set cannot count them
              free_valid_o = 1'b1;
              err_valid_o  = (rsp_meta.tokens != '0);
            end
          endcase
        end
        // The tokens count at home only once the release is answered, so a
        // kick that left earlier could find the way still bound here
        ID_SINK_RELEASE: begin
          taken_valid_o = 1'b1;
          open_clear    = 1'b1;
        end
        ID_CLEAR_ACQUIRE: begin
          if (rsp_busy) begin
            retry_push     = 1'b1;
            retry_in.clear = 1'b1;
          end else if (rsp_held) begin
            release_push        = 1'b1;
            release_in.id.kind  = ID_CLEAR_RELEASE;
            release_in.id.index = rsp_id.index;
            release_in.fields   = clear_fields;
            clear_done_valid_o  = 1'b1;
          end else begin
            clear_done_valid_o = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign credit_back_rsp = rsp_fire
                           && ((rsp_id.kind == ID_SINK_ACQUIRE) || (rsp_id.kind == ID_CLEAR_ACQUIRE)
                               || (rsp_id.kind == ID_SINK_RETURN))
                           && !release_push && !deliver_push;

  // ===========================================================================
  // Slots with a sink release in flight
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (open_set) begin
      open_q[rsp_slot] <= 1'b1;
    end else if (open_clear) begin
      open_q[rsp_slot] <= 1'b0;
    end
  end

  assign open_o = open_q;

  // ===========================================================================
  // Credits and operations in flight
  // ===========================================================================

  always_comb begin
    credit_d = credit_q;
    if (credit_take) begin
      credit_d = credit_d - 1'b1;
    end
    if (credit_back_rsp) begin
      credit_d = credit_d + 1'b1;
    end
    if (release_pop) begin
      credit_d = credit_d + 1'b1;
    end
    if (deliver_valid_o && deliver_ready_i) begin
      credit_d = credit_d + 1'b1;
    end

    ops_d = ops_q;
    if (hf_req_valid_o && hf_req_ready_i) begin
      ops_d = ops_d + 1'b1;
    end
    if (rsp_fire) begin
      ops_d = ops_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= ARR_CREDIT_W'(ARR_ACQ_CREDITS);
      ops_q    <= '0;
    end else begin
      credit_q <= credit_d;
      ops_q    <= ops_d;
    end
  end

  assign idle_o = !req_valid_q && (ops_q == '0) && !acquire_head_valid && !clear_head_valid
                  && !retry_head_valid && !release_head_valid && !deliver_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_req_hold, hf_req_valid_o && !hf_req_ready_i |=> hf_req_valid_o && $stable(hf_req_o),
              clk_i, rst_ni)
  `TSY_ASSERT(a_credit_range, 32'(credit_q) <= ARR_ACQ_CREDITS, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_release_room, release_push, release_push_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_deliver_room, deliver_push, deliver_push_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_retry_room, retry_push, retry_push_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_clear_room, clear_valid_i, clear_push_ready, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_expected, rsp_fire, ops_q != '0, clk_i, rst_ni)
  `TSY_ASSERT_IF(
      a_release_bound,
      rsp_fire && ((rsp_id.kind == ID_SINK_RELEASE) || (rsp_id.kind == ID_CLEAR_RELEASE)),
      (hf_rsp_i.status == TRS_OK) || (hf_rsp_i.status == TRS_FREED), clk_i, rst_ni)
  `TSY_ASSERT_IF(a_open_once, open_set, !open_q[rsp_slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_open_release, open_clear, open_q[rsp_slot], clk_i, rst_ni)
  `TSY_ASSERT_IF(a_rsp_known, hf_rsp_valid_i, !$isunknown(hf_rsp_i), clk_i, rst_ni)

endmodule
