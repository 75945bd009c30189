// =============================================================================
// pyl_tl_cpl_wr.sv : Completer write issue and lane placement
// =============================================================================

module pyl_tl_cpl_wr
  import pyl_tl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        p_valid_i,
    input  msg_beat_t                   p_beat_i,
    output logic                        p_pop_o,
    input  logic                        np_valid_i,
    input  msg_beat_t                   np_beat_i,
    input  logic                        np_go_i,
    output logic                        np_pop_o,
    input  logic                        stale_i,
    input  logic                        fifo_room_i,
    output logic                        push_o,
    output logic                        push_posted_o,
    output logic      [TAG_FIELD_W-1:0] push_tag_o,
    output logic      [   ID_MAX_W-1:0] push_id_o,
    output logic                        push_relaxed_o,
    output logic                        push_stale_o,
    output logic                        aw_valid_o,
    input  logic                        aw_ready_i,
    output axi_ax_t                     aw_o,
    output logic                        w_valid_o,
    input  logic                        w_ready_i,
    output axi_w_t                      w_o,
    output logic                        active_o
);

  `include "pyl_assert.svh"

  localparam int unsigned LEFT_SLOTS = BEAT_SLOTS;
  localparam int unsigned VIEW_SLOTS = LEFT_SLOTS + BEAT_SLOTS;
  localparam int unsigned LANE_W = $clog2(DATA_BYTES);

  typedef logic [SLOT_BYTES-1:0] slot_strb_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [3:0] beat_idx_t;
  typedef logic [3:0] slot_cnt_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Transaction
  logic active_d, active_q;
  logic src_np_d, src_np_q;
  logic prefer_np_d, prefer_np_q;
  logic [2:0] size_d, size_q;
  logic [1:0] burst_d, burst_q;
  beat_idx_t len_d, len_q;
  beat_idx_t wbeat_d, wbeat_q;
  lane_t off_d, off_q;
  lane_t wrap_mask_d, wrap_mask_q;

  // Chunk
  logic [SLOT_W-1:0] chunk_strb_d, chunk_strb_q;
  slot_cnt_t chunk_slot_d, chunk_slot_q;

  // Slots left over from the last beat taken
  slot_t [LEFT_SLOTS-1:0] left_d, left_q;
  slot_strb_t [LEFT_SLOTS-1:0] left_strb_d, left_strb_q;
  slot_cnt_t left_cnt_d, left_cnt_q;

  // Outputs
  logic aw_valid_d, aw_valid_q;
  axi_ax_t aw_d, aw_q;
  logic w_valid_d, w_valid_q;
  axi_w_t w_d, w_q;

  // ===========================================================================
  // Stream heads
  // ===========================================================================
  req_hdr_t p_hdr;
  req_hdr_t np_hdr;
  hdr_common_t src_hdr;
  req_hdr_t start_hdr;
  msg_beat_t src_beat;
  msg_beat_t start_beat;
  logic src_valid;
  logic p_cand;
  logic np_cand;
  logic pick_np;

  assign p_hdr = req_hdr_t'(p_beat_i.hdr);
  assign np_hdr = req_hdr_t'(np_beat_i.hdr);

  assign src_beat = src_np_q ? np_beat_i : p_beat_i;
  assign src_valid = src_np_q ? np_valid_i : p_valid_i;
  assign src_hdr = src_np_q ? np_hdr.common : p_hdr.common;

  assign p_cand = p_valid_i && p_beat_i.sop && p_hdr.common.mtype == MSG_P_WR;
  assign np_cand = np_valid_i && np_beat_i.sop && np_hdr.common.mtype == MSG_NP_WR && np_go_i;
  assign pick_np = np_cand && (!p_cand || prefer_np_q);

  assign start_beat = pick_np ? np_beat_i : p_beat_i;
  assign start_hdr = pick_np ? np_hdr : p_hdr;

  // ===========================================================================
  // Incoming data slots
  // ===========================================================================
  // A beat of the transaction in progress: data, or the header of a further
  // chunk. A request header on the stream belongs to the next transaction.
  logic ours;
  logic in_skip;
  slot_cnt_t in_cnt;
  logic [SLOT_W-1:0] in_chunk_strb;
  slot_cnt_t in_base;
  slot_t [BEAT_SLOTS-1:0] in_slot;
  slot_strb_t [BEAT_SLOTS-1:0] in_strb;

  assign ours = active_q && src_valid && (!src_beat.sop
                || src_hdr.mtype == MSG_P_DATA || src_hdr.mtype == MSG_NP_DATA);

  // The strobe slot of a header beat is not data
  assign in_skip = src_beat.sop && src_hdr.strb;
  assign in_cnt = slot_cnt_t'(src_beat.count) - slot_cnt_t'(in_skip);
  assign in_chunk_strb = !src_beat.sop ? chunk_strb_q
                       : src_hdr.strb ? src_beat.slots[0] : {SLOT_W{1'b1}};
  assign in_base = src_beat.sop ? '0 : chunk_slot_q;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      in_slot[s] = '0;
      in_strb[s] = '0;
      if (s + int'(in_skip) < BEAT_SLOTS) begin
        in_slot[s] = src_beat.slots[s+int'(in_skip)];
      end
      if (int'(in_base) + s < CHUNK_SLOTS) begin
        in_strb[s] = in_chunk_strb[(int'(in_base)+s)*SLOT_BYTES+:SLOT_BYTES];
      end
    end
  end

  // ===========================================================================
  // Slot view and W beat
  // ===========================================================================
  slot_t [VIEW_SLOTS-1:0] view_slot;
  slot_strb_t [VIEW_SLOTS-1:0] view_strb;
  slot_cnt_t k_slots;
  slot_cnt_t view_cnt;
  logic w_free;
  logic w_load;
  logic take_cont;
  logic finishing;

  assign k_slots = slot_cnt_t'(beat_slots(size_q));
  assign w_free  = !w_valid_q || w_ready_i;

  always_comb begin
    for (int s = 0; s < VIEW_SLOTS; s++) begin
      if (s < int'(left_cnt_q)) begin
        view_slot[s] = left_q[s%LEFT_SLOTS];
        view_strb[s] = left_strb_q[s%LEFT_SLOTS];
      end else if (s - int'(left_cnt_q) < BEAT_SLOTS) begin
        view_slot[s] = in_slot[(s-int'(left_cnt_q))%BEAT_SLOTS];
        view_strb[s] = in_strb[(s-int'(left_cnt_q))%BEAT_SLOTS];
      end else begin
        view_slot[s] = '0;
        view_strb[s] = '0;
      end
    end
  end

  // A beat may take incoming slots only when they fit the leftover register
  always_comb begin
    w_load    = 1'b0;
    take_cont = 1'b0;
    if (active_q && w_free && left_cnt_q >= k_slots) begin
      w_load    = 1'b1;
      take_cont = ours && (left_cnt_q + in_cnt - k_slots <= slot_cnt_t'(LEFT_SLOTS));
    end else if (active_q && w_free && ours && left_cnt_q + in_cnt >= k_slots) begin
      w_load    = 1'b1;
      take_cont = 1'b1;
    end else begin
      take_cont = ours && (left_cnt_q + in_cnt <= slot_cnt_t'(LEFT_SLOTS));
    end
  end

  assign view_cnt  = left_cnt_q + (take_cont ? in_cnt : '0);
  assign finishing = w_load && wbeat_q == len_q;

  // Container replicated over the bus, strobes kept on the beat's lanes
  logic [DATA_W-1:0] w_data;
  logic [STRB_W-1:0] w_cont_strb;
  logic [STRB_W-1:0] w_lanes;

  always_comb begin
    unique case (size_q)
      3'd6:    w_data = {view_slot[3], view_slot[2], view_slot[1], view_slot[0]};
      3'd5:    w_data = {2{view_slot[1], view_slot[0]}};
      3'd4:    w_data = {4{view_slot[0]}};
      3'd3:    w_data = {8{view_slot[0][63:0]}};
      3'd2:    w_data = {16{view_slot[0][31:0]}};
      3'd1:    w_data = {32{view_slot[0][15:0]}};
      default: w_data = {64{view_slot[0][7:0]}};
    endcase

    unique case (size_q)
      3'd6:    w_cont_strb = {view_strb[3], view_strb[2], view_strb[1], view_strb[0]};
      3'd5:    w_cont_strb = {2{view_strb[1], view_strb[0]}};
      3'd4:    w_cont_strb = {4{view_strb[0]}};
      3'd3:    w_cont_strb = {8{view_strb[0][7:0]}};
      3'd2:    w_cont_strb = {16{view_strb[0][3:0]}};
      3'd1:    w_cont_strb = {32{view_strb[0][1:0]}};
      default: w_cont_strb = {64{view_strb[0][0]}};
    endcase

    for (int b = 0; b < STRB_W; b++) begin
      w_lanes[b] = (lane_t'(b) >> size_q) == (off_q >> size_q);
    end
  end

  // Next beat's lane offset; WRAP keeps the bits above the wrap mask
  lane_t step;
  lane_t off_next;

  assign step = lane_t'(1) << size_q;

  always_comb begin
    unique case (burst_q)
      BURST_FIXED: off_next = off_q;
      BURST_WRAP:  off_next = (off_q & ~wrap_mask_q) | ((off_q + step) & wrap_mask_q);
      default:     off_next = off_q + step;
    endcase
  end

  // ===========================================================================
  // Transaction start
  // ===========================================================================
  // A start waits for a cycle without a continuation beat, so the slot view
  // never holds two transactions.
  logic start;
  logic start_skip;
  slot_cnt_t start_cnt;
  logic [SLOT_W-1:0] start_chunk_strb;
  lane_t start_off;
  logic [10:0] wrap_bytes;

  assign start = (!active_q || finishing) && !take_cont && (!aw_valid_q || aw_ready_i)
                 && fifo_room_i && (p_cand || np_cand);

  assign start_skip = start_hdr.common.strb;
  assign start_cnt = slot_cnt_t'(start_beat.count) - slot_cnt_t'(start_skip);
  assign start_chunk_strb = start_hdr.common.strb ? start_beat.slots[0] : {SLOT_W{1'b1}};
  assign start_off = lane_t'(start_hdr.addr) & ~((lane_t'(1) << start_hdr.size) - lane_t'(1));
  assign wrap_bytes = (11'(start_hdr.axlen) + 11'd1) << start_hdr.size;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    active_d     = active_q;
    src_np_d     = src_np_q;
    prefer_np_d  = prefer_np_q;
    size_d       = size_q;
    burst_d      = burst_q;
    len_d        = len_q;
    wbeat_d      = wbeat_q;
    off_d        = off_q;
    wrap_mask_d  = wrap_mask_q;
    chunk_strb_d = chunk_strb_q;
    chunk_slot_d = chunk_slot_q;
    left_d       = left_q;
    left_strb_d  = left_strb_q;
    left_cnt_d   = left_cnt_q;
    aw_valid_d   = aw_valid_q && !aw_ready_i;
    aw_d         = aw_q;
    w_valid_d    = w_valid_q && !w_ready_i;
    w_d          = w_q;

    // Continuation beat
    if (take_cont) begin
      chunk_strb_d = in_chunk_strb;
      chunk_slot_d = in_base + in_cnt;
    end

    // Slots shift down by the beat taken
    for (int s = 0; s < LEFT_SLOTS; s++) begin
      if (w_load) begin
        left_d[s]      = view_slot[(s+int'(k_slots))%VIEW_SLOTS];
        left_strb_d[s] = view_strb[(s+int'(k_slots))%VIEW_SLOTS];
      end else begin
        left_d[s]      = view_slot[s];
        left_strb_d[s] = view_strb[s];
      end
    end
    left_cnt_d = view_cnt - (w_load ? k_slots : '0);

    // W beat
    if (w_load) begin
      w_valid_d = 1'b1;
      w_d       = '{data: w_data, strb: w_cont_strb & w_lanes, last: wbeat_q == len_q};
      wbeat_d   = wbeat_q + beat_idx_t'(1);
      off_d     = off_next;
    end

    if (finishing) begin
      active_d = 1'b0;
    end

    // New transaction, its header slots go straight to the leftover register
    if (start) begin
      active_d = 1'b1;
      src_np_d = pick_np;
      prefer_np_d = !pick_np;
      size_d = start_hdr.size;
      burst_d = start_hdr.burst;
      len_d = start_hdr.axlen;
      wbeat_d = '0;
      off_d = start_off;
      wrap_mask_d  = (start_hdr.burst == BURST_WRAP && wrap_bytes < 11'(DATA_BYTES))
                     ? lane_t'(wrap_bytes - 11'd1) : {LANE_W{1'b1}};
      chunk_strb_d = start_chunk_strb;
      chunk_slot_d = start_cnt;
      left_cnt_d = start_cnt;
      for (int s = 0; s < LEFT_SLOTS; s++) begin
        left_d[s]      = '0;
        left_strb_d[s] = '0;
        if (s + int'(start_skip) < BEAT_SLOTS) begin
          left_d[s]      = start_beat.slots[s+int'(start_skip)];
          left_strb_d[s] = start_chunk_strb[s*SLOT_BYTES+:SLOT_BYTES];
        end
      end

      aw_valid_d = 1'b1;
      aw_d = '{
          id      : '0,
          addr    : start_hdr.addr,
          len     : 8'(start_hdr.axlen),
          size    : start_hdr.size,
          burst   : start_hdr.burst,
          lock    : 1'b0,
          cache   : start_hdr.cache,
          prot    : start_hdr.prot,
          qos     : start_hdr.common.qos,
          relaxed : start_hdr.common.relaxed
      };
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      src_np_q    <= 1'b0;
      prefer_np_q <= 1'b0;
      left_cnt_q  <= '0;
      aw_valid_q  <= 1'b0;
      w_valid_q   <= 1'b0;
    end else begin
      active_q    <= active_d;
      src_np_q    <= src_np_d;
      prefer_np_q <= prefer_np_d;
      left_cnt_q  <= left_cnt_d;
      aw_valid_q  <= aw_valid_d;
      w_valid_q   <= w_valid_d;
    end
  end

  // Data path, qualified by active_q and the valids
  always_ff @(posedge clk_i) begin
    size_q       <= size_d;
    burst_q      <= burst_d;
    len_q        <= len_d;
    wbeat_q      <= wbeat_d;
    off_q        <= off_d;
    wrap_mask_q  <= wrap_mask_d;
    chunk_strb_q <= chunk_strb_d;
    chunk_slot_q <= chunk_slot_d;
    left_q       <= left_d;
    left_strb_q  <= left_strb_d;
    aw_q         <= aw_d;
    w_q          <= w_d;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign p_pop_o        = (take_cont && !src_np_q) || (start && !pick_np);
  assign np_pop_o       = (take_cont && src_np_q) || (start && pick_np);

  assign push_o         = start;
  assign push_posted_o  = !pick_np;
  assign push_tag_o     = start_hdr.common.tag;
  assign push_id_o      = start_hdr.common.id;
  assign push_relaxed_o = start_hdr.common.relaxed;
  assign push_stale_o   = stale_i;

  assign aw_valid_o     = aw_valid_q;
  assign aw_o           = aw_q;
  assign w_valid_o      = w_valid_q;
  assign w_o            = w_q;
  assign active_o       = active_q;

  logic unused_fields;
  assign unused_fields = ^{src_hdr.qos, src_hdr.relaxed, src_hdr.last, src_hdr.nbeats, src_hdr.beat,
                           src_hdr.id, src_hdr.tag, src_hdr.len, src_beat.hdr, src_beat.eop,
                           src_beat.abort, src_beat.stamp, start_beat.hdr, start_beat.sop,
                           start_beat.eop, start_beat.abort, start_beat.stamp};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_aw, aw_valid_o, aw_ready_i, aw_o)
  `PYL_ASSERT_HANDSHAKE(a_w, w_valid_o, w_ready_i, w_o)
  `PYL_ASSERT(a_left_bound, left_cnt_q <= slot_cnt_t'(LEFT_SLOTS))
  `PYL_ASSERT(a_drained_at_end, finishing |-> view_cnt == k_slots)
  `PYL_ASSERT(a_no_stray_data, (src_valid && !active_q) |-> src_beat.sop)
  `PYL_ASSERT(a_one_source, !(take_cont && start))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {aw_valid_o, w_valid_o, active_o, p_pop_o, np_pop_o})
  `PYL_COVER(c_start_at_finish, start && finishing)
  `PYL_COVER(c_np_start, start && pick_np)

endmodule
