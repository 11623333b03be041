// =============================================================================
// tb_req_tracker_cases.svh : directed cases of the tracker testbench
// =============================================================================

  // ===========================================================================
  // Misses that broadcast
  // ===========================================================================

  task automatic test_read_miss();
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

  task automatic test_write_miss();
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

  task automatic test_local_hit();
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

  task automatic test_chain();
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

  task automatic test_timeout();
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

  task automatic test_late_tokens();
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

  task automatic test_evict_last();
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

  task automatic test_wb_responsible();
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

  task automatic test_wb_handoff();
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

  task automatic test_clean_unique();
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
  task automatic test_unique_from_owner();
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

  task automatic test_throughput();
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
