// =============================================================================
// pyl_pwr_mgr.sv : Power and width manager, link state machine
// =============================================================================

module pyl_pwr_mgr
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Received flits
    input logic rx_valid_i,
    input logic rx_good_i,
    input hdr_t rx_hdr_i,

    // Init flits
    output logic              init_req_o,
    output logic [PMSG_W-1:0] init_pmsg_o,
    input  logic              sent_valid_i,
    input  hdr_t              sent_hdr_i,

    // Power messages
    input  logic              pmsg_rx_valid_i,
    input  logic [PMSG_W-1:0] pmsg_rx_i,
    output logic              pmsg_valid_o,
    output logic [PMSG_W-1:0] pmsg_o,
    input  logic              pmsg_sent_i,
    output logic              report_force_o,

    // Link control
    output logic   link_up_o,
    output logic   restart_o,
    output logic   retrain_replay_o,
    output logic   tx_hold_o,
    output width_e tx_width_o,
    input  width_e tx_width_i,
    input  width_e rx_width_i,
    input  logic   lane_tx_idle_i,
    input  logic   enc_en_i,
    input  logic   lane_tx_valid_i,

    // PHY control
    output lane_mask_t phy_lane_en_o,
    input  lane_mask_t phy_lane_ready_i,
    output logic       phy_eidle_req_o,
    input  logic       phy_eidle_ack_i,

    // Timers
    input  logic       replay_timer_run_i,
    input  logic       replay_timer_restart_i,
    output logic       replay_timeout_o,
    input  logic       report_pending_i,
    output logic       ack_bound_o,
    input  logic       nak_timer_run_i,
    input  logic       nak_timer_restart_i,
    output logic       nak_timeout_o,
    input  logic       credit_stall_i,
    input  logic       credit_update_i,
    input  logic       retrain_req_i,
    input  logic       flit_taken_i,
    output logic [1:0] hold_recent_o,

    // Idle conditions and wake sources
    input logic packer_empty_i,
    input logic replay_empty_i,
    input logic rxbuf_empty_i,
    input logic unpacker_empty_i,
    input logic lctrl_idle_i,
    input logic axis_tvalid_i,
    input logic rx_activity_i,

    // Status and events
    output status_t status_o,
    output logic    retrain_o,
    output logic    peer_reset_o,
    output logic    width_change_o,
    output logic    replay_timeout_event_o,
    output logic    credit_req_o,
    output logic    link_up_event_o
);

  `include "pyl_assert.svh"

  localparam int unsigned CREDIT_REQS = 4;
  localparam int unsigned AGE_W = TIMER_W + 1;

  typedef enum logic [2:0] {
    PH_NONE,
    PH_MSG,
    PH_DRAIN,
    PH_EIDLE,
    PH_RELEASE
  } phase_e;

  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_RETRAIN,
    SRC_ACK,
    SRC_REQ,
    SRC_CREDIT
  } msg_src_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  link_state_e              state_q;
  link_state_e              state_d;
  phase_e                   phase_q;
  phase_e                   phase_d;
  logic                     entry_q;
  logic                     entry_d;
  logic                     seen_q;
  logic                     seen_d;
  logic                     init_req_q;
  logic                     init_req_d;
  logic                     init_wait_q;
  logic                     eidle_req_q;
  logic                     eidle_req_d;
  logic                     wake_q;
  logic                     wake_d;
  logic                     own_retrain_q;
  logic                     own_retrain_d;
  logic                     peer_retrain_q;
  logic                     peer_retrain_d;
  logic                     credit_pending_q;
  logic                     credit_pending_d;
  logic        [       2:0] credit_count_q;
  logic        [       2:0] credit_count_d;
  msg_src_e                 owner_q;
  msg_src_e                 owner_d;
  logic        [PMSG_W-1:0] pmsg_q;
  logic        [PMSG_W-1:0] pmsg_d;
  lane_mask_t               lane_en_q;
  lane_mask_t               lane_en_d;
  width_e                   tx_width_prev_q;
  width_e                   neg_width_prev_q;
  logic        [ AGE_W-1:0] age_q             [2];
  logic        [ AGE_W-1:0] age_d             [2];
  logic        [       1:0] hold_recent_q;
  logic                     tx_hold_q;
  status_t                  status_q;

  // Event pulses
  logic                     restart_q;
  logic                     restart_d;
  logic                     retrain_replay_q;
  logic                     retrain_replay_d;
  logic                     link_up_event_q;
  logic                     link_up_event_d;
  logic                     retrain_event_q;
  logic                     retrain_event_d;
  logic                     credit_req_q;
  logic                     credit_req_d;
  logic                     width_change_q;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                     link_up;
  logic                     rx_init;
  logic                     rx_seen;
  logic                     rx_up;
  logic                     rx_retrain;
  logic                     tx_quiet;
  logic                     wake_event;
  logic                     msg_done;
  logic                     credit_done;
  logic                     retrain_msg_valid;
  logic                     idle_cond;
  logic                     width_busy;
  logic                     start_allow;

  logic                     quiet_expire;
  logic                     init_expire;
  logic                     idle_expire;
  logic                     credit_expire;

  logic                     neg_busy;
  logic                     neg_req_valid;
  logic                     neg_ack_valid;
  logic        [PMSG_W-1:0] neg_req_code;
  logic        [PMSG_W-1:0] neg_ack_code;
  lane_mask_t               neg_lanes;
  width_e                   neg_tx_width;
  logic        [ AGE_W-1:0] hold_limit;

  // Fields read elsewhere
  logic                     unused_fields;
  assign unused_fields = ^{cfg_i.ack_flits, rx_hdr_i.slots, rx_hdr_i.first, rx_hdr_i.pmsg[3:2],
                           rx_hdr_i.credit, rx_hdr_i.nak, rx_hdr_i.ack, rx_hdr_i.seq};

  assign link_up = state_q == LINK_UP || state_q == LINK_RETRAIN || state_q == LINK_STANDBY
                || state_q == LINK_WAKE;

  assign rx_init = rx_valid_i && rx_good_i && rx_hdr_i.ftype == FLIT_INIT;
  assign rx_seen = rx_hdr_i.pmsg[INIT_SEEN_BIT];
  assign rx_up = rx_hdr_i.pmsg[INIT_UP_BIT];
  assign rx_retrain = pmsg_rx_valid_i && pmsg_rx_i == PMSG_RETRAIN;

  // Nothing started, nothing between the retry controller and the lanes
  assign tx_quiet = lane_tx_idle_i && !enc_en_i && !lane_tx_valid_i;

  // Other APB accesses clock the register unit only
  assign wake_event = axis_tvalid_i || rx_activity_i || cfg_i.wake;

  assign msg_done = pmsg_sent_i && owner_q != SRC_NONE;
  assign credit_done = pmsg_sent_i && owner_q == SRC_CREDIT;
  assign retrain_msg_valid = state_q == LINK_RETRAIN && phase_q == PH_MSG;

  assign width_busy = neg_busy || tx_width_i != neg_tx_width;
  assign start_allow = state_q == LINK_UP && !entry_q && !own_retrain_q && !peer_retrain_q;

  // Standby conditions of the idle count, a wake event restarts it
  assign idle_cond = state_q == LINK_UP && cfg_i.standby_en && packer_empty_i && !axis_tvalid_i
                  && replay_empty_i && rxbuf_empty_i && unpacker_empty_i && lctrl_idle_i
                  && !rx_activity_i && !width_busy && owner_q == SRC_NONE && !credit_pending_q
                  && !own_retrain_q && !peer_retrain_q && !init_wait_q && !cfg_i.wake;

  // ===========================================================================
  // Link timers
  // ===========================================================================
  pyl_pwr_mgr_timer u_quiet_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (state_q == LINK_QUIET),
      .restart_i(1'b0),
      .limit_i  (cfg_i.quiet),
      .expire_o (quiet_expire)
  );

  pyl_pwr_mgr_timer u_init_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (state_q == LINK_QUIET || state_q == LINK_INIT),
      .restart_i(1'b0),
      .limit_i  (cfg_i.init_period),
      .expire_o (init_expire)
  );

  pyl_pwr_mgr_timer u_idle_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (idle_cond && !entry_q),
      .restart_i(1'b0),
      .limit_i  (cfg_i.idle_count),
      .expire_o (idle_expire)
  );

  pyl_pwr_mgr_timer u_credit_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (link_up && credit_stall_i),
      .restart_i(credit_update_i),
      .limit_i  (cfg_i.credit_timeout),
      .expire_o (credit_expire)
  );

  // ===========================================================================
  // Timers of the gated units
  // ===========================================================================
  pyl_pwr_mgr_timer u_replay_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (replay_timer_run_i),
      .restart_i(replay_timer_restart_i),
      .limit_i  (cfg_i.replay_timeout),
      .expire_o (replay_timeout_o)
  );

  pyl_pwr_mgr_timer u_ack_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (report_pending_i),
      .restart_i(1'b0),
      .limit_i  (cfg_i.ack_cycles),
      .expire_o (ack_bound_o)
  );

  pyl_pwr_mgr_timer u_nak_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (nak_timer_run_i),
      .restart_i(nak_timer_restart_i),
      .limit_i  (cfg_i.nak_timeout),
      .expire_o (nak_timeout_o)
  );

  assign replay_timeout_event_o = replay_timeout_o;

  // ===========================================================================
  // Width negotiation
  // ===========================================================================
  pyl_pwr_mgr_width u_width (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_up_i        (link_up),
      .link_up_event_i  (link_up_event_q),
      .start_allow_i    (start_allow),
      .target_width_i   (cfg_i.target_width),
      .target_width_wr_i(cfg_i.target_width_wr),
      .timeout_i        (cfg_i.width_timeout),
      .lane_ready_i     (phy_lane_ready_i),
      .pmsg_rx_valid_i  (pmsg_rx_valid_i),
      .pmsg_rx_i        (pmsg_rx_i),
      .sent_valid_i     (sent_valid_i),
      .sent_hdr_i       (sent_hdr_i),
      .req_valid_o      (neg_req_valid),
      .req_code_o       (neg_req_code),
      .ack_valid_o      (neg_ack_valid),
      .ack_code_o       (neg_ack_code),
      .msg_done_i       (msg_done),
      .msg_code_i       (pmsg_q),
      .tx_width_o       (neg_tx_width),
      .lanes_o          (neg_lanes),
      .busy_o           (neg_busy)
  );

  // ===========================================================================
  // Link state machine
  // ===========================================================================
  always_comb begin
    state_d          = state_q;
    phase_d          = phase_q;
    entry_d          = entry_q;
    seen_d           = seen_q;
    init_req_d       = 1'b0;
    eidle_req_d      = eidle_req_q;
    wake_d           = wake_q;
    own_retrain_d    = own_retrain_q;
    peer_retrain_d   = peer_retrain_q;
    credit_pending_d = credit_pending_q;
    credit_count_d   = credit_count_q;
    restart_d        = 1'b0;
    retrain_replay_d = 1'b0;
    link_up_event_d  = 1'b0;
    retrain_event_d  = 1'b0;
    credit_req_d     = 1'b0;

    // Init flits, a request pulse per cause, each kept by the retry controller until one starts
    if (init_expire && !link_up) init_req_d = 1'b1;

    // Retrain requests, the controller's request is still up in the replay pulse cycle
    if (link_up && state_q != LINK_RETRAIN) begin
      if (retrain_req_i && !retrain_replay_q) own_retrain_d = 1'b1;
      if (rx_retrain) peer_retrain_d = 1'b1;
    end

    // Credit requests
    if (credit_done) begin
      credit_pending_d = 1'b0;
      credit_req_d     = 1'b1;
      if (credit_count_q != 3'(CREDIT_REQS)) credit_count_d = credit_count_q + 1'b1;
    end
    if (credit_update_i) begin
      credit_count_d = '0;
      if (owner_q != SRC_CREDIT) credit_pending_d = 1'b0;
    end else if (credit_expire) begin
      if (credit_count_q == 3'(CREDIT_REQS)) begin
        credit_count_d = '0;
        if (state_q != LINK_RETRAIN) own_retrain_d = 1'b1;
      end else begin
        credit_pending_d = 1'b1;
      end
    end

    unique case (state_q)
      // A reset shorter than the PHY's acknowledge leaves the request of the
      // reset unanswered, and dropping it then would break the four-phase
      // handshake. The request is released once acknowledged.
      LINK_QUIET: begin
        if (phy_eidle_ack_i) eidle_req_d = 1'b0;
        if (quiet_expire && !eidle_req_q) state_d = LINK_INIT;
      end

      LINK_INIT: begin
        if (rx_init) begin
          seen_d = 1'b1;
          if (rx_seen) begin
            state_d         = LINK_UP;
            link_up_event_d = 1'b1;
            init_req_d      = !rx_up;
          end
        end
      end

      LINK_UP: begin
        if (entry_q) begin
          if (!idle_cond) begin
            entry_d = 1'b0;
          end else if (tx_quiet) begin
            entry_d     = 1'b0;
            state_d     = LINK_STANDBY;
            eidle_req_d = 1'b1;
          end
        end else if (own_retrain_q || peer_retrain_q) begin
          state_d         = LINK_RETRAIN;
          phase_d         = own_retrain_q ? PH_MSG : PH_DRAIN;
          own_retrain_d   = 1'b0;
          peer_retrain_d  = 1'b0;
          retrain_event_d = 1'b1;
        end else if (idle_expire && idle_cond) begin
          entry_d = 1'b1;
        end
      end

      LINK_RETRAIN: begin
        own_retrain_d  = 1'b0;
        peer_retrain_d = 1'b0;
        unique case (phase_q)
          PH_MSG:  if (msg_done && owner_q == SRC_RETRAIN) phase_d = PH_DRAIN;
          PH_DRAIN: begin
            if (tx_quiet) begin
              phase_d     = PH_EIDLE;
              eidle_req_d = 1'b1;
            end
          end
          PH_EIDLE: begin
            if (phy_eidle_ack_i) begin
              phase_d     = PH_RELEASE;
              eidle_req_d = 1'b0;
            end
          end
          PH_RELEASE: begin
            if (!phy_eidle_ack_i) begin
              phase_d          = PH_NONE;
              state_d          = LINK_UP;
              retrain_replay_d = 1'b1;
            end
          end
          default: phase_d = PH_NONE;
        endcase
      end

      // The request is released only once acknowledged, to keep the handshake four-phase
      LINK_STANDBY: begin
        if (wake_event) wake_d = 1'b1;
        if ((wake_q || wake_event) && phy_eidle_ack_i) begin
          state_d     = LINK_WAKE;
          eidle_req_d = 1'b0;
          wake_d      = 1'b0;
        end
      end

      LINK_WAKE: begin
        if (!phy_eidle_ack_i) state_d = LINK_UP;
      end

      default: state_d = LINK_QUIET;
    endcase

    // Answer an init flit that has seen set and up clear
    if (link_up && rx_init && rx_seen && !rx_up) init_req_d = 1'b1;

    // Init flit without seen while up, the peer was reset
    if (link_up && rx_init && !rx_seen) begin
      state_d          = LINK_INIT;
      phase_d          = PH_NONE;
      entry_d          = 1'b0;
      seen_d           = 1'b1;
      init_req_d       = 1'b1;
      eidle_req_d      = 1'b0;
      wake_d           = 1'b0;
      own_retrain_d    = 1'b0;
      peer_retrain_d   = 1'b0;
      restart_d        = 1'b1;
      retrain_replay_d = 1'b0;
    end

    if (!link_up || restart_d) begin
      credit_pending_d = 1'b0;
      credit_count_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= LINK_QUIET;
      phase_q          <= PH_NONE;
      entry_q          <= 1'b0;
      seen_q           <= 1'b0;
      init_req_q       <= 1'b1;
      eidle_req_q      <= 1'b1;
      wake_q           <= 1'b0;
      own_retrain_q    <= 1'b0;
      peer_retrain_q   <= 1'b0;
      credit_pending_q <= 1'b0;
      credit_count_q   <= '0;
      restart_q        <= 1'b0;
      retrain_replay_q <= 1'b0;
      link_up_event_q  <= 1'b0;
      retrain_event_q  <= 1'b0;
      credit_req_q     <= 1'b0;
    end else begin
      state_q          <= state_d;
      phase_q          <= phase_d;
      entry_q          <= entry_d;
      seen_q           <= seen_d;
      init_req_q       <= init_req_d;
      eidle_req_q      <= eidle_req_d;
      wake_q           <= wake_d;
      own_retrain_q    <= own_retrain_d;
      peer_retrain_q   <= peer_retrain_d;
      credit_pending_q <= credit_pending_d;
      credit_count_q   <= credit_count_d;
      restart_q        <= restart_d;
      retrain_replay_q <= retrain_replay_d;
      link_up_event_q  <= link_up_event_d;
      retrain_event_q  <= retrain_event_d;
      credit_req_q     <= credit_req_d;
    end
  end

  // ===========================================================================
  // Power message arbiter
  // ===========================================================================
  always_comb begin
    owner_d = owner_q;
    pmsg_d  = pmsg_q;
    if (owner_q == SRC_NONE) begin
      if (retrain_msg_valid) begin
        owner_d = SRC_RETRAIN;
        pmsg_d  = PMSG_RETRAIN;
      end else if (neg_ack_valid) begin
        owner_d = SRC_ACK;
        pmsg_d  = neg_ack_code;
      end else if (neg_req_valid) begin
        owner_d = SRC_REQ;
        pmsg_d  = neg_req_code;
      end else if (credit_pending_q) begin
        owner_d = SRC_CREDIT;
        pmsg_d  = PMSG_CREDIT_REQ;
      end
    end else if (pmsg_sent_i) begin
      owner_d = SRC_NONE;
    end
    if (!link_up || restart_d) owner_d = SRC_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= SRC_NONE;
      pmsg_q  <= PMSG_NONE;
    end else begin
      owner_q <= owner_d;
      pmsg_q  <= pmsg_d;
    end
  end

  // ===========================================================================
  // Lanes, width events, coalescing hold
  // ===========================================================================
  always_comb begin
    lane_en_d = width_lanes(WIDTH_X2) | width_lanes(tx_width_i) | width_lanes(neg_tx_width) |
        neg_lanes;
    if (link_up) lane_en_d |= width_lanes(rx_width_i);
  end

  assign hold_limit = (cfg_i.hold == '0) ? AGE_W'(1) : AGE_W'(cfg_i.hold);

  // Ages of the two most recent flits taken, saturating past the longest hold
  always_comb begin
    for (int flit = 0; flit < 2; flit++) begin
      age_d[flit] = age_q[flit][AGE_W-1] ? age_q[flit] : age_q[flit] + 1'b1;
    end
    if (flit_taken_i) begin
      age_d[0] = AGE_W'(1);
      age_d[1] = age_q[0][AGE_W-1] ? age_q[0] : age_q[0] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_en_q        <= width_lanes(WIDTH_X2);
      tx_width_prev_q  <= WIDTH_X2;
      neg_width_prev_q <= WIDTH_X2;
      width_change_q   <= 1'b0;
      age_q[0]         <= {1'b1, {TIMER_W{1'b0}}};
      age_q[1]         <= {1'b1, {TIMER_W{1'b0}}};
      hold_recent_q    <= '0;
    end else begin
      lane_en_q        <= lane_en_d;
      tx_width_prev_q  <= tx_width_i;
      neg_width_prev_q <= neg_tx_width;
      width_change_q   <= link_up && tx_width_i != tx_width_prev_q;
      age_q[0]         <= age_d[0];
      age_q[1]         <= age_d[1];
      hold_recent_q[0] <= age_d[0] <= hold_limit;
      hold_recent_q[1] <= age_d[1] <= hold_limit;
    end
  end

  // ===========================================================================
  // Link up, transmit hold and status
  // ===========================================================================
  logic link_up_q;
  logic link_up_d;

  // Loaded from the next state, so the flop equals the decode of the state register in every
  // cycle and the top-level port comes straight from a register
  assign link_up_d = state_d == LINK_UP || state_d == LINK_RETRAIN || state_d == LINK_STANDBY
                  || state_d == LINK_WAKE;

  // The hold takes the acknowledge one cycle late, which only delays the first flit after a
  // wake. STATUS is a snapshot one cycle old.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
      tx_hold_q <= 1'b1;
      status_q <= '{
          link_state: LINK_QUIET,
          tx_width: WIDTH_X2,
          rx_width: WIDTH_X2,
          lane_en: width_lanes(WIDTH_X2),
          lane_ready: '0,
          eidle_req: 1'b1,
          eidle_ack: 1'b0,
          width_busy: 1'b0,
          replay_empty: 1'b1,
          rxbuf_empty: 1'b1
      };
    end else begin
      link_up_q <= link_up_d;
      tx_hold_q <= entry_d || (state_d == LINK_RETRAIN && phase_d != PH_MSG) || eidle_req_d
                || phy_eidle_ack_i;
      status_q <= '{
          link_state: state_q,
          tx_width: tx_width_i,
          rx_width: rx_width_i,
          lane_en: lane_en_q,
          lane_ready: phy_lane_ready_i,
          eidle_req: eidle_req_q,
          eidle_ack: phy_eidle_ack_i,
          width_busy: width_busy,
          replay_empty: replay_empty_i,
          rxbuf_empty: rxbuf_empty_i
      };
    end
  end

  // An init request waiting for its flit blocks the idle condition. The retry controller starts
  // a waiting init flit at a quiet transmitter with no hold or restart, and drops one of the
  // link down at a link-up that brings no request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wait_q <= 1'b1;
    end else begin
      init_wait_q <= init_req_d || (init_wait_q && !link_up_event_d
                                    && !(tx_quiet && !tx_hold_q && !restart_q));
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign init_req_o = init_req_q;
  always_comb begin
    init_pmsg_o                = '0;
    init_pmsg_o[INIT_SEEN_BIT] = seen_q;
    init_pmsg_o[INIT_UP_BIT]   = link_up;
  end

  assign pmsg_valid_o = owner_q != SRC_NONE;
  assign pmsg_o = pmsg_q;

  // A control flit after each switch puts the new width on the lanes of an idle link
  assign report_force_o = link_up && neg_tx_width != neg_width_prev_q;

  assign link_up_o = link_up_q;
  assign restart_o = restart_q;
  assign retrain_replay_o = retrain_replay_q;
  assign tx_width_o = neg_tx_width;
  assign tx_hold_o = tx_hold_q;

  assign phy_lane_en_o = lane_en_q;
  assign phy_eidle_req_o = eidle_req_q;

  assign hold_recent_o = hold_recent_q;

  assign status_o = status_q;

  assign retrain_o = retrain_event_q;
  assign peer_reset_o = restart_q;
  assign width_change_o = width_change_q;
  assign credit_req_o = credit_req_q;
  assign link_up_event_o = link_up_event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_KNOWN(a_state_known, state_q)
  `PYL_ASSERT_KNOWN(a_outputs_known, {init_req_o, pmsg_valid_o, link_up_o, tx_hold_o, lane_en_q,
                                      eidle_req_q, restart_q, retrain_replay_q, hold_recent_o})
  `PYL_ASSERT(a_link_up_state,
              link_up_o == (state_q inside {LINK_UP, LINK_RETRAIN, LINK_STANDBY, LINK_WAKE}))
  `PYL_ASSERT(a_lanes_awake, phy_lane_en_o[1:0] == 2'b11)
  `PYL_ASSERT(a_tx_lanes_enabled, (width_lanes(tx_width_i) & ~phy_lane_en_o) == '0)
  `PYL_ASSERT(a_pmsg_hold, pmsg_valid_o && !pmsg_sent_i |=> (pmsg_valid_o && $stable(pmsg_o)
                           ) || !link_up_o)
  `PYL_ASSERT(a_pmsg_sent_valid, pmsg_sent_i |-> pmsg_valid_o)
  `PYL_ASSERT(a_restart_pulse, restart_q |=> !restart_q)
  `PYL_ASSERT(a_link_up_pulse, link_up_event_q |-> link_up_o && $past(state_q) == LINK_INIT)
  `PYL_ASSERT(a_eidle_four_phase, $rose(eidle_req_q) |-> !phy_eidle_ack_i)
  `PYL_ASSERT(a_standby_held, state_q == LINK_STANDBY |-> tx_hold_o && eidle_req_q)
  `PYL_ASSERT(a_hold_in_eidle, phy_eidle_req_o || phy_eidle_ack_i |-> tx_hold_o)
  `PYL_ASSERT(a_wake_bit_taken,
              state_q == LINK_STANDBY && cfg_i.wake |=> wake_q || state_q != LINK_STANDBY)
  `PYL_ASSERT(a_wake_cancels_entry,
              state_q == LINK_UP && (entry_q || idle_expire) && wake_event |=> !entry_q && state_q != LINK_STANDBY)
  `PYL_ASSERT(a_replay_after_eidle, retrain_replay_q |-> $past(state_q) == LINK_RETRAIN)
  `PYL_ASSERT(a_init_wait, init_req_o |-> init_wait_q)
  `PYL_ASSERT(a_init_answer_up, init_req_o && link_up_o |-> $past(rx_init && rx_seen && !rx_up))
  `PYL_COVER(c_standby, state_q == LINK_STANDBY)
  `PYL_COVER(c_wake, state_q == LINK_WAKE)
  `PYL_COVER(c_wake_bit, state_q == LINK_STANDBY && cfg_i.wake)
  `PYL_COVER(c_width_write_parked, state_q == LINK_STANDBY && cfg_i.target_width_wr)
  `PYL_COVER(c_retrain_own, state_q == LINK_RETRAIN && phase_q == PH_MSG)
  `PYL_COVER(c_restart, restart_q)
  `PYL_COVER(c_credit_retrain, credit_expire && credit_count_q == 3'(CREDIT_REQS))

endmodule
