// =============================================================================
// tb_tl_tx.sv : Transaction layer transmitter unit testbench
// =============================================================================

module tb_tl_tx;
  import pyl_tl_pkg::*;

  localparam int CLASSES = 3;
  localparam int WAITING = 0;
  localparam int STARTED = 1;
  localparam int DELIVERED = 2;
  localparam int DROPPED = 3;

  // ===========================================================================
  // Message record
  // ===========================================================================
  class msg_c;
    int           id;
    int           cls;
    int           txn;
    int           len;
    logic   [3:0] mtype;
    bit           last;
    bit           relaxed;
    slot_t        slots     [$];
    int           counts    [$];
    longint       sop_cycle;
    longint       eop_cycle;
    int           bound;
    int           stamp;
    int           state;
    bit           drop;
  endclass

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ===========================================================================
  // Unit under test, on a clock gated as at the top level
  // ===========================================================================
  logic        [       CLASSES-1:0] q_valid;
  logic        [       CLASSES-1:0] q_ready;
  msg_beat_t                        q_beat           [CLASSES];
  logic                             session_up;
  logic                             session_end;
  logic                             init_send;
  logic                             init_reply;
  credit_cap_t                      init_cap;
  logic                             init_sent;
  logic                             peer_cap_valid;
  credit_cap_t                      peer_cap;
  logic        [     CAP_HDR_W-1:0] peer_held;
  logic                             peer_freed_valid;
  credit_cnt_t                      peer_freed;
  logic                             own_freed_valid;
  credit_cnt_t                      own_freed;
  logic        [        DATA_W-1:0] tdata;
  logic        [   AXIS_KEEP_W-1:0] tkeep;
  logic        [AXIS_TX_USER_W-1:0] tuser;
  logic                             tlast;
  logic                             tvalid;
  logic                             tready;
  tx_events_t                       events;
  logic                             busy;
  logic                             unit_en;
  logic                             unit_clk;

  assign unit_en = busy | (|q_valid) | init_send | peer_cap_valid | peer_freed_valid
                 | own_freed_valid | session_end | ~rst_n;

  pyl_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (unit_en),
      .test_en_i(1'b0),
      .gclk_o   (unit_clk)
  );

  pyl_tl_tx u_dut (
      .clk_i             (unit_clk),
      .rst_ni            (rst_n),
      .p_valid_i         (q_valid[CLASS_P]),
      .p_ready_o         (q_ready[CLASS_P]),
      .p_beat_i          (q_beat[CLASS_P]),
      .np_valid_i        (q_valid[CLASS_NP]),
      .np_ready_o        (q_ready[CLASS_NP]),
      .np_beat_i         (q_beat[CLASS_NP]),
      .cpl_valid_i       (q_valid[CLASS_CPL]),
      .cpl_ready_o       (q_ready[CLASS_CPL]),
      .cpl_beat_i        (q_beat[CLASS_CPL]),
      .session_up_i      (session_up),
      .session_end_i     (session_end),
      .init_send_i       (init_send),
      .init_reply_i      (init_reply),
      .init_cap_i        (init_cap),
      .init_sent_o       (init_sent),
      .peer_cap_valid_i  (peer_cap_valid),
      .peer_cap_i        (peer_cap),
      .peer_held_i       (peer_held),
      .peer_freed_valid_i(peer_freed_valid),
      .peer_freed_i      (peer_freed),
      .own_freed_valid_i (own_freed_valid),
      .own_freed_i       (own_freed),
      .tx_axis_tdata_o   (tdata),
      .tx_axis_tkeep_o   (tkeep),
      .tx_axis_tuser_o   (tuser),
      .tx_axis_tlast_o   (tlast),
      .tx_axis_tvalid_o  (tvalid),
      .tx_axis_tready_i  (tready),
      .events_o          (events),
      .busy_o            (busy)
  );

  // ===========================================================================
  // Settings and random numbers
  // ===========================================================================
  string           test;
  int              seed;
  int              msgs;
  int              ready_pct;
  int              push_pct;
  int              relaxed_pct;
  int              free_delay;
  int              np_slow;
  int              own_pct;
  bit              dense;
  bit              strict_credit_bound;
  longint unsigned rng;
  int              errors;

  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return int'(rng[31:0]);
  endfunction

  function automatic int range(input int low, input int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  function automatic slot_t rnd_slot();
    return {rnd(), rnd(), rnd(), rnd()};
  endfunction

  function automatic void fail(input string text);
    $display("FAIL %s: cycle %0d: %s", test, cycle, text);
    errors++;
    if (errors > 10) $finish;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================
  msg_c                          to_push            [CLASSES] [$];
  msg_c                          mlist              [CLASSES] [$];
  msg_c                          drv_msg            [CLASSES];
  int                            drv_beat           [CLASSES];
  int                            drv_gap            [CLASSES];
  int                            next_id;
  int                            next_txn;
  int                            p_sops;
  bit                            txn_first_started  [int];
  bit                            txn_cut            [int];
  bit                            offered_at_end     [CLASSES];
  int                            wait_count         [CLASSES];
  longint                        sent_count         [CLASSES];

  // Peer receiver, as seen by the transmitter
  bit                            peer_valid;
  credit_cap_t                   cap_model;
  credit_cnt_t                   freed_given;
  credit_cnt_t                   freed_pending;
  int                            used_p_hdr;
  int                            used_p_data;
  int                            used_np_hdr;
  int                            used_np_data;
  longint                        free_at            [      $];
  int                            free_cls           [      $];
  int                            free_data          [      $];
  bit                            peer_free_on;
  int                            expect_p_lost;

  // P header credits that the peer's init withheld for work of an ended
  // session, which its in-order queue frees ahead of this session's messages
  int                            withheld_p_hdr;
  int                            p_sent_session;
  int                            p_back_session;
  int                            end_sent;
  int                            end_back;
  int                            end_lost;

  // Own freed credits and updates
  credit_cnt_t                   own_model;
  credit_cnt_t                   reported;
  longint                        own_hist_cycle     [      $];
  credit_cnt_t                   own_hist_value     [      $];
  longint                        first_unreported;
  longint                        quarter_cycle;
  int                            credit_latency_max;
  int                            credit_count;
  bit                            own_free_on;
  bit                            own_free_down;

  // Init
  bit                            init_pending;
  bit                            init_reply_model;
  credit_cap_t                   init_cap_model;
  bit                            init_opening;
  int                            answer_count;
  longint                        init_req_cycle;
  bit                            expect_init_sent;
  int                            init_count;

  // Stream parser
  int                            parse_rem;
  msg_c                          parse_msg;
  slot_t                         parse_slots        [      $];
  bit                            held;
  logic        [     DATA_W-1:0] held_data;
  logic        [AXIS_KEEP_W-1:0] held_keep;
  logic        [            3:0] held_user;
  logic                          held_last;
  logic        [    CLASSES-1:0] expect_sent;

  // Measurements
  longint                        beats_offered;
  longint                        slots_offered;
  longint                        push_beats;
  longint                        push_slots;
  longint                        push_first_cycle;
  longint                        push_80_cycle;
  int                            tails_cut          [CLASSES];
  int                            offered_late       [CLASSES];
  int                            offered_up         [CLASSES];
  int                            latency_max;
  int                            latency_min;
  int                            latency_count;
  int                            first_slot_max;
  int                            first_slot_count;
  int                            fill_data          [CLASSES];
  int                            fill_headers       [CLASSES];

  // ===========================================================================
  // Message generation
  // ===========================================================================
  function automatic msg_c make_msg(input int cls, input logic [3:0] mtype, input int len,
                                    input int txn, input bit last, input bit relaxed);
    msg_c  msg;
    slot_t header;
    int    left;
    msg            = new();
    msg.id         = next_id++;
    msg.cls        = cls;
    msg.txn        = txn;
    msg.len        = len;
    msg.mtype      = mtype;
    msg.last       = last;
    msg.relaxed    = relaxed;
    msg.state      = WAITING;
    msg.sop_cycle  = -1;
    msg.eop_cycle  = -1;
    msg.bound      = -1;
    header         = rnd_slot();
    header[3:0]    = 4'(len - 1);
    header[7:4]    = mtype;
    header[41]     = last;
    header[43]     = relaxed;
    header[127:96] = msg.id;
    msg.slots.push_back(header);
    for (int slot = 1; slot < len; slot++) msg.slots.push_back(rnd_slot());
    // The sop beat carries the header beside up to four data slots, and every
    // beat but the last is full
    left = len - 1;
    msg.counts.push_back(left < BEAT_SLOTS ? left : BEAT_SLOTS);
    left -= msg.counts[0];
    while (left > 0) begin
      msg.counts.push_back(left < BEAT_SLOTS ? left : BEAT_SLOTS);
      left -= msg.counts[$];
    end
    return msg;
  endfunction

  // One transaction of a class: P and NP writes take 1 to 4 chunks
  task automatic gen_txn(input int cls, input int min_len, input int max_len);
    int txn;
    int chunks;
    bit relaxed;
    txn     = next_txn++;
    relaxed = chance(relaxed_pct);
    if (cls == CLASS_P) begin
      chunks = range(1, 4);
      for (int chunk = 0; chunk < chunks; chunk++) begin
        to_push[cls].push_back(make_msg(
                               cls,
                               chunk == 0 ? MSG_P_WR : MSG_P_DATA,
                               range(
                                   min_len < 2 ? 2 : min_len, max_len
                               ),
                               txn,
                               chunk == chunks - 1,
                               relaxed
                               ));
      end
    end else if (cls == CLASS_NP) begin
      if (chance(30) && min_len <= 1) begin
        to_push[cls].push_back(make_msg(cls, MSG_NP_RD, 1, txn, 1'b0, relaxed));
      end else begin
        chunks = range(1, 3);
        for (int chunk = 0; chunk < chunks; chunk++) begin
          to_push[cls].push_back(make_msg(
                                 cls,
                                 chunk == 0 ? MSG_NP_WR : MSG_NP_DATA,
                                 range(
                                     min_len < 2 ? 2 : min_len, max_len
                                 ),
                                 txn,
                                 chunk == chunks - 1,
                                 relaxed
                                 ));
        end
      end
    end else begin
      if (chance(30) && min_len <= 1) begin
        to_push[cls].push_back(make_msg(cls, MSG_CPL_WR, 1, txn, 1'b1, relaxed));
      end else begin
        to_push[cls].push_back(make_msg(
                               cls,
                               MSG_CPL_RD,
                               range(
                                   min_len < 2 ? 2 : min_len, max_len > 9 ? 9 : max_len
                               ),
                               txn,
                               chance(
                                   50
                               ),
                               relaxed
                               ));
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  // One block for the three classes, P first, so that a P message queued in
  // the same cycle counts in the stamps of NP and CPL messages. Gaps fall only
  // between messages, because the beats of one message come back to back.
  always @(posedge clk) begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (!rst_n) begin
        q_valid[cls] <= 1'b0;
        offered_at_end[cls] = 1'b0;
      end else begin
        if (session_end && cls != CLASS_P) begin
          offered_at_end[cls] = q_valid[cls] && q_beat[cls].sop && !q_ready[cls];
        end
        if (q_valid[cls] && q_ready[cls]) begin
          model_accept(cls, q_beat[cls]);
          drv_beat[cls]++;
          if (drv_beat[cls] == drv_msg[cls].counts.size()) drv_msg[cls] = null;
        end
        if (!(q_valid[cls] && !q_ready[cls])) begin
          if (drv_msg[cls] == null && to_push[cls].size() != 0 && chance(push_pct)) begin
            drv_msg[cls]  = to_push[cls].pop_front();
            drv_beat[cls] = 0;
          end
          if (drv_msg[cls] != null && (dense || drv_beat[cls] != 0 || chance(push_pct))) begin
            q_beat[cls]  <= make_beat(drv_msg[cls], drv_beat[cls]);
            q_valid[cls] <= 1'b1;
          end else begin
            q_valid[cls] <= 1'b0;
          end
        end
      end
    end
  end

  function automatic msg_beat_t make_beat(input msg_c msg, input int index);
    msg_beat_t beat;
    int        first;
    beat  = '0;
    first = 1;
    for (int prior = 0; prior < index; prior++) first += msg.counts[prior];
    // Lanes outside the message carry noise that the unit must ignore
    beat.hdr   = index == 0 ? msg.slots[0] : rnd_slot();
    beat.count = SLOT_CNT_W'(msg.counts[index]);
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      beat.slots[slot] = slot < msg.counts[index] ? msg.slots[first+slot] : rnd_slot();
    end
    beat.sop   = index == 0;
    beat.eop   = index == msg.counts.size() - 1;
    beat.stamp = STAMP_W'(rnd());
    return beat;
  endfunction

  // ===========================================================================
  // Model: queue side
  // ===========================================================================
  function automatic void model_accept(input int cls, input msg_beat_t beat);
    msg_c msg;
    msg = drv_msg[cls];
    if (beat.sop) begin
      msg.sop_cycle = longint'(cycle);
      if (cls == CLASS_P) p_sops++;
      msg.stamp = p_sops;
      mlist[cls].push_back(msg);
      if (txn_cut.exists(msg.txn) && (msg.mtype == MSG_P_DATA || msg.mtype == MSG_NP_DATA)) begin
        msg.drop = 1'b1;
      end

      // A message begun in the session-end cycle counts as queued at the end,
      // whichever of the two blocks at this edge runs first
      if (session_end && cls != CLASS_P) begin
        msg.drop = 1'b1;
        if (cls == CLASS_NP) txn_cut[msg.txn] = 1'b1;
      end

      // So does an NP or CPL message offered at the end and taken later
      if (offered_at_end[cls]) begin
        msg.drop = 1'b1;
        offered_at_end[cls] = 1'b0;
        offered_late[cls]++;
        if (session_up) offered_up[cls]++;
        if (cls == CLASS_NP) txn_cut[msg.txn] = 1'b1;
      end
    end
    fill_data[cls] += int'(beat.count);
    if (beat.eop) fill_headers[cls]++;
    if (cls == CLASS_P) begin
      push_beats++;
      push_slots += int'(beat.count) + int'(beat.sop);
      if (push_beats == 1) push_first_cycle = longint'(cycle);
      if (push_beats == 80) push_80_cycle = longint'(cycle);
    end
    if (beat.eop) msg.eop_cycle = longint'(cycle);
  endfunction

  function automatic bit stamp_met(input msg_c msg);
    if (msg.relaxed) return 1'b1;
    for (int index = 0; index < msg.stamp && index < mlist[CLASS_P].size(); index++) begin
      if (mlist[CLASS_P][index].state == WAITING && !mlist[CLASS_P][index].drop) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic msg_c model_head(input int cls);
    foreach (mlist[cls][index]) begin
      if (mlist[cls][index].state == WAITING && !mlist[cls][index].drop) return mlist[cls][index];
    end
    return null;
  endfunction

  // Available credit as the unit knows it: capacity plus returned minus used
  function automatic int avail(input int kind);
    case (kind)
      0: return int'(cap_model.p_hdr) - used_p_hdr;
      1: return int'(cap_model.p_data) - used_p_data;
      2: return int'(cap_model.np_hdr) - used_np_hdr;
      default: return int'(cap_model.np_data) - used_np_data;
    endcase
  endfunction

  function automatic bit has_credit(input int cls, input int len);
    if (cls == CLASS_CPL) return 1'b1;
    if (!peer_valid) return 1'b0;
    if (cls == CLASS_P) return avail(0) >= 1 && avail(1) >= len - 1;
    return avail(2) >= 1 && avail(3) >= len - 1;
  endfunction

  // ===========================================================================
  // Model: stream checker
  // ===========================================================================
  logic session_up_prev;
  logic session_end_prev;

  function automatic void start_message(input slot_t header, input int slot_index);
    int   mtype;
    int   cls;
    msg_c msg;
    mtype = int'(header[7:4]);
    cls = mtype >> 2;
    parse_rem = int'(header[3:0]) + 1;
    parse_slots.delete();
    parse_msg = null;
    if (cls == CLASS_CTRL) begin
      if (header[3:0] != 0) fail("control message longer than one slot");
      return;
    end
    if (!session_up_prev || session_end_prev)
      fail($sformatf("class %0d message started outside the session", cls));
    if (init_pending && longint'(cycle) >= init_req_cycle + 3)
      fail("message started ahead of a requested init");
    if (credit_pending_overdue()) fail("message started ahead of a due credit update");
    msg = model_head(cls);
    if (msg == null) begin
      fail($sformatf("class %0d message started with none queued", cls));
      return;
    end
    if (msg.sop_cycle >= longint'(cycle) - 1) fail("message started before its first beat was in");
    if (msg.bound >= 0) begin
      int first_slot;
      first_slot = int'(longint'(cycle) - msg.sop_cycle);
      if (first_slot > first_slot_max) first_slot_max = first_slot;
      first_slot_count++;
      if (first_slot > msg.bound) begin
        fail($sformatf(
             "class %0d message of %0d slots late by %0d", cls, msg.len, first_slot - msg.bound));
      end
    end
    if (cls != CLASS_P && !stamp_met(msg))
      fail($sformatf("class %0d message %0d passed an earlier P message", cls, msg.id));
    if (!has_credit(cls, msg.len))
      fail($sformatf("class %0d message %0d started without credit", cls, msg.id));
    if (cls == CLASS_P) begin
      used_p_hdr++;
      p_sent_session++;
      used_p_data += msg.len - 1;
      if (msg.mtype == MSG_P_WR) txn_first_started[msg.txn] = 1'b1;
    end else if (cls == CLASS_NP) begin
      used_np_hdr++;
      used_np_data += msg.len - 1;
    end
    if (msg.eop_cycle >= 0 && latency_count >= 0) begin
      int latency;
      latency = int'(longint'(cycle) - msg.eop_cycle);
      if (latency > latency_max) latency_max = latency;
      if (latency < latency_min) latency_min = latency;
      latency_count++;
    end
    msg.state = STARTED;
    wait_count[cls] = 0;
    parse_msg = msg;
  endfunction

  function automatic void end_message();
    int mtype;
    mtype = int'(parse_slots[0][7:4]);
    if (mtype == MSG_INIT) begin
      check_init(parse_slots[0]);
    end else if (mtype == MSG_CREDIT) begin
      check_credit(parse_slots[0]);
    end else if (mtype >> 2 == CLASS_CTRL) begin
      fail($sformatf("unknown control type %0h", mtype));
    end else if (parse_msg != null) begin
      if (parse_slots.size() != parse_msg.slots.size()) fail("message length changed");
      foreach (parse_slots[slot]) begin
        if (parse_slots[slot] !== parse_msg.slots[slot]) begin
          fail($sformatf("message %0d slot %0d differs", parse_msg.id, slot));
          break;
        end
      end
      parse_msg.state = DELIVERED;
    end
  endfunction

  // A new beat offered at tx_axis, first seen this cycle
  function automatic void offer_beat();
    int kept;
    bit gap;
    kept = 0;
    gap  = 1'b0;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      logic [SLOT_BYTES-1:0] keep;
      keep = tkeep[slot*SLOT_BYTES+:SLOT_BYTES];
      if (keep != '0 && keep != '1) fail("tkeep is not whole slots");
      if (keep == '1) begin
        if (gap) fail("tkeep is not a prefix");
        kept++;
      end else begin
        gap = 1'b1;
        if (tuser[slot]) fail("start mark on a slot not kept");
      end
    end
    if (kept == 0) fail("beat with no slot");
    beats_offered++;
    slots_offered += kept;
    if (dense && kept != BEAT_SLOTS && tuser == '0 && whole_waiting()) begin
      fail("partial beat without a message start while messages wait");
    end
    for (int slot = 0; slot < kept; slot++) begin
      slot_t data;
      data = tdata[slot*SLOT_W+:SLOT_W];
      if (parse_rem == 0) begin
        if (!tuser[slot]) fail("message start without its mark");
        start_message(data, slot);
      end else if (tuser[slot]) begin
        fail("start mark inside a message");
      end
      parse_slots.push_back(data);
      parse_rem--;
      if (parse_rem == 0) end_message();
    end
    if (tlast != (parse_rem == 0)) fail("tlast disagrees with the message ends");
  endfunction

  function automatic bit whole_waiting();
    for (int cls = 0; cls < CLASSES; cls++) begin
      msg_c head;
      head = model_head(cls);
      if (head != null && head.sop_cycle < longint'(cycle) - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Model: control messages
  // ===========================================================================
  function automatic void check_init(input slot_t header);
    init_hdr_t init;
    init = init_hdr_t'(header);
    if (!init_pending) fail("init sent without a request");
    if (init.reply !== init_reply_model) fail("init reply bit wrong");
    if (init.p_hdr != init_cap_model.p_hdr || init.p_data != init_cap_model.p_data
        || init.np_hdr != init_cap_model.np_hdr || init.np_data != init_cap_model.np_data) begin
      fail($sformatf("init grants %0d %0d %0d %0d, expected %p", init.p_hdr, init.p_data,
                     init.np_hdr, init.np_data, init_cap_model));
    end
    if (init.reserved_lo != '0 || init.reserved_hi != '0) fail("init reserved bits set");
    if (int'(init.p_held) != RX_P_HDR - int'(init_cap_model.p_hdr))
      fail($sformatf("init holds back %0d P headers, expected %0d", init.p_held,
                     RX_P_HDR - int'(init_cap_model.p_hdr)));
    init_pending = 1'b0;
    init_count++;
  endfunction

  function automatic credit_cnt_t unreported_of(input credit_cnt_t value);
    return
    '{
        p_hdr : value.p_hdr - reported.p_hdr,
        p_data : value.p_data - reported.p_data,
        np_hdr : value.np_hdr - reported.np_hdr,
        np_data : value.np_data - reported.np_data
    }
    ;
  endfunction

  function automatic bit quarter(input credit_cnt_t value);
    credit_cnt_t left;
    left = unreported_of(value);
    return left.p_hdr >= RX_P_HDR / 4 || left.p_data >= RX_P_DATA / 4
        || left.np_hdr >= RX_NP_HDR / 4 || left.np_data >= RX_NP_DATA / 4;
  endfunction

  // Recompute the first unreported freeing and the quarter crossing
  function automatic void scan_unreported();
    first_unreported = -1;
    quarter_cycle    = -1;
    foreach (own_hist_value[index]) begin
      if (unreported_of(own_hist_value[index]) != '0 && first_unreported < 0) begin
        first_unreported = own_hist_cycle[index];
      end
      if (quarter(own_hist_value[index]) && quarter_cycle < 0)
        quarter_cycle = own_hist_cycle[index];
    end
  endfunction

  function automatic bit credit_pending_overdue();
    if (!session_up_prev) return 1'b0;
    if (quarter_cycle >= 0 && longint'(cycle) >= quarter_cycle + 3) return 1'b1;
    if (first_unreported >= 0 && longint'(cycle) >= first_unreported + CREDIT_BOUND + 2)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_credit(input slot_t header);
    credit_hdr_t update;
    credit_cnt_t value;
    int          found_index;
    int          latency;
    update = credit_hdr_t'(header);
    value = '{
        p_hdr: update.p_hdr,
        p_data: update.p_data,
        np_hdr: update.np_hdr,
        np_data: update.np_data
    };
    if (!session_up_prev || session_end_prev) fail("credit update outside the session");
    if (update.reserved_0 != '0 || update.reserved_1 != '0 || update.reserved_2 != '0
        || update.reserved_3 != '0 || update.reserved_hi != '0) begin
      fail("credit update reserved bits set");
    end
    if (value == reported) fail("credit update with nothing freed");
    if (first_unreported < 0) begin
      fail("credit update with no unreported freeing");
      return;
    end
    if (!(quarter_cycle >= 0 && quarter_cycle <= longint'(cycle) - 2)
        && longint'(cycle) < first_unreported + CREDIT_BOUND) begin
      fail($sformatf("credit update early: freed at %0d", first_unreported));
    end
    latency = int'(longint'(cycle) - first_unreported);
    if (latency > credit_latency_max) credit_latency_max = latency;
    if (strict_credit_bound && latency > 23)
      fail($sformatf("credit update %0d cycles after the freeing", latency));

    // The counts are those of a freeing before the update was built, and
    // everything up to that freeing is reported
    found_index = -1;
    foreach (own_hist_value[index]) begin
      if (own_hist_value[index] == value && own_hist_cycle[index] < longint'(cycle))
        found_index = index;
    end
    if (found_index < 0) fail("credit update counts match no freeing");
    repeat (found_index + 1) begin
      void'(own_hist_value.pop_front());
      void'(own_hist_cycle.pop_front());
    end
    reported = value;
    credit_count++;
    scan_unreported();
  endfunction

  // ===========================================================================
  // Model: per-cycle monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      held        = 1'b0;
      parse_rem   = 0;
      expect_sent = '0;
      session_up_prev  <= 1'b0;
      session_end_prev <= 1'b0;
    end else begin
      // Registered pulses of the previous cycle
      if (events.p_sent !== expect_sent[CLASS_P] || events.np_sent !== expect_sent[CLASS_NP]
          || events.cpl_sent !== expect_sent[CLASS_CPL]) begin
        fail("sent event pulses wrong");
      end
      if (init_sent !== expect_init_sent) fail("init_sent pulse wrong");
      if (expect_p_lost >= 0) begin
        if (events.p_lost !== (expect_p_lost != 0)) fail("p_lost pulse wrong");
        if (expect_p_lost != 0 && int'(events.p_lost_count) != expect_p_lost) begin
          fail($sformatf("p_lost_count %0d, expected %0d", events.p_lost_count, expect_p_lost));
        end
        expect_p_lost = -1;
      end else if (events.p_lost) begin
        fail("p_lost pulse without a session end");
      end

      // Stream
      if (held) begin
        if (!tvalid) fail("tvalid dropped before tready");
        if (tdata !== held_data || tkeep !== held_keep || tuser !== held_user || tlast !== held_last) begin
          fail("beat changed before tready");
        end
      end else if (tvalid) begin
        offer_beat();
      end else if (parse_rem != 0) begin
        fail("tvalid low inside a message");
      end
      expect_sent      = '0;
      expect_init_sent = 1'b0;
      if (tvalid && tready) begin
        int first_type;
        for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
          if (tuser[slot]) begin
            first_type = int'(tdata[slot*SLOT_W+4+:4]);
            if (first_type >> 2 != CLASS_CTRL) begin
              expect_sent[first_type>>2] = 1'b1;
              sent_count[first_type>>2]++;
            end
            if (first_type == MSG_INIT) expect_init_sent = 1'b1;
          end
        end
        peer_receive();
      end
      held      = tvalid && !tready;
      held_data = tdata;
      held_keep = tkeep;
      held_user = tuser;
      held_last = tlast;

      // Liveness of every eligible class
      for (int cls = 0; cls < CLASSES; cls++) begin
        msg_c head;
        head = model_head(cls);
        if (head != null && session_up && !session_end && session_up_prev
            && head.sop_cycle < longint'(cycle) && (cls == CLASS_P || stamp_met(
                head
            )) && has_credit(
                cls, head.len
            )) begin
          if (tready || !tvalid) wait_count[cls]++;
          if (wait_count[cls] > 40) begin
            fail($sformatf("class %0d eligible for 40 cycles without a start", cls));
            wait_count[cls] = 0;
          end
        end else begin
          wait_count[cls] = 0;
        end
      end

      // Inputs of this cycle
      // An opening init restarts the receiver's running counts, an answer
      // keeps them
      if (init_send) begin
        init_pending     = 1'b1;
        init_reply_model = init_reply;
        init_cap_model   = init_cap;
        init_req_cycle   = longint'(cycle);
        if (init_opening) begin
          own_model = '0;
          reported  = '0;
          own_hist_value.delete();
          own_hist_cycle.delete();
          scan_unreported();
        end
      end
      if (own_freed_valid) begin
        own_model = own_freed;
        own_hist_value.push_back(own_freed);
        own_hist_cycle.push_back(longint'(cycle));
        scan_unreported();
      end
      if (peer_freed_valid) begin
        used_p_hdr -= int'(CREDIT_W'(peer_freed.p_hdr - freed_given.p_hdr));
        used_p_data -= int'(CREDIT_W'(peer_freed.p_data - freed_given.p_data));
        used_np_hdr -= int'(CREDIT_W'(peer_freed.np_hdr - freed_given.np_hdr));
        used_np_data -= int'(CREDIT_W'(peer_freed.np_data - freed_given.np_data));
        p_back_session += int'(CREDIT_W'(peer_freed.p_hdr - freed_given.p_hdr));
        freed_given = peer_freed;
      end
      if (session_end) model_session_end();
      if (peer_cap_valid) begin
        peer_valid   = 1'b1;
        cap_model    = peer_cap;
        freed_given  = '0;
        freed_pending = '0;
        used_p_hdr   = 0;
        used_p_data  = 0;
        used_np_hdr  = 0;
        used_np_data = 0;
        withheld_p_hdr = 0;
        p_sent_session = 0;
        p_back_session = 0;
        free_at.delete();
        free_cls.delete();
        free_data.delete();
      end
      // Freeing while down is due only from the session start
      if (session_up && !session_up_prev) begin
        foreach (own_hist_cycle[index]) begin
          if (own_hist_cycle[index] < longint'(cycle)) own_hist_cycle[index] = longint'(cycle);
        end
        scan_unreported();
      end
      session_up_prev  <= session_up;
      session_end_prev <= session_end;
    end
  end

  function automatic void model_session_end();
    // Returns pay for the withheld work first
    expect_p_lost = peer_valid ? p_sent_session - (p_back_session > withheld_p_hdr ?
                                                   p_back_session - withheld_p_hdr : 0) : 0;
    end_sent      = p_sent_session;
    end_back      = p_back_session;
    end_lost      = expect_p_lost;
    peer_valid    = 1'b0;
    free_at.delete();
    free_cls.delete();
    free_data.delete();
    own_hist_value.delete();
    own_hist_cycle.delete();
    reported = own_model;
    scan_unreported();

    // P: the rest of a transaction whose first chunk has left
    foreach (mlist[CLASS_P][index]) begin
      msg_c msg;
      msg = mlist[CLASS_P][index];
      if (msg.state == WAITING && txn_first_started.exists(msg.txn)) msg.drop = 1'b1;
    end
    foreach (txn_first_started[txn]) txn_cut[txn] = 1'b1;

    // NP and CPL: everything accepted so far, and later chunks of NP writes
    for (int cls = CLASS_NP; cls <= CLASS_CPL; cls++) begin
      foreach (mlist[cls][index]) begin
        msg_c msg;
        msg = mlist[cls][index];
        if (msg.state == WAITING) msg.drop = 1'b1;
        if (cls == CLASS_NP) txn_cut[msg.txn] = 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Peer receiver: frees credits after a delay
  // ===========================================================================
  function automatic void peer_receive();
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      if (tuser[slot]) begin
        int mtype;
        int len;
        mtype = int'(tdata[slot*SLOT_W+4+:4]);
        len   = int'(tdata[slot*SLOT_W+:4]) + 1;
        if (peer_valid && (mtype >> 2 == CLASS_P || mtype >> 2 == CLASS_NP)) begin
          free_at.push_back(longint'(cycle) + longint'(range(
                            1, mtype >> 2 == CLASS_NP ? free_delay * np_slow : free_delay)));
          free_cls.push_back(mtype >> 2);
          free_data.push_back(len - 1);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_freed_valid <= 1'b0;
    end else begin
      bit changed;
      changed = 1'b0;
      while (peer_free_on && free_at.size() != 0 && free_at[0] <= longint'(cycle)) begin
        if (free_cls[0] == CLASS_P) begin
          freed_pending.p_hdr += 1;
          freed_pending.p_data += CREDIT_W'(free_data[0]);
        end else begin
          freed_pending.np_hdr += 1;
          freed_pending.np_data += CREDIT_W'(free_data[0]);
        end
        void'(free_at.pop_front());
        void'(free_cls.pop_front());
        void'(free_data.pop_front());
        changed = 1'b1;
      end
      peer_freed_valid <= 1'b0;
      if (peer_valid && session_up && (changed || freed_pending != freed_given) && chance(
              50
          ) && !peer_cap_valid) begin
        peer_freed_valid <= 1'b1;
        peer_freed       <= freed_pending;
      end
    end
  end

  // ===========================================================================
  // Own receive queues: freed credits in random steps
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      own_freed_valid <= 1'b0;
      own_freed       <= '0;
    end else begin
      own_freed_valid <= 1'b0;
      if (init_send && init_opening) begin
        own_freed       <= '0;
        own_freed_valid <= own_freed != '0;
      end else if (own_free_on && (session_up || own_free_down) && !session_end
                   && chance(own_pct)) begin
        credit_cnt_t next;
        next = own_freed;
        case (range(
            0, 5
        ))
          0: next.p_hdr = next.p_hdr + CREDIT_W'(range(1, 2));
          1: next.p_data = next.p_data + CREDIT_W'(range(1, 40));
          2: next.np_hdr = next.np_hdr + CREDIT_W'(range(1, 17));
          3: next.np_data = next.np_data + CREDIT_W'(range(1, 9));
          4: begin
            next.p_hdr  = next.p_hdr + 1;
            next.p_data = next.p_data + CREDIT_W'(range(1, 9));
          end
          default: next.np_data = next.np_data + CREDIT_W'(range(20, 40));
        endcase
        own_freed       <= next;
        own_freed_valid <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================
  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    tick(3);
    for (int cls = 0; cls < CLASSES; cls++) begin
      to_push[cls].delete();
      mlist[cls].delete();
      drv_msg[cls]    = null;
      wait_count[cls] = 0;
    end
    p_sops = 0;
    txn_first_started.delete();
    txn_cut.delete();
    peer_valid = 1'b0;
    used_p_hdr = 0;
    used_p_data = 0;
    used_np_hdr = 0;
    used_np_data = 0;
    freed_given = '0;
    freed_pending = '0;
    free_at.delete();
    free_cls.delete();
    free_data.delete();
    own_model = '0;
    reported  = '0;
    own_hist_value.delete();
    own_hist_cycle.delete();
    scan_unreported();
    init_pending = 1'b0;
    expect_init_sent = 1'b0;
    expect_p_lost = -1;
    withheld_p_hdr = 0;
    p_sent_session = 0;
    p_back_session = 0;
    session_up   <= 1'b0;
    session_end  <= 1'b0;
    init_send    <= 1'b0;
    peer_cap_valid <= 1'b0;
    @(negedge clk);
    if (q_ready != '0 || tvalid) fail("ready or valid high in reset");
    rst_n = 1'b1;
  endtask

  task automatic send_init(input bit reply, input bit opening = 1'b1,
                           input credit_cap_t grant = big_cap());
    init_send    <= 1'b1;
    init_reply   <= reply;
    init_cap     <= grant;
    init_opening <= opening;
    tick();
    init_send <= 1'b0;
    fork
      begin
        while (!init_sent) tick();
      end
      begin
        tick(200);
        if (!init_sent) fail("init_sent never came");
      end
    join_any
    disable fork;
    tick();
  endtask

  task automatic bring_up(input credit_cap_t cap);
    send_init(chance(50));
    tick(range(0, 5));
    peer_cap       <= cap;
    peer_cap_valid <= 1'b1;
    tick();
    peer_cap_valid <= 1'b0;
    session_up     <= 1'b1;
    tick();
  endtask

  task automatic end_session();
    session_end <= 1'b1;
    session_up  <= 1'b0;
    tick();
    session_end <= 1'b0;

    // Messages whose sop was taken before the end and whose eop was not
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (drv_msg[cls] != null && drv_beat[cls] > 0) tails_cut[cls]++;
    end

    // No new NP or CPL work; the chunks left of the NP write in progress
    // are pushed or not at random
    begin
      int keep;
      keep = 0;
      if (chance(50)) begin
        while (keep < to_push[CLASS_NP].size() && to_push[CLASS_NP][keep].mtype == MSG_NP_DATA)
        keep++;
      end
      while (to_push[CLASS_NP].size() > keep) void'(to_push[CLASS_NP].pop_back());
      to_push[CLASS_CPL].delete();
    end
  endtask

  function automatic credit_cap_t big_cap();
    return '{p_hdr: 8'd64, p_data: 16'd512, np_hdr: 8'd64, np_data: 16'd128};
  endfunction

  // A whole transaction in one message
  function automatic msg_c one_msg(input int cls);
    bit short;
    short = chance(30);
    case (cls)
      CLASS_P: return make_msg(cls, MSG_P_WR, range(2, 10), next_txn++, 1'b1, chance(relaxed_pct));
      CLASS_NP:
      return make_msg(
          cls,
          short ? MSG_NP_RD : MSG_NP_WR,
          short ? 1 : range(
              2, 10
          ),
          next_txn++,
          !short,
          chance(
              relaxed_pct)
      );
      default:
      return make_msg(
          cls,
          short ? MSG_CPL_WR : MSG_CPL_RD,
          short ? 1 : range(
              2, 9
          ),
          next_txn++,
          1'b1,
          chance(
              relaxed_pct)
      );
    endcase
  endfunction

  task automatic gen_mix(input int count, input int min_len, input int max_len);
    repeat (count) gen_txn(range(0, 2), min_len, max_len);
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit idle;
      idle = parse_rem == 0 && !tvalid && free_at.size() == 0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (to_push[cls].size() != 0 || drv_msg[cls] != null || q_valid[cls]) idle = 1'b0;
        if (model_head(cls) != null) idle = 1'b0;
      end
      if (idle) break;
      tick();
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic final_checks();
    tick(CREDIT_BOUND + 12);
    wait_drained(4000);
    tick(30);
    for (int cls = 0; cls < CLASSES; cls++) begin
      foreach (mlist[cls][index]) begin
        if (mlist[cls][index].state != DELIVERED && !mlist[cls][index].drop) begin
          fail($sformatf("class %0d message %0d never delivered", cls, mlist[cls][index].id));
          break;
        end
        if (mlist[cls][index].state == DELIVERED && mlist[cls][index].drop) begin
          fail($sformatf("class %0d message %0d delivered though dropped", cls, mlist[cls][index].id
               ));
        end
      end
    end
    begin
      int delivered;
      int dropped;
      delivered = 0;
      dropped   = 0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        foreach (mlist[cls][index]) begin
          if (mlist[cls][index].state == DELIVERED) delivered++;
          if (mlist[cls][index].drop) dropped++;
        end
      end
      $display("%s: %0d messages delivered, %0d dropped, %0d inits, %0d credit updates, %0d cycles",
               test, delivered, dropped, init_count, credit_count, cycle);
    end
    if (first_unreported >= 0 && session_up) fail("freed credits never reported");
    if (busy) fail("busy still high with nothing to do");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random_mix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("msgs=%d", msgs)) msgs = 400;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("push=%d", push_pct)) push_pct = 70;
    if (!$value$plusargs("relaxed=%d", relaxed_pct)) relaxed_pct = 20;
    if (!$value$plusargs("free_delay=%d", free_delay)) free_delay = 40;
    if (!$value$plusargs("own=%d", own_pct)) own_pct = 0;
    if (!$value$plusargs("np_slow=%d", np_slow)) np_slow = 1;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd());
    errors              = 0;
    next_id             = 0;
    next_txn            = 0;
    dense               = 1'b0;
    peer_free_on        = 1'b1;
    own_free_on         = own_pct != 0;
    own_free_down       = 1'b0;
    latency_max         = 0;
    latency_min         = 1000;
    latency_count       = 0;
    first_slot_max      = 0;
    first_slot_count    = 0;
    credit_latency_max  = 0;
    credit_count        = 0;
    init_count          = 0;
    strict_credit_bound = 1'b0;
    beats_offered       = 0;
    slots_offered       = 0;
    push_beats          = 0;
    push_slots          = 0;
    tails_cut           = '{default: 0};
    offered_late        = '{default: 0};
    offered_up          = '{default: 0};
    fill_data           = '{default: 0};
    fill_headers        = '{default: 0};
    u_watchdog.set_limit(400000);

    rst_n          = 1'b0;
    session_up     = 1'b0;
    session_end    = 1'b0;
    init_send      = 1'b0;
    init_reply     = 1'b0;
    init_cap       = '0;
    init_opening   = 1'b1;
    peer_cap_valid = 1'b0;
    peer_cap       = '0;
    peer_held      = '0;
    peer_freed     = '0;
    do_reset();

    case (test)
      "latency":                    run_latency();
      "latency_multi_beat":         run_latency_multi_beat();
      "backpressure_multi_beat":    run_backpressure_multi_beat();
      "dense_packing":              run_dense();
      "credits_exhausted_returned": run_credits();
      "stamps":                     run_stamps();
      "credit_updates":             run_credit_updates();
      "init", "init_session_wake":  run_init();
      "session_end":                run_session_end();
      "session_end_tail":           run_session_end_tail();
      "session_end_offered":        run_session_end_offered();
      "rate_p_nine_slot":           run_rate();
      "reset_midtraffic":           run_reset();
      "fill_drain":                 run_fill_drain();
      "grant_withheld", "grant_withheld_cut": run_grant_withheld(test == "grant_withheld_cut");
      default:                      run_random();
    endcase

    final_checks();
    if (errors == 0) $display("PASS %s", test);
    $finish;
  end

  // Random tready from the plusarg
  always @(posedge clk) begin
    tready <= ready_pct >= 100 || chance(ready_pct);
  end

  task automatic run_random();
    bring_up(big_cap());
    gen_mix(msgs, 1, 10);
    wait_drained(msgs * 40);
  endtask

  task automatic run_latency();
    push_pct = 100;
    bring_up(big_cap());
    latency_max = 0;
    for (int index = 0; index < msgs; index++) begin
      to_push[index%3].push_back(one_msg(index % 3));
      wait_drained(400);
      tick(range(1, 8));
    end
    $display("MEASURE latency_eop_to_first_slot max %0d min %0d cycles over %0d messages",
             latency_max, latency_min, latency_count);
    if (latency_max > 2) fail($sformatf("latency %0d cycles above 2", latency_max));
  endtask

  // Each message alone on an idle unit, every class and length. The requester
  // and the completer offer the first beat two cycles after the AXI handshake
  // or the last R beat, so the transmitter has two of the four cycles of the
  // Transaction Layer Specification, section 7.5, whatever the length.
  localparam int FIRST_SLOT_BOUND = 2;

  function automatic msg_c bounded_msg(input int cls, input int len);
    logic [3:0] mtype;
    msg_c       msg;
    case (cls)
      CLASS_P:  mtype = chance(50) ? MSG_P_WR : MSG_P_DATA;
      CLASS_NP: mtype = len == 1 ? MSG_NP_RD : chance(50) ? MSG_NP_WR : MSG_NP_DATA;
      default:  mtype = len == 1 ? MSG_CPL_WR : MSG_CPL_RD;
    endcase
    msg       = make_msg(cls, mtype, len, next_txn++, 1'b1, chance(relaxed_pct));
    msg.bound = FIRST_SLOT_BOUND;
    return msg;
  endfunction

  task automatic run_latency_multi_beat();
    push_pct = 100;
    bring_up(big_cap());
    for (int round = 0; round < msgs; round++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        for (int len = cls == CLASS_P ? 2 : 1; len <= (cls == CLASS_CPL ? 9 : MSG_MAX); len++) begin
          to_push[cls].push_back(bounded_msg(cls, len));
          wait_drained(400);
          tick(range(1, 6));
        end
      end
    end
    $display("MEASURE latency_multi_beat first beat to first slot max %0d cycles, %0d messages",
             first_slot_max, first_slot_count);
    if (first_slot_count == 0) fail("no message measured");
  endtask

  // Bursts of multi-beat messages in every class under random tready. The
  // first message of a burst finds the unit idle and must meet the bound of
  // run_latency_multi_beat, and the rest queue behind it.
  task automatic run_backpressure_multi_beat();
    bring_up(big_cap());
    for (int burst = 0; burst < msgs / 10; burst++) begin
      msg_c first;
      int   cls;
      wait_drained(4000);
      push_pct = 100;
      cls      = range(0, 2);
      first    = bounded_msg(cls, range(6, cls == CLASS_CPL ? 9 : 10));
      to_push[cls].push_back(first);
      while (first.sop_cycle < 0) tick();
      push_pct = range(40, 100);
      repeat (9) gen_txn(range(0, 2), 6, 10);
    end
    wait_drained(msgs * 40);
    $display("MEASURE backpressure_multi_beat first beat to first slot max %0d cycles, %0d bursts",
             first_slot_max, first_slot_count);
    if (first_slot_count != msgs / 10) fail("not every burst measured");
  endtask

  task automatic run_dense();
    longint start_cycle;
    longint start_slots;
    longint start_beats;
    dense = 1'b1;
    push_pct = 100;

    // Nine-slot posted writes: fill while the session is down, then release
    send_init(1'b0);
    for (int round = 0; round < 3; round++) begin
      repeat (14)
      to_push[CLASS_P].push_back(make_msg(CLASS_P, MSG_P_WR, 9, next_txn++, 1'b1, 1'b0));
      tick(60);
      peer_cap       <= big_cap();
      peer_cap_valid <= 1'b1;
      tick();
      peer_cap_valid <= 1'b0;
      start_beats = beats_offered;
      start_slots = slots_offered;
      start_cycle = longint'(cycle);
      session_up <= 1'b1;
      wait_drained(400);
      if (slots_offered - start_slots != 126 || beats_offered - start_beats != 32) begin
        fail($sformatf("nine-slot stream took %0d beats", beats_offered - start_beats));
      end
      $display("MEASURE dense_nine_slot slots_per_beat %0.2f (%0d slots in %0d beats)",
               real'(slots_offered - start_slots) / real'(beats_offered - start_beats),
               slots_offered - start_slots, beats_offered - start_beats);
      end_session();
      tick(5);
    end

    // Every size mix in all three classes, filled while down
    for (int low = 1; low <= 10; low += 3) begin
      send_init(1'b0);
      for (int index = 0; index < 30; index++) begin
        int len;
        len = range(low, low + 2 > 10 ? 10 : low + 2);
        case (index % 3)
          CLASS_P:
          to_push[CLASS_P].push_back(make_msg(
                                     CLASS_P, MSG_P_WR, len < 2 ? 2 : len, next_txn++, 1'b1, 1'b0));
          CLASS_NP:
          to_push[CLASS_NP].push_back(make_msg(
                                      CLASS_NP,
                                      len == 1 ? MSG_NP_RD : MSG_NP_WR,
                                      len,
                                      next_txn++,
                                      len != 1,
                                      chance(
                                          relaxed_pct)
                                      ));
          default:
          to_push[CLASS_CPL].push_back(make_msg(
                                       CLASS_CPL,
                                       len == 1 ? MSG_CPL_WR : MSG_CPL_RD,
                                       len > 9 ? 9 : len,
                                       next_txn++,
                                       1'b1,
                                       chance(
                                           relaxed_pct)
                                       ));
        endcase
      end
      tick(80);
      peer_cap       <= '{p_hdr: 8'd255, p_data: 16'd2048, np_hdr: 8'd255, np_data: 16'd2048};
      peer_cap_valid <= 1'b1;
      tick();
      peer_cap_valid <= 1'b0;
      start_beats = beats_offered;
      start_slots = slots_offered;
      session_up <= 1'b1;
      wait_drained(600);
      $display("MEASURE dense_mix sizes %0d-%0d slots_per_beat %0.2f", low,
               low + 2 > 10 ? 10 : low + 2,
               real'(slots_offered - start_slots) / real'(beats_offered - start_beats));
      end_session();
      tick(5);
    end

    // Three classes pushing at full rate
    dense = 1'b0;
    bring_up('{p_hdr: 8'd255, p_data: 16'd4000, np_hdr: 8'd255, np_data: 16'd4000});
    free_delay  = 4;
    start_beats = beats_offered;
    start_slots = slots_offered;
    start_cycle = longint'(cycle);
    for (int index = 0; index < msgs; index++) begin
      to_push[index%3].push_back(make_msg(
                                 index % 3,
                                 index % 3 == CLASS_P ? MSG_P_WR
          : index % 3 == CLASS_NP ? MSG_NP_WR : MSG_CPL_RD,
                                 9,
                                 next_txn++,
                                 1'b1,
                                 1'b1
                                 ));
    end
    wait_drained(msgs * 10);
    $display("MEASURE three_class_nine_slot slots_per_cycle %0.2f",
             real'(slots_offered - start_slots) / real'(longint'(cycle) - start_cycle));
  endtask

  task automatic run_credits();
    bring_up('{p_hdr: 8'd2, p_data: 16'd12, np_hdr: 8'd1, np_data: 16'd9});
    for (int round = 0; round < 4; round++) begin
      // NP credit held back while P flows
      peer_free_on = 1'b1;
      gen_mix(msgs / 4, 1, 10);
      tick(range(50, 200));
      wait_drained(msgs * 200);
      end_session();
      tick(10);
      bring_up('{p_hdr: 8'(range(1, 4)), p_data: 16'(range(9, 30)), np_hdr: 8'(range(1, 3)),
               np_data: 16'(range(9, 20))});
    end
  endtask

  task automatic run_stamps();
    relaxed_pct = 30;
    bring_up('{p_hdr: 8'd3, p_data: 16'd20, np_hdr: 8'd64, np_data: 16'd128});
    free_delay = 150;
    gen_mix(msgs, 1, 10);
    wait_drained(msgs * 300);
  endtask

  task automatic run_credit_updates();
    strict_credit_bound = ready_pct == 100;
    bring_up(big_cap());
    own_free_on = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      own_pct = phase % 2 == 0 ? 2 : 30;
      gen_mix(msgs / 6, 1, 10);
      wait_drained(msgs * 60);
      tick(range(10, 60));
    end
    own_free_on = 1'b0;
    tick(40);
    $display("MEASURE credit_update_latency max %0d cycles from own_freed_valid over %0d updates",
             credit_latency_max, credit_count);
    if (credit_count == 0) fail("no credit update sent");
  endtask

  // Grants below the capacities in every init, and in odd rounds an answer
  // after the opening init, with freeing in between that the answer keeps
  task automatic run_init();
    for (int round = 0; round < 8; round++) begin
      credit_cap_t grant;
      grant = '{p_hdr: 8'(range(1, RX_P_HDR)), p_data: 16'(range(9, RX_P_DATA)),
                np_hdr: 8'(range(1, RX_NP_HDR)), np_data: 16'(range(9, RX_NP_DATA))};
      send_init(1'b0, 1'b1, grant);
      if (round % 2 == 1) begin
        own_free_on   = 1'b1;
        own_free_down = 1'b1;
        own_pct       = 30;
        tick(range(5, 30));
        own_free_on   = 1'b0;
        own_free_down = 1'b0;
        tick(2);
        send_init(1'b1, 1'b0, grant);
      end
      tick(range(0, 5));
      peer_cap       <= grant;
      peer_cap_valid <= 1'b1;
      tick();
      peer_cap_valid <= 1'b0;
      session_up     <= 1'b1;
      tick();
      own_free_on = 1'b1;
      own_pct = 10;
      gen_mix(msgs / 8, 1, 10);
      wait_drained(msgs * 60);
      own_free_on = 1'b0;
      tick(range(0, 30));
      end_session();
      tick(range(1, 10));
    end
    if (init_count != 12) fail($sformatf("%0d inits sent, expected 12", init_count));
    bring_up(big_cap());
  endtask

  task automatic run_session_end();
    for (int round = 0; round < 10; round++) begin
      bring_up('{p_hdr: 8'(range(2, 20)), p_data: 16'(range(12, 100)), np_hdr: 8'(range(1, 10)),
               np_data: 16'(range(9, 60))});
      own_free_on = 1'b1;
      own_pct = 5;
      gen_mix(msgs / 10, 1, 10);
      tick(range(5, 150));
      own_free_on = 1'b0;
      end_session();
      tick(range(1, 40));
    end
    bring_up(big_cap());
    wait_drained(msgs * 60);
  endtask

  // Sparse multi-beat pushes in every class, each round cut by a session end
  // while a message of one class is in push. The pushers finish what they
  // started, so the unit must take the tails.
  task automatic run_session_end_tail();
    for (int round = 0; round < 12; round++) begin
      int cut_class;
      bring_up(big_cap());
      push_pct = 25;
      for (int index = 0; index < msgs / 12; index++) begin
        gen_txn(range(0, 2), 6, 10);
      end
      tick(range(20, 120));

      // End as a multi-beat message of one class opens
      cut_class = round % 3;
      for (int waited = 0; waited < 400; waited++) begin
        if (drv_msg[cut_class] != null && drv_beat[cut_class] == 0 && q_valid[cut_class]
            && q_ready[cut_class] && drv_msg[cut_class].counts.size() > 1) begin
          break;
        end
        tick();
      end
      end_session();
      tick(range(1, 6));
      push_pct = 100;
      tick(range(10, 40));
    end
    bring_up(big_cap());
    wait_drained(msgs * 60);
    $display("MEASURE session_end_tail cut P %0d NP %0d CPL %0d messages in push",
             tails_cut[CLASS_P], tails_cut[CLASS_NP], tails_cut[CLASS_CPL]);
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (tails_cut[cls] == 0) fail($sformatf("no class %0d message cut in push", cls));
    end
  endtask

  // Every queue fills with tx_axis stopped, so that the next message of each
  // class waits on its input at the session end. The NP and CPL messages
  // waiting there are dropped when they are taken, and every message taken
  // after them is kept. Even rounds stay down for a while, odd rounds start
  // the next session at once.
  task automatic run_session_end_offered();
    for (int round = 0; round < 8; round++) begin
      bring_up(big_cap());
      ready_pct = 0;
      push_pct  = 100;
      for (int cls = 0; cls < CLASSES; cls++) begin
        repeat (20) to_push[cls].push_back(one_msg(cls));
      end
      tick(range(60, 100));
      end_session();
      if (round % 2 == 0) begin
        ready_pct = 100;
        tick(range(30, 60));
        bring_up(big_cap());
      end else begin
        ready_pct = 100;
        bring_up(big_cap());
      end
      for (int cls = 0; cls < CLASSES; cls++) begin
        repeat (4) to_push[cls].push_back(one_msg(cls));
      end
      wait_drained(4000);
    end
    $display("MEASURE session_end_offered dropped late NP %0d (%0d in the next session) CPL %0d (%0d)",
             offered_late[CLASS_NP], offered_up[CLASS_NP], offered_late[CLASS_CPL],
             offered_up[CLASS_CPL]);
    if (offered_late[CLASS_NP] == 0 || offered_late[CLASS_CPL] == 0)
      fail("no NP or CPL message was waiting at a session end");
  endtask

  // Nine-slot posted writes pushed back to back in two beats each, with
  // tx_axis always ready, so only the formatter limits the rate
  task automatic run_rate();
    longint first_cycle;
    longint first_slots;
    longint first_push_beats;
    longint first_push_slots;
    longint cycles;
    int     window_start;
    int     window_end;
    real    out_rate;
    dense      = 1'b1;
    push_pct   = 100;
    free_delay = 4;
    bring_up('{p_hdr: 8'd255, p_data: 16'd4000, np_hdr: 8'd64, np_data: 16'd128});
    for (int index = 0; index < msgs; index++) begin
      to_push[CLASS_P].push_back(make_msg(CLASS_P, MSG_P_WR, 9, next_txn++, 1'b1, 1'b0));
    end
    foreach (to_push[CLASS_P][index]) begin
      if (to_push[CLASS_P][index].counts.size() != 2) fail("nine-slot message not in two beats");
    end

    window_start = msgs / 8;
    window_end   = msgs - msgs / 8;
    while (sent_count[CLASS_P] < window_start) tick();
    first_cycle      = longint'(cycle);
    first_slots      = slots_offered;
    first_push_beats = push_beats;
    first_push_slots = push_slots;
    while (sent_count[CLASS_P] < window_end) tick();
    cycles   = longint'(cycle) - first_cycle;
    out_rate = real'(slots_offered - first_slots) / real'(cycles);
    $display(
        "MEASURE rate_p_nine_slot tx_axis %0.3f slots/cycle, p port %0.3f slots/cycle %0.3f beats/cycle, %0d cycles",
        out_rate, real'(push_slots - first_push_slots) / real'(cycles),
        real'(push_beats - first_push_beats) / real'(cycles), cycles);
    if (out_rate < 3.9) fail($sformatf("tx_axis carried %0.3f slots a cycle, below 3.9", out_rate));

    // Until the queue fills, the p port takes a beat every cycle
    $display("MEASURE rate_p_nine_slot_push first 40 messages (80 beats) in %0d cycles",
             push_80_cycle - push_first_cycle + 1);
    if (push_80_cycle - push_first_cycle != 79)
      fail("p port did not take the first 80 beats back to back");
    wait_drained(msgs * 10);
  endtask

  // ===========================================================================
  // Queue fill and drain
  // ===========================================================================
  // Capacity of each transmit queue
  localparam int QUEUE_HEADERS = 16;
  localparam int QUEUE_DATA_SLOTS = 128;

  // Data slots and whole messages a queue takes from a stream of equal
  // messages before it must refuse the next beat
  function automatic void fill_model(input msg_c msg, output int data, output int headers);
    data    = 0;
    headers = 0;
    forever begin
      foreach (msg.counts[beat]) begin
        if (headers == QUEUE_HEADERS || data + msg.counts[beat] > QUEUE_DATA_SLOTS) return;
        data += msg.counts[beat];
        if (beat == msg.counts.size() - 1) headers++;
      end
    end
  endfunction

  // Every queue is filled to its data capacity while the session is down,
  // from a random ring position, and then drained under random tx_axis
  // backpressure. Message lengths of 9, 13 and 16 slots fill the data ring
  // exactly, the first with its last header entry as well.
  task automatic run_fill_drain();
    int lengths[3];
    lengths = '{9, 13, 16};
    for (int round = 0; round < 6; round++) begin
      int expect_data   [CLASSES];
      int expect_headers[CLASSES];
      int stalled;

      // Random ring position
      bring_up('{p_hdr: 8'd255, p_data: 16'd4000, np_hdr: 8'd255, np_data: 16'd4000});
      dense    = 1'b0;
      push_pct = 70;
      gen_mix(range(1, 12), 1, 10);
      wait_drained(2000);
      end_session();
      tick(5);
      send_init(1'b0);

      // Fill with the session down
      dense    = 1'b1;
      push_pct = 100;
      for (int cls = 0; cls < CLASSES; cls++) begin
        int   len;
        msg_c msg;
        len = cls == CLASS_CPL ? 9 : lengths[(round + cls) % 3];
        for (int index = 0; index < 24; index++) begin
          case (cls)
            CLASS_P:  msg = make_msg(cls, MSG_P_WR, len, next_txn++, 1'b1, 1'b0);
            CLASS_NP: msg = make_msg(cls, MSG_NP_WR, len, next_txn++, 1'b1, chance(relaxed_pct));
            default:  msg = make_msg(cls, MSG_CPL_RD, len, next_txn++, 1'b1, chance(relaxed_pct));
          endcase
          to_push[cls].push_back(msg);
        end
        fill_model(to_push[cls][0], expect_data[cls], expect_headers[cls]);
        if (expect_data[cls] != QUEUE_DATA_SLOTS) fail("fill pattern does not reach the capacity");
        fill_data[cls]    = 0;
        fill_headers[cls] = 0;
      end
      stalled = 0;
      for (int waited = 0; waited < 400 && stalled < 20; waited++) begin
        tick();
        stalled = (&(q_valid & ~q_ready)) ? stalled + 1 : 0;
      end
      for (int cls = 0; cls < CLASSES; cls++) begin
        $display("MEASURE fill_drain round %0d class %0d took %0d data slots, %0d messages", round,
                 cls, fill_data[cls], fill_headers[cls]);
        if (fill_data[cls] != expect_data[cls] || fill_headers[cls] != expect_headers[cls]) begin
          fail($sformatf("class %0d queue took %0d data slots and %0d messages, expected %0d and %0d",
                         cls, fill_data[cls], fill_headers[cls], expect_data[cls],
                         expect_headers[cls]));
        end
      end
      if (stalled < 20) fail("pushes did not stall on full queues");

      // Drain under backpressure
      dense          = 1'b0;
      peer_cap       <= '{p_hdr: 8'd255, p_data: 16'd4000, np_hdr: 8'd255, np_data: 16'd4000};
      peer_cap_valid <= 1'b1;
      tick();
      peer_cap_valid <= 1'b0;
      session_up     <= 1'b1;
      tick();
      wait_drained(4000);
    end
  endtask

  task automatic run_reset();
    for (int round = 0; round < 6; round++) begin
      bring_up(big_cap());
      gen_mix(msgs / 6, 1, 10);
      tick(range(10, 120));
      do_reset();
      // A push in the first cycle after reset
      gen_txn(CLASS_P, 1, 10);
      push_pct = 100;
      tick(range(2, 30));
      push_pct = 70;
    end
    bring_up(big_cap());
    wait_drained(msgs * 60);
  endtask

  // ===========================================================================
  // Grants withheld for work of an ended session
  // ===========================================================================
  // Each init grants less than the capacities, because messages of the ended
  // session still sit in the peer's queues. The peer frees them first, and
  // their credit comes back in the running counts, so the available credit
  // passes the grant. Without a cut, every session ends with all credit back.
  task automatic run_grant_withheld(input bit cut);
    for (int round = 0; round < 8; round++) begin
      credit_cap_t grant;
      int          held_p;
      int          held_p_data;
      int          held_np;
      int          held_np_data;
      held_p       = round % 3 == 0 ? RX_P_HDR : range(1, RX_P_HDR / 2);
      held_p_data  = range(held_p, held_p * 8 > RX_P_DATA ? RX_P_DATA : held_p * 8);
      held_np      = range(1, 8);
      held_np_data = range(held_np, held_np * 8);
      grant = '{p_hdr: 8'(RX_P_HDR - held_p), p_data: 16'(RX_P_DATA - held_p_data),
                np_hdr: 8'(RX_NP_HDR - held_np), np_data: 16'(RX_NP_DATA - held_np_data)};
      send_init(chance(50));
      tick(range(0, 5));
      peer_cap       <= grant;
      peer_held      <= CAP_HDR_W'(held_p);
      peer_cap_valid <= 1'b1;
      tick();
      peer_cap_valid <= 1'b0;
      peer_held      <= '0;
      tick();

      // Old messages ahead of the session's own in the peer's queues
      withheld_p_hdr = held_p;
      for (int index = 0; index < held_p; index++) begin
        free_at.push_back(longint'(cycle) + longint'(range(1, free_delay)));
        free_cls.push_back(CLASS_P);
        free_data.push_back(index == held_p - 1 ? held_p_data - (held_p - 1) * (held_p_data / held_p)
                            : held_p_data / held_p);
      end
      for (int index = 0; index < held_np; index++) begin
        free_at.push_back(longint'(cycle) + longint'(range(1, free_delay)));
        free_cls.push_back(CLASS_NP);
        free_data.push_back(index == held_np - 1 ?
                            held_np_data - (held_np - 1) * (held_np_data / held_np) :
                            held_np_data / held_np);
      end
      session_up <= 1'b1;
      tick();

      gen_mix(msgs / 8, 1, 10);
      if (cut) begin
        tick(range(20, 200));
      end else begin
        wait_drained(msgs * 200);
        while (freed_pending != freed_given) tick();
        tick(2);
      end
      end_session();
      tick(range(1, 10));
      $display("MEASURE %s round %0d held %0d, at the end returned %0d sent %0d P_LOST %0d", test,
               round, held_p, end_back, end_sent, end_lost);
    end
    bring_up(big_cap());
    wait_drained(msgs * 60);
  endtask

endmodule
