// =============================================================================
// tb_rx_tracker.sv : Unit testbench of the receive sequence tracker
// =============================================================================

module tb_rx_tracker;

  import pyl_pkg::*;

  localparam int unsigned HISTORY = 1024;
  localparam int unsigned SETTLE  = 8;

  // ===========================================================================
  // Knobs
  // ===========================================================================
  string test_name;
  string mode;
  int    seed;
  int    target;
  int    loss_pm;
  int    junk_pm;
  int    ctrl_pm;
  int    reorder;
  int    ready_pct;
  int    done_max;
  int    gap_max;
  int    rtt;
  int    nak_rtt;
  int    nak_timeout_cycles;
  int    replay_cycles;
  int    burst;
  int    pause;
  int    restarts;
  int    resets;
  int    stale_nak;

  // ===========================================================================
  // Clock, reset and the unit clock gate
  // ===========================================================================
  logic            clk;
  logic            rst_n;
  logic            trk_clk;
  logic            wake;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  pyl_tb_watchdog u_watchdog (
    .clk_i   (clk),
    .cycle_i (cycle)
  );

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic     link_up;
  logic     restart;
  logic     flit_valid;
  logic     flit_good;
  rx_flit_t flit;
  logic     last_seq_valid;
  seq_t     last_seq;
  logic     nak_sent;
  seq_t     nak_sent_seq;
  logic     nak_timeout;
  logic     nak_timer_run;
  logic     nak_timer_restart;
  seq_t     ack_seq;
  logic     nak_valid;
  seq_t     nak_seq;
  credit_t  credit;
  logic     dup;
  logic     lc_update;
  logic     up_valid;
  logic     up_ready;
  up_flit_t up_flit;
  logic     bypass_open;
  seq_t     bypass_seq;
  logic     bypass_take;
  logic     bypass_taken;
  logic     up_done;
  logic     empty;
  logic     dup_event;
  logic     proto_drop;
  logic     busy;

  // Wake sources as wired at the top level
  assign wake = flit_valid | up_done | last_seq_valid | nak_sent | nak_timeout | restart
              | bypass_taken;

  // The unpacker takes the next in-order flit from the verdict when the bypass is open and
  // reports it in the next cycle
  assign bypass_take = flit_valid && flit_good === 1'b1 && link_up && !restart
                    && flit.hdr.ftype == FLIT_PAYLOAD && bypass_open && flit.hdr.seq == bypass_seq
                    && up_ready;

  pyl_clk_gate u_clk_gate (
    .clk_i     (clk),
    .en_i      (busy | wake),
    .test_en_i (1'b0),
    .gclk_o    (trk_clk)
  );

  pyl_rx_tracker u_dut (
    .clk_i               (trk_clk),
    .rst_ni              (rst_n),
    .link_up_i           (link_up),
    .restart_i           (restart),
    .flit_valid_i        (flit_valid),
    .flit_good_i         (flit_good),
    .flit_i              (flit),
    .last_seq_valid_i    (last_seq_valid),
    .last_seq_i          (last_seq),
    .nak_sent_i          (nak_sent),
    .nak_sent_seq_i      (nak_sent_seq),
    .nak_timeout_i       (nak_timeout),
    .nak_timer_run_o     (nak_timer_run),
    .nak_timer_restart_o (nak_timer_restart),
    .ack_seq_o           (ack_seq),
    .nak_valid_o         (nak_valid),
    .nak_seq_o           (nak_seq),
    .credit_o            (credit),
    .dup_o               (dup),
    .lc_update_o         (lc_update),
    .up_valid_o          (up_valid),
    .up_ready_i          (up_ready),
    .up_flit_o           (up_flit),
    .bypass_open_o       (bypass_open),
    .bypass_seq_o        (bypass_seq),
    .bypass_taken_i      (bypass_taken),
    .up_done_i           (up_done),
    .empty_o             (empty),
    .dup_event_o         (dup_event),
    .proto_drop_o        (proto_drop),
    .busy_o              (busy)
  );

  // ===========================================================================
  // Random numbers, one seeded generator
  // ===========================================================================
  logic [63:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int urange(int low, int high);
    return low + int'(rnd() % 32'(high - low + 1));
  endfunction

  function automatic payload_t random_payload();
    payload_t value;
    for (int word = 0; word < PAYLOAD_W / 32; word++) value[32*word+:32] = rnd();
    return value;
  endfunction

  task automatic fail(string reason);
    $display("model: ack %0d, highest %0d, handed %0d, freed %0d, NAKed %0d", m_ack, m_hi, m_hand,
             m_free, m_naked.num());
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $finish;
  endtask

  // ===========================================================================
  // Flits of the sender, by absolute number
  // ===========================================================================
  payload_t  flit_payload[int];
  slot_idx_t flit_slots  [int];
  slot_idx_t flit_first  [int];

  function automatic up_flit_t expected_flit(int abs);
    return '{slots: flit_slots[abs], first: flit_first[abs], payload: flit_payload[abs]};
  endfunction

  function automatic up_flit_t verdict_flit(rx_flit_t verdict);
    return '{slots: verdict.hdr.slots, first: verdict.hdr.first, payload: verdict.payload};
  endfunction

  // ===========================================================================
  // Receiver model, written from the interface specification
  // ===========================================================================
  int      m_base;
  int      m_ack;
  int      m_hi;
  int      m_hand;
  int      m_free;
  int      m_dones;
  bit      m_rcvd   [int];
  longint  m_naked  [int];
  longint  m_reported[int];
  longint  m_stored [int];
  bit      m_entry_held[WINDOW];
  logic    exp_dup;
  logic    exp_drop;
  logic    exp_timer_restart;
  longint  last_event;
  int      dup_count;
  int      drop_count;
  int      store_count;
  int      bypass_count;
  int      stage_count;
  int      bypass_worst;
  int      span_worst;
  int      occupancy_worst;
  longint  bypass_arrival[int];

  // Sender view of ACK and credit, delayed by the round trip
  int      hist_ack   [HISTORY];
  int      hist_credit[HISTORY];

  // Environment queues
  longint  done_due[$];
  longint  last_due[$];
  seq_t    last_val[$];
  int      rtx_abs [$];
  longint  rtx_due [$];
  int      nak_timer;

  // Sent NAK to mark a cycle late, -1 for none
  int      late_abs;
  int      late_count;

  // Header in flight in the link-control model, stopped while a directed case sends its own
  bit      header_hold;
  bit      header_busy;
  bit      header_nak_valid;
  seq_t    header_nak_seq;
  longint  header_leave;
  longint  header_next;

  // Directed NAK report, sent report_lead cycles before the timer expires, or at once if negative
  bit      report_due;
  seq_t    report_seq;
  int      report_lead;
  longint  last_report;
  longint  last_timeout;

  // Verdict being driven, -1 for junk
  int      tx_abs;

  // Bypass taken at the last edge, reported in the next cycle
  logic    bypass_report;

  function automatic seq_t seq_of(int abs);
    return seq_t'(abs - m_base);
  endfunction

  function automatic void model_restart(int base);
    m_base  = base;
    m_ack   = base - 1;
    m_hi    = base - 1;
    m_hand  = base;
    m_free  = base;
    m_dones = 0;
    m_rcvd.delete();
    m_naked.delete();
    m_reported.delete();
    m_stored.delete();
    for (int entry = 0; entry < WINDOW; entry++) m_entry_held[entry] = 1'b0;
    exp_dup           = 1'b0;
    exp_drop          = 1'b0;
    exp_timer_restart = 1'b0;
    for (int index = 0; index < HISTORY; index++) begin
      hist_ack[index]    = base - 1;
      hist_credit[index] = 0;
    end
    done_due.delete();
    last_due.delete();
    last_val.delete();
    rtx_abs.delete();
    rtx_due.delete();
    nak_timer   = 0;
    late_abs    = -1;
    header_busy = 1'b0;
    report_due  = 1'b0;
  endfunction

  // Oldest missing flit not NAKed, or -1
  function automatic int model_nak();
    for (int abs = m_ack + 1; abs <= m_hi; abs++) begin
      if (!m_rcvd.exists(abs) && !m_naked.exists(abs)) return abs;
    end
    return -1;
  endfunction

  function automatic bit model_empty();
    for (int entry = 0; entry < WINDOW; entry++) if (m_entry_held[entry]) return 1'b0;
    return 1'b1;
  endfunction

  // Absolute number of a sequence number near the ACK
  function automatic int abs_near_ack(seq_t seq);
    seq_t offset;
    offset = seq - seq_of(m_ack + 1);
    return (offset < seq_t'(SEQ_MOD / 2)) ? m_ack + 1 + int'(offset)
                                          : m_ack + 1 + int'(offset) - SEQ_MOD;
  endfunction

  // ===========================================================================
  // Monitor and scoreboard, sampled at the rising edge
  // ===========================================================================
  always @(posedge clk) begin
    int   abs;
    int   nak_abs;
    seq_t offset;
    seq_t behind;
    int   entry;
    logic bypass_due;
    up_flit_t taken_flit;

    hist_ack[int'(cycle % longint'(HISTORY))]    = m_ack;
    hist_credit[int'(cycle % longint'(HISTORY))] = m_dones;

    if (!rst_n) begin
      last_event = cycle;
    end else begin
      // Event pulses of the previous verdict
      if (dup !== exp_dup || dup_event !== exp_dup) fail($sformatf("dup %b, expected %b", dup, exp_dup));
      if (proto_drop !== exp_drop) fail($sformatf("proto_drop %b, expected %b", proto_drop, exp_drop));
      if (nak_timer_restart !== exp_timer_restart) fail("nak_timer_restart_o does not follow nak_sent_i");
      if (credit !== credit_t'(m_dones)) fail($sformatf("credit %0d, expected %0d", credit, m_dones % 128));
      exp_dup           = 1'b0;
      exp_drop          = 1'b0;
      exp_timer_restart = 1'b0;

      // The presented NAK is missing, or was stored in the last cycle
      if (nak_valid) begin
        nak_abs = abs_near_ack(nak_seq);
        if (nak_abs > m_hi) fail($sformatf("NAK %0d beyond the highest sequence seen", nak_seq));
        if (m_rcvd.exists(nak_abs) && m_stored[nak_abs] + 1 < cycle)
          fail($sformatf("NAK %0d for a flit held since cycle %0d", nak_seq, m_stored[nak_abs]));
        if (!m_rcvd.exists(nak_abs) && nak_abs <= m_ack) fail("NAK behind the ACK");
        if (m_naked.exists(nak_abs)) fail($sformatf("NAK %0d presented again before the timeout", nak_seq));
        if (m_reported.exists(nak_abs) && cycle - m_reported[nak_abs] < longint'(nak_timeout_cycles))
          fail($sformatf("NAK %0d presented %0d cycles after its last NAK, timeout %0d", nak_seq,
                         cycle - m_reported[nak_abs], nak_timeout_cycles));
      end

      // Exact state once nothing has happened for a while
      if (cycle - last_event >= longint'(SETTLE)) begin
        nak_abs = model_nak();
        if (ack_seq !== seq_of(m_ack)) fail($sformatf("ACK %0d, expected %0d", ack_seq, seq_of(m_ack)));
        if (nak_valid !== (nak_abs >= 0)) fail($sformatf("nak_valid %b, expected %b", nak_valid, nak_abs >= 0));
        if (nak_abs >= 0 && nak_seq !== seq_of(nak_abs))
          fail($sformatf("NAK %0d, expected %0d", nak_seq, seq_of(nak_abs)));
        if (nak_timer_run !== (m_naked.num() != 0)) fail("nak_timer_run_o disagrees with NAKed flits");
        if (empty !== model_empty()) fail($sformatf("empty_o %b, expected %b", empty, model_empty()));
        if (m_hand <= m_ack && !up_valid) fail("in-order flit not offered to the unpacker");
      end

      if (restart) begin
        model_restart(tx_base);
        last_event = cycle;
      end else begin
        bypass_due = 1'b0;

        // Verdict
        if (flit_valid) begin
          last_event = cycle;
          if (flit_good && flit.hdr.ftype == FLIT_RSVD) begin
            exp_drop = 1'b1;
            drop_count++;
          end
          if (flit_good && flit.hdr.ftype == FLIT_CONTROL && link_up) begin
            last_due.push_back(cycle + longint'(urange(1, 3)));
            last_val.push_back(flit.hdr.seq);
          end
          if (flit_good && flit.hdr.ftype == FLIT_PAYLOAD && link_up) begin
            offset = flit.hdr.seq - seq_of(m_ack) - seq_t'(1);
            behind = seq_of(m_ack) - flit.hdr.seq;
            entry  = int'(flit.hdr.seq[WIN_IDX_W-1:0]);
            if (offset < seq_t'(WINDOW) && !m_entry_held[entry]) begin
              abs = m_ack + 1 + int'(offset);
              if (abs != tx_abs) fail($sformatf("flit %0d stored as %0d", tx_abs, abs));
              bypass_due = (abs == m_ack + 1) && (m_hand == abs) && up_ready;
              if (bypass_due) bypass_arrival[abs] = cycle;
              m_entry_held[entry] = 1'b1;
              m_rcvd[abs]   = 1'b1;
              m_stored[abs] = cycle;
              if (m_naked.exists(abs)) m_naked.delete(abs);
              if (abs > m_hi) m_hi = abs;
              while (m_rcvd.exists(m_ack + 1)) m_ack++;
              store_count++;
              if (m_hi - m_ack > span_worst) span_worst = m_hi - m_ack;
              if (m_hi - m_free + 1 > occupancy_worst) occupancy_worst = m_hi - m_free + 1;
            end else if (behind < seq_t'(WINDOW) || offset < seq_t'(WINDOW)) begin
              exp_dup = 1'b1;
              dup_count++;
            end else begin
              exp_drop = 1'b1;
              drop_count++;
            end
          end
        end

        // Hand-off to the unpacker, from the buffer or straight from the verdict
        if (bypass_due && !bypass_take) fail("next in-order flit not bypassed");
        if (up_valid && bypass_open) fail("buffer offers a flit while the bypass is open");
        if (bypass_take) bypass_report = 1'b1;
        if ((up_valid && up_ready) || bypass_take) begin
          last_event = cycle;
          if (m_hand > m_ack) fail("flit handed over ahead of the ACK");
          taken_flit = bypass_take ? verdict_flit(flit) : up_flit;
          if (taken_flit !== expected_flit(m_hand))
            fail($sformatf("flit %0d (sequence %0d) handed over with wrong content", m_hand, seq_of(m_hand)));
          if (bypass_arrival.exists(m_hand)) begin
            bypass_count++;
            if (int'(cycle - bypass_arrival[m_hand]) > bypass_worst)
              bypass_worst = int'(cycle - bypass_arrival[m_hand]);
          end else begin
            stage_count++;
          end
          m_hand++;
          done_due.push_back(((done_due.size() != 0 && done_due[$] >= cycle) ? done_due[$] : cycle)
                             + longint'(urange(1, done_max)));
        end

        // Unpacker done
        if (up_done) begin
          last_event = cycle;
          if (m_free >= m_hand) fail("done without a flit handed over");
          m_entry_held[seq_of(m_free)[WIN_IDX_W-1:0]] = 1'b0;
          m_free++;
          m_dones++;
        end

        // A NAK timeout clears the marks of NAKs whose timer restart had arrived before it,
        // so a NAK sent in the cycle before the timeout stays marked, as does a NAK marked
        // in its cycle. A sent NAK that is no longer the one presented is marked a cycle
        // later if still missing. Every sent NAK restarts the timer.
        if (nak_timeout) begin
          last_event   = cycle;
          last_timeout = cycle;
          foreach (m_naked[naked_abs]) if (m_naked[naked_abs] + 1 < cycle) m_naked.delete(naked_abs);
        end
        if (late_abs >= 0) begin
          if (!m_rcvd.exists(late_abs) && late_abs > m_ack && late_abs <= m_hi)
            m_naked[late_abs] = cycle - 1;
          late_abs = -1;
        end
        if (nak_sent) begin
          last_event = cycle;
          nak_abs = abs_near_ack(nak_sent_seq);
          m_reported[nak_abs] = cycle;
          last_report = cycle;
          if (nak_valid && nak_seq == nak_sent_seq) begin
            if (!m_rcvd.exists(nak_abs)) m_naked[nak_abs] = cycle;
          end else begin
            late_abs = nak_abs;
            late_count++;
          end
          exp_timer_restart = 1'b1;
          rtx_abs.push_back(nak_abs);
          rtx_due.push_back(cycle + longint'(nak_rtt));
        end

        // Sequence of a control flit
        if (last_seq_valid && link_up) begin
          last_event = cycle;
          offset = last_seq - seq_of(m_ack);
          if (offset >= seq_t'(1) && offset <= seq_t'(WINDOW) && m_ack + int'(offset) > m_hi)
            m_hi = m_ack + int'(offset);
        end

        // NAK timer of the manager
        if (nak_timer_restart) begin
          nak_timer = 0;
        end else if (nak_timeout) begin
          nak_timer = 0;
        end else if (nak_timer_run) begin
          nak_timer++;
        end
      end
    end
  end

  // ===========================================================================
  // Environment: unpacker, link control and NAK timer
  // ===========================================================================
  always @(negedge clk) begin
    up_ready       <= rst_n && (urange(0, 99) < ready_pct);
    up_done        <= 1'b0;
    bypass_taken   <= bypass_report;
    bypass_report = 1'b0;
    nak_sent       <= 1'b0;
    nak_timeout    <= 1'b0;
    last_seq_valid <= 1'b0;
    if (rst_n && !restart) begin
      if (done_due.size() != 0 && done_due[0] <= cycle) begin
        up_done <= 1'b1;
        void'(done_due.pop_front());
      end
      if (last_due.size() != 0 && last_due[0] <= cycle) begin
        last_seq_valid <= 1'b1;
        last_seq       <= last_val.pop_front();
        void'(last_due.pop_front());
      end
      if (report_due && (report_lead < 0 || nak_timer == nak_timeout_cycles - report_lead)) begin
        report_due = 1'b0;
        nak_sent     <= 1'b1;
        nak_sent_seq <= report_seq;
      end
      if (!header_hold && !header_busy && cycle >= header_next) begin
        header_busy      = 1'b1;
        header_nak_valid = nak_valid;
        header_nak_seq   = nak_seq;
        header_leave     = cycle + longint'(urange(1, 6));
      end else if (header_busy && cycle >= header_leave) begin
        header_busy = 1'b0;
        header_next = cycle + longint'(urange(2, 6));
        if (header_nak_valid && (stale_nak != 0 || (nak_valid && nak_seq == header_nak_seq))) begin
          nak_sent     <= 1'b1;
          nak_sent_seq <= header_nak_seq;
        end
      end
      if (nak_timer >= nak_timeout_cycles) begin
        nak_timeout <= 1'b1;
        nak_timer = 0;
      end
    end
  end

  // ===========================================================================
  // Sender
  // ===========================================================================
  int     tx_base;
  int     s_next;
  int     s_highest;
  int     s_allocated;
  int     s_fresh[$];
  int     s_ack_seen;
  longint s_ack_change;
  int     s_burst_left;
  longint s_pause_until;
  longint last_verdict;

  function automatic int sender_ack();
    return (cycle >= longint'(rtt)) ? hist_ack[int'((cycle - longint'(rtt)) % longint'(HISTORY))] : m_base - 1;
  endfunction

  function automatic int sender_credit();
    return (cycle >= longint'(rtt)) ? hist_credit[int'((cycle - longint'(rtt)) % longint'(HISTORY))] : 0;
  endfunction

  function automatic bit sender_may_send(int abs);
    return (abs - (sender_ack() + 1) < int'(WINDOW)) && (abs - m_base - sender_credit() < int'(WINDOW));
  endfunction

  function automatic int allocate();
    int abs;
    abs = s_next++;
    flit_payload[abs] = random_payload();
    flit_slots[abs]   = slot_idx_t'(urange(1, SLOTS));
    flit_first[abs]   = slot_idx_t'(urange(0, NO_FIRST));
    s_allocated++;
    return abs;
  endfunction

  // One verdict pulse, the flit held until the next one
  task automatic drive(flit_type_e ftype, seq_t seq, logic good, int abs, payload_t payload,
                       slot_idx_t slots, slot_idx_t first);
    while (cycle < last_verdict + 4) @(negedge clk);
    flit.hdr         = '0;
    flit.hdr.ftype   = ftype;
    flit.hdr.seq     = seq;
    flit.hdr.ack     = seq_t'(rnd());
    flit.hdr.credit  = credit_t'(rnd());
    flit.hdr.nak     = nak_t'(rnd());
    flit.hdr.slots   = slots;
    flit.hdr.first   = first;
    flit.payload     = payload;
    flit_good        = good;
    flit_valid       = 1'b1;
    tx_abs           = abs;
    last_verdict     = cycle;
    @(negedge clk);
    flit_valid = 1'b0;
    flit_good  = 1'bx;
    repeat (urange(3, gap_max) - 3) @(negedge clk);
  endtask

  // Payload flit, corrupted on the channel with the loss rate
  task automatic send_payload(int abs);
    if (urange(0, 999) < loss_pm) begin
      drive(FLIT_PAYLOAD, (urange(0, 1) == 0) ? seq_of(abs) : seq_t'(rnd()), 1'b0, -1,
            random_payload(), slot_idx_t'(rnd()), slot_idx_t'(rnd()));
    end else begin
      drive(FLIT_PAYLOAD, seq_of(abs), 1'b1, abs, flit_payload[abs], flit_slots[abs], flit_first[abs]);
    end
  endtask

  task automatic send_control();
    seq_t seq;
    seq = (s_highest >= m_base) ? seq_of(s_highest) : seq_t'(SEQ_MOD - 1);
    if (urange(0, 999) < loss_pm) begin
      drive(FLIT_CONTROL, seq, 1'b0, -1, '0, '0, slot_idx_t'(NO_FIRST));
    end else begin
      drive(FLIT_CONTROL, seq, 1'b1, -1, '0, '0, slot_idx_t'(NO_FIRST));
    end
  endtask

  // Flits the tracker must drop or ignore
  task automatic send_junk();
    int   kind;
    int   abs;
    seq_t seq;
    kind = urange(0, 5);
    if (kind == 0 && m_ack < m_base) kind = 3;
    case (kind)
      0: begin
        abs = m_ack - urange(0, (m_ack - m_base < 63) ? m_ack - m_base : 63);
        drive(FLIT_PAYLOAD, seq_of(abs), 1'b1, -1, random_payload(), '0, '0);
      end
      1: begin
        abs = -1;
        for (int probe = m_ack + 2; probe <= m_hi; probe++) if (m_rcvd.exists(probe)) abs = probe;
        if (abs >= 0) begin
          drive(FLIT_PAYLOAD, seq_of(abs), 1'b1, -1, random_payload(), '0, '0);
        end else begin
          drive(FLIT_INIT, '0, 1'b1, -1, '0, '0, slot_idx_t'(NO_FIRST));
        end
      end
      2: begin
        seq = seq_of(m_ack) + seq_t'(urange(WINDOW + 1, SEQ_MOD - WINDOW - 1));
        drive(FLIT_PAYLOAD, seq, 1'b1, -1, random_payload(), '0, '0);
      end
      3: drive(FLIT_RSVD, seq_t'(rnd()), 1'b1, -1, random_payload(), '0, '0);
      4: drive(FLIT_INIT, '0, 1'b1, -1, '0, '0, slot_idx_t'(NO_FIRST));
      default: begin
        // Corrupted copy aimed at a held entry or at the next in order
        abs = m_ack + 1;
        for (int probe = m_ack + 2; probe <= m_hi; probe++) if (m_rcvd.exists(probe)) abs = probe;
        drive(FLIT_PAYLOAD, seq_of(abs), 1'b0, -1, random_payload(), '0, '0);
      end
    endcase
  endtask

  // Start a new epoch after a restart or a reset
  task automatic new_epoch(bit by_reset);
    while (cycle < last_verdict + 4) @(negedge clk);
    tx_base      = s_next;
    s_highest    = s_next - 1;
    s_fresh.delete();
    s_ack_seen   = s_next - 1;
    s_ack_change = cycle;
    if (by_reset) begin
      rst_n = 1'b0;
      model_restart(tx_base);
      repeat (urange(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      // Verdict in the first cycle after reset
      s_fresh.push_back(allocate());
      send_payload(s_fresh.pop_front());
      s_highest = tx_base;
    end else begin
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      link_up = 1'b0;
      repeat (urange(2, 20)) @(negedge clk);
      // Payload while the link is down is ignored
      drive(FLIT_PAYLOAD, '0, 1'b1, -1, random_payload(), '0, '0);
      link_up = 1'b1;
    end
  endtask

  task automatic random_run();
    int  abs;
    int  pick;
    int  restart_at[$];
    int  reset_at[$];
    bit  sent;
    for (int index = 0; index < restarts; index++) restart_at.push_back(urange(1, target - 1));
    for (int index = 0; index < resets; index++) reset_at.push_back(urange(1, target - 1));
    restart_at.sort();
    reset_at.sort();
    s_burst_left  = burst;
    s_pause_until = 0;

    forever begin
      if (restart_at.size() != 0 && s_allocated >= restart_at[0]) begin
        void'(restart_at.pop_front());
        new_epoch(1'b0);
      end
      if (reset_at.size() != 0 && s_allocated >= reset_at[0]) begin
        void'(reset_at.pop_front());
        new_epoch(1'b1);
      end

      // Sender view of the ACK for the replay timer
      if (sender_ack() != s_ack_seen) begin
        s_ack_seen   = sender_ack();
        s_ack_change = cycle;
      end

      // Top up the new flits that may go out of order
      while (s_fresh.size() < reorder && s_allocated < target) s_fresh.push_back(allocate());

      if (s_fresh.size() == 0 && m_hand > s_highest && done_due.size() == 0) break;

      sent = 1'b0;
      if (rtx_abs.size() != 0 && rtx_due[0] <= cycle) begin
        abs = rtx_abs.pop_front();
        void'(rtx_due.pop_front());
        if (abs > sender_ack() && abs <= s_highest && abs >= m_base) begin
          send_payload(abs);
          sent = 1'b1;
        end
      end else if (s_highest > s_ack_seen && cycle - s_ack_change > longint'(replay_cycles)) begin
        s_ack_change = cycle;
        send_payload(s_ack_seen + 1);
        sent = 1'b1;
      end else if (urange(0, 999) < junk_pm) begin
        send_junk();
        sent = 1'b1;
      end else if (s_fresh.size() != 0 && cycle >= s_pause_until) begin
        pick = urange(0, s_fresh.size() - 1);
        if (!sender_may_send(s_fresh[pick])) pick = 0;
        if (sender_may_send(s_fresh[pick])) begin
          abs = s_fresh[pick];
          s_fresh.delete(pick);
          if (abs > s_highest) s_highest = abs;
          send_payload(abs);
          sent = 1'b1;
          if (burst != 0 && --s_burst_left == 0) begin
            s_burst_left  = burst;
            s_pause_until = cycle + longint'(urange(pause / 2, pause));
          end
        end
      end
      if (!sent) begin
        if (s_highest >= m_base && urange(0, 999) < ctrl_pm) begin
          send_control();
        end else begin
          @(negedge clk);
        end
      end
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  function automatic bit naked_or_presented(int abs);
    return m_naked.exists(abs) || (nak_valid && nak_seq == seq_of(abs));
  endfunction

  task automatic wait_quiet(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send_new_range(int first, int last);
    for (int abs = first; abs <= last; abs++) begin
      while (s_next <= abs) void'(allocate());
      if (abs > s_highest) s_highest = abs;
      drive(FLIT_PAYLOAD, seq_of(abs), 1'b1, abs, flit_payload[abs], flit_slots[abs], flit_first[abs]);
    end
  endtask

  task automatic directed_run();
    int     hole;
    longint fill_cycle;
    int     drained;

    // In order with the unpacker ready, every flit bypassed
    ready_pct = 100;
    send_new_range(m_base, m_base + 7);
    wait_quiet(20);
    if (bypass_count != 8) fail($sformatf("%0d of 8 in-order flits bypassed", bypass_count));

    // One hole, 63 flits behind it, then the hole filled
    hole = m_ack + 1;
    void'(allocate());
    send_new_range(hole + 1, hole + 63);
    wait_quiet(20);
    if (!naked_or_presented(hole)) fail("hole not NAKed");
    if (ack_seq != seq_of(hole - 1)) fail("ACK moved past the hole");
    drive(FLIT_PAYLOAD, seq_of(hole), 1'b1, hole, flit_payload[hole], flit_slots[hole],
          flit_first[hole]);
    fill_cycle = last_verdict;
    while (m_hand <= hole + 63) @(negedge clk);
    drained = int'(cycle - fill_cycle);
    $display("MEASURE trk_drain_cycles_per_flit %0.2f", real'(drained) / 64.0);
    if (drained > 4 * 64 + 8) fail($sformatf("64 flits drained in %0d cycles", drained));
    wait_quiet(40);

    // Corrupted flit for a held entry, duplicates, out of window, reserved and init
    hole = m_ack + 1;
    void'(allocate());
    send_new_range(hole + 1, hole + 3);
    drive(FLIT_PAYLOAD, seq_of(hole + 2), 1'b0, -1, random_payload(), '0, '0);
    drive(FLIT_PAYLOAD, seq_of(hole + 2), 1'b1, -1, random_payload(), '0, '0);
    drive(FLIT_PAYLOAD, seq_of(hole - 5), 1'b1, -1, random_payload(), '0, '0);
    drive(FLIT_PAYLOAD, seq_of(hole + 64), 1'b1, -1, random_payload(), '0, '0);
    drive(FLIT_PAYLOAD, seq_of(hole - 65), 1'b1, -1, random_payload(), '0, '0);
    drive(FLIT_RSVD, seq_of(hole), 1'b1, -1, random_payload(), '0, '0);
    drive(FLIT_INIT, '0, 1'b1, -1, '0, '0, slot_idx_t'(NO_FIRST));
    drive(FLIT_PAYLOAD, seq_of(hole), 1'b0, -1, random_payload(), '0, '0);
    send_new_range(hole, hole);
    wait_quiet(40);
    if (dup_count != 2 || drop_count != 3)
      fail($sformatf("%0d duplicates and %0d drops, expected 2 and 3", dup_count, drop_count));

    // Loss of the last flit of a burst, shown by a control flit
    hole = m_ack + 3;
    send_new_range(m_ack + 1, m_ack + 2);
    void'(allocate());
    s_highest = hole;
    wait_quiet(20);
    if (nak_valid) fail("NAK without a gap");
    send_control();
    wait_quiet(20);
    if (!naked_or_presented(hole)) fail("gap shown by a control flit not NAKed");
    send_new_range(hole, hole);
    wait_quiet(20);

    // Sequence wrap with the window full, first and last flit of the window lost
    while (seq_of(m_ack) < seq_t'(SEQ_MOD - 40) || seq_of(m_ack) > seq_t'(SEQ_MOD - 20))
      send_new_range(m_ack + 1, m_ack + 1);
    wait_quiet(40);
    hole = m_ack + 1;
    void'(allocate());
    send_new_range(hole + 1, hole + 62);
    void'(allocate());
    s_highest = hole + 63;
    send_control();
    wait_quiet(20);
    if (!naked_or_presented(hole)) fail("first flit of a full window not NAKed");
    wait_quiet(40);
    send_new_range(hole, hole);
    wait_quiet(20);
    if (!naked_or_presented(hole + 63)) fail("last flit of a full window not NAKed");
    send_new_range(hole + 63, hole + 63);
    while (m_hand <= hole + 63) @(negedge clk);
    wait_quiet(40);

    // Restart with a flit on offer and flits held out of order
    ready_pct = 0;
    hole = m_ack + 1;
    send_new_range(hole, hole + 1);
    void'(allocate());
    send_new_range(hole + 3, hole + 5);
    wait_quiet(10);
    if (!up_valid) fail("no flit on offer before the restart");
    new_epoch(1'b0);
    ready_pct = 100;
    send_new_range(m_base, m_base + 5);
    wait_quiet(40);
  endtask

  // ===========================================================================
  // NAK reports against the timer expiry
  // ===========================================================================
  // A report placed against the expiry waits for the restart of the last report to reach
  // the timer, two cycles after it
  task automatic report_nak(int abs, int lead);
    if (lead >= 0) wait_quiet(2);
    report_seq  = seq_of(abs);
    report_lead = lead;
    report_due  = 1'b1;
    while (report_due) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic wait_presented(int abs);
    for (int waited = 0; !(nak_valid && nak_seq == seq_of(abs)); waited++) begin
      if (waited > 20) fail($sformatf("flit %0d not presented as the NAK", abs));
      @(negedge clk);
    end
  endtask

  // The report must meet the expiry as planned, or the case tests nothing
  task automatic check_lead(int lead);
    wait_quiet(4);
    if (last_timeout - last_report != longint'(lead))
      fail($sformatf("NAK reported %0d cycles before the timeout, planned %0d",
                     last_timeout - last_report, lead));
  endtask

  task automatic hold_headers();
    header_hold = 1'b1;
    while (header_busy) @(negedge clk);
    wait_quiet(4);
  endtask

  task automatic release_headers();
    header_hold = 1'b0;
    wait_quiet(3 * nak_timeout_cycles);
  endtask

  // Two holes, the newer NAKed lead cycles before the timer expires
  task automatic race_on_time(int lead);
    int older;
    int newer;
    hold_headers();
    older = m_ack + 1;
    newer = older + 2;
    void'(allocate());
    send_new_range(older + 1, older + 1);
    void'(allocate());
    send_new_range(newer + 1, newer + 2);
    wait_presented(older);
    report_nak(older, -1);
    wait_presented(newer);
    report_nak(newer, lead);
    check_lead(lead);
    release_headers();
    send_new_range(older, older);
    send_new_range(newer, newer);
    wait_quiet(40);
  endtask

  // One hole NAKed by two headers, the second reported with no NAK presented
  task automatic race_late_alone();
    int hole;
    hold_headers();
    hole = m_ack + 1;
    void'(allocate());
    send_new_range(hole + 1, hole + 2);
    wait_presented(hole);
    report_nak(hole, -1);
    wait_quiet(10);
    if (nak_valid) fail("NAK presented with every hole NAKed");
    report_nak(hole, -1);
    release_headers();
    send_new_range(hole, hole);
    wait_quiet(40);
  endtask

  // Three holes, the newest reported while the middle one is presented, lead cycles before
  // the timer expires, so it is marked late
  task automatic race_late(int lead);
    int oldest;
    hold_headers();
    oldest = m_ack + 1;
    for (int hole = 0; hole < 3; hole++) begin
      void'(allocate());
      send_new_range(oldest + 2 * hole + 1, oldest + 2 * hole + 1);
    end
    wait_presented(oldest);
    report_nak(oldest, -1);
    wait_presented(oldest + 2);
    report_nak(oldest + 4, lead);
    check_lead(lead);
    release_headers();
    for (int hole = 0; hole < 3; hole++) send_new_range(oldest + 2 * hole, oldest + 2 * hole);
    wait_quiet(40);
  endtask

  task automatic nak_race_run();
    int marked_late;
    send_new_range(m_base, m_base + 3);
    wait_quiet(20);
    race_on_time(1);
    race_on_time(0);
    race_late_alone();
    marked_late = late_count;
    race_late(1);
    race_late(0);
    if (late_count - marked_late < 2) fail("no NAK reported late near the timeout");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_tracker";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("n=%d", target)) target = 2000;
    if (!$value$plusargs("loss=%d", loss_pm)) loss_pm = 0;
    if (!$value$plusargs("junk=%d", junk_pm)) junk_pm = 0;
    if (!$value$plusargs("ctrl=%d", ctrl_pm)) ctrl_pm = 50;
    if (!$value$plusargs("reorder=%d", reorder)) reorder = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("done_max=%d", done_max)) done_max = 4;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 6;
    if (!$value$plusargs("rtt=%d", rtt)) rtt = 24;
    if (!$value$plusargs("nak_rtt=%d", nak_rtt)) nak_rtt = 60;
    if (!$value$plusargs("nak_timeout=%d", nak_timeout_cycles)) nak_timeout_cycles = 256;
    if (!$value$plusargs("replay=%d", replay_cycles)) replay_cycles = 600;
    if (!$value$plusargs("burst=%d", burst)) burst = 0;
    if (!$value$plusargs("pause=%d", pause)) pause = 40;
    if (!$value$plusargs("restarts=%d", restarts)) restarts = 0;
    if (!$value$plusargs("stale_nak=%d", stale_nak)) stale_nak = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    if (reorder < 1) reorder = 1;
    if (gap_max < 4) gap_max = 4;

    rst_n          = 1'b0;
    link_up        = 1'b1;
    restart        = 1'b0;
    flit_valid     = 1'b0;
    flit_good      = 1'b0;
    flit           = '0;
    bypass_taken   = 1'b0;
    bypass_report  = 1'b0;
    nak_sent_seq   = '0;
    cycle          = 0;
    last_verdict   = 0;
    header_next    = 0;
    tx_abs         = -1;
    s_next         = 0;
    s_allocated    = 0;
    tx_base        = 0;
    s_highest      = -1;
    dup_count      = 0;
    drop_count     = 0;
    store_count    = 0;
    bypass_count   = 0;
    stage_count    = 0;
    late_count     = 0;
    header_hold    = 1'b0;
    last_report    = 0;
    last_timeout   = 0;
    bypass_worst   = 0;
    span_worst     = 0;
    occupancy_worst = 0;
    model_restart(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (mode == "directed") begin
      directed_run();
    end else if (mode == "nak_race") begin
      nak_race_run();
    end else begin
      random_run();
    end

    // Drain and final state
    while (done_due.size() != 0 || m_hand <= m_ack) @(negedge clk);
    wait_quiet(2 * SETTLE);
    if (!empty) fail("buffer not empty at the end");
    if (nak_valid) fail("NAK left at the end");
    if (busy) fail("busy_o high with nothing to do");
    $display("stored %0d, bypassed %0d, from the buffer %0d, duplicates %0d, drops %0d",
             store_count, bypass_count, stage_count, dup_count, drop_count);
    $display("widest gap %0d, most entries held %0d, NAKs marked late %0d", span_worst,
             occupancy_worst, late_count);
    $display("MEASURE trk_bypass_cycles %0d (verdict to hand-off, worst of %0d bypassed flits)",
             bypass_worst, bypass_count);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
