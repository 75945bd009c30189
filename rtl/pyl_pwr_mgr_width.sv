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
  width_e     rsp_width_q;
  width_e     rsp_width_d;
  width_e     tx_width_q;
  width_e     tx_width_d;
  logic       start_q;
  logic       start_d;
  logic       ack_seen_q;
  logic       ack_seen_d;

  logic       rx_req;
  logic       rx_ack;
  width_e     rx_width;
  logic       req_lanes_ready;
  logic       rsp_lanes_ready;
  logic       ack_in_header;
  logic       timeout;

  // ===========================================================================
  // Message decode
  // ===========================================================================
  // REQ_X8/ACK_X8 end in 01, x4 in 10, x2 in 11, so the width is 3 minus that
  assign rx_req   = pmsg_rx_valid_i && link_up_i && pmsg_rx_i[3:2] == 2'b00
                 && pmsg_rx_i[1:0] != 2'b00;
  assign rx_ack   = pmsg_rx_valid_i && link_up_i && pmsg_rx_i[3:2] == 2'b01
                 && pmsg_rx_i[1:0] != 2'b00;
  assign rx_width = width_e'(2'd3 - pmsg_rx_i[1:0]);

  logic unused_fields;
  assign unused_fields = ^{sent_hdr_i.slots, sent_hdr_i.first, sent_hdr_i.credit, sent_hdr_i.nak,
                           sent_hdr_i.ack, sent_hdr_i.seq};

  assign req_lanes_ready = (lane_ready_i & width_lanes(req_width_q)) == width_lanes(req_width_q);
  assign rsp_lanes_ready = (lane_ready_i & width_lanes(rsp_width_q)) == width_lanes(rsp_width_q);
  assign ack_in_header   = sent_valid_i && sent_hdr_i.ftype != FLIT_INIT
                        && sent_hdr_i.pmsg == pmsg_ack(
      rsp_width_q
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
    ini_state_d = ini_state_q;
    rsp_state_d = rsp_state_q;
    req_width_d = req_width_q;
    rsp_width_d = rsp_width_q;
    tx_width_d  = tx_width_q;
    start_d     = start_q;
    ack_seen_d  = ack_seen_q;

    // Initiator
    unique case (ini_state_q)
      INI_LANES: if (req_lanes_ready) ini_state_d = INI_SEND;
      INI_SEND:  if (msg_done_i && msg_code_i == pmsg_req(req_width_q)) ini_state_d = INI_WAIT;
      INI_WAIT:  if (timeout) ini_state_d = INI_LANES;
      default:   ;
    endcase

    if (rx_ack && ini_state_q != INI_IDLE && rx_width == req_width_q) begin
      tx_width_d  = req_width_q;
      ini_state_d = INI_IDLE;
    end

    // Responder
    unique case (rsp_state_q)
      RSP_LANES: if (rsp_lanes_ready) rsp_state_d = RSP_SEND;
      RSP_SEND: begin
        if (ack_in_header) ack_seen_d = 1'b1;
        if (msg_done_i && msg_code_i == pmsg_ack(rsp_width_q)) rsp_state_d = RSP_SWITCH;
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

    // Requests that meet, the narrower one wins
    if (rx_req && !(ini_state_q != INI_IDLE && rx_width > req_width_q)) begin
      if (ini_state_q != INI_IDLE && rx_width < req_width_q) begin
        ini_state_d = INI_IDLE;
      end
      if (rsp_state_q == RSP_IDLE || rsp_state_q == RSP_LANES) begin
        rsp_state_d = RSP_LANES;
        rsp_width_d = rx_width;
      end
    end

    // New request after link-up or a TARGET_WIDTH write
    if (start_q && start_allow_i) begin
      start_d = 1'b0;
      if (ini_state_q == INI_IDLE ? target_width_i != tx_width_q
                                  : target_width_i != req_width_q) begin
        ini_state_d = INI_LANES;
        req_width_d = target_width_i;
      end
    end
    if (link_up_event_i || target_width_wr_i) start_d = 1'b1;

    // Link down
    if (!link_up_i) begin
      ini_state_d = INI_IDLE;
      rsp_state_d = RSP_IDLE;
      tx_width_d  = WIDTH_X2;
      start_d     = 1'b0;
      ack_seen_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ini_state_q <= INI_IDLE;
      rsp_state_q <= RSP_IDLE;
      req_width_q <= WIDTH_X2;
      rsp_width_q <= WIDTH_X2;
      tx_width_q  <= WIDTH_X2;
      start_q     <= 1'b0;
      ack_seen_q  <= 1'b0;
    end else begin
      ini_state_q <= ini_state_d;
      rsp_state_q <= rsp_state_d;
      req_width_q <= req_width_d;
      rsp_width_q <= rsp_width_d;
      tx_width_q  <= tx_width_d;
      start_q     <= start_d;
      ack_seen_q  <= ack_seen_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign req_valid_o = ini_state_q == INI_SEND;
  assign req_code_o  = pmsg_req(req_width_q);
  assign ack_valid_o = rsp_state_q == RSP_SEND;
  assign ack_code_o  = pmsg_ack(rsp_width_q);
  assign tx_width_o  = tx_width_q;
  assign busy_o      = start_q || ini_state_q != INI_IDLE || rsp_state_q != RSP_IDLE;

  always_comb begin
    lanes_o = '0;
    if (ini_state_q != INI_IDLE) lanes_o |= width_lanes(req_width_q);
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
  `PYL_COVER(c_crossing_narrower, rx_req && ini_state_q != INI_IDLE && rx_width < req_width_q)
  `PYL_COVER(c_crossing_wider, rx_req && ini_state_q != INI_IDLE && rx_width > req_width_q)
  `PYL_COVER(c_timeout_repeat, timeout)

endmodule
