// =============================================================================
// pyl_tl_req_cpl.sv : Requester read completion intake
// =============================================================================

module pyl_tl_req_cpl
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
    output tag_t             lk_tag_o,
    input  logic       [1:0] lk_state_i,
    input  logic             lk_rx_done_i,
    input  tag_info_t        lk_info_i,
    input  logic       [4:0] lk_received_i,
    input  cbuf_addr_t       lk_base_i,

    // Tag updates
    output logic                     ik_active_o,
    output tag_t                     ik_tag_o,
    output logic                     up_valid_o,
    output tag_t                     up_tag_o,
    output logic [              3:0] up_beat_o,
    output logic [              4:0] up_nbeats_o,
    output logic                     up_last_o,
    output logic [      STAMP_W-1:0] up_stamp_o,
    output logic [2*CHUNK_SLOTS-1:0] up_resp_o,
    output logic                     late_last_o,
    output tag_t                     late_tag_o,
    output logic [       DATA_W-1:0] lead_o,

    // Completion buffer writes
    output logic  [CBUF_BANKS-1:0] wr_en_o,
    output logic  [CBUF_ROW_W-1:0] wr_row_o [CBUF_BANKS],
    output slot_t                  wr_data_o[CBUF_BANKS],

    output logic unexpected_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  typedef enum logic [1:0] {
    TAKE_GOOD,
    TAKE_LATE,
    TAKE_BAD
  } take_e;

  // ===========================================================================
  // Input register
  // ===========================================================================
  // The ready stays high out of reset; the intake keeps up at four slots a cycle.
  // The unit stays busy until the ready is set, because its clock is gated off
  // after reset and the first completion would otherwise meet a low ready.
  logic      ready_q;
  logic      in_valid_q;
  msg_beat_t in_q;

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
      in_q <= cpl_beat_i;
    end
  end

  assign cpl_ready_o = ready_q;

  // ===========================================================================
  // Header check
  // ===========================================================================
  cpl_hdr_t       hdr;
  logic     [2:0] spb;
  logic     [4:0] beat_end;
  logic           kind_ok;
  logic           good;
  logic           late;
  take_e          take_new;

  assign hdr = in_q.hdr;
  assign lk_tag_o = tag_t'(hdr.common.tag);

  // The chunk before this one may still be in the update register, so its
  // beats and its last flag are added to what the tag table shows.
  logic       pending_same;
  logic [4:0] received;
  logic       rx_done;

  assign pending_same = up_valid_o && up_tag_o == lk_tag_o;
  assign received = lk_received_i + (pending_same ? up_nbeats_o : 5'd0);
  assign rx_done = lk_rx_done_i || (pending_same && up_last_o);
  assign spb = beat_slots(lk_info_i.size);
  assign beat_end = 5'(hdr.common.beat) + hdr.common.nbeats;
  assign kind_ok = !lk_info_i.is_write && hdr.common.mtype == MSG_CPL_RD;

  always_comb begin
    good = lk_state_i == 2'd1 && !rx_done && kind_ok
        && hdr.common.tag[TAG_FIELD_W-1:TAG_W] == '0 && hdr.common.id == lk_info_i.id
        && hdr.common.nbeats != '0 && hdr.common.nbeats <= 5'(chunk_beats(lk_info_i.size)) &&
        5'(hdr.common.beat) == received && beat_end <= 5'(lk_info_i.axlen) + 5'd1 &&
        hdr.common.last == (beat_end == 5'(lk_info_i.axlen) + 5'd1);

    // A late chunk still has to lie inside its transaction. Its start is not
    // checked, because chunks taken after the retirement are not counted.
    late = lk_state_i == 2'd2 && !rx_done && kind_ok && hdr.common.tag[TAG_FIELD_W-1:TAG_W] == '0
        && hdr.common.nbeats != '0 && hdr.common.nbeats <= 5'(chunk_beats(lk_info_i.size)) &&
        beat_end <= 5'(lk_info_i.axlen) + 5'd1 &&
        hdr.common.last == (beat_end == 5'(lk_info_i.axlen) + 5'd1);
    take_new = good ? TAKE_GOOD : (late ? TAKE_LATE : TAKE_BAD);
  end

  // ===========================================================================
  // Message context
  // ===========================================================================
  logic ctx_active_d, ctx_active_q;
  take_e ctx_take_d, ctx_take_q;
  tag_t ctx_tag_d, ctx_tag_q;
  cbuf_addr_t ctx_base_d, ctx_base_q;
  logic [3:0] ctx_index_d, ctx_index_q;
  logic [3:0] ctx_limit_d, ctx_limit_q;
  logic [3:0] ctx_beat_d, ctx_beat_q;
  logic [4:0] ctx_nbeats_d, ctx_nbeats_q;
  logic ctx_last_d, ctx_last_q;
  logic [STAMP_W-1:0] ctx_stamp_d, ctx_stamp_q;
  logic [2*CHUNK_SLOTS-1:0] ctx_resp_d, ctx_resp_q;

  logic       sop_here;
  logic [3:0] index_after;
  logic       finish;

  assign sop_here = in_valid_q && in_q.sop;

  always_comb begin
    ctx_active_d = ctx_active_q;
    ctx_take_d   = ctx_take_q;
    ctx_tag_d    = ctx_tag_q;
    ctx_base_d   = ctx_base_q;
    ctx_index_d  = ctx_index_q;
    ctx_limit_d  = ctx_limit_q;
    ctx_beat_d   = ctx_beat_q;
    ctx_nbeats_d = ctx_nbeats_q;
    ctx_last_d   = ctx_last_q;
    ctx_stamp_d  = ctx_stamp_q;
    ctx_resp_d   = ctx_resp_q;

    if (sop_here) begin
      ctx_active_d = 1'b1;
      ctx_take_d   = take_new;
      ctx_tag_d    = lk_tag_o;
      ctx_base_d   = lk_base_i + cbuf_addr_t'(5'(hdr.common.beat) * 5'(spb));
      ctx_index_d  = '0;
      ctx_limit_d  = 4'(hdr.common.nbeats * 5'(spb));
      ctx_beat_d   = hdr.common.beat;
      ctx_nbeats_d = hdr.common.nbeats;
      ctx_last_d   = hdr.common.last;
      ctx_stamp_d  = in_q.stamp;
      ctx_resp_d   = hdr.resp[2*CHUNK_SLOTS-1:0];
    end
    if (in_valid_q && (ctx_active_q || in_q.sop)) begin
      ctx_index_d = ctx_index_d + 4'(in_q.count);
    end
    if (finish) begin
      ctx_active_d = 1'b0;
    end
  end

  assign index_after = ctx_index_d;
  assign finish      = in_valid_q && in_q.eop && (ctx_active_q || in_q.sop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q <= 1'b0;
      ctx_take_q   <= TAKE_BAD;
      ctx_tag_q    <= '0;
      ctx_base_q   <= '0;
      ctx_index_q  <= '0;
      ctx_limit_q  <= '0;
      ctx_beat_q   <= '0;
      ctx_nbeats_q <= '0;
      ctx_last_q   <= 1'b0;
      ctx_stamp_q  <= '0;
      ctx_resp_q   <= '0;
    end else begin
      ctx_active_q <= ctx_active_d;
      ctx_take_q   <= ctx_take_d;
      ctx_tag_q    <= ctx_tag_d;
      ctx_base_q   <= ctx_base_d;
      ctx_index_q  <= ctx_index_d;
      ctx_limit_q  <= ctx_limit_d;
      ctx_beat_q   <= ctx_beat_d;
      ctx_nbeats_q <= ctx_nbeats_d;
      ctx_last_q   <= ctx_last_d;
      ctx_stamp_q  <= ctx_stamp_d;
      ctx_resp_q   <= ctx_resp_d;
    end
  end

  // ===========================================================================
  // Data slots to the completion buffer
  // ===========================================================================
  // Slot s of this beat is data slot index + s, placed at the chunk's base
  // plus that index. Four consecutive slots hit four banks.
  logic [3:0] index_now;

  assign index_now = in_q.sop ? 4'd0 : ctx_index_q;

  always_comb begin
    wr_en_o = '0;
    for (int b = 0; b < CBUF_BANKS; b++) begin
      wr_row_o[b]  = '0;
      wr_data_o[b] = '0;
    end
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      logic [4:0] data_index;
      cbuf_addr_t addr;
      data_index = 5'(index_now) + 5'(s);
      addr = ctx_base_d + cbuf_addr_t'(data_index);
      if (in_valid_q && (ctx_active_q || in_q.sop) && ctx_take_d == TAKE_GOOD
          && s < int'(in_q.count) && data_index < 5'(ctx_limit_d)) begin
        wr_en_o[addr[1:0]]   = 1'b1;
        wr_row_o[addr[1:0]]  = addr[CBUF_ADDR_W-1:2];
        wr_data_o[addr[1:0]] = in_q.slots[s];
      end
    end
  end

  // ===========================================================================
  // Chunk end
  // ===========================================================================
  // The chunk's update leaves from a register, so the checks above and the
  // tag table and response path behind it fall in separate cycles. Its data
  // slots are already in the completion buffer by then.
  logic count_ok;
  logic up_valid_d;

  assign count_ok   = index_after == ctx_limit_d;
  assign up_valid_d = finish && !in_q.abort && ctx_take_d == TAKE_GOOD && count_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_valid_o <= 1'b0;
    end else begin
      up_valid_o <= up_valid_d;
    end
  end

  // Update fields, qualified by up_valid_o
  always_ff @(posedge clk_i) begin
    if (up_valid_d) begin
      up_tag_o    <= ctx_tag_d;
      up_beat_o   <= ctx_beat_d;
      up_nbeats_o <= ctx_nbeats_d;
      up_last_o   <= ctx_last_d;
      up_stamp_o  <= ctx_stamp_d;
      up_resp_o   <= ctx_resp_d;
    end
  end

  assign late_last_o = finish && !in_q.abort && ctx_take_d == TAKE_LATE && ctx_last_d;
  assign late_tag_o  = ctx_tag_d;

  // First beat of the message, placed on its lanes, for a beat served
  // without the buffer. It holds until the next message starts, which is no
  // earlier than the cycle of the update.
  logic [       5:0] lead_lane;
  logic [DATA_W-1:0] lead_d;

  assign lead_lane = beat_lane(
      lk_info_i.lane0, hdr.common.beat, lk_info_i.size, lk_info_i.wrap_mask
  );

  always_comb begin
    logic [DATA_W-1:0] first_slots;
    logic [DATA_W-1:0] rotated;
    logic [STRB_W-1:0] window;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      first_slots[s*SLOT_W+:SLOT_W] = in_q.slots[s];
    end
    rotated = rotate_bytes(first_slots, lead_lane);
    window  = beat_window(lead_lane, lk_info_i.size);
    for (int b = 0; b < STRB_W; b++) begin
      lead_d[b*8+:8] = window[b] ? rotated[b*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop_here) begin
      lead_o <= lead_d;
    end
  end

  assign ik_active_o = (in_valid_q && in_q.sop) || ctx_active_q;
  assign ik_tag_o    = ctx_tag_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unexpected_o <= 1'b0;
    end else begin
      // A completion that meets a session end belongs to the old session and
      // is dropped without a count
      unexpected_o <= finish && !in_q.abort && session_up_i
                   && (ctx_take_d == TAKE_BAD || (ctx_take_d == TAKE_GOOD && !count_ok));
    end
  end

  // Fields the intake does not check
  logic unused_fields;
  assign unused_fields = ^{lk_info_i.relaxed, lk_info_i.burst_last, hdr.reserved_hi,
                           hdr.reserved_lo};

  assign busy_o = !ready_q || in_valid_q || ctx_active_q || unexpected_o || up_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_ready_high, cpl_valid_i |-> cpl_ready_o)
  `PYL_ASSERT(a_count,
              in_valid_q |-> (in_q.sop || in_q.count != '0) && 32'(in_q.count) <= BEAT_SLOTS)
  `PYL_ASSERT(a_sop_starts, (in_valid_q && !in_q.sop) |-> ctx_active_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {cpl_ready_o, up_valid_o, late_last_o, unexpected_o})
  `PYL_COVER(c_late, late_last_o)
  `PYL_COVER(c_unexpected, unexpected_o)

endmodule
