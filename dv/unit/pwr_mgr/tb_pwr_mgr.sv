// =============================================================================
// tb_pwr_mgr.sv : Two power managers over a behavioural link
// =============================================================================

module tb_pwr_mgr;

  import pyl_pkg::*;

  localparam int unsigned ENDS = 2;
  localparam int unsigned CHANNEL_DELAY = 20;
  localparam int unsigned DECODE_DELAY = 6;
  localparam int unsigned EIDLE_DELAY = 5;
  localparam int unsigned REPORT_DELAY = 20;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ROUND_TRIP = 2 * (CHANNEL_DELAY + 16 + DECODE_DELAY + 4);
  // Start of an owed init flit: the request register, then at most an x2 flit on the lanes
  localparam int unsigned INIT_SLACK = 24;

  localparam timer_t INIT_PERIOD = 16'd128;
  localparam timer_t WIDTH_TIMEOUT = 16'd200;
  localparam timer_t CREDIT_TIMEOUT = 16'd100;
  localparam timer_t IDLE_COUNT = 16'd150;

  typedef struct {
    int unsigned start;
    int unsigned cycles;
    hdr_t        hdr;
    width_e      width;
    bit          drop;
  } wire_flit_t;

  // Sent report of a flit, held in the encoder until its beat 0 is accepted
  typedef struct {
    int unsigned due;
    hdr_t        hdr;
  } report_t;

  // ===========================================================================
  // Nets of the two ends
  // ===========================================================================
  logic                    clk;
  logic                    rst_n         [ENDS];
  cfg_t                    cfg           [ENDS];
  logic                    rx_valid      [ENDS];
  logic                    rx_good       [ENDS];
  hdr_t                    rx_hdr        [ENDS];
  logic                    init_req      [ENDS];
  logic       [PMSG_W-1:0] init_pmsg     [ENDS];
  logic                    sent_valid    [ENDS];
  hdr_t                    sent_hdr      [ENDS];
  logic                    pmsg_rx_valid [ENDS];
  logic       [PMSG_W-1:0] pmsg_rx       [ENDS];
  logic                    pmsg_valid    [ENDS];
  logic       [PMSG_W-1:0] pmsg          [ENDS];
  logic                    pmsg_sent     [ENDS];
  logic                    report_force  [ENDS];
  logic                    link_up       [ENDS];
  logic                    restart       [ENDS];
  logic                    retrain_replay[ENDS];
  logic                    tx_hold       [ENDS];
  width_e                  tx_width_set  [ENDS];
  width_e                  tx_width_cur  [ENDS];
  width_e                  rx_width_cur  [ENDS];
  logic                    lane_tx_idle  [ENDS];
  lane_mask_t              lane_en       [ENDS];
  lane_mask_t              lane_ready    [ENDS];
  logic                    eidle_req     [ENDS];
  logic                    eidle_ack     [ENDS];
  logic                    replay_run    [ENDS];
  logic                    replay_restart[ENDS];
  logic                    replay_timeout[ENDS];
  logic                    report_pending[ENDS];
  logic                    ack_bound     [ENDS];
  logic                    nak_run       [ENDS];
  logic                    nak_restart   [ENDS];
  logic                    nak_timeout   [ENDS];
  logic                    credit_stall  [ENDS];
  logic                    credit_update [ENDS];
  logic                    retrain_req   [ENDS];
  logic                    flit_taken    [ENDS];
  logic       [       1:0] hold_recent   [ENDS];
  logic                    packer_empty  [ENDS];
  logic                    replay_empty  [ENDS];
  logic                    rxbuf_empty   [ENDS];
  logic                    unpacker_empty[ENDS];
  logic                    lctrl_idle    [ENDS];
  logic                    axis_tvalid   [ENDS];
  logic                    rx_activity   [ENDS];
  logic                    enc_en        [ENDS];
  logic                    lane_tx_valid [ENDS];
  status_t                 status        [ENDS];
  logic                    ev_retrain    [ENDS];
  logic                    ev_peer_reset [ENDS];
  logic                    ev_width      [ENDS];
  logic                    ev_replay     [ENDS];
  logic                    ev_credit_req [ENDS];
  logic                    ev_link_up    [ENDS];
  cfg_t                    cfg_in        [ENDS];

  // ===========================================================================
  // Register unit of end 0, on its own clock gate as in the link
  // ===========================================================================
  logic                    use_regs;
  logic                    regs_clk;
  logic                    regs_busy;
  logic       [      11:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic       [      31:0] pwdata;
  logic       [       3:0] pstrb;
  logic       [      31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  cfg_t                    regs_cfg;
  logic                    regs_irq;

  pyl_clk_gate u_regs_gate (
      .clk_i    (clk),
      .en_i     (regs_busy | psel | ~rst_n[0]),
      .test_en_i(1'b0),
      .gclk_o   (regs_clk)
  );

  pyl_regs u_regs (
      .clk_i    (regs_clk),
      .rst_ni   (rst_n[0]),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (3'b000),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .cfg_o    (regs_cfg),
      .status_i (status[0]),
      .events_i ('0),
      .irq_o    (regs_irq),
      .busy_o   (regs_busy)
  );

  // End 0 takes its control fields from the register unit when a test uses it
  always_comb begin
    cfg_in[0] = cfg[0];
    cfg_in[1] = cfg[1];
    if (use_regs) begin
      cfg_in[0].target_width    = regs_cfg.target_width;
      cfg_in[0].target_width_wr = regs_cfg.target_width_wr;
      cfg_in[0].standby_en      = regs_cfg.standby_en;
      cfg_in[0].wake            = regs_cfg.wake;
    end
  end

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    pyl_pwr_mgr u_mgr (
        .clk_i                 (clk),
        .rst_ni                (rst_n[e]),
        .cfg_i                 (cfg_in[e]),
        .rx_valid_i            (rx_valid[e]),
        .rx_good_i             (rx_good[e]),
        .rx_hdr_i              (rx_hdr[e]),
        .init_req_o            (init_req[e]),
        .init_pmsg_o           (init_pmsg[e]),
        .sent_valid_i          (sent_valid[e]),
        .sent_hdr_i            (sent_hdr[e]),
        .pmsg_rx_valid_i       (pmsg_rx_valid[e]),
        .pmsg_rx_i             (pmsg_rx[e]),
        .pmsg_valid_o          (pmsg_valid[e]),
        .pmsg_o                (pmsg[e]),
        .pmsg_sent_i           (pmsg_sent[e]),
        .report_force_o        (report_force[e]),
        .link_up_o             (link_up[e]),
        .restart_o             (restart[e]),
        .retrain_replay_o      (retrain_replay[e]),
        .tx_hold_o             (tx_hold[e]),
        .tx_width_o            (tx_width_set[e]),
        .tx_width_i            (tx_width_cur[e]),
        .rx_width_i            (rx_width_cur[e]),
        .lane_tx_idle_i        (lane_tx_idle[e]),
        .enc_en_i              (enc_en[e]),
        .lane_tx_valid_i       (lane_tx_valid[e]),
        .phy_lane_en_o         (lane_en[e]),
        .phy_lane_ready_i      (lane_ready[e]),
        .phy_eidle_req_o       (eidle_req[e]),
        .phy_eidle_ack_i       (eidle_ack[e]),
        .replay_timer_run_i    (replay_run[e]),
        .replay_timer_restart_i(replay_restart[e]),
        .replay_timeout_o      (replay_timeout[e]),
        .report_pending_i      (report_pending[e]),
        .ack_bound_o           (ack_bound[e]),
        .nak_timer_run_i       (nak_run[e]),
        .nak_timer_restart_i   (nak_restart[e]),
        .nak_timeout_o         (nak_timeout[e]),
        .credit_stall_i        (credit_stall[e]),
        .credit_update_i       (credit_update[e]),
        .retrain_req_i         (retrain_req[e]),
        .flit_taken_i          (flit_taken[e]),
        .hold_recent_o         (hold_recent[e]),
        .packer_empty_i        (packer_empty[e]),
        .replay_empty_i        (replay_empty[e]),
        .rxbuf_empty_i         (rxbuf_empty[e]),
        .unpacker_empty_i      (unpacker_empty[e]),
        .lctrl_idle_i          (lctrl_idle[e]),
        .axis_tvalid_i         (axis_tvalid[e]),
        .rx_activity_i         (rx_activity[e]),
        .status_o              (status[e]),
        .retrain_o             (ev_retrain[e]),
        .peer_reset_o          (ev_peer_reset[e]),
        .width_change_o        (ev_width[e]),
        .replay_timeout_event_o(ev_replay[e]),
        .credit_req_o          (ev_credit_req[e]),
        .link_up_event_o       (ev_link_up[e])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Test state
  // ===========================================================================
  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  logic        armed;

  // Knobs
  int unsigned ready_delay  [ENDS];
  int unsigned wake_delay   [ENDS];
  logic        traffic      [ENDS];
  int unsigned drop_req     [ENDS];
  int unsigned drop_ack     [ENDS];
  logic        random_units;
  timer_t      quiet_time   [ENDS];
  logic        manual_take;
  int unsigned sent_lag     [ENDS];
  int unsigned report_mode  [ENDS];
  int unsigned report_k     [ENDS];

  // Observations
  int unsigned n_link_up    [ENDS];
  int unsigned n_restart    [ENDS];
  int unsigned n_retrain    [ENDS];
  int unsigned n_replay     [ENDS];
  int unsigned n_width      [ENDS];
  int unsigned n_credit_req [ENDS];
  int unsigned n_retrain_rep[ENDS];
  int unsigned n_init_up    [ENDS];
  int unsigned n_flits      [ENDS];
  int unsigned n_sent_pmsg  [ENDS] [16];
  int unsigned last_pmsg_at [ENDS] [16];
  int unsigned released_at  [ENDS];
  int unsigned idle_since   [ENDS];
  int unsigned standby_at   [ENDS];
  int unsigned standby_delay[ENDS];
  int unsigned wake_at      [ENDS];
  int unsigned first_flit_at[ENDS];
  int unsigned payload_at   [ENDS];
  logic        in_standby   [ENDS];
  int unsigned both_up_at;
  int unsigned n_init_sent  [ENDS];
  int unsigned init_gap     [ENDS];
  int unsigned init_run     [ENDS];
  int unsigned last_init_at [ENDS];
  int unsigned answer_wait  [ENDS];
  int unsigned n_meet_timer;
  int unsigned n_meet_answer;
  int unsigned n_answer_between;

  task automatic fail(string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $finish;
  endtask

  function automatic int unsigned flit_cycles(width_e width);
    unique case (width)
      WIDTH_X8: flit_cycles = 4;
      WIDTH_X4: flit_cycles = 8;
      default:  flit_cycles = 16;
    endcase
  endfunction

  function automatic logic covers(lane_mask_t mask, width_e width);
    covers = (width_lanes(width) & ~mask) == '0;
  endfunction

  function automatic logic is_req(logic [3:0] code);
    is_req = pmsg_is_req(code);
  endfunction

  function automatic logic is_ack(logic [3:0] code);
    is_ack = code inside {PMSG_ACK_X8, PMSG_ACK_X4, PMSG_ACK_X2, PMSG_ACK1_X8, PMSG_ACK1_X4,
                          PMSG_ACK1_X2};
  endfunction

  function automatic width_e code_width(logic [3:0] code);
    code_width = pmsg_width(code);
  endfunction

  // Width messages sent by an end, both tags
  function automatic int unsigned n_req(int e, width_e width);
    n_req = n_sent_pmsg[e][pmsg_req(width, 1'b0)] + n_sent_pmsg[e][pmsg_req(width, 1'b1)];
  endfunction

  function automatic int unsigned n_ack(int e, width_e width);
    n_ack = n_sent_pmsg[e][pmsg_ack(width, 1'b0)] + n_sent_pmsg[e][pmsg_ack(width, 1'b1)];
  endfunction

  // ===========================================================================
  // Behavioural transmitter, channel, receiver and PHY of each end
  // ===========================================================================
  wire_flit_t        channel     [ENDS] [    $];
  int unsigned       tx_left     [ENDS];
  logic              pmsg_taken  [ENDS];
  int unsigned       report_wait [ENDS];
  int unsigned       rx_busy_wait[ENDS];
  int unsigned       ack_wait    [ENDS];
  int unsigned       ready_count [ENDS] [LANES];
  int unsigned       ack_count   [ENDS];
  logic              pmsg_rx_next[ENDS];
  logic        [3:0] pmsg_rx_code[ENDS];
  logic        [3:0] inject_code [ENDS];
  logic              init_pend   [ENDS];
  logic              init_pend_up[ENDS];
  report_t           report_q    [ENDS] [$];

  // State and init timer of each manager, read by the init checks and the report model
  logic        init_expire_mon[ENDS];
  link_state_e state_mon      [ENDS];
  assign init_expire_mon[0] = g_end[0].u_mgr.init_expire;
  assign init_expire_mon[1] = g_end[1].u_mgr.init_expire;
  assign state_mon[0]       = g_end[0].u_mgr.state_q;
  assign state_mon[1]       = g_end[1].u_mgr.state_q;

  task automatic model_reset(int e);
    tx_left[e]      = 0;
    pmsg_taken[e]   = 1'b0;
    report_wait[e]  = 0;
    rx_busy_wait[e] = 0;
    ack_wait[e]     = 0;
    ack_count[e]    = 0;
    pmsg_rx_next[e] = 1'b0;
    inject_code[e]  = PMSG_NONE;
    in_standby[e]   = 1'b0;
    init_pend[e]    = 1'b0;
    init_pend_up[e] = 1'b0;
    answer_wait[e]  = 0;
    init_gap[e]     = 0;
    init_run[e]     = 0;
    report_q[e].delete();
    for (int l = 0; l < LANES; l++) ready_count[e][l] = 0;
    tx_width_cur[e]  <= WIDTH_X2;
    rx_width_cur[e]  <= WIDTH_X2;
    lane_ready[e]    <= '0;
    eidle_ack[e]     <= 1'b0;
    rx_valid[e]      <= 1'b0;
    rx_good[e]       <= 1'b0;
    sent_valid[e]    <= 1'b0;
    pmsg_sent[e]     <= 1'b0;
    pmsg_rx_valid[e] <= 1'b0;
    lane_tx_idle[e]  <= 1'b1;
    rx_activity[e]   <= 1'b0;
    if (!manual_take) flit_taken[e] <= 1'b0;
  endtask

  // Transmit: one flit at a time, init flits first, then payload, then control. As in the
  // retry controller, each init request pulse waits for an init flit, one flit for all the
  // requests before its start, and a request of the link down is void once the link is up.
  task automatic transmit(int e);
    hdr_t       hdr;
    wire_flit_t flit;
    logic       start;
    logic       init_ready;
    report_t    report;
    if (tx_left[e] > 0) tx_left[e]--;
    if (!pmsg_valid[e]) pmsg_taken[e] = 1'b0;
    sent_valid[e] <= 1'b0;
    pmsg_sent[e]  <= 1'b0;
    if (!manual_take) flit_taken[e] <= 1'b0;
    start = tx_left[e] == 0 && !tx_hold[e] && covers(lane_en[e] & lane_ready[e], tx_width_set[e]);
    hdr   = '0;
    init_ready = init_req[e] || (init_pend[e] && (init_pend_up[e] || !link_up[e]));
    if (init_req[e]) init_pend_up[e] = link_up[e];
    init_pend[e] = init_ready;
    if (start && init_ready) begin
      hdr.ftype = FLIT_INIT;
      hdr.pmsg  = init_pmsg[e];
      init_pend[e] = 1'b0;
    end else if (start && link_up[e] && (traffic[e] || report_wait[e] == 1
                                         || (pmsg_valid[e] && !pmsg_taken[e]))) begin
      hdr.ftype = traffic[e] ? FLIT_PAYLOAD : FLIT_CONTROL;
      hdr.pmsg  = (pmsg_valid[e] && !pmsg_taken[e]) ? pmsg[e] : PMSG_NONE;
    end else begin
      start = 1'b0;
    end
    if (report_wait[e] > 1) report_wait[e]--;
    if (report_force[e]) report_wait[e] = 1;
    lane_tx_idle[e] <= tx_left[e] == 0 && !start;
    if (!start) return;

    // Checks on the header that leaves
    if (eidle_ack[e] || eidle_req[e])
      fail($sformatf("end %0d starts a flit in electrical idle", e));
    if (hdr.ftype == FLIT_INIT) begin
      // One init flit per init period, counted from the second of a run without hold or restart
      if (init_run[e] >= 2 && cycle - last_init_at[e] + INIT_SLACK < INIT_PERIOD)
        fail($sformatf("end %0d init flits %0d cycles apart", e, cycle - last_init_at[e]));
      n_init_sent[e]++;
      init_run[e]++;
      last_init_at[e] = cycle;
      init_gap[e]     = 0;
      if (hdr.pmsg[INIT_UP_BIT]) answer_wait[e] = 0;
      if (hdr.pmsg[INIT_UP_BIT] != link_up[e]) fail($sformatf("end %0d init up bit", e));
      if (status[e].link_state == LINK_QUIET && hdr.pmsg[INIT_SEEN_BIT])
        fail($sformatf("end %0d sets seen in QUIET", e));
      // Only the answer to an init flit that left before the peer went up
      if (link_up[0] && link_up[1]) begin
        n_init_up[e]++;
        if (n_init_up[e] > 1 || cycle > both_up_at + ROUND_TRIP)
          fail($sformatf("end %0d sends an init flit with both ends up", e));
      end
    end else if (hdr.pmsg != PMSG_NONE) begin
      pmsg_taken[e] = 1'b1;
      pmsg_sent[e] <= 1'b1;
      n_sent_pmsg[e][hdr.pmsg]++;
      last_pmsg_at[e][hdr.pmsg] = cycle;
      if ((is_req(
              hdr.pmsg
          ) || is_ack(
              hdr.pmsg
          )) && !covers(
              lane_en[e] & lane_ready[e], code_width(hdr.pmsg)
          ))
        fail($sformatf("end %0d sends 0x%0h before its lanes are ready", e, hdr.pmsg));
    end

    tx_left[e] = flit_cycles(tx_width_set[e]);
    tx_width_cur[e] <= tx_width_set[e];
    report.due = cycle + sent_lag[e];
    report.hdr = hdr;
    report_q[e].push_back(report);
    if (!manual_take) flit_taken[e] <= hdr.ftype == FLIT_PAYLOAD;
    report_wait[e] = 0;
    n_flits[e]++;
    if (first_flit_at[e] == 0) first_flit_at[e] = cycle;
    if (hdr.ftype == FLIT_PAYLOAD) begin
      ack_wait[e] = 60;
      if (payload_at[e] == 0) payload_at[e] = cycle;
    end

    flit.start  = cycle + CHANNEL_DELAY;
    flit.cycles = tx_left[e];
    flit.hdr    = hdr;
    flit.width  = tx_width_set[e];
    flit.drop   = 1'b0;
    if (is_req(hdr.pmsg) && drop_req[e] > 0) begin
      flit.drop = 1'b1;
      drop_req[e]--;
    end
    if (is_ack(hdr.pmsg) && drop_ack[e] > 0) begin
      flit.drop = 1'b1;
      drop_ack[e]--;
    end
    channel[1-e].push_back(flit);
  endtask

  // An init flit with seen set and up clear, which its receiver answers unless in QUIET
  function automatic logic answer_due(int e);
    answer_due = state_mon[e] != LINK_QUIET && channel[e].size() > 0
        && channel[e][0].start + channel[e][0].cycles + DECODE_DELAY == cycle
        && !channel[e][0].drop && channel[e][0].hdr.ftype == FLIT_INIT
        && channel[e][0].hdr.pmsg[INIT_SEEN_BIT] && !channel[e][0].hdr.pmsg[INIT_UP_BIT];
  endfunction

  // Sent reports in order, after their lag. In INIT, mode 1 holds an init flit's report until
  // the cycle of the next verdict that the end answers, mode 2 until report_k cycles after it.
  task automatic report(int e);
    if (report_q[e].size() == 0) return;
    if (report_mode[e] inside {1, 2} && report_q[e][0].hdr.ftype == FLIT_INIT
        && state_mon[e] == LINK_INIT && cycle < report_q[e][0].due + 400) begin
      if (!answer_due(e)) return;
      report_q[e][0].due = report_mode[e] == 1 ? cycle : cycle + report_k[e];
      report_mode[e] = 3;
    end
    if (report_q[e][0].due <= cycle) begin
      sent_valid[e] <= 1'b1;
      sent_hdr[e]   <= report_q[e][0].hdr;
      void'(report_q[e].pop_front());
    end
  endtask

  // Receive: activity on the wire, width from the first cycle, verdict after decoding
  task automatic receive(int e);
    logic activity;
    activity = 1'b0;
    rx_valid[e]      <= 1'b0;
    pmsg_rx_valid[e] <= pmsg_rx_next[e];
    pmsg_rx[e]       <= pmsg_rx_code[e];
    pmsg_rx_next[e] = 1'b0;
    if (rx_busy_wait[e] > 0) rx_busy_wait[e]--;
    foreach (channel[e][i]) begin
      if (channel[e][i].start <= cycle && cycle < channel[e][i].start + channel[e][i].cycles) begin
        activity = 1'b1;
        if (rst_n[e] && link_up[e] && !covers(lane_en[e] & lane_ready[e], channel[e][i].width))
          fail($sformatf(
               "end %0d receives x%0d on lanes 0x%02h",
               e,
               2 << channel[e][i].width,
               lane_en[e] & lane_ready[e]
               ));
      end
      if (channel[e][i].start == cycle) rx_width_cur[e] <= channel[e][i].width;
    end
    rx_activity[e] <= activity;
    if (channel[e].size() > 0
        && channel[e][0].start + channel[e][0].cycles + DECODE_DELAY == cycle) begin
      wire_flit_t flit;
      flit = channel[e].pop_front();
      rx_valid[e] <= 1'b1;
      rx_good[e]  <= !flit.drop;
      rx_hdr[e]   <= flit.hdr;
      if (!flit.drop && flit.hdr.ftype != FLIT_INIT && link_up[e]) begin
        pmsg_rx_next[e] = flit.hdr.pmsg != PMSG_NONE;
        pmsg_rx_code[e] = flit.hdr.pmsg;
        if (flit.hdr.ftype == FLIT_PAYLOAD) begin
          if (report_wait[e] == 0) report_wait[e] = REPORT_DELAY;
          rx_busy_wait[e] = 12;
        end
      end
    end

    // Power message of a control flit that the test puts in, in a cycle with no other
    if (inject_code[e] != PMSG_NONE && !pmsg_rx_next[e] && link_up[e]) begin
      pmsg_rx_next[e] = 1'b1;
      pmsg_rx_code[e] = inject_code[e];
      inject_code[e]  = PMSG_NONE;
    end
  endtask

  // PHY lane ready after a delay, electrical-idle acknowledge after a delay each way
  task automatic phy(int e);
    lane_mask_t ready;
    for (int l = 0; l < LANES; l++) begin
      ready_count[e][l] = lane_en[e][l] ? ready_count[e][l] + 1 : 0;
      ready[l] = lane_en[e][l] && ready_count[e][l] >= ready_delay[e];
    end
    lane_ready[e] <= ready;
    if (eidle_req[e] != eidle_ack[e]) begin
      ack_count[e]++;
      if (ack_count[e] >= (eidle_req[e] ? EIDLE_DELAY : wake_delay[e])) begin
        eidle_ack[e] <= eidle_req[e];
        ack_count[e] = 0;
      end
    end else begin
      ack_count[e] = 0;
    end
  endtask

  // Idle conditions seen by the manager
  task automatic idle_inputs(int e);
    if (ack_wait[e] > 0) ack_wait[e]--;
    packer_empty[e]   <= !traffic[e];
    replay_empty[e]   <= ack_wait[e] == 0;
    rxbuf_empty[e]    <= rx_busy_wait[e] == 0;
    unpacker_empty[e] <= rx_busy_wait[e] == 0;
    lctrl_idle[e]     <= report_wait[e] == 0;
    // Stray encoder cycles and beats that must hold off electrical idle
    if (random_units) begin
      enc_en[e]        <= $urandom_range(0, 7) == 0;
      lane_tx_valid[e] <= $urandom_range(0, 15) == 0;
    end else begin
      enc_en[e]        <= 1'b0;
      lane_tx_valid[e] <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Per-cycle checks on the outputs of the cycle that ends
  // ===========================================================================
  // STATUS shows the previous cycle, so the checks that read it use that cycle's values
  typedef struct {
    logic       valid;
    logic       link_up;
    width_e     tx_width;
    width_e     rx_width;
    lane_mask_t lane_en;
    lane_mask_t lane_ready;
    logic       eidle_req;
    logic       eidle_ack;
    logic       replay_empty;
    logic       rxbuf_empty;
    logic       idle_inputs;
    logic       enc_en;
    logic       lane_tx_valid;
  } past_t;

  past_t past[ENDS];

  task automatic record_past(int e);
    past[e].valid = rst_n[e];
    past[e].link_up = link_up[e];
    past[e].tx_width = tx_width_cur[e];
    past[e].rx_width = rx_width_cur[e];
    past[e].lane_en = lane_en[e];
    past[e].lane_ready = lane_ready[e];
    past[e].eidle_req = eidle_req[e];
    past[e].eidle_ack = eidle_ack[e];
    past[e].replay_empty = replay_empty[e];
    past[e].rxbuf_empty = rxbuf_empty[e];
    past[e].enc_en = enc_en[e];
    past[e].lane_tx_valid = lane_tx_valid[e];
    past[e].idle_inputs = cfg_in[e].standby_en && packer_empty[e] && !axis_tvalid[e]
        && replay_empty[e] && rxbuf_empty[e] && unpacker_empty[e] && lctrl_idle[e]
        && !rx_activity[e] && !pmsg_valid[e] && !cfg_in[e].wake;
  endtask

  // Init flits: one every init period in QUIET and INIT while the transmitter is free, and an
  // answer with the up bit to every init flit with seen set and up clear outside QUIET
  task automatic check_init(int e);
    logic verdict;
    logic answer;
    logic report_init;
    logic init_in_flight;
    verdict = rx_valid[e] && rx_good[e] && rx_hdr[e].ftype == FLIT_INIT;
    answer  = verdict && rx_hdr[e].pmsg[INIT_SEEN_BIT] && !rx_hdr[e].pmsg[INIT_UP_BIT]
           && state_mon[e] != LINK_QUIET;
    report_init = sent_valid[e] && sent_hdr[e].ftype == FLIT_INIT;
    init_in_flight = 1'b0;
    foreach (report_q[e][i]) if (report_q[e][i].hdr.ftype == FLIT_INIT) init_in_flight = 1'b1;
    if (report_init && init_expire_mon[e]) n_meet_timer++;
    if (report_init && answer) n_meet_answer++;
    if (init_in_flight && answer) n_answer_between++;

    if (restart[e]) answer_wait[e] = 0;
    if (answer_wait[e] > 0 && !tx_hold[e]) begin
      answer_wait[e]++;
      if (answer_wait[e] > INIT_SLACK + 2)
        fail($sformatf("end %0d did not answer an init flit with seen set and up clear", e));
    end
    if (answer && !restart[e]) answer_wait[e] = 1;

    if (state_mon[e] inside {LINK_QUIET, LINK_INIT} && !tx_hold[e] && !restart[e]) begin
      init_gap[e]++;
      if (init_gap[e] > INIT_PERIOD + INIT_SLACK)
        fail($sformatf("end %0d sent no init flit for %0d cycles", e, init_gap[e]));
    end else begin
      init_gap[e] = 0;
      init_run[e] = 0;
    end
  endtask

  task automatic check_end(int e);
    logic idle;
    if (!rst_n[e]) begin
      if (!eidle_req[e] || lane_en[e] != 8'h03) fail($sformatf("end %0d reset outputs", e));
      released_at[e] = cycle + 1;
      idle_since[e]  = cycle + 1;
      record_past(e);
      return;
    end
    if ((eidle_req[e] || eidle_ack[e]) && !tx_hold[e])
      fail($sformatf("end %0d transmitter free in electrical idle", e));
    check_init(e);
    if (eidle_req[e] && tx_left[e] > 0)
      fail($sformatf("end %0d electrical idle with a flit on the lanes", e));
    if (past[e].valid && eidle_req[e] && !past[e].eidle_req
        && (past[e].enc_en || past[e].lane_tx_valid))
      fail($sformatf("end %0d electrical idle with the encoder or a beat still active", e));
    if (past[e].valid && past[e].link_up != (status[e].link_state inside {LINK_UP, LINK_RETRAIN,
                                                                         LINK_STANDBY, LINK_WAKE}))
      fail($sformatf("end %0d link_up_o and state disagree", e));
    if (past[e].valid && (status[e].tx_width != past[e].tx_width
        || status[e].lane_en != past[e].lane_en || status[e].lane_ready != past[e].lane_ready
        || status[e].eidle_req != past[e].eidle_req || status[e].eidle_ack != past[e].eidle_ack
        || status[e].rx_width != past[e].rx_width
        || status[e].replay_empty != past[e].replay_empty
        || status[e].rxbuf_empty != past[e].rxbuf_empty))
      fail($sformatf("end %0d STATUS fields", e));
    if (lane_en[e][1:0] != 2'b11) fail($sformatf("end %0d lanes 0 and 1 off", e));
    if (link_up[e] == 1'b0 && cycle < released_at[e] + quiet_time[e])
      if (status[e].link_state != LINK_QUIET) fail($sformatf("end %0d left QUIET early", e));
    if (ev_replay[e] != replay_timeout[e]) fail("replay timeout event differs from pulse");

    // Events
    if (ev_link_up[e]) n_link_up[e]++;
    if (restart[e]) n_restart[e]++;
    if (restart[e] != ev_peer_reset[e]) fail("restart_o and peer_reset_o differ");
    if (ev_retrain[e]) n_retrain[e]++;
    if (ev_width[e]) n_width[e]++;
    if (ev_credit_req[e]) n_credit_req[e]++;
    if (retrain_replay[e]) n_retrain_rep[e]++;

    // Standby conditions of the specification, for the previous cycle
    idle = past[e].valid && status[e].link_state == LINK_UP && past[e].idle_inputs
        && !status[e].width_busy;
    if (!idle && status[e].link_state != LINK_STANDBY) idle_since[e] = cycle;
    if (status[e].link_state == LINK_STANDBY && !in_standby[e]) begin
      in_standby[e]    = 1'b1;
      standby_at[e]    = cycle - 1;
      standby_delay[e] = standby_at[e] - idle_since[e];
      if (standby_delay[e] < IDLE_COUNT || standby_delay[e] > IDLE_COUNT + 32)
        fail($sformatf("end %0d standby %0d cycles after the idle start", e, standby_delay[e]));
    end
    if (status[e].link_state == LINK_WAKE && in_standby[e]) begin
      in_standby[e] = 1'b0;
      wake_at[e]    = cycle - 1;
    end
    record_past(e);
  endtask

  always @(posedge clk) begin
    if (armed) begin
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog expired");
      for (int e = 0; e < ENDS; e++) check_end(e);
      if (!(link_up[0] && link_up[1])) begin
        both_up_at   = cycle;
        n_init_up[0] = 0;
        n_init_up[1] = 0;
      end
      for (int e = 0; e < ENDS; e++) begin
        if (!rst_n[e]) begin
          model_reset(e);
        end else begin
          transmit(e);
          report(e);
          phy(e);
          idle_inputs(e);
        end
        receive(e);
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // Test code runs one step after the edge, when every register has settled
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic write_target(int e, width_e width);
    tick();
    cfg[e].target_width    <= width;
    cfg[e].target_width_wr <= 1'b1;
    tick();
    cfg[e].target_width_wr <= 1'b0;
  endtask

  task automatic pulse_wake(int e);
    tick();
    cfg[e].wake <= 1'b1;
    tick();
    cfg[e].wake <= 1'b0;
  endtask

  // APB access to the register unit of end 0, exactly one access phase, back to back
  task automatic apb_access(logic [11:0] addr, logic write, logic [31:0] data, logic [3:0] strb,
                            output logic [31:0] rdata);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    tick();
    penable = 1'b1;
    if (!pready) fail($sformatf("wait state at 0x%03h", addr));
    if (pslverr) fail($sformatf("pslverr at 0x%03h", addr));
    rdata = prdata;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] rdata;
    apb_access(addr, 1'b1, data, strb, rdata);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    apb_access(addr, 1'b0, '0, '0, rdata);
  endtask

  task automatic wait_width(width_e width, int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (!(tx_width_cur[0] == width && tx_width_cur[1] == width && !status[0].width_busy
             && !status[1].width_busy)) begin
      tick();
      if (cycle - start > limit) fail($sformatf("%s: width x%0d not reached", what, 2 << width));
    end
  endtask

  task automatic wait_set_width(width_e width, int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (!(tx_width_set[0] == width && tx_width_set[1] == width && !status[0].width_busy
             && !status[1].width_busy)) begin
      tick();
      if (cycle - start > limit) fail($sformatf("%s: width x%0d not set", what, 2 << width));
    end
  endtask

  task automatic wait_up(int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (!(status[0].link_state == LINK_UP && status[1].link_state == LINK_UP)) begin
      tick();
      if (cycle - start > limit) fail($sformatf("%s: link not up", what));
    end
  endtask

  task automatic reset_end(int e, int unsigned cycles);
    tick();
    rst_n[e] <= 1'b0;
    wait_cycles(cycles);
    rst_n[e] <= 1'b1;
  endtask

  // Lanes used by neither direction must be off once flits flow at the new width
  task automatic check_lanes(width_e width);
    wait_cycles(3 * CHANNEL_DELAY + 80);
    for (int e = 0; e < ENDS; e++) begin
      if (lane_en[e] != width_lanes(width))
        fail($sformatf("end %0d lanes 0x%02h at x%0d", e, lane_en[e], 2 << width));
    end
  endtask

  task automatic bring_up();
    int unsigned limit;
    limit = quiet_time[1] + 6 * INIT_PERIOD + 8 * CHANNEL_DELAY;
    wait_up(limit, "bring-up");
    wait_set_width(WIDTH_X8, 2 * WIDTH_TIMEOUT, "first negotiation");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_bringup();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "first flits at x8");
    check_lanes(WIDTH_X8);
    for (int e = 0; e < ENDS; e++) begin
      if (n_link_up[e] != 1) fail($sformatf("end %0d link-up events %0d", e, n_link_up[e]));
      if (n_width[e] != 1) fail($sformatf("end %0d width events %0d", e, n_width[e]));
    end
    wait_cycles(10 * INIT_PERIOD);
  endtask

  task automatic test_peer_reset();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(200);

    // End 0 alone, mid-traffic at x8
    reset_end(0, 7);
    wait_cycles(2);
    while (status[1].link_state == LINK_UP) begin
      tick();
      if (cycle - released_at[0] > quiet_time[0] + 4 * INIT_PERIOD) fail("peer reset not seen");
    end
    tick();
    if (n_restart[1] != 1) fail("end 1 restarts");
    if (status[1].link_state != LINK_INIT || tx_width_set[1] != WIDTH_X2)
      fail("end 1 not in INIT at x2 after its restart");
    bring_up();
    if (n_restart[0] != 0 || n_restart[1] != 1) fail("restart count after the first reset");

    // End 1 alone, with the link at x2
    write_target(0, WIDTH_X2);
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "narrowing before the reset");
    reset_end(1, 3);
    wait_cycles(quiet_time[1] + 6 * INIT_PERIOD + 8 * CHANNEL_DELAY);
    wait_up(200, "second bring-up");
    if (n_restart[0] != 1) fail("end 0 did not restart on the reset of end 1");
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "negotiation after the second reset");
    check_lanes(WIDTH_X8);

    // End 0 alone while end 1 sleeps, end 1 still waking when the init flit arrives
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;
    wait_cycles(IDLE_COUNT + 400);
    if (status[1].link_state != LINK_STANDBY) fail("end 1 not in standby before the reset");
    wake_delay[1] = 60;
    reset_end(0, 5);
    while (n_restart[1] != 2) begin
      tick();
      if (cycle - released_at[0] > 100) fail("end 1 missed the peer reset while waking");
    end
    bring_up();
  endtask

  task automatic test_width();
    ready_delay[0] = 40;
    ready_delay[1] = 6;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(100);

    write_target(0, WIDTH_X2);
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x8 to x2");
    check_lanes(WIDTH_X2);

    // Widening waits for the slow lanes of the initiator
    write_target(0, WIDTH_X8);
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x2 to x8");
    if (n_req(0, WIDTH_X8) < 2) fail("no REQ_X8 from end 0 after the link-up request");
    check_lanes(WIDTH_X8);

    // Initiated by the fast end, the slow end answers once its lanes are ready
    write_target(1, WIDTH_X4);
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "x8 to x4");
    check_lanes(WIDTH_X4);
    write_target(1, WIDTH_X2);
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x4 to x2");
    write_target(1, WIDTH_X8);
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x2 to x8 from end 1");
    check_lanes(WIDTH_X8);

    // With no traffic the new width takes effect at the next flit
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;
    wait_cycles(200);
    write_target(0, WIDTH_X2);
    wait_set_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "idle x8 to x2");
    traffic[1] <= 1'b1;
    wait_cycles(100);
    traffic[1] <= 1'b0;
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "idle x8 to x2 applied");
    write_target(0, WIDTH_X8);
    wait_set_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "idle x2 to x8");
    traffic[1] <= 1'b1;
    wait_cycles(100);
    traffic[1] <= 1'b0;
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "idle x2 to x8 applied");

    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 8) fail($sformatf("end %0d width events %0d, expected 8", e, n_width[e]));
    end
  endtask

  task automatic test_crossing();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(50);

    // Different widths, the narrower wins and the wider request is dropped
    fork
      write_target(0, WIDTH_X4);
      write_target(1, WIDTH_X2);
    join
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "crossing x4 and x2");
    wait_cycles(3 * WIDTH_TIMEOUT);
    if (n_req(0, WIDTH_X4) != 1) fail($sformatf("end 0 sent REQ_X4 %0d times", n_req(0, WIDTH_X4)));
    if (tx_width_cur[0] != WIDTH_X2 || tx_width_cur[1] != WIDTH_X2) fail("crossing did not settle");

    // The same width from both ends
    fork
      write_target(0, WIDTH_X4);
      write_target(1, WIDTH_X4);
    join
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "crossing x4 and x4");

    // Wider from end 0, narrower from end 1
    fork
      write_target(0, WIDTH_X8);
      write_target(1, WIDTH_X2);
    join
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "crossing x8 and x2");
    wait_cycles(3 * WIDTH_TIMEOUT);
    if (tx_width_cur[0] != WIDTH_X2 || tx_width_cur[1] != WIDTH_X2) fail("second crossing moved");
    check_lanes(WIDTH_X2);
  endtask

  task automatic test_timeout();
    int unsigned first;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(50);

    // Lost request, repeated after the width timeout
    drop_req[0] = 1;
    write_target(0, WIDTH_X2);
    while (n_sent_pmsg[0][PMSG_REQ1_X2] == 0) tick();
    first = last_pmsg_at[0][PMSG_REQ1_X2];
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "lost request");
    if (n_sent_pmsg[0][PMSG_REQ1_X2] != 2) fail("lost request not repeated once with tag 1");
    if (last_pmsg_at[0][PMSG_REQ1_X2] - first < WIDTH_TIMEOUT)
      fail("request repeated before the width timeout");

    // Lost acknowledge, the repeated request is acknowledged again
    drop_ack[1] = 1;
    write_target(0, WIDTH_X4);
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "lost acknowledge");
    wait_cycles(3);
    if (n_sent_pmsg[1][PMSG_ACK_X4] != 2) fail("acknowledge not repeated with tag 0");
    if (n_width[0] != 3 || n_width[1] != 3)
      fail($sformatf("width events %0d and %0d after the lost messages", n_width[0], n_width[1]));
  endtask

  // Width counterexamples of the model check
  task automatic test_width_replaced();
    int unsigned start;
    cfg[0].target_width = WIDTH_X2;
    cfg[1].target_width = WIDTH_X2;
    wait_up(quiet_time[1] + 6 * INIT_PERIOD + 8 * CHANNEL_DELAY, "bring-up at x2");
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(2 * WIDTH_TIMEOUT);
    for (int e = 0; e < ENDS; e++) begin
      if (n_req(e, WIDTH_X8) + n_req(e, WIDTH_X4) + n_req(e, WIDTH_X2) != 0)
        fail($sformatf("end %0d requests a width at link-up with the target at x2", e));
      if (tx_width_cur[e] != WIDTH_X2 || status[e].width_busy)
        fail($sformatf("end %0d not settled at x2", e));
    end

    // x4 requested, target back to x2 before the acknowledge
    write_target(0, WIDTH_X4);
    start = cycle;
    while (n_sent_pmsg[0][PMSG_REQ_X4] == 0) begin
      tick();
      if (cycle - start > WIDTH_TIMEOUT) fail("no REQ_X4 with tag 0 from end 0");
    end
    write_target(0, WIDTH_X2);
    if (n_ack(1, WIDTH_X4) != 0) fail("ACK_X4 sent before the second write");

    // x4 completes first, then the held x2 goes out with the next tag
    start = cycle;
    while (n_sent_pmsg[1][PMSG_ACK1_X2] == 0) begin
      tick();
      if (cycle - start > 4 * WIDTH_TIMEOUT) fail("no ACK1_X2 from end 1");
    end
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "held x2");
    check_lanes(WIDTH_X2);
    if (n_sent_pmsg[0][PMSG_REQ_X4] != 1 || n_sent_pmsg[0][PMSG_REQ1_X4] != 0)
      fail("the x4 request was repeated or replaced");
    if (n_sent_pmsg[1][PMSG_ACK_X4] != 1) fail("end 1 did not acknowledge x4 once");
    if (n_sent_pmsg[0][PMSG_REQ1_X2] != 1 || n_sent_pmsg[0][PMSG_REQ_X2] != 0)
      fail("end 0 did not request x2 once with tag 1");
    if (last_pmsg_at[0][PMSG_REQ1_X2] < last_pmsg_at[1][PMSG_ACK_X4] + CHANNEL_DELAY)
      fail("x2 requested before ACK_X4 arrived");
    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 2)
        fail($sformatf("end %0d width events %0d, expected x4 then x2", e, n_width[e]));
    end
  endtask

  task automatic test_width_late_repeat();
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");

    // The first acknowledge is lost, so end 1 repeats its x2 request
    drop_ack[0] = 1;
    write_target(1, WIDTH_X2);
    start = cycle;
    while (n_sent_pmsg[1][PMSG_REQ1_X2] < 2) begin
      tick();
      if (cycle - start > 2 * WIDTH_TIMEOUT) fail("end 1 did not repeat REQ1_X2");
    end
    if (tx_width_set[0] != WIDTH_X2 || n_sent_pmsg[0][PMSG_ACK1_X2] != 1)
      fail("end 0 not at x2 when the repeat leaves");

    // End 0 asks for x4 with the repeat still in flight
    write_target(0, WIDTH_X4);
    wait_width(WIDTH_X4, 6 * WIDTH_TIMEOUT, "late repeat");
    check_lanes(WIDTH_X4);
    if (n_sent_pmsg[0][PMSG_ACK1_X2] != 2) fail("end 0 did not acknowledge the repeat again");
    if (n_req(0, WIDTH_X2) != 0 || n_ack(0, WIDTH_X4) != 0) fail("end 0 dropped its request");
    if (n_sent_pmsg[0][PMSG_REQ1_X4] == 0 || n_sent_pmsg[0][PMSG_REQ_X4] != 0)
      fail("end 0 did not keep REQ1_X4");
    if (n_sent_pmsg[1][PMSG_ACK1_X4] == 0) fail("end 1 did not answer ACK1_X4");
    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 3)
        fail($sformatf("end %0d width events %0d, expected x8, x2, x4", e, n_width[e]));
    end
  endtask

  // Acknowledges that do not match the outstanding request
  task automatic test_stale_ack();
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");

    write_target(0, WIDTH_X4);
    start = cycle;
    while (n_sent_pmsg[0][PMSG_REQ1_X4] == 0) begin
      tick();
      if (cycle - start > WIDTH_TIMEOUT) fail("no REQ1_X4 from end 0");
    end

    // Wrong tag, then wrong width, both ahead of the real acknowledge
    inject_code[0] = PMSG_ACK_X4;
    wait_cycles(2);
    inject_code[0] = PMSG_ACK1_X2;
    wait_cycles(2);
    if (inject_code[0] != PMSG_NONE) fail("stale acknowledge not delivered");
    while (tx_width_set[0] == WIDTH_X8) begin
      tick();
      if (cycle - start > 4 * WIDTH_TIMEOUT) fail("x4 never completes");
    end
    if (n_sent_pmsg[1][PMSG_ACK1_X4] == 0 || cycle < last_pmsg_at[1][PMSG_ACK1_X4] + CHANNEL_DELAY)
      fail("end 0 switched before ACK1_X4 arrived");
    if (tx_width_set[0] != WIDTH_X4) fail("end 0 switched to a width it did not request");
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "x4 after stale acknowledges");

    // An acknowledge with none outstanding, its tag and width those of the completed request
    inject_code[0] = PMSG_ACK1_X4;
    wait_cycles(2);
    inject_code[0] = PMSG_ACK_X2;
    wait_cycles(2 * WIDTH_TIMEOUT);
    if (tx_width_set[0] != WIDTH_X4 || status[0].width_busy)
      fail("acknowledge with none outstanding changed end 0");
    check_lanes(WIDTH_X4);
    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 2) fail($sformatf("end %0d width events %0d", e, n_width[e]));
    end
  endtask

  // The tag of a request ignored as wider is not taken for a repeat of an older one
  task automatic test_tag_after_ignore();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");

    fork
      write_target(0, WIDTH_X2);
      write_target(1, WIDTH_X4);
    join
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "crossing x2 and x4");
    if (n_sent_pmsg[1][PMSG_REQ1_X4] != 1 || n_ack(0, WIDTH_X4) != 0)
      fail("end 0 answered the wider request");

    // Tag 0 again from end 1, as in its link-up request
    write_target(1, WIDTH_X8);
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x8 after the ignored request");
    check_lanes(WIDTH_X8);
    if (n_sent_pmsg[1][PMSG_REQ_X8] != 2 || n_sent_pmsg[0][PMSG_ACK_X8] != 2)
      fail("REQ_X8 of end 1 not answered as a new request");
    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 3) fail($sformatf("end %0d width events %0d", e, n_width[e]));
    end
  endtask

  // A held write goes with the request that a narrower one beat
  task automatic test_held_discarded();
    int unsigned x8_before;
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");
    x8_before = n_req(0, WIDTH_X8);

    fork
      begin
        write_target(0, WIDTH_X4);
        start = cycle;
        while (n_req(0, WIDTH_X4) == 0) begin
          tick();
          if (cycle - start > WIDTH_TIMEOUT) fail("no x4 request from end 0");
        end
        write_target(0, WIDTH_X8);
      end
      write_target(1, WIDTH_X2);
    join
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "crossing x4 and x2 with x8 held");
    wait_cycles(3 * WIDTH_TIMEOUT);
    if (tx_width_cur[0] != WIDTH_X2 || tx_width_cur[1] != WIDTH_X2) fail("crossing did not settle");
    if (n_req(0, WIDTH_X8) != x8_before) fail("end 0 requested the discarded x8");
    if (n_ack(1, WIDTH_X4) != 0) fail("end 1 answered the wider request");
  endtask

  // ===========================================================================
  // Width request tags after a drop
  // ===========================================================================
  // A request dropped before it left leaves the tag of the last one sent
  task automatic test_tag_dropped_unsent();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");

    write_target(0, WIDTH_X2);
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x2 from end 0");
    check_lanes(WIDTH_X2);
    if (n_sent_pmsg[0][PMSG_REQ1_X2] != 1) fail("end 0 did not send REQ1_X2");

    ready_delay[0] = 400;
    write_target(0, WIDTH_X8);
    wait_cycles(20);
    write_target(1, WIDTH_X4);
    wait_width(WIDTH_X4, 1000, "x4 over the waiting x8");
    if (n_req(0, WIDTH_X8) != 1) fail("the dropped x8 request left");
    if (n_sent_pmsg[1][PMSG_REQ1_X4] == 0 || n_sent_pmsg[0][PMSG_ACK1_X4] == 0)
      fail("REQ1_X4 of end 1 not answered");

    ready_delay[0] = 10;
    wait_cycles(600);
    write_target(0, WIDTH_X8);
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x8 after the dropped request");
    check_lanes(WIDTH_X8);
    if (n_sent_pmsg[0][PMSG_REQ_X8] != 2 || n_sent_pmsg[0][PMSG_REQ1_X8] != 0)
      fail("end 0 did not send REQ_X8 with tag 0");
    if (n_sent_pmsg[1][PMSG_ACK_X8] != 2) fail("REQ_X8 of end 0 not answered");
    for (int e = 0; e < ENDS; e++) begin
      if (n_width[e] != 4) fail($sformatf("end %0d width events %0d", e, n_width[e]));
    end
  endtask

  // Narrowing crossings swept over the write time of end 0
  int unsigned n_drop_unsent;
  always @(posedge clk) begin
    if (g_end[0].u_mgr.u_width.drop_own && g_end[0].u_mgr.u_width.ini_state_q != 2'd3)
      n_drop_unsent++;
  end

  task automatic test_tag_sweep();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");
    for (int delta = 0; delta < 70; delta++) begin
      fork
        write_target(1, WIDTH_X2);
        begin
          wait_cycles(delta);
          write_target(0, WIDTH_X4);
        end
      join

      // A write that meets the answered x2 asks for x4 afterwards
      wait_cycles(6 * WIDTH_TIMEOUT);
      if (tx_width_cur[0] != tx_width_cur[1] || status[0].width_busy || status[1].width_busy
          || tx_width_cur[0] == WIDTH_X8)
        fail($sformatf("crossing at delta %0d did not settle", delta));
      write_target(0, WIDTH_X8);
      wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, $sformatf("x8 after the crossing, delta %0d", delta));
      check_lanes(WIDTH_X8);
    end
    if (n_drop_unsent == 0) fail("no request dropped before its wait state");
  endtask

  // A request lost on the wire and then dropped for a narrower one
  task automatic test_tag_lost_dropped();
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");
    write_target(0, WIDTH_X2);
    wait_width(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x2 from end 0");
    check_lanes(WIDTH_X2);

    drop_req[0] = 1;
    write_target(0, WIDTH_X8);
    wait_cycles(20);
    write_target(1, WIDTH_X4);
    wait_width(WIDTH_X4, 1000, "x4 over the lost x8");
    wait_cycles(600);
    write_target(0, WIDTH_X8);
    wait_width(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x8 after the lost request");
    check_lanes(WIDTH_X8);
  endtask

  // A late repeat acknowledged again after the peer's own request left
  task automatic test_tag_stale_reack();
    int unsigned start;
    int unsigned request_at;
    int unsigned ack_x4_at;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_width(WIDTH_X8, 100, "link-up at x8");

    // Repeats of end 0 leave faster than an acknowledge returns
    cfg[0].width_timeout = 16'd20;
    write_target(0, WIDTH_X4);
    start = cycle;
    while (n_sent_pmsg[0][PMSG_REQ1_X4] < 2) begin
      tick();
      if (cycle - start > WIDTH_TIMEOUT) fail("end 0 did not repeat REQ1_X4");
    end
    write_target(0, WIDTH_X8);

    // End 1 asks for x2 once end 0 sends its held x8
    while (n_req(0, WIDTH_X8) == 0) begin
      tick();
      if (cycle - start > 4 * WIDTH_TIMEOUT) fail("held x8 not requested");
    end
    write_target(1, WIDTH_X2);
    while (n_ack(0, WIDTH_X2) == 0) begin
      tick();
      if (cycle - start > 6 * WIDTH_TIMEOUT) fail("REQ1_X2 of end 1 not answered");
    end
    if (n_sent_pmsg[1][PMSG_ACK1_X4] < 2) fail("no repeated ACK1_X4 from end 1");

    // x4 again from end 0 while acknowledges of the late repeats are in flight
    write_target(0, WIDTH_X4);
    request_at = cycle;
    while (tx_width_set[0] != WIDTH_X4) begin
      tick();
      if (cycle - start > 12 * WIDTH_TIMEOUT) fail("x4 after the crossing not reached");
    end
    ack_x4_at = last_pmsg_at[1][PMSG_ACK_X4];
    if (last_pmsg_at[1][PMSG_ACK1_X4] > ack_x4_at) ack_x4_at = last_pmsg_at[1][PMSG_ACK1_X4];
    if (ack_x4_at < request_at + CHANNEL_DELAY)
      fail("end 0 switched to x4 on an acknowledge sent before its request arrived");
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "x4 after the stale acknowledge");
    check_lanes(WIDTH_X4);
  endtask

  // STATUS of end 0 read over APB, back to back from the read after a CTRL write. WIDTH_BUSY
  // must be set in every read until the written width is in force, and clear from then on.
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam int unsigned STATUS_WIDTH_BUSY = 26;

  task automatic poll_width_busy(width_e width, int unsigned limit, string what,
                                 bit check_after = 1'b1);
    logic        [31:0] value;
    int unsigned        start;
    int unsigned        busy_reads;
    start      = cycle;
    busy_reads = 0;
    forever begin
      apb_read(A_STATUS, value);
      if (!value[STATUS_WIDTH_BUSY]) break;
      busy_reads++;
      if (cycle - start > limit) fail($sformatf("%s: WIDTH_BUSY still set", what));
    end
    if (busy_reads == 0) fail($sformatf("%s: WIDTH_BUSY clear in the first read", what));
    if (value[5:4] != width || tx_width_cur[0] != width)
      fail($sformatf("%s: WIDTH_BUSY clear at x%0d", what, 2 << value[5:4]));
    for (int i = 0; i < 8 && check_after; i++) begin
      apb_read(A_STATUS, value);
      if (value[STATUS_WIDTH_BUSY] || value[5:4] != width)
        fail($sformatf("%s: STATUS %08h after the change", what, value));
    end
  endtask

  task automatic test_width_busy();
    logic        [31:0] value;
    int unsigned        start;
    int unsigned        flits_before;
    int unsigned        x8_before;
    int unsigned        x4_acks_before;
    int unsigned        x2_acks_before;

    // Written in the first cycle after reset, the width waits for link-up and its negotiation
    apb_write(A_CTRL, {30'd0, WIDTH_X4}, 4'h1);
    poll_width_busy(WIDTH_X4,
                    quiet_time[1] + 6 * INIT_PERIOD + 8 * CHANNEL_DELAY + 4 * WIDTH_TIMEOUT,
                    "x4 written before link-up", 1'b0);

    // The peer's request retargeted by the crossing at link-up is answered after the change
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "crossing at link-up");
    if (status[1].link_state != LINK_UP || tx_width_cur[1] != WIDTH_X4)
      fail("end 1 not up at x4 after the crossing at link-up");
    apb_write(A_CTRL, {30'd0, WIDTH_X8}, 4'h1);
    poll_width_busy(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x4 to x8 after link-up");
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(100);

    // Awake, reads from the cycle after the write and from the one after that
    apb_write(A_CTRL, {30'd0, WIDTH_X4}, 4'h1);
    poll_width_busy(WIDTH_X4, 4 * WIDTH_TIMEOUT, "x8 to x4");
    apb_write(A_CTRL, {30'd0, WIDTH_X8}, 4'h1);
    tick();
    poll_width_busy(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x4 to x8");
    apb_write(A_CTRL, {30'd0, WIDTH_X8}, 4'h1);
    apb_read(A_STATUS, value);
    if (value[STATUS_WIDTH_BUSY]) fail("WIDTH_BUSY set by a write of the width in force");

    // In standby the write waits for a wake, and shows all the while
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;
    start = cycle;
    while (!(in_standby[0] && in_standby[1])) begin
      tick();
      if (cycle - start > 4 * IDLE_COUNT + 400) fail("ends not in standby");
    end
    flits_before = n_flits[0] + n_flits[1];
    apb_write(A_CTRL, {30'd0, WIDTH_X2}, 4'h1);
    start = cycle;
    while (cycle - start < 3 * IDLE_COUNT) begin
      apb_read(A_STATUS, value);
      if (!value[STATUS_WIDTH_BUSY] || value[2:0] != LINK_STANDBY || value[5:4] != WIDTH_X8)
        fail($sformatf("STATUS %08h with a write of x2 held in standby", value));
    end
    if (n_flits[0] + n_flits[1] != flits_before) fail("flits sent after a width write in standby");
    apb_write(A_CTRL, 32'h0000_0300, 4'h2);
    poll_width_busy(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x8 to x2 after the wake");

    // A write held behind a request for x4 and discarded by the narrower x2 of the peer
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    apb_write(A_CTRL, {30'd0, WIDTH_X8}, 4'h1);
    poll_width_busy(WIDTH_X8, 4 * WIDTH_TIMEOUT, "x2 to x8");
    write_target(1, WIDTH_X8);
    x8_before      = n_req(0, WIDTH_X8);
    x4_acks_before = n_ack(1, WIDTH_X4);
    x2_acks_before = n_ack(0, WIDTH_X2);
    apb_write(A_CTRL, {30'd0, WIDTH_X4}, 4'h1);
    start = cycle;
    while (n_req(0, WIDTH_X4) == 0) begin
      tick();
      if (cycle - start > WIDTH_TIMEOUT) fail("no x4 request from end 0");
    end
    fork
      begin
        apb_write(A_CTRL, {30'd0, WIDTH_X8}, 4'h1);
        if (n_ack(0, WIDTH_X2) != x2_acks_before) fail("x8 written after end 0 answered x2");
        poll_width_busy(WIDTH_X2, 4 * WIDTH_TIMEOUT, "x8 discarded by x2");
      end
      write_target(1, WIDTH_X2);
    join
    start = cycle;
    while (cycle - start < 3 * WIDTH_TIMEOUT) begin
      apb_read(A_STATUS, value);
      if (value[STATUS_WIDTH_BUSY] || value[5:4] != WIDTH_X2)
        fail($sformatf("STATUS %08h after the discarded write", value));
    end
    apb_read(A_CTRL, value);
    if (value[1:0] != WIDTH_X8) fail("CTRL.TARGET_WIDTH changed by the discard");
    if (n_req(0, WIDTH_X8) != x8_before) fail("end 0 requested the discarded x8");
    if (n_ack(1, WIDTH_X4) != x4_acks_before) fail("end 1 answered the wider x4 request");
  endtask

  // Own retrain sends RETRAIN, the peer retrains without sending it
  task automatic check_retrain_sequence(int e, int unsigned limit);
    int unsigned start;
    start = cycle;
    while (status[e].link_state != LINK_RETRAIN) begin
      tick();
      if (cycle - start > limit) fail($sformatf("end %0d did not retrain", e));
    end
    while (!eidle_req[e]) begin
      tick();
      if (cycle - start > limit) fail($sformatf("end %0d no electrical idle", e));
    end
    if (!lane_tx_idle[e]) fail($sformatf("end %0d electrical idle with a flit in flight", e));
    while (!eidle_ack[e]) tick();
    tick();
    if (eidle_req[e]) fail($sformatf("end %0d holds the request after the acknowledge", e));
    while (eidle_ack[e]) begin
      tick();
      if (retrain_replay[e]) fail($sformatf("end %0d replay before the acknowledge drops", e));
    end
    start = cycle;
    while (status[e].link_state != LINK_UP) begin
      tick();
      if (cycle - start > 4) fail($sformatf("end %0d does not leave RETRAIN", e));
    end
  endtask

  task automatic test_retrain();
    int unsigned sent_before;
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(100);

    tick();
    retrain_req[0] <= 1'b1;
    tick();
    retrain_req[0] <= 1'b0;
    fork
      check_retrain_sequence(0, 200);
      check_retrain_sequence(1, 400);
    join
    wait_cycles(50);
    if (n_sent_pmsg[0][PMSG_RETRAIN] != 1 || n_sent_pmsg[1][PMSG_RETRAIN] != 0)
      fail("RETRAIN messages sent");
    if (n_retrain[0] != 1 || n_retrain[1] != 1) fail("retrain events");
    if (n_retrain_rep[0] != 1 || n_retrain_rep[1] != 1) fail("retrain replay pulses");

    // Credit wait, four requests, then a retrain
    tick();
    credit_stall[0] <= 1'b1;
    start = cycle;
    sent_before = n_sent_pmsg[0][PMSG_CREDIT_REQ];
    wait_cycles(2 * CREDIT_TIMEOUT + 20);
    if (n_sent_pmsg[0][PMSG_CREDIT_REQ] - sent_before != 2)
      fail("credit requests after two timeouts");
    credit_update[0] <= 1'b1;
    tick();
    credit_update[0] <= 1'b0;
    start = cycle;
    sent_before = n_sent_pmsg[0][PMSG_CREDIT_REQ];
    check_retrain_sequence(0, 6 * CREDIT_TIMEOUT);
    if (cycle - start < 5 * CREDIT_TIMEOUT) fail("credit retrain too early");
    if (n_sent_pmsg[0][PMSG_CREDIT_REQ] - sent_before != 4)
      fail("four credit requests before the retrain");
    credit_stall[0] <= 1'b0;
    wait_cycles(300);
    if (n_credit_req[0] != n_sent_pmsg[0][PMSG_CREDIT_REQ]) fail("credit request events");
    if (n_retrain[0] != 2 || n_retrain[1] != 2) fail("retrain events after the credit retrain");
  endtask

  task automatic test_standby();
    int unsigned flits_before;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(200);
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;

    // Both ends park, nothing crosses the link while they do
    wait_cycles(IDLE_COUNT + 300);
    for (int e = 0; e < ENDS; e++)
      if (status[e].link_state != LINK_STANDBY) fail($sformatf("end %0d not in standby", e));
    flits_before = n_flits[0] + n_flits[1];
    wait_cycles(10 * IDLE_COUNT);
    if (n_flits[0] + n_flits[1] != flits_before) fail("flits exchanged in standby");

    // Wake end 0 with a message, end 1 on receive activity
    first_flit_at[0] = 0;
    tick();
    axis_tvalid[0] <= 1'b1;
    traffic[0]     <= 1'b1;
    wait_cycles(2);
    axis_tvalid[0] <= 1'b0;
    while (first_flit_at[0] == 0) begin
      tick();
      if (cycle > standby_at[0] + 20 * IDLE_COUNT) fail("no flit after the wake");
    end
    if (first_flit_at[0] > wake_at[0] + EIDLE_DELAY + wake_delay[0] + 8)
      fail("first flit late after the wake");
    traffic[0] <= 1'b0;
    wait_cycles(3 * CHANNEL_DELAY);
    if (in_standby[1]) fail("end 1 did not wake on receive activity");

    // Both park again, the wake bit wakes end 1
    wait_cycles(IDLE_COUNT + 400);
    for (int e = 0; e < ENDS; e++)
      if (status[e].link_state != LINK_STANDBY) fail($sformatf("end %0d not parked again", e));
    pulse_wake(1);
    wait_cycles(EIDLE_DELAY + wake_delay[1] + 10);
    if (status[1].link_state != LINK_UP) fail("the wake bit did not wake end 1");

    // No standby with STANDBY_EN clear
    cfg[0].standby_en <= 1'b0;
    cfg[1].standby_en <= 1'b0;
    pulse_wake(0);
    wait_cycles(3 * IDLE_COUNT);
    traffic[0] <= 1'b1;
    wait_cycles(100);
    traffic[0] <= 1'b0;
    wait_cycles(5 * IDLE_COUNT);
    for (int e = 0; e < ENDS; e++)
      if (status[e].link_state == LINK_STANDBY) fail("standby with STANDBY_EN clear");
  endtask

  // Waits until end 0 has counted half its idle count, and returns the cycle the count started
  task automatic wait_half_idle(output int unsigned idle_start);
    int unsigned start;
    start = cycle;
    while (in_standby[0] || cycle - idle_since[0] < IDLE_COUNT / 2) begin
      tick();
      if (cycle - start > 20 * IDLE_COUNT) fail("end 0 never idle");
    end
    idle_start = idle_since[0];
  endtask

  // Only the wake bit, a message or receive activity wakes an end or restarts its idle count
  task automatic test_wake_bit();
    int unsigned idle_start;
    int unsigned wake_cycle;
    int unsigned flits_before;
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(200);
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;

    // A write of the width in force in mid-count leaves the count running
    wait_half_idle(idle_start);
    write_target(0, WIDTH_X8);
    while (!in_standby[0]) begin
      tick();
      if (cycle > idle_start + 2 * IDLE_COUNT) fail("end 0 not parked");
    end
    if (idle_since[0] != idle_start) fail("the idle condition of end 0 broke during its count");
    if (standby_at[0] > idle_start + IDLE_COUNT + 32)
      fail($sformatf(
           "a write of the width in force delayed standby by %0d cycles",
           standby_at[0] - idle_start - IDLE_COUNT
           ));

    // A new width written in standby waits for a wake and does not cause one
    wait_cycles(IDLE_COUNT + 100);
    for (int e = 0; e < ENDS; e++)
      if (status[e].link_state != LINK_STANDBY) fail($sformatf("end %0d not in standby", e));
    flits_before = n_flits[0] + n_flits[1];
    write_target(0, WIDTH_X4);
    wait_cycles(5 * IDLE_COUNT);
    if (status[0].link_state != LINK_STANDBY || !in_standby[0]) fail("a width write woke end 0");
    if (n_flits[0] + n_flits[1] != flits_before) fail("flits sent after a width write in standby");
    if (tx_width_set[0] != WIDTH_X8) fail("the width changed in standby");

    // The wake bit wakes end 0, then the held width is negotiated
    pulse_wake(0);
    start = cycle;
    while (status[0].link_state != LINK_UP) begin
      tick();
      if (cycle - start > EIDLE_DELAY + wake_delay[0] + 10) fail("the wake bit did not wake end 0");
    end
    wait_width(WIDTH_X4, 4 * WIDTH_TIMEOUT, "width held over standby");
    wait_cycles(3);
    if (n_width[0] != 2 || n_width[1] != 2)
      fail($sformatf("width events %0d and %0d after the held write", n_width[0], n_width[1]));

    // The wake bit in mid-count starts the count again and sends nothing
    wait_half_idle(idle_start);
    flits_before = n_flits[0] + n_flits[1];
    pulse_wake(0);
    wake_cycle = cycle;
    while (!in_standby[0]) begin
      tick();
      if (cycle > wake_cycle + 2 * IDLE_COUNT) fail("end 0 not parked after the wake bit");
    end
    if (standby_at[0] + 1 < wake_cycle + IDLE_COUNT)
      fail($sformatf("standby %0d cycles after the wake bit", standby_at[0] - wake_cycle));
    if (n_flits[0] + n_flits[1] != flits_before) fail("the wake bit in mid-count sent a flit");
  endtask

  // A message in each cycle around the idle expiry is sent, never parked
  task automatic test_standby_race();
    int unsigned start;
    bring_up();
    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    wait_cycles(200);
    traffic[0] <= 1'b0;
    traffic[1] <= 1'b0;
    for (int offset = 0; offset < 8; offset++) begin
      start = cycle;
      while (cycle + 4 != idle_since[0] + IDLE_COUNT + offset) begin
        tick();
        if (cycle - start > 20 * IDLE_COUNT) fail("end 0 never idle");
      end
      payload_at[0] = 0;
      axis_tvalid[0] <= 1'b1;
      traffic[0]     <= 1'b1;
      tick();
      axis_tvalid[0] <= 1'b0;
      start = cycle;
      while (payload_at[0] == 0) begin
        tick();
        if (cycle - start > 200)
          fail($sformatf("message %0d cycles from the idle expiry never sent", offset - 4));
      end
      traffic[0] <= 1'b0;
    end
  endtask

  // Init requests against the sent reports of init flits. Case A: the report of each init flit
  // of end 0 meets the next expiry of its init timer, with end 1 silent. Case B: end 1 reset
  // with the link up, the verdict on the peer's init flit (seen, not up) in the cycle of the
  // sent report of its own init flit, or a few cycles before that report.
  task automatic test_init_overlap();
    int unsigned sent_before;
    for (int lag = int'(INIT_PERIOD) - 3; lag <= int'(INIT_PERIOD) + 1; lag++) begin
      tick();
      rst_n[1] <= 1'b0;
      sent_lag[0] = lag;
      reset_end(0, 3);
      sent_before = n_init_sent[0];
      wait_cycles(quiet_time[0] + 6 * INIT_PERIOD);
      if (n_init_sent[0] - sent_before < 6)
        fail($sformatf("%0d init flits in six init periods with a report lag of %0d",
                       n_init_sent[0] - sent_before, lag));
      sent_lag[0] = 0;
      wait_cycles(2 * INIT_PERIOD);
      rst_n[1] <= 1'b1;
      bring_up();
    end
    if (n_meet_timer == 0) fail("no sent report met an expiry of the init timer");

    traffic[0] <= 1'b1;
    traffic[1] <= 1'b1;
    // The acknowledge delay of end 1 sets the phase of the peer's init flits against its own,
    // so that the peer's flit arrives just after end 1 starts one in INIT
    for (int trial = 0; trial < 8; trial++) begin
      wait_cycles(100);
      report_mode[1] = trial % 2 == 0 ? 1 : 2;
      report_k[1]    = 1 + trial / 2;
      wake_delay[1]  = 34 + 2 * trial;
      reset_end(1, 2);
      bring_up();
      report_mode[1] = 0;
      wake_delay[1]  = 20;
      if (n_link_up[0] != 6 + trial || n_link_up[1] != 6 + trial)
        fail($sformatf("link-up events %0d and %0d after reset %0d of end 1", n_link_up[0],
                       n_link_up[1], trial));
    end
    if (n_meet_answer == 0) fail("no answered verdict met a sent report");
    if (n_answer_between == 0) fail("no answered verdict between an init start and its report");
    $display("MEASURE %s report meets timer %0d, meets answer %0d, answer in flight %0d",
             test_name, n_meet_timer, n_meet_answer, n_answer_between);
  endtask

  // Reference timers: expiry after the limit in running cycles, 0 counted as 1
  task automatic test_timers();
    int unsigned run_count   [3];
    int unsigned limit       [3];
    logic        run         [3];
    logic        restart_in  [3];
    logic        expect_pulse[3];
    logic        pulse       [3];
    int unsigned take_at     [2];
    logic        take;
    int unsigned hold;
    int unsigned pulses;
    logic        new_limits;

    manual_take = 1'b1;
    pulses      = 0;
    take_at[0]  = 0;
    take_at[1]  = 0;
    for (int t = 0; t < 3; t++) begin
      run_count[t] = 0;
      limit[t]     = 1;
    end
    hold = 1;
    tick();

    for (int i = 1; i < 20000; i++) begin
      // New limits every 2000 cycles, with every timer stopped in that cycle
      new_limits = i % 2000 == 1;
      if (new_limits) begin
        limit[0] = i < 2000 ? 0 : $urandom_range(1, 24);
        limit[1] = i >= 2000 && i < 4000 ? 0 : $urandom_range(1, 24);
        limit[2] = i >= 4000 && i < 6000 ? 0 : $urandom_range(1, 24);
        hold     = i >= 6000 && i < 8000 ? 0 : $urandom_range(1, 30);
        cfg[0].replay_timeout <= timer_t'(limit[0]);
        cfg[0].ack_cycles     <= timer_t'(limit[1]);
        cfg[0].nak_timeout    <= timer_t'(limit[2]);
        cfg[0].hold           <= timer_t'(hold);
        for (int t = 0; t < 3; t++) if (limit[t] == 0) limit[t] = 1;
        if (hold == 0) hold = 1;
      end
      for (int t = 0; t < 3; t++) begin
        run[t]        = !new_limits && (i % 200 < 150) && $urandom_range(0, 40) != 0;
        restart_in[t] = t != 1 && $urandom_range(0, 60) == 0;
      end
      take = $urandom_range(0, 9) == 0;
      replay_run[0]     <= run[0];
      replay_restart[0] <= restart_in[0];
      report_pending[0] <= run[1];
      nak_run[0]        <= run[2];
      nak_restart[0]    <= restart_in[2];
      flit_taken[0]     <= take;
      tick();

      // Outputs now belong to cycle i + 1
      pulse[0] = replay_timeout[0];
      pulse[1] = ack_bound[0];
      pulse[2] = nak_timeout[0];
      for (int t = 0; t < 3; t++) begin
        expect_pulse[t] = 1'b0;
        if (!run[t] || restart_in[t]) begin
          run_count[t] = 0;
        end else begin
          run_count[t]++;
          if (run_count[t] == limit[t]) begin
            expect_pulse[t] = 1'b1;
            run_count[t]    = 0;
          end
        end
        if (pulse[t] !== expect_pulse[t])
          fail($sformatf(
               "timer %0d pulse %b, expected %b (limit %0d)", t, pulse[t], expect_pulse[t], limit[t]
               ));
        if (pulse[t]) pulses++;
      end

      // Coalescing hold against the two most recent takes
      if (take) begin
        take_at[1] = take_at[0];
        take_at[0] = i;
      end
      if (hold_recent[0][0] != (take_at[0] != 0 && i + 1 - take_at[0] <= hold))
        fail($sformatf(
             "hold_recent[0] %b, take %0d cycles ago, H %0d",
             hold_recent[0][0],
             i + 1 - take_at[0],
             hold
             ));
      if (hold_recent[0][1] != (take_at[1] != 0 && i + 1 - take_at[1] <= hold))
        fail($sformatf(
             "hold_recent[1] %b, take %0d cycles ago, H %0d",
             hold_recent[0][1],
             i + 1 - take_at[1],
             hold
             ));
    end
    if (pulses < 1000) fail($sformatf("only %0d timer expiries", pulses));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    test_name = "pwr";
    void'($value$plusargs("test=%s", test_name));
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    armed         = 1'b0;
    cycle         = 0;
    use_regs      = test_name == "pwr_width_busy";
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    random_units  = 1'b1;
    manual_take   = 1'b0;
    n_meet_timer     = 0;
    n_meet_answer    = 0;
    n_answer_between = 0;
    // Equal quiet times make both ends send and answer init flits in the same cycles
    quiet_time[0] = 16'd100;
    quiet_time[1] = $test$plusargs("symmetric") ? 16'd100 : 16'd300;
    for (int e = 0; e < ENDS; e++) begin
      rst_n[e]              = 1'b1;
      cfg[e]                = '0;
      cfg[e].target_width   = DEF_TARGET_WIDTH;
      cfg[e].standby_en     = 1'b1;
      cfg[e].hold           = DEF_HOLD;
      cfg[e].ack_cycles     = DEF_ACK_CYCLES;
      cfg[e].ack_flits      = DEF_ACK_FLITS;
      cfg[e].replay_timeout = DEF_REPLAY_TIMEOUT;
      cfg[e].nak_timeout    = DEF_NAK_TIMEOUT;
      cfg[e].idle_count     = IDLE_COUNT;
      cfg[e].init_period    = INIT_PERIOD;
      cfg[e].width_timeout  = WIDTH_TIMEOUT;
      cfg[e].credit_timeout = CREDIT_TIMEOUT;
      cfg[e].quiet          = quiet_time[e];
      ready_delay[e]        = 10;
      wake_delay[e]         = $test$plusargs("symmetric") ? 12 : 12 + 8 * e;
      traffic[e]            = 1'b0;
      drop_req[e]           = 0;
      drop_ack[e]           = 0;
      replay_run[e]         = 1'b0;
      replay_restart[e]     = 1'b0;
      report_pending[e]     = 1'b0;
      nak_run[e]            = 1'b0;
      nak_restart[e]        = 1'b0;
      credit_stall[e]       = 1'b0;
      credit_update[e]      = 1'b0;
      retrain_req[e]        = 1'b0;
      axis_tvalid[e]        = 1'b0;
      enc_en[e]             = 1'b0;
      lane_tx_valid[e]      = 1'b0;
      rx_hdr[e]             = '0;
      sent_hdr[e]           = '0;
      pmsg_rx[e]            = '0;
      pmsg_rx_code[e]       = '0;
      inject_code[e]        = PMSG_NONE;
      n_link_up[e]          = 0;
      n_restart[e]          = 0;
      n_retrain[e]          = 0;
      n_replay[e]           = 0;
      n_width[e]            = 0;
      n_credit_req[e]       = 0;
      n_retrain_rep[e]      = 0;
      n_init_up[e]          = 0;
      n_init_sent[e]        = 0;
      last_init_at[e]       = 0;
      sent_lag[e]           = 0;
      report_mode[e]        = 0;
      report_k[e]           = 0;
      n_flits[e]            = 0;
      first_flit_at[e]      = 0;
      payload_at[e]         = 0;
      wake_at[e]            = 0;
      standby_at[e]         = 0;
      released_at[e]        = 0;
      for (int code = 0; code < 16; code++) begin
        n_sent_pmsg[e][code]  = 0;
        last_pmsg_at[e][code] = 0;
      end
      model_reset(e);
    end

    // A falling reset edge after time 0, then both ends released together
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    armed    = 1'b1;
    wait_cycles(6);
    rst_n[0] <= 1'b1;
    rst_n[1] <= 1'b1;

    unique case (test_name)
      "pwr_bringup", "pwr_bringup_symmetric": test_bringup();
      "pwr_peer_reset":                       test_peer_reset();
      "pwr_width":                            test_width();
      "pwr_crossing":                         test_crossing();
      "pwr_timeout":                          test_timeout();
      "pwr_width_replaced":                   test_width_replaced();
      "pwr_width_late_repeat":                test_width_late_repeat();
      "pwr_stale_ack":                        test_stale_ack();
      "pwr_tag_after_ignore":                 test_tag_after_ignore();
      "pwr_held_discarded":                   test_held_discarded();
      "pwr_tag_dropped_unsent":               test_tag_dropped_unsent();
      "pwr_tag_sweep":                        test_tag_sweep();
      "pwr_tag_lost_dropped":                 test_tag_lost_dropped();
      "pwr_tag_stale_reack":                  test_tag_stale_reack();
      "pwr_retrain":                          test_retrain();
      "pwr_standby":                          test_standby();
      "pwr_standby_race":                     test_standby_race();
      "pwr_wake_bit":                         test_wake_bit();
      "pwr_width_busy":                       test_width_busy();
      "pwr_timers":                           test_timers();
      "pwr_init_overlap":                     test_init_overlap();
      default:                                fail("unknown test");
    endcase
    wait_cycles(20);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
