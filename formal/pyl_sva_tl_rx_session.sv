// =============================================================================
// pyl_sva_tl_rx_session.sv : Bound init handshake checker of the session
// =============================================================================

`include "pyl_assert.svh"

module pyl_sva_tl_rx_session
  import pyl_tl_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        link_up_i,
    input logic        enable_i,
    input logic        init_valid_i,
    input init_hdr_t   init_hdr_i,
    input logic        init_sent_i,
    input logic        session_up_o,
    input logic        session_end_o,
    input logic        session_start_o,
    input logic        init_send_o,
    input logic        init_reply_o,
    input credit_cap_t init_cap_o,
    input logic        peer_cap_valid_o,
    input logic        peer_freed_valid_o,
    input logic        init_sent_flag_o,
    input logic        init_received_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ANSWER_BOUND = 1;
  localparam int unsigned INIT_GAP = 4;
  localparam int unsigned END_BOUND = 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  // ===========================================================================
  // Shadow state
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
  logic [2:0]           answer_age_q;
  logic                 restart_q;
  logic [END_BOUND-1:0] cause_q;
  logic                 peer_init_q;
  logic                 peer_open_q;
  logic                 opened_q;
  logic                 old_open_q;
  logic                 granted_q;
  logic [QUIET_W-1:0]   quiet_q;
  logic                 open_init;
  logic                 own_pending;
  logic                 cause;

  assign open_init = init_valid_i & ~init_hdr_i.reply;
  assign own_pending = init_send_o | init_pending_q;
  assign cause = (link_q & ~link_up_i) | (enable_q & ~enable_i) | open_init;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q           <= 1'b0;
      enable_q         <= 1'b0;
      up_q             <= 1'b0;
      sent_flag_q      <= 1'b0;
      init_pending_q   <= 1'b0;
      init_reply_q     <= 1'b0;
      gap_q            <= '1;
      init_cap_q       <= '0;
      answer_owed_q    <= 1'b0;
      answer_allowed_q <= 1'b0;
      answer_age_q     <= '0;
      restart_q        <= 1'b0;
      cause_q          <= '0;
      peer_init_q      <= 1'b0;
      peer_open_q      <= 1'b0;
      opened_q         <= 1'b0;
      old_open_q       <= 1'b0;
      granted_q        <= 1'b0;
      quiet_q          <= '0;
    end else begin
      if (enable_i && !enable_q) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      link_q      <= link_up_i;
      enable_q    <= enable_i;
      up_q        <= session_up_o;
      sent_flag_q <= init_sent_flag_o;
      cause_q     <= {cause_q[END_BOUND-2:0], cause};
      restart_q   <= open_init & session_up_o;
      peer_init_q <= open_init & enable_i & ~own_pending;
      peer_open_q <= open_init & enable_i;

      // Init requested and not yet on the stream
      if (init_send_o) begin
        init_pending_q <= 1'b1;
        init_reply_q   <= init_reply_o;
        init_cap_q     <= init_cap_o;
      end else if (init_sent_i) begin
        init_pending_q <= 1'b0;
      end
      if (init_valid_i) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end

      // Answers owed and allowed
      if (init_send_o && init_reply_o) begin
        answer_owed_q    <= 1'b0;
        answer_allowed_q <= 1'b0;
      end else begin
        if (peer_cap_valid_o && peer_init_q) begin
          answer_owed_q <= 1'b1;
        end
        if (peer_cap_valid_o && peer_open_q) begin
          answer_allowed_q <= 1'b1;
        end
      end
      if (!link_up_i || !enable_i || !enable_q) begin
        answer_owed_q    <= 1'b0;
        answer_allowed_q <= 1'b0;
      end
      if (!answer_owed_q || init_send_o) begin
        answer_age_q <= '0;
      end else if ((answer_age_q != '1) && !init_pending_q) begin
        answer_age_q <= answer_age_q + 1'b1;
      end

      // Peer grants held from its init to the session end
      if (peer_cap_valid_o) begin
        granted_q <= 1'b1;
      end else if (session_end_o) begin
        granted_q <= 1'b0;
      end

      // This end's opening init is on the stream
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
    end
  end

  // ===========================================================================
  // Contract of the transport, the peer and the transmitter
  // ===========================================================================
  `PYL_ASSUME(as_init_link, init_valid_i |-> link_up_i)
  `PYL_ASSUME(as_init_gap, init_valid_i |-> (gap_q >= 3'(INIT_GAP - 1)))
  `PYL_ASSUME(as_reply_opened, (init_valid_i && init_hdr_i.reply) |-> opened_q || old_open_q)
  `PYL_ASSUME(as_sent_pending, init_sent_i |-> init_pending_q)

  // ===========================================================================
  // Properties
  // ===========================================================================
  `PYL_ASSERT(ap_up_flags, session_up_o |-> (init_sent_flag_o && init_received_o))
  `PYL_ASSERT(ap_up_link, session_up_o |-> (link_q && enable_q))
  `PYL_ASSERT(ap_start_flags, session_start_o |-> (init_sent_flag_o && init_received_o))
  `PYL_ASSERT(ap_up_rise, (session_up_o && !up_q) |-> session_start_o)
  `PYL_ASSERT(ap_down_end, (up_q && !session_up_o) |-> session_end_o)
  `PYL_ASSERT(ap_flags_link, !link_q |-> !(init_sent_flag_o || init_received_o || session_up_o))
  `PYL_ASSERT(ap_init_down, init_send_o |-> !session_up_o)
  `PYL_ASSERT(ap_init_link, init_send_o |-> (link_q && enable_q))
  `PYL_ASSERT(ap_open_reply, (init_send_o && !sent_flag_q) |-> (init_reply_o == init_received_o))
  `PYL_ASSERT(ap_reply_owed, (init_send_o && sent_flag_q) |-> (init_reply_o && answer_allowed_q))
  `PYL_ASSERT(ap_answer_bound, answer_age_q <= 3'(ANSWER_BOUND))
  `PYL_ASSERT(ap_grants_repeat,
              (init_send_o && sent_flag_q && init_sent_flag_o) |-> (init_cap_o == init_cap_q))
  `PYL_ASSERT(ap_end_cause, session_end_o |-> (cause_q != '0))
  `PYL_ASSERT(ap_end_down, session_end_o |-> !session_up_o)
  `PYL_ASSERT(ap_restart_end, restart_q |-> (session_end_o || !session_up_o))
  `PYL_ASSERT(ap_cap_down, peer_cap_valid_o |-> (!up_q || session_end_o))
  `PYL_ASSERT(ap_freed_up, peer_freed_valid_o |-> (session_up_o || session_end_o))
  `PYL_ASSERT(ap_up_granted, session_up_o |-> (granted_q || peer_cap_valid_o))

  `PYL_ASSERT(ap_quiet, (quiet_q != QUIET_W'(QUIET_CYCLES))
                        |-> !(init_send_o || init_received_o || peer_cap_valid_o))

  `PYL_COVER(cp_restart, restart_q && session_end_o)
  `PYL_COVER(cp_answer, init_send_o && init_reply_o && init_sent_flag_o)

endmodule

bind pyl_tl_rx_session pyl_sva_tl_rx_session u_sva_tl_rx_session (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .link_up_i         (link_up_i),
    .enable_i          (enable_i),
    .init_valid_i      (init_valid_i),
    .init_hdr_i        (init_hdr_i),
    .init_sent_i       (init_sent_i),
    .session_up_o      (session_up_o),
    .session_end_o     (session_end_o),
    .session_start_o   (session_start_o),
    .init_send_o       (init_send_o),
    .init_reply_o      (init_reply_o),
    .init_cap_o        (init_cap_o),
    .peer_cap_valid_o  (peer_cap_valid_o),
    .peer_freed_valid_o(peer_freed_valid_o),
    .init_sent_flag_o  (init_sent_flag_o),
    .init_received_o   (init_received_o)
);
