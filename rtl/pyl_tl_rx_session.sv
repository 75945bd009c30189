// =============================================================================
// pyl_tl_rx_session.sv : Session handshake, grants and credit counts
// =============================================================================

module pyl_tl_rx_session
  import pyl_tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic link_up_i,
    input logic enable_i,

    // Control messages from the parser
    input logic        init_valid_i,
    input init_hdr_t   init_hdr_i,
    input logic        credit_valid_i,
    input credit_hdr_t credit_hdr_i,

    // Drain
    input logic queues_empty_i,
    input logic mgr_idle_i,

    // Free entries and credits freed by the completer
    input logic [ CAP_HDR_W-1:0] p_free_hdr_i,
    input logic [CAP_DATA_W-1:0] p_free_data_i,
    input logic [ CAP_HDR_W-1:0] np_free_hdr_i,
    input logic [CAP_DATA_W-1:0] np_free_data_i,
    input logic [  CREDIT_W-1:0] p_freed_hdr_i,
    input logic [  CREDIT_W-1:0] p_freed_data_i,
    input logic [  CREDIT_W-1:0] np_freed_hdr_i,
    input logic [  CREDIT_W-1:0] np_freed_data_i,

    output logic session_up_o,
    output logic receive_up_o,
    output logic session_end_o,
    output logic session_start_o,

    output logic        init_send_o,
    output logic        init_reply_o,
    output credit_cap_t init_cap_o,
    input  logic        init_sent_i,

    output logic                        peer_cap_valid_o,
    output credit_cap_t                 peer_cap_o,
    output logic        [CAP_HDR_W-1:0] peer_held_o,
    output logic                        peer_freed_valid_o,
    output credit_cnt_t                 peer_freed_o,
    output logic                        own_freed_valid_o,
    output credit_cnt_t                 own_freed_o,

    output logic init_sent_flag_o,
    output logic init_received_o,
    output logic draining_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // State
  // ===========================================================================
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES);

  logic link_up_q;
  logic enable_q;
  logic quiet_q, quiet_d;
  logic [QUIET_W-1:0] quiet_count_q, quiet_count_d;
  logic init_sent_q, init_sent_d;
  logic init_received_q, init_received_d;
  logic answer_owed_q, answer_owed_d;
  logic session_up_q, session_up_d;
  logic receive_up_q;
  logic session_end_q;
  logic session_start_q;
  logic pending_q, pending_d;
  logic pending_answer_q, pending_answer_d;
  logic stale_q, stale_d;
  logic init_send_q;
  logic init_reply_q;
  credit_cap_t init_cap_q;
  logic drained_q;
  logic draining_q, draining_d;

  logic peer_cap_valid_q;
  credit_cap_t peer_cap_q;
  logic [CAP_HDR_W-1:0] peer_held_q;
  logic peer_freed_valid_q;
  credit_cnt_t peer_freed_q;
  logic own_freed_valid_q;
  credit_cnt_t own_freed_q, own_freed_d;

  // ===========================================================================
  // Edges
  // ===========================================================================
  logic link_rise, link_fall, enable_rise, enable_fall;
  logic link_change;

  assign link_rise   = link_up_i && !link_up_q;
  assign link_fall   = !link_up_i && link_up_q;
  assign enable_rise = enable_i && !enable_q;
  assign enable_fall = !enable_i && enable_q;
  assign link_change = link_rise || link_fall || enable_rise || enable_fall;

  // ===========================================================================
  // Quiet time after reset and after CTRL.ENABLE is set
  // ===========================================================================
  // Setting the enable restarts the count, so an answer to an init sent
  // before the enable was cleared arrives inside the quiet time and is dropped
  always_comb begin
    quiet_d       = quiet_q;
    quiet_count_d = quiet_count_q;
    if (enable_rise) begin
      quiet_d       = 1'b1;
      quiet_count_d = '0;
    end else if (quiet_q) begin
      quiet_count_d = quiet_count_q + 1'b1;
      if (quiet_count_q == QUIET_W'(QUIET_CYCLES - 1)) quiet_d = 1'b0;
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================
  logic init_in;
  logic restart;
  logic ignored;
  logic can_send;
  logic send_open;
  logic send_answer;
  logic send;
  logic drained;

  // Peer init, dropped during the quiet time and while disabled
  assign init_in = init_valid_i && !quiet_q && enable_q && enable_i;
  assign restart = init_in && session_up_q && !init_hdr_i.reply;
  assign ignored = init_in && session_up_q && init_hdr_i.reply;

  // Send only after a session end has reached the queues, so the grant sees
  // the partial transactions that it drops
  assign can_send = link_up_i && enable_i && link_up_q && enable_q && !link_change && !quiet_q
      && !pending_q && !init_valid_i && !session_up_q && !session_end_q;
  assign send_open = can_send && !init_sent_q;
  assign send_answer = can_send && init_sent_q && answer_owed_q;
  assign send = send_open || send_answer;

  always_comb begin
    init_sent_d      = init_sent_q;
    init_received_d  = init_received_q;
    answer_owed_d    = answer_owed_q;
    pending_d        = pending_q;
    pending_answer_d = pending_answer_q;
    stale_d          = stale_q;

    // New attempt or end without one. An init already requested then goes
    // out stale and does not count as sent. A peer that waits is answered
    // when this end opens again, so its init is not kept.
    if (link_change) begin
      init_sent_d     = 1'b0;
      init_received_d = 1'b0;
      answer_owed_d   = 1'b0;
      stale_d         = pending_q;
    end

    // The transmitter's answer to an init request
    if (init_sent_i && pending_q) begin
      pending_d = 1'b0;
      stale_d   = 1'b0;
      if (!stale_q && !link_change) begin
        if (pending_answer_q) answer_owed_d = 1'b0;
        else init_sent_d = 1'b1;
      end
    end

    // Init of the peer
    if (restart) begin
      init_sent_d     = 1'b0;
      init_received_d = 1'b1;
    end else if (init_in && !session_up_q) begin
      init_received_d = 1'b1;
      if (!init_hdr_i.reply && init_sent_d) answer_owed_d = 1'b1;
    end

    if (send) begin
      pending_d        = 1'b1;
      pending_answer_d = send_answer;
    end
  end

  // Requests of the peer are taken as soon as both inits have crossed, but
  // this end sends nothing of the session before the answer it owes, so the
  // peer never sees a request ahead of the init that brings it up
  assign session_up_d = init_sent_d && init_received_d && !answer_owed_d;

  // The completer's idle flag is a cycle behind a beat it has just taken, so
  // it must hold for two cycles. Draining starts from the registered session
  // end, a cycle after the init that ends the session, to keep the parser's
  // decode off this flag.
  assign drained = queues_empty_i && mgr_idle_i && drained_q;
  assign draining_d = (draining_q || session_end_q) && !drained;

  // ===========================================================================
  // Credit counts
  // ===========================================================================
  // An opening init grants the free entries of this cycle, so the counts
  // restart here and leave out the freeing that the entries already show.
  // An answer repeats the grant of the opening init and keeps the counts,
  // because the peer may take or ignore it.
  always_comb begin
    own_freed_d = own_freed_q;
    if (send_open) begin
      own_freed_d = '0;
    end else begin
      own_freed_d.p_hdr   = own_freed_q.p_hdr + p_freed_hdr_i;
      own_freed_d.p_data  = own_freed_q.p_data + p_freed_data_i;
      own_freed_d.np_hdr  = own_freed_q.np_hdr + np_freed_hdr_i;
      own_freed_d.np_data = own_freed_q.np_data + np_freed_data_i;
    end
  end

  // A count moves exactly when a nonzero amount is freed, because no amount
  // reaches the modulus
  logic own_freed_change;

  assign own_freed_change = send_open ? own_freed_q != '0
      : p_freed_hdr_i != '0 || p_freed_data_i != '0 || np_freed_hdr_i != '0 || np_freed_data_i != '0;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q          <= 1'b0;
      enable_q           <= 1'b0;
      quiet_q            <= 1'b1;
      quiet_count_q      <= '0;
      init_sent_q        <= 1'b0;
      init_received_q    <= 1'b0;
      answer_owed_q      <= 1'b0;
      session_up_q       <= 1'b0;
      receive_up_q       <= 1'b0;
      session_end_q      <= 1'b0;
      session_start_q    <= 1'b0;
      pending_q          <= 1'b0;
      pending_answer_q   <= 1'b0;
      stale_q            <= 1'b0;
      init_send_q        <= 1'b0;
      init_reply_q       <= 1'b0;
      init_cap_q         <= '0;
      drained_q          <= 1'b0;
      draining_q         <= 1'b0;
      peer_cap_valid_q   <= 1'b0;
      peer_cap_q         <= '0;
      peer_held_q        <= '0;
      peer_freed_valid_q <= 1'b0;
      peer_freed_q       <= '0;
      own_freed_valid_q  <= 1'b0;
      own_freed_q        <= '0;
    end else begin
      link_up_q        <= link_up_i;
      enable_q         <= enable_i;
      quiet_q          <= quiet_d;
      quiet_count_q    <= quiet_count_d;
      init_sent_q      <= init_sent_d;
      init_received_q  <= init_received_d;
      answer_owed_q    <= answer_owed_d;
      session_up_q     <= session_up_d;
      receive_up_q     <= init_sent_d && init_received_d;
      session_end_q    <= session_up_q && !session_up_d;
      session_start_q  <= !session_up_q && session_up_d;
      pending_q        <= pending_d;
      pending_answer_q <= pending_answer_d;
      stale_q          <= stale_d;
      init_send_q      <= send;
      if (send) init_reply_q <= send_answer || init_received_q;
      if (send_open) begin
        init_cap_q <= '{
            p_hdr: p_free_hdr_i,
            p_data: p_free_data_i,
            np_hdr: np_free_hdr_i,
            np_data: np_free_data_i
        };
      end
      drained_q        <= queues_empty_i && mgr_idle_i;
      draining_q       <= draining_d;
      peer_cap_valid_q <= init_in && !ignored;
      if (init_in && !ignored) begin
        peer_cap_q <= '{
            p_hdr: init_hdr_i.p_hdr,
            p_data: init_hdr_i.p_data,
            np_hdr: init_hdr_i.np_hdr,
            np_data: init_hdr_i.np_data
        };
        peer_held_q <= init_hdr_i.p_held;
      end
      peer_freed_valid_q <= credit_valid_i && session_up_q;
      if (credit_valid_i && session_up_q) begin
        peer_freed_q <= '{
            p_hdr: credit_hdr_i.p_hdr,
            p_data: credit_hdr_i.p_data,
            np_hdr: credit_hdr_i.np_hdr,
            np_data: credit_hdr_i.np_data
        };
      end
      own_freed_valid_q <= own_freed_change;
      own_freed_q       <= own_freed_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign session_up_o = session_up_q;
  assign receive_up_o = receive_up_q;
  assign session_end_o = session_end_q;
  assign session_start_o = session_start_q;
  assign init_send_o = init_send_q;
  assign init_reply_o = init_reply_q;
  assign init_cap_o = init_cap_q;
  assign peer_cap_valid_o = peer_cap_valid_q;
  assign peer_cap_o = peer_cap_q;
  assign peer_held_o = peer_held_q;
  assign peer_freed_valid_o = peer_freed_valid_q;
  assign peer_freed_o = peer_freed_q;
  assign own_freed_valid_o = own_freed_valid_q;
  assign own_freed_o = own_freed_q;
  assign init_sent_flag_o = init_sent_q;
  assign init_received_o = init_received_q;
  assign draining_o = draining_q;

  // Draining polls the completer's idle flag, which does not wake this unit
  assign busy_o = quiet_q || draining_q || (link_up_q && enable_q && !init_sent_q && !pending_q)
      || answer_owed_q || session_end_q || session_start_q || init_send_q || peer_cap_valid_q
      || peer_freed_valid_q || own_freed_valid_q;

  logic unused;
  assign unused = ^{init_hdr_i.reserved_hi, init_hdr_i.reserved_lo, init_hdr_i.mtype, init_hdr_i.len,
                    credit_hdr_i.reserved_hi, credit_hdr_i.reserved_3, credit_hdr_i.reserved_2,
                    credit_hdr_i.reserved_1, credit_hdr_i.reserved_0, credit_hdr_i.mtype,
                    credit_hdr_i.len};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_up_needs_flags, session_up_o |-> init_sent_q && init_received_q)
  `PYL_ASSERT(a_send_pulse, init_send_o |=> !init_send_o)
  `PYL_ASSERT(a_send_while_down, init_send_o |-> !session_up_o)
  // A request made before the enable was cleared may still go out, stale
  `PYL_ASSERT(a_quiet_sends_nothing, quiet_q |-> !init_send_o && (!pending_q || stale_q))
  `PYL_ASSERT(a_up_owes_nothing, session_up_o |-> !answer_owed_q)
  `PYL_ASSERT(a_end_pulse, session_end_o |-> !session_up_o)
  `PYL_ASSERT_KNOWN(a_known, {session_up_o, session_end_o, init_send_o, busy_o})
  `PYL_COVER(c_restart, init_valid_i && session_up_q && !init_hdr_i.reply)
  `PYL_COVER(c_late_reply, init_valid_i && session_up_q && init_hdr_i.reply)
  `PYL_COVER(c_answer_after_own, send_answer)
  `PYL_COVER(c_init_in_quiet, init_valid_i && quiet_q)
  `PYL_COVER(c_init_while_disabled, init_valid_i && !enable_q)
  `PYL_COVER(c_enable_in_quiet, enable_rise && quiet_q)

endmodule
