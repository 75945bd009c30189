// =============================================================================
// pyl_fv_tl_rx_session.sv : Proof harness of the receiver session unit
// =============================================================================

module pyl_fv_tl_rx_session
  import pyl_tl_pkg::*;
(
    input logic                  clk_i,
    input logic                  link_up_i,
    input logic                  enable_i,
    input logic                  init_valid_i,
    input init_hdr_t             init_hdr_i,
    input logic                  credit_valid_i,
    input credit_hdr_t           credit_hdr_i,
    input logic                  queues_empty_i,
    input logic                  mgr_idle_i,
    input logic [ CAP_HDR_W-1:0] p_free_hdr_i,
    input logic [CAP_DATA_W-1:0] p_free_data_i,
    input logic [ CAP_HDR_W-1:0] np_free_hdr_i,
    input logic [CAP_DATA_W-1:0] np_free_data_i,
    input logic [  CREDIT_W-1:0] p_freed_hdr_i,
    input logic [  CREDIT_W-1:0] p_freed_data_i,
    input logic [  CREDIT_W-1:0] np_freed_hdr_i,
    input logic [  CREDIT_W-1:0] np_freed_data_i,
    input logic                  init_sent_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Cycles from an init that asks for an answer to the answer's request, not
  // counting those in which an init of this end waits for the transmitter
  localparam int unsigned ANSWER_BOUND = 1;

  // Fewest cycles between two inits of the peer
  localparam int unsigned INIT_GAP = 4;

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  // Cycles from a cause to the session end it brings
  localparam int unsigned END_BOUND = 2;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_nq = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  assign rst_ni = rst_nq;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic        session_up;
  logic        receive_up;
  logic        session_end;
  logic        session_start;
  logic        init_send;
  logic        init_reply;
  credit_cap_t init_cap;
  logic        peer_cap_valid;
  credit_cap_t peer_cap;
  logic [CAP_HDR_W-1:0] peer_held;
  logic        peer_freed_valid;
  credit_cnt_t peer_freed;
  logic        own_freed_valid;
  credit_cnt_t own_freed;
  logic        init_sent_flag;
  logic        init_received;
  logic        draining;
  logic        busy;
  logic        unused_outputs;

  pyl_tl_rx_session u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up_i),
      .enable_i          (enable_i),
      .init_valid_i      (init_valid_i),
      .init_hdr_i        (init_hdr_i),
      .credit_valid_i    (credit_valid_i),
      .credit_hdr_i      (credit_hdr_i),
      .queues_empty_i    (queues_empty_i),
      .mgr_idle_i        (mgr_idle_i),
      .p_free_hdr_i      (p_free_hdr_i),
      .p_free_data_i     (p_free_data_i),
      .np_free_hdr_i     (np_free_hdr_i),
      .np_free_data_i    (np_free_data_i),
      .p_freed_hdr_i     (p_freed_hdr_i),
      .p_freed_data_i    (p_freed_data_i),
      .np_freed_hdr_i    (np_freed_hdr_i),
      .np_freed_data_i   (np_freed_data_i),
      .session_up_o      (session_up),
      .receive_up_o      (receive_up),
      .session_end_o     (session_end),
      .session_start_o   (session_start),
      .init_send_o       (init_send),
      .init_reply_o      (init_reply),
      .init_cap_o        (init_cap),
      .init_sent_i       (init_sent_i),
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
      .busy_o            (busy)
  );

  assign unused_outputs = ^{receive_up, peer_cap, peer_freed, own_freed_valid, own_freed,
                            draining, busy};

  // ===========================================================================
  // Harness state
  // ===========================================================================
  logic                 link_q;
  logic                 enable_q;
  logic                 up_q;
  logic                 sent_flag_q;
  logic                 init_pending_q;
  logic                 init_reply_q;
  logic [2:0]           gap_q;
  credit_cap_t          init_cap_q;
  logic                 answer_owed_q;
  logic                 answer_allowed_q;
  logic                 peer_open_q;
  logic [2:0]           answer_age_q;
  logic                 restart_q;
  logic [END_BOUND-1:0] cause_q;
  logic                 peer_init_q;
  logic                 opened_q;
  logic                 old_open_q;
  logic                 granted_q;
  logic [QUIET_W-1:0]   quiet_q;
  logic                 open_init;
  logic                 own_pending;
  logic                 cause;

  // An init that opens an attempt, taken by the unit
  assign open_init = init_valid_i & ~init_hdr_i.reply;

  // An init of this end that is not yet on the stream reaches the peer after
  // the peer's opening init, so it serves as the answer
  assign own_pending = init_send | init_pending_q;

  // Reasons for a session end: link or enable fall, or a peer restart
  assign cause = (link_q & ~link_up_i) | (enable_q & ~enable_i) | open_init;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q         <= 1'b0;
      enable_q       <= 1'b0;
      up_q           <= 1'b0;
      sent_flag_q    <= 1'b0;
      init_pending_q <= 1'b0;
      init_reply_q   <= 1'b0;
      gap_q          <= '1;
      init_cap_q     <= '0;
      answer_owed_q  <= 1'b0;
      answer_allowed_q <= 1'b0;
      peer_open_q    <= 1'b0;
      answer_age_q   <= '0;
      restart_q      <= 1'b0;
      cause_q        <= '0;
      peer_init_q    <= 1'b0;
      opened_q       <= 1'b0;
      old_open_q     <= 1'b0;
      granted_q      <= 1'b0;
      quiet_q        <= '0;
    end else begin
      if (enable_i && !enable_q) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      link_q      <= link_up_i;
      enable_q    <= enable_i;
      up_q        <= session_up;
      sent_flag_q <= init_sent_flag;
      cause_q     <= {cause_q[END_BOUND-2:0], cause};
      restart_q   <= open_init & session_up;

      // Init requested and not yet on the stream
      if (init_send) begin
        init_pending_q <= 1'b1;
        init_reply_q   <= init_reply;
        init_cap_q     <= init_cap;
      end else if (init_sent_i) begin
        init_pending_q <= 1'b0;
      end
      if (init_valid_i) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end

      // An opening init taken by the unit is owed an answer until one is asked for
      if (init_send && init_reply) begin
        answer_owed_q <= 1'b0;
      end else if (peer_cap_valid && peer_init_q) begin
        answer_owed_q <= 1'b1;
      end
      if (init_send && init_reply) begin
        answer_allowed_q <= 1'b0;
      end else if (peer_cap_valid && peer_open_q) begin
        answer_allowed_q <= 1'b1;
      end

      // An edge of the enable starts over, so no init taken before it is owed
      if (!link_up_i || !enable_i || !enable_q) begin
        answer_owed_q    <= 1'b0;
        answer_allowed_q <= 1'b0;
      end
      peer_init_q <= open_init & enable_i & ~own_pending;
      peer_open_q <= open_init & enable_i;

      // Peer grants held from its init to the session end
      if (peer_cap_valid) begin
        granted_q <= 1'b1;
      end else if (session_end) begin
        granted_q <= 1'b0;
      end

      // This end's opening init is on the stream, so the peer may answer it
      if (!link_up_i || !enable_i) begin
        opened_q <= 1'b0;
      end else if (init_sent_i && !init_reply_q) begin
        opened_q <= 1'b1;
      end

      // An opening init sent before the enable was cleared may be answered
      // until the quiet time after the enable is set again is over
      if (!link_up_i) begin
        old_open_q <= 1'b0;
      end else if (!enable_i && (opened_q || (init_sent_i && !init_reply_q))) begin
        old_open_q <= 1'b1;
      end else if (enable_q && (quiet_q == QUIET_W'(QUIET_CYCLES))) begin
        old_open_q <= 1'b0;
      end

      if (!answer_owed_q || init_send) begin
        answer_age_q <= '0;
      end else if ((answer_age_q != '1) && !init_pending_q) begin
        answer_age_q <= answer_age_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Transport delivers only while up, one control message a cycle
      assume (!(init_valid_i || credit_valid_i) || link_up_i);
      assume (!(init_valid_i && credit_valid_i));
      assume (!init_valid_i || (gap_q >= 3'(INIT_GAP - 1)));
      assume (!init_valid_i || ((init_hdr_i.mtype == MSG_INIT) && (init_hdr_i.len == '0)));

      // Peer answers only an opening init of this end, sent while the link was up
      assume (!(init_valid_i && init_hdr_i.reply) || opened_q || old_open_q);
      assume (!credit_valid_i || ((credit_hdr_i.mtype == MSG_CREDIT) && (credit_hdr_i.len == '0)));

      // Transmitter reports each init it was asked for, once
      assume (!init_sent_i || init_pending_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Up only with both flags, the link and the enable
      ap_up_flags : assert (!session_up || (init_sent_flag && init_received));
      ap_up_link : assert (!session_up || (link_q && enable_q));
      ap_start_flags : assert (!session_start || (init_sent_flag && init_received));
      ap_up_rise : assert (!(session_up && !up_q) || session_start);
      ap_down_end : assert (!(up_q && !session_up) || session_end);
      ap_flags_link : assert (link_q || !(init_sent_flag || init_received || session_up));

      // Init requests and their reply bit
      ap_init_down : assert (!init_send || !session_up);
      ap_init_link : assert (!init_send || (link_q && enable_q));
      ap_open_reply : assert (!(init_send && !sent_flag_q) || (init_reply == init_received));
      ap_reply_owed : assert (!(init_send && sent_flag_q) || (init_reply && answer_allowed_q));
      ap_answer_bound : assert (answer_age_q <= 3'(ANSWER_BOUND));
      ap_grants_repeat :
      assert (!(init_send && sent_flag_q && init_sent_flag) || (init_cap == init_cap_q));

      // Session ends for a reason, and a peer restart ends it
      ap_end_cause : assert (!session_end || (cause_q != '0));
      ap_end_down : assert (!session_end || !session_up);
      ap_restart_end : assert (!restart_q || session_end || !session_up);

      // Peer credits reach the transmitter only in their place
      ap_cap_down : assert (!peer_cap_valid || !up_q || session_end);
      ap_freed_up : assert (!peer_freed_valid || session_up || session_end);
      ap_up_granted : assert (!session_up || granted_q || peer_cap_valid);
      ap_cap_enabled : assert (!peer_cap_valid || enable_q);

      // Quiet after reset and after the enable is set, nothing sent and no
      // init taken
      ap_quiet : assert ((quiet_q == QUIET_W'(QUIET_CYCLES))
                         || !(init_send || init_received || peer_cap_valid));

      // Reached cases
      cp_up : cover (session_up);
      cp_restart : cover (restart_q && session_end);
      cp_answer : cover (init_send && init_reply && init_sent_flag);
      cp_up_again : cover (session_start && (cause_q != '0));
    end
  end

endmodule
