// =============================================================================
// tsy_flit_packer_stage.sv : staging queue of one credit queue
// =============================================================================

`include "tsy_assert.svh"

module tsy_flit_packer_stage
  import tsy_pkg::*;
  import tsy_flit_packer_pkg::*;
#(
    parameter bit HAS_LINE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Discard every staged packet
    input logic flush_i,

    // Packets from the router
    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  tsy_pkt_t push_pkt_i,

    // Two oldest packets, offered to the scheduler
    output logic          [STAGE_WINDOW-1:0] head_valid_o,
    output tsy_pk_entry_t [STAGE_WINDOW-1:0] head_o,
    input  logic          [             1:0] pop_count_i,
    input  logic                             line_pop_i,

    // Coded line of the oldest staged line, one cycle after it is the head line
    output logic [LINE_CODE_W-1:0] line_code_o,

    // A packet is staged
    output logic staged_o
);

  // ===========================================================================
  // Header FIFO
  // ===========================================================================

  tsy_pk_entry_t                                  push_entry;
  tsy_pk_entry_t                                  fifo_entry;
  logic                                           fifo_valid;
  logic                                           fifo_ready;
  logic                                           fifo_pop;
  logic          [$clog2(STAGE_FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                           dropping;
  logic                                           drop_q;

  assign push_entry.end_error = push_pkt_i.end_error;
  assign push_entry.hdr       = push_pkt_i.hdr;

  tsy_fifo #(
      .WIDTH($bits(tsy_pk_entry_t)),
      .DEPTH(STAGE_FIFO_DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i && !dropping),
      .push_ready_o(fifo_ready),
      .push_data_i (push_entry),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_entry),
      .count_o     (fifo_count)
  );

  assign push_ready_o = fifo_ready && !dropping;

  // A flush empties the FIFO one entry a cycle, so it is held until the last one is out
  assign dropping = flush_i || drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= dropping && (fifo_count > 1);
    end
  end

  // ===========================================================================
  // Window of two
  // ===========================================================================

  // Refill only from registered state, so the late pop count stays off the FIFO
  logic [STAGE_WINDOW-1:0] window_valid_d, window_valid_q;
  tsy_pk_entry_t [STAGE_WINDOW-1:0] window_d, window_q;
  tsy_pk_entry_t [2:0] compact;
  logic          [1:0] held;
  logic          [1:0] avail;

  assign fifo_pop = fifo_valid && (dropping || !window_valid_q[1]);

  always_comb begin
    held              = 2'(window_valid_q[0]) + 2'(window_valid_q[1]);
    avail             = held + 2'(fifo_pop);
    compact[0]        = window_valid_q[0] ? window_q[0] : fifo_entry;
    compact[1]        = window_valid_q[1] ? window_q[1] : fifo_entry;
    compact[2]        = fifo_entry;

    window_valid_d[0] = !dropping && (avail > pop_count_i);
    window_valid_d[1] = !dropping && (avail > pop_count_i + 2'd1);
    unique case (pop_count_i)
      2'd0: begin
        window_d[0] = compact[0];
        window_d[1] = compact[1];
      end
      2'd1: begin
        window_d[0] = compact[1];
        window_d[1] = compact[2];
      end
      default: begin
        window_d[0] = compact[2];
        window_d[1] = compact[2];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
    end else begin
      window_valid_q <= window_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    window_q <= window_d;
  end

  assign head_valid_o = window_valid_q;
  assign head_o       = window_q;
  assign staged_o     = fifo_valid || (window_valid_q != '0);

  // ===========================================================================
  // Line RAM
  // ===========================================================================

  if (HAS_LINE) begin : gen_line
    logic [ LINE_PTR_W-1:0] write_ptr_q;
    logic [ LINE_PTR_W-1:0] read_ptr_q;
    logic [ LINE_CNT_W-1:0] line_count_q;
    logic                   line_push;
    logic                   line_write_q;
    logic [     LINE_W-1:0] line_data_q;
    logic [LINE_CODE_W-1:0] line_code;

    assign line_push = push_valid_i && push_ready_o && push_pkt_i.hdr.has_data;

    // The line is written a cycle after the push, still a cycle before its
    // packet reaches the window, which keeps the encoders off the input path.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_write_q <= 1'b0;
      end else begin
        line_write_q <= line_push;
      end
    end

    always_ff @(posedge clk_i) begin
      if (line_push) begin
        line_data_q <= push_pkt_i.data;
      end
    end

    // Encode per word
    for (genvar w = 0; w < LINE_WORDS; w++) begin : gen_encode
      logic [WORD_CHK_W-1:0] check;

      tsy_secded_enc #(
          .DATA_W(WORD_W)
      ) u_encode (
          .data_i (line_data_q[w*WORD_W+:WORD_W]),
          .check_o(check)
      );

      assign line_code[w*WORD_CODE_W+:WORD_CODE_W] = {check, line_data_q[w*WORD_W+:WORD_W]};
    end

    // Pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        line_count_q <= '0;
      end else if (dropping) begin
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        line_count_q <= '0;
      end else begin
        if (line_write_q) begin
          write_ptr_q <= (write_ptr_q == LINE_PTR_W'(LINE_DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
        end
        if (line_pop_i) begin
          read_ptr_q <= (read_ptr_q == LINE_PTR_W'(LINE_DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
        end
        line_count_q <= line_count_q + LINE_CNT_W'(line_write_q) - LINE_CNT_W'(line_pop_i);
      end
    end

    // The head line is read every cycle, ahead of the scheduling decision.
    // The address is held inside the six slots, so that the read is defined
    // in every state and the equivalence proof needs no bound on the pointer.
    logic [LINE_PTR_W-1:0] read_addr;

    assign read_addr = (read_ptr_q < LINE_PTR_W'(LINE_DEPTH)) ? read_ptr_q : '0;

    tsy_ram_1r1w #(
        .WIDTH(LINE_CODE_W),
        .DEPTH(LINE_DEPTH)
    ) u_line_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_en_i  (line_write_q),
        .write_addr_i(write_ptr_q),
        .write_data_i(line_code),
        .read_en_i   (line_count_q != '0),
        .read_addr_i (read_addr),
        .read_data_o (line_code_o)
    );

    `TSY_ASSERT(a_line_count_range, line_count_q <= LINE_CNT_W'(LINE_DEPTH), clk_i, rst_ni)
    `TSY_ASSERT_IF(a_line_pop_held, line_pop_i, line_count_q != '0, clk_i, rst_ni)
  end else begin : gen_no_line
    logic unused_push_data;

    assign line_code_o      = '0;
    assign unused_push_data = ^push_pkt_i.data;

    `TSY_ASSERT_IF(a_no_line_push, push_valid_i, !push_pkt_i.hdr.has_data, clk_i, rst_ni)
    `TSY_ASSERT(a_no_line_pop, !line_pop_i, clk_i, rst_ni)
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_ASSERT(a_pop_held, pop_count_i <= held, clk_i, rst_ni)
  `TSY_ASSERT_IF(a_drop_quiet, dropping, pop_count_i == '0 && !line_pop_i, clk_i, rst_ni)
  `TSY_ASSERT(a_window_order, window_valid_q[1] |-> window_valid_q[0], clk_i, rst_ni)
  `TSY_ASSERT_KNOWN(a_head_valid_known, head_valid_o, clk_i, rst_ni)

endmodule
