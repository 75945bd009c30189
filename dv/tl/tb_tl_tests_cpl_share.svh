// =============================================================================
// tb_tl_tests_cpl_share.svh : Completion latency in shared receive beats
// =============================================================================

  // ===========================================================================
  // Port and beat logs of both ends
  // ===========================================================================
  // RREADY and BREADY are held high in these tests, so each R beat and each B
  // is taken in the first cycle of its valid
  bit          share_log_on;
  longint      share_r_at[SIDES][$];
  int unsigned share_r_id[SIDES][$];
  longint      share_b_at[SIDES][$];
  int unsigned share_b_id[SIDES][$];
  bit          share_b_used[SIDES][$];
  string       share_beat_text[SIDES][longint];
  string       share_beats[SIDES][$];
  longint      share_beat_at[SIDES][$];
  bit          share_patterns[SIDES][64];
  bit          share_not_ready;

  function automatic string msg_name(logic [3:0] mtype);
    case (mtype)
      MSG_P_WR:    return "P_WR";
      MSG_P_DATA:  return "P_DATA";
      MSG_NP_WR:   return "NP_WR";
      MSG_NP_DATA: return "NP_DATA";
      MSG_NP_RD:   return "NP_RD";
      MSG_CPL_WR:  return "CPL_WR";
      MSG_CPL_RD:  return "CPL_RD";
      MSG_INIT:    return "INIT";
      MSG_CREDIT:  return "CREDIT";
      default:     return $sformatf("TYPE_%0h", mtype);
    endcase
  endfunction

  // A beat as its slots: the type of each message start, "d" for the others
  function automatic string beat_text(logic [DATA_W-1:0] data, logic [AXIS_KEEP_W-1:0] keep,
                                      logic [AXIS_RX_USER_W-1:0] user);
    string text = "";
    for (int s = 0; s < 4; s++) begin
      if (!keep[16*s]) break;
      if (s != 0) text = {text, " "};
      text = {text, user[s] ? msg_name(data[128*s+4+:4]) : "d"};
    end
    return text;
  endfunction

  always @(posedge clk) begin
    int unsigned count;
    for (int s = 0; s < SIDES; s++) begin
      if (!share_log_on) continue;
      if (s_rvalid[s] && !s_rready[s]) share_not_ready = 1'b1;
      if (s_bvalid[s] && !s_bready[s]) share_not_ready = 1'b1;
      if (s_rvalid[s] && s_rready[s]) begin
        share_r_at[s].push_back(now());
        share_r_id[s].push_back(s_rid[s]);
      end
      if (s_bvalid[s] && s_bready[s]) begin
        share_b_at[s].push_back(now());
        share_b_id[s].push_back(s_bid[s]);
        share_b_used[s].push_back(1'b0);
      end
      if (rx_tvalid[s] && rx_tready[s] && !rx_tuser[s][AXIS_ABORT_BIT]) begin
        share_beat_text[s][now()] = beat_text(rx_tdata[s], rx_tkeep[s], rx_tuser[s]);
        share_beats[s].push_back(share_beat_text[s][now()]);
        share_beat_at[s].push_back(now());
        count = 0;
        for (int k = 0; k < 4; k++) if (rx_tkeep[s][16*k]) count++;
        if (count != 0) share_patterns[s][(count - 1) << 4 | int'(rx_tuser[s][3:0])] = 1'b1;
      end
    end
  end

  function automatic void share_clear();
    for (int s = 0; s < SIDES; s++) begin
      share_r_at[s].delete();
      share_r_id[s].delete();
      share_b_at[s].delete();
      share_b_id[s].delete();
      share_b_used[s].delete();
      share_beat_text[s].delete();
      share_beats[s].delete();
      share_beat_at[s].delete();
      tx_log[s].delete();
      rx_log[s].delete();
    end
    share_not_ready = 1'b0;
  endfunction

  // ===========================================================================
  // Bound of each completion
  // ===========================================================================
  // A completion is judged when no wait of the requester's posted-write rule
  // can apply to it: its request was relaxed, or no posted write arrived at
  // this end ahead of it since the logs were cleared. Its R beats are the
  // next of its ID and its B the first of its ID after its last slot. Its
  // first valid must come within the limit of the beat holding its last
  // slot, or one cycle after the latest earlier transfer on its channel that
  // belongs to an earlier completion or to no completion, when that is later.
  localparam int unsigned SHARE_R = 0;
  localparam int unsigned SHARE_B = 1;

  string       share_channel_names[2] = '{"RVALID", "BVALID"};
  longint      share_worst[SIDES][2];
  longint      share_worst_behind[SIDES][2];
  int unsigned share_clean[SIDES][2];
  int unsigned share_behind[SIDES][2];
  int unsigned share_waived[SIDES][2];
  int unsigned share_late[SIDES][2];

  function automatic void share_reset_counts();
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < 2; c++) begin
        share_worst[s][c]        = 0;
        share_worst_behind[s][c] = 0;
        share_clean[s][c]        = 0;
        share_behind[s][c]       = 0;
        share_waived[s][c]       = 0;
        share_late[s][c]         = 0;
      end
    end
  endfunction

  function automatic string share_beat_at_text(int unsigned side, longint at);
    if (!share_beat_text[side].exists(at)) return "?";
    return share_beat_text[side][at];
  endfunction

  // Returns the number of completions that missed their bound
  function automatic int unsigned share_judge(int unsigned side, string text, bit verbose);
    logic [127:0] h;
    int           cpls[$];
    int           first[$];
    int           r_owner[$];
    int           b_owner[$];
    int           r_by_id[256][$];
    int           b_by_id[256][$];
    int unsigned  id;
    int unsigned  missed      = 0;
    int unsigned  channel;
    int unsigned  later;
    int           pick;
    int           j;
    bit           posted_seen = 1'b0;
    bit           applies[$];
    longint       stop;
    longint       valid_at;
    longint       prev;
    longint       bound;
    longint       waited;
    longint       latency;
    string        what;
    string        relaxed;

    // Transfers of each ID in the order they were taken
    foreach (share_r_at[side][k]) begin
      r_owner.push_back(-1);
      r_by_id[share_r_id[side][k] % 256].push_back(k);
    end
    foreach (share_b_at[side][k]) begin
      b_owner.push_back(-1);
      b_by_id[share_b_id[side][k] % 256].push_back(k);
    end

    // Completions in arrival order, each with its first transfer
    foreach (rx_log[side][i]) begin
      h = rx_log[side][i].hdr;
      if (h[7:4] inside {MSG_P_WR, MSG_P_DATA}) posted_seen = 1'b1;
      if (!(h[7:4] inside {MSG_CPL_RD, MSG_CPL_WR})) continue;
      id   = h[31:16] % 256;
      pick = -1;
      if (h[7:4] == MSG_CPL_RD) begin
        if (r_by_id[id].size() < h[40:36]) begin
          tl_error($sformatf("side %0d: %s read completion %0d (ID %0d, tag %0d) without its %0d R beats", side, text,
                             i, h[31:16], h[15:8], h[40:36]));
          missed++;
          continue;
        end
        pick = r_by_id[id][0];
        for (int n = 0; n < h[40:36]; n++) r_owner[r_by_id[id].pop_front()] = cpls.size();
      end else begin
        while (b_by_id[id].size() != 0 && share_b_at[side][b_by_id[id][0]] <= rx_log[side][i].stop)
          void'(b_by_id[id].pop_front());
        if (b_by_id[id].size() == 0) begin
          tl_error($sformatf("side %0d: %s write completion %0d (ID %0d, tag %0d) without its B", side, text, i,
                             h[31:16], h[15:8]));
          missed++;
          continue;
        end
        pick = b_by_id[id].pop_front();
        b_owner[pick] = cpls.size();
      end
      cpls.push_back(i);
      first.push_back(pick);
      applies.push_back(h[43] || !posted_seen);
    end

    foreach (cpls[c]) begin
      h       = rx_log[side][cpls[c]].hdr;
      stop    = rx_log[side][cpls[c]].stop;
      channel = h[7:4] == MSG_CPL_RD ? SHARE_R : SHARE_B;
      if (!applies[c]) begin
        share_waived[side][channel]++;
        continue;
      end

      // The latest earlier transfer on the channel that may go first
      later = 0;
      j     = first[c] - 1;
      while (j >= 0 && (channel == SHARE_R ? r_owner[j] : b_owner[j]) > c) begin
        later++;
        j--;
      end
      if (channel == SHARE_R) begin
        valid_at = share_r_at[side][first[c]];
        prev     = j >= 0 ? share_r_at[side][j] : -1;
      end else begin
        valid_at = share_b_at[side][first[c]];
        prev     = j >= 0 ? share_b_at[side][j] : -1;
      end

      // Each cycle in which the channel carries a transfer that is not of a
      // later completion is a cycle of waiting, which the bound leaves out
      waited = 0;
      if (channel == SHARE_R) begin
        foreach (share_r_at[side][k]) begin
          if (r_owner[k] < c && share_r_at[side][k] > stop
              && share_r_at[side][k] < valid_at)
            waited++;
        end
      end else begin
        foreach (share_b_at[side][k]) begin
          if (b_owner[k] < c && share_b_at[side][k] > stop
              && share_b_at[side][k] < valid_at)
            waited++;
        end
      end
      bound = stop + LATENCY_LIMIT + waited;
      latency = valid_at - stop;
      relaxed = h[43] ? " relaxed" : "";
      what    = $sformatf("%s %s ID %0d tag %0d%s, header at slot %0d in cycle %0d [%s], last slot in cycle %0d [%s], first %s in cycle %0d",
                          text, msg_name(h[7:4]), h[31:16], h[15:8], relaxed, rx_log[side][cpls[c]].slot,
                          rx_log[side][cpls[c]].start, share_beat_at_text(side, rx_log[side][cpls[c]].start), stop,
                          share_beat_at_text(side, stop), share_channel_names[channel], valid_at);
      if (later != 0) what = {what, $sformatf(", after %0d transfers of completions that arrived later", later)};
      if (prev > stop) begin
        share_behind[side][channel]++;
        if (latency > share_worst_behind[side][channel]) share_worst_behind[side][channel] = latency;
        what = {what, $sformatf(", channel busy until cycle %0d, %0d cycles waited", prev, waited)};
      end else begin
        share_clean[side][channel]++;
        if (latency > share_worst[side][channel]) share_worst[side][channel] = latency;
      end
      if (valid_at > bound || latency <= 0) begin
        missed++;
        share_late[side][channel]++;
        tl_error($sformatf("side %0d: %0d cycles to the first %s, bound %0d: %s", side, latency,
                           share_channel_names[channel], bound - stop, what));
      end else if (verbose) begin
        $display("PATH side %0d: %0d cycles to the first %s, bound %0d: %s", side, latency,
                 share_channel_names[channel], bound - stop, what);
      end
    end
    return missed;
  endfunction

  // ===========================================================================
  // Directed beat shapes
  // ===========================================================================
  // reqs: A's requests in order, 8 cycles apart. W<id> is a one-beat
  // non-posted write of 4 bytes with AWCACHE 0, R<id>x<n> an INCR read of n
  // beats of 16 bytes, and a trailing r sets AxUSER[0].
  // helpers: B's requests to A. N is a 4-byte read, W a 16-byte non-posted
  // write and P a 16-byte posted write, sent at the start (@s), after B's
  // credit update for A's requests (@c) or after B's completions (@e).
  // beats: the receive beats at A from the group's first message on, "|"
  // between beats.
  typedef struct {
    string name;
    string reqs;
    string helpers;
    string beats;
  } share_case_t;

  share_case_t share_cases[$];

  function automatic void share_add(string name, string reqs, string helpers, string beats);
    share_cases.push_back('{name: name, reqs: reqs, helpers: helpers, beats: beats});
  endfunction

  function automatic void share_split(string text, byte separator, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == separator) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, text.substr(i, i)};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic int share_type(string name);
    for (int t = 0; t < 16; t++) if (msg_name(4'(t)) == name) return t;
    return -1;
  endfunction

  function automatic int share_helper(string word);
    int idx = -1;
    case (word.getc(0))
      "N": idx = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 0, 6, 0, 1'b1);
      "W": idx = make(SIDE_B, 1'b1, REGION_MEM, BURST_INCR, 4, 0, 4'b0010, 0, 6, 0, 1'b1);
      "P": idx = make(SIDE_B, 1'b1, REGION_MEM, BURST_INCR, 4, 0, 4'b0011, 0, 6, 0, 1'b1);
      default: tl_error($sformatf("helper %s not known", word));
    endcase
    if (idx >= 0) submit(idx);
    return idx;
  endfunction

  function automatic int share_request(string word);
    bit    relaxed = word.getc(word.len() - 1) == "r";
    string body    = relaxed ? word.substr(0, word.len() - 2) : word;
    int    cut;
    int    idx     = -1;
    if (body.getc(0) == "W") begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 0, 4'b0000, relaxed, body.substr(1, body.len() - 1).atoi(), 0,
                 1'b1);
    end else if (body.getc(0) == "R") begin
      cut = -1;
      for (int i = 0; i < body.len(); i++) if (body.getc(i) == "x") cut = i;
      if (cut > 1)
        idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 4, body.substr(cut + 1, body.len() - 1).atoi() - 1, 4'b0010,
                   relaxed, body.substr(1, cut - 1).atoi(), 0, 1'b1);
    end
    if (idx < 0) tl_error($sformatf("request %s not known", word));
    else submit(idx);
    return idx;
  endfunction

  function automatic longint share_cpls_sent();
    return tx_type_msgs[SIDE_B][MSG_CPL_RD] + tx_type_msgs[SIDE_B][MSG_CPL_WR];
  endfunction

  task automatic run_share_case(share_case_t c);
    string       words[$];
    string       beats[$];
    string       slots[$];
    string       helpers[$];
    int          list[$];
    int          idx;
    int          found;
    int          first_type = -1;
    int unsigned msgs       = 0;
    int unsigned cpls       = 0;
    longint      limit;
    longint      credits_before;
    longint      cpls_before;

    // Idle pair, no message at either end for twice the 24 cycles within
    // which a credit update starts
    wait_quiet(20000);
    limit = now() + 2000;
    while ((now() - tx_last_msg_at[SIDE_A] < 48 || now() - tx_last_msg_at[SIDE_B] < 48) && now() < limit)
      @(posedge clk);
    share_clear();
    share_log_on = 1'b1;
    msg_log_on   = 1'b1;

    // The group of B's messages to A, and its beats
    share_split(c.beats, "|", beats);
    stream_group_plan[SIDE_B].delete();
    foreach (beats[b]) begin
      share_split(beats[b], " ", slots);
      stream_group_plan[SIDE_B].push_back(slots.size());
      foreach (slots[k]) begin
        if (slots[k] == "d") continue;
        if (first_type < 0) first_type = share_type(slots[k]);
        if (slots[k] == "CPL_RD" || slots[k] == "CPL_WR") cpls++;
        msgs++;
      end
    end
    if (first_type < 0) begin
      tl_error($sformatf("case %s: no message in its beats", c.name));
      return;
    end
    stream_group_types[SIDE_B] = 16'(1 << first_type);
    stream_group_msgs[SIDE_B]  = msgs;
    credits_before             = tx_type_msgs[SIDE_B][MSG_CREDIT];
    cpls_before                = share_cpls_sent();

    share_split(c.helpers, " ", helpers);
    foreach (helpers[i]) begin
      if (helpers[i].substr(1, 2) != "@s") continue;
      idx = share_helper(helpers[i]);
      if (idx >= 0) list.push_back(idx);
    end

    share_split(c.reqs, " ", words);
    foreach (words[i]) begin
      if (i != 0) repeat (8) @(posedge clk);
      idx = share_request(words[i]);
      if (idx >= 0) list.push_back(idx);
    end

    limit = now() + 400;
    foreach (helpers[i]) begin
      if (helpers[i].substr(1, 2) != "@c") continue;
      while (tx_type_msgs[SIDE_B][MSG_CREDIT] == credits_before && now() < limit) @(posedge clk);
      idx = share_helper(helpers[i]);
      if (idx >= 0) list.push_back(idx);
    end
    limit = now() + 2000;
    foreach (helpers[i]) begin
      if (helpers[i].substr(1, 2) != "@e") continue;
      while (share_cpls_sent() < cpls_before + cpls && now() < limit) @(posedge clk);
      idx = share_helper(helpers[i]);
      if (idx >= 0) list.push_back(idx);
    end

    foreach (list[i]) wait_done(list[i], 5000);
    wait_quiet(5000);
    repeat (60) @(posedge clk);
    share_log_on = 1'b0;
    msg_log_on   = 1'b0;
    if (stream_group_msgs[SIDE_B] != 0) tl_error($sformatf("case %s: the group of B's messages never formed", c.name));
    stream_group_msgs[SIDE_B] = 0;
    if (share_not_ready) tl_error($sformatf("case %s: RREADY or BREADY low at A", c.name));

    // The beats as planned, at A's rx_axis
    found = -1;
    foreach (share_beats[SIDE_A][i]) begin
      if (share_beats[SIDE_A][i] != beats[0]) continue;
      found = i;
      break;
    end
    if (found < 0 || found + beats.size() > share_beats[SIDE_A].size()) begin
      tl_error($sformatf("case %s: beat [%s] not seen at A's rx_axis", c.name, beats[0]));
    end else begin
      foreach (beats[b]) begin
        if (share_beats[SIDE_A][found+b] != beats[b])
          tl_error($sformatf("case %s: beat %0d at A's rx_axis is [%s], expected [%s]", c.name, b,
                             share_beats[SIDE_A][found+b], beats[b]));
      end
    end

    $display("CASE %s: beats [%s] from cycle %0d", c.name, c.beats, found >= 0 ? share_beat_at[SIDE_A][found] : -1);
    void'(share_judge(SIDE_A, $sformatf("case %s:", c.name), 1'b1));
    for (int k = 0; k < 2; k++) begin
      if (share_waived[SIDE_A][k] != 0)
        tl_error($sformatf("case %s: %0d completions behind a posted write that was not relaxed", c.name,
                           share_waived[SIDE_A][k]));
      share_waived[SIDE_A][k] = 0;
    end
  endtask

  // The cases of each test
  function automatic void share_fill(string test);
    share_cases.delete();
    case (test)
      "cpl_share_report": begin
        share_add("report_1", "R2x3 W1", "", "CPL_RD d d d|CPL_WR");
        share_add("report_2", "R2x2 W1", "", "CPL_RD d d CPL_WR");
        share_add("report_3", "W1 R2x2", "", "CPL_WR CPL_RD d d");
        share_add("report_4", "R2x1 W1", "", "CPL_RD d CPL_WR");
      end
      "cpl_share_starts": begin
        share_add("credit_wr", "W1", "", "CREDIT CPL_WR");
        share_add("credit_rd", "R2x2", "", "CREDIT CPL_RD d d");
        share_add("credit_rd_span", "R2x4", "", "CREDIT CPL_RD d d|d d");
        share_add("np_rd_credit_wr", "W1", "N@s", "NP_RD CREDIT CPL_WR");
        share_add("np_rd_credit_rd", "R2x1", "N@s", "NP_RD CREDIT CPL_RD d");
        share_add("np_rd2_credit_wr", "W1", "N@s N@s", "NP_RD NP_RD CREDIT CPL_WR");
        share_add("np_rd2_credit_rd_span", "R2x2", "N@s N@s", "NP_RD NP_RD CREDIT CPL_RD|d d");
        share_add("np_wr_wr", "W1", "W@c", "NP_WR d CPL_WR");
        share_add("np_wr_rd", "R2x1", "W@c", "NP_WR d CPL_RD d");
        share_add("p_wr_relaxed_wr", "W1r", "P@c", "P_WR d CPL_WR");
        share_add("p_wr_relaxed_rd", "R2x1r", "P@c", "P_WR d CPL_RD d");
        share_add("p_wr_np_rd_relaxed_wr", "W1r", "P@c N@c", "P_WR d NP_RD CPL_WR");
        share_add("p_wr_relaxed_rd_span", "R2x3r", "P@c", "P_WR d CPL_RD d|d d");
      end
      "cpl_share_ends": begin
        share_add("rd_tail_np_rd", "R2x4", "N@e", "CPL_RD d d d|d NP_RD");
        share_add("rd_tail_np_rd3", "R2x4", "N@e N@e N@e", "CPL_RD d d d|d NP_RD NP_RD NP_RD");
        share_add("wr_np_rd", "W1", "N@e", "CPL_WR NP_RD");
        share_add("wr_np_rd3", "W1", "N@e N@e N@e", "CPL_WR NP_RD NP_RD NP_RD");
        share_add("rd_np_rd2", "R2x1", "N@e N@e", "CPL_RD d NP_RD NP_RD");
        share_add("rd_tail_wr_np_rd", "R2x4 W1", "N@e", "CPL_RD d d d|d CPL_WR NP_RD");
        share_add("rd_tail_wr_span", "R2x4 W1", "", "CPL_RD d d|d d CPL_WR");
        share_add("wr_p_wr", "W1", "P@e", "CPL_WR P_WR d");
        share_add("rd_p_wr", "R2x1", "P@e", "CPL_RD d P_WR d");
      end
      "cpl_share_channel": begin
        share_add("wr_wr", "W1 W3", "", "CPL_WR CPL_WR");
        share_add("wr4", "W1 W3 W5 W7", "", "CPL_WR CPL_WR CPL_WR CPL_WR");
        share_add("rd_rd", "R2x1 R4x1", "", "CPL_RD d CPL_RD d");
        share_add("rd_rd_one_id", "R2x1 R2x1", "", "CPL_RD d CPL_RD d");
        share_add("rd_rd_span", "R2x2 R4x2", "", "CPL_RD d d CPL_RD|d d");
        share_add("rd3_rd", "R2x3 R4x2", "", "CPL_RD d d d|CPL_RD d d");
        share_add("wr_rd_wr", "W1 R2x1 W3", "", "CPL_WR CPL_RD d CPL_WR");
        share_add("rd_wr_rd", "R2x1 W1 R4x1", "", "CPL_RD d CPL_WR CPL_RD|d");
      end
      default: tl_error($sformatf("no cases for %s", test));
    endcase
  endfunction

  task automatic test_cpl_share(string test);
    start(400000);
    u_mgr_a.w_lead_pct = 100;
    u_mgr_b.w_lead_pct = 100;

    // Far responses 60 cycles after the request, past the 24 cycles within
    // which the credit update for the request starts
    for (int s = 0; s < SIDES; s++) begin
      mem_lat_min[s] = 60;
      mem_lat_max[s] = 60;
    end
    share_reset_counts();
    share_fill(test);
    foreach (share_cases[i]) run_share_case(share_cases[i]);
    for (int k = 0; k < 2; k++)
      $display("MEASURE %s_rx_to_%s %0d cycles (limit %0d) over %0d completions, %0d after a busy channel (worst %0d), %0d late",
               test, share_channel_names[k], share_worst[SIDE_A][k], LATENCY_LIMIT, share_clean[SIDE_A][k],
               share_behind[SIDE_A][k], share_worst_behind[SIDE_A][k], share_late[SIDE_A][k]);
    wait_quiet(20000);
    finish_test();
  endtask

  // ===========================================================================
  // Random traffic in packed receive beats
  // ===========================================================================
  // Both ends send reads and writes of up to 16 beats while both streams pack
  // slots into beats of 1 to 4 at random. No write is posted in the first
  // phase, so every completion is judged. The second phase adds posted
  // writes, and every request is relaxed so that its completion is judged.
  task automatic test_cpl_share_random(int unsigned count);
    int unsigned missed   = 0;
    int unsigned patterns;
    start(3000000);
    gen_ids     = 16;
    gen_max_len = 15;
    for (int s = 0; s < SIDES; s++) begin
      mem_lat_min[s]        = 1;
      mem_lat_max[s]        = 30;
      mem_interleave_pct[s] = 30;
      mem_rvalid_pct[s]     = 90;
      stream_delay[s]       = 33;
      stream_pack_wait[s]   = 6;
    end
    share_reset_counts();
    for (int s = 0; s < SIDES; s++) share_patterns[s] = '{default: 1'b0};
    share_clear();
    share_log_on = 1'b1;
    msg_log_on   = 1'b1;

    gen_buf_pct     = 0;
    gen_relaxed_pct = 30;
    traffic(count, 24, 1, 1, 5, 50);
    wait_quiet(200000);

    gen_buf_pct     = 50;
    gen_relaxed_pct = 100;
    traffic(count, 24, 1, 1, 5, 50);
    wait_quiet(200000);
    repeat (60) @(posedge clk);
    share_log_on = 1'b0;
    msg_log_on   = 1'b0;
    if (share_not_ready) tl_error("RREADY or BREADY low at a subordinate port");

    for (int s = 0; s < SIDES; s++) begin
      missed += share_judge(s, "random:", 1'b0);
      for (int k = 0; k < 2; k++) begin
        $display("MEASURE cpl_share_random_side_%0d_rx_to_%s %0d cycles (limit %0d) over %0d completions, %0d after a busy channel (worst %0d), %0d not judged, %0d late",
                 s, share_channel_names[k], share_worst[s][k], LATENCY_LIMIT, share_clean[s][k], share_behind[s][k],
                 share_worst_behind[s][k], share_waived[s][k], share_late[s][k]);
        if (share_clean[s][k] == 0) tl_error($sformatf("side %0d: no completion judged on %s", s, share_channel_names[k]));
      end

      // Every beat shape: 1 to 4 slots, each slot a start or not
      patterns = 0;
      for (int n = 1; n <= 4; n++)
        for (int m = 0; m < (1 << n); m++) if (share_patterns[s][(n - 1) << 4 | m]) patterns++;
      $display("MEASURE cpl_share_random_side_%0d_beat_shapes %0d of 30", s, patterns);
      if (patterns != 30) tl_error($sformatf("side %0d: %0d of the 30 beat shapes seen at rx_axis", s, patterns));
    end
    $display("MEASURE cpl_share_random_transactions %0d, %0d completions late", txn_count, missed);
    finish_test();
  endtask
