// =============================================================================
// pyl_tl_req_np.sv : Requester NP port arbiter and tag patch
// =============================================================================

module pyl_tl_req_np
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic session_up_i,
    input logic session_end_i,

    // Read transactions
    input  logic                      rd_valid_i,
    output logic                      rd_ready_o,
    input  rd_txn_t                   rd_i,
    input  logic    [TXN_SLOTS_W-1:0] rd_slots_i,

    // Non-posted write message about to load in the chunker's output stage
    input  logic    wr_offer_i,
    input  wr_msg_t wr_offer_msg_i,
    output logic    wr_grant_o,

    // Non-posted write beats held in that stage
    input  logic   wr_valid_i,
    output logic   wr_ready_o,
    input  wr_np_t wr_i,

    // NP port
    output logic      np_valid_o,
    input  logic      np_ready_i,
    output msg_beat_t np_beat_o,

    // Tags and room
    input  logic                        tag_avail_i,
    input  tag_t                        tag_next_i,
    input  logic                        room_ok_i,
    output logic      [TXN_SLOTS_W-1:0] room_slots_o,
    output logic                        alloc_valid_o,
    output logic                        alloc_read_o,
    output tag_info_t                   alloc_info_o,
    output logic                        append_valid_o,
    output tag_t                        append_tag_o,

    // Write burst answered locally
    output logic   local_valid_o,
    input  logic   local_ready_i,
    output local_t local_o,

    output logic idle_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Read output register
  // ===========================================================================
  logic out_valid_d, out_valid_q;
  msg_beat_t out_beat_d, out_beat_q;
  tag_t out_tag_d, out_tag_q;

  // ===========================================================================
  // Write transaction state
  // ===========================================================================
  logic lock_d, lock_q;
  logic lock_tagged_d, lock_tagged_q;
  tag_t lock_tag_d, lock_tag_q;
  logic drop_d, drop_q;
  logic msg_drop_d, msg_drop_q;
  logic burst_open_d, burst_open_q;
  logic prefer_wr_d, prefer_wr_q;

  // ===========================================================================
  // Write beats in the output stage
  // ===========================================================================
  // A write message is shown straight from the chunker's output stage, with
  // the tag that was taken when it loaded there.
  logic      wr_show;
  logic      wr_final;
  logic      wr_local;
  logic      wr_gone;
  logic      port_free;
  msg_beat_t wr_beat;

  assign wr_show  = wr_valid_i && !msg_drop_q;
  assign wr_final = wr_i.beat.eop && wr_i.msg.last_msg;
  assign wr_local = wr_valid_i && msg_drop_q && wr_final && !lock_tagged_q && wr_i.msg.burst_last;

  // A message dropped at its load still passes the output stage, and its beats
  // are taken here without reaching the port.
  always_comb begin
    if (!msg_drop_q) begin
      wr_ready_o = np_ready_i;
    end else if (wr_local) begin
      wr_ready_o = local_ready_i && !out_valid_q;
    end else begin
      wr_ready_o = 1'b1;
    end
  end

  assign wr_gone = wr_valid_i && wr_ready_o && wr_i.beat.eop;
  assign port_free = (!out_valid_q || np_ready_i) && (!wr_valid_i || wr_gone);

  assign local_valid_o = wr_local && !out_valid_q;
  assign local_o = '{id: wr_i.msg.id, beats_m1: '0};

  always_comb begin
    wr_beat = wr_i.beat;
    if (wr_i.beat.sop) begin
      wr_beat.hdr[15:8] = TAG_FIELD_W'(lock_tag_q);
    end
  end

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  logic wr_start;
  logic wr_drop;
  logic wr_start_can;
  logic wr_next;
  logic rd_can;
  logic pick_wr;

  assign wr_start = !lock_q && wr_offer_msg_i.first_msg;
  assign wr_drop = drop_q || !session_up_i;

  assign room_slots_o = rd_slots_i;
  assign rd_can = rd_valid_i && session_up_i && !lock_q && port_free && tag_avail_i && room_ok_i;
  assign wr_start_can = wr_offer_i && wr_start && (wr_drop || (port_free && tag_avail_i));
  assign wr_next = wr_offer_i && lock_q && (wr_drop || port_free);
  assign pick_wr = wr_start_can && (!rd_can || prefer_wr_q);

  assign wr_grant_o = pick_wr || wr_next;
  assign rd_ready_o = rd_can && !pick_wr;

  // ===========================================================================
  // Read header
  // ===========================================================================
  req_hdr_t rd_hdr;

  always_comb begin
    rd_hdr                = '0;
    rd_hdr.common.mtype   = MSG_NP_RD;
    rd_hdr.common.tag     = TAG_FIELD_W'(tag_next_i);
    rd_hdr.common.id      = rd_i.id;
    rd_hdr.common.relaxed = rd_i.relaxed;
    rd_hdr.common.qos     = rd_i.qos;
    rd_hdr.axlen          = rd_i.axlen;
    rd_hdr.size           = rd_i.size;
    rd_hdr.burst          = rd_i.burst;
    rd_hdr.cache          = rd_i.cache;
    rd_hdr.prot           = rd_i.prot;
    rd_hdr.addr           = rd_i.addr;
  end

  // ===========================================================================
  // Load and allocation
  // ===========================================================================
  always_comb begin
    out_valid_d   = out_valid_q;
    out_beat_d    = out_beat_q;
    out_tag_d     = out_tag_q;
    lock_d        = lock_q;
    lock_tagged_d = lock_tagged_q;
    lock_tag_d    = lock_tag_q;
    drop_d        = drop_q;
    msg_drop_d    = msg_drop_q;
    burst_open_d  = burst_open_q;
    prefer_wr_d   = prefer_wr_q;
    alloc_valid_o = 1'b0;
    alloc_read_o  = 1'b0;
    alloc_info_o  = '0;

    if (out_valid_q && np_ready_i) begin
      out_valid_d = 1'b0;
    end

    if (rd_ready_o) begin
      out_valid_d             = 1'b1;
      out_beat_d              = '0;
      out_beat_d.hdr          = rd_hdr;
      out_beat_d.sop          = 1'b1;
      out_beat_d.eop          = 1'b1;
      out_tag_d               = tag_next_i;
      prefer_wr_d             = 1'b1;
      alloc_valid_o           = 1'b1;
      alloc_read_o            = 1'b1;
      alloc_info_o.id         = rd_i.id;
      alloc_info_o.size       = rd_i.size;
      alloc_info_o.lane0      = align_lane(rd_i.addr[5:0], rd_i.size);
      alloc_info_o.wrap_mask  = wrap_mask(rd_i.burst, rd_i.size, rd_i.axlen);
      alloc_info_o.axlen      = rd_i.axlen;
      alloc_info_o.relaxed    = rd_i.relaxed;
      alloc_info_o.burst_last = rd_i.burst_last;
    end

    if (wr_grant_o) begin
      if (wr_start) begin
        prefer_wr_d   = 1'b0;
        lock_tagged_d = !wr_drop;
        lock_tag_d    = tag_next_i;
      end
      if (wr_start && !wr_drop) begin
        alloc_valid_o           = 1'b1;
        alloc_info_o.is_write   = 1'b1;
        alloc_info_o.id         = wr_offer_msg_i.id;
        alloc_info_o.relaxed    = wr_offer_msg_i.relaxed;
        alloc_info_o.burst_last = wr_offer_msg_i.burst_last;
      end
      lock_d       = !wr_offer_msg_i.last_msg;
      msg_drop_d   = wr_drop;
      burst_open_d = !(wr_offer_msg_i.last_msg && wr_offer_msg_i.burst_last);
      if (wr_drop) begin
        drop_d = 1'b1;
      end
      if (wr_offer_msg_i.last_msg && wr_offer_msg_i.burst_last) begin
        drop_d = 1'b0;
      end
    end

    // Session end. The rest of an open burst is dropped. A message already
    // shown on the port stays there until it is taken, and the transmitter
    // drops it, because a request waiting at the end counts as not sent.
    // The burst is judged after this cycle's grant, so a burst whose last
    // message is granted at the end leaves no drop for the next burst.
    if (session_end_i && burst_open_d) begin
      drop_d = 1'b1;
    end
  end

  // A transaction's tag joins the issue list once its last message is queued
  logic rd_append;
  logic wr_append;

  assign rd_append      = out_valid_q && np_ready_i;
  assign wr_append      = wr_valid_i && wr_ready_o && wr_final && lock_tagged_q;
  assign append_valid_o = rd_append || wr_append;
  assign append_tag_o   = rd_append ? out_tag_q : lock_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_tag_q     <= '0;
      lock_q        <= 1'b0;
      lock_tagged_q <= 1'b0;
      lock_tag_q    <= '0;
      drop_q        <= 1'b0;
      msg_drop_q    <= 1'b0;
      burst_open_q  <= 1'b0;
      prefer_wr_q   <= 1'b0;
    end else begin
      out_valid_q   <= out_valid_d;
      out_tag_q     <= out_tag_d;
      lock_q        <= lock_d;
      lock_tagged_q <= lock_tagged_d;
      lock_tag_q    <= lock_tag_d;
      drop_q        <= drop_d;
      msg_drop_q    <= msg_drop_d;
      burst_open_q  <= burst_open_d;
      prefer_wr_q   <= prefer_wr_d;
    end
  end

  // Beat content, qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    out_beat_q <= out_beat_d;
  end

  assign np_valid_o = out_valid_q || wr_show;
  assign np_beat_o  = out_valid_q ? out_beat_q : wr_beat;
  // A dropped message of a tagged transaction is not idle either, because
  // its tag joins the issue list only as the last beat leaves.
  assign idle_o     = !np_valid_o && !(wr_valid_i && lock_tagged_q);
  assign busy_o     = out_valid_q || lock_q || drop_q || burst_open_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_np, np_valid_o, np_ready_i, np_beat_o)
  `PYL_ASSERT(a_one_owner, !(out_valid_q && wr_show))
  `PYL_ASSERT(a_one_source, !(rd_ready_o && wr_grant_o))
  `PYL_ASSERT(a_one_append, !(rd_append && wr_append))
  `PYL_ASSERT(a_offer_in_place, wr_offer_i |-> lock_q != wr_offer_msg_i.first_msg)
  `PYL_ASSERT(a_shown_tagged, wr_show |-> lock_tagged_q)
  `PYL_ASSERT(a_alloc_has_tag, alloc_valid_o |-> tag_avail_i)
  `PYL_ASSERT(a_local_taken, (local_valid_o && !local_ready_i) |-> !wr_ready_o)
  `PYL_ASSERT(a_drop_in_burst, drop_q |-> burst_open_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {np_valid_o, wr_grant_o, busy_o})
  `PYL_COVER(c_write_dropped, wr_grant_o && wr_drop)
  `PYL_COVER(c_read_write_meet, rd_can && wr_start_can)
  `PYL_COVER(c_read_after_write, rd_ready_o && wr_gone)
  `PYL_COVER(c_read_held_at_end, session_end_i && out_valid_q && !np_ready_i)
  `PYL_COVER(c_write_held_at_end, session_end_i && wr_show && !np_ready_i)
  `PYL_COVER(c_burst_cut, session_end_i && burst_open_q)
  `PYL_COVER(
      c_end_at_burst_close,
      session_end_i && burst_open_q && wr_grant_o && wr_offer_msg_i.last_msg && wr_offer_msg_i.burst_last)

endmodule
