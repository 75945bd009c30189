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

    // Read transactions
    input  logic    rd_valid_i,
    output logic    rd_ready_o,
    input  rd_txn_t rd_i,

    // Non-posted write messages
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
  // Output register
  // ===========================================================================
  logic out_valid_d, out_valid_q;
  msg_beat_t out_beat_d, out_beat_q;
  logic out_append_d, out_append_q;
  tag_t out_tag_d, out_tag_q;
  logic out_free;

  assign out_free = !out_valid_q || np_ready_i;

  // ===========================================================================
  // Write transaction state
  // ===========================================================================
  logic lock_d, lock_q;
  logic lock_tagged_d, lock_tagged_q;
  tag_t lock_tag_d, lock_tag_q;
  logic drop_d, drop_q;
  logic prefer_wr_d, prefer_wr_q;

  logic wr_sop;
  logic wr_final;
  logic wr_start;
  logic wr_drop;
  logic wr_tagged;
  logic wr_local;
  logic wr_needs;
  logic wr_take;
  logic rd_can;
  logic wr_start_can;
  logic pick_wr;

  assign wr_sop    = wr_i.beat.sop;
  assign wr_final  = wr_i.beat.eop && wr_i.last_msg;
  assign wr_start  = !lock_q && wr_sop && wr_i.first_msg;
  assign wr_drop   = drop_q || (wr_sop && !session_up_i);
  assign wr_tagged = lock_q && lock_tagged_q;
  assign wr_local  = wr_drop && wr_final && !wr_tagged && wr_i.burst_last;

  always_comb begin
    if (wr_drop) begin
      wr_needs = !wr_local || (local_ready_i && !out_valid_q);
    end else begin
      wr_needs = out_free && (lock_q || tag_avail_i);
    end
  end

  assign room_slots_o = (TXN_SLOTS_W'(rd_i.axlen) + TXN_SLOTS_W'(1)) * TXN_SLOTS_W'(beat_slots(
      rd_i.size
  ));
  assign rd_can = rd_valid_i && session_up_i && !lock_q && out_free && tag_avail_i && room_ok_i;
  assign wr_start_can = wr_valid_i && wr_start && wr_needs;
  assign pick_wr = wr_start_can && (!rd_can || prefer_wr_q);

  assign wr_take = wr_valid_i && wr_needs && (lock_q || pick_wr);
  assign wr_ready_o = wr_take;
  assign rd_ready_o = rd_can && !pick_wr;

  assign local_valid_o = wr_valid_i && (lock_q || pick_wr) && wr_local && !out_valid_q;
  assign local_o = '{id: wr_i.id, beats_m1: '0};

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
    out_append_d  = out_append_q;
    out_tag_d     = out_tag_q;
    lock_d        = lock_q;
    lock_tagged_d = lock_tagged_q;
    lock_tag_d    = lock_tag_q;
    drop_d        = drop_q;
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
      out_append_d            = 1'b1;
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

    if (wr_take) begin
      if (wr_start) begin
        prefer_wr_d   = 1'b0;
        lock_tagged_d = !wr_drop;
        lock_tag_d    = tag_next_i;
      end
      lock_d = !wr_final;
      if (wr_drop) begin
        drop_d = 1'b1;
      end else begin
        out_valid_d  = 1'b1;
        out_beat_d   = wr_i.beat;
        out_append_d = wr_final;
        out_tag_d    = wr_start ? tag_next_i : lock_tag_q;
        if (wr_sop) begin
          out_beat_d.hdr[15:8] = TAG_FIELD_W'(out_tag_d);
        end
        out_beat_d.stamp = '0;
        out_beat_d.abort = 1'b0;
      end
      if (wr_start && !wr_drop) begin
        alloc_valid_o           = 1'b1;
        alloc_info_o.is_write   = 1'b1;
        alloc_info_o.id         = wr_i.id;
        alloc_info_o.relaxed    = wr_i.relaxed;
        alloc_info_o.burst_last = wr_i.burst_last;
      end
      if (wr_final && wr_i.burst_last) begin
        drop_d = 1'b0;
      end
    end
  end

  // A transaction's tag joins the issue list once its last message is queued
  assign append_valid_o = (out_valid_q && np_ready_i && out_append_q)
                        || (wr_take && wr_drop && wr_final && wr_tagged);
  assign append_tag_o = (out_valid_q && np_ready_i && out_append_q) ? out_tag_q : lock_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_append_q  <= 1'b0;
      out_tag_q     <= '0;
      lock_q        <= 1'b0;
      lock_tagged_q <= 1'b0;
      lock_tag_q    <= '0;
      drop_q        <= 1'b0;
      prefer_wr_q   <= 1'b0;
    end else begin
      out_valid_q   <= out_valid_d;
      out_append_q  <= out_append_d;
      out_tag_q     <= out_tag_d;
      lock_q        <= lock_d;
      lock_tagged_q <= lock_tagged_d;
      lock_tag_q    <= lock_tag_d;
      drop_q        <= drop_d;
      prefer_wr_q   <= prefer_wr_d;
    end
  end

  // Beat content, qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    out_beat_q <= out_beat_d;
  end

  assign np_valid_o = out_valid_q;
  assign np_beat_o  = out_beat_q;
  assign idle_o     = !out_valid_q;
  assign busy_o     = out_valid_q || lock_q || drop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_np, np_valid_o, np_ready_i, np_beat_o)
  `PYL_ASSERT(a_one_source, !(rd_ready_o && wr_take))
  `PYL_ASSERT(a_alloc_has_tag, alloc_valid_o |-> tag_avail_i)
  `PYL_ASSERT(a_local_taken, (local_valid_o && !local_ready_i) |-> !wr_take)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {np_valid_o, busy_o})
  `PYL_COVER(c_write_dropped, wr_take && wr_drop)
  `PYL_COVER(c_read_write_meet, rd_can && wr_start_can)

endmodule
