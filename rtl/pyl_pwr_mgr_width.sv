// =============================================================================
// pyl_pwr_mgr_width.sv : Link width negotiation, initiator and responder
// =============================================================================

module pyl_pwr_mgr_width
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Link state
    input logic link_up_i,
    input logic link_up_event_i,
    input logic start_allow_i,

    // Configuration
    input width_e target_width_i,
    input logic   target_width_wr_i,
    input timer_t timeout_i,

    // PHY lanes
    input lane_mask_t lane_ready_i,

    // Received power messages
    input logic              pmsg_rx_valid_i,
    input logic [PMSG_W-1:0] pmsg_rx_i,

    // Sent headers
    input logic sent_valid_i,
    input hdr_t sent_hdr_i,

    // Outgoing power messages
    output logic              req_valid_o,
    output logic [PMSG_W-1:0] req_code_o,
    output logic              ack_valid_o,
    output logic [PMSG_W-1:0] ack_code_o,
    input  logic              msg_done_i,
    input  logic [PMSG_W-1:0] msg_code_i,

    // Width and lanes
    output width_e     tx_width_o,
    output lane_mask_t lanes_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  typedef enum logic [1:0] {
    INI_IDLE,
    INI_LANES,
    INI_SEND,
    INI_WAIT
  } ini_state_e;

  typedef enum logic [1:0] {
    RSP_IDLE,
    RSP_LANES,
    RSP_SEND,
    RSP_SWITCH
  } rsp_state_e;

  ini_state_e ini_state_q;
  ini_state_e ini_state_d;
  rsp_state_e rsp_state_q;
  rsp_state_e rsp_state_d;
  width_e     req_width_q;
  width_e     req_width_d;
  logic       req_tag_q;
  logic       req_tag_d;
  width_e     sent_width_q;
  width_e     sent_width_d;
  logic       sent_tag_q;
  logic       sent_tag_d;
  logic       held_q;
  logic       held_d;
  width_e     rsp_width_q;
  width_e     rsp_width_d;
  logic       rsp_tag_q;
  logic       rsp_tag_d;
  logic       rsp_switch_q;
  logic       rsp_switch_d;
  logic       answered_q;
  logic       answered_d;
  logic       answered_tag_q;
  logic       answered_tag_d;
  width_e     tx_width_q;
  width_e     tx_width_d;
  logic       start_q;
  logic       start_d;
  logic       ack_seen_q;
  logic       ack_seen_d;
  logic       wait_up_q;
  logic       wait_up_d;

  logic       rx_req;
  logic       rx_ack;
  logic       rx_tag;
  width_e     rx_width;
  logic       sent_req;
  logic       sent_tag;
  width_e     sent_width;
  logic       outstanding;
  logic       repeat_req;
  logic       wider_req;
  logic       narrower_req;
  logic       take_req;
  logic       drop_own;
  logic       req_offered;
  logic       complete;
  logic       req_lanes_ready;
  logic       rsp_lanes_ready;
  logic       ack_in_header;
  logic       timeout;
  logic       change_waiting;

  // ===========================================================================
  // Message decode
  // ===========================================================================
  // Acknowledge codes are the only ones with bit 2 set and a width in bits 1:0
  assign rx_req   = pmsg_rx_valid_i && link_up_i && pmsg_is_req(pmsg_rx_i);
  assign rx_ack   = pmsg_rx_valid_i && link_up_i && pmsg_rx_i[2] && pmsg_rx_i[1:0] != 2'b00;
  assign rx_tag   = pmsg_tag(pmsg_rx_i);
  assign rx_width = pmsg_width(pmsg_rx_i);

  logic unused_fields;
  assign unused_fields = ^{sent_hdr_i.slots, sent_hdr_i.first, sent_hdr_i.credit, sent_hdr_i.nak,
                           sent_hdr_i.ack, sent_hdr_i.seq};

  assign sent_req = sent_valid_i && sent_hdr_i.ftype != FLIT_INIT && pmsg_is_req(sent_hdr_i.pmsg);
  assign sent_tag = pmsg_tag(sent_hdr_i.pmsg);
  assign sent_width = pmsg_width(sent_hdr_i.pmsg);

  assign outstanding = ini_state_q != INI_IDLE;
  assign repeat_req = answered_q && rx_tag == answered_tag_q;
  assign wider_req = outstanding && rx_width > req_width_q;
  assign narrower_req = outstanding && rx_width < req_width_q;
  assign take_req = rx_req && rsp_state_q == RSP_IDLE;
  assign drop_own = take_req && !repeat_req && narrower_req;

  // A request offered to the arbiter can still reach the peer. A narrower crossing request
  // therefore retargets it to its own width with the same tag instead of dropping it.
  assign req_offered = ini_state_q inside {INI_SEND, INI_WAIT} || sent_tag_q == req_tag_q;

  assign complete = rx_ack && outstanding && rx_width == req_width_q && rx_tag == req_tag_q;

  // A write waits from its pulse until a request goes out, across standby and until link-up.
  // One of the width in force starts nothing, so it leaves the idle count running.
  assign change_waiting = (target_width_wr_i || start_q || wait_up_q)
                       && target_width_i != tx_width_q;

  assign req_lanes_ready = (lane_ready_i & width_lanes(req_width_q)) == width_lanes(req_width_q);
  assign rsp_lanes_ready = (lane_ready_i & width_lanes(rsp_width_q)) == width_lanes(rsp_width_q);
  assign ack_in_header   = sent_valid_i && sent_hdr_i.ftype != FLIT_INIT
                        && sent_hdr_i.pmsg == pmsg_ack(
      rsp_width_q, rsp_tag_q
  );

  // ===========================================================================
  // Width timeout
  // ===========================================================================
  pyl_pwr_mgr_timer u_timeout (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .run_i    (ini_state_q == INI_WAIT),
      .restart_i(1'b0),
      .limit_i  (timeout_i),
      .expire_o (timeout)
  );

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    ini_state_d    = ini_state_q;
    rsp_state_d    = rsp_state_q;
    req_width_d    = req_width_q;
    req_tag_d      = req_tag_q;
    sent_width_d   = sent_width_q;
    sent_tag_d     = sent_tag_q;
    held_d         = held_q;
    rsp_width_d    = rsp_width_q;
    rsp_tag_d      = rsp_tag_q;
    rsp_switch_d   = rsp_switch_q;
    answered_d     = answered_q;
    answered_tag_d = answered_tag_q;
    tx_width_d     = tx_width_q;
    start_d        = start_q;
    ack_seen_d     = ack_seen_q;
    wait_up_d      = wait_up_q;

    // Initiator, a repeat keeps its tag
    unique case (ini_state_q)
      INI_LANES: if (req_lanes_ready) ini_state_d = INI_SEND;
      INI_SEND: begin
        if (msg_done_i && msg_code_i == pmsg_req(req_width_q, req_tag_q)) ini_state_d = INI_WAIT;
      end
      INI_WAIT:  if (timeout) ini_state_d = INI_LANES;
      default:   ;
    endcase

    // Held write goes out as a new request once the width is in force
    if (complete) begin
      tx_width_d  = req_width_q;
      ini_state_d = INI_IDLE;
      held_d      = 1'b0;
      if (held_q) start_d = 1'b1;
    end

    // Responder
    unique case (rsp_state_q)
      RSP_LANES: if (rsp_lanes_ready) rsp_state_d = RSP_SEND;
      RSP_SEND: begin
        if (ack_in_header) ack_seen_d = 1'b1;
        if (msg_done_i && msg_code_i == pmsg_ack(rsp_width_q, rsp_tag_q)) begin
          if (rsp_switch_q) begin
            rsp_state_d = RSP_SWITCH;
          end else begin
            rsp_state_d = RSP_IDLE;
            ack_seen_d  = 1'b0;
          end
        end
      end
      RSP_SWITCH: begin
        if (ack_seen_q || ack_in_header) begin
          tx_width_d  = rsp_width_q;
          rsp_state_d = RSP_IDLE;
          ack_seen_d  = 1'b0;
        end
      end
      default:   ;
    endcase

    // Received requests, taken only by an idle responder since the peer holds one at a time.
    // An ignored wider request clears the answered tag, because the peer sends it again for
    // the narrower width and that copy must be taken as new.
    if (take_req) begin
      if (repeat_req) begin
        rsp_state_d  = RSP_LANES;
        rsp_width_d  = rx_width;
        rsp_tag_d    = rx_tag;
        rsp_switch_d = 1'b0;
      end else if (wider_req) begin
        answered_d = 1'b0;
      end else begin
        if (drop_own) begin
          ini_state_d = req_offered ? INI_LANES : INI_IDLE;
          req_width_d = rx_width;
          held_d      = 1'b0;
          start_d     = 1'b0;
        end
        rsp_state_d    = RSP_LANES;
        rsp_width_d    = rx_width;
        rsp_tag_d      = rx_tag;
        rsp_switch_d   = 1'b1;
        answered_d     = 1'b1;
        answered_tag_d = rx_tag;
      end
    end

    // Keep the last request that left. A new tag toggles from it rather than from the last
    // request made, because one dropped before its flit started never reached the peer.
    if (sent_req) begin
      sent_width_d = sent_width;
      sent_tag_d   = sent_tag;
    end

    // New request after link-up or a TARGET_WIDTH write, held while one is outstanding
    if (start_q && start_allow_i && rsp_state_q == RSP_IDLE) begin
      start_d = 1'b0;
      if (complete) begin
        start_d = 1'b1;
      end else if (outstanding) begin
        held_d = !drop_own;
      end else if (target_width_i != tx_width_q) begin
        ini_state_d = INI_LANES;
        req_width_d = target_width_i;
        req_tag_d   = !sent_tag_d;
      end
    end
    if (link_up_event_i || target_width_wr_i) start_d = 1'b1;

    // The link-up start takes over a write that waited for the link
    if (link_up_event_i) wait_up_d = 1'b0;

    // Link down, the first request after link-up carries tag 0. A write not yet in force is
    // negotiated after link-up, so it keeps the width busy until then.
    if (!link_up_i) begin
      wait_up_d   = wait_up_q || target_width_wr_i || start_q || outstanding;
      ini_state_d = INI_IDLE;
      rsp_state_d = RSP_IDLE;
      sent_tag_d  = 1'b1;
      held_d      = 1'b0;
      answered_d  = 1'b0;
      tx_width_d  = WIDTH_X2;
      start_d     = 1'b0;
      ack_seen_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ini_state_q    <= INI_IDLE;
      rsp_state_q    <= RSP_IDLE;
      req_width_q    <= WIDTH_X2;
      req_tag_q      <= 1'b1;
      sent_width_q   <= WIDTH_X2;
      sent_tag_q     <= 1'b1;
      held_q         <= 1'b0;
      rsp_width_q    <= WIDTH_X2;
      rsp_tag_q      <= 1'b0;
      rsp_switch_q   <= 1'b0;
      answered_q     <= 1'b0;
      answered_tag_q <= 1'b0;
      tx_width_q     <= WIDTH_X2;
      start_q        <= 1'b0;
      ack_seen_q     <= 1'b0;
      wait_up_q      <= 1'b0;
    end else begin
      ini_state_q    <= ini_state_d;
      rsp_state_q    <= rsp_state_d;
      req_width_q    <= req_width_d;
      req_tag_q      <= req_tag_d;
      sent_width_q   <= sent_width_d;
      sent_tag_q     <= sent_tag_d;
      held_q         <= held_d;
      rsp_width_q    <= rsp_width_d;
      rsp_tag_q      <= rsp_tag_d;
      rsp_switch_q   <= rsp_switch_d;
      answered_q     <= answered_d;
      answered_tag_q <= answered_tag_d;
      tx_width_q     <= tx_width_d;
      start_q        <= start_d;
      ack_seen_q     <= ack_seen_d;
      wait_up_q      <= wait_up_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign req_valid_o = ini_state_q == INI_SEND;
  assign req_code_o  = pmsg_req(req_width_q, req_tag_q);
  assign ack_valid_o = rsp_state_q == RSP_SEND;
  assign ack_code_o  = pmsg_ack(rsp_width_q, rsp_tag_q);
  assign tx_width_o  = tx_width_q;
  assign busy_o      = outstanding || rsp_state_q != RSP_IDLE || change_waiting;

  always_comb begin
    lanes_o = '0;
    if (outstanding) lanes_o |= width_lanes(req_width_q);
    if (rsp_state_q != RSP_IDLE) lanes_o |= width_lanes(rsp_width_q);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_KNOWN(a_tx_width_known, tx_width_q)
  `PYL_ASSERT(a_width_legal, tx_width_q != 2'd3 && req_width_q != 2'd3 && rsp_width_q != 2'd3)
  `PYL_ASSERT(a_req_lanes_ready, $rose(req_valid_o) |-> $past(req_lanes_ready))
  `PYL_ASSERT(a_ack_lanes_ready, $rose(ack_valid_o) |-> $past(rsp_lanes_ready))
  `PYL_ASSERT(a_down_x2, !link_up_i |=> tx_width_q == WIDTH_X2)
  `PYL_ASSERT(a_held_outstanding, held_q |-> outstanding)
  `PYL_ASSERT(a_repeat_keeps_width,
              ack_valid_o && !rsp_switch_q && !complete && link_up_i |-> tx_width_d == tx_width_q)
  `PYL_ASSERT(a_tag_new_request, $changed(req_tag_q) |-> $past(!outstanding || !link_up_i))
  `PYL_ASSERT(a_tag_from_sent,
              link_up_i && sent_req && sent_tag == sent_tag_q |-> sent_width <= sent_width_q)
  `PYL_ASSERT(a_offered_kept,
              link_up_i && outstanding && req_offered && !complete |=> outstanding || !link_up_i)
  `PYL_ASSERT(a_retarget_narrower, outstanding && $past(outstanding) && $changed(req_width_q)
                                   |-> req_width_q < $past(req_width_q) && $stable(req_tag_q))
  `PYL_COVER(c_crossing_narrower, drop_own)
  `PYL_COVER(c_retargeted, drop_own && req_offered)
  `PYL_COVER(c_crossing_wider, take_req && !repeat_req && wider_req)
  `PYL_COVER(c_repeat_answered, take_req && repeat_req && outstanding)
  `PYL_COVER(c_held_discarded, drop_own && held_q)
  `PYL_COVER(c_stale_ack, rx_ack && !complete)
  `PYL_COVER(c_held_issued, complete && held_q)
  `PYL_COVER(c_timeout_repeat, timeout)
  `PYL_COVER(c_write_waits_link, wait_up_q && !link_up_i && change_waiting)

endmodule
