// =============================================================================
// tb_retry.sv : Retry and link controller unit testbench
// =============================================================================

module tb_retry;

  import pyl_pkg::*;

  // The tracker and manager may take this long to drop a NAK or message once sent
  localparam int SOURCE_LAG_MAX = 6;

  typedef logic [FLIT_W-1:0] image_t;
  typedef logic [SEQ_MOD-1:0] seq_set_t;

  typedef enum int {
    EXP_NONE,
    EXP_INIT,
    EXP_RETX,
    EXP_NEW,
    EXP_CTRL,
    EXP_ESCALATE
  } expect_e;

  typedef struct {
    longint due;
    logic   good;
    hdr_t   hdr;
  } rx_item_t;

  typedef struct {
    longint due;
    logic   lost;
    image_t image;
  } chan_item_t;

  typedef struct {
    longint            cycle;
    expect_e           kind;
    seq_t              seq;
    int                pass;
    logic [PMSG_W-1:0] pmsg;
  } start_rec_t;

  // ===========================================================================
  // Run options
  // ===========================================================================
  string  test_name = "retry_random";
  string  scenario = "retry_random";
  int     seed = 1;
  int     flits = 2000;
  int     ready_pct = 80;
  int     gap_pct = 10;
  int     loss_pct = 2;
  int     bad_pct = 2;
  int     delay = 40;
  int     hdr_gap = 8;
  int     consume_max = 20;
  int     replay_limit = 400;
  int     sent_delay = 1;
  int     release_lag = 0;
  int     watchdog = 400000;
  logic   trace = 1'b0;

  // ===========================================================================
  // Clock, reset, gated unit clocks
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  logic                    retry_clk;
  logic                    lctrl_clk;
  logic                    retry_busy;
  logic                    lctrl_busy;
  logic                    retry_wake;
  logic                    lctrl_wake;

  // Manager side
  logic                    link_up;
  logic                    restart;
  logic                    retrain_replay;
  logic                    tx_hold;
  logic                    init_req;
  logic       [PMSG_W-1:0] init_pmsg;
  logic                    pmsg_valid;
  logic       [PMSG_W-1:0] pmsg;
  logic                    pmsg_sent;
  logic                    report_force;
  logic                    replay_timer_run;
  logic                    replay_timer_restart;
  logic                    replay_timeout;
  logic                    report_pending;
  logic                    ack_bound;
  logic                    credit_stall;
  logic                    credit_update;
  logic                    retrain_req;
  logic       [       7:0] ack_flits;

  // Packer, encoder
  logic                    pk_flit_valid;
  logic                    pk_flit_ready;
  tx_flit_t                pk_flit;
  logic                    rt_beat_valid;
  logic                    rt_beat_ready;
  tx_beat_t                rt_beat;
  logic                    rt_empty;
  logic                    enc_sent_valid;
  hdr_t                    enc_sent_hdr;

  // Link control
  lc_fields_t              lc_fields;
  logic                    ctrl_req;
  logic                    lc_ack_valid;
  seq_t                    lc_ack_seq;
  logic                    lc_nak_valid;
  seq_t                    lc_nak_seq;
  logic                    lc_credit_valid;
  credit_t                 lc_credit_count;
  logic                    lc_pmsg_rx_valid;
  logic       [PMSG_W-1:0] lc_pmsg_rx;
  logic                    lc_last_seq_valid;
  seq_t                    lc_last_seq;
  logic                    lc_nak_sent;
  logic                    lc_idle;
  logic                    ev_replay;
  logic                    ev_ack_bad;

  // Decoder verdicts and tracker
  logic                    dec_flit_valid;
  logic                    dec_flit_good;
  hdr_t                    dec_hdr;
  seq_t                    tk_ack_seq;
  logic                    tk_nak_valid;
  seq_t                    tk_nak_seq;
  credit_t                 tk_credit;
  logic                    tk_dup;
  logic                    tk_update;

  // Wake terms as at the top level, the tracker stands in for its own busy
  assign retry_wake = pk_flit_valid | ctrl_req | init_req | lc_ack_valid | lc_nak_valid
                    | lc_credit_valid | replay_timeout | restart | retrain_replay;
  assign lctrl_wake = dec_flit_valid | enc_sent_valid | pmsg_valid | report_force | ack_bound
                    | restart | tk_update;

  // The tracker wakes the link controller in the cycle after its outputs moved
  logic [$bits(seq_t)*2+$bits(credit_t):0] tk_prev;
  always @(posedge clk) tk_prev <= {tk_ack_seq, tk_nak_valid, tk_nak_seq, tk_credit};
  assign tk_update = tk_dup || (tk_prev != {tk_ack_seq, tk_nak_valid, tk_nak_seq, tk_credit});

  pyl_clk_gate u_gate_retry (
      .clk_i    (clk),
      .en_i     (retry_busy | retry_wake),
      .test_en_i(1'b0),
      .gclk_o   (retry_clk)
  );

  pyl_clk_gate u_gate_lctrl (
      .clk_i    (clk),
      .en_i     (lctrl_busy | lctrl_wake),
      .test_en_i(1'b0),
      .gclk_o   (lctrl_clk)
  );

  // ===========================================================================
  // Units under test
  // ===========================================================================
  pyl_retry u_retry (
      .clk_i                 (retry_clk),
      .rst_ni                (rst_n),
      .link_up_i             (link_up),
      .restart_i             (restart),
      .retrain_replay_i      (retrain_replay),
      .tx_hold_i             (tx_hold),
      .flit_valid_i          (pk_flit_valid),
      .flit_ready_o          (pk_flit_ready),
      .flit_i                (pk_flit),
      .ctrl_req_i            (ctrl_req),
      .init_req_i            (init_req),
      .init_pmsg_i           (init_pmsg),
      .ack_valid_i           (lc_ack_valid),
      .ack_seq_i             (lc_ack_seq),
      .nak_valid_i           (lc_nak_valid),
      .nak_seq_i             (lc_nak_seq),
      .credit_valid_i        (lc_credit_valid),
      .credit_count_i        (lc_credit_count),
      .replay_timeout_i      (replay_timeout),
      .beat_valid_o          (rt_beat_valid),
      .beat_ready_i          (rt_beat_ready),
      .beat_o                (rt_beat),
      .replay_timer_run_o    (replay_timer_run),
      .replay_timer_restart_o(replay_timer_restart),
      .credit_stall_o        (credit_stall),
      .credit_update_o       (credit_update),
      .retrain_req_o         (retrain_req),
      .empty_o               (rt_empty),
      .replay_o              (ev_replay),
      .ack_bad_o             (ev_ack_bad),
      .busy_o                (retry_busy)
  );

  pyl_link_ctrl u_link_ctrl (
      .clk_i           (lctrl_clk),
      .rst_ni          (rst_n),
      .link_up_i       (link_up),
      .restart_i       (restart),
      .ack_flits_i     (ack_flits),
      .rx_valid_i      (dec_flit_valid),
      .rx_good_i       (dec_flit_good),
      .rx_hdr_i        (dec_hdr),
      .trk_ack_seq_i   (tk_ack_seq),
      .trk_nak_valid_i (tk_nak_valid),
      .trk_nak_seq_i   (tk_nak_seq),
      .trk_credit_i    (tk_credit),
      .trk_dup_i       (tk_dup),
      .pmsg_valid_i    (pmsg_valid),
      .pmsg_i          (pmsg),
      .pmsg_sent_o     (pmsg_sent),
      .report_force_i  (report_force),
      .ack_bound_i     (ack_bound),
      .report_pending_o(report_pending),
      .sent_valid_i    (enc_sent_valid),
      .sent_hdr_i      (enc_sent_hdr),
      .lc_o            (lc_fields),
      .nak_sent_o      (lc_nak_sent),
      .ctrl_req_o      (ctrl_req),
      .ack_valid_o     (lc_ack_valid),
      .ack_seq_o       (lc_ack_seq),
      .nak_valid_o     (lc_nak_valid),
      .nak_seq_o       (lc_nak_seq),
      .credit_valid_o  (lc_credit_valid),
      .credit_count_o  (lc_credit_count),
      .pmsg_rx_valid_o (lc_pmsg_rx_valid),
      .pmsg_rx_o       (lc_pmsg_rx),
      .last_seq_valid_o(lc_last_seq_valid),
      .last_seq_o      (lc_last_seq),
      .idle_o          (lc_idle),
      .busy_o          (lctrl_busy)
  );

  // ===========================================================================
  // Common helpers
  // ===========================================================================

  task automatic fail(string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $finish;
  endtask

  function automatic int seq_gap(seq_t later, seq_t earlier);
    seq_t diff;
    diff = later - earlier;
    return int'(diff);
  endfunction

  function automatic hdr_t side_header(flit_type_e ftype, seq_t seq, logic [PMSG_W-1:0] code);
    hdr_t hdr;
    hdr       = '0;
    hdr.ftype = ftype;
    hdr.seq   = seq;
    hdr.pmsg  = code;
    hdr.first = slot_idx_t'(NO_FIRST);
    hdr.slots = '0;
    return hdr;
  endfunction

  // Flit image from the byte map of the flit format
  function automatic image_t payload_image(tx_flit_t flit, seq_t seq);
    image_t image;
    hdr_t   hdr;
    hdr       = '0;
    hdr.ftype = FLIT_PAYLOAD;
    hdr.seq   = seq;
    hdr.first = flit.first;
    hdr.slots = flit.slots;
    image     = '0;
    for (int byte_index = 0; byte_index < HDR_BYTES; byte_index++) begin
      image[8*byte_index+:8] = hdr[8*byte_index+:8];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
        image[8*(PAYLOAD_OFFSET+SLOT_BYTES*slot+byte_index)+:8] =
            flit.payload[SLOT_W*slot+8*byte_index+:8];
      end
    end
    return image;
  endfunction

  function automatic image_t side_image(hdr_t hdr);
    image_t image;
    image            = '0;
    image[HDR_W-1:0] = hdr;
    return image;
  endfunction

  // ===========================================================================
  // Packer model
  // ===========================================================================
  tx_flit_t pk_store  [$];
  int       pk_made;
  int       pk_limit;
  int       pk_taken;
  logic     pk_enable;

  function automatic tx_flit_t make_flit();
    tx_flit_t flit;
    flit.slots = slot_idx_t'($urandom_range(SLOTS, 1));
    flit.first = ($urandom_range(3) == 0) ? slot_idx_t'(NO_FIRST) :
        slot_idx_t'($urandom_range(int'(flit.slots) - 1));
    for (int word = 0; word < PAYLOAD_W / 32; word++) begin
      flit.payload[32*word+:32] = $urandom;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot >= int'(flit.slots)) flit.payload[SLOT_W*slot+:SLOT_W] = '0;
    end
    return flit;
  endfunction

  logic pk_reset_offer;

  // A flit may wait at the port through reset, so the first cycle after it is exercised
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_flit_valid <= pk_reset_offer;
    end else begin
      if (pk_flit_valid && pk_flit_ready) begin
        pk_flit_valid <= 1'b0;
        pk_taken++;
      end
      if ((!pk_flit_valid || pk_flit_ready) && pk_enable && (pk_made < pk_limit) && ($urandom_range(
              99
          ) >= gap_pct)) begin
        tx_flit_t flit;
        flit = make_flit();
        pk_store.push_back(flit);
        pk_flit       <= flit;
        pk_flit_valid <= 1'b1;
        pk_made++;
      end
    end
  end

  // ===========================================================================
  // Encoder model and channel
  // ===========================================================================
  chan_item_t chan_q          [$];
  hdr_t       sent_q          [$];
  longint     sent_due_q      [$];
  image_t     enc_image;
  int         enc_beat;
  hdr_t       enc_hdr;
  logic       ready_force;
  int         lc_headers;
  int         lc_nak_headers;
  int         lc_pmsg_headers;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_beat_ready  <= 1'b0;
      enc_sent_valid <= 1'b0;
      enc_beat = 0;
    end else begin
      rt_beat_ready  <= ready_force || ($urandom_range(99) < ready_pct);
      enc_sent_valid <= 1'b0;
      if (rt_beat_valid && rt_beat_ready) begin
        if (rt_beat.sof) begin
          enc_beat = 0;
          enc_hdr  = rt_beat.data[HDR_W-1:0];
          if (enc_hdr.ftype == FLIT_PAYLOAD || enc_hdr.ftype == FLIT_CONTROL) begin
            enc_hdr.ack    = lc_fields.ack;
            enc_hdr.nak    = lc_fields.nak;
            enc_hdr.credit = lc_fields.credit;
            enc_hdr.pmsg   = lc_fields.pmsg;
            lc_headers++;
            if (lc_fields.nak != '0) begin
              lc_nak_headers++;
              nak_this_offer++;
              if (nak_this_offer > 1) fail("one NAK carried by two headers");
            end
            if (lc_fields.pmsg != PMSG_NONE) lc_pmsg_headers++;
          end
          sent_q.push_back(enc_hdr);
          sent_due_q.push_back(cycle + longint'(sent_delay) - 1);
        end
        enc_image[BEAT_W*enc_beat+:BEAT_W] = rt_beat.data;
        if (rt_beat.sof) enc_image[HDR_W-1:0] = enc_hdr;
        if (rt_beat.eof) begin
          chan_item_t item;
          item.due   = cycle + longint'(delay);
          item.lost  = $urandom_range(99) < loss_pct;
          item.image = enc_image;
          chan_q.push_back(item);
        end
        enc_beat++;
      end
      if (sent_due_q.size() > 0 && sent_due_q[0] <= cycle) begin
        enc_sent_valid <= 1'b1;
        enc_sent_hdr   <= sent_q.pop_front();
        void'(sent_due_q.pop_front());
      end
    end
  end

  // ===========================================================================
  // Manager model: timers, init, retrain
  // ===========================================================================
  int   replay_count;
  int   ack_count;
  logic auto_retrain;
  logic retrain_go;
  int   retrain_phase;
  int   retrain_wait;
  int   retrain_left;
  int   retrains;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_timeout <= 1'b0;
      ack_bound      <= 1'b0;
      replay_count = 0;
      ack_count    = 0;
    end else begin
      replay_timeout <= 1'b0;
      if (!replay_timer_run || replay_timer_restart) begin
        replay_count = 0;
      end else if (replay_count + 1 >= replay_limit) begin
        replay_count = 0;
        replay_timeout <= 1'b1;
      end else begin
        replay_count++;
      end
      ack_bound <= 1'b0;
      if (!report_pending) begin
        ack_count = 0;
      end else if (ack_count + 1 >= 32) begin
        ack_count = 0;
        ack_bound <= 1'b1;
      end else begin
        ack_count++;
      end
      if (pmsg_sent) pmsg_drop_wait = $urandom_range(SOURCE_LAG_MAX, 1);
      if (pmsg_drop_wait > 0) begin
        pmsg_drop_wait--;
        if (pmsg_drop_wait == 0) pmsg_valid <= 1'b0;
      end
    end
  end

  // Hold, drain, replay. The hold is released release_lag cycles after the replay pulse is set,
  // in the pulse cycle by default as the manager does. retrain_go starts a pass without a
  // request, as the peer's RETRAIN does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_phase = 0;
    end else begin
      retrain_replay <= 1'b0;
      case (retrain_phase)
        0:
        if ((auto_retrain && retrain_req) || retrain_go) begin
          tx_hold <= 1'b1;
          retrain_go    = 1'b0;
          retrain_phase = 1;
          retrain_wait  = 0;
        end
        1: begin
          retrain_wait = rt_beat_valid ? 0 : retrain_wait + 1;
          if (retrain_wait >= 2) begin
            retrain_replay <= 1'b1;
            retrain_left  = release_lag;
            if (retrain_left == 0) tx_hold <= 1'b0;
            retrain_phase = 2;
            retrains++;
          end
        end
        default: begin
          if (retrain_left == 0) begin
            retrain_phase = 0;
          end else begin
            retrain_left--;
            if (retrain_left == 0) tx_hold <= 1'b0;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Peer model: receives the flits, answers with headers
  // ===========================================================================
  rx_item_t rx_q           [      $];
  logic     peer_on;
  seq_t     peer_ack;
  seq_t     peer_highest;
  logic     peer_held      [SEQ_MOD];
  longint   peer_nak_time  [SEQ_MOD];
  longint   peer_consume_q [      $];
  credit_t  peer_credit;
  int       peer_delivered;
  int       peer_buffered;
  int       peer_dups;
  int       peer_naks;
  longint   peer_next_hdr;
  image_t   peer_image     [SEQ_MOD];

  task automatic peer_reset();
    peer_ack       = '1;
    peer_highest   = '1;
    peer_credit    = '0;
    peer_delivered = 0;
    peer_buffered  = 0;
    peer_next_hdr  = 0;
    peer_consume_q.delete();
    for (int seq = 0; seq < SEQ_MOD; seq++) begin
      peer_held[seq]     = 1'b0;
      peer_nak_time[seq] = -1;
    end
  endtask

  task automatic peer_deliver(seq_t seq);
    image_t   image;
    tx_flit_t expected;
    hdr_t     hdr;
    image = peer_image[seq];
    hdr   = image[HDR_W-1:0];
    if (peer_delivered >= pk_store.size())
      fail($sformatf("peer delivered flit %0d never packed", seq));
    expected = pk_store[peer_delivered];
    if ((image >> HDR_W) != (payload_image(expected, seq) >> HDR_W)) begin
      fail($sformatf("payload of delivered flit %0d (packer flit %0d) differs", seq, peer_delivered
           ));
    end
    if (hdr.first != expected.first || hdr.slots != expected.slots) begin
      fail($sformatf("header of delivered flit %0d differs", seq));
    end
    peer_delivered++;
    peer_consume_q.push_back(cycle + longint'($urandom_range(consume_max)));
  endtask

  task automatic peer_receive(image_t image);
    hdr_t hdr;
    int   ahead;
    hdr = image[HDR_W-1:0];
    if (hdr.ftype == FLIT_CONTROL) begin
      if (seq_gap(
              hdr.seq, peer_ack
          ) <= WINDOW && seq_gap(
              hdr.seq, peer_ack
          ) > seq_gap(
              peer_highest, peer_ack
          )) begin
        peer_highest = hdr.seq;
      end
      return;
    end
    if (hdr.ftype != FLIT_PAYLOAD) return;
    ahead = seq_gap(hdr.seq, peer_ack);
    if (ahead >= 1 && ahead <= WINDOW) begin
      if (peer_held[hdr.seq]) begin
        peer_dups++;
        return;
      end
      if (peer_buffered + peer_consume_q.size() >= CREDITS_INIT) begin
        fail($sformatf("flit %0d arrived with the peer buffer full", hdr.seq));
      end
      peer_held[hdr.seq]  = 1'b1;
      peer_image[hdr.seq] = image;
      peer_buffered++;
      if (ahead > seq_gap(peer_highest, peer_ack) || seq_gap(peer_highest, peer_ack) > WINDOW) begin
        peer_highest = hdr.seq;
      end
      while (peer_held[seq_t'(peer_ack+1'b1)]) begin
        peer_ack                = peer_ack + 1'b1;
        peer_held[peer_ack]     = 1'b0;
        peer_nak_time[peer_ack] = -1;
        peer_buffered--;
        peer_deliver(peer_ack);
      end
    end else if (seq_gap(peer_ack, hdr.seq) < WINDOW) begin
      peer_dups++;
    end else begin
      fail($sformatf("flit %0d outside the peer window (ack %0d)", hdr.seq, peer_ack));
    end
  endtask

  // Oldest missing flit whose NAK is due
  function automatic int peer_nak_pick();
    int span;
    span = seq_gap(peer_highest, peer_ack);
    if (span > WINDOW) return -1;
    for (int offset = 1; offset < span; offset++) begin
      seq_t seq;
      seq = peer_ack + seq_t'(offset);
      if (!peer_held[seq] && (peer_nak_time[seq] < 0 || cycle - peer_nak_time[seq] > 6 * delay + 200)) begin
        return offset;
      end
    end
    return -1;
  endfunction

  task automatic queue_header(hdr_t hdr, logic good, int wait_cycles);
    rx_item_t item;
    item.due  = cycle + longint'(wait_cycles);
    item.good = good;
    item.hdr  = hdr;
    rx_q.push_back(item);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_flit_valid <= 1'b0;
      dec_flit_good  <= 1'b0;
      dec_hdr        <= '0;
    end else begin
      while (chan_q.size() > 0 && chan_q[0].due <= cycle) begin
        chan_item_t item;
        item = chan_q.pop_front();
        if (peer_on && !item.lost) peer_receive(item.image);
      end
      while (peer_consume_q.size() > 0 && peer_consume_q[0] <= cycle) begin
        void'(peer_consume_q.pop_front());
        peer_credit = peer_credit + 1'b1;
      end
      if (peer_on && cycle >= peer_next_hdr) begin
        hdr_t hdr;
        int   offset;
        hdr        = '0;
        hdr.ftype  = ($urandom_range(1) == 0) ? FLIT_PAYLOAD : FLIT_CONTROL;
        hdr.seq    = seq_t'($urandom);
        hdr.ack    = peer_ack;
        hdr.credit = peer_credit;
        offset     = peer_nak_pick();
        if (offset > 0) begin
          hdr.nak = nak_t'(offset);
          peer_nak_time[seq_t'(peer_ack+seq_t'(offset))] = cycle;
          peer_naks++;
        end
        if ($urandom_range(999) < 5) hdr.ack = peer_ack + seq_t'($urandom_range(900, 100));
        queue_header(hdr, $urandom_range(99) >= bad_pct, delay);
        peer_next_hdr = cycle + longint'(hdr_gap) + longint'($urandom_range(hdr_gap));
      end
      dec_flit_valid <= 1'b0;
      if (rx_q.size() > 0 && rx_q[0].due <= cycle) begin
        rx_item_t item;
        item = rx_q.pop_front();
        dec_flit_valid <= 1'b1;
        dec_flit_good  <= item.good;
        dec_hdr        <= item.good ? item.hdr : hdr_t'({$urandom, $urandom});
      end
    end
  end

  // ===========================================================================
  // Tracker model: the receive state reported in outgoing headers
  // ===========================================================================
  logic   trk_on;
  int     trk_offers;
  longint trk_offer_time;
  int     pmsg_offers;
  longint pmsg_offer_time;
  int     pmsg_carried;
  int     nak_this_offer;
  int     nak_drop_wait;
  int     pmsg_drop_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_ack_seq   <= '1;
      tk_nak_valid <= 1'b0;
      tk_nak_seq   <= '0;
      tk_credit    <= '0;
      tk_dup       <= 1'b0;
    end else begin
      if (trk_on) begin
        tk_dup <= 1'b0;
        if ($urandom_range(99) < 3) begin
          tk_ack_seq <= tk_ack_seq + 1'b1;
          if (tk_nak_valid && tk_nak_seq == seq_t'(tk_ack_seq + 1'b1)) tk_nak_valid <= 1'b0;
        end
        if ($urandom_range(99) < 3) tk_credit <= tk_credit + 1'b1;
        if ($urandom_range(999) < 2) tk_dup <= 1'b1;
        if (!tk_nak_valid && nak_drop_wait == 0 && $urandom_range(99) < 2) begin
          nak_this_offer = 0;
          tk_nak_valid <= 1'b1;
          tk_nak_seq   <= tk_ack_seq + seq_t'($urandom_range(40, 2));
          trk_offers++;
          trk_offer_time = cycle;
        end
        if (!pmsg_valid && pmsg_drop_wait == 0 && $urandom_range(999) < 5) begin
          pmsg_valid <= 1'b1;
          pmsg       <= PMSG_REQ_X4;
          pmsg_offers++;
          pmsg_offer_time = cycle;
        end
      end
      if (lc_nak_sent) nak_drop_wait = $urandom_range(SOURCE_LAG_MAX, 1);
      if (nak_drop_wait > 0) begin
        nak_drop_wait--;
        if (nak_drop_wait == 0) tk_nak_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reference checker, one cycle behind the ports
  // ===========================================================================
  seq_t                    m_oldest;
  seq_t                    m_next;
  int                      m_outstanding;
  credit_t                 m_credit_sent;
  int                      m_credit_used;
  seq_set_t                m_pending;
  seq_set_t                m_sweep;
  seq_set_t                m_req_lag;
  seq_t                    m_oldest_lag;
  int                      m_count          [SEQ_MOD];
  image_t                  m_image          [SEQ_MOD];
  logic                    m_timeout;
  logic                    m_retrain;
  logic                    m_init_pend;
  logic                    m_init_pend_up;
  logic                    m_pass_first;
  int                      m_passes;
  longint                  m_init_req_at;
  int                      m_init_meets;
  seq_t                    m_pass_oldest    [      $];
  int                      m_pass_count     [      $];
  image_t                  m_expect;
  int                      m_beat;
  logic                    m_in_flit;
  int                      m_new_count;
  int                      m_retx_count;
  int                      m_ctrl_count;
  int                      m_init_count;
  int                      m_window_full;
  int                      m_full_wraps;
  int                      m_retx_of        [SEQ_MOD];
  start_rec_t              starts           [      $];
  logic                    have_prev;

  // Previous-cycle samples
  logic                    p_valid;
  logic                    p_ready;
  tx_beat_t                p_beat;
  logic                    p_link_up;
  logic                    p_hold;
  logic                    p_restart;
  logic                    p_retrain_replay;
  logic                    pp_retrain_replay;
  logic                    p_init_req;
  logic       [PMSG_W-1:0] p_init_pmsg;
  logic                    p_flit_valid;
  tx_flit_t                p_flit;
  logic                    p_ctrl_req;
  logic                    p_ack_valid;
  seq_t                    p_ack_seq;
  logic                    p_nak_valid;
  seq_t                    p_nak_seq;
  logic                    p_credit_valid;
  credit_t                 p_credit_count;
  logic                    p_timeout;
  logic                    p_timer_restart;
  logic                    p_rx_link;
  hdr_t                    p_rx_hdr;

  task automatic model_reset();
    m_oldest      = '0;
    m_next        = '0;
    m_outstanding = 0;
    m_credit_sent = '0;
    m_credit_used = 0;
    m_pending     = '0;
    m_sweep       = '0;
    m_req_lag     = '0;
    m_oldest_lag  = '0;
    m_timeout     = 1'b0;
    m_retrain     = 1'b0;
    for (int seq = 0; seq < SEQ_MOD; seq++) m_count[seq] = 0;
  endtask

  function automatic int oldest_in(seq_set_t set, seq_t base);
    for (int offset = 0; offset < WINDOW; offset++) begin
      if (set[seq_t'(base+seq_t'(offset))]) return int'(seq_t'(base + seq_t'(offset)));
    end
    return -1;
  endfunction

  // Accepted beats against the expected flit image
  task automatic check_accept();
    if (!(p_valid && p_ready)) return;
    if (!m_in_flit) fail("beat accepted outside a flit");
    if (p_beat.sof != (m_beat == 0)) fail("sof on the wrong beat");
    if (p_beat.eof != (m_beat == BEATS - 1)) fail("eof on the wrong beat");
    if (p_beat.data != m_expect[BEAT_W*m_beat+:BEAT_W]) begin
      fail($sformatf(
           "beat %0d differs from the expected flit (header %h, expected %h)",
           m_beat,
           p_beat.data[HDR_W-1:0],
           m_expect[HDR_W-1:0]
           ));
    end
    m_beat++;
    if (p_beat.eof) m_in_flit = 1'b0;
  endtask

  // Selection made in the previous cycle, checked against the priority rules
  expect_e exp_kind;
  seq_t    exp_seq;
  logic    exp_counted;
  logic    exp_timeout_path;
  logic    exp_init_ready;

  task automatic check_selection();
    logic free;
    logic boundary;
    logic started;
    hdr_t hdr;
    int   pick;
    // An init flit starts at any free boundary. Every other flit waits two cycles after a
    // retrain pulse, until the pick has seen the sweep.
    free             = (!p_valid || (p_ready && p_beat.eof)) && !p_hold && !p_restart;
    boundary         = free && !p_retrain_replay && !pp_retrain_replay;
    started          = rt_beat_valid && (!p_valid || (p_ready && p_beat.eof));
    hdr              = rt_beat.data[HDR_W-1:0];
    exp_kind         = EXP_NONE;
    exp_seq          = '0;
    exp_counted      = 1'b0;
    exp_timeout_path = 1'b0;
    // A request pulse waits for an init flit, and one of the link down is void once it is up
    exp_init_ready   = p_init_req || (m_init_pend && (m_init_pend_up || !p_link_up));
    if (p_retrain_replay) begin
      m_pass_first = 1'b1;
      m_passes++;
    end
    if (p_init_req) m_init_req_at = cycle - 1;
    if (free && exp_init_ready) begin
      exp_kind = EXP_INIT;
    end else if (boundary) begin
      if (p_link_up && (m_timeout || m_pending != '0 || m_sweep != '0)) begin
        if (m_timeout) begin
          exp_kind         = EXP_RETX;
          exp_seq          = m_oldest;
          exp_counted      = 1'b1;
          exp_timeout_path = 1'b1;
        end else begin
          pick = oldest_in(m_req_lag, m_oldest_lag);
          if (pick >= 0 && (m_pending[pick] || m_sweep[pick])) begin
            exp_kind    = EXP_RETX;
            exp_seq     = seq_t'(pick);
            exp_counted = !m_sweep[pick];
          end
        end
        if (exp_kind == EXP_RETX && exp_counted && m_count[exp_seq] >= MAX_REPLAYS) begin
          exp_kind = EXP_ESCALATE;
        end
      end else if (p_link_up && p_flit_valid && m_outstanding < WINDOW
                   && m_credit_used < CREDITS_INIT) begin
        exp_kind = EXP_NEW;
        exp_seq  = m_next;
      end else if (p_link_up && p_ctrl_req) begin
        exp_kind = EXP_CTRL;
        exp_seq  = m_next - 1'b1;
      end
    end

    if (started && !rt_beat.sof) fail("flit started without sof");
    if (started && !free) fail("flit started while held or mid-flit");

    // The first payload flit after a retrain pass is the oldest unacknowledged flit, or a new
    // one when none is unacknowledged
    if (started && m_pass_first && hdr.ftype == FLIT_PAYLOAD) begin
      if (hdr.seq != (m_outstanding != 0 ? m_oldest : m_next)) begin
        fail($sformatf("first payload flit after retrain pass %0d is %0d, oldest of %0d is %0d",
                       m_passes, hdr.seq, m_outstanding, m_oldest));
      end
      m_pass_first = 1'b0;
    end

    case (exp_kind)
      EXP_NONE, EXP_ESCALATE: begin
        if (started) fail($sformatf("unexpected flit start, header %h", hdr));
      end
      EXP_INIT: begin
        if (!started) fail("init flit not started");
        m_expect = side_image(side_header(FLIT_INIT, '0, p_init_pmsg));
        m_init_count++;
      end
      EXP_RETX: begin
        if (!started) fail($sformatf("retransmission of %0d not started", exp_seq));
        if (hdr.ftype != FLIT_PAYLOAD || hdr.seq != exp_seq) begin
          fail($sformatf(
               "expected retransmission of %0d, got type %0d seq %0d", exp_seq, hdr.ftype, hdr.seq
               ));
        end
        m_expect = m_image[exp_seq];
        m_retx_count++;
        m_retx_of[exp_seq]++;
      end
      EXP_NEW: begin
        if (!started) fail($sformatf("new flit %0d not started", exp_seq));
        if (hdr.ftype != FLIT_PAYLOAD || hdr.seq != exp_seq) begin
          fail($sformatf("expected new flit %0d, got type %0d seq %0d", exp_seq, hdr.ftype, hdr.seq
               ));
        end
        m_expect = payload_image(p_flit, exp_seq);
        m_new_count++;
        m_retx_of[exp_seq] = 0;
        if (m_outstanding == WINDOW - 1) m_window_full++;
        if (m_outstanding == WINDOW - 1 && m_oldest > exp_seq) m_full_wraps++;
      end
      EXP_CTRL: begin
        if (!started) fail("control flit requested but not started");
        if (hdr.ftype != FLIT_CONTROL) fail($sformatf("expected control flit, got %h", hdr));
        m_expect = side_image(side_header(FLIT_CONTROL, exp_seq, PMSG_NONE));
        m_ctrl_count++;
      end
      default: ;
    endcase
    if (started) begin
      start_rec_t rec;
      rec.cycle = cycle - 1;
      rec.kind  = exp_kind;
      rec.seq   = exp_seq;
      rec.pass  = m_passes;
      rec.pmsg  = p_init_pmsg;
      starts.push_back(rec);
      if (trace) $display("%0d start %s seq %0d", rec.cycle, rec.kind.name(), rec.seq);
      m_in_flit = 1'b1;
      m_beat    = 0;
    end
  endtask

  // Events of the previous cycle, then the outputs that follow from them
  task automatic apply_events();
    logic     restart_exp;
    logic     bad_exp;
    logic     update_exp;
    logic     replay_exp;
    logic     ack_retire;
    logic     oldest_taken;
    logic     stall_exp;
    int       delta;
    int       used_new;
    seq_set_t live;

    m_req_lag    = m_pending | m_sweep;
    m_oldest_lag = m_oldest;
    stall_exp    = p_link_up && !p_restart && p_flit_valid && m_credit_used == CREDITS_INIT;
    restart_exp  = 1'b0;
    bad_exp      = 1'b0;
    update_exp   = 1'b0;
    replay_exp   = 1'b0;
    ack_retire   = 1'b0;
    oldest_taken = 1'b0;

    // Effects of the start
    m_init_pend  = exp_init_ready && (exp_kind != EXP_INIT);
    if (p_init_req) m_init_pend_up = p_link_up;
    if (exp_kind == EXP_RETX || exp_kind == EXP_ESCALATE) begin
      if (!exp_timeout_path) begin
        m_pending[exp_seq] = 1'b0;
        m_sweep[exp_seq]   = 1'b0;
      end
      if (exp_kind == EXP_RETX) begin
        replay_exp = 1'b1;
        if (exp_counted) m_count[exp_seq]++;
        if (exp_seq == m_oldest) restart_exp = 1'b1;
      end else begin
        m_retrain = 1'b1;
      end
      oldest_taken = exp_seq == m_oldest;
    end
    if (exp_kind == EXP_NEW && m_outstanding == 0) restart_exp = 1'b1;

    // Cumulative ACK
    delta = seq_gap(p_ack_seq, m_oldest);
    if (p_ack_valid) begin
      if (delta < m_outstanding) begin
        ack_retire  = 1'b1;
        restart_exp = 1'b1;
        for (int offset = 0; offset <= delta; offset++) begin
          m_pending[seq_t'(m_oldest+seq_t'(offset))] = 1'b0;
          m_sweep[seq_t'(m_oldest+seq_t'(offset))]   = 1'b0;
        end
      end else if (delta != SEQ_MOD - 1) begin
        bad_exp = 1'b1;
      end
    end

    // Credit count
    if (p_credit_valid) begin
      used_new = int'(credit_t'(m_credit_sent - p_credit_count));
      if (used_new > CREDITS_INIT) begin
        bad_exp = 1'b1;
      end else begin
        update_exp    = used_new < m_credit_used;
        m_credit_used = used_new;
      end
    end

    // An expiry in the cycle the timer restart is presented is ignored
    m_timeout = (m_timeout || (p_timeout && !p_timer_restart && m_outstanding != 0)) && !ack_retire
             && !oldest_taken;

    // NAK after the ACK of its own header
    live = '0;
    if (p_nak_valid) begin
      int nak_delta;
      nak_delta = seq_gap(p_nak_seq, m_oldest);
      if (nak_delta < m_outstanding && !(ack_retire && nak_delta <= delta)) begin
        live[p_nak_seq] = 1'b1;
      end
    end

    if (ack_retire) begin
      m_oldest      = p_ack_seq + 1'b1;
      m_outstanding = m_outstanding - delta - 1;
    end

    // Retrain sweep over the unacknowledged flits
    if (p_retrain_replay) begin
      m_pass_oldest.push_back(m_oldest);
      m_pass_count.push_back(m_outstanding);
      m_pending = '0;
      m_sweep   = '0;
      for (int offset = 0; offset < m_outstanding; offset++) begin
        m_sweep[seq_t'(m_oldest+seq_t'(offset))] = 1'b1;
      end
      for (int seq = 0; seq < SEQ_MOD; seq++) m_count[seq] = 0;
      m_timeout = 1'b0;
      m_retrain = 1'b0;
    end

    if (exp_kind == EXP_NEW) begin
      m_image[m_next]   = m_expect;
      m_count[m_next]   = 0;
      m_pending[m_next] = 1'b0;
      m_sweep[m_next]   = 1'b0;
      m_next            = m_next + 1'b1;
      m_outstanding++;
      m_credit_sent = m_credit_sent + 1'b1;
      m_credit_used++;
    end
    m_pending = m_pending | live;

    if (p_restart) begin
      model_reset();
      bad_exp    = 1'b0;
      update_exp = 1'b0;
    end

    // The timer restart and the credit stall are registered, a cycle after their cause
    if (replay_timer_restart != restart_exp) begin
      fail($sformatf("replay_timer_restart_o is %0d, expected %0d", replay_timer_restart,
                     restart_exp));
    end
    if (ev_ack_bad != bad_exp)
      fail($sformatf("ack_bad_o is %0d, expected %0d", ev_ack_bad, bad_exp));
    if (credit_update != update_exp) fail("credit_update_o wrong");
    if (ev_replay != replay_exp) fail("replay_o wrong");
    if (retrain_req != m_retrain)
      fail($sformatf("retrain_req_o is %0d, expected %0d", retrain_req, m_retrain));
    if (rt_empty != (m_outstanding == 0)) fail("empty_o wrong");
    if (replay_timer_run != (m_outstanding != 0)) fail("replay_timer_run_o wrong");
    if (credit_stall != stall_exp) fail("credit_stall_o wrong");
    if (m_outstanding > WINDOW || m_credit_used > CREDITS_INIT)
      fail("window or credit bound broken");
  endtask

  // Link controller receive events, one cycle after the verdict
  task automatic check_rx_events();
    logic expect_events;
    expect_events = p_rx_link;
    if (lc_ack_valid != expect_events || lc_credit_valid != expect_events) begin
      fail("ACK or credit event does not match the received header");
    end
    if (!expect_events) begin
      if (lc_nak_valid || lc_pmsg_rx_valid || lc_last_seq_valid) fail("event without a header");
      return;
    end
    if (lc_ack_seq != p_rx_hdr.ack || lc_credit_count != p_rx_hdr.credit) begin
      fail("ACK or credit value differs from the header");
    end
    if (lc_nak_valid != (p_rx_hdr.nak != '0)) fail("NAK event wrong");
    if (lc_nak_valid && lc_nak_seq != seq_t'(p_rx_hdr.ack + seq_t'(p_rx_hdr.nak))) begin
      fail("NAK sequence is not relative to its own header's ACK");
    end
    if (lc_pmsg_rx_valid != (p_rx_hdr.pmsg != PMSG_NONE)) fail("power message event wrong");
    if (lc_pmsg_rx_valid && lc_pmsg_rx != p_rx_hdr.pmsg) fail("power message value wrong");
    if (lc_last_seq_valid != (p_rx_hdr.ftype == FLIT_CONTROL)) fail("last sequence event wrong");
    if (lc_last_seq_valid && lc_last_seq != p_rx_hdr.seq) fail("last sequence value wrong");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      have_prev         = 1'b0;
      m_in_flit         = 1'b0;
      m_init_pend       = 1'b0;
      m_init_pend_up    = 1'b0;
      m_pass_first      = 1'b0;
      p_retrain_replay  = 1'b0;
      pp_retrain_replay = 1'b0;
      exp_kind          = EXP_NONE;
    end else begin
      if (have_prev) begin
        check_accept();
        check_selection();
        apply_events();
        check_rx_events();
      end
      if (init_req && enc_sent_valid && enc_sent_hdr.ftype == FLIT_INIT) m_init_meets++;
      p_valid = rt_beat_valid;
      p_ready = rt_beat_ready;
      p_beat = rt_beat;
      p_link_up = link_up;
      p_hold = tx_hold;
      p_restart = restart;
      pp_retrain_replay = p_retrain_replay;
      p_retrain_replay = retrain_replay;
      p_init_req = init_req;
      p_init_pmsg = init_pmsg;
      p_flit_valid = pk_flit_valid;
      p_flit = pk_flit;
      p_ctrl_req = ctrl_req;
      p_ack_valid = lc_ack_valid;
      p_ack_seq = lc_ack_seq;
      p_nak_valid = lc_nak_valid;
      p_nak_seq = lc_nak_seq;
      p_credit_valid = lc_credit_valid;
      p_credit_count = lc_credit_count;
      p_timeout = replay_timeout;
      p_timer_restart = replay_timer_restart;
      p_rx_link        = dec_flit_valid && dec_flit_good && link_up && !restart
                       && (dec_hdr.ftype == FLIT_PAYLOAD || dec_hdr.ftype == FLIT_CONTROL);
      p_rx_hdr = dec_hdr;
      have_prev = 1'b1;
    end
  end

  // Outgoing link-control fields: every NAK and power message in exactly one header
  always @(posedge clk) begin
    if (rst_n && enc_sent_valid
        && (enc_sent_hdr.ftype == FLIT_PAYLOAD || enc_sent_hdr.ftype == FLIT_CONTROL)) begin
      if (enc_sent_hdr.pmsg != PMSG_NONE) pmsg_carried++;
    end
    if (rst_n && trk_on && tk_nak_valid && cycle - trk_offer_time > 2000) begin
      fail("NAK offered by the tracker never left in a header");
    end
    if (rst_n && trk_on && pmsg_valid && cycle - pmsg_offer_time > 2000) begin
      fail("power message never left in a header");
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_header(flit_type_e ftype, seq_t ack, int nak, credit_t credit,
                             logic [PMSG_W-1:0] code = PMSG_NONE);
    hdr_t hdr;
    hdr        = '0;
    hdr.ftype  = ftype;
    hdr.ack    = ack;
    hdr.nak    = nak_t'(nak);
    hdr.credit = credit;
    hdr.pmsg   = code;
    hdr.first  = slot_idx_t'(NO_FIRST);
    queue_header(hdr, 1'b1, 0);
    wait_cycles(4);
  endtask

  // One request pulse of the manager, with the seen and up bits it presents from then on
  task automatic init_pulse(logic [PMSG_W-1:0] code);
    init_pmsg <= code;
    init_req  <= 1'b1;
    @(posedge clk);
    init_req <= 1'b0;
  endtask

  task automatic wait_idle(int limit = 2000);
    int quiet;
    quiet = 0;
    for (int step = 0; step < limit; step++) begin
      @(posedge clk);
      quiet = (rt_beat_valid || pk_flit_valid) ? 0 : quiet + 1;
      if (quiet >= 8) return;
    end
    fail("transmitter never went idle");
  endtask

  function automatic int count_starts(expect_e kind, int seq, longint since);
    int total;
    total = 0;
    foreach (starts[index]) begin
      if (starts[index].cycle >= since && starts[index].kind == kind
          && (seq < 0 || starts[index].seq == seq_t'(seq))) begin
        total++;
      end
    end
    return total;
  endfunction

  task automatic send_flits(int count);
    pk_limit = pk_made + count;
    for (int step = 0; step < 20000 && pk_taken < pk_limit; step++) @(posedge clk);
    if (pk_taken < pk_limit) fail("packer flits not taken");
    wait_idle();
  endtask

  task automatic do_reset();
    rst_n          <= 1'b0;
    link_up        <= 1'b0;
    restart        <= 1'b0;
    retrain_replay <= 1'b0;
    tx_hold        <= 1'b0;
    init_req       <= 1'b0;
    init_pmsg      <= '0;
    pmsg_valid     <= 1'b0;
    pmsg           <= PMSG_NONE;
    report_force   <= 1'b0;
    ack_flits      <= DEF_ACK_FLITS;
    peer_on        = 1'b0;
    trk_on         = 1'b0;
    auto_retrain   = 1'b1;
    retrain_go     = 1'b0;
    ready_force    = 1'b0;
    pk_enable      = 1'b1;
    pk_limit       = 0;
    pk_reset_offer = 1'b0;
    peer_reset();
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Random traffic over a lossy channel
  task automatic test_random();
    longint start_cycle;
    link_up <= 1'b1;
    peer_on = 1'b1;
    trk_on = 1'b1;
    pk_limit = flits;
    start_cycle = cycle;
    for (int step = 0; step < watchdog && peer_delivered < flits; step++) @(posedge clk);
    if (peer_delivered < flits)
      fail($sformatf("only %0d of %0d flits delivered", peer_delivered, flits));
    trk_on = 1'b0;
    for (int step = 0; step < 20000 && !rt_empty; step++) @(posedge clk);
    if (!rt_empty) fail("replay buffer never emptied");
    if (m_new_count != flits || pk_taken != flits) fail("new flit count differs from the packer");
    $display(
        "MEASURE %s flits %0d retransmissions %0d control %0d naks %0d dups %0d retrains %0d cycles %0d",
        test_name, m_new_count, m_retx_count, m_ctrl_count, peer_naks, peer_dups, retrains,
        cycle - start_cycle);
    $display("MEASURE %s window_full %0d full_wraps %0d pmsg %0d/%0d", test_name, m_window_full,
             m_full_wraps, pmsg_carried, pmsg_offers);
    for (int step = 0; step < 2000 && (pmsg_valid || tk_nak_valid); step++) @(posedge clk);
    if (pmsg_valid || tk_nak_valid) fail("NAK or power message left waiting");
    if (pmsg_carried != pmsg_offers) fail("power messages not carried once each");
  endtask

  // Back-to-back flits on a clean link, and the latency of a lone flit
  task automatic test_throughput();
    longint first_cycle;
    longint last_cycle;
    int     count;
    link_up <= 1'b1;
    peer_on     = 1'b1;
    ready_force = 1'b1;
    gap_pct     = 0;
    loss_pct    = 0;
    bad_pct     = 0;
    delay       = 8;
    hdr_gap     = 4;
    consume_max = 2;
    pk_limit    = flits;
    for (int step = 0; step < watchdog && peer_delivered < flits; step++) @(posedge clk);
    if (peer_delivered < flits) fail("flits not delivered");
    count = 0;
    foreach (starts[index]) begin
      if (starts[index].kind == EXP_NEW) begin
        if (count == 0) first_cycle = starts[index].cycle;
        last_cycle = starts[index].cycle;
        count++;
      end
    end
    $display("MEASURE %s %0d new flits in %0d cycles (%0d expected at one flit per 4 cycles)",
             test_name, count, last_cycle - first_cycle + 4, 4 * count);
    if (last_cycle - first_cycle + 4 != 4 * count) fail("bubble between back-to-back flits");

    // Lone flit on an idle transmitter
    wait_idle();
    pk_limit = pk_made + 1;
    @(posedge clk);
    while (!pk_flit_valid) @(posedge clk);
    @(posedge clk);
    if (!(rt_beat_valid && rt_beat.sof))
      fail("beat 0 not offered in the cycle after the flit arrived");
    $display("MEASURE %s idle flit to beat 0: 1 cycle", test_name);
  endtask

  // Sequence wrap with the window full and credits held back
  task automatic test_wrap();
    link_up <= 1'b1;
    peer_on      = 1'b1;
    ready_force  = 1'b1;
    gap_pct      = 0;
    loss_pct     = 1;
    bad_pct      = 0;
    delay        = 150;
    hdr_gap      = 8;
    consume_max  = 10;
    replay_limit = 800;
    pk_limit     = flits;
    for (int step = 0; step < watchdog && peer_delivered < flits; step++) @(posedge clk);
    if (peer_delivered < flits) fail("flits not delivered");
    $display("MEASURE %s window_full %0d full_wraps %0d retransmissions %0d", test_name,
             m_window_full, m_full_wraps, m_retx_count);
    if (m_full_wraps == 0) fail("no sequence wrap with the window full");
  endtask

  // Directed replay cases
  task automatic test_directed();
    longint  mark;
    credit_t credit;
    credit = '0;

    // Init flit with the link down, once per request, with a slow sent report
    sent_delay = 8;
    init_pulse(4'h1);
    wait_cycles(40);
    if (m_init_count != 1) fail($sformatf("%0d init flits for one request", m_init_count));
    init_pulse(4'h1);
    wait_cycles(40);
    if (m_init_count != 2) fail("second init request not answered");
    sent_delay = 1;

    // Control flits go without credit
    link_up <= 1'b1;
    pk_enable = 1'b0;
    send_header(FLIT_CONTROL, '1, 0, '0);
    wait_cycles(4);
    if (!ev_ack_bad && m_new_count != 0) fail("unexpected traffic");
    report_force <= 1'b1;
    @(posedge clk);
    report_force <= 1'b0;
    wait_cycles(20);
    if (m_ctrl_count != 1) fail($sformatf("%0d control flits for one forced report", m_ctrl_count));
    pk_enable = 1'b1;

    // Ten flits, none acknowledged
    send_flits(10);
    if (m_outstanding != 10) fail("ten flits not outstanding");

    // One NAK, one retransmission ahead of new flits
    tx_hold <= 1'b1;
    pk_limit = pk_made + 2;
    send_header(FLIT_PAYLOAD, '1, 4, credit);
    mark = cycle;
    tx_hold <= 1'b0;
    wait_idle();
    if (count_starts(EXP_RETX, 3, mark) != 1)
      fail("NAK of flit 3 not answered by one retransmission");
    if (starts[$-2].kind != EXP_RETX) fail("retransmission not ahead of the waiting new flits");

    // Two NAKs for one flit while held merge into one retransmission
    tx_hold <= 1'b1;
    mark = cycle;
    send_header(FLIT_PAYLOAD, '1, 6, credit);
    send_header(FLIT_PAYLOAD, '1, 6, credit);
    tx_hold <= 1'b0;
    wait_idle();
    if (count_starts(EXP_RETX, 5, mark) != 1) fail("duplicate NAKs not merged");

    // ACK and NAK from one header: retire 0 to 4, resend 6
    mark = cycle;
    send_header(FLIT_PAYLOAD, 10'd4, 2, credit);
    wait_idle();
    if (m_oldest != 10'd5) fail("ACK of the NAK header not applied");
    if (count_starts(EXP_RETX, 6, mark) != 1) fail("NAK relative to its own ACK not answered");

    // Bad ACK and bad credit count are ignored
    send_header(FLIT_PAYLOAD, 10'd500, 0, credit);
    if (m_oldest != 10'd5) fail("bad ACK changed the window");
    send_header(FLIT_PAYLOAD, 10'd4, 0, credit_t'(20));
    if (m_credit_used != 12) fail("bad credit count changed the credit");

    // Replay timeout resends the oldest
    mark = cycle;
    wait_cycles(replay_limit + 40);
    if (count_starts(EXP_RETX, 5, mark) < 1) fail("replay timeout did not resend the oldest");

    // A timeout held behind the hold is void once the oldest is acknowledged
    tx_hold <= 1'b1;
    wait_cycles(replay_limit + 20);
    if (!m_timeout) fail("replay timeout did not fire under hold");
    send_header(FLIT_PAYLOAD, 10'd5, 0, credit);
    mark = cycle;
    tx_hold <= 1'b0;
    wait_cycles(40);
    if (count_starts(EXP_RETX, -1, mark) != 0) fail("void timeout still resent a flit");

    // Fifth retransmission of one flit escalates instead
    auto_retrain = 1'b0;
    mark = cycle;
    for (int round = 0; round < 6; round++) begin
      send_header(FLIT_PAYLOAD, 10'd5, 2, credit);
      wait_idle();
    end
    if (count_starts(EXP_RETX, 7, mark) != MAX_REPLAYS) fail("flit 7 not replayed four times");
    if (!retrain_req) fail("no retrain request after four replays of one flit");
    if (m_retx_of[7] > MAX_REPLAYS) fail("flit 7 replayed more than four times");

    // Retrain replay resends every unacknowledged flit in order
    mark = cycle;
    auto_retrain = 1'b1;
    wait_cycles(10);
    wait_idle();
    if (retrain_req) fail("retrain request not cleared");
    for (int seq = 6; seq < 12; seq++) begin
      if (count_starts(EXP_RETX, seq, mark) < 1)
        fail($sformatf("flit %0d not resent after retrain", seq));
    end

    // Counts restart after the retrain, the sweep itself does not count
    auto_retrain = 1'b0;
    mark = cycle;
    for (int round = 0; round < 5; round++) begin
      send_header(FLIT_PAYLOAD, 10'd5, 2, credit);
      wait_idle();
    end
    if (count_starts(EXP_RETX, 7, mark) != MAX_REPLAYS || !retrain_req) begin
      fail("replay count not restarted by the retrain");
    end
    auto_retrain = 1'b1;
    wait_cycles(10);
    wait_idle();

    // Credit exhausted: payload waits, control goes
    send_header(FLIT_PAYLOAD, 10'd11, 0, credit_t'(12));
    pk_limit = pk_made + 70;
    wait_cycles(600);
    if (m_credit_used != CREDITS_INIT) fail("credit not exhausted");
    if (!credit_stall) fail("credit stall not reported");
    mark = cycle;
    report_force <= 1'b1;
    @(posedge clk);
    report_force <= 1'b0;
    wait_cycles(20);
    if (count_starts(EXP_CTRL, -1, mark) != 1) fail("control flit blocked by credit");
    for (int round = 0; round < 3; round++) begin
      send_header(FLIT_PAYLOAD, m_next - 1'b1, 0, m_credit_sent);
      wait_idle();
    end
    if (!rt_empty || pk_taken != pk_limit) fail("window not empty after the final ACK");

    // Restart in mid-flit, then numbering and credit start fresh
    pk_limit = pk_made + 6;
    wait_cycles(6);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    wait_idle();
    if (starts[$].kind != EXP_NEW) fail("no new flit after the restart");
    if (m_next == 0 || m_image[0][11:2] != 10'd0) fail("sequence did not restart at 0");
    send_header(FLIT_PAYLOAD, m_next - 1'b1, 0, credit_t'(m_credit_sent));
    wait_idle();
    if (!rt_empty) fail("window not empty after the restart");
  endtask

  // Init starts since a mark, with the seen and up bits of each
  function automatic int init_starts(int since);
    int total;
    total = 0;
    for (int index = since; index < starts.size(); index++) begin
      if (starts[index].kind == EXP_INIT) total++;
    end
    return total;
  endfunction

  // Init requests against init flits in flight. Each request pulse must be answered by an init
  // flit started in or after the pulse cycle, one flit for all the requests before its start.
  // The reference model checks every start, these checks count the flits.
  task automatic test_init_overlap();
    int mark;
    logic [PMSG_W-1:0] code;
    pk_enable   = 1'b0;
    ready_force = 1'b1;
    sent_delay  = 6;

    // A lone request on an idle transmitter starts in its own cycle
    mark = starts.size();
    init_pulse(4'h1);
    wait_cycles(30);
    if (init_starts(mark) != 1) fail("lone init request not answered once");
    if (starts[mark].cycle != m_init_req_at) fail("lone init request not started in its cycle");

    // A second request at every offset from the start of the first: in its start cycle,
    // between its start and its sent report, with the report, and after it
    m_init_meets = 0;
    for (int offset = 0; offset < 12; offset++) begin
      mark = starts.size();
      code = 4'(offset & 3);
      init_pulse(code);
      while (starts.size() == mark) @(posedge clk);
      repeat (offset) @(posedge clk);
      init_pulse(~code & 4'h3);
      wait_cycles(40);
      if (init_starts(mark) != 2)
        fail($sformatf("request %0d cycles after an init start: %0d init flits",
                       offset, init_starts(mark)));
      if (starts[$].pmsg != (~code & 4'h3)) fail("second init flit carries the old bits");
    end
    if (m_init_meets == 0) fail("no request met the sent report of an init flit");

    // Requests every cycle, as with an init period of one
    mark = starts.size();
    init_req <= 1'b1;
    for (int step = 0; step < 40; step++) begin
      init_pmsg <= 4'(step & 3);
      @(posedge clk);
    end
    init_req <= 1'b0;
    wait_cycles(40);
    if (init_starts(mark) < 3) fail("requests every cycle starve the init flits");
    if (starts[$].pmsg != 4'd3) fail("last init flit not built after the last request");

    // Requests under the hold merge into one flit with the bits of its start
    mark = starts.size();
    tx_hold <= 1'b1;
    init_pulse(4'h1);
    wait_cycles(5);
    init_pulse(4'h2);
    wait_cycles(5);
    init_pmsg <= 4'h3;
    wait_cycles(2);
    tx_hold <= 1'b0;
    wait_cycles(40);
    if (init_starts(mark) != 1) fail("requests under the hold not merged into one flit");
    if (starts[$].pmsg != 4'h3) fail("merged init flit not built at its start");

    // A request of the link down is void at link-up, one raised with the link-up is not
    mark = starts.size();
    tx_hold <= 1'b1;
    init_pulse(4'h1);
    wait_cycles(3);
    link_up <= 1'b1;
    wait_cycles(3);
    tx_hold <= 1'b0;
    wait_cycles(40);
    if (init_starts(mark) != 0) fail("init request of the link down sent after link-up");
    link_up <= 1'b0;
    wait_cycles(3);
    tx_hold <= 1'b1;
    init_pulse(4'h1);
    wait_cycles(3);
    link_up <= 1'b1;
    init_pulse(4'h3);
    wait_cycles(3);
    tx_hold <= 1'b0;
    wait_cycles(40);
    if (init_starts(mark) != 1 || starts[$].pmsg != 4'h3) fail("answer at link-up not sent once");

    // Requests while up, between payload flits
    pk_enable = 1'b1;
    pk_limit  = pk_made + 4;
    mark = starts.size();
    init_pulse(4'h3);
    while (m_new_count == 0) @(posedge clk);
    init_pulse(4'h3);
    wait_idle();
    if (init_starts(mark) != 2) fail("init requests around payload flits not answered once each");
    sent_delay  = 1;
    ready_force = 1'b0;
  endtask

  // A retrain pass without a request, as on the peer's RETRAIN. Returns once the replay pulse
  // is set, with the index of the pass that the reference model gives its starts.
  task automatic retrain_pass(output int pass);
    int pulses_before;
    pulses_before = retrains;
    retrain_go = 1'b1;
    while (retrains == pulses_before) @(posedge clk);
    pass = retrains;
  endtask

  function automatic int pass_retx(int pass);
    int total;
    total = 0;
    foreach (starts[index]) begin
      if (starts[index].pass == pass && starts[index].kind == EXP_RETX) total++;
    end
    return total;
  endfunction

  function automatic credit_t returned();
    return credit_t'(m_credit_sent - credit_t'(m_credit_used));
  endfunction

  // Every unacknowledged flit of the pass, in order, before any new flit
  task automatic check_pass_order(int pass, string what);
    int   count;
    seq_t seq;
    count = 0;
    seq   = m_pass_oldest[pass-1];
    foreach (starts[index]) begin
      if (starts[index].pass == pass && count < m_pass_count[pass-1]
          && (starts[index].kind == EXP_RETX || starts[index].kind == EXP_NEW)) begin
        if (starts[index].kind != EXP_RETX || starts[index].seq != seq) begin
          fail($sformatf("%s: payload flit %0d of the pass is %s %0d, expected %0d", what, count,
                         starts[index].kind.name(), starts[index].seq, seq));
        end
        seq = seq + 1'b1;
        count++;
      end
    end
    if (count != m_pass_count[pass-1])
      fail($sformatf("%s: %0d of %0d flits resent", what, count, m_pass_count[pass-1]));
  endtask

  // Retrain passes: with no request pending (the peer's RETRAIN), with NAKs of newer flits
  // pending, and during the sweep of an earlier pass
  task automatic test_retrain_first();
    int pass;
    int base;
    link_up <= 1'b1;
    replay_limit = 100000;
    ready_force  = 1'b1;
    auto_retrain = 1'b0;
    for (int lag = 0; lag < 3; lag++) begin
      release_lag = lag;
      send_flits(10);
      base = int'(m_oldest);

      // No request pending, a new flit waiting at the packer
      tx_hold <= 1'b1;
      pk_limit = pk_made + 3;
      wait_cycles(10);
      retrain_pass(pass);
      wait_idle();
      check_pass_order(pass, $sformatf("no request, lag %0d", lag));

      // NAKs of newer flits pending when the pass starts
      tx_hold <= 1'b1;
      wait_cycles(4);
      send_header(FLIT_PAYLOAD, seq_t'(base - 1), 4, returned());
      send_header(FLIT_PAYLOAD, seq_t'(base - 1), 7, returned());
      if (m_pending == '0) fail("NAKs not pending before the pass");
      pk_limit = pk_made + 2;
      wait_cycles(10);
      retrain_pass(pass);
      wait_idle();
      check_pass_order(pass, $sformatf("NAKs pending, lag %0d", lag));

      // A second pass during the sweep of the first
      retrain_pass(pass);
      while (pass_retx(pass) < 3) @(posedge clk);
      retrain_go = 1'b1;
      while (retrains == pass) @(posedge clk);
      if (m_sweep == '0) fail("sweep over before the second pass");
      pass = retrains;
      wait_idle();
      check_pass_order(pass, $sformatf("interrupted sweep, lag %0d", lag));

      // Everything acknowledged, then a pass with nothing to resend
      send_header(FLIT_PAYLOAD, m_next - 1'b1, 0, returned());
      wait_idle();
      if (!rt_empty) fail("window not empty");
      tx_hold <= 1'b1;
      pk_limit = pk_made + 2;
      wait_cycles(10);
      retrain_pass(pass);
      wait_idle();
      check_pass_order(pass, $sformatf("nothing unacknowledged, lag %0d", lag));
    end
    auto_retrain = 1'b1;
    release_lag  = 0;
  endtask

  // Link controller triggers and the fields of outgoing headers
  task automatic test_lctrl();
    link_up <= 1'b1;
    pk_enable = 1'b0;
    wait_cycles(4);
    if (!lc_idle || ctrl_req || report_pending) fail("link controller not idle after reset");

    // ACK progress reported by the ACK bound
    tk_ack_seq <= 10'd0;
    wait_cycles(2);
    if (!report_pending || lc_idle) fail("ACK progress not pending");
    wait_cycles(60);
    if (report_pending) fail("ACK progress not reported within the bound");
    if (enc_sent_hdr.ack != 10'd0) fail("reported ACK wrong");

    // Flit bound: eight payload flits received with progress
    ack_flits <= 8'd4;
    for (int index = 0; index < 4; index++) begin
      tk_ack_seq <= tk_ack_seq + 1'b1;
      send_header(FLIT_PAYLOAD, '1, 0, '0);
    end
    if (!ctrl_req && count_starts(EXP_CTRL, -1, cycle - 4) == 0) begin
      fail("flit bound did not request a control flit");
    end
    wait_cycles(20);
    if (report_pending) fail("flit bound report not sent");

    // NAK carried by exactly one header
    tk_nak_valid <= 1'b1;
    tk_nak_seq   <= tk_ack_seq + 10'd5;
    wait_cycles(2);
    if (!ctrl_req || lc_fields.nak != 7'd5) fail("NAK not offered");
    wait_cycles(30);
    if (lc_nak_headers != 1) fail($sformatf("NAK carried by %0d headers", lc_nak_headers));

    // Power message carried once
    pmsg       <= PMSG_REQ_X2;
    pmsg_valid <= 1'b1;
    wait_cycles(30);
    if (lc_pmsg_headers != 1 || pmsg_valid) fail("power message not carried once");

    // Credit request answered
    send_header(FLIT_CONTROL, '1, 0, '0, PMSG_CREDIT_REQ);
    if (!ctrl_req) fail("credit request not answered");
    wait_cycles(20);
    if (ctrl_req) fail("credit answer not dropped");

    // Duplicate seen asks for the ACK again
    tk_dup <= 1'b1;
    @(posedge clk);
    tk_dup <= 1'b0;
    @(posedge clk);
    if (!report_pending) fail("duplicate not pending");
    wait_cycles(60);
    if (report_pending) fail("duplicate not reported");

    // Headers ignored: bad CRC, init, link down
    queue_header(side_header(FLIT_PAYLOAD, '0, PMSG_NONE), 1'b0, 0);
    queue_header(side_header(FLIT_INIT, '0, 4'h3), 1'b1, 4);
    wait_cycles(10);
    link_up <= 1'b0;
    send_header(FLIT_CONTROL, 10'd7, 3, 7'd9);
    wait_cycles(4);
    if (ctrl_req) fail("control flit requested with the link down");
  endtask

  // Reset in mid-traffic, then a flit in the first cycle after release
  task automatic test_reset();
    tx_flit_t flit;
    link_up <= 1'b1;
    peer_on  = 1'b1;
    trk_on   = 1'b1;
    pk_limit = 1000000;
    wait_cycles(600 + $urandom_range(40));
    if (m_outstanding == 0) fail("no traffic before the reset");
    flit           = make_flit();
    pk_reset_offer = 1'b1;
    peer_on        = 1'b0;
    trk_on         = 1'b0;
    rst_n <= 1'b0;
    wait_cycles(2);
    pk_flit <= flit;
    wait_cycles(3);
    chan_q.delete();
    rx_q.delete();
    pk_store.delete();
    pk_store.push_back(flit);
    pk_made  = 1;
    pk_taken = 0;
    pk_limit = 1;
    peer_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    pk_reset_offer = 1'b0;
    if (!pk_flit_valid || !rst_n) fail("flit not waiting in the first cycle after reset");
    @(posedge clk);
    if (!(rt_beat_valid && rt_beat.sof) || rt_beat.data[11:2] != 10'd0) begin
      fail("first flit after reset not started at sequence 0");
    end
    peer_on = 1'b1;
    for (int step = 0; step < 5000 && peer_delivered < 1; step++) @(posedge clk);
    if (peer_delivered != 1) fail("first flit after reset not delivered");
    for (int step = 0; step < 5000 && !rt_empty; step++) @(posedge clk);
    if (!rt_empty) fail("flit after reset not acknowledged");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($value$plusargs("test=%s", scenario));
    test_name = scenario;
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("flits=%d", flits));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("loss=%d", loss_pct));
    void'($value$plusargs("bad=%d", bad_pct));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("hdr_gap=%d", hdr_gap));
    void'($value$plusargs("replay_limit=%d", replay_limit));
    void'($value$plusargs("sent_delay=%d", sent_delay));
    void'($value$plusargs("release_lag=%d", release_lag));
    void'($value$plusargs("watchdog=%d", watchdog));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cycle = 0;
    do_reset();
    case (scenario)
      "retry_random":     test_random();
      "retry_throughput": test_throughput();
      "retry_wrap":       test_wrap();
      "retry_directed":   test_directed();
      "lctrl_directed":   test_lctrl();
      "retry_reset":      test_reset();
      "retry_init_overlap": test_init_overlap();
      "retry_retrain_first": test_retrain_first();
      default:            fail("unknown test");
    endcase
    wait_cycles(10);
    $display("PASS %s", test_name);
    $finish;
  end

  // Nothing is accepted or offered while in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && (pk_flit_ready || rt_beat_valid || lc_ack_valid || ctrl_req)) begin
      fail("transfer in reset");
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > longint'(watchdog) + 200000) fail("watchdog expired");
  end

endmodule
