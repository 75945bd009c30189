// =============================================================================
// tb_packer.sv : Packer and unpacker unit testbench
// =============================================================================

module tb_packer;
  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;

  localparam int unsigned DIR = 0;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 64'd1;
  initial cycle = '0;

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic     [   AXIS_DATA_W-1:0] s_tdata;
  logic     [   AXIS_KEEP_W-1:0] s_tkeep;
  logic     [AXIS_TX_USER_W-1:0] s_tuser;
  logic                          s_tlast;
  logic                          s_tvalid;
  logic                          s_tready;

  logic     [               1:0] hold_recent;
  logic                          pk_valid;
  logic                          pk_ready;
  tx_flit_t                      pk_flit;
  logic                          pk_empty;
  logic                          pk_malformed;
  logic                          pk_busy;
  logic     [               1:0] pk_hold_wait;

  logic                          up_valid;
  logic                          up_ready;
  up_flit_t                      up_flit;
  logic                          up_done;
  logic                          up_mismatch;
  logic                          up_empty;
  logic                          up_busy;
  logic                          restart;

  logic                          verdict_valid;
  logic                          verdict_good;
  rx_flit_t                      verdict_flit;
  logic                          bypass_open;
  seq_t                          bypass_seq;
  logic                          bypass_taken;

  logic     [   AXIS_DATA_W-1:0] m_tdata;
  logic     [   AXIS_KEEP_W-1:0] m_tkeep;
  logic     [AXIS_RX_USER_W-1:0] m_tuser;
  logic                          m_tlast;
  logic                          m_tvalid;
  logic                          m_tready;

  // ===========================================================================
  // Gated unit clocks, enabled as at the top level
  // ===========================================================================
  logic                          gate_all;
  logic                          pack_en;
  logic                          unpack_en;
  logic                          pack_clk;
  logic                          unpack_clk;

  assign pack_en   = gate_all | pk_busy | s_tvalid | (|(pk_hold_wait & ~hold_recent));
  assign unpack_en = gate_all | up_busy | up_valid | restart | (verdict_valid & bypass_open);

  pyl_clk_gate u_pack_gate (
      .clk_i    (clk),
      .en_i     (pack_en),
      .test_en_i(1'b0),
      .gclk_o   (pack_clk)
  );

  pyl_clk_gate u_unpack_gate (
      .clk_i    (clk),
      .en_i     (unpack_en),
      .test_en_i(1'b0),
      .gclk_o   (unpack_clk)
  );

  longint unsigned pack_edges;
  longint unsigned unpack_edges;

  initial begin
    pack_edges   = 0;
    unpack_edges = 0;
  end

  always @(posedge pack_clk) pack_edges++;
  always @(posedge unpack_clk) unpack_edges++;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  pyl_tb_axis_src #(
      .DIR(DIR)
  ) u_src (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tdata_o (s_tdata),
      .tkeep_o (s_tkeep),
      .tuser_o (s_tuser),
      .tlast_o (s_tlast),
      .tvalid_o(s_tvalid),
      .tready_i(s_tready)
  );

  pyl_tx_packer u_packer (
      .clk_i          (pack_clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .hold_recent_i  (hold_recent),
      .flit_valid_o   (pk_valid),
      .flit_ready_i   (pk_ready),
      .flit_o         (pk_flit),
      .hold_wait_o    (pk_hold_wait),
      .empty_o        (pk_empty),
      .malformed_o    (pk_malformed),
      .busy_o         (pk_busy)
  );

  pyl_rx_unpacker u_unpacker (
      .clk_i           (unpack_clk),
      .rst_ni          (rst_n),
      .link_up_i       (1'b1),
      .restart_i       (restart),
      .flit_valid_i    (up_valid),
      .flit_ready_o    (up_ready),
      .flit_i          (up_flit),
      .flit_done_o     (up_done),
      .verdict_valid_i (verdict_valid),
      .verdict_good_i  (verdict_good),
      .verdict_flit_i  (verdict_flit),
      .bypass_open_i   (bypass_open),
      .bypass_seq_i    (bypass_seq),
      .bypass_taken_o  (bypass_taken),
      .m_axis_tdata_o  (m_tdata),
      .m_axis_tkeep_o  (m_tkeep),
      .m_axis_tuser_o  (m_tuser),
      .m_axis_tlast_o  (m_tlast),
      .m_axis_tvalid_o (m_tvalid),
      .m_axis_tready_i (m_tready),
      .first_mismatch_o(up_mismatch),
      .empty_o         (up_empty),
      .busy_o          (up_busy)
  );

  pyl_tb_axis_sink #(
      .DIR(DIR)
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tdata_i (m_tdata),
      .tkeep_i (m_tkeep),
      .tuser_i (m_tuser),
      .tlast_i (m_tlast),
      .tvalid_i(m_tvalid),
      .tready_o(m_tready)
  );

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  string           test_name;
  int unsigned     seed;
  int unsigned     hold_cycles;
  int unsigned     flit_ready_percent;
  bit              hold_off;
  int unsigned     fails;
  string           first_fail;

  up_flit_t        flit_queue         [$];
  logic            up_valid_q;
  up_flit_t        up_flit_q;

  // Decoder side of the hand-off: the head flit offered as a verdict while the buffer is idle
  int unsigned     bypass_percent;
  logic            verdict_valid_q;
  logic            verdict_good_q;
  rx_flit_t        verdict_flit_q;
  logic            bypass_open_q;
  seq_t            head_seq;
  longint unsigned verdict_next;
  logic            bypass_take;
  logic            bypass_expect;
  longint unsigned bypass_takes;
  longint unsigned bypass_refusals;

  longint unsigned take_time          [2];
  bit              took               [2];

  longint unsigned packer_flits;
  longint unsigned packer_slots;
  longint unsigned unpacker_flits;
  longint unsigned done_pulses;
  longint unsigned malformed_pulses;
  longint unsigned mismatch_pulses;
  longint unsigned accepted_slots;
  longint unsigned first_accept;
  longint unsigned last_accept;
  longint unsigned last_slot_accept;
  bit              last_slot_pending;
  longint unsigned close_latency_max;
  longint unsigned close_checks;
  longint unsigned unpack_gap_max;
  longint unsigned last_unpack_take;
  bit              unpack_backlog;
  bit              expect_beat;
  longint unsigned beat_misses;
  slot_idx_t       flit_remain;
  longint unsigned jumps;
  longint unsigned double_closes;
  longint unsigned tail_closes;

  assign up_valid      = up_valid_q;
  assign up_flit       = up_flit_q;
  assign verdict_valid = verdict_valid_q;
  assign verdict_good  = verdict_good_q;
  assign verdict_flit  = verdict_flit_q;
  assign bypass_open   = bypass_open_q;
  assign bypass_seq    = head_seq;

  // Taken from the verdict exactly when the unpacker is ready for the good payload flit
  // with the expected sequence number
  assign bypass_take   = verdict_valid_q && verdict_good_q && bypass_open_q && up_ready && !restart
                      && (verdict_flit_q.hdr.ftype == FLIT_PAYLOAD)
                      && (verdict_flit_q.hdr.seq == head_seq);

  // Head flit as a verdict, sometimes one the unpacker must refuse
  function automatic rx_flit_t head_verdict(input int unsigned kind);
    rx_flit_t verdict;
    verdict             = '0;
    verdict.hdr.ftype   = (kind == 1) ? FLIT_CONTROL : FLIT_PAYLOAD;
    verdict.hdr.seq     = (kind == 2) ? seq_t'(head_seq + 1'b1) : head_seq;
    verdict.hdr.slots   = flit_queue[0].slots;
    verdict.hdr.first   = flit_queue[0].first;
    verdict.payload     = flit_queue[0].payload;
    return verdict;
  endfunction

  function automatic void fail(string text);
    fails++;
    if (fails == 1) first_fail = text;
    if (fails <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned keep_slots(logic [AXIS_KEEP_W-1:0] keep);
    int unsigned count;
    count = 0;
    for (int unsigned s = 0; s < BEAT_SLOTS; s++) begin
      if (keep[SLOT_BYTES*s+:SLOT_BYTES] == '1) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Flit checks written from the flit format
  // ===========================================================================
  function automatic void check_packer_flit(tx_flit_t flit);
    slot_idx_t remain;
    slot_idx_t first;
    remain = flit_remain;
    first  = slot_idx_t'(NO_FIRST);
    if (flit.slots == '0) fail("packer flit with no slot");
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (k < flit.slots) begin
        if (remain == '0) begin
          if (first == slot_idx_t'(NO_FIRST)) first = slot_idx_t'(k);
          remain = flit.payload[k*SLOT_W+:SLOT_IDX_W];
        end else begin
          remain = remain - 1'b1;
        end
      end else if (flit.payload[k*SLOT_W+:SLOT_W] != '0) begin
        fail($sformatf("packer flit unused slot %0d not zero", k));
      end
    end
    if (flit.first != first) begin
      fail($sformatf("packer flit first %0d, slots give %0d", flit.first, first));
    end
    if (flit.slots != slot_idx_t'(SLOTS) && remain != '0) begin
      fail($sformatf("partial flit of %0d slots ends inside a message", flit.slots));
    end
    flit_remain = remain;
  endfunction

  // ===========================================================================
  // Drop count written from the framing rules of the transmit port
  // ===========================================================================
  int unsigned     frame_left;
  bit              frame_dropping;
  longint unsigned expected_drops;

  function automatic void frame_beat(logic [AXIS_DATA_W-1:0] data, logic [AXIS_KEEP_W-1:0] keep,
                                     logic [AXIS_TX_USER_W-1:0] user, logic tlast);
    int unsigned kept;
    bit          good;
    kept = keep_slots(keep);
    good = kept != 0;
    for (int unsigned s = 0; s < BEAT_SLOTS; s++) begin
      if (keep[SLOT_BYTES*s+:SLOT_BYTES] != (s < kept ? {SLOT_BYTES{1'b1}} : '0)) good = 1'b0;
    end
    if (!good) begin
      if (frame_left != 0 || !frame_dropping || user != '0) expected_drops++;
      frame_left     = 0;
      frame_dropping = 1'b1;
      return;
    end
    for (int unsigned s = 0; s < kept; s++) begin
      if (user[s]) begin
        if (frame_left != 0) expected_drops++;
        frame_dropping = 1'b0;
        frame_left     = int'(data[s*SLOT_W+:4]) + 1;
      end else if (frame_left == 0 && !frame_dropping) begin
        expected_drops++;
        frame_dropping = 1'b1;
      end
      if (frame_left != 0) begin
        frame_left--;
        if (s == kept - 1 && tlast != (frame_left == 0)) begin
          expected_drops++;
          frame_left     = 0;
          frame_dropping = 1'b1;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Flit channel, coalescing timers and monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      flit_queue.delete();
      up_valid_q <= 1'b0;
      verdict_valid_q <= 1'b0;
      bypass_open_q   <= 1'b0;
      head_seq      = '0;
      verdict_next  = 0;
      bypass_expect = 1'b0;
      took[0] = 1'b0;
      took[1] = 1'b0;
      hold_recent <= 2'b00;
      flit_remain    = '0;
      frame_left     = 0;
      frame_dropping = 1'b0;
      if (s_tready) fail("TREADY high in reset");
      if (up_ready) fail("flit ready high in reset");
    end else begin
      // Packer side, close latency first
      if (pk_valid && last_slot_pending) begin
        last_slot_pending = 1'b0;
        close_checks++;
        if (cycle - last_slot_accept > close_latency_max) begin
          close_latency_max = cycle - last_slot_accept;
        end
      end
      if (pk_valid && pk_ready) begin
        check_packer_flit(pk_flit);
        flit_queue.push_back(up_flit_t'({pk_flit.slots, pk_flit.first, pk_flit.payload}));
        packer_flits++;
        packer_slots += pk_flit.slots;
        take_time[1] = take_time[0];
        took[1]      = took[0];
        take_time[0] = cycle;
        took[0]      = 1'b1;
      end
      hold_recent <= hold_off ? 2'b00 :
                     {took[1] && (cycle + 1 - take_time[1] <= 64'(hold_cycles)),
                      took[0] && (cycle + 1 - take_time[0] <= 64'(hold_cycles))};

      // Unpacker side
      if (expect_beat) begin
        expect_beat = 1'b0;
        if (!m_tvalid) beat_misses++;
      end
      if (bypass_taken !== bypass_expect) fail("bypass_taken_o disagrees with the flit taken");
      bypass_expect = bypass_take;
      if (bypass_take) bypass_takes++;
      if (verdict_valid_q && !bypass_take) bypass_refusals++;
      if ((up_valid && up_ready) || bypass_take) begin
        void'(flit_queue.pop_front());
        head_seq++;
        unpacker_flits++;
        if (unpack_backlog && cycle - last_unpack_take > unpack_gap_max) begin
          unpack_gap_max = cycle - last_unpack_take;
        end
        last_unpack_take = cycle;
        unpack_backlog   = flit_queue.size() != 0;
        expect_beat      = !restart && (!m_tvalid || m_tready);
      end else if (!up_valid) begin
        unpack_backlog = 1'b0;
      end
      verdict_valid_q <= 1'b0;
      if (up_valid && !up_ready) begin
        up_valid_q <= 1'b1;
      end else if (flit_queue.size() != 0 && bypass_percent != 0 && cycle >= verdict_next
                   && $urandom_range(99) < bypass_percent) begin
        int unsigned kind;
        kind = $urandom_range(9);
        up_valid_q      <= 1'b0;
        verdict_valid_q <= 1'b1;
        verdict_good_q  <= kind != 0;
        verdict_flit_q  <= head_verdict(kind);
        bypass_open_q   <= kind != 3;
        verdict_next = cycle + 4;
      end else begin
        up_valid_q    <= flit_queue.size() != 0
                       && (bypass_percent == 0 || $urandom_range(99) >= bypass_percent);
        bypass_open_q <= 1'b0;
      end
      if (flit_queue.size() != 0) up_flit_q <= flit_queue[0];

      // Events and the port
      if (u_packer.jump) jumps++;
      if (u_packer.full_closes == 2'd2) double_closes++;
      if (u_packer.partial && u_packer.open_tail) tail_closes++;
      if (up_done) done_pulses++;
      if (pk_malformed) malformed_pulses++;
      if (up_mismatch) mismatch_pulses++;
      if (s_tvalid && s_tready) begin
        if (accepted_slots == 0) first_accept = cycle;
        last_accept = cycle;
        accepted_slots += keep_slots(s_tkeep);
        frame_beat(s_tdata, s_tkeep, s_tuser, s_tlast);
      end
    end
    pk_ready <= (flit_ready_percent >= 100) || ($urandom_range(99) < flit_ready_percent);
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(1);
  endtask

  task automatic wait_drained(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!(u_src.done() && flit_queue.size() == 0 && pk_empty && up_empty && u_sink.idle()
             && !up_valid)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("traffic did not drain");
        return;
      end
    end
    wait_cycles(8);
  endtask

  function automatic void finish();
    $display("MEASURE %s clock_enable packer %0.3f unpacker %0.3f", test_name,
             real'(pack_edges) / real'(cycle), real'(unpack_edges) / real'(cycle));
    if (bypass_percent != 0) begin
      $display("MEASURE %s flits taken from the verdict %0d, verdicts refused %0d", test_name,
               bypass_takes, bypass_refusals);
      if (bypass_takes == 0 || bypass_refusals == 0) fail("verdict hand-off not exercised");
    end
    if (errors != 0) fail($sformatf("scoreboard: %s", first_error));
    if (fails == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, first_fail);
    $finish;
  endfunction

  // Idle units must have stopped their own clocks
  task automatic check_idle();
    wait_cycles(4);
    if (pk_busy) fail("packer busy while idle");
    if (up_busy) fail("unpacker busy while idle");
    if (!pk_empty || !up_empty) fail("units not empty at the end");
  endtask

  // ===========================================================================
  // Random traffic through both units
  // ===========================================================================
  task automatic run_traffic(input int unsigned messages, input int unsigned malformed,
                             input int unsigned partial, input int unsigned gaps,
                             input int unsigned sink_ready);
    u_src.malformed_percent = malformed;
    u_src.partial_percent   = partial;
    u_src.gap_percent       = gaps;
    u_sink.ready_percent    = sink_ready;
    u_src.start(messages);
    wait_drained(64'(messages) * 200);
    sb_check_drained(DIR);
    // A message without its start mark right after a drop belongs to that drop
    if (malformed_pulses != expected_drops || expected_drops > u_src.malformed_sent) begin
      fail($sformatf(
           "%0d malformed events, %0d drops expected for %0d malformed messages",
           malformed_pulses,
           expected_drops,
           u_src.malformed_sent
           ));
    end
    if (mismatch_pulses != 0) fail($sformatf("%0d first-offset mismatches", mismatch_pulses));
    if (done_pulses != unpacker_flits) begin
      fail($sformatf("%0d flit_done pulses for %0d flits", done_pulses, unpacker_flits));
    end
    if (delivered[DIR] == 0) fail("nothing delivered");
    $display(
        "MEASURE %s messages %0d delivered %0d malformed %0d of %0d flits %0d slots_per_flit %0.2f",
        test_name, u_src.generated, delivered[DIR], malformed_pulses, u_src.malformed_sent,
        packer_flits, real'(packer_slots) / real'(packer_flits));
    $display("MEASURE %s moved_heads %0d double_closes %0d tail_closes %0d", test_name, jumps,
             double_closes, tail_closes);
  endtask

  // ===========================================================================
  // Directed flits for the unpacker
  // ===========================================================================
  typedef logic [SLOT_W-1:0] slot_t;

  slot_t       slot_stream[$];
  int unsigned next_id;

  function automatic msg_data_t make_message(int unsigned len, logic [31:0] id);
    msg_data_t data;
    for (int unsigned i = 0; i < MSG_W / 32; i++) data[32*i+:32] = $urandom();
    for (int unsigned s = len; s < MSG_MAX_SLOTS; s++) data[s*SLOT_W+:SLOT_W] = '0;
    data[7:0]            = {4'(DIR + 1), 4'(len - 1)};
    data[8*ID_BYTE+:32]  = id;
    data[8*SUM_BYTE+:32] = msg_checksum(data, len);
    return data;
  endfunction

  // Queue a message, of which only the first sent slots reach the stream
  function automatic void stream_message(int unsigned len, bit deliver, int unsigned sent = 0);
    msg_t      record;
    msg_data_t data;
    data        = make_message(len, next_id);
    record.drop = !deliver;
    record.len  = 5'(len);
    record.id   = next_id;
    record.data = data;
    sb_expect(DIR, record);
    next_id++;
    if (sent == 0) sent = len;
    for (int unsigned s = 0; s < sent; s++) slot_stream.push_back(data[s*SLOT_W+:SLOT_W]);
  endfunction

  // Take the next slots of the stream as one flit with the given offset
  function automatic up_flit_t cut_flit(int unsigned slots, int unsigned first);
    up_flit_t flit;
    flit       = '0;
    flit.slots = slot_idx_t'(slots);
    flit.first = slot_idx_t'(first);
    for (int unsigned k = 0; k < slots; k++)
    flit.payload[k*SLOT_W+:SLOT_W] = slot_stream.pop_front();
    return flit;
  endfunction

  task automatic send_flit(input up_flit_t flit);
    flit_queue.push_back(flit);
    wait_cycles(1);
  endtask

  task automatic wait_unpacker(input int unsigned limit);
    int unsigned count;
    count = 0;
    while ((flit_queue.size() != 0 || up_valid || !up_empty) && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (count >= limit) fail("unpacker did not drain");
    wait_cycles(4);
  endtask

  task automatic pulse_restart();
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
  endtask

  task automatic run_unpack_errors();
    longint unsigned flits_sent;
    longint unsigned flits_dropped;
    sb_set_at_most_once(DIR, 1'b1);
    u_sink.ready_percent = 60;
    flits_sent    = 0;
    flits_dropped = 0;

    // No start where one is due: abort, skip the flit, resume at the next offset
    stream_message(3, 1'b1);
    stream_message(16, 1'b0);
    stream_message(4, 1'b0);
    stream_message(8, 1'b0);
    stream_message(5, 1'b1);
    stream_message(2, 1'b1);
    send_flit(cut_flit(15, 0));
    send_flit(cut_flit(15, NO_FIRST));
    send_flit(cut_flit(8, 1));
    flits_sent += 3;
    wait_unpacker(400);

    // Offset later than the parse: the message in progress and the one before the offset go
    stream_message(10, 1'b1);
    stream_message(8, 1'b0);
    stream_message(3, 1'b0);
    stream_message(4, 1'b1);
    stream_message(5, 1'b1);
    send_flit(cut_flit(15, 0));
    send_flit(cut_flit(15, 6));
    flits_sent += 2;
    wait_unpacker(400);

    // Offset earlier than the parse: the sender cut its last message short
    stream_message(4, 1'b1);
    stream_message(16, 1'b0, 11);
    stream_message(5, 1'b1);
    stream_message(10, 1'b1);
    send_flit(cut_flit(15, 0));
    send_flit(cut_flit(15, 0));
    flits_sent += 2;
    wait_unpacker(400);

    // Restart with a message partly delivered
    stream_message(2, 1'b1);
    stream_message(16, 1'b0);
    stream_message(4, 1'b1);
    send_flit(cut_flit(15, 0));
    flits_sent += 1;
    wait_unpacker(400);
    pulse_restart();
    wait_cycles(4);
    send_flit(cut_flit(7, 3));
    flits_sent += 1;
    wait_unpacker(400);

    // Restart with the port stalled and a flit held
    u_sink.hold = 1'b1;
    stream_message(16, 1'b0);
    stream_message(3, 1'b1);
    send_flit(cut_flit(15, 0));
    wait_cycles(6);
    pulse_restart();
    wait_cycles(3);
    u_sink.hold = 1'b0;
    wait_cycles(6);
    send_flit(cut_flit(4, 1));
    flits_sent += 2;
    flits_dropped += 1;
    wait_unpacker(400);

    sb_check_drained(DIR);
    if (lost[DIR] != 0) fail($sformatf("%0d messages lost that should arrive", lost[DIR]));
    if (aborts[DIR] != 5) fail($sformatf("%0d abort beats, expected 5", aborts[DIR]));
    if (mismatch_pulses != 3) fail($sformatf("%0d mismatch events, expected 3", mismatch_pulses));
    if (done_pulses != flits_sent - flits_dropped) begin
      fail($sformatf("%0d flit_done pulses, expected %0d", done_pulses, flits_sent - flits_dropped
           ));
    end
    $display("MEASURE %s delivered %0d aborts %0d mismatches %0d done %0d", test_name,
             delivered[DIR], aborts[DIR], mismatch_pulses, done_pulses);
  endtask

  // ===========================================================================
  // One message at a time on an idle link
  // ===========================================================================
  task automatic run_latency(input int unsigned rounds);
    longint unsigned delivered_before;
    longint unsigned departure;
    u_sink.ready_percent = 100;
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned len = 1; len <= MSG_MAX_SLOTS; len++) begin
        delivered_before = delivered[DIR];
        u_src.send(len);
        while (!(s_tvalid && s_tready && s_tlast)) @(posedge clk);
        last_slot_accept  = cycle;
        last_slot_pending = 1'b1;
        @(posedge clk);
        while (delivered[DIR] == delivered_before) begin
          @(posedge clk);
          if (cycle - last_slot_accept > 200) begin
            fail($sformatf("message of %0d slots not delivered", len));
            return;
          end
        end
        // Let the coalescing timers expire
        wait_cycles(hold_cycles + 8);
      end
    end
    // A partial flit after a recent departure waits for the hold to expire
    u_src.send(1);
    while (packer_flits == 0 || !(pk_valid && pk_ready)) @(posedge clk);
    departure = cycle;
    wait_cycles(4);
    u_src.send(2);
    while (!(pk_valid && pk_ready)) begin
      @(posedge clk);
      if (cycle - departure > 64'(hold_cycles) + 40) begin
        fail("coalesced flit never closed");
        break;
      end
    end
    if (cycle < departure + 64'(hold_cycles) + 1 || cycle > departure + 64'(hold_cycles) + 3) begin
      fail($sformatf(
           "coalesced flit closed %0d cycles after the departure, hold %0d",
           cycle - departure,
           hold_cycles
           ));
    end
    last_slot_pending = 1'b0;

    // On an idle link, no message waits for the hold, a tail included
    if (latency_max[DIR] >= 64'(hold_cycles)) begin
      fail($sformatf("a message took %0d cycles on an idle link", latency_max[DIR]));
    end
    if (close_latency_max > 2) begin
      fail($sformatf("flit valid %0d cycles after the last slot, limit 2", close_latency_max));
    end
    if (close_checks != 64'(rounds) * MSG_MAX_SLOTS)
      fail("close latency not measured for each message");
    if (beat_misses != 0) fail($sformatf("%0d flits without a beat the next cycle", beat_misses));
    $display("MEASURE %s close_latency_max %0d end_to_end_max %0d", test_name, close_latency_max,
             latency_max[DIR]);
  endtask

  // ===========================================================================
  // Backlogged traffic
  // ===========================================================================
  task automatic run_throughput(input int unsigned messages);
    real rate;
    run_traffic(messages, 0, 0, 0, 100);
    rate = real'(accepted_slots) / real'(last_accept - first_accept + 1);
    if (!(rate > 3.75))
      fail($sformatf("packer sustained %0.3f slots a cycle, need above 3.75", rate));
    if (unpack_gap_max > 4)
      fail($sformatf("unpacker took %0d cycles for one flit, limit 4", unpack_gap_max));
    $display("MEASURE %s slots_per_cycle %0.3f unpacker_cycles_per_flit %0d", test_name, rate,
             unpack_gap_max);
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  task automatic run_reset(input int unsigned messages);
    u_src.partial_percent = 30;
    u_sink.ready_percent  = 70;
    sb_set_at_most_once(DIR, 1'b1);
    u_src.start(messages);
    wait_cycles(messages * 2);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    // Messages whose head is sent from here on must arrive
    if (u_src.slot_q.size() != 0) sb_set_strict_from(DIR, u_src.slot_q[0].id);
    else sb_set_strict_from(DIR, u_src.next_id);
    wait_drained(64'(messages) * 200);
    sb_check_drained(DIR);
    $display("MEASURE %s delivered %0d lost %0d", test_name, delivered[DIR], lost[DIR]);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  initial begin
    int unsigned messages;
    string       mode;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pack_random";
    if (!$value$plusargs("mode=%s", mode)) mode = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("n=%d", messages)) messages = 2000;
    if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 12;
    if (!$value$plusargs("flit_ready=%d", flit_ready_percent)) flit_ready_percent = 60;
    gate_all          = $test$plusargs("no_gate");
    hold_off          = 1'b0;
    fails             = 0;
    restart           = 1'b0;
    rst_n             = 1'b0;
    pk_ready          = 1'b0;
    up_valid_q        = 1'b0;
    up_flit_q         = '0;
    verdict_valid_q   = 1'b0;
    verdict_good_q    = 1'b0;
    verdict_flit_q    = '0;
    bypass_open_q     = 1'b0;
    head_seq          = '0;
    verdict_next      = 0;
    bypass_expect     = 1'b0;
    bypass_takes      = 0;
    bypass_refusals   = 0;
    if (!$value$plusargs("bypass=%d", bypass_percent)) bypass_percent = 0;
    hold_recent       = '0;
    next_id           = 32'h8000_0000;
    last_slot_pending = 1'b0;
    void'($urandom(seed));
    u_src.seed(seed);
    u_sink.seed(seed);
    u_watchdog.set_limit(64'(messages) * 400 + 20000);

    reset_dut();
    case (mode)
      "pack_random":     run_traffic(messages, 0, 50, 20, 70);
      "pack_malformed":  run_traffic(messages, 12, 50, 10, 70);
      "pack_throughput": run_throughput(messages);
      "pack_latency":    run_latency(messages);
      "pack_reset":      run_reset(messages);
      "unpack_errors":   run_unpack_errors();
      default:           fail($sformatf("unknown mode %s", mode));
    endcase
    check_idle();
    finish();
  end

endmodule
