// =============================================================================
// tsy_tag_bank_action.sv : tag bank operation decision and set update
// =============================================================================

`include "tsy_assert.svh"

module tsy_tag_bank_action
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter  int unsigned                WAYS          = 16,
    parameter  int unsigned                LINE_TAG_W    = 35,
    parameter  int unsigned                FIELDS_W      = 27,
    parameter  bit                         ALLOC_PENDING = 1'b1,
    parameter  logic        [FIELDS_W-1:0] ALLOC_FIELDS  = '0,
    parameter  bit                         RETURN_EN     = 1'b0,
    parameter  int unsigned                TOKENS_LSB    = 2,
    parameter  int unsigned                OWNER_BIT     = 1,
    parameter  int unsigned                PENDING_BIT   = 0,
    parameter  int unsigned                EVICT_BASE    = 0,
    parameter  int unsigned                EVICT_COUNT   = 0,
    parameter  type                        op_t          = logic,
    parameter  type                        entry_t       = logic,
    parameter  type                        set_t         = logic,
    parameter  type                        rsp_t         = logic,
    localparam int unsigned                WAY_IDX_W     = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in stage 4 and its selected state
    input logic                   valid_i,
    input op_t                    op_i,
    input set_t                   view_i,
    input logic                   hit_any_i,
    input logic   [WAY_IDX_W-1:0] hit_way_i,
    input entry_t                 hit_entry_i,
    input logic   [     WAYS-1:0] free_i,
    input logic   [     WAYS-1:0] evict_i,
    input logic   [     WAYS-1:0] free_all_i,
    input logic   [     WAYS-1:0] evict_all_i,
    input logic   [          2:0] at_limit_i,
    input logic   [          1:0] over_far_i,
    input logic                   fenced_i,
    input logic   [     WAYS-1:0] corr_i,
    input logic   [     WAYS-1:0] unc_i,
    input logic   [     WAYS-1:0] limit_mask_i,

    // Set write in stage 5, bypassed when bypass_i is high
    input logic                    bypass_i,
    input logic                    write_whole_i,
    input logic                    write_fence_i,
    input logic   [ WAY_IDX_W-1:0] write_way_i,
    input entry_t                  write_entry_i,
    input set_t                    write_data_i,
    input logic   [LINE_TAG_W-1:0] write_tag_i,

    // Round-robin victim pointer
    input  logic [WAY_IDX_W-1:0] victim_pointer_i,
    output logic [WAY_IDX_W-1:0] victim_pointer_o,

    // Replay of the set after a corrected error
    output logic replay_o,

    // To the stage 5 registers
    output logic                    write_o,
    output logic                    whole_o,
    output logic                    fence_o,
    output logic   [      WAYS-1:0] wmask_o,
    output logic   [ WAY_IDX_W-1:0] way_o,
    output entry_t                  entry_o,
    output set_t                    data_o,
    output logic                    post_o,
    output logic   [LINE_TAG_W-1:0] post_tag_o,
    output logic                    rsp_valid_o,
    output rsp_t                    rsp_o,
    output logic                    err_o,
    output logic                    err_uncorrected_o,
    output logic   [ WAY_IDX_W-1:0] err_way_o
);

  // ===========================================================================
  // Constants and way helpers
  // ===========================================================================

  localparam entry_t FENCE_ENTRY = '{tag: '0, state: TST_FENCED, agent: '0, fields: '0};

  function automatic logic [WAY_IDX_W-1:0] lowest(logic [WAYS-1:0] mask);
    logic [WAY_IDX_W-1:0] index;
    index = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        index = WAY_IDX_W'(w);
      end
    end
    return index;
  endfunction

  function automatic logic evicting(tsy_agent_t agent);
    return (EVICT_COUNT != 0) && (agent.kind == AGK_PORT) && (32'(agent.index) >= EVICT_BASE)
           && (32'(agent.index) < EVICT_BASE + EVICT_COUNT);
  endfunction

  // ===========================================================================
  // Action
  // ===========================================================================

  logic                   same_line;
  set_t                   view;
  logic                   hit;
  logic   [WAY_IDX_W-1:0] hit_way;
  entry_t                 hit_entry;
  logic   [     WAYS-1:0] free_mask;
  logic   [     WAYS-1:0] evict_mask;
  logic   [     WAYS-1:0] free_all_mask;
  logic   [     WAYS-1:0] evict_all_mask;
  logic   [     WAYS-1:0] victim_mask;
  logic                   at_limit;
  logic                   fill;
  logic   [WAY_IDX_W-1:0] fill_way;
  logic                   fenced;
  logic   [     WAYS-1:0] corr_mask;
  logic   [     WAYS-1:0] unc_mask;
  logic   [WAY_IDX_W-1:0] free_way;
  logic   [WAY_IDX_W-1:0] victim_way;
  logic   [     WAYS-1:0] evict_upper;
  logic                   agent_match;
  logic                   over;
  logic                   over_far;

  assign same_line = (write_tag_i == op_i.tag);

  // The requester port goes to stage 5 beside this module
  logic unused_port;

  assign unused_port = ^op_i.port;

  // Patch the selected state with the write now in stage 5
  always_comb begin
    view           = view_i;
    hit            = hit_any_i;
    hit_way        = hit_way_i;
    hit_entry      = hit_entry_i;
    free_mask      = free_i;
    evict_mask     = evict_i;
    free_all_mask  = free_all_i;
    evict_all_mask = evict_all_i;
    at_limit       = at_limit_i[1];
    over           = at_limit_i[0];
    over_far       = over_far_i[1];
    fenced         = fenced_i;
    corr_mask      = corr_i;
    unc_mask       = unc_i;
    if (bypass_i && write_whole_i) begin
      view      = write_data_i;
      fenced    = fenced_i || write_fence_i;
      corr_mask = '0;
      unc_mask  = '0;
    end else if (bypass_i) begin
      view[write_way_i] = write_entry_i;
      free_mask[write_way_i] = (write_entry_i.state == TST_INVALID) && limit_mask_i[write_way_i];
      evict_mask[write_way_i] = (write_entry_i.state == TST_VALID) && (write_entry_i.agent.kind == AGK_NONE)
                             && limit_mask_i[write_way_i];
      free_all_mask[write_way_i] = (write_entry_i.state == TST_INVALID);
      evict_all_mask[write_way_i] = (write_entry_i.state == TST_VALID)
                                 && (write_entry_i.agent.kind == AGK_NONE);
      if (tag_live(write_entry_i.state) && !tag_live(view_i[write_way_i].state)) begin
        at_limit = at_limit_i[2];
        over     = at_limit_i[1];
        over_far = at_limit_i[0];
      end else if (!tag_live(write_entry_i.state) && tag_live(view_i[write_way_i].state)) begin
        at_limit = at_limit_i[0];
        over     = over_far_i[1];
        over_far = over_far_i[0];
      end
      corr_mask[write_way_i] = 1'b0;
      unc_mask[write_way_i]  = 1'b0;
      if (same_line && tag_live(write_entry_i.state)) begin
        hit       = 1'b1;
        hit_way   = write_way_i;
        hit_entry = write_entry_i;
      end else if (hit_way_i == write_way_i) begin
        hit = 1'b0;
      end
    end
  end

  // Free way: the lowest invalid one; victim: round-robin from the pointer.
  // A fill may take any way, and its victim may sit in any way.
  assign fill = (op_i.op == TOP_FILL);

  always_comb begin
    free_way    = lowest(free_mask);
    fill_way    = lowest(free_all_mask);
    victim_mask = fill ? evict_all_mask : evict_mask;
    for (int w = 0; w < WAYS; w++) begin
      evict_upper[w] = victim_mask[w] && (32'(w) >= 32'(victim_pointer_i));
    end
    victim_way = (evict_upper != '0) ? lowest(evict_upper) : lowest(victim_mask);
  end

  // Token return sums, from the registered way and from the bypassed one
  localparam int unsigned RETURN_SUM_W = TOKEN_W + 1;

  logic                    return_bypass;
  logic [RETURN_SUM_W-1:0] return_sum_read;
  logic [RETURN_SUM_W-1:0] return_sum_bypass;
  logic [RETURN_SUM_W-1:0] return_sum;

  assign return_bypass = bypass_i && !write_whole_i && same_line && tag_live(write_entry_i.state);
  assign return_sum_read = RETURN_SUM_W'(hit_entry_i.fields[TOKENS_LSB+:TOKEN_W])
                           + RETURN_SUM_W'(op_i.fields[TOKENS_LSB+:TOKEN_W]);
  assign return_sum_bypass = RETURN_SUM_W'(write_entry_i.fields[TOKENS_LSB+:TOKEN_W])
                             + RETURN_SUM_W'(op_i.fields[TOKENS_LSB+:TOKEN_W]);
  assign return_sum = return_bypass ? return_sum_bypass : return_sum_read;

  assign agent_match = hit && (hit_entry.agent.kind != AGK_NONE) && (hit_entry.agent == op_i.agent);

  // Eviction posts. The set is over its limit after this operation, with no
  // eviction bound other than the operation's own. The line operated on is
  // never named. The victim is taken from the round-robin pointer, which a
  // post leaves alone, so the operations until the post is bound name the
  // same line, and the slots take it once.
  logic                 evict_op;
  logic [     WAYS-1:0] own_mask;
  logic [     WAYS-1:0] bound_mask;
  logic [     WAYS-1:0] post_mask;
  logic [     WAYS-1:0] post_upper;
  logic [WAY_IDX_W-1:0] post_way;
  logic                 post_over;
  logic                 post_open;

  assign evict_op = evicting(op_i.agent);

  always_comb begin
    own_mask = hit ? (WAYS'(1) << hit_way) : '0;
    for (int w = 0; w < WAYS; w++) begin
      bound_mask[w] = tag_live(view[w].state) && evicting(view[w].agent) &&
          !(own_mask[w] && agent_match);
    end
    post_mask = evict_all_mask & ~own_mask;
    for (int w = 0; w < WAYS; w++) begin
      post_upper[w] = post_mask[w] && (32'(w) >= 32'(victim_pointer_i));
    end
    post_way = (post_upper != '0) ? lowest(post_upper) : lowest(post_mask);
  end

  assign post_over = ((op_i.op == TOP_RELEASE) && agent_match && op_i.free) ? over_far : over;
  assign post_open = (EVICT_COUNT != 0) && post_over && (bound_mask == '0) && (post_mask != '0);

  always_comb begin
    entry_t new_entry;
    logic   single;

    new_entry         = hit_entry;
    single            = 1'b0;
    replay_o          = 1'b0;
    victim_pointer_o  = victim_pointer_i;

    write_o           = 1'b0;
    whole_o           = 1'b0;
    fence_o           = 1'b0;
    way_o             = hit_way;
    post_o            = 1'b0;
    post_tag_o        = view[post_way].tag;
    err_o             = 1'b0;
    err_uncorrected_o = 1'b0;
    err_way_o         = '0;
    rsp_valid_o       = valid_i;

    rsp_o             = '0;
    rsp_o.id          = op_i.id;
    rsp_o.tag         = op_i.tag;
    rsp_o.set         = op_i.set;
    rsp_o.status      = TRS_POISON;

    if (!valid_i) begin
      rsp_valid_o = 1'b0;
    end else if (unc_mask != '0) begin
      // Fence the set: bad ways become fenced, the rest are written corrected
      write_o           = 1'b1;
      whole_o           = 1'b1;
      fence_o           = 1'b1;
      err_o             = 1'b1;
      err_uncorrected_o = 1'b1;
      err_way_o         = lowest(unc_mask);
    end else if (fenced) begin
      rsp_o.status = TRS_POISON;
    end else if (corr_mask != '0 && !op_i.replayed) begin
      // Write the set back as bypassed and replay the lookup
      write_o     = 1'b1;
      whole_o     = 1'b1;
      err_o       = 1'b1;
      err_way_o   = lowest(corr_mask);
      rsp_valid_o = 1'b0;
      replay_o    = 1'b1;
    end else begin
      // A replay that finds the error again meets a bit the write-back cannot
      // repair. It goes on with the corrected set, so it cannot replay for ever.
      err_o     = (corr_mask != '0);
      err_way_o = lowest(corr_mask);
      unique case (op_i.op)
        TOP_LOOKUP: begin
          rsp_o.status = hit ? TRS_OK : TRS_MISS;
        end
        TOP_ACQUIRE: begin
          // An eviction whose victim was bound or has left is given the
          // set's next victim while the set is still over its limit. It is
          // named, not bound, to keep another way's write out of this stage.
          if (evict_op && !(hit && (hit_entry.agent.kind == AGK_NONE))) begin
            if (post_open) begin
              rsp_o.status = TRS_SET_FULL;
              rsp_o.tag    = view[post_way].tag;
            end else begin
              rsp_o.status = hit ? TRS_BUSY : TRS_MISS;
            end
          end else if (hit && (hit_entry.agent.kind != AGK_NONE)) begin
            rsp_o.status = TRS_BUSY;
          end else if (hit) begin
            rsp_o.status    = TRS_ACQUIRED;
            new_entry.agent = op_i.agent;
            single          = 1'b1;
          end else if (free_mask != '0) begin
            rsp_o.status     = TRS_ALLOCATED;
            new_entry.tag    = op_i.tag;
            new_entry.state  = ALLOC_PENDING ? TST_PENDING : TST_VALID;
            new_entry.agent  = op_i.agent;
            new_entry.fields = ALLOC_FIELDS;
            way_o            = free_way;
            single           = 1'b1;
          end else if (evict_mask != '0) begin
            rsp_o.status     = TRS_SET_FULL;
            rsp_o.tag        = view[victim_way].tag;
            way_o            = victim_way;
            victim_pointer_o = victim_way + 1'b1;
          end else begin
            rsp_o.status = TRS_SET_BUSY;
          end
        end
        TOP_FILL: begin
          if (hit && (hit_entry.agent.kind != AGK_NONE)) begin
            rsp_o.status = TRS_BUSY;
          end else if (hit) begin
            rsp_o.status    = TRS_ACQUIRED;
            new_entry.agent = op_i.agent;
            single          = 1'b1;
          end else if (free_all_mask != '0) begin
            rsp_o.status     = TRS_ALLOCATED;
            new_entry.tag    = op_i.tag;
            new_entry.state  = ALLOC_PENDING ? TST_PENDING : TST_VALID;
            new_entry.agent  = op_i.agent;
            new_entry.fields = ALLOC_FIELDS;
            way_o            = fill_way;
            single           = 1'b1;
            if (at_limit && (victim_mask != '0)) begin
              rsp_o.status     = TRS_ALLOC_VICTIM;
              rsp_o.tag        = view[victim_way].tag;
              victim_pointer_o = victim_way + 1'b1;
            end else if (at_limit) begin
              rsp_o.status = TRS_ALLOC_OVER;
            end
          end else if (victim_mask != '0) begin
            rsp_o.status     = TRS_SET_FULL;
            rsp_o.tag        = view[victim_way].tag;
            way_o            = victim_way;
            victim_pointer_o = victim_way + 1'b1;
          end else begin
            rsp_o.status = TRS_SET_BUSY;
          end
        end
        TOP_RETURN: begin
          if (!RETURN_EN) begin
            rsp_o.status = TRS_NOT_BOUND;
          end else if (!hit) begin
            rsp_o.status = TRS_MISS;
          end else if (hit_entry.agent.kind != AGK_NONE) begin
            rsp_o.status = TRS_BUSY;
          end else if (return_sum > RETURN_SUM_W'(NUM_TOKENS)) begin
            rsp_o.status = TRS_NOT_BOUND;
          end else if ((return_sum == RETURN_SUM_W'(NUM_TOKENS))
                       && !hit_entry.fields[PENDING_BIT]) begin
            rsp_o.status = TRS_FREED;
            new_entry    = '0;
            single       = 1'b1;
          end else begin
            rsp_o.status = TRS_OK;
            new_entry.fields[TOKENS_LSB+:TOKEN_W] = TOKEN_W'(return_sum);
            new_entry.fields[OWNER_BIT] = hit_entry.fields[OWNER_BIT] || op_i.fields[OWNER_BIT];
            single = 1'b1;
          end
        end
        TOP_WRITE: begin
          if (agent_match) begin
            rsp_o.status     = TRS_OK;
            new_entry.fields = op_i.fields;
            single           = 1'b1;
          end else begin
            rsp_o.status = TRS_NOT_BOUND;
          end
        end
        default: begin
          if (agent_match && op_i.free) begin
            rsp_o.status = TRS_FREED;
            new_entry    = '0;
            single       = 1'b1;
          end else if (agent_match) begin
            rsp_o.status     = TRS_OK;
            new_entry.state  = TST_VALID;
            new_entry.agent  = '0;
            new_entry.fields = op_i.fields;
            single           = 1'b1;
          end else begin
            rsp_o.status = TRS_NOT_BOUND;
          end
        end
      endcase

      post_o = post_open && !((op_i.op == TOP_ACQUIRE) && evict_op)
                  && (rsp_o.status != TRS_SET_FULL) && (rsp_o.status != TRS_ALLOC_VICTIM);
    end

    // Set registered for the write and the bypass
    entry_o = new_entry;
    data_o  = view;
    wmask_o = '0;
    if (fence_o) begin
      for (int w = 0; w < WAYS; w++) begin
        if (unc_mask[w]) begin
          data_o[w] = FENCE_ENTRY;
        end
      end
    end
    if (whole_o) begin
      wmask_o = '1;
    end else if (single) begin
      write_o        = 1'b1;
      data_o[way_o]  = new_entry;
      wmask_o[way_o] = 1'b1;
    end

    // Entry reported with the status
    unique case (rsp_o.status)
      TRS_OK, TRS_ACQUIRED, TRS_ALLOCATED, TRS_ALLOC_OVER, TRS_BUSY, TRS_FREED: begin
        rsp_o.way    = way_o;
        rsp_o.state  = new_entry.state;
        rsp_o.agent  = new_entry.agent;
        rsp_o.fields = new_entry.fields;
      end
      TRS_SET_FULL, TRS_ALLOC_VICTIM: begin
        // An eviction's next victim reports only its line
        rsp_o.way    = victim_way;
        rsp_o.state  = view[victim_way].state;
        rsp_o.agent  = view[victim_way].agent;
        rsp_o.fields = view[victim_way].fields;
      end
      TRS_NOT_BOUND: begin
        if (hit) begin
          rsp_o.way    = hit_way;
          rsp_o.state  = hit_entry.state;
          rsp_o.agent  = hit_entry.agent;
          rsp_o.fields = hit_entry.fields;
        end
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `TSY_COVER(
      c_evict_next_victim,
      valid_i && evict_op && (op_i.op == TOP_ACQUIRE) && post_open && !(hit && (hit_entry.agent.kind == AGK_NONE)),
      clk_i, rst_ni)

endmodule
