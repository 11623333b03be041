// =============================================================================
// fv_tag_bank.sv : tag bank line order and way binding
// =============================================================================

module fv_tag_bank
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter int unsigned SETS       = 2,
    parameter int unsigned WAYS       = 2,
    parameter int unsigned LINE_TAG_W = 2,
    parameter int unsigned FIELDS_W   = 2,
    parameter int unsigned NUM_REQ    = 2,
    parameter int unsigned RSP_DEPTH  = 2,
    // Agents differ in kind and in the low index bits only
    parameter int unsigned AGENT_BITS = 1,
    localparam int unsigned SET_IDX_W = $clog2(SETS),
    localparam int unsigned WAY_IDX_W = $clog2(WAYS),
    // Stored word of one way: tag, state, agent and fields, and SECDED bits
    localparam int unsigned ENTRY_W   = LINE_TAG_W + 2 + 2 + AGENT_IDX_W + FIELDS_W,
    localparam int unsigned WORD_W    = ENTRY_W + tsy_secded_pkg::check_bits(ENTRY_W)
) (
    input logic clk_i,

    // Requesters, free
    input logic        [WAY_IDX_W:0]                   way_limit_i,
    input logic        [  NUM_REQ-1:0]                 req_valid_i,
    input tsy_tag_op_e [  NUM_REQ-1:0]                 req_op_i,
    input logic        [  NUM_REQ-1:0][LINE_TAG_W-1:0] req_tag_i,
    input logic        [  NUM_REQ-1:0][ SET_IDX_W-1:0] req_set_i,
    input logic        [  NUM_REQ-1:0][           1:0] req_kind_i,
    input logic        [  NUM_REQ-1:0][AGENT_BITS-1:0] req_index_i,
    input logic        [  NUM_REQ-1:0][  FIELDS_W-1:0] req_fields_i,
    input logic        [  NUM_REQ-1:0]                 req_free_i,
    input logic        [  NUM_REQ-1:0]                 rsp_ready_i,

    // Read upsets of each way, and the line and way followed by the model
    input logic [WAYS-1:0][WORD_W-1:0] upset_i,
    input logic [SET_IDX_W-1:0]        line_set_i,
    input logic [LINE_TAG_W-1:0]       line_tag_i,
    input logic [WAY_IDX_W-1:0]        way_index_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The harness alone relies on initial values: reset is low in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ===========================================================================
  // Bank under proof
  // ===========================================================================

  tsy_agent_t      [NUM_REQ-1:0]                 req_agent;
  logic            [NUM_REQ-1:0]                 req_ready;
  logic            [NUM_REQ-1:0]                 rsp_valid;
  tsy_tag_status_e [NUM_REQ-1:0]                 rsp_status;
  logic            [NUM_REQ-1:0][  TAG_ID_W-1:0] rsp_id;
  logic            [NUM_REQ-1:0][LINE_TAG_W-1:0] rsp_tag;
  logic            [NUM_REQ-1:0][ SET_IDX_W-1:0] rsp_set;
  logic            [NUM_REQ-1:0][ WAY_IDX_W-1:0] rsp_way;
  tsy_tag_state_e  [NUM_REQ-1:0]                 rsp_state;
  tsy_agent_t      [NUM_REQ-1:0]                 rsp_agent;
  logic            [NUM_REQ-1:0][  FIELDS_W-1:0] rsp_fields;
  logic                                          ready;
  logic                                          err_valid;
  logic                                          err_uncorrected;
  logic            [ SET_IDX_W-1:0]              err_set;
  logic            [ WAY_IDX_W-1:0]              err_way;
  logic            [LINE_TAG_W-1:0]              err_tag;

  // Every requester names itself
  for (genvar p = 0; p < NUM_REQ; p++) begin : gen_agent
    assign req_agent[p].kind  = tsy_agent_kind_e'(req_kind_i[p]);
    assign req_agent[p].index = AGENT_IDX_W'(req_index_i[p]);

    always_comb begin
      f_agent_named : assume (req_kind_i[p] != AGK_NONE);
    end
  end

  tsy_tag_bank #(
      .SETS         (SETS),
      .WAYS         (WAYS),
      .LINE_TAG_W   (LINE_TAG_W),
      .FIELDS_W     (FIELDS_W),
      .NUM_REQ      (NUM_REQ),
      .RSP_DEPTH    (RSP_DEPTH),
      .ALLOC_PENDING(1'b1),
      .ALLOC_FIELDS ('0)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ready_o          (ready),
      .way_limit_i      (way_limit_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready),
      .req_op_i         (req_op_i),
      .req_tag_i        (req_tag_i),
      .req_set_i        (req_set_i),
      .req_agent_i      (req_agent),
      .req_id_i         ('0),
      .req_fields_i     (req_fields_i),
      .req_free_i       (req_free_i),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready_i),
      .rsp_status_o     (rsp_status),
      .rsp_id_o         (rsp_id),
      .rsp_tag_o        (rsp_tag),
      .rsp_set_o        (rsp_set),
      .rsp_way_o        (rsp_way),
      .rsp_state_o      (rsp_state),
      .rsp_agent_o      (rsp_agent),
      .rsp_fields_o     (rsp_fields),
      .err_valid_o      (err_valid),
      .err_uncorrected_o(err_uncorrected),
      .err_set_o        (err_set),
      .err_way_o        (err_way),
      .err_tag_o        (err_tag)
  );

  // Upsets reach the array model through its own free net
  for (genvar w = 0; w < WAYS; w++) begin : gen_upset
    assign dut.g_way[w].u_ram.upset_free = upset_i[w];
  end

  // ===========================================================================
  // Operation completing in stage 5
  // ===========================================================================

  // Operations complete in stage 5 in their order per set, and there the
  // response is pushed. The operation is taken from stage 4 a cycle earlier.
  tsy_tag_op_e                     done_op_q;
  tsy_agent_t                      done_agent_q;
  logic            [FIELDS_W-1:0]  done_fields_q;
  logic                            done_free_q;
  logic                            done_replayed_q;
  logic                            done;
  logic            [SET_IDX_W-1:0] done_set;
  logic            [LINE_TAG_W-1:0] done_tag;
  tsy_tag_status_e                 done_status;
  logic            [WAY_IDX_W-1:0] done_way;
  tsy_tag_state_e                  done_state;
  tsy_agent_t                      done_agent;
  logic            [FIELDS_W-1:0]  done_fields;

  always_ff @(posedge clk_i) begin
    done_op_q     <= dut.t4_op_q.op;
    done_agent_q  <= dut.t4_op_q.agent;
    done_fields_q <= dut.t4_op_q.fields;
    done_free_q   <= dut.t4_op_q.free;
    done_replayed_q <= dut.t4_op_q.replayed;
  end

  assign done        = rst_n && dut.t5_valid_q && dut.t5_rsp_valid_q;
  assign done_set    = dut.t5_set_q;
  assign done_tag    = dut.t5_tag_q;
  assign done_status = dut.t5_rsp_q.status;
  assign done_way    = dut.t5_rsp_q.way;
  assign done_state  = dut.t5_rsp_q.state;
  assign done_agent  = dut.t5_rsp_q.agent;
  assign done_fields = dut.t5_rsp_q.fields;

  // ===========================================================================
  // Model of one line and one way, both chosen freely
  // ===========================================================================

  // Taken in the reset cycle and kept
  logic [SET_IDX_W-1:0]  line_set;
  logic [LINE_TAG_W-1:0] line_tag;
  logic [WAY_IDX_W-1:0]  way_index;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      line_set  <= line_set_i;
      line_tag  <= line_tag_i;
      way_index <= way_index_i;
    end
  end

  logic           line_present_q;
  logic [WAY_IDX_W-1:0] line_way_q;
  tsy_tag_state_e line_state_q;
  tsy_agent_t     line_agent_q;
  logic [FIELDS_W-1:0] line_fields_q;
  logic           poisoned_q;
  logic           way_live_q;
  logic [LINE_TAG_W-1:0] way_tag_q;
  logic           way_bound_q;
  tsy_agent_t     way_agent_q;

  logic on_line;
  logic on_way;
  logic bound_match;
  logic line_ok;
  logic way_ok;

  assign on_line     = done && !poisoned_q && (done_set == line_set) && (done_tag == line_tag)
                     && (done_status != TRS_POISON);
  assign on_way      = done && !poisoned_q && (done_set == line_set) && (done_way == way_index)
                     && (done_status != TRS_POISON);
  assign bound_match = line_present_q && (line_agent_q.kind != AGK_NONE)
                     && (line_agent_q == done_agent_q);

  // Response the line model expects
  always_comb begin
    logic shows_line;
    line_ok    = 1'b1;
    shows_line = 1'b0;
    unique case (done_op_q)
      TOP_LOOKUP: begin
        line_ok    = (done_status == (line_present_q ? TRS_OK : TRS_MISS));
        shows_line = line_present_q;
      end
      TOP_ACQUIRE: begin
        if (line_present_q && (line_agent_q.kind != AGK_NONE)) begin
          line_ok    = (done_status == TRS_BUSY);
          shows_line = 1'b1;
        end else if (line_present_q) begin
          line_ok = (done_status == TRS_ACQUIRED) && (done_way == line_way_q)
                  && (done_state == line_state_q) && (done_agent == done_agent_q)
                  && (done_fields == line_fields_q);
        end else begin
          line_ok = (done_status == TRS_SET_FULL) || (done_status == TRS_SET_BUSY)
                  || ((done_status == TRS_ALLOCATED) && (done_state == TST_PENDING)
                      && (done_agent == done_agent_q) && (done_fields == '0));
        end
      end
      TOP_WRITE: begin
        if (bound_match) begin
          line_ok = (done_status == TRS_OK) && (done_way == line_way_q)
                  && (done_state == line_state_q) && (done_agent == line_agent_q)
                  && (done_fields == done_fields_q);
        end else begin
          line_ok    = (done_status == TRS_NOT_BOUND);
          shows_line = line_present_q;
        end
      end
      default: begin
        if (bound_match && done_free_q) begin
          line_ok = (done_status == TRS_FREED) && (done_way == line_way_q)
                  && (done_state == TST_INVALID);
        end else if (bound_match) begin
          line_ok = (done_status == TRS_OK) && (done_way == line_way_q)
                  && (done_state == TST_VALID) && (done_agent.kind == AGK_NONE)
                  && (done_fields == done_fields_q);
        end else begin
          line_ok    = (done_status == TRS_NOT_BOUND);
          shows_line = line_present_q;
        end
      end
    endcase
    if (shows_line) begin
      line_ok = line_ok && (done_way == line_way_q) && (done_state == line_state_q)
              && (done_agent == line_agent_q) && (done_fields == line_fields_q);
    end
  end

  // Bindings the way model allows
  always_comb begin
    way_ok = 1'b1;
    unique case (done_status)
      TRS_ALLOCATED: way_ok = !way_live_q;
      TRS_ACQUIRED: way_ok = way_live_q && !way_bound_q && (way_tag_q == done_tag);
      TRS_BUSY: way_ok = way_live_q && way_bound_q && (done_agent == way_agent_q);
      TRS_SET_FULL: way_ok = way_live_q && !way_bound_q && (dut.t5_rsp_q.tag == way_tag_q);
      TRS_OK, TRS_FREED: begin
        if (done_op_q != TOP_LOOKUP) begin
          way_ok = way_live_q && way_bound_q && (way_agent_q == done_agent_q)
                 && (way_tag_q == done_tag);
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      line_present_q <= 1'b0;
      line_way_q     <= '0;
      line_state_q   <= TST_INVALID;
      line_agent_q   <= '0;
      line_fields_q  <= '0;
      poisoned_q     <= 1'b0;
      way_live_q     <= 1'b0;
      way_tag_q      <= '0;
      way_bound_q    <= 1'b0;
      way_agent_q    <= '0;
    end else begin
      // A fenced set answers poison from then on, and its lines are not followed
      if (done && (done_set == line_set) && (done_status == TRS_POISON)) begin
        poisoned_q <= 1'b1;
      end

      if (on_line) begin
        unique case (done_status)
          TRS_ALLOCATED: begin
            line_present_q <= 1'b1;
            line_way_q     <= done_way;
            line_state_q   <= TST_PENDING;
            line_agent_q   <= done_agent_q;
            line_fields_q  <= '0;
          end
          TRS_ACQUIRED: line_agent_q <= done_agent_q;
          TRS_FREED: begin
            line_present_q <= 1'b0;
            line_state_q   <= TST_INVALID;
            line_agent_q   <= '0;
            line_fields_q  <= '0;
          end
          TRS_OK: begin
            if (done_op_q == TOP_WRITE) begin
              line_fields_q <= done_fields_q;
            end else if (done_op_q == TOP_RELEASE) begin
              line_state_q  <= TST_VALID;
              line_agent_q  <= '0;
              line_fields_q <= done_fields_q;
            end
          end
          default: begin
          end
        endcase
      end

      if (on_way) begin
        unique case (done_status)
          TRS_ALLOCATED: begin
            way_live_q  <= 1'b1;
            way_tag_q   <= done_tag;
            way_bound_q <= (done_agent_q.kind != AGK_NONE);
            way_agent_q <= done_agent_q;
          end
          TRS_ACQUIRED: begin
            way_bound_q <= (done_agent_q.kind != AGK_NONE);
            way_agent_q <= done_agent_q;
          end
          TRS_FREED: begin
            way_live_q  <= 1'b0;
            way_bound_q <= 1'b0;
          end
          TRS_OK: begin
            if (done_op_q == TOP_RELEASE) way_bound_q <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      p_line_order : assert (!on_line || line_ok);
      p_way_binding : assert (!on_way || way_ok);
      c_replay : cover (dut.replay_event);
      c_bypass_hit : cover (on_line && line_present_q && dut.t4_bypass);
      c_line_after_replay : cover (on_line && line_present_q && done_replayed_q);
      c_set_full : cover (on_way && (done_status == TRS_SET_FULL));
    end
  end

endmodule
