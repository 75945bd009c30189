// =============================================================================
// tb_tl_tests_credit_drop.svh : Credits of messages the receiver drops
// =============================================================================

  // ===========================================================================
  // Settings and kinds of drop
  // ===========================================================================
  localparam int unsigned DROP_TIMEOUT = 3000;
  localparam int unsigned DROP_GAP     = 500;
  localparam int unsigned DROP_WAIT    = 2500;
  localparam int unsigned DROP_ROUNDS  = 8;
  localparam int unsigned DROP_EVENTS  = 24;
  localparam int unsigned DROP_IDLE    = 200;
  localparam int unsigned DROP_TAG     = 60;

  localparam int unsigned DROP_NP_RD    = 0;
  localparam int unsigned DROP_NP_WR    = 1;
  localparam int unsigned DROP_NP_SIZE7 = 2;
  localparam int unsigned DROP_NP_ABORT = 3;
  localparam int unsigned DROP_P_WR     = 4;
  localparam int unsigned DROP_P_SIZE7  = 5;

  function automatic int unsigned drop_kind(string name);
    case (name)
      "credit_drop_np_rd":    return DROP_NP_RD;
      "credit_drop_np_wr":    return DROP_NP_WR;
      "credit_drop_np_size7": return DROP_NP_SIZE7;
      "credit_drop_np_abort": return DROP_NP_ABORT;
      "credit_drop_p_wr":     return DROP_P_WR;
      default:                return DROP_P_SIZE7;
    endcase
  endfunction

  // ===========================================================================
  // Injected messages
  // ===========================================================================
  // First chunk of a 16-beat write of 64-byte beats with its 8 data slots.
  // Its next chunk would be BEAT 2, which the source's later chunks never
  // carry, so it stays incomplete until a request of its class ends it.
  function automatic void drop_first_chunk(int unsigned mtype, int unsigned size, output logic [127:0] slots[$]);
    logic [127:0] h = request(mtype, 8, size, BURST_INCR);
    h[15:8]  = mtype == MSG_NP_WR ? 8'(DROP_TAG) : 8'd0;
    h[40:36] = 5'd2;
    h[41]    = 1'b0;
    h[51:48] = 4'd15;
    slots.delete();
    slots.push_back(h);
    for (int i = 0; i < 8; i++) slots.push_back({4{32'hC3C3_0000 | 32'(i)}});
  endfunction

  // A two-slot message: a request malformed by its length or size, or a data
  // chunk at BEAT 15, which no write of the source ever expects next
  function automatic void drop_short(int unsigned mtype, int unsigned size, output logic [127:0] slots[$]);
    logic [127:0] h;
    if (mtype inside {MSG_P_DATA, MSG_NP_DATA}) begin
      h        = header(mtype, 1);
      h[15:8]  = mtype == MSG_NP_DATA ? 8'd63 : 8'd0;
      h[35:32] = 4'd15;
      h[40:36] = 5'd1;
      h[41]    = 1'b1;
    end else begin
      h = request(mtype, 1, size, BURST_INCR);
    end
    slots.delete();
    slots.push_back(h);
    slots.push_back({4{32'h5A5A_5A5A}});
  endfunction

  // A 16-beat INCR write of 64-byte beats with a strobe slot in each of its
  // eight chunks, 72 slots in all, at a given address or on a free page
  function automatic int drop_write(int unsigned id, int unsigned cache, longint unsigned addr = '1);
    int idx;
    if (addr == '1) idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 15, cache, 0, id, 0, 1'b1);
    else idx = make_at(SIDE_A, 1'b1, addr, BURST_INCR, 6, 15, cache, id);
    strobe_last_chunks(idx, 8);
    return idx;
  endfunction

  // ===========================================================================
  // Writes that a drop ended, taken from the stream model
  // ===========================================================================
  bit          drop_map_on;
  int unsigned drop_mapped;

  // A posted write whose message B drops never lands. A non-posted one is
  // answered SLVERR by A's completion timer.
  function automatic int drop_owner(logic [127:0] h);
    int idx;
    foreach (open_txns[SIDE_A][i]) begin
      idx = open_txns[SIDE_A][i];
      if (txns[idx].write && txns[idx].handshaken && part_matches(idx, 0, 1'b1, h)) return idx;
    end

    // A write that the timer answered before its request left A
    for (int i = int'(txn_count) - 1; i >= 0; i--) begin
      if (txns[i].side != SIDE_A || !txns[i].write || !txns[i].handshaken || txns[i].parts_issued != 0) continue;
      if (txns[i].responded && h[7:4] == MSG_NP_WR && part_matches(i, 0, 1'b1, h)) return i;
    end
    return -1;
  endfunction

  function automatic void drop_ended(logic [127:0] h);
    int idx = drop_owner(h);
    if (idx >= 0) begin
      if (h[7:4] == MSG_P_WR) begin
        revert_write(idx);
      end else begin
        txns[idx].drop_part = 0;
        txns[idx].late_ok   = 1'b1;
        revert_part(idx);

        // Never issued, so it holds back no later write of its ID
        foreach (issue_pending[SIDE_A][j]) begin
          if (issue_pending[SIDE_A][j] == idx) begin
            issue_pending[SIDE_A].delete(j);
            break;
          end
        end
      end
      drop_mapped++;
      if ($test$plusargs("trace")) $display("TRACE %0d dropped at B: %s", now(), txn_text(idx));
      return;
    end
    tl_error($sformatf("a write ended at B matches no open write of A: type %0h ID %0h addr %0h", h[7:4], h[31:16], h[127:64]));
  endfunction

  always @(posedge clk) begin
    if (drop_map_on) while (stream_ended[SIDE_A].size() != 0) drop_ended(stream_ended[SIDE_A].pop_front());
    else stream_ended[SIDE_A].delete();
  end

  // ===========================================================================
  // Credit balance at the slot streams
  // ===========================================================================
  // Both ends idle, and no message at either tx_axis for DROP_IDLE cycles
  task automatic drop_idle(longint unsigned limit);
    longint unsigned deadline = now() + limit;
    wait_quiet(limit);
    while ((now() - tx_last_msg_at[SIDE_A] < DROP_IDLE || now() - tx_last_msg_at[SIDE_B] < DROP_IDLE) && now() < deadline)
      @(posedge clk);
  endtask

  // The receiver's running counts equal what its peer consumed plus what the
  // bench injected, and the counts the peer receives bring its available
  // credit back to the grant
  function automatic void drop_balance(string where);
    string       kinds[4] = '{"P header", "P data", "NP header", "NP data"};
    int unsigned used;
    int unsigned freed;
    int unsigned seen;
    int unsigned grant;
    int unsigned injected;
    int unsigned expected;
    for (int unsigned dir = 0; dir < SIDES; dir++) begin
      for (int k = 0; k < 4; k++) begin
        used     = dir == SIDE_A ? u_mon_a.consumed[k] : u_mon_b.consumed[k];
        seen     = dir == SIDE_A ? u_mon_a.freed[k] : u_mon_b.freed[k];
        grant    = dir == SIDE_A ? u_mon_a.cap[k] : u_mon_b.cap[k];
        freed    = dir == SIDE_A ? u_mon_b.own_last[k] : u_mon_a.own_last[k];
        injected = stream_inj_credit[dir][k];
        expected = (used + injected) % 4096;
        if (freed != expected || seen != used)
          $display("MEASURE %s %s to %s %s: consumed %0d, injected %0d, freed by the receiver %0d, available %0d of %0d",
                   test_name, dir == SIDE_A ? "A" : "B", dir == SIDE_A ? "B" : "A", kinds[k], used, injected, freed,
                   (grant + seen + 4096 - used) % 4096, grant);
        if (freed != expected)
          tl_error($sformatf("%s: the credit updates of %s count %0d %s credits freed, expected %0d (%0d consumed by %s, %0d injected)",
                             where, dir == SIDE_A ? "B" : "A", freed, kinds[k], expected, used, dir == SIDE_A ? "A" : "B",
                             injected));
        else if (seen != used)
          tl_error($sformatf("%s: %s available %s credit %0d once idle, expected the grant of %0d", where,
                             dir == SIDE_A ? "A's" : "B's", kinds[k], (grant + seen + 4096 - used) % 4096, grant));
      end
    end
  endfunction

  task automatic drop_counters(string where, logic [31:0] malformed_before, int unsigned fewest, int unsigned most);
    logic [31:0] malformed;
    counter(SIDE_B, CNT_MALFORMED, malformed);
    $display("MEASURE %s MALFORMED at B grew by %0d, expected %0d to %0d", where, malformed - malformed_before, fewest, most);
    if (malformed - malformed_before < fewest || malformed - malformed_before > most)
      tl_error($sformatf("%s: MALFORMED at B grew by %0d, expected %0d to %0d", where, malformed - malformed_before, fewest,
                         most));
  endtask

  // ===========================================================================
  // A non-posted 16-beat write ended at B, then the same write again
  // ===========================================================================
  task automatic test_credit_drop_np(int unsigned kind);
    int           first;
    int           second;
    int           read;
    longint       limit;
    logic [127:0] slots[$];
    logic [31:0]  malformed_before;
    logic [31:0]  aborted;
    start(200000);
    apb_write(SIDE_A, REG_CPL_TIMEOUT, DROP_TIMEOUT);
    counter(SIDE_B, CNT_MALFORMED, malformed_before);

    // The message lands behind the write's first NP_DATA, or that NP_DATA is cut
    case (kind)
      DROP_NP_RD:    drop_short(MSG_NP_RD, 2, slots);
      DROP_NP_WR:    drop_first_chunk(MSG_NP_WR, 6, slots);
      DROP_NP_SIZE7: drop_first_chunk(MSG_NP_WR, 7, slots);
      default:       slots.delete();
    endcase
    if (kind == DROP_NP_ABORT) begin
      stream_cut_type[SIDE_A] = MSG_NP_DATA;
    end else begin
      stream_after_slots[SIDE_A] = slots;
      stream_after_id[SIDE_A]    = 0;
      stream_after_skip[SIDE_A]  = 0;
      stream_after_type[SIDE_A]  = MSG_NP_DATA;
    end

    first = drop_write(0, 4'b0000);
    txns[first].drop_part = 0;
    submit(first);
    while (!txns[first].handshaken) @(posedge clk);
    revert_part(first);

    // A's completion timer answers the ended write
    wait_done(first, 2 * DROP_TIMEOUT + 16 + 200);
    if (kind == DROP_NP_ABORT ? stream_cuts[SIDE_A] != 1 : stream_after_type[SIDE_A] >= 0)
      tl_error("the stream model placed no drop in the write");
    if (txns[first].responded && txns[first].t_resp - txns[first].t_req < DROP_TIMEOUT)
      tl_error($sformatf("ended write answered %0d cycles after its AW, before the timeout, %s",
                         txns[first].t_resp - txns[first].t_req, txn_text(first)));
    $display("MEASURE %s first write BRESP %0d, %0d cycles after its AW", test_name, txns[first].got_resp,
             txns[first].t_resp - txns[first].t_req);

    // The same write again and a one-beat read
    repeat (DROP_GAP) @(posedge clk);
    second = drop_write(1, 4'b0000, txns[first].addr);
    read   = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 0, 4'b0010, 0, 2);
    submit(second);
    submit(read);
    wait_done(read, DROP_WAIT);
    limit = now() + DROP_WAIT;
    while (txns[second].t_far_issue < 0 && now() < limit) @(posedge clk);
    if (txns[second].t_far_issue < 0)
      tl_error($sformatf("second write not at B's manager port %0d cycles after its submission, %s",
                         now() - txns[second].t_submit, txn_text(second)));
    wait_done(second, DROP_WAIT);
    if (txns[second].responded && txns[read].responded)
      $display("MEASURE %s second write BRESP %0d after %0d cycles, read answered after %0d", test_name,
               txns[second].got_resp, txns[second].t_resp - txns[second].t_submit, txns[read].t_resp - txns[read].t_submit);

    drop_idle(3 * DROP_TIMEOUT);
    drop_balance("after the second write");

    // The ended write and its six later chunks, and the message that ended it
    if (kind == DROP_NP_ABORT) begin
      counter(SIDE_B, CNT_ABORTED, aborted);
      if (aborted != 1) tl_error($sformatf("ABORTED at B = %0d, expected 1", aborted));
      drop_counters(test_name, malformed_before, 7, 7);
    end else begin
      drop_counters(test_name, malformed_before, kind == DROP_NP_WR ? 8 : 7, 8);
    end
    expect_counter(SIDE_A, CNT_TIMEOUT, 1, "TIMEOUT");
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // A posted 16-beat write ended at B, then the same write again, in rounds
  // ===========================================================================
  task automatic test_credit_drop_p(int unsigned kind);
    int           first;
    int           second;
    longint       limit;
    logic [127:0] slots[$];
    logic [31:0]  malformed_before;
    bit           stuck = 1'b0;
    start(300000);
    for (int round = 0; round < DROP_ROUNDS && !stuck; round++) begin
      counter(SIDE_B, CNT_MALFORMED, malformed_before);
      drop_first_chunk(MSG_P_WR, kind == DROP_P_SIZE7 ? 7 : 6, slots);
      stream_after_slots[SIDE_A] = slots;
      stream_after_id[SIDE_A]    = 0;
      stream_after_skip[SIDE_A]  = 0;
      stream_after_type[SIDE_A]  = MSG_P_DATA;

      first = drop_write(0, 4'b0011);
      submit(first);
      while (!txns[first].handshaken) @(posedge clk);
      revert_write(first);
      wait_done(first, DROP_WAIT);
      limit = now() + DROP_WAIT;
      while (stream_after_type[SIDE_A] >= 0 && now() < limit) @(posedge clk);
      if (stream_after_type[SIDE_A] >= 0) begin
        tl_error($sformatf("round %0d: the injected P_WR never followed the write's first P_DATA", round));
        stream_after_type[SIDE_A] = -1;
      end

      // The same write again must land at B
      repeat (DROP_GAP) @(posedge clk);
      second = drop_write(1, 4'b0011, txns[first].addr);
      submit(second);
      wait_done(second, DROP_WAIT);
      limit = now() + DROP_WAIT;
      while (txns[second].parts_done == 0 && now() < limit) @(posedge clk);
      if (txns[second].parts_done == 0) begin
        tl_error($sformatf("round %0d: second posted write not answered at B's manager port %0d cycles after its submission, %s",
                           round, now() - txns[second].t_submit, txn_text(second)));
        stuck = 1'b1;
      end else begin
        $display("MEASURE %s round %0d second write landed %0d cycles after its submission", test_name, round,
                 txns[second].t_far_done - txns[second].t_submit);
      end

      drop_idle(stuck ? 2000 : 20000);
      drop_balance($sformatf("round %0d", round));
      drop_counters($sformatf("%s round %0d", test_name, round), malformed_before, kind == DROP_P_WR ? 8 : 7, 8);
    end
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Mixed traffic with drops at B
  // ===========================================================================
  // Messages slipped in between A's messages, and cuts of A's write chunks
  task automatic drop_event();
    int unsigned  what = $urandom_range(8);
    int unsigned  types[4] = '{MSG_P_DATA, MSG_NP_DATA, MSG_P_WR, MSG_NP_WR};
    logic [127:0] slots[$];
    longint       limit;
    case (what)
      0:       drop_short(MSG_NP_RD, 2, slots);
      1:       drop_short(MSG_NP_WR, 7, slots);
      2:       drop_short(MSG_P_WR, 7, slots);
      3:       drop_short(MSG_P_DATA, 0, slots);
      4:       drop_short(MSG_NP_DATA, 0, slots);
      default: slots.delete();
    endcase
    if (slots.size() != 0) begin
      foreach (slots[i]) stream_inject[SIDE_A].push_back(slots[i]);
      limit = now() + 2000;
      while (stream_inject[SIDE_A].size() != 0 && now() < limit) @(posedge clk);
    end else begin
      stream_cut_type[SIDE_A] = types[what - 5];
      limit = now() + 2000;
      while (stream_cut_type[SIDE_A] >= 0 && now() < limit) @(posedge clk);
      stream_cut_type[SIDE_A] = -1;
    end
  endtask

  task automatic test_credit_drop_random();
    int          idx;
    int          last[$];
    int unsigned events;
    if (!$value$plusargs("drop_events=%d", events)) events = DROP_EVENTS;
    start(1500000);
    rough(33);
    gen_relaxed_pct = 20;
    gen_ids         = 16;
    gen_max_len     = 15;
    apb_write(SIDE_A, REG_CPL_TIMEOUT, DROP_TIMEOUT);
    apb_write(SIDE_B, REG_CPL_TIMEOUT, DROP_TIMEOUT);
    drop_map_on = 1'b1;
    fork
      traffic(2000, 24, 1, 1, 5, 50);
      for (int unsigned k = 0; k < events; k++) begin
        repeat (300 + $urandom_range(500)) @(posedge clk);
        drop_event();
      end
    join
    if (stream_inject[SIDE_A].size() != 0) tl_error("injected messages still waiting in the stream model");

    // A request of each class after the last drop, so that no write stays
    // incomplete at B
    idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 3, 4'b0011, 0, 0);
    submit(idx);
    last.push_back(idx);
    idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 3, 4'b0010, 0, 1);
    submit(idx);
    last.push_back(idx);
    idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 3, 4'b0010, 0, 2);
    submit(idx);
    last.push_back(idx);
    wait_answered(last, 4 * DROP_TIMEOUT);
    drop_idle(100000);
    $display("MEASURE %s %0d transactions, %0d writes dropped at B, %0d cuts", test_name, txn_count, drop_mapped,
             stream_cuts[SIDE_A]);
    drop_balance("at the end");
    drop_map_on = 1'b0;
    finish_test(1'b0);
  endtask
