// =============================================================================
// tb_tl_rx.sv : Transaction layer receiver unit testbench
// =============================================================================

module tb_tl_rx;
  import pyl_tl_pkg::*;

  localparam int unsigned MAX_MSGS = 40000;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;
  longint      release_cycle;
  longint      enable_cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ===========================================================================
  // Device under test, on its own gated clock
  // ===========================================================================
  logic [DATA_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic [AXIS_RX_USER_W-1:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
  logic link_up;
  logic enable;
  logic rd_cpl_valid, rd_cpl_ready;
  msg_beat_t rd_cpl_beat;
  logic wr_cpl_valid, wr_cpl_ready;
  msg_beat_t wr_cpl_beat;
  logic p_valid, p_ready;
  msg_beat_t p_beat;
  logic np_valid, np_ready;
  msg_beat_t np_beat;
  logic mgr_idle;
  logic session_up, session_end, init_send, init_reply, init_sent;
  credit_cap_t init_cap;
  logic peer_cap_valid, peer_freed_valid, own_freed_valid;
  credit_cap_t peer_cap;
  logic [CAP_HDR_W-1:0] peer_held;
  credit_cnt_t peer_freed, own_freed;
  logic init_sent_flag, init_received, draining;
  rx_events_t events;
  logic busy;
  logic gclk;
  logic link_up_q, enable_q;
  logic wake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      enable_q  <= 1'b0;
    end else begin
      link_up_q <= link_up;
      enable_q  <= enable;
    end
  end

  assign wake = tvalid | init_sent | (link_up ^ link_up_q) | (enable ^ enable_q);

  pyl_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (busy | wake | ~rst_n),
      .test_en_i(1'b0),
      .gclk_o   (gclk)
  );

  pyl_tl_rx u_dut (
      .clk_i             (gclk),
      .rst_ni            (rst_n),
      .rx_axis_tdata_i   (tdata),
      .rx_axis_tkeep_i   (tkeep),
      .rx_axis_tuser_i   (tuser),
      .rx_axis_tlast_i   (tlast),
      .rx_axis_tvalid_i  (tvalid),
      .rx_axis_tready_o  (tready),
      .link_up_i         (link_up),
      .enable_i          (enable),
      .rd_cpl_valid_o    (rd_cpl_valid),
      .rd_cpl_ready_i    (rd_cpl_ready),
      .rd_cpl_beat_o     (rd_cpl_beat),
      .wr_cpl_valid_o    (wr_cpl_valid),
      .wr_cpl_ready_i    (wr_cpl_ready),
      .wr_cpl_beat_o     (wr_cpl_beat),
      .p_valid_o         (p_valid),
      .p_ready_i         (p_ready),
      .p_beat_o          (p_beat),
      .np_valid_o        (np_valid),
      .np_ready_i        (np_ready),
      .np_beat_o         (np_beat),
      .mgr_idle_i        (mgr_idle),
      .session_up_o      (session_up),
      .session_end_o     (session_end),
      .init_send_o       (init_send),
      .init_reply_o      (init_reply),
      .init_cap_o        (init_cap),
      .init_sent_i       (init_sent),
      .peer_cap_valid_o  (peer_cap_valid),
      .peer_cap_o        (peer_cap),
      .peer_held_o       (peer_held),
      .peer_freed_valid_o(peer_freed_valid),
      .peer_freed_o      (peer_freed),
      .own_freed_valid_o (own_freed_valid),
      .own_freed_o       (own_freed),
      .init_sent_flag_o  (init_sent_flag),
      .init_received_o   (init_received),
      .draining_o        (draining),
      .events_o          (events),
      .busy_o            (busy)
  );

  // ===========================================================================
  // Test control
  // ===========================================================================
  string test_name;
  int    seed;
  int    errors;
  int    n_msgs;
  int    p_ready_pct;
  int    np_ready_pct;

  task automatic fail(input string text);
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, text);
    errors++;
  endtask

  function automatic int rnd(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // ===========================================================================
  // Message building, from the header formats of the specification
  // ===========================================================================
  typedef struct {
    logic [3:0] mtype;
    int         nslots;
    slot_t      slots[16];
    int         id;
    int         cut;        // slots sent before an abort beat, 0 when whole
    int         trunc;      // slots sent before the next start, 0 when whole
    int         txn_last;   // id of the message that completes its transaction
    bit         txn_first;
    logic [15:0] stamp;
  } msg_t;

  function automatic slot_t make_hdr(input logic [3:0] mtype, input int nslots, input int tag,
                                     input int beat, input int nbeats, input bit last,
                                     input logic [2:0] size, input logic [1:0] burst);
    slot_t slot;
    slot          = {$urandom, $urandom, $urandom, $urandom};
    slot[3:0]     = 4'(nslots - 1);
    slot[7:4]     = mtype;
    slot[15:8]    = 8'(tag);
    slot[35:32]   = 4'(beat);
    slot[40:36]   = 5'(nbeats);
    slot[41]      = last;
    slot[54:52]   = size;
    slot[56:55]   = burst;
    return slot;
  endfunction

  function automatic void fill_data(ref msg_t msg);
    for (int index = 1; index < msg.nslots; index++) begin
      msg.slots[index] = {32'(msg.id), 32'(index), $urandom, $urandom};
    end
  endfunction

  // ===========================================================================
  // Reference model of the receiver's message rules
  // ===========================================================================
  typedef struct {
    bit valid;
    int tag;
    int next_beat;
  } write_state_t;

  write_state_t model_write[2];
  int           credit_used[4];
  int           held[4];
  int           freed_count[4];
  logic [15:0]  model_p_count;
  bit           model_session;
  msg_t         exp_p[$];
  msg_t         exp_np[$];
  msg_t         exp_rd[$];
  msg_t         exp_wr[$];
  msg_t         pend[2][$];
  int           exp_malformed, exp_aborted, exp_no_session, exp_credit;
  bit           model_posted[MAX_MSGS];  // taken as a posted message
  int           last_credit_value[4];

  function automatic bit is_write(input logic [3:0] mtype);
    return mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA};
  endfunction

  // A request dropped in session frees at once the credits its sender used
  function automatic void release_credit(input int klass);
    foreach (pend[klass][index]) begin
      freed_count[2*klass]++;
      freed_count[2*klass+1] += pend[klass][index].nslots - 1;
      held[2*klass]--;
      held[2*klass+1] -= pend[klass][index].nslots - 1;
    end
  endfunction

  // A request dropped before it entered its queue, with room for it
  function automatic void drop_credit(input logic [3:0] mtype, input int len_m1);
    int klass;
    if (!model_session || !(mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD}))
    begin
      return;
    end
    klass = (mtype inside {MSG_P_WR, MSG_P_DATA}) ? 0 : 1;
    credit_used[2*klass]++;
    credit_used[2*klass+1] += len_m1;
    freed_count[2*klass]++;
    freed_count[2*klass+1] += len_m1;
  endfunction

  // Decides the fate of one message, in stream order
  function automatic void model_take(ref msg_t msg);
    logic [3:0] mtype;
    int klass;
    int tag, beat, nbeats, len_m1;
    bit last, malformed;
    logic [2:0] size;
    logic [1:0] burst;

    mtype  = msg.slots[0][7:4];
    len_m1 = int'(msg.slots[0][3:0]);
    tag    = int'(msg.slots[0][15:8]);
    beat   = int'(msg.slots[0][35:32]);
    nbeats = int'(msg.slots[0][40:36]);
    last   = msg.slots[0][41];
    size   = msg.slots[0][54:52];
    burst  = msg.slots[0][56:55];
    klass  = (mtype inside {MSG_P_WR, MSG_P_DATA}) ? 0 : 1;

    // A new request ends the incomplete write of its class, from its header on
    if ((mtype == MSG_P_WR && model_write[0].valid)
        || ((mtype == MSG_NP_WR || mtype == MSG_NP_RD) && model_write[1].valid)) begin
      release_credit(klass);
      pend[klass].delete();
      model_write[klass].valid = 1'b0;
      exp_malformed++;
    end

    // The header ends that write even when the rest of its message is cut
    if (msg.cut != 0) begin
      exp_aborted++;
      drop_credit(mtype, len_m1);
      return;
    end
    if (msg.trunc != 0) begin
      exp_malformed++;
      drop_credit(mtype, len_m1);
      return;
    end

    malformed = 1'b0;
    if (!(mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD, MSG_CPL_WR,
                        MSG_CPL_RD, MSG_INIT, MSG_CREDIT})) malformed = 1'b1;
    if (mtype inside {MSG_NP_RD, MSG_CPL_WR, MSG_INIT, MSG_CREDIT} && len_m1 != 0) malformed = 1'b1;
    if ((is_write(mtype) || mtype == MSG_CPL_RD) && len_m1 == 0) malformed = 1'b1;
    if (mtype inside {MSG_P_WR, MSG_NP_WR, MSG_NP_RD} && (size > 3'd6 || burst == 2'd3)) begin
      malformed = 1'b1;
    end
    // Outside a session a data chunk belongs to a request dropped for it
    if (model_session && mtype inside {MSG_P_DATA, MSG_NP_DATA}
        && !(model_write[klass].valid && model_write[klass].tag == tag
             && model_write[klass].next_beat == beat)) malformed = 1'b1;
    if (malformed) begin
      exp_malformed++;
      drop_credit(mtype, len_m1);
      return;
    end

    if (mtype == MSG_INIT) return;
    if (mtype == MSG_CREDIT) begin
      if (model_session) begin
        exp_credit++;
        last_credit_value[0] = int'(msg.slots[0][27:16]);
        last_credit_value[1] = int'(msg.slots[0][43:32]);
        last_credit_value[2] = int'(msg.slots[0][59:48]);
        last_credit_value[3] = int'(msg.slots[0][75:64]);
      end
      return;
    end
    if (!model_session) begin
      exp_no_session++;
      return;
    end

    msg.stamp = model_p_count;
    if (mtype == MSG_CPL_RD) begin
      exp_rd.push_back(msg);
      return;
    end
    if (mtype == MSG_CPL_WR) begin
      exp_wr.push_back(msg);
      return;
    end

    // Requests wait in their class until the transaction is whole
    credit_used[2*klass]++;
    credit_used[2*klass+1] += msg.nslots - 1;
    held[2*klass]++;
    held[2*klass+1] += msg.nslots - 1;
    pend[klass].push_back(msg);
    model_posted[msg.id] = klass == 0;
    if (is_write(mtype)) begin
      model_write[klass] = '{valid: !last, tag: tag, next_beat: beat + nbeats};
    end
    if (mtype == MSG_NP_RD || last) begin
      foreach (pend[klass][index]) begin
        pend[klass][index].txn_last = msg.id;
        pend[klass][index].txn_first = index == 0;
        if (klass == 0) exp_p.push_back(pend[klass][index]);
        else exp_np.push_back(pend[klass][index]);
      end
      pend[klass].delete();
      if (klass == 0) model_p_count++;
    end
  endfunction

  // Session end in the model: partial writes go, and so do the non-posted
  // requests the completer has not started
  function automatic void model_session_end();
    model_session = 1'b0;
    for (int klass = 0; klass < 2; klass++) begin
      foreach (pend[klass][index]) begin
        held[2*klass]--;
        held[2*klass+1] -= pend[klass][index].nslots - 1;
      end
    end
    pend[0].delete();
    pend[1].delete();
    model_write[0].valid = 1'b0;
    model_write[1].valid = 1'b0;
  endfunction

  // ===========================================================================
  // Stream driver
  // ===========================================================================
  typedef struct {
    slot_t data;
    int    id;
    bit    first;
    bit    last;
    bit    cut;
  } stream_slot_t;

  stream_slot_t stream_q[$];
  longint       accepted_at[MAX_MSGS];
  longint       delivered_at[MAX_MSGS];
  longint       offered_at[MAX_MSGS];
  bit           beat_pending;
  bit           abort_next;
  int           full_beat_pct;
  int           idle_pct;
  longint       multi_until;
  int           starts_in_beat;
  int           slot_ids[4];
  bit           slot_last[4];
  bit           slot_first[4];
  int           ahead_ids[MAX_MSGS][$];  // messages ahead of a header in its last beat
  int           starts_ahead[MAX_MSGS];
  int           beat_slots;
  longint       accept_slots;
  longint       accept_first;
  longint       accept_last;

  task automatic push_msg(ref msg_t msg);
    int count;
    count = (msg.cut != 0) ? msg.cut : (msg.trunc != 0) ? msg.trunc : msg.nslots;
    for (int index = 0; index < count; index++) begin
      stream_q.push_back('{data: msg.slots[index], id: msg.id, first: index == 0,
                           last: index == msg.nslots - 1, cut: index == count - 1 && msg.cut != 0});
    end
  endtask

  task automatic idle_beat();
    tvalid = 1'b0;
    tdata  = 'x;
    tkeep  = '0;
    tuser  = '0;
    tlast  = 1'b0;
  endtask

  task automatic build_beat();
    int limit;
    idle_beat();
    if (abort_next) begin
      abort_next = 1'b0;
      tvalid = 1'b1;
      tuser  = 5'b10000;
      tlast  = 1'b1;
      beat_slots = 0;
      beat_pending = 1'b1;
      return;
    end
    if (stream_q.size() == 0 || rnd(1, 100) <= idle_pct) return;
    limit = (rnd(1, 100) <= full_beat_pct) ? 4 : rnd(1, 4);
    beat_slots = 0;
    tdata = '0;
    while (beat_slots < limit && stream_q.size() != 0) begin
      stream_slot_t item;
      item = stream_q.pop_front();
      tdata[beat_slots*SLOT_W+:SLOT_W] = item.data;
      tkeep[beat_slots*SLOT_BYTES+:SLOT_BYTES] = '1;
      tuser[beat_slots] = item.first;
      tlast = item.last;
      slot_ids[beat_slots] = item.id;
      slot_last[beat_slots] = item.last;
      slot_first[beat_slots] = item.first;
      beat_slots++;
      if (item.cut) begin
        abort_next = 1'b1;
        break;
      end
    end
    tvalid = 1'b1;
    beat_pending = 1'b1;
  endtask

  initial begin
    idle_beat();
    beat_pending = 1'b0;
    abort_next = 1'b0;
    forever begin
      @(posedge clk);
      if (tvalid && tready && rst_n) begin
        starts_in_beat = $countones(tuser[3:0]);
        if (accept_slots == 0) accept_first = longint'(cycle);
        accept_last = longint'(cycle);
        accept_slots += beat_slots;
        if (starts_in_beat > 1) multi_until = longint'(cycle) + starts_in_beat - 1;
        for (int slot = 0; slot < beat_slots; slot++) begin
          if (slot_last[slot]) accepted_at[slot_ids[slot]] = longint'(cycle);
        end

        // Messages and starts ahead of each header whose message ends in
        // this beat. A message that continues is a tail in its last beat.
        for (int slot = 0; slot < beat_slots; slot++) begin
          int id;
          bit ends;
          id = slot_ids[slot];
          if (!slot_first[slot]) continue;
          ends = 1'b0;
          for (int later = slot; later < beat_slots; later++) begin
            if (slot_ids[later] == id && slot_last[later]) ends = 1'b1;
          end
          ahead_ids[id].delete();
          starts_ahead[id] = 0;
          for (int earlier = 0; earlier < slot && ends; earlier++) begin
            if (slot_first[earlier]) starts_ahead[id]++;
            if (slot_ids[earlier] != id && (earlier == 0 || slot_ids[earlier] != slot_ids[earlier-1]))
            begin
              ahead_ids[id].push_back(slot_ids[earlier]);
            end
          end
        end
        beat_pending = 1'b0;
      end
      @(negedge clk);
      if (!beat_pending) build_beat();
    end
  end

  // ===========================================================================
  // Completer, requester and transmitter models
  // ===========================================================================
  slot_t  p_slots[$], np_slots[$], rd_slots[$], wr_slots[$];
  logic [15:0] p_stamp, np_stamp, rd_stamp, wr_stamp;
  int     delivered_p, delivered_np, delivered_cpl;
  bit     np_in_msg, p_in_msg, rd_in_msg, wr_in_msg;
  longint latency_min, latency_max;
  int     latency_runs;
  int     init_requests;
  credit_cap_t last_grant, prev_grant;
  bit     freed_exact;
  int     init_checked;
  bit     last_reply;
  int     init_sent_delay;
  int     sent_countdown;
  int     count_malformed, count_aborted, count_no_session, count_overdraw;
  int     count_p_received, count_np_received, count_cpl_received;
  int     count_start, count_end, count_peer_freed, count_peer_cap;
  bit     offered_p, offered_np;
  bit     strict_ready;
  longint cpl_beats_out;

  initial begin
    p_ready = 1'b0;
    np_ready = 1'b0;
    rd_cpl_ready = 1'b1;
    wr_cpl_ready = 1'b1;
    init_sent = 1'b0;
    sent_countdown = -1;
    forever begin
      @(negedge clk);
      p_ready  = rst_n && rnd(1, 100) <= p_ready_pct;
      np_ready = rst_n && rnd(1, 100) <= np_ready_pct;
      init_sent = 1'b0;
      if (sent_countdown == 0) init_sent = 1'b1;
      if (sent_countdown >= 0) sent_countdown--;
    end
  end

  // Checks a message delivered whole against the head of its expected queue
  task automatic check_msg(input string klass, ref msg_t exp_q[$], ref slot_t got[$],
                           input logic [15:0] stamp, input bit stamped);
    msg_t exp;
    if (exp_q.size() == 0) begin
      fail($sformatf("%s message delivered with none expected, header %h", klass, got[0]));
      return;
    end
    exp = exp_q.pop_front();
    delivered_at[exp.id] = longint'(cycle);
    if (got.size() != exp.nslots) begin
      fail($sformatf("%s message %0d has %0d slots, expected %0d", klass, exp.id, got.size(),
                     exp.nslots));
      return;
    end
    foreach (got[index]) begin
      if (got[index] !== exp.slots[index]) begin
        fail($sformatf("%s message %0d slot %0d is %h, expected %h", klass, exp.id, index,
                       got[index], exp.slots[index]));
        return;
      end
    end
    if (stamped && stamp !== exp.stamp) begin
      fail($sformatf("%s message %0d stamp %0d, expected %0d", klass, exp.id, stamp, exp.stamp));
    end
  endtask

  task automatic take_beat(input string klass, input msg_beat_t beat, ref slot_t got[$],
                           ref bit in_msg, ref msg_t exp_q[$], input bit stamped,
                           ref logic [15:0] stamp, ref int delivered, input bit credited);
    if (beat.count > 4 || (!beat.sop && beat.count == 0)) begin
      fail($sformatf("%s beat count %0d with sop %0b", klass, beat.count, beat.sop));
    end
    if (beat.sop == in_msg) fail($sformatf("%s sop %0b inside message %0b", klass, beat.sop, in_msg));

    // Every beat but the last carries four slots behind the header, except
    // the first beat of a completion of 6 to 8 slots, which can end where the
    // rest of the completion fits in one beat
    if (!beat.eop && beat.count != 4 && !(klass == "CPL_RD" && beat.sop
        && int'(beat.hdr[3:0]) inside {[5 : 7]} && int'(beat.hdr[3:0]) - int'(beat.count) <= 4))
    begin
      fail($sformatf("%s beat of %0d slots before the end of its message", klass, beat.count));
    end
    if (beat.sop) begin
      got.delete();
      got.push_back(beat.hdr);
      stamp = beat.stamp;
    end
    for (int slot = 0; slot < int'(beat.count); slot++) got.push_back(beat.slots[slot]);
    if (credited) begin
      int index;
      index = (klass == "P") ? 0 : 2;
      if (beat.eop) freed_count[index]++;
      freed_count[index+1] += int'(beat.count);
      if (beat.eop) held[index]--;
      held[index+1] -= int'(beat.count);
    end
    if (klass == "CPL_RD") cpl_beats_out++;
    if (klass == "CPL_WR" && !(beat.sop && beat.eop && beat.count == 0)) begin
      fail($sformatf("write completion beat with sop %0b eop %0b count %0d", beat.sop, beat.eop,
                     beat.count));
    end
    in_msg = !beat.eop;
    if (beat.eop) begin
      if (beat.abort) begin
        if (klass != "CPL_RD") fail($sformatf("abort on the %s stream", klass));
      end else begin
        check_msg(klass, exp_q, got, stamp, stamped);
        delivered++;
      end
    end
  endtask

  // A transaction must be whole at rx_axis before its first beat is offered
  task automatic check_offer(input string klass, input msg_beat_t beat, ref msg_t exp_q[$]);
    longint latency;
    if (!beat.sop || exp_q.size() == 0) return;
    if (accepted_at[exp_q[0].txn_last] < 0 || accepted_at[exp_q[0].txn_last] >= longint'(cycle))
    begin
      fail($sformatf("%s message %0d offered before its transaction is whole", klass,
                     exp_q[0].id));
    end
    latency = longint'(cycle) - accepted_at[exp_q[0].txn_last];
    offered_at[exp_q[0].id] = longint'(cycle);
    if (exp_q[0].txn_first) begin
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_runs++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && cycle > 1) begin
      if (p_valid && !offered_p) check_offer("P", p_beat, exp_p);
      if (np_valid && !offered_np) check_offer("NP", np_beat, exp_np);
      offered_p  = p_valid && !p_ready;
      offered_np = np_valid && !np_ready;
      if (p_valid && p_ready) begin
        take_beat("P", p_beat, p_slots, p_in_msg, exp_p, 1'b0, p_stamp, delivered_p, 1'b1);
      end
      if (np_valid && np_ready) begin
        take_beat("NP", np_beat, np_slots, np_in_msg, exp_np, 1'b1, np_stamp, delivered_np, 1'b1);
      end
      if (rd_cpl_valid && rd_cpl_ready) begin
        take_beat("CPL_RD", rd_cpl_beat, rd_slots, rd_in_msg, exp_rd, 1'b1, rd_stamp,
                  delivered_cpl, 1'b0);
      end
      if (wr_cpl_valid && wr_cpl_ready) begin
        take_beat("CPL_WR", wr_cpl_beat, wr_slots, wr_in_msg, exp_wr, 1'b1, wr_stamp,
                  delivered_cpl, 1'b0);
      end

      // CTRL.ENABLE set starts the quiet time again from the next cycle
      if (enable && !enable_q) enable_cycle = longint'(cycle) + 1;

      // Transmitter answers an init request
      if (init_send) begin
        init_requests++;
        last_reply = init_reply;
        prev_grant = last_grant;
        last_grant = init_cap;
        sent_countdown = init_sent_delay;
        if (longint'(cycle) < release_cycle + QUIET_CYCLES) begin
          fail($sformatf("init requested %0d cycles after reset, within the quiet time",
                         longint'(cycle) - release_cycle));
        end
        if (longint'(cycle) < enable_cycle + QUIET_CYCLES) begin
          fail($sformatf("init requested %0d cycles after CTRL.ENABLE set, within the quiet time",
                         longint'(cycle) - enable_cycle));
        end
      end

      // Events
      count_malformed    += int'(events.malformed);
      count_aborted      += int'(events.aborted);
      count_no_session   += int'(events.no_session);
      count_overdraw     += int'(events.overdraw);
      count_p_received   += int'(events.p_received);
      count_np_received  += int'(events.np_received);
      count_cpl_received += int'(events.cpl_received);
      count_start        += int'(events.session_start);
      count_end          += int'(events.session_end);
      count_peer_freed   += int'(peer_freed_valid);
      count_peer_cap     += int'(peer_cap_valid);

      // Ready low only while a beat with several starts is taken, or while
      // completion beats wait for the requester
      if (longint'(cycle) > release_cycle + 1 && !tready && longint'(cycle) > multi_until
          && (strict_ready || !(rd_cpl_valid || wr_cpl_valid))) begin
        fail("rx_axis_tready low without several starts in the beat");
      end
    end else if (cycle > 1) begin
      if (tready || p_valid || np_valid || rd_cpl_valid || wr_cpl_valid || init_send || session_up)
      begin
        fail("valid or ready high in reset");
      end
      p_in_msg = 1'b0;
      np_in_msg = 1'b0;
      rd_in_msg = 1'b0;
      wr_in_msg = 1'b0;
    end
  end

  bit debug;
  always @(posedge clk) begin
    if (debug && rst_n) begin
      $display("DBG %0d up %0b sent %0b rcv %0b pend %0b drain %0b pe %0b npe %0b idle %0b busy %0b tv %0b tr %0b",
               cycle, session_up, init_sent_flag, init_received, u_dut.u_session.pending_q, draining,
               u_dut.p_empty, u_dut.np_empty, mgr_idle, busy, tvalid, tready);
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int next_id;
  int credit_freed[4];
  credit_cnt_t own_freed_last;
  int open_write[2];   // chunks left of the write being generated per class
  int open_tag[2];
  int open_beat[2];
  int open_beats[2];
  int open_size[2];

  always @(posedge clk) begin
    if (rst_n && own_freed_valid) begin
      credit_freed[0] += int'(12'(own_freed.p_hdr - own_freed_last.p_hdr));
      credit_freed[1] += int'(12'(own_freed.p_data - own_freed_last.p_data));
      credit_freed[2] += int'(12'(own_freed.np_hdr - own_freed_last.np_hdr));
      credit_freed[3] += int'(12'(own_freed.np_data - own_freed_last.np_data));
      own_freed_last = own_freed;
    end
  end

  function automatic int grant_of(input int index);
    case (index)
      0: return int'(last_grant.p_hdr);
      1: return int'(last_grant.p_data);
      2: return int'(last_grant.np_hdr);
      default: return int'(last_grant.np_data);
    endcase
  endfunction

  function automatic int capacity_of(input int index);
    case (index)
      0: return RX_P_HDR;
      1: return RX_P_DATA;
      2: return RX_NP_HDR;
      default: return RX_NP_DATA;
    endcase
  endfunction

  function automatic bit has_credit(input msg_t msg);
    int index;
    index = (msg.slots[0][7:6] == 2'b00) ? 0 : 2;
    if (msg.slots[0][7:6] inside {2'b10, 2'b11}) return 1'b1;
    return credit_used[index] + 1 - credit_freed[index] <= grant_of(index)
        && credit_used[index+1] + msg.nslots - 1 - credit_freed[index+1] <= grant_of(index + 1);
  endfunction

  logic [3:0] msg_type[MAX_MSGS];
  bit         msg_relaxed[MAX_MSGS];

  task automatic send(ref msg_t msg, input bit respect_credit);
    if (debug) begin
      $display("MSG %0d type %h len %0d cut %0d tag %0d beat %0d nbeats %0d last %0b hdr %h", msg.id,
               msg.slots[0][7:4], msg.nslots, msg.cut, msg.slots[0][15:8], msg.slots[0][35:32],
               msg.slots[0][40:36], msg.slots[0][41], msg.slots[0]);
    end
    if (respect_credit) begin
      while (!has_credit(msg)) @(posedge clk);
    end
    msg_type[msg.id] = msg.slots[0][7:4];
    msg_relaxed[msg.id] = msg.slots[0][43];
    model_posted[msg.id] = 1'b0;
    model_take(msg);
    push_msg(msg);
    while (stream_q.size() > 48) @(posedge clk);
  endtask

  function automatic msg_t new_msg(input logic [3:0] mtype, input int nslots);
    msg_t msg;
    msg.mtype  = mtype;
    msg.nslots = nslots;
    msg.id     = next_id++;
    msg.cut    = 0;
    msg.trunc  = 0;
    msg.txn_last = msg.id;
    msg.stamp  = '0;
    accepted_at[msg.id] = -1;
    delivered_at[msg.id] = -1;
    offered_at[msg.id] = -1;
    return msg;
  endfunction

  // One chunk of the write in progress of a class, or a new write
  function automatic msg_t write_chunk(input int klass);
    msg_t msg;
    int beats, per_chunk, data_slots, nslots;
    bit strobe;
    logic [3:0] mtype;
    if (open_write[klass] == 0) begin
      open_size[klass] = rnd(0, 6);
      open_beats[klass] = rnd(1, 16);
      open_beat[klass] = 0;
      open_tag[klass] = (klass == 0) ? 0 : rnd(0, 63);
      per_chunk = int'(chunk_beats(3'(open_size[klass])));
      open_write[klass] = (open_beats[klass] + per_chunk - 1) / per_chunk;
      mtype = (klass == 0) ? MSG_P_WR : MSG_NP_WR;
    end else begin
      mtype = (klass == 0) ? MSG_P_DATA : MSG_NP_DATA;
    end
    per_chunk = int'(chunk_beats(3'(open_size[klass])));
    beats = open_beats[klass] - open_beat[klass];
    if (beats > per_chunk) beats = per_chunk;
    data_slots = beats * int'(pyl_tl_pkg::beat_slots(3'(open_size[klass])));
    strobe = rnd(0, 3) == 0;
    nslots = 1 + int'(strobe) + data_slots;
    msg = new_msg(mtype, nslots);
    msg.slots[0] = make_hdr(mtype, nslots, open_tag[klass], open_beat[klass], beats,
                            open_write[klass] == 1, 3'(open_size[klass]), 2'd1);
    msg.slots[0][42] = strobe;
    if (mtype inside {MSG_P_DATA, MSG_NP_DATA}) msg.slots[0][127:48] = '0;
    fill_data(msg);
    open_beat[klass] += beats;
    open_write[klass]--;
    return msg;
  endfunction

  // Random legal and illegal messages
  task automatic random_traffic(input int count, input int error_pct);
    for (int index = 0; index < count; index++) begin
      msg_t msg;
      int pick;
      pick = rnd(1, 100);
      if (pick <= 30) begin
        msg = write_chunk(0);
      end else if (pick <= 45) begin
        msg = write_chunk(1);
      end else if (pick <= 60) begin
        msg = new_msg(MSG_NP_RD, 1);
        msg.slots[0] = make_hdr(MSG_NP_RD, 1, rnd(0, 63), 0, 0, 1'b0, 3'(rnd(0, 6)), 2'(rnd(0, 2)));

        // A read inside a non-posted write ends that write
        if (open_write[1] != 0 && rnd(1, 100) <= error_pct) begin
          open_write[1] = 0;
        end else if (open_write[1] != 0) begin
          msg = write_chunk(1);
        end
      end else if (pick <= 70) begin
        msg = new_msg(MSG_CPL_WR, 1);
        msg.slots[0] = make_hdr(MSG_CPL_WR, 1, rnd(0, 63), 0, 0, 1'b1, 3'd0, 2'd0);
      end else if (pick <= 88) begin
        int beats;
        beats = rnd(1, 8);
        msg = new_msg(MSG_CPL_RD, 1 + beats);
        msg.slots[0] = make_hdr(MSG_CPL_RD, 1 + beats, rnd(0, 63), 0, beats, 1'b1, 3'd0, 2'd0);
        fill_data(msg);
      end else if (pick <= 92) begin
        msg = new_msg(MSG_CREDIT, 1);
        msg.slots[0] = make_hdr(MSG_CREDIT, 1, 0, 0, 0, 1'b0, 3'd0, 2'd0);
      end else begin
        msg = write_chunk(0);
      end

      // Errors
      if (rnd(1, 100) <= error_pct) begin
        int kind;
        kind = rnd(0, 5);
        if (kind == 0 && msg.nslots > 1) begin
          msg.cut = rnd(1, msg.nslots - 1);
        end else if (kind == 5 && msg.nslots > 1 && index < count - 1) begin
          msg.trunc = rnd(1, msg.nslots - 1);
        end else if (kind == 1) begin
          msg.slots[0][7:4] = 4'(3'(rnd(0, 3)) == 0 ? 2 : (rnd(0, 1) ? 7 : 4'hE));
        end else if (kind == 2 && msg.mtype inside {MSG_P_WR, MSG_NP_WR, MSG_NP_RD}) begin
          msg.slots[0][54:52] = 3'd7;
        end else if (kind == 3 && msg.mtype inside {MSG_P_DATA, MSG_NP_DATA}) begin
          msg.slots[0][35:32] = msg.slots[0][35:32] + 4'd1;
        end else if (kind == 4 && msg.mtype == MSG_CPL_WR) begin
          msg.slots[0][7:4] = MSG_NP_RD;
          msg.slots[0][54:52] = 3'd0;
          msg.slots[0][56:55] = 2'd3;
        end
      end
      send(msg, 1'b1);
    end
  endtask

  // ===========================================================================
  // Session helpers
  // ===========================================================================
  task automatic send_init(input bit reply);
    msg_t msg;
    msg = new_msg(MSG_INIT, 1);
    msg.slots[0] = '0;
    msg.slots[0][7:4] = MSG_INIT;
    msg.slots[0][8] = reply;
    msg.slots[0][23:16] = 8'(RX_P_HDR);
    msg.slots[0][39:24] = 16'(RX_P_DATA);
    msg.slots[0][47:40] = 8'(RX_NP_HDR);
    msg.slots[0][63:48] = 16'(RX_NP_DATA);
    send(msg, 1'b0);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (stream_q.size() == 0 && !tvalid && !busy && !abort_next) quiet++;
      else quiet = 0;
    end
  endtask

  // Counts from the last init request checked, so a request that came while
  // the bench waited is still seen. Credits restart with this end's init.
  // The stream is sent while the completer may hold the queues
  task automatic wait_stream();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (stream_q.size() == 0 && !tvalid && !abort_next) quiet++;
      else quiet = 0;
    end
  endtask

  // Cycles left of the quiet time after the last reset or CTRL.ENABLE set,
  // counting an enable set at this negedge and not yet seen by the design
  function automatic int quiet_left();
    longint start;
    longint left;
    start = release_cycle > enable_cycle ? release_cycle : enable_cycle;
    if (rst_n && enable && !enable_q && longint'(cycle) + 1 > start) start = longint'(cycle) + 1;
    left = start + QUIET_CYCLES - longint'(cycle);
    return left > 0 ? int'(left) : 0;
  endfunction

  // An opening init restarts the running counts with a fresh grant, an
  // answer to a later init repeats the grant and keeps the counts
  task automatic expect_init(input bit reply, input int limit, input bit opening = 1'b1);
    repeat (limit) begin
      if (init_requests != init_checked) break;
      @(posedge clk);
    end
    if (init_requests == init_checked) fail($sformatf("no init request within %0d cycles", limit));
    else if (init_requests != init_checked + 1) fail("more than one init request");
    else if (last_reply != reply) fail($sformatf("init request with REPLY %0b", last_reply));
    init_checked = init_requests;
    if (last_grant.p_hdr > RX_P_HDR || last_grant.p_data > RX_P_DATA
        || last_grant.np_hdr > RX_NP_HDR || last_grant.np_data > RX_NP_DATA) begin
      fail($sformatf("init grant %p above the capacities", last_grant));
    end
    if (!opening && last_grant != prev_grant) begin
      fail($sformatf("answer grants %p, the opening init granted %p", last_grant, prev_grant));
    end
    wait_cycles(init_sent_delay + 3);
    if (opening) begin
      foreach (credit_used[index]) begin
        credit_used[index] = 0;
        freed_count[index] = 0;
      end
      credit_freed[0] = int'(own_freed.p_hdr);
      credit_freed[1] = int'(own_freed.p_data);
      credit_freed[2] = int'(own_freed.np_hdr);
      credit_freed[3] = int'(own_freed.np_data);
      own_freed_last = own_freed;
      if (freed_exact && own_freed != '0) fail("own_freed not restarted at the init");
    end
  endtask

  task automatic expect_no_init(input int cycles);
    wait_cycles(cycles);
    if (init_requests != init_checked) fail("init requested when none was due");
    init_checked = init_requests;
  endtask

  task automatic expect_state(input bit up, input bit sent, input bit received);
    wait_cycles(4);
    if (session_up !== up || init_sent_flag !== sent || init_received !== received) begin
      fail($sformatf("session %0b INIT_SENT %0b INIT_RECEIVED %0b, expected %0b %0b %0b",
                     session_up, init_sent_flag, init_received, up, sent, received));
    end
  endtask

  // The peer answers this end's opening init
  task automatic bring_up();
    expect_init(1'b0, quiet_left() + 40);
    expect_state(1'b0, 1'b1, 1'b0);
    send_init(1'b1);
    wait_quiet();
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    expect_no_init(10);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = longint'(cycle);
    foreach (credit_used[index]) begin
      credit_used[index] = 0;
      credit_freed[index] = 0;
    end
    own_freed_last = '0;
    model_p_count = '0;
    held = '{default: 0};
  endtask

  function automatic void clear_model();
    held = '{default: 0};
    exp_p.delete();
    exp_np.delete();
    exp_rd.delete();
    exp_wr.delete();
    pend[0].delete();
    pend[1].delete();
    model_write[0].valid = 1'b0;
    model_write[1].valid = 1'b0;
    open_write[0] = 0;
    open_write[1] = 0;
  endfunction

  task automatic final_checks(input bit exact_counts);
    wait_quiet();
    if (exp_p.size() != 0) fail($sformatf("%0d P messages not delivered", exp_p.size()));
    if (exp_np.size() != 0) fail($sformatf("%0d NP messages not delivered", exp_np.size()));
    if (exp_rd.size() != 0) fail($sformatf("%0d read completions not delivered", exp_rd.size()));
    if (exp_wr.size() != 0) fail($sformatf("%0d write completions not delivered", exp_wr.size()));
    if (count_overdraw != 0) fail($sformatf("%0d overdraws with credits respected", count_overdraw));
    if (freed_exact && (12'(freed_count[0]) != own_freed.p_hdr
        || 12'(freed_count[1]) != own_freed.p_data || 12'(freed_count[2]) != own_freed.np_hdr
        || 12'(freed_count[3]) != own_freed.np_data)) begin
      fail($sformatf("own_freed %p, completer took and drops freed %p", own_freed, freed_count));
    end

    // The peer's view of the credits, grant plus freed minus used, matches
    // the free entries, so no entry is counted twice or never
    for (int index = 0; index < 4; index++) begin
      if (grant_of(index) + credit_freed[index] - credit_used[index]
          != capacity_of(index) - held[index]) begin
        fail($sformatf("credit %0d: grant %0d + freed %0d - used %0d, but %0d of %0d free", index,
                       grant_of(index), credit_freed[index], credit_used[index],
                       capacity_of(index) - held[index], capacity_of(index)));
      end
    end
    if (count_peer_freed != exp_credit) begin
      fail($sformatf("%0d peer_freed pulses, %0d credit updates in session", count_peer_freed,
                     exp_credit));
    end
    if (exp_credit != 0 && (peer_freed.p_hdr != 12'(last_credit_value[0])
        || peer_freed.p_data != 12'(last_credit_value[1])
        || peer_freed.np_hdr != 12'(last_credit_value[2])
        || peer_freed.np_data != 12'(last_credit_value[3]))) begin
      fail("peer_freed differs from the last credit update");
    end
    if (exact_counts) begin
      if (count_malformed != exp_malformed) begin
        fail($sformatf("MALFORMED %0d, expected %0d", count_malformed, exp_malformed));
      end
      if (count_aborted != exp_aborted) begin
        fail($sformatf("ABORTED %0d, expected %0d", count_aborted, exp_aborted));
      end
      if (count_no_session != exp_no_session) begin
        fail($sformatf("NO_SESSION %0d, expected %0d", count_no_session, exp_no_session));
      end
      if (count_cpl_received != delivered_cpl) begin
        fail($sformatf("CPL_RECEIVED %0d, %0d completions passed", count_cpl_received,
                       delivered_cpl));
      end
    end else begin
      // Two drops in one cycle count once
      if (count_malformed > exp_malformed || count_malformed == 0 && exp_malformed != 0) begin
        fail($sformatf("MALFORMED %0d, expected up to %0d", count_malformed, exp_malformed));
      end
      if (count_aborted > exp_aborted || count_aborted == 0 && exp_aborted != 0) begin
        fail($sformatf("ABORTED %0d, expected up to %0d", count_aborted, exp_aborted));
      end
    end
  endtask

  // ===========================================================================
  // Dropped write helpers
  // ===========================================================================
  // A write of exactly two chunks, its second chunk held back
  task automatic split_write(input int klass, input int tag, output msg_t first,
                             output msg_t rest);
    do begin
      open_write[klass] = 0;
      first = write_chunk(klass);
    end while (open_write[klass] != 1);
    if (klass == 1) begin
      open_tag[klass] = tag;
      first.slots[0][15:8] = 8'(tag);
    end
    rest = write_chunk(klass);
  endtask

  // A whole write of at least two chunks, sent with credit
  task automatic send_write(input int klass, input int tag);
    msg_t msg;
    do begin
      open_write[klass] = 0;
      msg = write_chunk(klass);
    end while (open_write[klass] == 0);
    if (klass == 1) begin
      open_tag[klass] = tag;
      msg.slots[0][15:8] = 8'(tag);
    end
    forever begin
      send(msg, 1'b1);
      if (open_write[klass] == 0) break;
      msg = write_chunk(klass);
    end
  endtask

  // A write of one chunk
  task automatic send_single(input int klass, input int tag);
    msg_t msg;
    do begin
      open_write[klass] = 0;
      msg = write_chunk(klass);
    end while (open_write[klass] != 0);
    if (klass == 1) msg.slots[0][15:8] = 8'(tag);
    send(msg, 1'b1);
  endtask

  // Drops are counted one step at a time, so two never share a cycle. The
  // added count is checked too, to catch a step that does not build its case.
  task automatic check_step(input string step, input int added, ref int malformed_before);
    wait_quiet();
    if (exp_malformed - malformed_before != added) begin
      fail($sformatf("%s: model counts %0d MALFORMED, the step builds %0d", step,
                     exp_malformed - malformed_before, added));
    end
    if (count_malformed != exp_malformed) begin
      fail($sformatf("%s: MALFORMED %0d, expected %0d", step, count_malformed, exp_malformed));
    end
    if (exp_p.size() != 0 || exp_np.size() != 0) begin
      fail($sformatf("%s: %0d P and %0d NP messages not delivered", step, exp_p.size(),
                     exp_np.size()));
    end
    malformed_before = exp_malformed;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Random legal and illegal traffic with random completer readiness
  task automatic test_random(input int error_pct);
    bring_up();
    random_traffic(n_msgs, error_pct);
    final_checks(1'b0);
    $display("MEASURE %s latency min %0d max %0d over %0d requests", test_name, latency_min,
             latency_max, latency_runs);
    $display("INFO %s: %0d P, %0d NP, %0d CPL delivered, %0d malformed, %0d aborted", test_name,
             delivered_p, delivered_np, delivered_cpl, count_malformed, count_aborted);
  endtask

  // Requests one at a time into empty queues, with the completer ready
  task automatic test_latency();
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    bring_up();
    for (int index = 0; index < 20; index++) begin
      msg_t msg;
      msg = new_msg(MSG_NP_RD, 1);
      msg.slots[0] = make_hdr(MSG_NP_RD, 1, index, 0, 0, 1'b0, 3'd6, 2'd1);
      send(msg, 1'b1);
      wait_quiet();
      open_write[0] = 0;
      msg = write_chunk(0);
      while (open_write[0] != 0) begin
        send(msg, 1'b1);
        msg = write_chunk(0);
      end
      send(msg, 1'b1);
      wait_quiet();
    end
    final_checks(1'b1);
    $display("MEASURE %s latency min %0d max %0d over %0d requests", test_name, latency_min,
             latency_max, latency_runs);
    if (latency_max > 2) fail($sformatf("latency %0d above 2 cycles", latency_max));
  endtask

  // Completions of 0 to 8 data slots and one-chunk requests of 0 to 8 data
  // slots, each alone, with its header at every slot of a full receive beat
  // and then in beats of 1 to 4 slots. The slots ahead of the header carry no
  // start mark, or with behind_credit a credit update starts the beat. Of the
  // four cycles from the last slot at rx_axis to the first RVALID or BVALID
  // the requester takes three, so a completion's last beat must be taken in
  // the cycle after that slot. Requests are held to the two cycles of
  // rx_latency when alone, and only reported behind a credit update.
  task automatic test_shape_latency(input bit behind_credit);
    int worst_cpl;
    int worst_req;
    int cases;
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    worst_cpl = 0;
    worst_req = 0;
    cases = 0;
    bring_up();
    for (int round = 0; round < (behind_credit ? 1 : 8); round++) begin
      full_beat_pct = (round == 0) ? 100 : 0;
      for (int lead = int'(behind_credit); lead < 4; lead++) begin
        for (int kind = 0; kind < 5; kind++) begin
          for (int data = 0; data <= 8; data++) begin
            msg_t msg;
            logic [3:0] mtype;
            longint latency;
            int limit;
            if ((kind == 1 || kind == 4) != (data == 0)) continue;
            case (kind)
              0: mtype = MSG_CPL_RD;
              1: mtype = MSG_CPL_WR;
              2: mtype = MSG_P_WR;
              3: mtype = MSG_NP_WR;
              default: mtype = MSG_NP_RD;
            endcase
            msg = new_msg(mtype, 1 + data);
            msg.slots[0] = make_hdr(mtype, 1 + data, kind == 2 ? 0 : rnd(0, 63), 0, data, 1'b1,
                                    3'd4, 2'd1);
            fill_data(msg);

            wait_quiet();
            for (int slot = 0; slot < lead; slot++) begin
              if (slot == 0 && behind_credit) begin
                msg_t credit;
                credit = new_msg(MSG_CREDIT, 1);
                credit.slots[0] = make_hdr(MSG_CREDIT, 1, 0, 0, 0, 1'b0, 3'd0, 2'd0);
                send(credit, 1'b0);
              end else begin
                stream_q.push_back('{data: {$urandom, $urandom, $urandom, $urandom}, id: msg.id,
                                     first: 1'b0, last: 1'b0, cut: 1'b0});
              end
            end
            send(msg, 1'b1);
            wait_quiet();
            cases++;

            if (kind < 2) begin
              latency = delivered_at[msg.id] - accepted_at[msg.id];
              limit = 1;
              if (latency > worst_cpl) worst_cpl = int'(latency);
            end else begin
              latency = offered_at[msg.id] - accepted_at[msg.id];
              limit = 2;
              if (latency > worst_req) worst_req = int'(latency);
            end
            if (accepted_at[msg.id] < 0 || latency < 1
                || (latency > limit && (kind < 2 || !behind_credit))) begin
              fail($sformatf("type %h of %0d slots, %0d slots after a beat start, %s beats: %0d cycles from its last slot, limit %0d",
                             mtype, 1 + data, lead, round == 0 ? "full" : "random",
                             latency, limit));
            end
          end
        end
      end
    end

    // Completions longer than nine slots, which the requester drops, can still
    // close two beats in one cycle, here beside a write completion
    full_beat_pct = 100;
    for (int data = 9; data <= 15 && !behind_credit; data++) begin
      msg_t msg;
      msg_t answer;
      wait_quiet();
      msg = new_msg(MSG_CPL_RD, 1 + data);
      msg.slots[0] = make_hdr(MSG_CPL_RD, 1 + data, rnd(0, 63), 0, 8, 1'b1, 3'd4, 2'd1);
      fill_data(msg);
      answer = new_msg(MSG_CPL_WR, 1);
      answer.slots[0] = make_hdr(MSG_CPL_WR, 1, rnd(0, 63), 0, 0, 1'b1, 3'd0, 2'd0);
      send(msg, 1'b0);
      send(answer, 1'b0);
    end
    final_checks(1'b1);
    $display("MEASURE %s worst completion %0d cycles, worst request %0d cycles over %0d messages",
             test_name, worst_cpl, worst_req, cases);
  endtask

  // Messages that a session that is down drops
  task automatic send_outside_session();
    msg_t msg;
    msg = new_msg(MSG_NP_RD, 1);
    msg.slots[0] = make_hdr(MSG_NP_RD, 1, 3, 0, 0, 1'b0, 3'd2, 2'd1);
    send(msg, 1'b0);
    msg = new_msg(MSG_CPL_WR, 1);
    msg.slots[0] = make_hdr(MSG_CPL_WR, 1, 3, 0, 0, 1'b1, 3'd0, 2'd0);
    send(msg, 1'b0);
    open_write[0] = 0;
    msg = write_chunk(0);
    send(msg, 1'b0);
    open_write[0] = 0;
    msg = new_msg(MSG_CREDIT, 1);
    msg.slots[0] = make_hdr(MSG_CREDIT, 1, 0, 0, 0, 1'b0, 3'd0, 2'd0);
    send(msg, 1'b0);
  endtask

  // Section 8.1 step by step
  task automatic test_session();
    // Quiet time: everything dropped, the peer's init too, nothing sent
    send_outside_session();
    send_init(1'b0);
    wait_cycles(200);
    expect_state(1'b0, 1'b0, 1'b0);
    if (count_peer_cap != 0) fail("peer init taken during the quiet time");
    if (init_requests != 0) fail("init requested during the quiet time");
    bring_up();
    if (count_start != 1) fail("no session start event");

    // Simultaneous start: both open, each answers the other, and the late
    // answer is ignored
    @(negedge clk);
    link_up = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    expect_no_init(60);
    @(negedge clk);
    link_up = 1'b1;
    expect_init(1'b0, 40);
    send_init(1'b0);
    expect_init(1'b1, 40, 1'b0);
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    send_init(1'b1);
    wait_quiet();
    expect_state(1'b1, 1'b1, 1'b1);
    expect_no_init(20);
    if (count_end != 1 || count_peer_cap != 2) begin
      fail($sformatf("late answer not ignored: %0d ends, %0d peer_cap pulses", count_end,
                     count_peer_cap));
    end
    random_traffic(200, 0);
    wait_quiet();

    // Peer restart while up: end, then an answer that opens a new grant
    send_init(1'b0);
    wait_quiet();
    if (count_end != 2) fail("no session end on the peer's restart");
    model_session_end();
    expect_init(1'b1, 40);
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    random_traffic(200, 0);
    wait_quiet();

    // Answer while up: ignored
    send_init(1'b1);
    wait_quiet();
    expect_state(1'b1, 1'b1, 1'b1);
    expect_no_init(20);
    if (count_end != 2) fail("answer while up ended the session");

    // Requests, completions and credit updates outside a session, then the
    // peer's answer brings the session up without an answer back
    @(negedge clk);
    link_up = 1'b0;
    wait_quiet();
    model_session_end();
    @(negedge clk);
    link_up = 1'b1;
    expect_init(1'b0, 40);
    expect_state(1'b0, 1'b1, 1'b0);
    send_outside_session();
    wait_quiet();
    send_init(1'b1);
    wait_quiet();
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    expect_no_init(20);

    // Enable cleared and set again, both flags cleared, the peer answers
    @(negedge clk);
    enable = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    expect_no_init(60);
    @(negedge clk);
    enable = 1'b1;
    bring_up();
    random_traffic(200, 0);
    final_checks(1'b1);
    if (count_end != 4 || count_start != 5) begin
      fail($sformatf("%0d session starts and %0d ends, expected 5 and 4", count_start, count_end));
    end
  endtask

  // Session end with queues held: whole posted writes stay, the rest goes,
  // and the answer goes at once with the free entries as its grant
  task automatic test_drain();
    msg_t msg;
    int kept;
    bring_up();
    p_ready_pct = 0;
    np_ready_pct = 0;
    for (int index = 0; index < 3; index++) begin
      msg = new_msg(MSG_NP_RD, 1);
      msg.slots[0] = make_hdr(MSG_NP_RD, 1, index, 0, 0, 1'b0, 3'd2, 2'd1);
      send(msg, 1'b1);
    end
    for (int index = 0; index < 6; index++) begin
      open_write[0] = 0;
      do begin
        msg = write_chunk(0);
        send(msg, 1'b1);
      end while (open_write[0] != 0);
    end
    open_write[1] = 0;
    do begin
      msg = write_chunk(1);
      send(msg, 1'b1);
    end while (open_write[1] != 0);

    // A partial posted write at the tail
    do begin
      open_write[0] = 0;
      msg = write_chunk(0);
    end while (open_write[0] == 0);
    send(msg, 1'b1);
    wait_stream();
    mgr_idle = 1'b0;

    // The completer takes P beats at random around the init
    p_ready_pct = 50;
    freed_exact = 1'b0;
    send_init(1'b0);
    wait_stream();
    model_session_end();

    // The NP read offered before the end still goes, the rest of NP is dropped
    kept = exp_np.size();
    while (exp_np.size() > 1) begin
      msg = exp_np.pop_back();
      held[2]--;
      held[3] -= msg.nslots - 1;
    end
    expect_init(1'b1, 40);
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    if (!draining) fail("DRAINING clear while the queues hold requests");
    if (last_grant.p_hdr >= RX_P_HDR || last_grant.p_data >= RX_P_DATA) begin
      fail($sformatf("grant %p with posted writes still queued", last_grant));
    end
    p_ready_pct = 100;
    np_ready_pct = 100;
    wait_stream();
    wait_cycles(20);
    if (p_valid || np_valid) fail("receive queues not drained");
    if (kept < 2) fail("drain test queued too little");
    if (!draining) fail("DRAINING clear while the manager port is busy");
    mgr_idle = 1'b1;
    wait_cycles(5);
    if (draining) fail("DRAINING set with the queues empty and the manager port idle");
    random_traffic(200, 0);
    final_checks(1'b1);
  endtask

  // Overdraw: requests beyond the queue while the completer is stalled
  task automatic test_overdraw();
    msg_t msg;
    bring_up();
    p_ready_pct = 0;
    np_ready_pct = 0;
    for (int index = 0; index < RX_P_HDR + 3; index++) begin
      msg = new_msg(MSG_P_WR, 2);
      msg.slots[0] = make_hdr(MSG_P_WR, 2, 0, 0, 1, 1'b1, 3'd2, 2'd1);
      fill_data(msg);
      if (index < RX_P_HDR) model_take(msg);
      push_msg(msg);
    end
    for (int index = 0; index < RX_NP_DATA / 8 + 2; index++) begin
      msg = new_msg(MSG_NP_WR, 9);
      msg.slots[0] = make_hdr(MSG_NP_WR, 9, index, 0, 2, 1'b1, 3'd6, 2'd1);
      fill_data(msg);
      if (index < RX_NP_DATA / 8) model_take(msg);
      push_msg(msg);
    end
    wait_stream();
    if (count_overdraw != 5) fail($sformatf("OVERDRAW %0d, expected 5", count_overdraw));
    count_overdraw = 0;
    p_ready_pct = 100;
    np_ready_pct = 100;
    final_checks(1'b1);
  endtask

  // Overdraws packed at full rate between messages that fit, in the same
  // beats, so only the message without room is dropped
  task automatic take_or_overdraw(ref msg_t msg, input bit fits);
    if (fits) model_take(msg);
    push_msg(msg);
  endtask

  task automatic test_overdraw_packed();
    msg_t msg;
    idle_pct = 0;
    full_beat_pct = 100;
    bring_up();
    p_ready_pct = 0;
    np_ready_pct = 0;

    // P headers full, then a mix where both P writes overdraw
    for (int index = 0; index < RX_P_HDR; index++) begin
      msg = new_msg(MSG_P_WR, 2);
      msg.slots[0] = make_hdr(MSG_P_WR, 2, 0, 0, 1, 1'b1, 3'd2, 2'd1);
      fill_data(msg);
      take_or_overdraw(msg, 1'b1);
    end
    for (int round = 0; round < 4; round++) begin
      msg = new_msg(MSG_CPL_RD, 3);
      msg.slots[0] = make_hdr(MSG_CPL_RD, 3, round, 0, 2, 1'b1, 3'd0, 2'd0);
      fill_data(msg);
      take_or_overdraw(msg, 1'b1);
      msg = new_msg(MSG_P_WR, 1 + round % 3 + 1);
      msg.slots[0] = make_hdr(MSG_P_WR, 1 + round % 3 + 1, 0, 0, 1, 1'b1, 3'd2, 2'd1);
      fill_data(msg);
      take_or_overdraw(msg, 1'b0);
      msg = new_msg(MSG_NP_RD, 1);
      msg.slots[0] = make_hdr(MSG_NP_RD, 1, round, 0, 0, 1'b0, 3'd2, 2'd1);
      take_or_overdraw(msg, 1'b1);
      msg = new_msg(MSG_CPL_WR, 1);
      msg.slots[0] = make_hdr(MSG_CPL_WR, 1, round, 0, 0, 1'b1, 3'd0, 2'd0);
      take_or_overdraw(msg, 1'b1);
    end
    wait_stream();
    if (count_overdraw != 4) fail($sformatf("P: OVERDRAW %0d, expected 4", count_overdraw));
    count_overdraw = 0;
    p_ready_pct = 100;
    np_ready_pct = 100;
    wait_quiet();
    p_ready_pct = 0;
    np_ready_pct = 0;

    // NP data full, then overdrawing NP writes around a read and P writes
    // that fit. A read needs no data slot, so it still fits.
    for (int index = 0; index < RX_NP_DATA / 8; index++) begin
      msg = new_msg(MSG_NP_WR, 9);
      msg.slots[0] = make_hdr(MSG_NP_WR, 9, index, 0, 2, 1'b1, 3'd6, 2'd1);
      fill_data(msg);
      take_or_overdraw(msg, 1'b1);
    end
    for (int round = 0; round < 4; round++) begin
      msg = new_msg(MSG_NP_WR, 2 + round);
      msg.slots[0] = make_hdr(MSG_NP_WR, 2 + round, 40 + round, 0, 1, 1'b1, 3'd4, 2'd1);
      fill_data(msg);
      take_or_overdraw(msg, 1'b0);
      msg = new_msg(MSG_P_WR, 5);
      msg.slots[0] = make_hdr(MSG_P_WR, 5, 0, 0, 1, 1'b1, 3'd6, 2'd1);
      fill_data(msg);
      take_or_overdraw(msg, 1'b1);
      msg = new_msg(MSG_NP_RD, 1);
      msg.slots[0] = make_hdr(MSG_NP_RD, 1, 50 + round, 0, 0, 1'b0, 3'd2, 2'd1);
      take_or_overdraw(msg, 1'b1);
    end
    wait_stream();
    if (count_overdraw != 4) fail($sformatf("NP: OVERDRAW %0d, expected 4", count_overdraw));
    count_overdraw = 0;
    p_ready_pct = 100;
    np_ready_pct = 100;
    final_checks(1'b1);
    $display("INFO %s: %0d P, %0d NP, %0d CPL delivered", test_name, delivered_p, delivered_np,
             delivered_cpl);
  endtask

  // Reset in mid-traffic just after the peer's init, with the peer's init
  // also waiting in the first cycle after reset. Both are lost, so this end
  // opens and the peer answers.
  task automatic test_reset();
    bring_up();
    fork
      random_traffic(n_msgs, 5);
    join_none
    wait_cycles(rnd(300, 600));
    disable fork;
    wait_stream();
    send_init(1'b0);
    while (count_peer_cap == 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    stream_q.delete();
    abort_next = 1'b0;
    clear_model();
    model_session_end();
    wait_cycles(3);

    // Peer's init held at rx_axis from the last cycle of reset
    @(negedge clk);
    tdata = '0;
    tdata[7:4] = MSG_INIT;
    tdata[23:16] = 8'(RX_P_HDR);
    tkeep = '0;
    tkeep[SLOT_BYTES-1:0] = '1;
    tuser = 5'b00001;
    tlast = 1'b1;
    tvalid = 1'b1;
    beat_slots = 0;
    beat_pending = 1'b1;
    foreach (credit_used[index]) begin
      credit_used[index] = 0;
      credit_freed[index] = 0;
    end
    own_freed_last = '0;
    model_p_count = '0;
    freed_count = '{default: 0};
    init_checked = init_requests;
    count_peer_cap = 0;
    rst_n = 1'b1;
    release_cycle = longint'(cycle);

    // Not taken at the first edge, ready from it, taken at the second
    @(negedge clk);
    if (!beat_pending) fail("beat offered in the first cycle after reset taken in that cycle");
    if (!tready) fail("rx_axis_tready still low after the first edge after reset");
    @(negedge clk);
    if (beat_pending) fail("beat offered in the first cycle after reset not taken in the second");
    wait_cycles(20);
    if (count_peer_cap != 0 || init_received) fail("init taken in the quiet time");
    bring_up();
    random_traffic(n_msgs / 2, 5);
    final_checks(1'b0);
  endtask

  // Peer's init dropped while disabled, and an init request made stale by an
  // enable edge before the transmitter answers it
  task automatic test_enable();
    wait_cycles(QUIET_CYCLES);
    expect_no_init(60);
    expect_state(1'b0, 1'b0, 1'b0);
    send_init(1'b0);
    wait_quiet();
    expect_state(1'b0, 1'b0, 1'b0);
    if (count_peer_cap != 0) fail("peer init taken while disabled");
    expect_no_init(20);

    // Enabled after the quiet time, the peer answers
    @(negedge clk);
    enable = 1'b1;
    bring_up();
    random_traffic(200, 0);
    wait_quiet();

    // Disabled while up, the peer restarts meanwhile
    @(negedge clk);
    enable = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    if (count_end != 1) fail("no session end on CTRL.ENABLE cleared");
    send_init(1'b0);
    wait_quiet();
    expect_state(1'b0, 1'b0, 1'b0);
    expect_no_init(40);

    // Stale request: the enable drops and rises before init_sent
    init_sent_delay = 30;
    @(negedge clk);
    enable = 1'b1;
    repeat (quiet_left() + 40) begin
      if (init_requests != init_checked) break;
      @(posedge clk);
    end
    if (init_requests == init_checked) fail("no init request after CTRL.ENABLE set");
    init_checked = init_requests;
    init_sent_delay = 3;
    @(negedge clk);
    enable = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    enable = 1'b1;
    repeat (40) begin
      @(posedge clk);
      if (init_sent) break;
    end
    wait_cycles(2);
    if (init_sent_flag || session_up) fail("stale init counted as sent");
    bring_up();
    random_traffic(200, 0);
    final_checks(1'b1);
    if (count_start != 2 || count_end != 1) begin
      fail($sformatf("%0d session starts and %0d ends, expected 2 and 1", count_start, count_end));
    end
  endtask

  // 9-slot completions back to back in full beats, the requester always ready
  task automatic test_cpl_rate();
    longint cycles;
    longint beats_before;
    idle_pct = 0;
    full_beat_pct = 100;
    bring_up();
    wait_quiet();
    strict_ready = 1'b1;
    accept_slots = 0;
    beats_before = cpl_beats_out;
    for (int index = 0; index < n_msgs; index++) begin
      msg_t msg;
      msg = new_msg(MSG_CPL_RD, 9);
      msg.slots[0] = make_hdr(MSG_CPL_RD, 9, index % 64, 0, 8, 1'b1, 3'd4, 2'd1);
      fill_data(msg);
      send(msg, 1'b0);
    end
    wait_stream();
    strict_ready = 1'b0;
    final_checks(1'b1);
    cycles = accept_last - accept_first + 1;
    if (cpl_beats_out - beats_before != 2 * n_msgs) begin
      fail($sformatf("%0d completion beats for %0d 9-slot completions", cpl_beats_out - beats_before,
                     n_msgs));
    end
    if (accept_slots != 9 * n_msgs) fail($sformatf("%0d slots taken", accept_slots));
    $display("MEASURE %s %0.3f slots a cycle at rx_axis, %0d slots in %0d cycles, %0d completions",
             test_name, real'(accept_slots) / real'(cycles), accept_slots, cycles, delivered_cpl);
    if (accept_slots * 100 < cycles * 399) fail("rx_axis below four slots a cycle");
  endtask

  // Writes left incomplete by a session end or by a new request of their
  // class, then their next chunk and a fresh write of the same tag
  task automatic test_dropped_write();
    msg_t first, rest, msg;
    int malformed_before;
    int saved_p_ready;
    bring_up();
    malformed_before = 0;
    saved_p_ready = p_ready_pct;

    // P: partial write behind a whole one at a peer restart
    p_ready_pct = 0;
    send_write(0, 0);
    split_write(0, 0, first, rest);
    send(first, 1'b1);
    wait_stream();
    send_init(1'b0);
    wait_stream();
    model_session_end();
    expect_init(1'b1, 40);
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;

    // The whole write of the old session leaves after the init that answers
    p_ready_pct = 100;
    wait_quiet();
    p_ready_pct = saved_p_ready;
    check_step("P session end", 0, malformed_before);
    send(rest, 1'b1);
    check_step("P_DATA after the session end", 1, malformed_before);
    send_write(0, 0);
    check_step("P_WR after the session end", 0, malformed_before);

    // NP: partial write at a link down
    wait_quiet();
    split_write(1, 21, first, rest);
    send(first, 1'b1);
    wait_stream();
    @(negedge clk);
    link_up = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    @(negedge clk);
    link_up = 1'b1;
    bring_up();
    check_step("NP session end", 0, malformed_before);
    send(rest, 1'b1);
    check_step("NP_DATA after the session end", 1, malformed_before);
    send_write(1, 21);
    check_step("NP_WR after the session end", 0, malformed_before);

    // P: a new P_WR ends the partial write
    split_write(0, 0, first, rest);
    send(first, 1'b1);
    check_step("P_WR partial", 0, malformed_before);
    send_single(0, 0);
    check_step("P_WR ending a P write", 1, malformed_before);
    send(rest, 1'b1);
    check_step("P_DATA after a P_WR ended its write", 1, malformed_before);
    send_write(0, 0);
    check_step("P_WR after a P_WR ended a write", 0, malformed_before);

    // NP: a new NP_WR ends the partial write
    split_write(1, 9, first, rest);
    send(first, 1'b1);
    check_step("NP_WR partial", 0, malformed_before);
    send_single(1, 10);
    check_step("NP_WR ending an NP write", 1, malformed_before);
    send(rest, 1'b1);
    check_step("NP_DATA after an NP_WR ended its write", 1, malformed_before);
    send_write(1, 9);
    check_step("NP_WR after an NP_WR ended a write", 0, malformed_before);

    // NP: an NP_RD ends the partial write
    split_write(1, 33, first, rest);
    send(first, 1'b1);
    check_step("NP_WR partial before NP_RD", 0, malformed_before);
    msg = new_msg(MSG_NP_RD, 1);
    msg.slots[0] = make_hdr(MSG_NP_RD, 1, 34, 0, 0, 1'b0, 3'd3, 2'd1);
    send(msg, 1'b1);
    check_step("NP_RD ending an NP write", 1, malformed_before);
    send(rest, 1'b1);
    check_step("NP_DATA after an NP_RD ended its write", 1, malformed_before);
    send_write(1, 33);
    check_step("NP_WR after an NP_RD ended a write", 0, malformed_before);

    // P: a malformed P_WR still ends the partial write
    split_write(0, 0, first, rest);
    send(first, 1'b1);
    check_step("P_WR partial before a malformed P_WR", 0, malformed_before);
    msg = new_msg(MSG_P_WR, 2);
    msg.slots[0] = make_hdr(MSG_P_WR, 2, 0, 0, 1, 1'b1, 3'd4, 2'd3);
    send(msg, 1'b1);
    wait_quiet();

    // Both drops fall in the header's cycle, which the counter counts once
    exp_malformed--;
    check_step("malformed P_WR ending a P write", 1, malformed_before);
    send(rest, 1'b1);
    check_step("P_DATA after a malformed P_WR ended its write", 1, malformed_before);
    send_write(0, 0);
    check_step("P_WR after a malformed P_WR ended a write", 0, malformed_before);

    final_checks(1'b1);
    $display("INFO %s: %0d P, %0d NP delivered, %0d malformed", test_name, delivered_p,
             delivered_np, count_malformed);
  endtask

  // Quiet time after CTRL.ENABLE is set: the late answer to the init sent
  // before the enable was cleared, a new init of the peer and its requests
  // are all dropped, and an enable set again within the quiet time restarts it
  task automatic test_enable_quiet();
    int peer_cap_before;
    bring_up();
    random_traffic(200, 0);
    wait_quiet();

    @(negedge clk);
    enable = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    expect_no_init(20);

    // Everything of the peer dropped within the quiet time
    @(negedge clk);
    enable = 1'b1;
    peer_cap_before = count_peer_cap;
    wait_cycles(100);
    send_init(1'b1);
    send_outside_session();
    send_init(1'b0);
    wait_stream();
    expect_state(1'b0, 1'b0, 1'b0);
    if (count_peer_cap != peer_cap_before) fail("peer init taken during the quiet time");
    if (quiet_left() == 0) fail("quiet time over before the checks");

    // Enable cleared and set again half way, the quiet time starts again
    wait_cycles(QUIET_CYCLES / 2 - 200);
    @(negedge clk);
    enable = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    enable = 1'b1;
    wait_cycles(QUIET_CYCLES - 100);
    send_init(1'b0);
    wait_stream();
    expect_state(1'b0, 1'b0, 1'b0);
    if (count_peer_cap != peer_cap_before) fail("peer init taken during the restarted quiet time");
    if (init_requests != init_checked) fail("init requested during the quiet time");

    // The new attempt opens with both flags clear
    bring_up();
    random_traffic(200, 0);
    final_checks(1'b1);
    if (count_start != 2 || count_end != 1) begin
      fail($sformatf("%0d session starts and %0d ends, expected 2 and 1", count_start, count_end));
    end
  endtask

  // Writes whose chunks reach this end while its session is down count as
  // NO_SESSION, and a chunk that arrives once the session is up no longer
  // continues a write, so it is malformed
  task automatic check_drops(input string step, input int added_no_session,
                             input int added_malformed, ref int no_session_before,
                             ref int malformed_before);
    wait_quiet();
    if (exp_no_session - no_session_before != added_no_session) begin
      fail($sformatf("%s: model counts %0d NO_SESSION, the step builds %0d", step,
                     exp_no_session - no_session_before, added_no_session));
    end
    if (count_no_session != exp_no_session) begin
      fail($sformatf("%s: NO_SESSION %0d, expected %0d", step, count_no_session, exp_no_session));
    end
    no_session_before = exp_no_session;
    check_step(step, added_malformed, malformed_before);
  endtask

  task automatic test_down_data();
    msg_t first, rest, late_p, late_np;
    int no_session_before;
    int malformed_before;
    bring_up();
    no_session_before = exp_no_session;
    malformed_before  = exp_malformed;

    // Link down, then this end's init out and the peer's answer held back
    @(negedge clk);
    link_up = 1'b0;
    wait_quiet();
    model_session_end();
    expect_state(1'b0, 1'b0, 1'b0);
    @(negedge clk);
    link_up = 1'b1;
    expect_init(1'b0, 40);
    expect_state(1'b0, 1'b1, 1'b0);

    // Whole writes while down
    split_write(0, 0, first, rest);
    send(first, 1'b0);
    check_drops("P_WR while down", 1, 0, no_session_before, malformed_before);
    send(rest, 1'b0);
    check_drops("P_DATA while down", 1, 0, no_session_before, malformed_before);
    split_write(1, 17, first, rest);
    send(first, 1'b0);
    check_drops("NP_WR while down", 1, 0, no_session_before, malformed_before);
    send(rest, 1'b0);
    check_drops("NP_DATA while down", 1, 0, no_session_before, malformed_before);

    // Chunks back to back
    split_write(0, 0, first, rest);
    send(first, 1'b0);
    send(rest, 1'b0);
    split_write(1, 6, first, rest);
    send(first, 1'b0);
    send(rest, 1'b0);
    check_drops("writes back to back while down", 4, 0, no_session_before, malformed_before);

    // First chunks while down, the rest after the session comes up
    split_write(0, 0, first, late_p);
    send(first, 1'b0);
    split_write(1, 41, first, late_np);
    send(first, 1'b0);
    check_drops("first chunks while down", 2, 0, no_session_before, malformed_before);
    send_init(1'b1);
    wait_quiet();
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    send(late_p, 1'b1);
    check_drops("P_DATA after the session start", 0, 1, no_session_before, malformed_before);
    send(late_np, 1'b1);
    check_drops("NP_DATA after the session start", 0, 1, no_session_before, malformed_before);

    // New writes of both classes go through
    send_write(0, 0);
    send_write(1, 40);
    check_drops("writes after the session start", 0, 0, no_session_before, malformed_before);
    random_traffic(200, 0);
    final_checks(1'b1);
    $display("INFO %s: %0d P, %0d NP delivered, %0d no session, %0d malformed", test_name,
             delivered_p, delivered_np, count_no_session, count_malformed);
  endtask

  // Credits of every kind of dropped request come back exactly, counted from
  // the lengths sent, and an overdraw frees none
  int sent_credit[4];
  int tail_and_drop;
  int cut_at_head;
  int cut_at_tail;

  always @(posedge clk) begin
    if (rst_n) begin
      tail_and_drop += int'(u_dut.p_tail_end && u_dut.p_txn_drop)
          + int'(u_dut.np_tail_end && u_dut.np_txn_drop);
      cut_at_head += int'(u_dut.u_parser.head_cut);
      cut_at_tail += int'(u_dut.u_parser.open_live && u_dut.u_parser.tail_cut);
    end
  end

  function automatic msg_t request(input logic [3:0] mtype, input int nslots, input int tag,
                                   input int beat, input int nbeats, input bit last,
                                   input logic [1:0] burst = 2'd1);
    msg_t msg;
    msg = new_msg(mtype, nslots);
    msg.slots[0] = make_hdr(mtype, nslots, tag, beat, nbeats, last, 3'd4, burst);
    fill_data(msg);
    return msg;
  endfunction

  // The sender's use: one header and LEN data credits for a P or NP type
  function automatic void count_sent(input msg_t msg);
    logic [3:0] mtype;
    int index;
    mtype = msg.slots[0][7:4];
    if (!(mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD})) return;
    index = (mtype inside {MSG_P_WR, MSG_P_DATA}) ? 0 : 2;
    sent_credit[index]++;
    sent_credit[index+1] += int'(msg.slots[0][3:0]);
  endfunction

  task automatic send_counted(input msg_t msg);
    count_sent(msg);
    send(msg, 1'b1);
  endtask

  task automatic check_freed(input string step);
    wait_quiet();
    if (own_freed.p_hdr != 12'(sent_credit[0]) || own_freed.p_data != 12'(sent_credit[1])
        || own_freed.np_hdr != 12'(sent_credit[2]) || own_freed.np_data != 12'(sent_credit[3]))
    begin
      fail($sformatf("%s: freed P %0d/%0d NP %0d/%0d, the sender used P %0d/%0d NP %0d/%0d",
                     step, own_freed.p_hdr, own_freed.p_data, own_freed.np_hdr,
                     own_freed.np_data, sent_credit[0], sent_credit[1], sent_credit[2],
                     sent_credit[3]));
    end
    if (count_overdraw != 0) fail($sformatf("%s: OVERDRAW %0d", step, count_overdraw));
  endtask

  task automatic test_drop_credit();
    msg_t msg;
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    full_beat_pct = 100;
    bring_up();
    sent_credit = '{default: 0};
    check_freed("session start");

    // NP write ended by NP_RD, then its next chunk
    send_counted(request(MSG_NP_WR, 9, 5, 0, 2, 1'b0));
    send_counted(request(MSG_NP_DATA, 9, 5, 2, 2, 1'b0));
    send_counted(request(MSG_NP_RD, 1, 6, 0, 0, 1'b0));
    send_counted(request(MSG_NP_DATA, 5, 5, 4, 1, 1'b1));
    check_freed("NP write ended by NP_RD");

    // NP write ended by NP_WR
    send_counted(request(MSG_NP_WR, 6, 7, 0, 1, 1'b0));
    send_counted(request(MSG_NP_DATA, 4, 7, 1, 1, 1'b0));
    send_counted(request(MSG_NP_WR, 3, 8, 0, 1, 1'b1));
    check_freed("NP write ended by NP_WR");

    // P write ended by P_WR
    send_counted(request(MSG_P_WR, 9, 0, 0, 2, 1'b0));
    send_counted(request(MSG_P_DATA, 9, 0, 2, 2, 1'b0));
    send_counted(request(MSG_P_WR, 2, 0, 0, 1, 1'b1));
    check_freed("P write ended by P_WR");

    // The ending request in the beat that ends the last chunk
    tail_and_drop = 0;
    wait_quiet();
    send_counted(request(MSG_NP_WR, 6, 9, 0, 1, 1'b0));
    send_counted(request(MSG_NP_RD, 1, 10, 0, 0, 1'b0));
    wait_quiet();
    send_counted(request(MSG_P_WR, 7, 0, 0, 1, 1'b0));
    send_counted(request(MSG_P_WR, 2, 0, 0, 1, 1'b1));
    check_freed("write ended in the beat of its last slot");
    if (tail_and_drop != 2) fail($sformatf("%0d chunk ends with a drop, expected 2", tail_and_drop));

    // Abort beats: a whole write, a header alone, and the second chunk of a
    // write whose first chunk a P_WR then ends
    msg = request(MSG_P_WR, 9, 0, 0, 2, 1'b1);
    msg.cut = 3;
    send_counted(msg);
    msg = request(MSG_NP_WR, 7, 11, 0, 1, 1'b1);
    msg.cut = 1;
    send_counted(msg);
    send_counted(request(MSG_P_WR, 5, 0, 0, 1, 1'b0));
    msg = request(MSG_P_DATA, 9, 0, 1, 2, 1'b1);
    msg.cut = 6;
    send_counted(msg);
    send_counted(request(MSG_P_WR, 2, 0, 0, 1, 1'b1));
    check_freed("messages cut by an abort beat");

    // Start marks before the last slot, in the header's beat and later
    cut_at_head = 0;
    cut_at_tail = 0;
    wait_quiet();
    msg = request(MSG_P_WR, 4, 0, 0, 1, 1'b1);
    msg.trunc = 2;
    send_counted(msg);
    send_counted(request(MSG_NP_RD, 1, 12, 0, 0, 1'b0));
    wait_quiet();
    msg = request(MSG_NP_WR, 9, 13, 0, 2, 1'b1);
    msg.trunc = 5;
    send_counted(msg);
    msg = request(MSG_CPL_WR, 1, 13, 0, 0, 1'b1);
    send(msg, 1'b0);
    wait_quiet();
    send_counted(request(MSG_P_WR, 9, 0, 0, 2, 1'b0));
    msg = request(MSG_P_DATA, 9, 0, 2, 2, 1'b1);
    msg.trunc = 7;
    send_counted(msg);

    // This P_WR cuts the chunk and ends its write in one cycle, counted once
    send_counted(request(MSG_P_WR, 2, 0, 0, 1, 1'b1));
    wait_quiet();
    exp_malformed--;
    check_freed("messages cut by a start mark");
    if (cut_at_head == 0 || cut_at_tail < 2) begin
      fail($sformatf("%0d cuts in the header's beat and %0d later, expected at least 1 and 2",
                     cut_at_head, cut_at_tail));
    end

    // Data chunks that continue no write
    send_counted(request(MSG_P_DATA, 5, 0, 3, 1, 1'b1));
    send_counted(request(MSG_NP_DATA, 3, 14, 1, 1, 1'b0));
    send_counted(request(MSG_NP_WR, 3, 15, 0, 1, 1'b0));
    send_counted(request(MSG_NP_DATA, 9, 16, 1, 2, 1'b1));
    send_counted(request(MSG_NP_DATA, 9, 15, 1, 2, 1'b1));
    check_freed("data chunks continuing no write");

    // Malformed requests: one across beats, a read with LEN 2, one that also
    // ends a write, and an unknown type, which belongs to no class
    send_counted(request(MSG_P_WR, 9, 0, 0, 2, 1'b1, 2'd3));
    msg = request(MSG_NP_RD, 3, 17, 0, 0, 1'b0);
    send_counted(msg);
    send_counted(request(MSG_P_WR, 5, 0, 0, 1, 1'b0));
    wait_quiet();
    send_counted(request(MSG_P_WR, 5, 0, 0, 1, 1'b1, 2'd3));
    wait_quiet();
    exp_malformed--;
    msg = request(MSG_P_WR, 4, 0, 0, 1, 1'b1);
    msg.slots[0][7:4] = 4'h2;
    send(msg, 1'b1);
    check_freed("malformed requests");

    // Overdraw: the P headers full, two writes and a malformed write beyond
    // them, which free nothing, and a read that fits
    p_ready_pct = 0;
    wait_quiet();
    for (int index = 0; index < RX_P_HDR; index++) begin
      msg = request(MSG_P_WR, 2, 0, 0, 1, 1'b1);
      count_sent(msg);
      model_take(msg);
      push_msg(msg);
    end
    for (int index = 0; index < 2; index++) begin
      msg = request(MSG_P_WR, 3, 0, 0, 1, 1'b1);
      push_msg(msg);
    end
    msg = request(MSG_P_WR, 4, 0, 0, 1, 1'b1, 2'd3);
    push_msg(msg);
    exp_malformed++;
    msg = request(MSG_NP_RD, 1, 18, 0, 0, 1'b0);
    count_sent(msg);
    model_take(msg);
    push_msg(msg);
    wait_stream();
    if (count_overdraw != 2) fail($sformatf("OVERDRAW %0d, expected 2", count_overdraw));
    count_overdraw = 0;
    p_ready_pct = 100;
    check_freed("overdraw");

    final_checks(1'b1);
    $display("INFO %s: %0d P, %0d NP delivered, %0d malformed, %0d aborted, freed %p", test_name,
             delivered_p, delivered_np, count_malformed, count_aborted, own_freed);
  endtask

  // ===========================================================================
  // Completions packed with other starts
  // ===========================================================================
  // Of the four cycles from a completion's last slot at rx_axis to its first
  // RVALID or BVALID the requester takes three, so the completion must be on
  // its stream in the cycle after the beat holding that slot is taken. Two
  // waits are exempt: behind a completion of the same stream in that beat it
  // waits a cycle for each, and when not relaxed, behind a posted write in
  // that beat it waits for the write's BRESP anyway, so it is only held to
  // one cycle per start ahead of it.
  int cpl_exact, cpl_same, cpl_posted;

  function automatic bit is_cpl_type(input logic [3:0] mtype);
    return mtype inside {MSG_CPL_RD, MSG_CPL_WR};
  endfunction

  task automatic check_cpl_timing(input int first_id, input int last_id, input string what);
    for (int id = first_id; id <= last_id; id++) begin
      longint latency;
      int same;
      bit posted;
      if (!is_cpl_type(msg_type[id]) || delivered_at[id] < 0) continue;
      same = 0;
      posted = 1'b0;
      for (int index = 0; index < ahead_ids[id].size(); index++) begin
        int other;
        other = ahead_ids[id][index];
        if (msg_type[other] == msg_type[id] && delivered_at[other] >= 0) same++;
        if (model_posted[other] && !msg_relaxed[id]) posted = 1'b1;
      end
      latency = delivered_at[id] - accepted_at[id];
      if (posted) begin
        cpl_posted++;
        if (latency < 1 || latency > 1 + starts_ahead[id]) begin
          fail($sformatf("%s: type %h message %0d behind a posted write, %0d starts ahead: %0d cycles from its beat",
                         what, msg_type[id], id, starts_ahead[id], latency));
        end
      end else if (same != 0) begin
        cpl_same++;
        if (latency < 1 || latency > 1 + same) begin
          fail($sformatf("%s: type %h message %0d behind %0d of its stream: %0d cycles from its beat, limit %0d",
                         what, msg_type[id], id, same, latency, 1 + same));
        end
      end else begin
        cpl_exact++;
        if (latency != 1) begin
          fail($sformatf("%s: type %h message %0d, %0d starts ahead in its beat: %0d cycles from its beat, limit 1",
                         what, msg_type[id], id, starts_ahead[id], latency));
        end
      end
    end
  endtask

  function automatic msg_t shape_cpl_rd(input int data, input bit relaxed);
    msg_t msg;
    msg = new_msg(MSG_CPL_RD, 1 + data);
    msg.slots[0] = make_hdr(MSG_CPL_RD, 1 + data, rnd(0, 63), 0, data, 1'b1, 3'd4, 2'd1);
    msg.slots[0][43] = relaxed;
    fill_data(msg);
    return msg;
  endfunction

  function automatic msg_t shape_cpl_wr(input bit relaxed);
    msg_t msg;
    msg = new_msg(MSG_CPL_WR, 1);
    msg.slots[0] = make_hdr(MSG_CPL_WR, 1, rnd(0, 63), 0, 0, 1'b1, 3'd0, 2'd0);
    msg.slots[0][43] = relaxed;
    return msg;
  endfunction

  function automatic msg_t shape_single(input logic [3:0] mtype);
    msg_t msg;
    msg = new_msg(mtype, 1);
    msg.slots[0] = make_hdr(mtype, 1, rnd(0, 63), 0, 0, 1'b0, 3'd2, 2'd1);
    return msg;
  endfunction

  // One-chunk posted write that ends its transaction
  function automatic msg_t shape_p_wr(input int data);
    msg_t msg;
    msg = new_msg(MSG_P_WR, 1 + data);
    msg.slots[0] = make_hdr(MSG_P_WR, 1 + data, 0, 0, data, 1'b1, 3'd4, 2'd1);
    msg.slots[0][42] = 1'b0;
    fill_data(msg);
    return msg;
  endfunction

  msg_t shape_q[$];

  // Sends the shape's messages into one full beat (or several) from an idle
  // stream, then checks each completion's cycle
  task automatic run_shape(input string what);
    int first_id;
    int last_id;
    wait_quiet();
    first_id = shape_q[0].id;
    last_id = shape_q[0].id;
    foreach (shape_q[index]) begin
      msg_t msg;
      msg = shape_q[index];
      if (msg.id < first_id) first_id = msg.id;
      if (msg.id > last_id) last_id = msg.id;
      send(msg, 1'b1);
    end
    wait_quiet();
    check_cpl_timing(first_id, last_id, what);
    shape_q.delete();
  endtask

  // The shapes of a read and a write completion in one beat, and two of one
  // stream in a beat
  task automatic test_cpl_pairs();
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    full_beat_pct = 100;
    bring_up();
    for (int round = 0; round < 4; round++) begin
      bit relaxed;
      relaxed = round[0];
      shape_q = '{shape_cpl_rd(3, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_RD header, d0, d1, d2] [CPL_WR]");
      shape_q = '{shape_cpl_rd(2, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_RD header, d0, d1, CPL_WR]");
      shape_q = '{shape_cpl_wr(relaxed), shape_cpl_rd(2, relaxed)};
      run_shape("[CPL_WR, CPL_RD header, d0, d1]");
      shape_q = '{shape_cpl_rd(1, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_RD header, d0, CPL_WR]");
      shape_q = '{shape_cpl_wr(relaxed), shape_cpl_rd(1, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_WR, CPL_RD header, d0, CPL_WR]");
      shape_q = '{shape_cpl_wr(relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_WR, CPL_WR]");
      shape_q = '{shape_cpl_wr(relaxed), shape_cpl_wr(relaxed), shape_cpl_wr(relaxed),
                  shape_cpl_wr(relaxed)};
      run_shape("[CPL_WR, CPL_WR, CPL_WR, CPL_WR]");
      shape_q = '{shape_cpl_rd(1, relaxed), shape_cpl_rd(1, relaxed)};
      run_shape("[CPL_RD header, d0, CPL_RD header, d0]");

      // A read completion that continues into the next beat behind another
      shape_q = '{shape_cpl_wr(relaxed), shape_cpl_rd(4, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_WR, CPL_RD header, d0, d1] [d2, d3, CPL_WR]");
      shape_q = '{shape_cpl_rd(1, relaxed), shape_cpl_rd(6, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CPL_RD header, d0, CPL_RD header, d0] [d1 to d4] [d5, CPL_WR]");

      // A completion past nine slots, which the requester drops, closes its
      // full beat and its last beat in the cycle of the next one's header.
      // Section 7.5 bounds no such completion, so only the beats are checked.
      wait_quiet();
      send(shape_cpl_rd(9, relaxed), 1'b1);
      send(shape_cpl_rd(1, relaxed), 1'b1);
      wait_quiet();
    end
    final_checks(1'b1);
    $display("MEASURE %s %0d completions on time, %0d behind their own stream", test_name,
             cpl_exact, cpl_same);
    if (cpl_exact == 0 || cpl_same == 0) fail("a kind of case was not built");
  endtask

  // Completions behind a read request, a credit update, malformed starts and
  // posted writes, relaxed or not
  task automatic test_cpl_behind();
    msg_t msg;
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    full_beat_pct = 100;
    bring_up();
    for (int round = 0; round < 4; round++) begin
      bit relaxed;
      relaxed = round[0];
      shape_q = '{shape_single(MSG_NP_RD), shape_cpl_wr(relaxed)};
      run_shape("[NP_RD, CPL_WR]");
      shape_q = '{shape_single(MSG_NP_RD), shape_cpl_rd(2, relaxed)};
      run_shape("[NP_RD, CPL_RD header, d0, d1]");
      shape_q = '{shape_single(MSG_CREDIT), shape_cpl_rd(1, relaxed), shape_cpl_wr(relaxed)};
      run_shape("[CREDIT, CPL_RD header, d0, CPL_WR]");
      shape_q = '{shape_single(MSG_CREDIT), shape_single(MSG_NP_RD), shape_single(MSG_NP_RD),
                  shape_cpl_wr(relaxed)};
      run_shape("[CREDIT, NP_RD, NP_RD, CPL_WR]");

      // Malformed starts: an unknown type, a read with BURST 3, a posted
      // write cut by the next start
      msg = shape_single(MSG_NP_RD);
      msg.slots[0][7:4] = 4'h2;
      shape_q = '{msg, shape_cpl_rd(2, relaxed)};
      run_shape("[unknown type, CPL_RD header, d0, d1]");
      msg = shape_single(MSG_NP_RD);
      msg.slots[0][56:55] = 2'd3;
      shape_q = '{shape_single(MSG_NP_RD), msg, shape_cpl_wr(relaxed)};
      run_shape("[NP_RD, NP_RD with BURST 3, CPL_WR]");
      msg = shape_p_wr(2);
      msg.trunc = 1;
      shape_q = '{msg, shape_cpl_rd(1, relaxed)};
      run_shape("[P_WR header cut, CPL_RD header, d0]");
      msg = shape_p_wr(2);
      msg.trunc = 2;
      shape_q = '{shape_single(MSG_NP_RD), msg, shape_cpl_wr(relaxed)};
      run_shape("[NP_RD, P_WR header and d0 cut, CPL_WR]");

      // Posted writes ahead, first in the beat and behind another start
      shape_q = '{shape_p_wr(1), shape_cpl_wr(relaxed)};
      run_shape("[P_WR header, d0, CPL_WR]");
      shape_q = '{shape_p_wr(1), shape_cpl_rd(1, relaxed)};
      run_shape("[P_WR header, d0, CPL_RD header, d0]");
      shape_q = '{shape_single(MSG_NP_RD), shape_p_wr(1), shape_cpl_wr(relaxed)};
      run_shape("[NP_RD, P_WR header, d0, CPL_WR]");
      shape_q = '{shape_single(MSG_CREDIT), shape_p_wr(1), shape_cpl_wr(relaxed),
                  shape_cpl_rd(3, relaxed)};
      run_shape("[CREDIT, P_WR header, d0, CPL_WR] [CPL_RD header, d0, d1, d2]");
      shape_q = '{shape_cpl_wr(relaxed), shape_p_wr(1), shape_cpl_wr(relaxed)};
      run_shape("[CPL_WR, P_WR header, d0, CPL_WR]");
    end

    // A peer restart ends the session for the completion behind its init
    wait_quiet();
    send_init(1'b0);
    model_session_end();
    msg = shape_cpl_wr(1'b1);
    send(msg, 1'b0);
    wait_quiet();
    if (count_end != 1) fail("no session end on the peer's restart");
    if (delivered_at[msg.id] >= 0) fail("completion behind a restarting init passed");
    expect_init(1'b1, 40);
    expect_state(1'b1, 1'b1, 1'b1);
    model_session = 1'b1;
    shape_q = '{shape_single(MSG_CREDIT), shape_cpl_wr(1'b0)};
    run_shape("[CREDIT, CPL_WR] after a peer restart");
    final_checks(1'b1);
    $display("MEASURE %s %0d completions on time, %0d behind their own stream, %0d behind a posted write",
             test_name, cpl_exact, cpl_same, cpl_posted);
    if (cpl_exact == 0 || cpl_posted == 0) fail("a kind of case was not built");
  endtask

  // Random packings of short legal messages, many starts to a beat
  task automatic test_cpl_packed();
    int first_id;
    p_ready_pct = 100;
    np_ready_pct = 100;
    idle_pct = 0;
    bring_up();
    first_id = next_id;
    for (int index = 0; index < n_msgs; index++) begin
      msg_t msg;
      int pick;
      pick = rnd(1, 100);
      if (pick <= 30) msg = shape_cpl_wr(rnd(0, 3) == 0);
      else if (pick <= 55) msg = shape_cpl_rd(rnd(1, 3), rnd(0, 3) == 0);
      else if (pick <= 62) msg = shape_cpl_rd(rnd(4, 8), rnd(0, 3) == 0);
      else if (pick <= 72 && open_write[1] == 0) msg = shape_single(MSG_NP_RD);
      else if (pick <= 77) msg = shape_single(MSG_CREDIT);
      else if (pick <= 87 && open_write[0] == 0) msg = shape_p_wr(rnd(1, 3));
      else msg = write_chunk(rnd(0, 1));
      send(msg, 1'b1);
    end
    final_checks(1'b1);
    check_cpl_timing(first_id, next_id - 1, "random packing");
    $display("MEASURE %s %0d completions on time, %0d behind their own stream, %0d behind a posted write",
             test_name, cpl_exact, cpl_same, cpl_posted);
    if (cpl_exact == 0 || cpl_same == 0 || cpl_posted == 0) fail("a kind of case was not built");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tl_rx";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("n=%d", n_msgs)) n_msgs = 2000;
    if (!$value$plusargs("p_ready=%d", p_ready_pct)) p_ready_pct = 70;
    if (!$value$plusargs("np_ready=%d", np_ready_pct)) np_ready_pct = 70;
    if (!$value$plusargs("full=%d", full_beat_pct)) full_beat_pct = 70;
    if (!$value$plusargs("idle=%d", idle_pct)) idle_pct = 10;
    void'($urandom(seed));
    debug = $test$plusargs("debug");
    u_watchdog.set_limit(400000);
    errors = 0;
    next_id = 0;
    latency_min = 1000;
    latency_max = 0;
    multi_until = 0;
    init_sent_delay = 3;
    model_session = 1'b0;
    model_p_count = '0;
    strict_ready = 1'b0;
    cpl_beats_out = 0;
    accept_slots = 0;
    link_up = 1'b1;
    enable = test_name != "rx_enable";
    mgr_idle = 1'b1;
    freed_exact = 1'b1;
    last_grant = '0;
    prev_grant = '0;
    clear_model();
    rst_n = 1'b0;
    do_reset(5);

    if (test_name == "rx_random" || test_name == "rx_random_2") test_random(0);
    else if (test_name == "rx_errors" || test_name == "rx_errors_2") test_random(15);
    else if (test_name == "rx_latency") test_latency();
    else if (test_name == "rx_session") test_session();
    else if (test_name == "rx_drain") test_drain();
    else if (test_name == "rx_overdraw") test_overdraw();
    else if (test_name == "rx_overdraw_packed") test_overdraw_packed();
    else if (test_name == "rx_reset") test_reset();
    else if (test_name == "rx_enable") test_enable();
    else if (test_name == "rx_cpl_rate") test_cpl_rate();
    else if (test_name == "rx_dropped_write") test_dropped_write();
    else if (test_name == "rx_enable_quiet") test_enable_quiet();
    else if (test_name == "rx_down_data") test_down_data();
    else if (test_name == "rx_shape_latency") test_shape_latency(1'b0);
    else if (test_name == "rx_shape_latency_packed") test_shape_latency(1'b1);
    else if (test_name == "rx_cpl_pairs") test_cpl_pairs();
    else if (test_name == "rx_cpl_behind") test_cpl_behind();
    else if (test_name == "rx_cpl_packed" || test_name == "rx_cpl_packed_2") test_cpl_packed();
    else if (test_name == "rx_drop_credit") test_drop_credit();
    else fail("unknown test");

    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
