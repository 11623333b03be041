// =============================================================================
// tb_tag_bank_check.sv : tag bank line order and way binding checker
// =============================================================================

// Bound into every tag bank. Operations complete in stage 5 in their order per
// set. A model of every line and way, built from the completed operations
// alone, gives the response each operation must receive.
module tb_tag_bank_check
  import tsy_pkg::*;
  import tsy_tag_pkg::*;
#(
    parameter int unsigned                SET_IDX_W     = 8,
    parameter int unsigned                WAY_IDX_W     = 4,
    parameter int unsigned                LINE_TAG_W    = 35,
    parameter int unsigned                FIELDS_W      = 27,
    parameter bit                         ALLOC_PENDING = 1'b1,
    parameter logic        [FIELDS_W-1:0] ALLOC_FIELDS  = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in stage 4, which completes a cycle later
    input tsy_tag_op_e                stage4_op_i,
    input tsy_agent_t                 stage4_agent_i,
    input logic        [FIELDS_W-1:0] stage4_fields_i,
    input logic                       stage4_free_i,

    // Completion in stage 5
    input logic                              done_i,
    input logic            [ SET_IDX_W-1:0] done_set_i,
    input logic            [LINE_TAG_W-1:0] done_tag_i,
    input tsy_tag_status_e                   done_status_i,
    input logic            [ WAY_IDX_W-1:0] done_way_i,
    input tsy_tag_state_e                    done_state_i,
    input tsy_agent_t                        done_agent_i,
    input logic            [  FIELDS_W-1:0] done_fields_i,
    input logic            [LINE_TAG_W-1:0] done_rsp_tag_i
);

  typedef logic [SET_IDX_W+LINE_TAG_W-1:0] line_key_t;
  typedef logic [SET_IDX_W+WAY_IDX_W-1:0] way_key_t;

  typedef struct {
    logic [WAY_IDX_W-1:0] way;
    tsy_tag_state_e       state;
    tsy_agent_t           agent;
    logic [FIELDS_W-1:0]  fields;
  } line_t;

  typedef struct {
    logic [LINE_TAG_W-1:0] tag;
    logic                  bound;
    tsy_agent_t            agent;
  } way_t;

  // ===========================================================================
  // Model
  // ===========================================================================

  line_t                     lines    [line_key_t];
  way_t                      ways     [ way_key_t];
  bit                        poisoned [logic [SET_IDX_W-1:0]];

  tsy_tag_op_e               done_op_q;
  tsy_agent_t                done_op_agent_q;
  logic       [FIELDS_W-1:0] done_op_fields_q;
  logic                      done_op_free_q;

  // Verdicts of the completion in the previous cycle
  logic                      checked_q;
  logic                      line_ok_q;
  logic                      way_ok_q;
  string                     detail_q;
  string                     detail_shown_q;

  function automatic bit expect_line(line_key_t key, output string detail);
    bit    present;
    bit    bound_match;
    bit    shows;
    bit    ok;
    line_t line;
    present     = lines.exists(key);
    line        = '{way: '0, state: TST_INVALID, agent: '0, fields: '0};
    if (present) line = lines[key];
    bound_match = present && (line.agent.kind != AGK_NONE) && (line.agent == done_op_agent_q);
    shows       = 1'b0;
    ok          = 1'b1;
    unique case (done_op_q)
      TOP_LOOKUP: begin
        ok    = (done_status_i == (present ? TRS_OK : TRS_MISS));
        shows = present;
      end
      TOP_ACQUIRE: begin
        if (present && (line.agent.kind != AGK_NONE)) begin
          ok    = (done_status_i == TRS_BUSY);
          shows = 1'b1;
        end else if (present) begin
          ok = (done_status_i == TRS_ACQUIRED) && (done_way_i == line.way)
             && (done_state_i == line.state) && (done_agent_i == done_op_agent_q)
             && (done_fields_i == line.fields);
        end else begin
          ok = (done_status_i == TRS_SET_FULL) || (done_status_i == TRS_SET_BUSY)
             || ((done_status_i == TRS_ALLOCATED)
                 && (done_state_i == (ALLOC_PENDING ? TST_PENDING : TST_VALID))
                 && (done_agent_i == done_op_agent_q) && (done_fields_i == ALLOC_FIELDS));
        end
      end
      TOP_WRITE: begin
        if (bound_match) begin
          ok = (done_status_i == TRS_OK) && (done_way_i == line.way)
             && (done_state_i == line.state) && (done_agent_i == line.agent)
             && (done_fields_i == done_op_fields_q);
        end else begin
          ok    = (done_status_i == TRS_NOT_BOUND);
          shows = present;
        end
      end
      default: begin
        if (bound_match && done_op_free_q) begin
          ok = (done_status_i == TRS_FREED) && (done_way_i == line.way)
             && (done_state_i == TST_INVALID);
        end else if (bound_match) begin
          ok = (done_status_i == TRS_OK) && (done_way_i == line.way)
             && (done_state_i == TST_VALID) && (done_agent_i.kind == AGK_NONE)
             && (done_fields_i == done_op_fields_q);
        end else begin
          ok    = (done_status_i == TRS_NOT_BOUND);
          shows = present;
        end
      end
    endcase
    if (shows) begin
      ok = ok && (done_way_i == line.way) && (done_state_i == line.state)
         && (done_agent_i == line.agent) && (done_fields_i == line.fields);
    end
    detail = $sformatf(
        "op %s status %s way %0d state %s; model %s way %0d state %s agent %h fields %h",
        done_op_q.name(),
        done_status_i.name(),
        done_way_i,
        done_state_i.name(),
        present ? "present" : "absent",
        line.way,
        line.state.name(),
        line.agent,
        line.fields
    );
    return ok;
  endfunction

  function automatic bit expect_way(way_key_t key);
    bit   live;
    way_t way;
    live = ways.exists(key);
    way  = '{tag: '0, bound: 1'b0, agent: '0};
    if (live) way = ways[key];
    unique case (done_status_i)
      TRS_ALLOCATED: return !live;
      TRS_ACQUIRED: return live && !way.bound && (way.tag == done_tag_i);
      TRS_BUSY: return live && way.bound && (done_agent_i == way.agent);
      TRS_SET_FULL: return live && !way.bound && (done_rsp_tag_i == way.tag);
      TRS_OK, TRS_FREED: begin
        if (done_op_q != TOP_LOOKUP) begin
          return live && way.bound && (way.agent == done_op_agent_q) && (way.tag == done_tag_i);
        end
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines.delete();
      ways.delete();
      poisoned.delete();
      checked_q <= 1'b0;
      line_ok_q <= 1'b1;
      way_ok_q  <= 1'b1;
    end else begin
      done_op_q        <= stage4_op_i;
      done_op_agent_q  <= stage4_agent_i;
      done_op_fields_q <= stage4_fields_i;
      done_op_free_q   <= stage4_free_i;
      checked_q        <= 1'b0;

      // The action block runs after this edge, so it reports the copy a cycle older
      detail_shown_q   <= detail_q;

      if (done_i && (done_status_i == TRS_POISON)) begin
        // A fenced set answers poison from then on, and its lines are not followed
        poisoned[done_set_i] = 1'b1;
      end else if (done_i && !poisoned.exists(done_set_i)) begin
        line_key_t line_key;
        way_key_t  way_key;
        string     detail;
        line_key  = {done_set_i, done_tag_i};
        way_key   = {done_set_i, done_way_i};
        checked_q <= 1'b1;
        line_ok_q <= expect_line(line_key, detail);
        way_ok_q  <= expect_way(way_key);
        detail_q  <= $sformatf("set %0d tag %h: %s", done_set_i, done_tag_i, detail);

        unique case (done_status_i)
          TRS_ALLOCATED: begin
            lines[line_key] = '{
                way: done_way_i,
                state: ALLOC_PENDING ? TST_PENDING : TST_VALID,
                agent: done_op_agent_q,
                fields: ALLOC_FIELDS
            };
            ways[way_key] = '{
                tag: done_tag_i,
                bound: (done_op_agent_q.kind != AGK_NONE),
                agent: done_op_agent_q
            };
          end
          TRS_ACQUIRED: begin
            if (lines.exists(line_key)) lines[line_key].agent = done_op_agent_q;
            if (ways.exists(way_key)) begin
              ways[way_key].bound = (done_op_agent_q.kind != AGK_NONE);
              ways[way_key].agent = done_op_agent_q;
            end
          end
          TRS_FREED: begin
            lines.delete(line_key);
            ways.delete(way_key);
          end
          TRS_OK: begin
            if (done_op_q == TOP_WRITE && lines.exists(line_key)) begin
              lines[line_key].fields = done_op_fields_q;
            end else if (done_op_q == TOP_RELEASE && lines.exists(line_key)) begin
              lines[line_key].state  = TST_VALID;
              lines[line_key].agent  = '0;
              lines[line_key].fields = done_op_fields_q;
              if (ways.exists(way_key)) ways[way_key].bound = 1'b0;
            end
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

  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_q |-> line_ok_q)
  else $error("%m: response misses an earlier write to its line (%s)", detail_shown_q);

  a_way_binding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_q |-> way_ok_q)
  else $error("%m: way bound twice or released by another agent (%s)", detail_shown_q);

  a_done_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(done_i));

endmodule

bind tsy_tag_bank tb_tag_bank_check #(
    .SET_IDX_W    (SET_IDX_W),
    .WAY_IDX_W    (WAY_IDX_W),
    .LINE_TAG_W   (LINE_TAG_W),
    .FIELDS_W     (FIELDS_W),
    .ALLOC_PENDING(ALLOC_PENDING),
    .ALLOC_FIELDS (ALLOC_FIELDS)
) u_line_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stage4_op_i    (t4_op_q.op),
    .stage4_agent_i (t4_op_q.agent),
    .stage4_fields_i(t4_op_q.fields),
    .stage4_free_i  (t4_op_q.free),
    .done_i         (t5_valid_q && t5_rsp_valid_q),
    .done_set_i     (t5_set_q),
    .done_tag_i     (t5_tag_q),
    .done_status_i  (t5_rsp_q.status),
    .done_way_i     (t5_rsp_q.way),
    .done_state_i   (t5_rsp_q.state),
    .done_agent_i   (t5_rsp_q.agent),
    .done_fields_i  (t5_rsp_q.fields),
    .done_rsp_tag_i (t5_rsp_q.tag)
);
