// =============================================================================
// pyl_tl_rx_session.sv : Session handshake, drain and credit counts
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

    // Credits freed by the completer
    input logic                  p_freed_hdr_i,
    input logic [SLOT_CNT_W-1:0] p_freed_data_i,
    input logic                  np_freed_hdr_i,
    input logic [SLOT_CNT_W-1:0] np_freed_data_i,

    output logic session_up_o,
    output logic session_end_o,
    output logic session_start_o,

    output logic init_send_o,
    output logic init_reply_o,
    input  logic init_sent_i,

    output logic        peer_cap_valid_o,
    output credit_cap_t peer_cap_o,
    output logic        peer_freed_valid_o,
    output credit_cnt_t peer_freed_o,
    output logic        own_freed_valid_o,
    output credit_cnt_t own_freed_o,

    output logic init_sent_flag_o,
    output logic init_received_o,
    output logic draining_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // State
  // ===========================================================================
  logic link_up_q;
  logic enable_q;
  logic init_sent_q, init_sent_d;
  logic init_received_q, init_received_d;
  logic session_up_q, session_up_d;
  logic session_end_q;
  logic session_start_q;
  logic pending_q, pending_d;
  logic stale_q, stale_d;
  logic init_send_q, init_send_d;
  logic init_reply_q;
  logic drained_q;
  logic draining_q, draining_d;

  logic peer_cap_valid_q;
  credit_cap_t peer_cap_q;
  logic peer_freed_valid_q;
  credit_cnt_t peer_freed_q;
  logic own_freed_valid_q;
  credit_cnt_t own_freed_q, own_freed_d;

  // ===========================================================================
  // Handshake
  // ===========================================================================
  logic link_rise, link_fall, enable_rise, enable_fall;
  logic link_change;
  logic enable_change;
  logic drained;
  logic send;

  assign link_rise = link_up_i && !link_up_q;
  assign link_fall = !link_up_i && link_up_q;
  assign enable_rise = enable_i && !enable_q;
  assign enable_fall = !enable_i && enable_q;
  assign enable_change = enable_rise || enable_fall;
  assign link_change = link_rise || link_fall || enable_change;

  // The completer's idle flag is a cycle behind a beat it has just taken, so
  // it must hold for two cycles
  assign drained = queues_empty_i && mgr_idle_i && drained_q;

  assign send = drained && link_up_i && enable_i && link_up_q && enable_q && !init_sent_q
      && !pending_q && !init_send_q && !init_valid_i && !link_change;

  always_comb begin
    init_sent_d     = init_sent_q;
    init_received_d = init_received_q;
    pending_d       = pending_q;
    stale_d         = stale_q;

    // New attempt or end without one. An init already requested then goes
    // out stale and does not count as sent. An edge of the enable keeps the
    // peer's init, which the peer will not send again.
    if (link_change) begin
      init_sent_d = 1'b0;
      stale_d     = pending_q;
    end
    if (link_rise || link_fall) init_received_d = 1'b0;

    // The transmitter's answer to an init request
    if (init_sent_i && pending_q) begin
      pending_d = 1'b0;
      stale_d   = 1'b0;
      if (!stale_q && !link_change) init_sent_d = 1'b1;
    end

    // Init of the peer
    if (init_valid_i) begin
      if (session_up_q) begin
        init_sent_d     = 1'b0;
        init_received_d = !init_hdr_i.reply;
      end else begin
        init_received_d = 1'b1;
      end
    end

    if (send) pending_d = 1'b1;
  end

  assign init_send_d = send;
  assign session_up_d = init_sent_d && init_received_d;
  assign draining_d   = (draining_q || (session_up_q && !session_up_d)) && !(drained && !session_up_q);

  // ===========================================================================
  // Credit counts
  // ===========================================================================
  always_comb begin
    own_freed_d = own_freed_q;
    if (init_sent_i && pending_q) begin
      own_freed_d = '0;
    end else begin
      own_freed_d.p_hdr   = own_freed_q.p_hdr + CREDIT_W'(p_freed_hdr_i);
      own_freed_d.p_data  = own_freed_q.p_data + CREDIT_W'(p_freed_data_i);
      own_freed_d.np_hdr  = own_freed_q.np_hdr + CREDIT_W'(np_freed_hdr_i);
      own_freed_d.np_data = own_freed_q.np_data + CREDIT_W'(np_freed_data_i);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q          <= 1'b0;
      enable_q           <= 1'b0;
      init_sent_q        <= 1'b0;
      init_received_q    <= 1'b0;
      session_up_q       <= 1'b0;
      session_end_q      <= 1'b0;
      session_start_q    <= 1'b0;
      pending_q          <= 1'b0;
      stale_q            <= 1'b0;
      init_send_q        <= 1'b0;
      init_reply_q       <= 1'b0;
      drained_q          <= 1'b0;
      draining_q         <= 1'b0;
      peer_cap_valid_q   <= 1'b0;
      peer_cap_q         <= '0;
      peer_freed_valid_q <= 1'b0;
      peer_freed_q       <= '0;
      own_freed_valid_q  <= 1'b0;
      own_freed_q        <= '0;
    end else begin
      link_up_q       <= link_up_i;
      enable_q        <= enable_i;
      init_sent_q     <= init_sent_d;
      init_received_q <= init_received_d;
      session_up_q    <= session_up_d;
      session_end_q   <= session_up_q && !session_up_d;
      session_start_q <= !session_up_q && session_up_d;
      pending_q       <= pending_d;
      stale_q         <= stale_d;
      init_send_q     <= init_send_d;
      if (send) init_reply_q <= init_received_q;
      drained_q        <= queues_empty_i && mgr_idle_i;
      draining_q       <= draining_d;
      peer_cap_valid_q <= init_valid_i;
      if (init_valid_i) begin
        peer_cap_q <= '{
            p_hdr: init_hdr_i.p_hdr,
            p_data: init_hdr_i.p_data,
            np_hdr: init_hdr_i.np_hdr,
            np_data: init_hdr_i.np_data
        };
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
      own_freed_valid_q <= own_freed_d != own_freed_q;
      own_freed_q       <= own_freed_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign session_up_o = session_up_q;
  assign session_end_o = session_end_q;
  assign session_start_o = session_start_q;
  assign init_send_o = init_send_q;
  assign init_reply_o = init_reply_q;
  assign peer_cap_valid_o = peer_cap_valid_q;
  assign peer_cap_o = peer_cap_q;
  assign peer_freed_valid_o = peer_freed_valid_q;
  assign peer_freed_o = peer_freed_q;
  assign own_freed_valid_o = own_freed_valid_q;
  assign own_freed_o = own_freed_q;
  assign init_sent_flag_o = init_sent_q;
  assign init_received_o = init_received_q;
  assign draining_o = draining_q;

  // Waiting to send init means polling the completer's idle flag, which
  // does not wake this unit
  assign busy_o = draining_q || (link_up_q && enable_q && !init_sent_q && !pending_q)
      || session_end_q || session_start_q || init_send_q || peer_cap_valid_q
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
  `PYL_ASSERT(a_send_when_drained, init_send_o |-> !session_up_o)
  `PYL_ASSERT(a_end_pulse, session_end_o |-> !session_up_o)
  `PYL_ASSERT_KNOWN(a_known, {session_up_o, session_end_o, init_send_o, busy_o})
  `PYL_COVER(c_restart, init_valid_i && session_up_q && !init_hdr_i.reply)
  `PYL_COVER(c_late_reply, init_valid_i && session_up_q && init_hdr_i.reply)
  `PYL_COVER(c_init_while_disabled, init_valid_i && !enable_q)

endmodule
