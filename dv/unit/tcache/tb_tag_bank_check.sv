// =============================================================================
// tb_tag_bank_check.sv : tag bank line order and way binding checker
// =============================================================================

// Operations complete in stage 5 in their order per set. A copy of every way,
// built from the completed operations alone, gives the response each
// operation must receive. Simulation binds the checker into every tag bank,
// and the proof instantiates it beside a small bank (FORMAL).
module tb_tag_bank_check
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned                SETS          = 256,
    parameter  int unsigned                WAYS          = 16,
    parameter  int unsigned                LINE_TAG_W    = 35,
    parameter  int unsigned                FIELDS_W      = 27,
    parameter  bit                         ALLOC_PENDING = 1'b1,
    parameter  logic        [FIELDS_W-1:0] ALLOC_FIELDS  = '0,
    parameter  bit                         RETURN_EN     = 1'b0,
    parameter  int unsigned                TOKENS_LSB    = 2,
    parameter  int unsigned                OWNER_BIT     = 1,
    parameter  int unsigned                PENDING_BIT   = 0,
    localparam int unsigned                SET_IDX_W     = $clog2(SETS),
    localparam int unsigned                WAY_IDX_W     = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ways open to allocation, as given to the bank
    input logic [WAY_IDX_W:0] way_limit_i,

    // Operation in stage 4, which completes a cycle later
    input tsy_tag_op_e                stage4_op_i,
    input tsy_agent_t                 stage4_agent_i,
    input logic        [FIELDS_W-1:0] stage4_fields_i,
    input logic                       stage4_free_i,

    // Completion in stage 5
    input logic                             done_i,
    input logic            [ SET_IDX_W-1:0] done_set_i,
    input logic            [LINE_TAG_W-1:0] done_tag_i,
    input tsy_tag_status_e                  done_status_i,
    input logic            [ WAY_IDX_W-1:0] done_way_i,
    input tsy_tag_state_e                   done_state_i,
    input tsy_agent_t                       done_agent_i,
    input logic            [  FIELDS_W-1:0] done_fields_i,
    input logic            [LINE_TAG_W-1:0] done_rsp_tag_i,

    // Error event of the same cycle
    input logic                 err_valid_i,
    input logic                 err_uncorrected_i,
    input logic [SET_IDX_W-1:0] err_set_i
);

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct packed {
    tsy_tag_state_e        state;
    logic [LINE_TAG_W-1:0] tag;
    tsy_agent_t            agent;
    logic [FIELDS_W-1:0]   fields;
  } way_t;

  localparam way_t EMPTY = '{state: TST_INVALID, tag: '0, agent: '0, fields: '0};
  localparam tsy_tag_state_e ALLOC_STATE = ALLOC_PENDING ? TST_PENDING : TST_VALID;
  localparam int unsigned SUM_W = TOKEN_W + 1;

  way_t                      model_q          [SETS][WAYS];
  logic        [ SETS-1:0]   poisoned_q;
  logic        [WAY_IDX_W:0] limit_q;

  tsy_tag_op_e               op_q;
  tsy_agent_t                op_agent_q;
  logic        [FIELDS_W-1:0] op_fields_q;
  logic                      op_free_q;

  function automatic logic live(tsy_tag_state_e state);
    return (state == TST_PENDING) || (state == TST_VALID);
  endfunction

  function automatic logic [WAY_IDX_W-1:0] lowest(logic [WAYS-1:0] mask);
    logic [WAY_IDX_W-1:0] index;
    index = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) index = WAY_IDX_W'(w);
    end
    return index;
  endfunction

  // Ways open to allocation: 0 reads as 1, and no more than every way
  function automatic logic [WAY_IDX_W:0] clamp(logic [WAY_IDX_W:0] limit);
    if (limit == '0) return (WAY_IDX_W + 1)'(1);
    if (32'(limit) > WAYS) return (WAY_IDX_W + 1)'(WAYS);
    return limit;
  endfunction

  // ===========================================================================
  // Expected response of the completing operation
  // ===========================================================================

  way_t                    set_view   [WAYS];
  logic                    hit;
  logic    [WAY_IDX_W-1:0] hit_way;
  way_t                    hit_entry;
  logic                    bound;
  logic                    bound_match;
  logic    [     WAYS-1:0] free_mask;
  logic    [     WAYS-1:0] evict_mask;
  logic    [     WAYS-1:0] below_limit;
  logic    [  WAY_IDX_W:0] live_count;
  logic    [    SUM_W-1:0] return_sum;
  logic                    poisoned;
  logic                    checked;
  logic                    ok;
  logic                    write;
  logic    [WAY_IDX_W-1:0] write_way;
  way_t                    write_entry;

  always_comb begin
    hit        = 1'b0;
    hit_way    = '0;
    live_count = '0;
    for (int w = 0; w < WAYS; w++) begin
      set_view[w]    = model_q[done_set_i][w];
      free_mask[w]   = !live(set_view[w].state);
      evict_mask[w]  = (set_view[w].state == TST_VALID) && (set_view[w].agent.kind == AGK_NONE);
      below_limit[w] = (32'(w) < 32'(limit_q));
      live_count     = live_count + (WAY_IDX_W + 1)'(live(set_view[w].state));
      if (live(set_view[w].state) && (set_view[w].tag == done_tag_i)) begin
        hit     = 1'b1;
        hit_way = WAY_IDX_W'(w);
      end
    end
    hit_entry   = set_view[hit_way];
    bound       = hit && (hit_entry.agent.kind != AGK_NONE);
    bound_match = bound && (hit_entry.agent == op_agent_q);
    return_sum  = SUM_W'(hit_entry.fields[TOKENS_LSB+:TOKEN_W])
                + SUM_W'(op_fields_q[TOKENS_LSB+:TOKEN_W]);
  end

  // The response shows the line's way as it now stands
  function automatic logic shows(way_t entry, logic [WAY_IDX_W-1:0] way);
    return (done_way_i == way) && (done_state_i == entry.state) && (done_agent_i == entry.agent)
        && (done_fields_i == entry.fields);
  endfunction

  // A named victim is a valid way of the mask with no agent, with its line
  function automatic logic names_victim(logic [WAYS-1:0] mask);
    return mask[done_way_i] && (done_rsp_tag_i == set_view[done_way_i].tag)
        && shows(set_view[done_way_i], done_way_i);
  endfunction

  always_comb begin
    way_t allocated;
    way_t updated;

    poisoned  = poisoned_q[done_set_i];
    checked   = done_i && !poisoned && (done_status_i != TRS_POISON);
    ok        = 1'b1;
    write     = 1'b0;
    write_way = hit_way;

    allocated = '{state: ALLOC_STATE, tag: done_tag_i, agent: op_agent_q, fields: ALLOC_FIELDS};
    updated   = hit_entry;

    unique case (op_q)
      TOP_LOOKUP: begin
        ok = hit ? ((done_status_i == TRS_OK) && shows(hit_entry, hit_way))
                 : (done_status_i == TRS_MISS);
      end

      TOP_ACQUIRE, TOP_FILL: begin
        if (bound) begin
          ok = (done_status_i == TRS_BUSY) && shows(hit_entry, hit_way);
        end else if (hit) begin
          updated.agent = op_agent_q;
          ok    = (done_status_i == TRS_ACQUIRED) && shows(updated, hit_way);
          write = 1'b1;
        end else if ((op_q == TOP_ACQUIRE) && ((free_mask & below_limit) != '0)) begin
          // The lowest free way below the limit
          write_way = lowest(free_mask & below_limit);
          ok    = (done_status_i == TRS_ALLOCATED) && shows(allocated, write_way);
          write = 1'b1;
        end else if ((op_q == TOP_ACQUIRE) && ((evict_mask & below_limit) != '0)) begin
          ok = (done_status_i == TRS_SET_FULL) && names_victim(evict_mask & below_limit);
        end else if (op_q == TOP_ACQUIRE) begin
          ok = (done_status_i == TRS_SET_BUSY);
        end else if (free_mask != '0) begin
          // A fill takes the lowest free way of the set, above the limit too,
          // and names a victim once the set holds as many lines as the limit
          write_way = lowest(free_mask);
          write     = 1'b1;
          if ((32'(live_count) >= 32'(limit_q)) && (evict_mask != '0)) begin
            ok = (done_status_i == TRS_ALLOC_VICTIM) && names_victim(evict_mask);
          end else if (32'(live_count) >= 32'(limit_q)) begin
            ok = (done_status_i == TRS_ALLOC_OVER) && shows(allocated, write_way);
          end else begin
            ok = (done_status_i == TRS_ALLOCATED) && shows(allocated, write_way);
          end
        end else if (evict_mask != '0) begin
          ok = (done_status_i == TRS_SET_FULL) && names_victim(evict_mask);
        end else begin
          ok = (done_status_i == TRS_SET_BUSY);
        end
        if (write && !hit) updated = allocated;
      end

      TOP_WRITE: begin
        if (bound_match) begin
          updated.fields = op_fields_q;
          ok    = (done_status_i == TRS_OK) && shows(updated, hit_way);
          write = 1'b1;
        end else begin
          ok = (done_status_i == TRS_NOT_BOUND) && (!hit || shows(hit_entry, hit_way));
        end
      end

      TOP_RELEASE: begin
        if (bound_match && op_free_q) begin
          updated = EMPTY;
          ok = (done_status_i == TRS_FREED) && (done_way_i == hit_way)
             && (done_state_i == TST_INVALID);
          write = 1'b1;
        end else if (bound_match) begin
          updated.state  = TST_VALID;
          updated.agent  = '0;
          updated.fields = op_fields_q;
          ok    = (done_status_i == TRS_OK) && shows(updated, hit_way);
          write = 1'b1;
        end else begin
          ok = (done_status_i == TRS_NOT_BOUND) && (!hit || shows(hit_entry, hit_way));
        end
      end

      TOP_RETURN: begin
        if (!RETURN_EN) begin
          ok = (done_status_i == TRS_NOT_BOUND) && (!hit || shows(hit_entry, hit_way));
        end else if (!hit) begin
          ok = (done_status_i == TRS_MISS);
        end else if (bound) begin
          ok = (done_status_i == TRS_BUSY) && shows(hit_entry, hit_way);
        end else if (return_sum > SUM_W'(NUM_TOKENS)) begin
          ok = (done_status_i == TRS_NOT_BOUND) && shows(hit_entry, hit_way);
        end else if ((return_sum == SUM_W'(NUM_TOKENS)) && !hit_entry.fields[PENDING_BIT]) begin
          updated = EMPTY;
          ok = (done_status_i == TRS_FREED) && (done_way_i == hit_way)
             && (done_state_i == TST_INVALID);
          write = 1'b1;
        end else begin
          updated.fields[TOKENS_LSB+:TOKEN_W] = TOKEN_W'(return_sum);
          updated.fields[OWNER_BIT] = hit_entry.fields[OWNER_BIT] || op_fields_q[OWNER_BIT];
          ok    = (done_status_i == TRS_OK) && shows(updated, hit_way);
          write = 1'b1;
        end
      end

      default: begin
        ok = 1'b0;
      end
    endcase

    write_entry = updated;
  end

  // ===========================================================================
  // Model update
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    op_q        <= stage4_op_i;
    op_agent_q  <= stage4_agent_i;
    op_fields_q <= stage4_fields_i;
    op_free_q   <= stage4_free_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          model_q[s][w] <= EMPTY;
        end
      end
      poisoned_q <= '0;
      limit_q    <= (WAY_IDX_W + 1)'(WAYS);
    end else begin
      limit_q <= clamp(way_limit_i);
      // A fenced set answers poison from then on, and its lines are not followed
      if (done_i && (done_status_i == TRS_POISON)) begin
        poisoned_q[done_set_i] <= 1'b1;
      end
      if (checked && write) begin
        model_q[done_set_i][write_way] <= write_entry;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Poison only from an uncorrectable error reported in that set, and for good
  logic poison_ok;
  logic fence_kept;

  assign poison_ok  = !done_i || (done_status_i != TRS_POISON) || poisoned
                    || (err_valid_i && err_uncorrected_i && (err_set_i == done_set_i));
  assign fence_kept = !done_i || !poisoned || (done_status_i == TRS_POISON);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_line_order : assert (!checked || ok);
      p_poison_reported : assert (poison_ok);
      p_fence_kept : assert (fence_kept);
    end
  end
`else
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_line_order :
      assert (!checked || ok)
      else
        $error(
            "%m: response differs from the completed operations (set %0d tag %h op %s: %s way %0d state %s agent %h fields %h victim %h; model %s way %0d state %s agent %h fields %h, %0d live, limit %0d)",
            done_set_i,
            done_tag_i,
            op_q.name(),
            done_status_i.name(),
            done_way_i,
            done_state_i.name(),
            done_agent_i,
            done_fields_i,
            done_rsp_tag_i,
            hit ? "present" : "absent",
            hit_way,
            hit_entry.state.name(),
            hit_entry.agent,
            hit_entry.fields,
            live_count,
            limit_q
        );
      a_poison_reported :
      assert (poison_ok)
      else $error("%m: poison in set %0d without an uncorrectable error", done_set_i);
      a_fence_kept :
      assert (fence_kept)
      else $error("%m: set %0d answered %s after it was fenced", done_set_i, done_status_i.name());
    end
  end

  a_done_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(done_i));
`endif

endmodule

`ifndef FORMAL
bind tsy_tag_bank tb_tag_bank_check #(
    .SETS         (SETS),
    .WAYS         (WAYS),
    .LINE_TAG_W   (LINE_TAG_W),
    .FIELDS_W     (FIELDS_W),
    .ALLOC_PENDING(ALLOC_PENDING),
    .ALLOC_FIELDS (ALLOC_FIELDS),
    .RETURN_EN    (RETURN_EN),
    .TOKENS_LSB   (TOKENS_LSB),
    .OWNER_BIT    (OWNER_BIT),
    .PENDING_BIT  (PENDING_BIT)
) u_line_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .way_limit_i      (way_limit_i),
    .stage4_op_i      (t4_op_q.op),
    .stage4_agent_i   (t4_op_q.agent),
    .stage4_fields_i  (t4_op_q.fields),
    .stage4_free_i    (t4_op_q.free),
    .done_i           (t5_valid_q && t5_rsp_valid_q),
    .done_set_i       (t5_set_q),
    .done_tag_i       (t5_tag_q),
    .done_status_i    (t5_rsp_q.status),
    .done_way_i       (t5_rsp_q.way),
    .done_state_i     (t5_rsp_q.state),
    .done_agent_i     (t5_rsp_q.agent),
    .done_fields_i    (t5_rsp_q.fields),
    .done_rsp_tag_i   (t5_rsp_q.tag),
    .err_valid_i      (err_valid_o),
    .err_uncorrected_i(err_uncorrected_o),
    .err_set_i        (err_set_o)
);
`endif
