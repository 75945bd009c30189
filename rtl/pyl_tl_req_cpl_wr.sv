// =============================================================================
// pyl_tl_req_cpl_wr.sv : Requester write completion intake
// =============================================================================

module pyl_tl_req_cpl_wr
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic session_up_i,

    input  logic      cpl_valid_i,
    output logic      cpl_ready_o,
    input  msg_beat_t cpl_beat_i,

    // Tag lookup
    output tag_t            lk_tag_o,
    input  logic      [1:0] lk_state_i,
    input  logic            lk_rx_done_i,
    input  tag_info_t       lk_info_i,

    // Tag update
    output logic               ik_active_o,
    output tag_t               ik_tag_o,
    output logic               up_valid_o,
    output tag_t               up_tag_o,
    output logic [STAMP_W-1:0] up_stamp_o,
    output logic [        1:0] up_resp_o,
    output logic               late_last_o,
    output tag_t               late_tag_o,

    output logic unexpected_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The ready stays high out of reset, and every beat is a whole completion.
  // The unit stays busy until the ready is set, because its clock is gated off
  // after reset and the first completion would otherwise meet a low ready.
  logic                   ready_q;
  logic                   in_valid_q;
  cpl_hdr_t               in_hdr_q;
  logic     [STAMP_W-1:0] in_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      in_valid_q <= cpl_valid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i && ready_q) begin
      in_hdr_q   <= cpl_beat_i.hdr;
      in_stamp_q <= cpl_beat_i.stamp;
    end
  end

  assign cpl_ready_o = ready_q;

  // ===========================================================================
  // Header check
  // ===========================================================================
  // The completion before this one may still be in the update register, so
  // its tag counts as done.
  logic pending_same;
  logic rx_done;
  logic fields_ok;
  logic good;
  logic late;

  assign lk_tag_o = tag_t'(in_hdr_q.common.tag);
  assign pending_same = up_valid_o && up_tag_o == lk_tag_o;
  assign rx_done = lk_rx_done_i || pending_same;
  assign fields_ok    = lk_info_i.is_write && in_hdr_q.common.mtype == MSG_CPL_WR
                     && in_hdr_q.common.tag[TAG_FIELD_W-1:TAG_W] == '0 && in_hdr_q.common.last
                     && !rx_done;
  assign good = in_valid_q && fields_ok && lk_state_i == 2'd1 && in_hdr_q.common.id == lk_info_i.id;
  assign late = in_valid_q && fields_ok && lk_state_i == 2'd2;

  // ===========================================================================
  // Update
  // ===========================================================================
  // The update leaves from a register, as on the read side, so the check and
  // the tag table and B return behind it fall in separate cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_valid_o   <= 1'b0;
      unexpected_o <= 1'b0;
    end else begin
      up_valid_o   <= good;
      // A completion that meets a session end belongs to the old session and
      // is dropped without a count
      unexpected_o <= in_valid_q && !good && !late && session_up_i;
    end
  end

  // Update fields, qualified by up_valid_o
  always_ff @(posedge clk_i) begin
    if (good) begin
      up_tag_o   <= lk_tag_o;
      up_stamp_o <= in_stamp_q;
      up_resp_o  <= in_hdr_q.resp[1:0];
    end
  end

  assign late_last_o = late;
  assign late_tag_o  = lk_tag_o;
  assign ik_active_o = in_valid_q;
  assign ik_tag_o    = lk_tag_o;

  // Fields the intake does not check
  logic unused_fields;
  assign unused_fields = ^{cpl_beat_i.slots, cpl_beat_i.count, cpl_beat_i.sop, cpl_beat_i.eop,
                           cpl_beat_i.abort, in_hdr_q.reserved_hi, in_hdr_q.resp[31:2],
                           in_hdr_q.reserved_lo, in_hdr_q.common.qos, in_hdr_q.common.relaxed,
                           in_hdr_q.common.strb, in_hdr_q.common.nbeats, in_hdr_q.common.beat,
                           in_hdr_q.common.len, lk_info_i.size, lk_info_i.lane0,
                           lk_info_i.wrap_mask, lk_info_i.axlen, lk_info_i.relaxed,
                           lk_info_i.burst_last};

  assign busy_o = !ready_q || in_valid_q || unexpected_o || up_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_ready_high, cpl_valid_i |-> cpl_ready_o)
  `PYL_ASSERT(a_one_beat,
              cpl_valid_i |-> cpl_beat_i.sop && cpl_beat_i.eop && cpl_beat_i.count == '0)
  `PYL_ASSERT(a_no_abort, cpl_valid_i |-> !cpl_beat_i.abort)
  `PYL_ASSERT(a_good_or_late, !(good && late))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {cpl_ready_o, up_valid_o, late_last_o, unexpected_o})
  `PYL_COVER(c_late, late_last_o)
  `PYL_COVER(c_unexpected, unexpected_o)
  `PYL_COVER(c_back_to_back, good && up_valid_o)

endmodule
