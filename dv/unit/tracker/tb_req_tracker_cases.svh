// =============================================================================
// tb_req_tracker_cases.svh : directed cases of the tracker testbench
// =============================================================================

  // ===========================================================================
  // Misses that broadcast
  // ===========================================================================

  task automatic test_read_miss(); /*verilator no_inline_task*/
    line_t          line = remote_line(1);
    tsy_pkt_t       pkt;
    tsy_mesh_cdat_t grant;
    tsy_tc_rsp_t    way;
    int             entry;

    send_req(3, 5, MREQ_READ_SHARED, line);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    check(pkt.hdr.opcode == OP_GETS && pkt.hdr.cls == CLS_REQ && pkt.hdr.bcast,
          "read miss broadcasts OP_GETS");
    check(pkt.hdr.addr == line && pkt.hdr.src == SOCKET, "broadcast names line and socket");

    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b1, pattern(1));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd5, "CompData to the requester");
    check(grant.state == MST_SC && !grant.dirty, "read without the owner token is granted SC");
    check(grant.data == pattern(1), "CompData carries the collected line");

    send_ack(3, 5);
    wait_done(entry);
    tc_lookup(line, way);
    check(way.status == TRS_OK && way.fields.tokens == 4'd1 && !way.fields.owner,
          "released way holds the token");
    check(way.fields.presence == 16'h0008 && !way.fields.resp_valid,
          "released way has the requester present");
  endtask

  task automatic test_write_miss(); /*verilator no_inline_task*/
    line_t          line = remote_line(2);
    tsy_pkt_t       pkt;
    tsy_mesh_cdat_t grant;
    tsy_tc_rsp_t    way;
    int             entry;

    send_req(2, 9, MREQ_READ_UNIQUE, line);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    check(pkt.hdr.opcode == OP_GETM && pkt.hdr.addr == line, "unique miss broadcasts OP_GETM");

    send_tokens(entry, line, 3, 1'b0, 1'b0, 1'b0, '0);
    send_tokens(entry, line, 4, 1'b1, 1'b1, 1'b1, pattern(2));
    repeat (20) @(posedge clk);
    check(data_q.size() == 0, "no grant before all eight tokens");
    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b0, '0);

    wait_data(grant);
    check(grant.cluster == 4'd2 && grant.txn == 8'd9, "unique CompData to the requester");
    check(grant.state == MST_UD && grant.dirty, "dirty unique grant is UD");
    check(grant.data == pattern(2), "unique CompData carries the owner's line");

    send_ack(2, 9);
    wait_done(entry);
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd8 && way.fields.owner && way.fields.dirty,
          "unique release holds all tokens");
    check(way.fields.presence == 16'h0004 && way.fields.resp_valid
          && way.fields.responsible == 4'd2, "unique requester holds the responsibility");
  endtask

  // ===========================================================================
  // Requests served by local copies
  // ===========================================================================

  task automatic test_local_hit(); /*verilator no_inline_task*/
    line_t             line = remote_line(3);
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;

    tc_preset(line, fields(3, 1'b1, 1'b0, 16'h0002, 1, 1'b1));
    send_req(4, 7, MREQ_READ_SHARED, line);
    wait_snoop(request);
    check(request.opcode == MSNP_SHARED && request.presence == 16'h0002 && request.addr == line,
          "local hit snoops the responsible cluster");
    repeat (SNOOP_DELAY) @(posedge clk);
    send_snoop_done(request, 1'b1, 1'b0, pattern(3));

    wait_data(grant);
    check(grant.cluster == 4'd4 && grant.state == MST_SC, "local hit grants SC");
    check(grant.data == pattern(3), "local hit forwards the snooped line");
    check(bcast_q.size() == 0, "local hit sends no broadcast");

    send_ack(4, 7);
    wait_done(int'(request.id));
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd3 && way.fields.owner, "local hit keeps the tokens");
    check(way.fields.presence == 16'h0012 && way.fields.resp_valid
          && way.fields.responsible == 4'd1, "local hit adds the requester as a sharer");
  endtask

  task automatic test_chain(); /*verilator no_inline_task*/
    line_t             line = remote_line(4);
    tsy_pkt_t          pkt;
    tsy_mesh_cdat_t    grant;
    tsy_mesh_snp_req_t request;
    tsy_tc_rsp_t       way;
    int                entry;

    send_req(5, 1, MREQ_READ_SHARED, line);
    send_req(6, 2, MREQ_READ_SHARED, line);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    repeat (50) @(posedge clk);
    check(bcast_q.size() == 0, "second request waits without broadcasting");

    send_tokens(entry, line, 1, 1'b1, 1'b1, 1'b1, pattern(4));
    wait_data(grant);
    check(grant.cluster == 4'd5 && grant.state == MST_SO && grant.dirty,
          "owner token alone grants SO with the dirty flag");
    repeat (30) @(posedge clk);
    check(data_q.size() == 0 && snoop_q.size() == 0, "waiter holds until the first completes");

    send_ack(5, 1);
    wait_done(entry);
    wait_snoop(request);
    check(request.opcode == MSNP_SHARED && request.presence == 16'h0020,
          "waiter snoops the first requester");
    send_snoop_done(request, 1'b1, 1'b1, pattern(4));
    wait_data(grant);
    check(grant.cluster == 4'd6 && grant.txn == 8'd2 && grant.state == MST_SC,
          "waiter is served after the first");
    check(grant.data == pattern(4), "waiter gets the line from the first");

    send_ack(6, 2);
    wait_done(int'(request.id));
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd1 && way.fields.owner && way.fields.dirty,
          "chain keeps the owner token");
    check(way.fields.presence == 16'h0060 && way.fields.responsible == 4'd5,
          "both requesters present after the chain");
  endtask

  // ===========================================================================
  // Timeout and late tokens
  // ===========================================================================

  task automatic test_timeout(); /*verilator no_inline_task*/
    line_t          line = remote_line(5);
    tsy_pkt_t       first;
    tsy_pkt_t       again;
    tsy_mesh_cdat_t grant;
    int             entry;
    int             retries_before;

    req_timeout    = 16'd60;
    retries_before = retries;
    send_req(8, 3, MREQ_READ_SHARED, line);
    wait_bcast(first);
    entry = int'(first.hdr.tag);
    wait_bcast(again);
    check(again.hdr.tag == first.hdr.tag && again.hdr.addr == line
          && again.hdr.opcode == OP_GETS, "timeout sends the request again");
    check(retries == retries_before + 1, "retry counted once");

    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b1, pattern(5));
    wait_data(grant);
    check(grant.cluster == 4'd8 && grant.data == pattern(5), "resent request completes");
    send_ack(8, 3);
    wait_done(entry);
    req_timeout = 16'd1000;
    bcast_q.delete();
    bcast_time_q.delete();
  endtask

  task automatic test_late_tokens(); /*verilator no_inline_task*/
    line_t          line = remote_line(6);
    tsy_pkt_t       pkt;
    tsy_pkt_t       home;
    tsy_mesh_cdat_t grant;
    int             entry;

    send_req(9, 4, MREQ_READ_SHARED, line);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b1, pattern(6));
    wait_data(grant);
    send_ack(9, 4);
    wait_done(entry);

    send_tokens(entry, line, 2, 1'b0, 1'b0, 1'b0, '0);
    wait_home(home);
    check(home.hdr.cls == CLS_WB && home.hdr.opcode == OP_TOKENS && home.hdr.dst == 3'd1,
          "late tokens go home on the writeback class");
    check(home.hdr.addr == line && home.hdr.tokens == 4'd2 && !home.hdr.owner,
          "late tokens keep their count");

    send_tokens(entry, line, 1, 1'b1, 1'b1, 1'b1, pattern(16));
    wait_home(home);
    check(home.hdr.owner && home.hdr.dirty && home.hdr.has_data && home.data == pattern(16),
          "late owner token goes home with its data");
  endtask

  // ===========================================================================
  // Copies leaving
  // ===========================================================================

  task automatic test_evict_last(); /*verilator no_inline_task*/
    line_t          line = remote_line(7);
    tsy_pkt_t       home;
    tsy_mesh_crsp_t answer;
    tsy_tc_rsp_t    way;

    tc_preset(line, fields(2, 1'b0, 1'b0, 16'h0080, 0, 1'b0));
    send_req(7, 11, MREQ_EVICT, line);
    wait_home(home);
    check(home.hdr.cls == CLS_WB && home.hdr.dst == 3'd1 && home.hdr.addr == line,
          "last copy sends the tokens home");
    check(home.hdr.tokens == 4'd2 && !home.hdr.owner && !home.hdr.has_data,
          "evict sends every token without data");
    wait_rsp(answer);
    check(answer.cluster == 4'd7 && answer.txn == 8'd11 && answer.opcode == MRSP_COMP,
          "evict completes");
    tc_lookup(line, way);
    check(way.status == TRS_MISS, "way freed after the last copy");
  endtask

  task automatic test_wb_responsible(); /*verilator no_inline_task*/
    line_t          line = remote_line(8);
    tsy_pkt_t       home;
    tsy_mesh_crsp_t answer;
    tsy_tc_rsp_t    way;

    tc_preset(line, fields(3, 1'b1, 1'b0, 16'h0300, 8, 1'b1));
    send_req(8, 12, MREQ_WRITE_BACK, line);
    send_write_data(8, 12, 1'b1, pattern(8));
    wait_home(home);
    check(home.hdr.tokens == 4'd1 && home.hdr.owner && home.hdr.dirty && home.hdr.has_data,
          "responsible copy sends the owner token home");
    check(home.data == pattern(8), "owner token carries the written line");
    wait_rsp(answer);
    check(answer.cluster == 4'd8 && answer.txn == 8'd12 && answer.opcode == MRSP_COMP,
          "write-back completes");
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd2 && !way.fields.owner && !way.fields.resp_valid,
          "other tokens stay without the owner");
    check(way.fields.presence == 16'h0200, "remaining copy still present");
  endtask

  // ===========================================================================
  // Hand-over, clean unique and throughput
  // ===========================================================================

  task automatic test_wb_handoff(); /*verilator no_inline_task*/
    line_t             line = remote_line(9);
    tsy_mesh_snp_req_t request;
    tsy_mesh_crsp_t    answer;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;

    tc_preset(line, fields(8, 1'b1, 1'b0, 16'h0006, 1, 1'b1));
    send_req(3, 20, MREQ_READ_UNIQUE, line);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0006,
          "unique hit invalidates the other copies");

    // The responsible copy writes back while the snoop is out
    send_req(1, 21, MREQ_WRITE_BACK, line);
    send_write_data(1, 21, 1'b1, pattern(9));
    wait_rsp(answer);
    check(answer.cluster == 4'd1 && answer.txn == 8'd21 && answer.opcode == MRSP_COMP,
          "write-back handed to the entry completes");
    check(home_q.size() == 0, "handed-over write-back sends nothing home");

    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.state == MST_UD && grant.dirty,
          "entry grants the written dirty line");
    check(grant.data == pattern(9), "entry takes the data from the write-back");

    send_ack(3, 20);
    wait_done(int'(request.id));
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd8 && way.fields.presence == 16'h0008
          && way.fields.responsible == 4'd3, "requester alone holds the line");
  endtask

  task automatic test_clean_unique(); /*verilator no_inline_task*/
    line_t             line = remote_line(10);
    tsy_mesh_snp_req_t request;
    tsy_mesh_crsp_t    answer;
    tsy_tc_rsp_t       way;

    tc_preset(line, fields(8, 1'b1, 1'b0, 16'h0030, 5, 1'b1));
    send_req(4, 30, MREQ_CLEAN_UNIQUE, line);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0020,
          "clean unique invalidates the other copy only");
    send_snoop_done(request, 1'b1, 1'b0, pattern(10));
    wait_rsp(answer);
    check(answer.cluster == 4'd4 && answer.txn == 8'd30 && answer.opcode == MRSP_COMP
          && answer.state == MST_UC, "clean unique with the copy present gets Comp UC");
    check(data_q.size() == 0, "clean unique sends no data");

    send_ack(4, 30);
    wait_done(int'(request.id));
    tc_lookup(line, way);
    check(way.fields.presence == 16'h0010 && way.fields.responsible == 4'd4,
          "clean unique requester holds the responsibility");
  endtask

  // A read unique from the responsible cluster itself, once with another
  // sharer and once alone
  task automatic test_unique_from_owner(); /*verilator no_inline_task*/
    line_t             line;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;

    line = remote_line(11);
    tc_preset(line, fields(8, 1'b1, 1'b1, 16'h0048, 3, 1'b1));
    send_req(3, 40, MREQ_READ_UNIQUE, line);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0048,
          "read unique from SO snoops the requester and the sharer");
    send_snoop_done(request, 1'b1, 1'b1, pattern(11));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd40 && grant.state == MST_UD && grant.dirty,
          "read unique from SO is granted UD");
    check(grant.data == pattern(11), "grant carries the requester's own dirty line");
    check(bcast_q.size() == 0, "read unique with all tokens sends no broadcast");
    send_ack(3, 40);
    wait_done(int'(request.id));
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd8 && way.fields.presence == 16'h0008
          && way.fields.resp_valid && way.fields.responsible == 4'd3,
          "requester alone holds the line after its read unique");

    line = remote_line(12);
    tc_preset(line, fields(8, 1'b1, 1'b0, 16'h0100, 8, 1'b1));
    send_req(8, 41, MREQ_READ_UNIQUE, line);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0100,
          "read unique from the only SO copy snoops the requester");
    send_snoop_done(request, 1'b1, 1'b0, pattern(12));
    wait_data(grant);
    check(grant.cluster == 4'd8 && grant.state == MST_UC && !grant.dirty,
          "clean line from SO is granted UC");
    check(grant.data == pattern(12), "grant carries the requester's own clean line");
    send_ack(8, 41);
    wait_done(int'(request.id));
  endtask

  // Many remote reads at once, each answered after a fixed delay. The rate is
  // taken after the first RATE_SKIP completions, once the pipeline is full.
  // The reads stay below the way limit of the reduced token cache, because
  // capacity eviction is not built.
  localparam int unsigned RATE_READS = 400;
  localparam int unsigned RATE_SKIP = 100;
  localparam int unsigned RATE_DELAY = 100;

  task automatic test_throughput(); /*verilator no_inline_task*/
    int   first_cycle;
    int   last_cycle;
    int   done_before;
    int   waited;
    real  rate;

    done_before = done_count;
    first_cycle = cycle;
    fork
      begin : steady
        while (done_count < done_before + RATE_SKIP) @(posedge clk);
        first_cycle = cycle;
      end
      begin : requests
        for (int i = 0; i < RATE_READS; i++) begin
          send_req(i % 16, (i / 16) % 256, MREQ_READ_SHARED, remote_line(64 + i));
        end
      end
      begin : answers
        for (int i = 0; i < RATE_READS; i++) begin
          tsy_pkt_t pkt;
          int       stamp;
          while (bcast_q.size() == 0) @(posedge clk);
          pkt   = bcast_q.pop_front();
          stamp = bcast_time_q.pop_front();
          while (cycle < stamp + RATE_DELAY) @(posedge clk);
          send_tokens(int'(pkt.hdr.tag), pkt.hdr.addr, 1, 1'b0, 1'b0, 1'b1, pattern(i));
        end
      end
      begin : acks
        for (int i = 0; i < RATE_READS; i++) begin
          tsy_mesh_cdat_t grant;
          while (data_q.size() == 0) @(posedge clk);
          grant = data_q.pop_front();
          check(grant.state == MST_SC, "throughput read granted SC");
          send_ack(int'(grant.cluster), int'(grant.txn));
        end
      end
    join

    waited = 0;
    while (done_count < done_before + RATE_READS && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    last_cycle = cycle;
    check(done_count == done_before + RATE_READS, "every throughput read completes");
    rate = real'(RATE_READS - RATE_SKIP) / real'(last_cycle - first_cycle);
    $display("throughput: %0d reads in %0d cycles, %0.3f a cycle", RATE_READS - RATE_SKIP,
             last_cycle - first_cycle, rate);
    check(rate >= 0.45, "at least 0.45 completed reads a cycle");
    done_q.delete();
  endtask

  // ===========================================================================
  // Persistent requests
  // ===========================================================================

  localparam int unsigned SHORT_TIMEOUT = 60;
  localparam int unsigned POLL = 32;

  // Two failed attempts make a read persistent, and it completes with the
  // tokens forwarded to it
  task automatic test_escalation(); /*verilator no_inline_task*/
    line_t          line = remote_line(13);
    tsy_pkt_t       first;
    tsy_pkt_t       again;
    pt_update_t     update;
    tsy_mesh_cdat_t grant;
    int             entry;
    int             escalations_before;

    req_timeout        = 16'(SHORT_TIMEOUT);
    escalations_before = escalations;
    send_req(2, 60, MREQ_READ_SHARED, line);
    wait_bcast(first);
    entry = int'(first.hdr.tag);
    wait_bcast(again);
    check(again.hdr.tag == first.hdr.tag && again.hdr.opcode == OP_GETS,
          "first timeout sends the request again");

    wait_update(update);
    check(!update.deactivate && update.addr == line && !update.write && update.slot == 3'd0,
          "second timeout activates a read in the lowest slot");
    check(count_line(query_q, line) == 1, "one marked check before the activate");
    repeat (4 * SHORT_TIMEOUT) @(posedge clk);
    check(bcast_q.size() == 0, "no broadcast once persistent");
    check(escalations == escalations_before + 1, "one escalation counted");

    send_tokens(entry, line, 1, 1'b1, 1'b0, 1'b1, pattern(13));
    wait_data(grant);
    check(grant.cluster == 4'd2 && grant.txn == 8'd60 && grant.state == MST_SO,
          "persistent read completes with the forwarded owner token");
    check(grant.data == pattern(13), "persistent read gets the forwarded line");
    send_ack(2, 60);
    wait_done(entry);
    wait_update(update);
    check(update.deactivate && update.slot == 3'd0, "completion deactivates the slot");
    req_timeout = 16'd1000;
    table_clear(line);
  endtask

  // A line with an active entry skips the resend, kicks the request engine
  // and waits while a marked entry remains
  task automatic test_skip_marked(); /*verilator no_inline_task*/
    line_t              line = remote_line(14);
    tsy_ptable_action_t action;
    pt_update_t         update;
    tsy_mesh_cdat_t     grant;
    int                 entry;

    req_timeout     = 16'(SHORT_TIMEOUT);
    pt_active[line] = '{1'b1, 3'd5, 3'd2, 1'b1};
    pt_marked[line] = 1'b1;
    // Every entry is free here, so the request takes entry 0
    entry = 0;
    send_req(4, 61, MREQ_READ_UNIQUE, line);
    wait_kick(action);
    check(action.addr == line && action.active && action.socket == 3'd5 && action.slot == 3'd2
          && action.write, "kick carries the active entry of the line");

    repeat (4 * POLL) @(posedge clk);
    check(update_q.size() == 0, "no activate while a marked entry remains");
    check(count_line(query_q, line) >= 3, "marked check repeated while waiting");
    check(bcast_q.size() <= 1, "no resend while the line has an active entry");
    bcast_q.delete();
    bcast_time_q.delete();

    pt_marked.delete(line);
    wait_update(update);
    check(!update.deactivate && update.write && update.addr == line,
          "unique request activates a write once nothing is marked");
    check(bcast_q.size() == 0, "no broadcast once persistent");

    send_tokens(entry, line, 8, 1'b1, 1'b1, 1'b1, pattern(14));
    wait_data(grant);
    check(grant.cluster == 4'd4 && grant.txn == 8'd61 && grant.state == MST_UD && grant.dirty,
          "persistent write completes with all eight tokens");
    send_ack(4, 61);
    wait_done(entry);
    wait_update(update);
    check(update.deactivate, "persistent write deactivates");
    req_timeout = 16'd1000;
    table_clear(line);
  endtask

  // A yield of an entry that holds the owner token with the data only in its
  // line buffer sends that token home and gives the rest back to the way. The
  // entry waits unbound until its own request is active.
  task automatic test_yield_home(); /*verilator no_inline_task*/
    line_t          line = remote_line(15);
    tsy_pkt_t       home;
    pt_update_t     update;
    tsy_mesh_cdat_t grant;
    tsy_tc_rsp_t    way;
    int             entry;
    int             polls;

    pt_active[line] = '{1'b1, 3'd5, 3'd1, 1'b1};
    entry = 0;
    send_req(6, 62, MREQ_READ_UNIQUE, line);
    wait_update(update);
    check(!update.deactivate && update.write && update.addr == line,
          "request on a line with an active entry escalates at once");
    check(bcast_q.size() <= 1, "at most the first attempt broadcasts");
    bcast_q.delete();
    bcast_time_q.delete();

    send_tokens(entry, line, 4, 1'b1, 1'b1, 1'b1, pattern(15));
    repeat (10) @(posedge clk);
    send_yield(entry, line);
    wait_home(home);
    check(home.hdr.cls == CLS_WB && home.hdr.opcode == OP_TOKENS && home.hdr.dst == 3'd1
          && home.hdr.addr == line, "yield sends the owner token home on the writeback class");
    check(home.hdr.tokens == 4'd1 && home.hdr.owner && home.hdr.dirty && home.hdr.has_data
          && home.data == pattern(15), "owner token goes home with the dirty line");
    wait_done(entry);
    tc_lookup(line, way);
    check(way.status == TRS_OK && way.fields.tokens == 4'd3 && !way.fields.owner
          && !way.fields.dirty && way.fields.presence == '0,
          "the other tokens go back to the way");

    polls = count_line(lookup_q, line);
    repeat (5 * POLL) @(posedge clk);
    check(count_line(lookup_q, line) >= polls + 3, "unbound entry polls the table");
    check(data_q.size() == 0 && done_q.size() == 0, "unbound entry does not complete");

    // The own request becomes active: the entry takes the way again
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    repeat (4 * POLL) @(posedge clk);
    send_tokens(entry, line, 5, 1'b1, 1'b1, 1'b1, pattern(16));
    wait_data(grant);
    check(grant.cluster == 4'd6 && grant.txn == 8'd62 && grant.state == MST_UD,
          "entry completes after taking the way again");
    check(grant.data == pattern(16), "entry grants the line forwarded later");
    check(bcast_q.size() == 0, "no broadcast after the yield");
    send_ack(6, 62);
    wait_done(entry);
    wait_update(update);
    check(update.deactivate, "deactivate after the yielded request completes");
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd8 && way.fields.presence == 16'h0040,
          "requester holds all tokens after the second acquire");
    table_clear(line);
  endtask

  // A yield leaves the owner token in the way while the responsible copy
  // lives. A yield that names another line is ignored.
  task automatic test_yield_keep(); /*verilator no_inline_task*/
    line_t             line = remote_line(16);
    pt_update_t        update;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;
    int                entry;

    tc_preset(line, fields(3, 1'b1, 1'b0, 16'h0002, 1, 1'b1));
    pt_active[line] = '{1'b1, 3'd5, 3'd1, 1'b1};
    entry = 0;
    send_req(2, 63, MREQ_READ_UNIQUE, line);
    wait_update(update);
    bcast_q.delete();
    bcast_time_q.delete();

    send_yield(entry, remote_line(17));
    repeat (40) @(posedge clk);
    check(done_q.size() == 0, "yield for another line is ignored");

    send_yield(entry, line);
    wait_done(entry);
    check(home_q.size() == 0, "nothing goes home while the responsible copy lives");
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd3 && way.fields.owner && way.fields.presence == 16'h0002
          && way.fields.resp_valid && way.fields.responsible == 4'd1,
          "owner token stays in the way with the responsible copy");

    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    repeat (4 * POLL) @(posedge clk);
    send_tokens(entry, line, 5, 1'b0, 1'b0, 1'b0, '0);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0002,
          "entry snoops the responsible copy after taking the way again");
    send_snoop_done(request, 1'b1, 1'b0, pattern(17));
    wait_data(grant);
    check(grant.cluster == 4'd2 && grant.state == MST_UC && grant.data == pattern(17),
          "entry completes with the snooped line");
    send_ack(2, 63);
    wait_done(entry);
    wait_update(update);
    check(update.deactivate, "deactivate after completion");
    table_clear(line);
  endtask

  // The local requests queued when a persistent read has what it needs are
  // served under its slot. A request that joins later waits its turn and
  // needs no slot of its own.
  task automatic test_chain_slot(); /*verilator no_inline_task*/
    line_t             line = remote_line(18);
    tsy_pkt_t          first;
    tsy_pkt_t          again;
    pt_update_t        update;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    int                entry;
    int                escalations_before;
    logic [15:0]       served;

    req_timeout        = 16'(SHORT_TIMEOUT);
    escalations_before = escalations;
    send_req(1, 70, MREQ_READ_SHARED, line);
    send_req(3, 71, MREQ_READ_SHARED, line);
    send_req(5, 72, MREQ_READ_SHARED, line);
    wait_bcast(first);
    entry = int'(first.hdr.tag);
    wait_bcast(again);
    wait_update(update);
    check(!update.deactivate && !update.write, "head activates a read");

    send_tokens(entry, line, 1, 1'b1, 1'b0, 1'b1, pattern(18));
    wait_data(grant);
    check(grant.cluster == 4'd1 && grant.state == MST_SO, "head granted SO");
    send_req(7, 73, MREQ_READ_SHARED, line);
    repeat (20) @(posedge clk);
    send_ack(1, 70);
    wait_done(entry);

    // The two queued requests may have joined the chain in either order
    served = '0;
    for (int waiter = 0; waiter < 2; waiter++) begin
      wait_snoop(request);
      check(request.opcode == MSNP_SHARED && request.presence == 16'h0002,
            "served waiter snoops the responsible copy");
      send_snoop_done(request, 1'b1, 1'b0, pattern(18));
      wait_data(grant);
      check((grant.cluster == 4'd3 || grant.cluster == 4'd5) && grant.state == MST_SC
            && !served[grant.cluster], "each queued request is served once");
      served[grant.cluster] = 1'b1;
      check(update_q.size() == 0, "slot held while queued requests are served");
      send_ack(int'(grant.cluster), int'(grant.txn));
      wait_done(int'(request.id));
    end
    wait_update(update);
    check(update.deactivate && update.slot == 3'd0,
          "deactivate once the last queued request is acknowledged");

    wait_snoop(request);
    send_snoop_done(request, 1'b1, 1'b0, pattern(18));
    wait_data(grant);
    check(grant.cluster == 4'd7 && grant.state == MST_SC, "later request served after the turn");
    send_ack(7, 73);
    wait_done(int'(request.id));
    repeat (2 * SHORT_TIMEOUT) @(posedge clk);
    check(update_q.size() == 0 && escalations == escalations_before + 1,
          "later request needs no slot of its own");
    check(bcast_q.size() == 0, "served requests send no broadcast");
    req_timeout = 16'd1000;
    table_clear(line);
  endtask

  // Persistent requests of different lines take the lowest free slots, and a
  // slot given back is granted again
  task automatic test_slots(); /*verilator no_inline_task*/
    line_t          line_a = remote_line(19);
    line_t          line_b = remote_line(20);
    line_t          line_c = remote_line(21);
    pt_update_t     first;
    pt_update_t     second;
    pt_update_t     update;
    tsy_mesh_cdat_t grant;
    int             slot_a;
    int             slot_b;
    int             escalations_before;

    req_timeout        = 16'(SHORT_TIMEOUT);
    escalations_before = escalations;

    // Every entry is free here: line A takes entry 0 and line B entry 1
    send_req(1, 80, MREQ_READ_SHARED, line_a);
    send_req(2, 81, MREQ_READ_SHARED, line_b);
    wait_update(first);
    wait_update(second);
    check(!first.deactivate && !second.deactivate, "both lines activate");
    check({first.addr, second.addr} == {line_a, line_b} || {first.addr, second.addr} == {line_b, line_a},
          "one activate for each line");
    slot_a = (first.addr == line_a) ? int'(first.slot) : int'(second.slot);
    slot_b = (first.addr == line_a) ? int'(second.slot) : int'(first.slot);
    check(slot_a != slot_b && slot_a < 2 && slot_b < 2, "the two lowest slots are granted");

    send_tokens(0, line_a, 1, 1'b1, 1'b0, 1'b1, pattern(19));
    wait_data(grant);
    check(grant.cluster == 4'd1, "line A completes");
    send_ack(1, 80);
    wait_done(0);
    wait_update(update);
    check(update.deactivate && int'(update.slot) == slot_a, "line A gives its slot back");

    send_req(3, 82, MREQ_READ_SHARED, line_c);
    wait_update(update);
    check(!update.deactivate && update.addr == line_c && int'(update.slot) == slot_a,
          "line C gets the slot given back, the lowest free one");
    check(escalations == escalations_before + 3, "three escalations counted");

    send_tokens(1, line_b, 1, 1'b1, 1'b0, 1'b1, pattern(20));
    wait_data(grant);
    send_ack(2, 81);
    wait_done(1);
    wait_update(update);
    check(update.deactivate && int'(update.slot) == slot_b, "line B gives its slot back");
    send_tokens(0, line_c, 1, 1'b1, 1'b0, 1'b1, pattern(21));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.data == pattern(21), "line C completes");
    send_ack(3, 82);
    wait_done(0);
    wait_update(update);
    check(update.deactivate && int'(update.slot) == slot_a, "line C gives its slot back");
    bcast_q.delete();
    bcast_time_q.delete();
    req_timeout = 16'd1000;
    table_clear(line_a);
    table_clear(line_b);
    table_clear(line_c);
  endtask

  // A yield of the owner token as the last token, with a copy still present,
  // invalidates that copy and then sends everything home
  task automatic test_yield_last(); /*verilator no_inline_task*/
    line_t             line = remote_line(22);
    pt_update_t        update;
    tsy_mesh_crsp_t    answer;
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          home;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;

    tc_preset(line, fields(1, 1'b1, 1'b0, 16'h0006, 1, 1'b1));
    pt_active[line] = '{1'b1, 3'd5, 3'd1, 1'b1};
    send_req(3, 90, MREQ_READ_UNIQUE, line);
    wait_update(update);
    bcast_q.delete();
    bcast_time_q.delete();

    // The responsible copy writes back into the collecting entry
    send_req(1, 91, MREQ_WRITE_BACK, line);
    send_write_data(1, 91, 1'b1, pattern(22));
    wait_rsp(answer);
    check(answer.cluster == 4'd1 && answer.opcode == MRSP_COMP, "write-back handed to the entry");

    send_yield(0, line);
    wait_snoop(request);
    check(request.opcode == MSNP_CLEAN_INV && request.presence == 16'h0004 && request.addr == line,
          "yield invalidates the copy left before the last token goes");
    check(home_q.size() == 0, "nothing goes home before the copy is invalid");
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(home);
    check(home.hdr.cls == CLS_WB && home.hdr.tokens == 4'd1 && home.hdr.owner && home.hdr.dirty
          && home.hdr.has_data && home.data == pattern(22),
          "last token goes home with the written line");
    wait_done(0);
    tc_lookup(line, way);
    check(way.status == TRS_MISS, "way freed after the last token left");

    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    repeat (4 * POLL) @(posedge clk);
    send_tokens(0, line, 8, 1'b1, 1'b1, 1'b1, pattern(23));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd90 && grant.state == MST_UD
          && grant.data == pattern(23), "request completes with the tokens forwarded later");
    send_ack(3, 90);
    wait_done(0);
    wait_update(update);
    check(update.deactivate, "deactivate after completion");
    table_clear(line);
  endtask

  // A write behind the own read reservation of its line leaves the way to
  // the owner and waits for the reservation to end, then escalates as a write
  task automatic test_write_behind_read(); /*verilator no_inline_task*/
    line_t             line = remote_line(24);
    pt_update_t        update;
    pt_update_t        second;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;

    pt_active[line] = '{1'b1, 3'd5, 3'd1, 1'b0};

    // The read takes entry 0, activates and is yielded
    send_req(2, 100, MREQ_READ_SHARED, line);
    wait_update(update);
    check(!update.deactivate && !update.write && update.addr == line,
          "read on a line with an active entry activates a read");
    send_yield(0, line);
    wait_done(0);

    // The write takes entry 1 and waits unbound behind the read
    send_req(1, 101, MREQ_READ_UNIQUE, line);
    repeat (4 * POLL) @(posedge clk);
    check(update_q.size() == 0 && done_q.size() == 0, "the write sends no activate of its own");
    tc_lookup(line, way);
    check(!(way.status == TRS_OK && way.agent.kind == AGK_TRACKER && way.agent.index == 8'd1),
          "the write does not bind the line ahead of the read");

    // The own read becomes active: its owner takes the way and completes
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b0};
    repeat (4 * POLL) @(posedge clk);
    tc_lookup(line, way);
    check(way.status == TRS_OK && way.agent.kind == AGK_TRACKER && way.agent.index == 8'd0,
          "owner of the read reservation holds the way");
    send_tokens(0, line, 1, 1'b1, 1'b0, 1'b1, pattern(24));
    wait_data(grant);
    check(grant.cluster == 4'd2 && grant.txn == 8'd100 && grant.state == MST_SO,
          "read completes under its own slot");
    send_ack(2, 100);
    wait_done(0);
    wait_update(second);
    check(second.deactivate && second.slot == update.slot, "read deactivates its slot");

    // The write escalates on its own once the read reservation has ended
    pt_active.delete(line);
    wait_update(update);
    check(!update.deactivate && update.write && update.addr == line,
          "write activates a write after the read");
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    repeat (4 * POLL) @(posedge clk);
    send_tokens(1, line, 7, 1'b0, 1'b0, 1'b0, '0);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0004,
          "write snoops the copy the read left");
    send_snoop_done(request, 1'b1, 1'b0, pattern(24));
    wait_data(grant);
    check(grant.cluster == 4'd1 && grant.txn == 8'd101 && grant.state == MST_UC
          && grant.data == pattern(24), "write completes with every token");
    send_ack(1, 101);
    wait_done(1);
    wait_update(update);
    check(update.deactivate, "write deactivates its slot");
    bcast_q.delete();
    bcast_time_q.delete();
    table_clear(line);
  endtask

  // Cycles until the next answer on the miss port that binds the line to
  // the entry
  task automatic wait_bound(int entry); /*verilator no_inline_task*/
    int waited = 0;
    while (!(tc_rsp_valid[TC_PORT_MISS] && int'(tc_rsp[TC_PORT_MISS].id) == entry
             && tc_rsp[TC_PORT_MISS].status inside {TRS_ACQUIRED, TRS_ALLOCATED,
                                                    TRS_ALLOC_VICTIM, TRS_ALLOC_OVER})
           && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WAIT_LIMIT, $sformatf("entry %0d binds its line", entry));
  endtask

  // Polls the way until the entry holds the line
  task automatic wait_holder(line_t line, int entry, string what); /*verilator no_inline_task*/
    tsy_tc_rsp_t way;
    int          waited = 0;
    tc_lookup(line, way);
    while (!(way.status == TRS_OK && way.agent.kind == AGK_TRACKER
             && int'(way.agent.index) == entry) && waited < WAIT_LIMIT) begin
      repeat (8) @(posedge clk);
      waited += 8;
      tc_lookup(line, way);
    end
    check(waited < WAIT_LIMIT, what);
  endtask

  // Requests queued behind a read reservation whose owner has yielded are
  // served in arrival order. The unique behind the read cannot be served
  // under it, so the read deactivates and the unique activates a write,
  // which then serves the read and the unique queued behind it.
  task automatic test_rebind_chain(); /*verilator no_inline_task*/
    line_t             line = set_line(41, 100);
    line_t             other = set_line(41, 102);
    tsy_pkt_t          first;
    tsy_pkt_t          again;
    pt_update_t        update;
    pt_update_t        second;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;
    int                reader;

    req_timeout = 16'(SHORT_TIMEOUT);

    // Cluster 0's read escalates, then yields to socket 5's write
    send_req(0, 110, MREQ_READ_SHARED, line);
    wait_bcast(first);
    reader = int'(first.hdr.tag);
    wait_bcast(again);
    wait_update(update);
    check(!update.deactivate && !update.write && update.addr == line, "read activates a read");
    pt_active[line] = '{1'b1, 3'd5, 3'd2, 1'b1};
    send_yield(reader, line);
    wait_done(reader);

    // A unique and a read queue behind the parked read, with a request of
    // another line between them
    send_req(14, 111, MREQ_READ_UNIQUE, line);
    send_req(9, 112, MREQ_READ_SHARED, other);
    send_req(3, 113, MREQ_READ_SHARED, line);
    serve_read(other, 9, 112, 25);
    repeat (4 * POLL) @(posedge clk);
    check(update_q.size() == 0, "the queued requests send no activate");
    foreach (bcast_q[i]) begin
      check(bcast_q[i].hdr.addr != line, "the queued requests send no broadcast");
    end
    tc_lookup(line, way);
    check(!(way.status == TRS_OK && way.agent.kind == AGK_TRACKER
            && (int'(way.agent.index) == reader + 1 || int'(way.agent.index) == reader + 3)),
          "the queued requests do not bind the line");

    // Socket 5 ends and the own read is active. The read is served first.
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b0};
    wait_holder(line, reader, "the read binds the line again");
    send_tokens(reader, line, 1, 1'b1, 1'b1, 1'b1, pattern(26));
    wait_data(grant);
    check(grant.cluster == 4'd0 && grant.txn == 8'd110 && grant.state == MST_SO && grant.dirty
          && grant.data == pattern(26), "first read granted SO with the dirty line");
    send_ack(0, 110);
    wait_done(reader);
    wait_update(second);
    check(second.deactivate && second.slot == update.slot,
          "the read deactivates, because the unique behind it cannot be served under it");

    // The unique activates a write, and a second unique queues behind the read
    wait_update(update);
    check(!update.deactivate && update.write && update.addr == line, "the unique activates a write");
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    send_req(4, 114, MREQ_READ_UNIQUE, line);
    wait_holder(line, reader + 1, "the unique holds the line");
    repeat (POLL) @(posedge clk);

    send_tokens(reader + 1, line, 7, 1'b0, 1'b0, 1'b0, '0);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0001,
          "first unique snoops the first reader");
    send_snoop_done(request, 1'b1, 1'b1, pattern(26));
    wait_data(grant);
    check(grant.cluster == 4'd14 && grant.txn == 8'd111 && grant.state == MST_UD
          && grant.data == pattern(26), "first unique granted UD");
    send_ack(14, 111);
    wait_done(reader + 1);

    // The read queued behind it is served under the write
    wait_snoop(request);
    check(request.opcode == MSNP_SHARED && request.presence == 16'h4000,
          "the second read snoops the unique's copy");
    send_snoop_done(request, 1'b1, 1'b1, pattern(27));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd113 && grant.state == MST_SC
          && grant.data == pattern(27), "second read granted SC after the unique");
    send_ack(3, 113);
    wait_done(reader + 3);

    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h4008,
          "second unique snoops both copies");
    send_snoop_done(request, 1'b1, 1'b1, pattern(27));
    wait_data(grant);
    check(grant.cluster == 4'd4 && grant.txn == 8'd114 && grant.state == MST_UD
          && grant.data == pattern(27), "second unique granted UD last");
    send_ack(4, 114);
    wait_done(int'(request.id));
    wait_update(second);
    check(second.deactivate && second.slot == update.slot,
          "the write deactivates after the second unique");
    check(bcast_q.size() == 0, "no request of the line broadcast after it escalated");
    tc_lookup(line, way);
    check(way.fields.tokens == 4'd8 && way.fields.owner && way.fields.dirty
          && way.fields.presence == 16'h0010 && way.fields.responsible == 4'd4,
          "the second unique holds every token");
    bcast_q.delete();
    bcast_time_q.delete();
    req_timeout = 16'd1000;
    table_clear(line);
  endtask

  // A read, a unique and a read of one line are answered in arrival order.
  // The unique cannot be served under the first read's reservation. It
  // yields to another socket as soon as it binds, and the read queued behind
  // it waits unbound until the unique's own write has served it.
  task automatic test_park_owner(); /*verilator no_inline_task*/
    line_t             line = remote_line(27);
    tsy_pkt_t          first;
    tsy_pkt_t          again;
    pt_update_t        update;
    pt_update_t        second;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_tc_rsp_t       way;
    int                head;

    req_timeout = 16'(SHORT_TIMEOUT);

    // Cluster 15's read binds, cluster 8's unique queues behind it, and the
    // read escalates
    send_req(15, 120, MREQ_READ_SHARED, line);
    wait_bcast(first);
    head = int'(first.hdr.tag);
    send_req(8, 121, MREQ_READ_UNIQUE, line);
    wait_bcast(again);
    check(again.hdr.tag == first.hdr.tag, "only the head broadcasts");
    wait_update(update);
    check(!update.deactivate && !update.write && update.addr == line, "head activates a read");

    // Cluster 10's read queues behind the unique
    send_req(10, 122, MREQ_READ_SHARED, line);
    repeat (4 * POLL) @(posedge clk);
    send_tokens(head, line, 1, 1'b1, 1'b0, 1'b1, pattern(28));
    wait_data(grant);
    check(grant.cluster == 4'd15 && grant.state == MST_SO && grant.data == pattern(28),
          "head granted SO");

    // Socket 5's write is next in the table. The unique ends the served
    // queue, so the read deactivates.
    pt_active[line] = '{1'b1, 3'd5, 3'd2, 1'b1};
    send_ack(15, 120);

    // The unique yields to socket 5 as soon as it binds
    wait_bound(head + 1);
    repeat (3) @(posedge clk);
    send_yield(head + 1, line);
    wait_done(head);
    wait_update(second);
    check(second.deactivate && second.slot == update.slot, "head deactivates its read");
    wait_done(head + 1);

    // The unique activates a write, and the read behind it asks for nothing
    wait_update(update);
    check(!update.deactivate && update.write && update.addr == line, "the unique activates a write");
    repeat (4 * POLL) @(posedge clk);
    check(update_q.size() == 0 && done_q.size() == 0, "the queued read waits unbound");

    // Socket 5 ends and the own write is active
    pt_active[line] = '{1'b1, SOCKET, update.slot, 1'b1};
    wait_holder(line, head + 1, "the unique holds the line");
    send_tokens(head + 1, line, 7, 1'b0, 1'b0, 1'b0, '0);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h8000,
          "the unique snoops the first reader");
    send_snoop_done(request, 1'b1, 1'b0, pattern(28));
    wait_data(grant);
    check(grant.cluster == 4'd8 && grant.txn == 8'd121 && grant.state == MST_UC
          && grant.data == pattern(28), "the unique granted UC second");
    send_ack(8, 121);
    wait_done(head + 1);

    // The read is served under the unique's write
    wait_snoop(request);
    check(request.opcode == MSNP_SHARED && request.presence == 16'h0100,
          "the read snoops the unique's copy");
    send_snoop_done(request, 1'b1, 1'b0, pattern(28));
    wait_data(grant);
    check(grant.cluster == 4'd10 && grant.txn == 8'd122 && grant.state == MST_SC
          && grant.data == pattern(28), "the read granted SC last");
    send_ack(10, 122);
    wait_done(head + 2);
    wait_update(second);
    check(second.deactivate && second.slot == update.slot, "the write deactivates after the read");
    check(bcast_q.size() == 0, "no broadcast after the head escalated");
    bcast_q.delete();
    bcast_time_q.delete();
    req_timeout = 16'd1000;
    table_clear(line);
  endtask

  // ===========================================================================
  // Capacity evictions
  // ===========================================================================

  // Lines of one bank and set (group 0 to 63) of the 1,024-line token cache,
  // distinct per k. The tag bits that fold into the bank stay fixed, so k
  // starts above them. All of them have socket 1 as their home.
  function automatic line_t set_line(int group, int k);
    return line_t'((k << SET_LINE_K_LSB) | (1 << 6) | (group & 63));
  endfunction

  function automatic int set_line_k(line_t line);
    return int'(line >> SET_LINE_K_LSB);
  endfunction

  function automatic int set_line_k_group(line_t line);
    return int'(line & 63);
  endfunction

  // A read that broadcasts and is served with one token and the line
  task automatic serve_read(line_t line, int cluster, int txn, int seed); /*verilator no_inline_task*/
    tsy_pkt_t       pkt;
    tsy_mesh_cdat_t grant;
    int             entry;

    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    check(pkt.hdr.opcode == OP_GETS && pkt.hdr.addr == line, "fill broadcasts OP_GETS");
    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b1, pattern(seed));
    wait_data(grant);
    check(grant.cluster == CLUSTER_W'(cluster) && grant.txn == TXN_ID_W'(txn)
          && grant.data == pattern(seed), "fill granted with its line");
    send_ack(cluster, txn);
    wait_done(entry);
  endtask

  task automatic expect_evict_snoop(line_t victim, int presence, output tsy_mesh_snp_req_t request); /*verilator no_inline_task*/
    wait_snoop(request);
    check(request.addr == victim && request.opcode == MSNP_CLEAN_INV,
          "victim's copies snooped with MSNP_CLEAN_INV");
    check(request.presence == NUM_CLUSTERS'(presence), "every present copy snooped");
    check(32'(request.id) >= TRK_ENTRIES + 16, "eviction snoop id above the copies slots");
  endtask

  task automatic test_evict_copies(); /*verilator no_inline_task*/
    line_t             victim = set_line(40, 100);
    line_t             fill = set_line(40, 101);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;

    way_limit = 1;
    tc_preset(victim, fields(5, 1'b1, 1'b1, 16'h0024, 5, 1'b1));
    send_req(3, 20, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, 16'h0024, request);
    repeat (30) @(posedge clk);
    check(bcast_q.size() == 1 && home_q.size() == 0, "fill broadcasts while the victim drains");
    tc_lookup(victim, way);
    check(way.status == TRS_OK && way.agent.kind == AGK_PORT && way.fields.tokens == 4'd5,
          "victim stays in its way, bound to the eviction, until its tokens leave");

    send_snoop_done(request, 1'b1, 1'b1, pattern(40));
    wait_home(pkt);
    check(pkt.hdr.cls == CLS_WB && pkt.hdr.opcode == OP_TOKENS && pkt.hdr.dst == 3'd1
          && pkt.hdr.addr == victim, "victim's tokens go home on CLS_WB");
    check(pkt.hdr.tokens == 4'd5 && pkt.hdr.owner && pkt.hdr.dirty && pkt.hdr.has_data
          && pkt.data == pattern(40), "every token home, with the dirty line and the owner token");

    serve_read(fill, 3, 20, 41);
    tc_lookup(victim, way);
    check(way.status == TRS_MISS, "victim's way freed");
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // Eviction under another socket's persistent write or read
  task automatic test_evict_persist(bit write); /*verilator no_inline_task*/
    line_t             victim = set_line(write ? 41 : 42, 100);
    line_t             fill = set_line(write ? 41 : 42, 101);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;

    way_limit = 1;
    pt_active[victim] = '{1'b1, 3'd5, PSLOT_W'(2), write};
    if (write) begin
      tc_preset(victim, fields(8, 1'b1, 1'b1, 16'h0010, 4, 1'b1));
    end else begin
      tc_preset(victim, fields(6, 1'b1, 1'b0, 16'h0006, 1, 1'b1));
    end
    send_req(2, 21, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, write ? 16'h0010 : 16'h0006, request);
    send_snoop_done(request, 1'b1, write, pattern(42));

    wait_peer(pkt);
    check(pkt.hdr.cls == CLS_RSP && pkt.hdr.opcode == OP_TOKENS && pkt.hdr.dst == 3'd5
          && pkt.hdr.addr == victim && pkt.hdr.tag == TAG_W'(2),
          "owner token goes to the persistent requester on CLS_RSP");
    check(pkt.hdr.owner && pkt.hdr.has_data && pkt.data == pattern(42) && pkt.hdr.dirty == write,
          "the line goes with the owner token");
    if (write) begin
      check(pkt.hdr.tokens == 4'd8, "a persistent write gets every token");
    end else begin
      check(pkt.hdr.tokens == 4'd1, "a persistent read gets the owner token only");
      wait_home(pkt);
      check(pkt.hdr.cls == CLS_WB && pkt.hdr.dst == 3'd1 && pkt.hdr.tokens == 4'd5 && !pkt.hdr.owner
            && !pkt.hdr.has_data, "the other tokens go home without the line");
    end
    if (write) begin
      check(home_q.size() == 0, "nothing goes home under a persistent write");
    end

    serve_read(fill, 2, 21, 43);
    tc_lookup(victim, way);
    check(way.status == TRS_MISS, "victim's way freed");
    table_clear(victim);
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // An eviction waiting on its snoop holds back neither its fill nor a fill
  // of another set
  task automatic test_evict_other_sets(); /*verilator no_inline_task*/
    line_t             victim = set_line(43, 100);
    line_t             fill = set_line(43, 101);
    line_t             other = set_line(44, 100);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;

    way_limit = 1;
    tc_preset(victim, fields(2, 1'b0, 1'b0, 16'h0001, 0, 1'b0));
    send_req(5, 22, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, 16'h0001, request);
    serve_read(fill, 5, 22, 45);

    send_req(6, 23, MREQ_READ_SHARED, other);
    serve_read(other, 6, 23, 44);
    check(home_q.size() == 0, "victim still held while both fills were served");

    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == victim && pkt.hdr.tokens == 4'd2 && !pkt.hdr.owner && !pkt.hdr.has_data,
          "victim without the owner token sends its tokens home without data");
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // One eviction at the way limit of the run; the victim is any of the lines
  task automatic test_evict_limit(); /*verilator no_inline_task*/
    line_t             lines[$];
    line_t             fill = set_line(45, 200);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;
    int                victims;

    for (int k = 0; k < int'(way_limit); k++) begin
      lines.push_back(set_line(45, 100 + k));
      tc_preset(lines[k], fields(2, 1'b0, 1'b0, 1 << k, 0, 1'b0));
    end
    send_req(7, 24, MREQ_READ_SHARED, fill);
    wait_snoop(request);
    check(count_line(lines, request.addr) == 1, "victim is a line of the full set");
    foreach (lines[k]) begin
      if (lines[k] == request.addr) begin
        check(request.presence == NUM_CLUSTERS'(1 << k), "victim's copy snooped");
      end
    end
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == request.addr && pkt.hdr.tokens == 4'd2, "victim's tokens go home");
    serve_read(fill, 7, 24, 46);

    victims = 0;
    foreach (lines[k]) begin
      tc_lookup(lines[k], way);
      if (way.status == TRS_MISS) victims++;
    end
    check(victims == 1, "exactly one line evicted");
  endtask

  // The victim is bound before the eviction acquires it, and the set has no
  // other line to name, so the eviction ends. The fill goes on, and its
  // release, the next operation of the set above its limit, posts the
  // victim again.
  task automatic test_evict_changed(); /*verilator no_inline_task*/
    line_t             victim = set_line(46, 100);
    line_t             fill = set_line(46, 101);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       result;

    way_limit = 1;
    tc_preset(victim, fields(3, 1'b0, 1'b0, 16'h0002, 1, 1'b0));
    @(negedge clk);
    hold_copies = 1'b1;
    send_req(8, 25, MREQ_READ_SHARED, fill);
    repeat (20) @(posedge clk);
    tc_op(TOP_ACQUIRE, victim, '0, result);
    check(result.status == TRS_ACQUIRED, "testbench binds the victim");
    @(negedge clk);
    hold_copies = 1'b0;

    repeat (200) @(posedge clk);
    check(snoop_q.size() == 0 && home_q.size() == 0, "bound victim is not evicted");
    check(bcast_q.size() == 1, "fill broadcasts without waiting for a way");

    tc_op(TOP_RELEASE, victim, fields(3, 1'b0, 1'b0, 16'h0002, 1, 1'b0), result);
    check(result.status == TRS_OK, "testbench unbinds the victim");
    serve_read(fill, 8, 25, 47);
    expect_evict_snoop(victim, 16'h0002, request);
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == victim && pkt.hdr.tokens == 4'd3 && !pkt.hdr.owner,
          "the victim is posted again at the fill's release and evicted");
    wait_idle();
    tc_lookup(victim, result);
    check(result.status == TRS_MISS, "the victim's way freed");
    tc_lookup(fill, result);
    check(result.status == TRS_OK && result.fields.tokens == 4'd1, "the fill stays");
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // The responsible copy is on its way back in a write-back when the
  // eviction snoops it, so the owner token waits for that write-back
  task automatic test_evict_owner_kept(); /*verilator no_inline_task*/
    line_t             victim = set_line(47, 100);
    line_t             fill = set_line(47, 101);
    tsy_mesh_snp_req_t request;
    tsy_mesh_crsp_t    answer;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;

    way_limit = 1;
    tc_preset(victim, fields(4, 1'b1, 1'b0, 16'h0009, 3, 1'b1));
    send_req(9, 26, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, 16'h0009, request);
    send_req(3, 27, MREQ_WRITE_BACK, victim);
    send_write_data(3, 27, 1'b1, pattern(48));
    send_snoop_done(request, 1'b0, 1'b0, '0);

    wait_home(pkt);
    check(pkt.hdr.addr == victim && pkt.hdr.tokens == 4'd4 && pkt.hdr.owner && pkt.hdr.has_data
          && pkt.hdr.dirty && pkt.data == pattern(48),
          "the write-back sends every token home with its line");
    wait_rsp(answer);
    check(answer.opcode == MRSP_COMP && answer.cluster == 4'd3 && answer.txn == 8'd27,
          "write-back completed");
    serve_read(fill, 9, 26, 49);
    tc_lookup(victim, way);
    check(way.status == TRS_MISS, "victim's way freed");
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // ===========================================================================
  // Background evictions
  // ===========================================================================

  // Every eviction slot holds a victim whose snoop is not answered. A further
  // fill at its way limit is still served, and since its victim found no
  // slot, the victim is posted again by the fill's release.
  task automatic test_evict_queue_full();
    localparam int unsigned Sets = EVICTION_SLOTS + 1;
    tsy_mesh_snp_req_t requests[$];
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;
    line_t             last_fill = set_line(Sets - 1, 301);
    int                entry;
    int                homed;

    way_limit = 1;
    for (int s = 0; s < Sets; s++) begin
      tc_preset(set_line(s, 300), fields(1, 1'b0, 1'b0, 16'h0001, 0, 1'b0));
    end

    // Fills of the first sets, each served while its victim's snoop waits
    for (int s = 0; s < Sets - 1; s++) begin
      send_req(1 + s % 8, 100 + s, MREQ_READ_SHARED, set_line(s, 301));
    end
    for (int s = 0; s < Sets - 1; s++) begin
      wait_snoop(request);
      check(request.addr == set_line(set_line_k_group(request.addr), 300),
            "each fill's victim is snooped");
      requests.push_back(request);
    end
    for (int s = 0; s < Sets - 1; s++) begin
      wait_bcast(pkt);
      send_tokens(int'(pkt.hdr.tag), pkt.hdr.addr, 1, 1'b0, 1'b0, 1'b1, pattern(200));
    end
    for (int s = 0; s < Sets - 1; s++) begin
      wait_data(grant);
      send_ack(int'(grant.cluster), int'(grant.txn));
    end
    repeat (50) @(posedge clk);
    check(snoop_q.size() == 0 && home_q.size() == 0, "every slot waits on its snoop");

    // One more fill, with every slot taken
    send_req(9, 99, MREQ_READ_SHARED, last_fill);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    check(pkt.hdr.addr == last_fill, "the fill is broadcast while every slot is taken");
    send_tokens(entry, last_fill, 1, 1'b0, 1'b0, 1'b1, pattern(201));
    wait_data(grant);
    check(grant.cluster == 4'd9 && grant.txn == 8'd99, "the fill is granted");
    repeat (50) @(posedge clk);
    check(snoop_q.size() == 0, "its victim is not evicted");

    // The slots drain, then the fill releases its line
    foreach (requests[k]) send_snoop_done(requests[k], 1'b0, 1'b0, '0);
    homed = 0;
    for (int s = 0; s < Sets - 1; s++) begin
      wait_home(pkt);
      check(pkt.hdr.tokens == 4'd1 && set_line_k(pkt.hdr.addr) == 300, "a victim's token goes home");
      homed++;
    end
    send_ack(9, 99);
    wait_done(entry);
    expect_evict_snoop(set_line(Sets - 1, 300), 16'h0001, request);
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == set_line(Sets - 1, 300) && pkt.hdr.tokens == 4'd1,
          "the refused victim goes home once posted again");
    wait_idle();

    check(homed == Sets - 1, "every posted victim evicted");
    for (int s = 0; s < Sets; s++) begin
      tc_lookup(set_line(s, 300), way);
      check(way.status == TRS_MISS, "every victim gone");
      tc_lookup(set_line(s, 301), way);
      check(way.status == TRS_OK, "every fill kept");
    end
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // A lookup and a cluster read of the victim while its eviction waits on
  // the snoop: the lookup finds the line bound to the eviction, and the read
  // is broadcast only after the victim's tokens have gone home
  task automatic test_evict_victim_read();
    line_t             victim = set_line(51, 100);
    line_t             fill = set_line(51, 101);
    tsy_mesh_snp_req_t request;
    tsy_mesh_snp_req_t second;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;

    way_limit = 1;
    tc_preset(victim, fields(2, 1'b0, 1'b0, 16'h0004, 0, 1'b0));
    send_req(5, 60, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, 16'h0004, request);
    tc_lookup(victim, way);
    check(way.status == TRS_OK && way.agent.kind == AGK_PORT && way.fields.tokens == 4'd2,
          "lookup finds the victim bound to its eviction");
    serve_read(fill, 5, 60, 61);

    send_req(6, 61, MREQ_READ_SHARED, victim);
    repeat (200) @(posedge clk);
    check(bcast_q.size() == 0, "read of the victim waits for its eviction");
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == victim && pkt.hdr.tokens == 4'd2 && !pkt.hdr.has_data,
          "victim's tokens go home");

    // The read refills the set, whose victim is now the fill's line
    expect_evict_snoop(fill, 16'h0020, second);
    serve_read(victim, 6, 61, 62);
    send_snoop_done(second, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == fill && pkt.hdr.tokens == 4'd1, "the fill's line evicted in turn");
    wait_idle();
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // Another socket's persistent write activates for the victim while its
  // eviction waits on the snoop, so every token goes to that socket
  task automatic test_evict_victim_persist();
    line_t             victim = set_line(52, 100);
    line_t             fill = set_line(52, 101);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;

    way_limit = 1;
    tc_preset(victim, fields(3, 1'b1, 1'b1, 16'h0008, 3, 1'b1));
    send_req(2, 62, MREQ_READ_SHARED, fill);
    expect_evict_snoop(victim, 16'h0008, request);
    serve_read(fill, 2, 62, 63);
    repeat (20) @(posedge clk);
    pt_active[victim] = '{1'b1, 3'd6, PSLOT_W'(1), 1'b1};
    send_snoop_done(request, 1'b1, 1'b1, pattern(64));

    wait_peer(pkt);
    check(pkt.hdr.cls == CLS_RSP && pkt.hdr.dst == 3'd6 && pkt.hdr.addr == victim
          && pkt.hdr.tag == TAG_W'(1) && pkt.hdr.tokens == 4'd3 && pkt.hdr.owner
          && pkt.hdr.has_data && pkt.hdr.dirty && pkt.data == pattern(64),
          "every token and the line go to the persistent writer");
    wait_idle();
    check(home_q.size() == 0, "nothing goes home");
    tc_lookup(victim, way);
    check(way.status == TRS_MISS, "victim's way freed");
    table_clear(victim);
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // The victim of a fill above the limit leaves a free way below the limit
  // while the fill is still pending. A second fill of the set takes that way
  // with no line to name, so one of the two lines must go once both are
  // released.
  task automatic test_evict_refill_low_way();
    line_t             victim = set_line(54, 100);
    line_t             first = set_line(54, 101);
    line_t             second = set_line(54, 102);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;
    int                waited;
    int                held;

    way_limit = 1;
    tc_preset(victim, fields(2, 1'b0, 1'b0, 16'h0001, 0, 1'b0));
    send_req(5, 70, MREQ_READ_SHARED, first);
    expect_evict_snoop(victim, 16'h0001, request);
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == victim && pkt.hdr.tokens == 4'd2, "victim's tokens go home");
    repeat (20) @(posedge clk);
    tc_lookup(victim, way);
    check(way.status == TRS_MISS, "victim's way freed while the first fill is pending");

    send_req(6, 71, MREQ_READ_SHARED, second);
    repeat (50) @(posedge clk);
    tc_lookup(second, way);
    check(way.status == TRS_OK && 32'(way.way) < 32'(way_limit),
          "second fill takes the freed way below the limit");
    serve_read(first, 5, 70, 71);
    serve_read(second, 6, 71, 72);

    // One of the two lines is evicted after its release
    waited = 0;
    while (snoop_q.size() == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (snoop_q.size() != 0) begin
      request = snoop_q.pop_front();
      check((request.addr == first || request.addr == second) && request.opcode == MSNP_CLEAN_INV,
            "a line of the set above its limit is evicted");
      send_snoop_done(request, 1'b0, 1'b0, '0);
      wait_home(pkt);
      check(pkt.hdr.addr == request.addr && pkt.hdr.tokens == 4'd1, "that line's token goes home");
    end
    wait_idle();

    held = 0;
    tc_lookup(first, way);
    if (way.status == TRS_OK) held++;
    tc_lookup(second, way);
    if (way.status == TRS_OK) held++;
    check(held <= int'(way_limit), $sformatf("set holds %0d lines once released, limit %0d", held,
                                             way_limit));
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // Every one of the 16 ways holds a line, so the fill waits for a victim to
  // leave before it is broadcast
  task automatic test_evict_all_ways();
    line_t             lines[$];
    line_t             fill = set_line(53, 200);
    tsy_mesh_snp_req_t request;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;
    int                waited;
    int                held;

    way_limit = TC_WAY_LIMIT_W'(TC_WAYS);
    for (int k = 0; k < TC_WAYS; k++) begin
      lines.push_back(set_line(53, 100 + k));
      tc_preset(lines[k], fields(1, 1'b0, 1'b0, 16'h0001, 0, 1'b0));
    end
    way_limit = 4;
    send_req(7, 63, MREQ_READ_SHARED, fill);
    wait_snoop(request);
    check(count_line(lines, request.addr) == 1, "victim is a line of the full set");
    repeat (100) @(posedge clk);
    check(bcast_q.size() == 0, "fill waits while all 16 ways are taken");
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == request.addr && pkt.hdr.tokens == 4'd1, "victim's token goes home");
    serve_read(fill, 7, 63, 65);
    tc_lookup(fill, way);
    check(way.status == TRS_OK, "fill holds the freed way");

    // The set is still above its limit, so the refill named the next victim,
    // and each eviction's release posts another until the set is at its limit
    wait_snoop(request);
    check(count_line(lines, request.addr) == 1, "the refill names another line of the set");
    send_snoop_done(request, 1'b0, 1'b0, '0);
    wait_home(pkt);
    check(pkt.hdr.addr == request.addr && pkt.hdr.tokens == 4'd1, "that line's token goes home");
    lines.push_back(fill);
    waited = 0;
    while ((!idle || snoop_q.size() != 0) && waited < 4 * WAIT_LIMIT) begin
      if (snoop_q.size() != 0) begin
        request = snoop_q.pop_front();
        check(count_line(lines, request.addr) == 1, "only lines of the set are evicted");
        send_snoop_done(request, 1'b0, 1'b0, '0);
      end
      @(posedge clk);
      waited++;
    end
    check(idle, "tracker idle once the set is back at its limit");
    while (home_q.size() != 0) begin
      pkt = home_q.pop_front();
      check(count_line(lines, pkt.hdr.addr) == 1 && pkt.hdr.tokens == 4'd1,
            "an evicted line sends its token home");
    end
    held = 0;
    foreach (lines[k]) begin
      tc_lookup(lines[k], way);
      if (way.status == TRS_OK) held++;
    end
    check(held == int'(way_limit), $sformatf("set holds %0d lines, limit %0d", held, way_limit));
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // Every eviction slot is held on an unanswered snoop while one set takes
  // all 16 ways, so none of that set's victims finds a slot. A further fill
  // of the set waits. Once the slots drain, the fill completes and the set
  // comes back to its limit.
  task automatic test_evict_wake();
    localparam int unsigned Full = EVICTION_SLOTS;
    tsy_mesh_snp_req_t requests[$];
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    tsy_pkt_t          pkt;
    tsy_tc_rsp_t       way;
    line_t             fill = set_line(Full, 400);
    int                waited;
    int                held;

    way_limit = 1;
    for (int s = 0; s <= Full; s++) begin
      tc_preset(set_line(s, 300), fields(1, 1'b0, 1'b0, 16'h0001, 0, 1'b0));
    end

    // Burst that takes every slot
    for (int s = 0; s < Full; s++) begin
      send_req(1 + s % 8, 100 + s, MREQ_READ_SHARED, set_line(s, 301));
    end
    for (int s = 0; s < Full; s++) begin
      wait_snoop(request);
      requests.push_back(request);
    end
    for (int s = 0; s < Full; s++) begin
      wait_bcast(pkt);
      send_tokens(int'(pkt.hdr.tag), pkt.hdr.addr, 1, 1'b0, 1'b0, 1'b1, pattern(210));
    end
    for (int s = 0; s < Full; s++) begin
      wait_data(grant);
      send_ack(int'(grant.cluster), int'(grant.txn));
    end
    waited = 0;
    while (done_q.size() < Full && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(done_q.size() == Full, "every fill of the burst released");
    done_q.delete();

    // The last set takes its other 15 ways
    for (int k = 1; k < TC_WAYS; k++) begin
      send_req(9, 150 + k, MREQ_READ_SHARED, set_line(Full, 300 + k));
      serve_read(set_line(Full, 300 + k), 9, 150 + k, 220 + k);
    end
    check(snoop_q.size() == 0, "no victim of the full set finds a slot");

    send_req(10, 180, MREQ_READ_SHARED, fill);
    repeat (200) @(posedge clk);
    check(bcast_q.size() == 0, "fill waits while all 16 ways are taken");

    // The burst ends; victims of the full set are served as they come
    foreach (requests[k]) send_snoop_done(requests[k], 1'b0, 1'b0, '0);
    waited = 0;
    while (bcast_q.size() == 0 && waited < WAIT_LIMIT) begin
      if (snoop_q.size() != 0) send_snoop_done(snoop_q.pop_front(), 1'b0, 1'b0, '0);
      @(posedge clk);
      waited++;
    end
    check(bcast_q.size() != 0, "waiting fill broadcast once the slots drain");
    if (bcast_q.size() != 0) begin
      serve_read(fill, 10, 180, 240);
    end

    waited = 0;
    while ((!idle || snoop_q.size() != 0) && waited < 4 * WAIT_LIMIT) begin
      if (snoop_q.size() != 0) send_snoop_done(snoop_q.pop_front(), 1'b0, 1'b0, '0);
      @(posedge clk);
      waited++;
    end
    check(idle, "tracker idle once the waiting fill is served");

    held = 0;
    for (int k = 0; k < TC_WAYS; k++) begin
      tc_lookup(set_line(Full, 300 + k), way);
      if (way.status == TRS_OK) held++;
    end
    tc_lookup(fill, way);
    if (way.status == TRS_OK) held++;
    check(held <= int'(way_limit), $sformatf("full set holds %0d lines once idle, limit %0d", held,
                                             way_limit));
    home_q.delete();
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // ===========================================================================
  // Fills woken by freed ways
  // ===========================================================================

  // A line of group 60 bound to the testbench's engine agent, fifteen reads
  // that bind the other ways pending, and a sixteenth read that finds every
  // way bound and no victim
  localparam int unsigned BoundGroup = 60;

  // A freed way must wake its fill well before a 32-cycle backstop would
  localparam int unsigned FreedWakeLimit = 32;

  task automatic bind_whole_set(line_t held); /*verilator no_inline_task*/
    tsy_tc_rsp_t result;
    int          waited;

    tc_op(TOP_ACQUIRE, held, '0, result);
    check(result.status == TRS_ALLOCATED, "testbench agent binds a way");
    for (int k = 1; k < TC_WAYS; k++) begin
      send_req(1 + k % 8, 60 + k, MREQ_READ_SHARED, set_line(BoundGroup, 500 + k));
    end
    waited = 0;
    while (bcast_q.size() < TC_WAYS - 1 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(bcast_q.size() == TC_WAYS - 1, "every other way bound to a broadcast read");
  endtask

  // Serve every read still open, each with one token and its line
  task automatic serve_open_reads(int count); /*verilator no_inline_task*/
    tsy_pkt_t       pkt;
    tsy_mesh_cdat_t grant;
    for (int k = 0; k < count; k++) begin
      wait_bcast(pkt);
      send_tokens(int'(pkt.hdr.tag), pkt.hdr.addr, 1, 1'b0, 1'b0, 1'b1, pattern(600 + k));
    end
    for (int k = 0; k < count; k++) begin
      wait_data(grant);
      send_ack(int'(grant.cluster), int'(grant.txn));
    end
    wait_idle();
  endtask

  // Cycles from a release that frees a way to the broadcast of the fill
  // that waited on its set
  task automatic wait_fill_bcast(line_t fill, int freed_at, string what); /*verilator no_inline_task*/
    int waited = 0;
    int found  = -1;
    while (found < 0 && waited < WAIT_LIMIT) begin
      foreach (bcast_q[k]) begin
        if (found < 0 && bcast_q[k].hdr.addr == fill) found = k;
      end
      if (found < 0) begin
        @(posedge clk);
        waited++;
      end
    end
    check(found >= 0, $sformatf("%s: waiting fill broadcast", what));
    if (found >= 0) begin
      $display("%s: fill broadcast %0d cycles after the way was freed", what,
               bcast_time_q[found] - freed_at);
      check(bcast_time_q[found] - freed_at < int'(FreedWakeLimit),
            $sformatf("%s: fill broadcast %0d cycles after the way was freed, limit %0d", what,
                      bcast_time_q[found] - freed_at, FreedWakeLimit));
    end
  endtask

  // A fill that found every way bound waits, and the release of the engine
  // agent's way wakes it without the backstop timer
  task automatic test_fill_wait_freed_way(); /*verilator no_inline_task*/
    line_t       held = set_line(BoundGroup, 500);
    line_t       fill = set_line(BoundGroup, 520);
    tsy_tc_rsp_t result;
    int          waited;
    int          freed_at;

    way_limit = TC_WAY_LIMIT_W'(TC_WAYS);
    bind_whole_set(held);

    send_req(12, 90, MREQ_READ_SHARED, fill);
    repeat (3 * FreedWakeLimit) @(posedge clk);
    check(bcast_q.size() == TC_WAYS - 1, "fill waits while every way is bound");

    // Free the way just after one of the fill's acquires has been refused,
    // so that the timer is as far as it can be from running out
    waited = 0;
    while (!(tc_rsp_valid[TC_PORT_MISS] && tc_rsp[TC_PORT_MISS].addr == fill
             && tc_rsp[TC_PORT_MISS].status == TRS_SET_BUSY) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WAIT_LIMIT, "fill answered with every way bound");
    tc_op(TOP_RELEASE, held, '0, result);
    check(result.status == TRS_FREED, "release frees the testbench agent's way");
    freed_at = cycle;

    wait_fill_bcast(fill, freed_at, "freed way");
    serve_open_reads(TC_WAYS);
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // The way is freed right behind the fill's acquire, so the freed event
  // reaches the entry while the answer of every way bound is still in flight
  task automatic test_fill_wake_in_flight(); /*verilator no_inline_task*/
    line_t       held = set_line(BoundGroup, 500);
    line_t       fill = set_line(BoundGroup, 520);
    tsy_tc_rsp_t result;
    int          waited;
    int          freed_at;

    way_limit = TC_WAY_LIMIT_W'(TC_WAYS);
    bind_whole_set(held);

    send_req(12, 90, MREQ_READ_SHARED, fill);
    waited = 0;
    while (!(trk_req_valid[0] && trk_req_ready[0] && tc_req[TC_PORT_MISS].addr == fill)
           && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < WAIT_LIMIT, "fill acquire sent");
    tc_op(TOP_RELEASE, held, '0, result);
    check(result.status == TRS_FREED, "release frees the testbench agent's way");
    freed_at = cycle;

    wait_fill_bcast(fill, freed_at, "way freed in flight");
    serve_open_reads(TC_WAYS);
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // ===========================================================================
  // Fenced sets
  // ===========================================================================

  task automatic fence(line_t line); /*verilator no_inline_task*/
    fence_set  = int'(line[TB_BANK_W+:TB_SET_W]);
    fence_bank = int'(line[TB_BANK_W-1:0] ^ line[TB_BANK_W+TB_SET_W+:TB_BANK_W]);
    repeat (3) @(posedge clk);
  endtask

  task automatic test_fenced_read(); /*verilator no_inline_task*/
    line_t          line = set_line(48, 100);
    tsy_mesh_cdat_t grant;

    fence(line);
    send_req(3, 30, MREQ_READ_SHARED, line);
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd30 && grant.poison && grant.data == '0,
          "read of a fenced set gets a poisoned line of zeros");
    check(grant.state == MST_SC && !grant.dirty, "poisoned read granted SC");
    send_ack(3, 30);

    send_req(4, 31, MREQ_CLEAN_UNIQUE, set_line(48, 101));
    wait_data(grant);
    check(grant.cluster == 4'd4 && grant.txn == 8'd31 && grant.poison,
          "clean unique of a fenced set gets poisoned data");
    check(grant.state == MST_UC, "poisoned clean unique granted UC");
    send_ack(4, 31);
    wait_idle();
    check(bcast_q.size() == 0 && rsp_q.size() == 0, "nothing broadcast, no error response");
  endtask

  task automatic test_fenced_writeback(); /*verilator no_inline_task*/
    line_t          line = set_line(49, 100);
    tsy_mesh_crsp_t answer;

    fence(line);
    send_req(5, 32, MREQ_WRITE_BACK, line);
    send_write_data(5, 32, 1'b1, pattern(50));
    wait_rsp(answer);
    check(answer.opcode == MRSP_COMP && answer.cluster == 4'd5 && answer.txn == 8'd32
          && answer.state == MST_I, "write-back to a fenced set completes");

    send_req(6, 33, MREQ_EVICT, set_line(49, 101));
    wait_rsp(answer);
    check(answer.opcode == MRSP_COMP && answer.cluster == 4'd6 && answer.txn == 8'd33,
          "evict of a fenced set completes");
    wait_idle();
    check(home_q.size() == 0 && snoop_q.size() == 0, "fenced write-back changes nothing");
  endtask

  // ===========================================================================
  // Evictions under load
  // ===========================================================================

  // Eight reads of one set at a way limit of two, with every broadcast,
  // snoop and grant answered after a random delay. Six lines must be
  // evicted, each sending its one token home. Odd lines are served with the
  // owner token, so their requester holds the line and the eviction must
  // carry it home.
  task automatic test_evict_stress(); /*verilator no_inline_task*/
    localparam int unsigned Reads = 8;
    line_t       lines[$];
    int          granted;
    int          homed;
    int          waited;
    bit          stop;
    tsy_tc_rsp_t way;
    int          present;

    way_limit = 2;
    for (int k = 0; k < Reads; k++) lines.push_back(set_line(50, 100 + k));
    granted = 0;
    homed   = 0;
    stop    = 1'b0;

    fork
      begin
        for (int k = 0; k < Reads; k++) send_req(k, 40 + k, MREQ_READ_SHARED, lines[k]);
      end
      while (!stop) begin
        if (bcast_q.size() != 0) begin
          tsy_pkt_t pkt = bcast_q.pop_front();
          int       index = set_line_k(pkt.hdr.addr) - 100;
          void'(bcast_time_q.pop_front());
          repeat ($urandom_range(0, 30)) @(posedge clk);
          send_tokens(int'(pkt.hdr.tag), pkt.hdr.addr, 1, index[0], 1'b0, 1'b1, pattern(60 + index));
        end else begin
          @(posedge clk);
        end
      end
      while (!stop) begin
        if (snoop_q.size() != 0) begin
          tsy_mesh_snp_req_t request = snoop_q.pop_front();
          int                index = set_line_k(request.addr) - 100;
          check(request.opcode == MSNP_CLEAN_INV && count_line(lines, request.addr) == 1,
                "only victims of the set are snooped");
          repeat (SNOOP_DELAY + $urandom_range(0, 60)) @(posedge clk);
          send_snoop_done(request, index[0], index[0], pattern(70 + index));
        end else begin
          @(posedge clk);
        end
      end
      while (!stop) begin
        if (data_q.size() != 0) begin
          tsy_mesh_cdat_t grant = data_q.pop_front();
          check(grant.state == (grant.cluster[0] ? MST_SO : MST_SC)
                && grant.data == pattern(60 + int'(grant.cluster)), "read granted with its line");
          repeat ($urandom_range(0, 20)) @(posedge clk);
          send_ack(int'(grant.cluster), int'(grant.txn));
          granted++;
        end else begin
          @(posedge clk);
        end
      end
      while (!stop) begin
        if (home_q.size() != 0) begin
          tsy_pkt_t pkt = home_q.pop_front();
          int       index = set_line_k(pkt.hdr.addr) - 100;
          check(pkt.hdr.tokens == 4'd1 && pkt.hdr.owner == index[0] && pkt.hdr.dst == 3'd1,
                "an evicted line sends its token home");
          check(!index[0] || (pkt.hdr.has_data && pkt.hdr.dirty && pkt.data == pattern(70 + index)),
                "an owner token goes home with the requester's line");
          homed++;
        end else begin
          @(posedge clk);
        end
      end
      begin
        waited = 0;
        while ((granted < Reads || !idle) && waited < 20 * WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        repeat (20) @(posedge clk);
        stop = 1'b1;
      end
    join

    check(granted == Reads, "every read of the full set granted");
    present = 0;
    foreach (lines[k]) begin
      tc_lookup(lines[k], way);
      if (way.status == TRS_OK) begin
        present++;
        check(way.fields.tokens == 4'd1, "a line left in the set holds its token");
      end
    end
    check(present == 2 && homed == Reads - 2, "two lines stay and the others were evicted");
    done_q.delete();
    way_limit = TC_WAY_LIMIT_W'(TC_WAY_LIMIT_RST);
  endtask

  // ===========================================================================
  // Random queueing under persistent requests
  // ===========================================================================

  // Ten clusters queue reads, read-uniques, write-backs and evicts on four
  // lines of one set. Other sockets answer half the broadcasts, activate
  // their own persistent requests on the lines and yield the tracker's
  // entries meanwhile, and forward every token they hold to the own
  // persistent request while it is active. The tokens outside the socket
  // are one pool a line, and every write of a cluster makes a new version.
  // The bound is the longest wait that the plane's contention test allows.
  localparam int unsigned RqLines = 4;
  localparam int unsigned RqClusters = 10;
  localparam int unsigned RqRequests = 240;
  localparam int unsigned RqBound = 8000;

  // Cluster copy and open request of each cluster and line
  typedef enum int {
    RQ_NONE,
    RQ_READ,
    RQ_UNIQUE,
    RQ_WRITE_BACK,
    RQ_EVICT
  } rq_open_e;

  tsy_mstate_e rq_state    [RqClusters][RqLines];
  bit          rq_dirty    [RqClusters][RqLines];
  int          rq_version  [RqClusters][RqLines];
  rq_open_e    rq_open     [RqClusters][RqLines];
  int          rq_txn      [RqClusters][RqLines];
  int          rq_issued   [RqClusters][RqLines];

  // Latest version of each line, and the tokens outside the socket
  int          rq_latest   [RqLines];
  int          rq_out      [RqLines];
  bit          rq_out_owner[RqLines];

  // Other sockets' active requests and the own reservations
  bit          rq_other    [RqLines];
  int          rq_other_end[RqLines];
  bit          rq_own      [RqLines];
  logic [PSLOT_W-1:0] rq_own_slot[RqLines];
  bit          rq_own_write[RqLines];

  int          rq_completed;
  int          rq_longest;
  int          rq_yields;

  // Clusters with an open read or read unique of each line, in arrival order
  int          rq_arrival  [RqLines][$];
  int          rq_answered [$];

  // Other sockets' requests are started by the case alone, and broadcasts
  // go unanswered
  bit          rq_fixed    = 1'b0;

  function automatic line_t rq_line(int k);
    return set_line(42, 200 + 2 * k);
  endfunction

  function automatic int rq_index(line_t line);
    for (int k = 0; k < RqLines; k++) begin
      if (rq_line(k) == line) return k;
    end
    return -1;
  endfunction

  function automatic logic [LINE_W-1:0] rq_value(int k, int version);
    return pattern(1000 + 100 * k + version);
  endfunction

  function automatic bit rq_holds(tsy_mstate_e state);
    return state inside {MST_SO, MST_UC, MST_UD};
  endfunction

  function automatic void rq_complete(int c, int k);
    int took = cycle - rq_issued[c][k];
    check(took < int'(RqBound), $sformatf("cluster %0d request of line %0d took %0d cycles, bound %0d",
                                          c, k, took, RqBound));
    if (took > rq_longest) rq_longest = took;
    rq_open[c][k] = RQ_NONE;
    rq_completed++;
  endfunction

  // Tokens that leave the socket join the pool of their line
  function automatic void rq_take_home(tsy_pkt_t pkt);
    int k = rq_index(pkt.hdr.addr);
    check(k >= 0, "tokens leave for a line of the test");
    if (k < 0) return;
    if (pkt.hdr.has_data) begin
      check(pkt.data == rq_value(k, rq_latest[k]), "tokens leave with the latest line");
    end
    if (pkt.hdr.owner) begin
      check(!rq_out_owner[k] && pkt.hdr.has_data, "the owner token leaves once, with the line");
      rq_out_owner[k] = 1'b1;
    end
    rq_out[k] += int'(pkt.hdr.tokens);
    check(rq_out[k] <= int'(NUM_TOKENS), "no more than eight tokens of a line");
  endfunction

  // Send every token outside to an entry of the socket
  task automatic rq_forward(int k, int entry, int most); /*verilator no_inline_task*/
    int  count = (rq_out[k] < most) ? rq_out[k] : most;
    bit  owner = rq_out_owner[k] && (count != 0);
    if (count == 0) return;
    rq_out[k] -= count;
    rq_out_owner[k] = rq_out_owner[k] && !owner;
    send_tokens(entry, rq_line(k), count, owner, 1'b0, owner, rq_value(k, rq_latest[k]));
  endtask

  task automatic rq_issue(); /*verilator no_inline_task*/
    int txn = 0;
    int issued = 0;
    while (issued < int'(RqRequests)) begin
      int c = $urandom_range(0, RqClusters - 1);
      int k = $urandom_range(0, RqLines - 1);
      int pick = $urandom_range(0, 99);
      if (rq_open[c][k] == RQ_NONE) begin
        txn = (txn + 1) % 256;
        rq_txn[c][k] = txn;
        rq_issued[c][k] = cycle;
        unique case (rq_state[c][k])
          MST_I: begin
            rq_open[c][k] = (pick < 50) ? RQ_READ : RQ_UNIQUE;
            rq_arrival[k].push_back(c);
            send_req(c, txn, (pick < 50) ? MREQ_READ_SHARED : MREQ_READ_UNIQUE, rq_line(k));
          end
          MST_SC: begin
            rq_open[c][k] = (pick < 50) ? RQ_EVICT : RQ_UNIQUE;
            if (pick < 50) rq_state[c][k] = MST_I;
            else rq_arrival[k].push_back(c);
            send_req(c, txn, (pick < 50) ? MREQ_EVICT : MREQ_READ_UNIQUE, rq_line(k));
          end
          default: begin
            // The copy leaves at once and answers snoops as gone
            rq_open[c][k]  = RQ_WRITE_BACK;
            rq_state[c][k] = MST_I;
            send_req(c, txn, MREQ_WRITE_BACK, rq_line(k));
            repeat ($urandom_range(0, 8)) @(posedge clk);
            send_write_data(c, txn, rq_dirty[c][k], rq_value(k, rq_version[c][k]));
          end
        endcase
        issued++;
      end
      repeat ($urandom_range(0, 8)) @(posedge clk);
    end
  endtask

  task automatic rq_grants(ref bit stop); /*verilator no_inline_task*/
    while (!stop) begin
      if (data_q.size() != 0) begin
        tsy_mesh_cdat_t grant = data_q.pop_front();
        int             c = int'(grant.cluster);
        int             k = -1;
        for (int j = 0; j < RqLines; j++) begin
          if ((c < int'(RqClusters)) && (rq_open[c][j] inside {RQ_READ, RQ_UNIQUE})
              && (rq_txn[c][j] == int'(grant.txn))) k = j;
        end
        check(k >= 0, "grant answers an open read");
        if (k >= 0) begin
          // Requests of a line are answered in the order they arrived
          check(!check_order || (rq_arrival[k].size() != 0 && rq_arrival[k][0] == c),
                $sformatf("cluster %0d answered on line %0d in arrival order (first open: cluster %0d)",
                          c, k, (rq_arrival[k].size() != 0) ? rq_arrival[k][0] : -1));
          foreach (rq_arrival[k][i]) begin
            if (rq_arrival[k][i] == c) begin
              rq_arrival[k].delete(i);
              break;
            end
          end
          rq_answered.push_back(c);
          check(grant.data == rq_value(k, rq_latest[k]) && !grant.poison,
                "grant carries the latest line");
          for (int o = 0; o < RqClusters; o++) begin
            if (o != c) begin
              if (rq_open[c][k] == RQ_UNIQUE) begin
                check(rq_state[o][k] == MST_I, "a unique grant finds no other copy");
              end else if (grant.state == MST_SO) begin
                check(!rq_holds(rq_state[o][k]), "an SO grant finds no other responsible copy");
              end
            end
          end
          if (rq_open[c][k] == RQ_UNIQUE) begin
            check(grant.state inside {MST_UC, MST_UD}, "read unique granted UC or UD");
            rq_state[c][k] = grant.state;
            rq_dirty[c][k] = grant.dirty;
            rq_version[c][k] = rq_latest[k];
            // Half the unique copies are written
            if ($urandom_range(0, 1) == 1) begin
              rq_latest[k]++;
              rq_version[c][k] = rq_latest[k];
              rq_state[c][k] = MST_UD;
              rq_dirty[c][k] = 1'b1;
            end
          end else begin
            check(grant.state inside {MST_SC, MST_SO}, "read granted SC or SO");
            rq_state[c][k] = grant.state;
            rq_dirty[c][k] = grant.dirty;
            rq_version[c][k] = rq_latest[k];
          end
          rq_complete(c, k);
        end
        repeat ($urandom_range(0, 10)) @(posedge clk);
        send_ack(int'(grant.cluster), int'(grant.txn));
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic rq_responses(ref bit stop); /*verilator no_inline_task*/
    while (!stop) begin
      if (rsp_q.size() != 0) begin
        tsy_mesh_crsp_t answer = rsp_q.pop_front();
        int             c = int'(answer.cluster);
        int             k = -1;
        for (int j = 0; j < RqLines; j++) begin
          if ((c < int'(RqClusters)) && (rq_open[c][j] inside {RQ_WRITE_BACK, RQ_EVICT})
              && (rq_txn[c][j] == int'(answer.txn))) k = j;
        end
        check(k >= 0 && answer.opcode == MRSP_COMP, "a write-back or evict is completed");
        if (k >= 0) rq_complete(c, k);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic rq_snoops(ref bit stop); /*verilator no_inline_task*/
    while (!stop) begin
      if (snoop_q.size() != 0) begin
        tsy_mesh_snp_req_t request = snoop_q.pop_front();
        int                k = rq_index(request.addr);
        int                sources = 0;
        int                version = 0;
        bit                dirty = 1'b0;
        check(k >= 0, "snoop of a line of the test");
        repeat (SNOOP_DELAY + $urandom_range(0, 20)) @(posedge clk);
        if (k >= 0) begin
          for (int c = 0; c < RqClusters; c++) begin
            if (request.presence[c]) begin
              if (rq_holds(rq_state[c][k])) begin
                sources++;
                version = rq_version[c][k];
                dirty = rq_dirty[c][k] || (rq_state[c][k] == MST_UD);
              end
              if (request.opcode == MSNP_SHARED) begin
                if (rq_holds(rq_state[c][k])) rq_state[c][k] = MST_SO;
              end else begin
                rq_state[c][k] = MST_I;
              end
            end
          end
        end
        check(sources <= 1, "one responsible copy answers a snoop");
        send_snoop_done(request, sources != 0, dirty, (k >= 0) ? rq_value(k, version) : '0);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // Other sockets: broadcasts, their own persistent requests, and the
  // tokens for the own persistent request
  task automatic rq_remote(ref bit stop); /*verilator no_inline_task*/
    tsy_pkt_t    asked[$];
    int          due[$];
    tsy_tc_rsp_t way;
    int          k = 0;
    int          tick = 0;
    while (!stop) begin
      while (bcast_q.size() != 0) begin
        tsy_pkt_t pkt = bcast_q.pop_front();
        void'(bcast_time_q.pop_front());
        if (!rq_fixed && $urandom_range(0, 1) == 1) begin
          asked.push_back(pkt);
          due.push_back(cycle + $urandom_range(0, 40));
        end
      end
      if (asked.size() != 0 && due[0] <= cycle) begin
        tsy_pkt_t pkt = asked.pop_front();
        int       j = rq_index(pkt.hdr.addr);
        void'(due.pop_front());
        check(j >= 0, "broadcast of a line of the test");
        if (j >= 0) begin
          if (pkt.hdr.opcode == OP_GETM) begin
            rq_forward(j, int'(pkt.hdr.tag), NUM_TOKENS);
          end else if (rq_out_owner[j]) begin
            rq_forward(j, int'(pkt.hdr.tag), 1);
          end
        end
      end

      tick++;
      if (tick % 16 == 0) begin
        line_t line = rq_line(k);
        if (rq_other[k] && cycle >= rq_other_end[k]) begin
          rq_other[k] = 1'b0;
          if (rq_own[k]) begin
            pt_active[line] = '{1'b1, SOCKET, rq_own_slot[k], rq_own_write[k]};
          end else begin
            pt_active.delete(line);
          end
        end else if (!rq_fixed && !pt_read(line).active && $urandom_range(0, 2) == 0) begin
          rq_other[k]     = 1'b1;
          rq_other_end[k] = cycle + $urandom_range(100, 600);
          pt_active[line] = '{1'b1, 3'($urandom_range(1, 7)), 3'($urandom_range(0, 7)),
                              1'($urandom_range(0, 1))};
        end
        tc_lookup(line, way);
        if (way.status == TRS_OK && way.agent.kind == AGK_TRACKER
            && 32'(way.agent.index) < TRK_MISS_ENTRIES) begin
          if (rq_other[k]) begin
            send_yield(int'(way.agent.index), line);
            rq_yields++;
          end else if (pt_read(line).active && pt_read(line).socket == SOCKET) begin
            rq_forward(k, int'(way.agent.index), NUM_TOKENS);
          end
        end
        k = (k + 1) % RqLines;
      end
      @(posedge clk);
    end
  endtask

  task automatic rq_table(ref bit stop); /*verilator no_inline_task*/
    while (!stop) begin
      while (update_q.size() != 0) begin
        pt_update_t update = update_q.pop_front();
        int         k = rq_index(update.addr);
        if (!update.deactivate) begin
          check(k >= 0 && !rq_own[k], "one own activate a line at a time");
          if (k >= 0) begin
            rq_own[k]      = 1'b1;
            rq_own_slot[k] = update.slot;
            rq_own_write[k] = update.write;
          end
        end else begin
          k = -1;
          for (int j = 0; j < RqLines; j++) begin
            if (rq_own[j] && rq_own_slot[j] == update.slot) k = j;
          end
          check(k >= 0, "a deactivate names an own slot");
          if (k >= 0) rq_own[k] = 1'b0;
        end
      end
      while (home_q.size() != 0) rq_take_home(home_q.pop_front());
      while (peer_q.size() != 0) rq_take_home(peer_q.pop_front());
      kick_q.delete();
      @(posedge clk);
    end
  endtask

  function automatic void rq_reset();
    rq_completed = 0;
    rq_longest = 0;
    rq_yields = 0;
    rq_answered.delete();
    for (int k = 0; k < RqLines; k++) begin
      rq_latest[k]    = 0;
      rq_out[k]       = NUM_TOKENS;
      rq_out_owner[k] = 1'b1;
      rq_other[k]     = 1'b0;
      rq_own[k]       = 1'b0;
      rq_arrival[k].delete();
      for (int c = 0; c < RqClusters; c++) begin
        rq_state[c][k] = MST_I;
        rq_open[c][k]  = RQ_NONE;
        rq_dirty[c][k] = 1'b0;
      end
    end
  endfunction

  // One read or read unique of a cluster without a copy
  task automatic rq_send(int c, int k, int txn, bit unique_kind); /*verilator no_inline_task*/
    rq_txn[c][k]    = txn;
    rq_issued[c][k] = cycle;
    rq_open[c][k]   = unique_kind ? RQ_UNIQUE : RQ_READ;
    rq_arrival[k].push_back(c);
    send_req(c, txn, unique_kind ? MREQ_READ_UNIQUE : MREQ_READ_SHARED, rq_line(k));
  endtask

  task automatic test_random_queue(); /*verilator no_inline_task*/
    bit          stop = 1'b0;
    int          open;
    int          waited;
    tsy_tc_rsp_t way;

    req_timeout = 16'(SHORT_TIMEOUT);
    rq_reset();
    $display("random queue: way limit %0d", way_limit);

    fork
      rq_grants(stop);
      rq_responses(stop);
      rq_snoops(stop);
      rq_remote(stop);
      rq_table(stop);
      begin
        rq_issue();
        waited = 0;
        open = int'(RqRequests);
        while (open != 0 && waited < 4 * int'(RqBound)) begin
          open = int'(RqRequests) - rq_completed;
          @(posedge clk);
          waited++;
        end
        check(open == 0, $sformatf("%0d requests still open", open));
        // Other sockets end, so the last reservations and evictions drain
        for (int k = 0; k < RqLines; k++) rq_other_end[k] = cycle;
        waited = 0;
        while (!idle && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        repeat (100) @(posedge clk);
        stop = 1'b1;
      end
    join

    while (home_q.size() != 0) rq_take_home(home_q.pop_front());
    while (peer_q.size() != 0) rq_take_home(peer_q.pop_front());
    check(update_q.size() == 0 && rsp_q.size() == 0 && data_q.size() == 0,
          "every answer checked");
    $display("random queue: %0d requests, longest %0d cycles, %0d escalations, %0d yields",
             rq_completed, rq_longest, escalations, rq_yields);

    // Every token is in the way or outside, with one owner token
    for (int k = 0; k < RqLines; k++) begin
      int held = 0;
      bit owner = 1'b0;
      tc_lookup(rq_line(k), way);
      if (way.status == TRS_OK) begin
        held   = int'(way.fields.tokens);
        owner  = way.fields.owner;
        check(way.agent.kind == AGK_NONE, "no way left bound");
      end
      check(held + rq_out[k] == int'(NUM_TOKENS),
            $sformatf("line %0d has %0d tokens in the way and %0d outside", k, held, rq_out[k]));
      check(owner != rq_out_owner[k], $sformatf("line %0d has one owner token", k));
      check(!rq_own[k], "every own reservation deactivated");
      pt_active.delete(rq_line(k));
    end
    bcast_q.delete();
    bcast_time_q.delete();
    done_q.delete();
    lookup_q.delete();
    query_q.delete();
    req_timeout = 16'd1000;
  endtask

  // A read escalates and yields to another socket's write. Two read uniques
  // and a read then queue on the line while the read is unbound, and all
  // four must be answered in the order they arrived once the other socket
  // has ended.
  task automatic test_queue_order(); /*verilator no_inline_task*/
    bit          stop = 1'b0;
    int          waited;
    int          order[$] = '{0, 9, 4, 3};
    line_t       line = rq_line(0);

    req_timeout = 16'(SHORT_TIMEOUT);
    rq_reset();
    rq_fixed = 1'b1;

    fork
      rq_grants(stop);
      rq_responses(stop);
      rq_snoops(stop);
      rq_remote(stop);
      rq_table(stop);
      begin
        // The read escalates, then socket 5's write becomes active
        rq_send(0, 0, 1, 1'b0);
        waited = 0;
        while (!rq_own[0] && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        check(rq_own[0] && !rq_own_write[0], "the read activates a read");
        rq_other[0]     = 1'b1;
        rq_other_end[0] = cycle + 600;
        pt_active[line] = '{1'b1, 3'd5, 3'd2, 1'b1};

        // The others queue while the read is unbound
        repeat (8 * POLL) @(posedge clk);
        rq_send(9, 0, 2, 1'b1);
        rq_send(4, 0, 3, 1'b1);
        rq_send(3, 0, 4, 1'b0);

        waited = 0;
        while (rq_completed != order.size() && waited < 4 * int'(RqBound)) begin
          @(posedge clk);
          waited++;
        end
        check(rq_completed == order.size(), $sformatf("%0d of %0d requests answered", rq_completed,
                                                      order.size()));
        foreach (order[i]) begin
          check(i < rq_answered.size() && rq_answered[i] == order[i],
                $sformatf("answer %0d goes to cluster %0d (seen %0d)", i, order[i],
                          (i < rq_answered.size()) ? rq_answered[i] : -1));
        end
        waited = 0;
        while (!idle && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        repeat (100) @(posedge clk);
        stop = 1'b1;
      end
    join

    while (home_q.size() != 0) rq_take_home(home_q.pop_front());
    while (peer_q.size() != 0) rq_take_home(peer_q.pop_front());
    check(!rq_own[0], "the own reservation deactivated");
    rq_fixed = 1'b0;
    pt_active.delete(line);
    bcast_q.delete();
    bcast_time_q.delete();
    done_q.delete();
    lookup_q.delete();
    query_q.delete();
    req_timeout = 16'd1000;
  endtask

  // Requests of one line taken in consecutive cycles are linked one behind
  // the other and answered in that order
  task automatic test_queue_burst(); /*verilator no_inline_task*/
    bit    stop = 1'b0;
    int    waited;
    int    order[$] = '{2, 5, 7, 1};
    line_t line = rq_line(0);

    req_timeout = 16'(SHORT_TIMEOUT);
    rq_reset();
    rq_fixed = 1'b1;

    fork
      rq_grants(stop);
      rq_responses(stop);
      rq_snoops(stop);
      rq_remote(stop);
      rq_table(stop);
      begin
        rq_send(2, 0, 1, 1'b0);
        rq_send(5, 0, 2, 1'b1);
        rq_send(7, 0, 3, 1'b0);
        rq_send(1, 0, 4, 1'b1);

        waited = 0;
        while (rq_completed != order.size() && waited < 4 * int'(RqBound)) begin
          @(posedge clk);
          waited++;
        end
        check(rq_completed == order.size(), $sformatf("%0d of %0d requests answered", rq_completed,
                                                      order.size()));
        foreach (order[i]) begin
          check(i < rq_answered.size() && rq_answered[i] == order[i],
                $sformatf("answer %0d goes to cluster %0d (seen %0d)", i, order[i],
                          (i < rq_answered.size()) ? rq_answered[i] : -1));
        end
        waited = 0;
        while (!idle && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        repeat (100) @(posedge clk);
        stop = 1'b1;
      end
    join

    while (home_q.size() != 0) rq_take_home(home_q.pop_front());
    while (peer_q.size() != 0) rq_take_home(peer_q.pop_front());
    check(!rq_own[0], "the own reservation deactivated");
    rq_fixed = 1'b0;
    pt_active.delete(line);
    bcast_q.delete();
    bcast_time_q.delete();
    done_q.delete();
    lookup_q.delete();
    query_q.delete();
    req_timeout = 16'd1000;
  endtask

  // Each request of a fenced set is refused in arrival order, the later
  // ones only once the one ahead has been refused
  task automatic test_queue_fenced(); /*verilator no_inline_task*/
    line_t          line = set_line(50, 100);
    tsy_mesh_cdat_t grant;
    int             clusters[$] = '{6, 2, 9};
    int             txns[$] = '{60, 61, 62};

    fence(line);
    send_req(6, 60, MREQ_READ_SHARED, line);
    send_req(2, 61, MREQ_READ_UNIQUE, line);
    send_req(9, 62, MREQ_READ_SHARED, line);
    foreach (clusters[i]) begin
      wait_data(grant);
      check(int'(grant.cluster) == clusters[i] && int'(grant.txn) == txns[i] && grant.poison
            && grant.data == '0, $sformatf("poisoned answer %0d goes to cluster %0d (seen %0d)", i,
                                           clusters[i], grant.cluster));
    end
    foreach (clusters[i]) begin
      send_ack(clusters[i], txns[i]);
    end
    wait_idle();
    check(bcast_q.size() == 0 && rsp_q.size() == 0, "nothing broadcast, no error response");
  endtask

  // A head that retries on its own timer, its line bound to an agent whose
  // end it does not see, keeps the requests that arrive behind it waiting
  // in order. Their timers would run out at other times.
  task automatic test_queue_retry(); /*verilator no_inline_task*/
    line_t             line = remote_line(31);
    tsy_tc_rsp_t       result;
    tsy_pkt_t          pkt;
    tsy_mesh_snp_req_t request;
    tsy_mesh_cdat_t    grant;
    int                head;

    tc_op(TOP_ACQUIRE, line, '0, result);
    check(result.status inside {TRS_ALLOCATED, TRS_ACQUIRED}, "the line is bound to an engine entry");
    send_req(2, 70, MREQ_READ_SHARED, line);
    repeat (20) @(posedge clk);
    send_req(6, 71, MREQ_READ_UNIQUE, line);
    repeat (21) @(posedge clk);
    send_req(11, 72, MREQ_READ_SHARED, line);
    repeat (150) @(posedge clk);
    check(bcast_q.size() == 0, "nothing broadcast while the line is bound elsewhere");
    tc_op(TOP_RELEASE, line, '0, result);

    // First the read
    wait_bcast(pkt);
    head = int'(pkt.hdr.tag);
    check(pkt.hdr.opcode == OP_GETS && pkt.hdr.addr == line, "the first read broadcasts first");
    send_tokens(head, line, 1, 1'b1, 1'b0, 1'b1, pattern(31));
    wait_data(grant);
    check(grant.cluster == 4'd2 && grant.txn == 8'd70 && grant.state == MST_SO
          && grant.data == pattern(31), "the first read is answered first");
    send_ack(2, 70);
    wait_done(head);

    // Then the unique
    wait_bcast(pkt);
    check(pkt.hdr.opcode == OP_GETM && pkt.hdr.addr == line && int'(pkt.hdr.tag) == head + 1,
          "the unique broadcasts second");
    send_tokens(head + 1, line, 7, 1'b0, 1'b0, 1'b0, '0);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0004,
          "the unique snoops the read's copy");
    send_snoop_done(request, 1'b1, 1'b0, pattern(31));
    wait_data(grant);
    check(grant.cluster == 4'd6 && grant.txn == 8'd71 && grant.state == MST_UC
          && grant.data == pattern(31), "the unique is answered second");
    send_ack(6, 71);
    wait_done(head + 1);

    // The last read is served from the unique's tokens
    wait_snoop(request);
    check(request.opcode == MSNP_SHARED && request.presence == 16'h0040,
          "the last read snoops the unique's copy");
    send_snoop_done(request, 1'b1, 1'b1, pattern(32));
    wait_data(grant);
    check(grant.cluster == 4'd11 && grant.txn == 8'd72 && grant.state == MST_SC
          && grant.data == pattern(32), "the last read is answered last");
    send_ack(11, 72);
    wait_done(head + 2);
    check(bcast_q.size() == 0, "the last read sends no broadcast");
    table_clear(line);
  endtask

  // ===========================================================================
  // Acknowledges that match no waiting entry
  // ===========================================================================

  // Acknowledges of pairs that no request used, each cluster with a spread of
  // txn values
  task automatic send_unused_acks(int skip_cluster, int skip_txn); /*verilator no_inline_task*/
    int txns[4] = '{0, 37, 144, 255};
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      foreach (txns[t]) begin
        if (c != skip_cluster || txns[t] != skip_txn) send_ack(c, txns[t]);
      end
    end
  endtask

  // Nothing answered and no entry unbound
  task automatic expect_quiet(int cycles, string what); /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
    check(done_q.size() == 0 && snoop_q.size() == 0, what);
    check(data_q.size() == 0 && rsp_q.size() == 0 && bcast_q.size() == 0 && home_q.size() == 0,
          "a stray acknowledge sends nothing");
  endtask

  // Acknowledges straight out of reset, then while a read waits for its own
  task automatic test_stray_ack(); /*verilator no_inline_task*/
    line_t          line = remote_line(50);
    tsy_pkt_t       pkt;
    tsy_mesh_cdat_t grant;
    tsy_tc_rsp_t    way;
    int             entry;

    send_unused_acks(-1, -1);
    expect_quiet(50, "acknowledges after reset unbind no entry");
    check(idle, "tracker stays idle after acknowledges of unused pairs");

    send_req(3, 5, MREQ_READ_SHARED, line);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    send_tokens(entry, line, 1, 1'b0, 1'b0, 1'b1, pattern(50));
    wait_data(grant);
    check(grant.cluster == 4'd3 && grant.txn == 8'd5 && grant.state == MST_SC,
          "read granted SC");

    send_ack(3, 6);
    send_ack(4, 5);
    send_unused_acks(3, 5);
    expect_quiet(100, "a read waits through acknowledges of other pairs");

    send_ack(3, 5);
    wait_done(entry);
    tc_lookup(line, way);
    check(way.status == TRS_OK && way.fields.tokens == 4'd1 && way.fields.presence == 16'h0008,
          "own acknowledge releases the way");
  endtask

  // An acknowledge repeated after its request completed, while a later
  // request of another cluster waits for its own acknowledge in the same
  // entry. The line may not be snooped at that cluster before it.
  task automatic test_stale_ack(); /*verilator no_inline_task*/
    line_t             line_a = remote_line(51);
    line_t             line_b = remote_line(52);
    tsy_pkt_t          pkt;
    tsy_mesh_cdat_t    grant;
    tsy_mesh_crsp_t    answer;
    tsy_mesh_snp_req_t request;
    tsy_tc_rsp_t       way;
    int                entry;

    // Cluster 8 reads line A
    send_req(8, 2, MREQ_READ_SHARED, line_a);
    wait_bcast(pkt);
    entry = int'(pkt.hdr.tag);
    send_tokens(entry, line_a, 1, 1'b0, 1'b0, 1'b1, pattern(51));
    wait_data(grant);
    check(grant.cluster == 4'd8 && grant.txn == 8'd2, "first read answered");
    send_ack(8, 2);
    wait_done(entry);

    // Cluster 6 reads line B from cluster 5, then makes it unique
    tc_preset(line_b, fields(8, 1'b1, 1'b0, 16'h0020, 5, 1'b1));
    send_req(6, 80, MREQ_READ_SHARED, line_b);
    wait_snoop(request);
    check(int'(request.id) == entry, "the second read takes the entry of the first");
    check(request.opcode == MSNP_SHARED && request.presence == 16'h0020,
          "read snoops the responsible cluster");
    send_snoop_done(request, 1'b1, 1'b0, pattern(52));
    wait_data(grant);
    check(grant.cluster == 4'd6 && grant.txn == 8'd80 && grant.state == MST_SC,
          "second read granted SC");
    send_ack(6, 80);
    wait_done(entry);

    send_req(6, 100, MREQ_CLEAN_UNIQUE, line_b);
    wait_snoop(request);
    check(int'(request.id) == entry, "the clean unique takes the same entry");
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0020,
          "clean unique invalidates cluster 5");
    send_snoop_done(request, 1'b1, 1'b0, pattern(52));
    wait_rsp(answer);
    check(answer.cluster == 4'd6 && answer.txn == 8'd100 && answer.opcode == MRSP_COMP
          && answer.state == MST_UC, "clean unique answered Comp UC");

    // A read unique of cluster 9 waits behind it
    send_req(9, 7, MREQ_READ_UNIQUE, line_b);

    // Stale and foreign acknowledges
    send_ack(8, 2);
    send_ack(6, 80);
    send_ack(6, 101);
    send_ack(7, 100);
    expect_quiet(200, "no snoop of cluster 6 and no release before its acknowledge");

    send_ack(6, 100);
    wait_done(entry);
    wait_snoop(request);
    check(request.opcode == MSNP_UNIQUE && request.presence == 16'h0040,
          "the read unique snoops cluster 6 once it has acknowledged");
    send_snoop_done(request, 1'b1, 1'b0, pattern(53));
    wait_data(grant);
    check(grant.cluster == 4'd9 && grant.txn == 8'd7 && grant.state == MST_UC
          && grant.data == pattern(53), "read unique granted UC with cluster 6's line");
    send_ack(9, 7);
    wait_done(int'(request.id));
    tc_lookup(line_b, way);
    check(way.fields.tokens == 4'd8 && way.fields.presence == 16'h0200
          && way.fields.resp_valid && way.fields.responsible == 4'd9,
          "cluster 9 alone holds line B");
  endtask
