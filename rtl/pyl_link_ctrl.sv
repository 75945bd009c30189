// =============================================================================
// pyl_link_ctrl.sv : ACK, NAK and credit scheduler
// =============================================================================

module pyl_link_ctrl
  import pyl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    link_up_i,
    input  logic                    restart_i,
    input  logic       [       7:0] ack_flits_i,
    input  logic                    rx_valid_i,
    input  logic                    rx_good_i,
    input  hdr_t                    rx_hdr_i,
    input  seq_t                    trk_ack_seq_i,
    input  logic                    trk_nak_valid_i,
    input  seq_t                    trk_nak_seq_i,
    input  credit_t                 trk_credit_i,
    input  logic                    trk_dup_i,
    input  logic                    pmsg_valid_i,
    input  logic       [PMSG_W-1:0] pmsg_i,
    output logic                    pmsg_sent_o,
    input  logic                    report_force_i,
    input  logic                    ack_bound_i,
    output logic                    report_pending_o,
    input  logic                    sent_valid_i,
    input  hdr_t                    sent_hdr_i,
    output lc_fields_t              lc_o,
    output logic                    nak_sent_o,
    output seq_t                    nak_sent_seq_o,
    output logic                    ctrl_req_o,
    output logic                    ack_valid_o,
    output seq_t                    ack_seq_o,
    output logic                    nak_valid_o,
    output seq_t                    nak_seq_o,
    output logic                    credit_valid_o,
    output credit_t                 credit_count_o,
    output logic                    pmsg_rx_valid_o,
    output logic       [PMSG_W-1:0] pmsg_rx_o,
    output logic                    last_seq_valid_o,
    output seq_t                    last_seq_o,
    output logic                    idle_o,
    output logic                    busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned FLIT_COUNT_W = 8;

  typedef logic [FLIT_COUNT_W-1:0] flit_count_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Received headers
  logic                     rx_link;
  logic                     rx_payload;
  logic                     ack_valid_q;
  seq_t                     ack_seq_q;
  logic                     nak_valid_q;
  seq_t                     nak_seq_q;
  logic                     credit_valid_q;
  credit_t                  credit_count_q;
  logic                     pmsg_rx_valid_q;
  logic        [PMSG_W-1:0] pmsg_rx_q;
  logic                     last_seq_valid_q;
  seq_t                     last_seq_q;

  // Sent headers
  logic                     sent_link;
  seq_t                     reported_ack_q;
  seq_t                     reported_ack_d;
  credit_t                  reported_credit_q;
  credit_t                  reported_credit_d;
  logic                     nak_done_q;
  logic                     nak_done_d;
  seq_t                     nak_done_seq_q;
  seq_t                     nak_done_seq_d;
  logic                     pmsg_done_q;
  logic                     pmsg_done_d;
  logic                     nak_sent;
  logic                     pmsg_sent;
  seq_t                     nak_sent_seq;

  // Report triggers
  logic                     dup_seen_q;
  logic                     dup_seen_d;
  logic                     credit_answer_q;
  logic                     credit_answer_d;
  logic                     force_q;
  logic                     force_d;
  logic                     bound_q;
  logic                     bound_d;
  flit_count_t              rx_flits_q;
  flit_count_t              rx_flits_d;
  flit_count_t              flit_limit;
  logic                     progress;

  // Registered outputs
  lc_fields_t               lc_q;
  lc_fields_t               lc_d;
  logic                     nak_sent_q;
  seq_t                     nak_sent_seq_q;
  logic                     pmsg_sent_q;
  logic                     pmsg_seen_q;
  logic                     ctrl_req_q;
  logic                     ctrl_req_d;
  logic                     report_pending_q;
  logic                     idle_q;
  logic                     idle_d;
  logic                     progress_next;
  logic                     nak_waiting_next;
  logic                     pmsg_waiting_next;

  // ===========================================================================
  // Received link-control fields
  // ===========================================================================
  assign rx_link = rx_valid_i && rx_good_i && link_up_i && !restart_i
                && ((rx_hdr_i.ftype == FLIT_PAYLOAD) || (rx_hdr_i.ftype == FLIT_CONTROL));
  assign rx_payload = rx_link && (rx_hdr_i.ftype == FLIT_PAYLOAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q      <= 1'b0;
      nak_valid_q      <= 1'b0;
      credit_valid_q   <= 1'b0;
      pmsg_rx_valid_q  <= 1'b0;
      last_seq_valid_q <= 1'b0;
      ack_seq_q        <= '1;
      nak_seq_q        <= '0;
      credit_count_q   <= '0;
      pmsg_rx_q        <= PMSG_NONE;
      last_seq_q       <= '1;
    end else begin
      ack_valid_q      <= rx_link;
      nak_valid_q      <= rx_link && (rx_hdr_i.nak != '0);
      credit_valid_q   <= rx_link;
      pmsg_rx_valid_q  <= rx_link && (rx_hdr_i.pmsg != PMSG_NONE);
      last_seq_valid_q <= rx_link && (rx_hdr_i.ftype == FLIT_CONTROL);
      if (rx_link) begin
        ack_seq_q      <= rx_hdr_i.ack;
        nak_seq_q      <= rx_hdr_i.ack + seq_t'(rx_hdr_i.nak);
        credit_count_q <= rx_hdr_i.credit;
        pmsg_rx_q      <= rx_hdr_i.pmsg;
        last_seq_q     <= rx_hdr_i.seq;
      end
    end
  end

  // ===========================================================================
  // Outgoing link-control fields
  // ===========================================================================
  assign sent_link = sent_valid_i
                  && ((sent_hdr_i.ftype == FLIT_PAYLOAD) || (sent_hdr_i.ftype == FLIT_CONTROL));

  assign nak_sent = sent_link && (sent_hdr_i.nak != '0);
  assign pmsg_sent = sent_link && (sent_hdr_i.pmsg != PMSG_NONE);
  assign nak_sent_seq = sent_hdr_i.ack + seq_t'(sent_hdr_i.nak);

  always_comb begin
    reported_ack_d    = reported_ack_q;
    reported_credit_d = reported_credit_q;
    nak_done_d        = nak_done_q && trk_nak_valid_i && (trk_nak_seq_i == nak_done_seq_q);
    nak_done_seq_d    = nak_done_seq_q;
    pmsg_done_d       = pmsg_done_q && pmsg_valid_i;
    if (sent_link) begin
      reported_ack_d    = sent_hdr_i.ack;
      reported_credit_d = sent_hdr_i.credit;
    end
    if (nak_sent) begin
      nak_done_d     = 1'b1;
      nak_done_seq_d = nak_sent_seq;
    end
    if (pmsg_sent) begin
      pmsg_done_d = 1'b1;
    end
    if (restart_i) begin
      reported_ack_d    = '1;
      reported_credit_d = '0;
      nak_done_d        = 1'b0;
      pmsg_done_d       = 1'b0;
    end
  end

  // ===========================================================================
  // Report triggers
  // ===========================================================================
  assign progress = (trk_ack_seq_i != reported_ack_q) || (trk_credit_i != reported_credit_q)
                 || dup_seen_q;

  // A bound of 0 acts as 1
  assign flit_limit = (ack_flits_i == '0) ? flit_count_t'(1) : ack_flits_i;

  // A duplicate or a credit request that meets a departing header still needs its own
  always_comb begin
    dup_seen_d = (dup_seen_q && !sent_link) || trk_dup_i;
    credit_answer_d = (credit_answer_q && !sent_link)
                   || (rx_link && (rx_hdr_i.pmsg == PMSG_CREDIT_REQ));
    force_d = (force_q || report_force_i) && !sent_link;
    bound_d = (bound_q || (ack_bound_i && progress)) && !sent_link;
    rx_flits_d = sent_link ? '0 : rx_flits_q;
    if (rx_payload && (rx_flits_d != '1)) begin
      rx_flits_d = rx_flits_d + 1'b1;
    end
    if (restart_i) begin
      dup_seen_d      = 1'b0;
      credit_answer_d = 1'b0;
      force_d         = 1'b0;
      bound_d         = 1'b0;
      rx_flits_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_ack_q    <= '1;
      reported_credit_q <= '0;
      nak_done_q        <= 1'b0;
      nak_done_seq_q    <= '0;
      pmsg_done_q       <= 1'b0;
      dup_seen_q        <= 1'b0;
      credit_answer_q   <= 1'b0;
      force_q           <= 1'b0;
      bound_q           <= 1'b0;
      rx_flits_q        <= '0;
    end else begin
      reported_ack_q    <= reported_ack_d;
      reported_credit_q <= reported_credit_d;
      nak_done_q        <= nak_done_d;
      nak_done_seq_q    <= nak_done_seq_d;
      pmsg_done_q       <= pmsg_done_d;
      dup_seen_q        <= dup_seen_d;
      credit_answer_q   <= credit_answer_d;
      force_q           <= force_d;
      bound_q           <= bound_d;
      rx_flits_q        <= rx_flits_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every output leaves from a register, computed from the state after this
  // edge, so a header that just left is already masked. A NAK or power message
  // that has left stays masked until its source moves on.
  assign progress_next = (trk_ack_seq_i != reported_ack_d) || (trk_credit_i != reported_credit_d)
                      || dup_seen_d;
  assign nak_waiting_next = trk_nak_valid_i && !(nak_done_d && (trk_nak_seq_i == nak_done_seq_d));
  assign pmsg_waiting_next = pmsg_valid_i && !pmsg_done_d;

  always_comb begin
    lc_d.ack    = trk_ack_seq_i;
    lc_d.nak    = nak_waiting_next ? nak_t'(trk_nak_seq_i - trk_ack_seq_i) : '0;
    lc_d.credit = trk_credit_i;
    lc_d.pmsg   = pmsg_waiting_next ? pmsg_i : PMSG_NONE;
  end

  assign ctrl_req_d = link_up_i && (nak_waiting_next || pmsg_waiting_next || credit_answer_d
                   || force_d || (bound_d && progress_next)
                   || ((rx_flits_d >= flit_limit) && progress_next));
  assign idle_d = !progress_next && !nak_waiting_next && !pmsg_valid_i && !credit_answer_d
               && !force_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lc_q             <= '{ack: '1, nak: '0, credit: '0, pmsg: PMSG_NONE};
      nak_sent_q       <= 1'b0;
      nak_sent_seq_q   <= '0;
      pmsg_sent_q      <= 1'b0;
      pmsg_seen_q      <= 1'b0;
      ctrl_req_q       <= 1'b0;
      report_pending_q <= 1'b0;
      idle_q           <= 1'b1;
    end else begin
      lc_q             <= lc_d;
      nak_sent_q       <= nak_sent && !restart_i;
      nak_sent_seq_q   <= nak_sent_seq;
      pmsg_sent_q      <= pmsg_sent && !restart_i;
      pmsg_seen_q      <= pmsg_valid_i;
      ctrl_req_q       <= ctrl_req_d;
      report_pending_q <= progress_next;
      idle_q           <= idle_d;
    end
  end

  assign lc_o = lc_q;
  assign nak_sent_o = nak_sent_q;
  assign nak_sent_seq_o = nak_sent_seq_q;
  assign pmsg_sent_o = pmsg_sent_q;
  assign ctrl_req_o = ctrl_req_q;
  assign report_pending_o = report_pending_q;
  assign idle_o = idle_q;

  assign ack_valid_o = ack_valid_q;
  assign ack_seq_o = ack_seq_q;
  assign nak_valid_o = nak_valid_q;
  assign nak_seq_o = nak_seq_q;
  assign credit_valid_o = credit_valid_q;
  assign credit_count_o = credit_count_q;
  assign pmsg_rx_valid_o = pmsg_rx_valid_q;
  assign pmsg_rx_o = pmsg_rx_q;
  assign last_seq_valid_o = last_seq_valid_q;
  assign last_seq_o = last_seq_q;

  // The unit is woken whenever a tracker output, the power message or a header
  // changes. It stays clocked while a pulse must clear, a sent mask waits for
  // its source, a power message is shown or a control flit is requested, so
  // the registered outputs follow a source that falls without a wake.
  assign busy_o = ack_valid_q || nak_valid_q || credit_valid_q || pmsg_rx_valid_q
               || last_seq_valid_q || nak_done_q || pmsg_done_q || nak_sent_q || pmsg_sent_q
               || pmsg_seen_q || ctrl_req_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_KNOWN(a_outputs_known, {ctrl_req_o, ack_valid_o, nak_valid_o, credit_valid_o,
                                      pmsg_rx_valid_o, last_seq_valid_o, nak_sent_o, pmsg_sent_o,
                                      report_pending_o, idle_o, busy_o})
  `PYL_ASSERT(a_rx_verdict_known, rx_valid_i |-> !$isunknown({rx_good_i, rx_hdr_i}))
  `PYL_ASSERT(a_sent_known, sent_valid_i |-> !$isunknown(sent_hdr_i))

  // NAK offset fits 1 to 64
  `PYL_ASSERT(
      a_nak_offset,
      nak_waiting_next |-> ((trk_nak_seq_i - trk_ack_seq_i) != '0) && ((trk_nak_seq_i - trk_ack_seq_i) <= seq_t'(WINDOW)))

  // Events in the order the header gave them
  `PYL_ASSERT(a_nak_with_ack, nak_valid_o |-> ack_valid_o)
  `PYL_ASSERT(a_credit_with_ack, credit_valid_o == ack_valid_o)
  `PYL_ASSERT(a_pmsg_once, pmsg_sent |-> !pmsg_done_q)
  `PYL_ASSERT(a_nak_once, nak_sent_o |=> !nak_sent_o)

  // A header never carries a NAK or power message whose sent mask is set
  `PYL_ASSERT(
      a_lc_nak_masked,
      (lc_o.nak != '0) |-> !(nak_done_q && (nak_done_seq_q == seq_t'(lc_o.ack + seq_t'(lc_o.nak)))))
  `PYL_ASSERT(a_lc_pmsg_masked, (lc_o.pmsg != PMSG_NONE) |-> !pmsg_done_q)

  `PYL_COVER(c_nak_masked, trk_nak_valid_i && !nak_waiting_next)
  `PYL_COVER(c_credit_answer, credit_answer_q && ctrl_req_o)
  `PYL_COVER(c_flit_bound, (rx_flits_q >= flit_limit) && progress)

endmodule
