// =============================================================================
// pyl_tl_req_wr.sv : Requester write intake, split and chunker
// =============================================================================

module pyl_tl_req_wr
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 write address and data
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  axi_ax_t aw_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    input  axi_w_t  w_i,

    input logic session_up_i,

    // Posted messages
    output logic      p_valid_o,
    input  logic      p_ready_i,
    output msg_beat_t p_beat_o,

    // Non-posted messages, granted by the NP arbiter before they load
    output logic    np_offer_o,
    output wr_msg_t np_offer_msg_o,
    input  logic    np_grant_i,
    output logic    np_valid_o,
    input  logic    np_ready_i,
    output wr_np_t  np_o,

    // Posted answers
    output logic     pb_valid_o,
    input  logic     pb_ready_i,
    output b_entry_t pb_o,

    // Bursts answered locally
    output logic   local_valid_o,
    input  logic   local_ready_i,
    output local_t local_o,

    // Non-posted answer taken at the B channel
    input logic                npb_done_i,
    input logic [ID_MAX_W-1:0] npb_id_i,

    output logic busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned AW_DEPTH = 4;
  // Two W entries keep one beat a cycle with the registered ready
  localparam int unsigned W_DEPTH = 2;

  typedef struct packed {
    axi_ax_t ax;
    logic    posted;
    logic    local_answer;
  } aw_entry_t;

  // ===========================================================================
  // Non-posted bursts per ID
  // ===========================================================================
  logic      aw_take;
  logic      table_ready;
  logic      ids_busy;
  logic      aw_posted;
  logic      aw_fifo_ready;
  aw_entry_t aw_entry;

  assign aw_ready_o = aw_fifo_ready && table_ready;
  assign aw_take    = aw_valid_i && aw_ready_o;

  pyl_tl_req_wr_ids u_ids (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .session_up_i   (session_up_i),
      .aw_take_i      (aw_take),
      .aw_id_i        (aw_i.id),
      .aw_bufferable_i(aw_i.cache[0]),
      .aw_posted_o    (aw_posted),
      .ready_o        (table_ready),
      .npb_done_i     (npb_done_i),
      .npb_id_i       (npb_id_i),
      .busy_o         (ids_busy)
  );

  // ===========================================================================
  // AW and W queues
  // ===========================================================================
  logic            aw_head_valid;
  logic            aw_pop;
  aw_entry_t       aw_head;
  logic            w_head_valid;
  logic            w_pop;
  axi_w_t          w_head;
  logic      [2:0] aw_count;
  logic      [1:0] w_count;

  assign aw_entry = '{ax: aw_i, posted: aw_posted, local_answer: !session_up_i};

  pyl_tl_req_fifo #(
      .data_t(aw_entry_t),
      .DEPTH (AW_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(aw_valid_i && table_ready),
      .ready_o(aw_fifo_ready),
      .data_i (aw_entry),
      .valid_o(aw_head_valid),
      .ready_i(aw_pop),
      .data_o (aw_head),
      .count_o(aw_count)
  );

  pyl_tl_req_fifo #(
      .data_t(axi_w_t),
      .DEPTH (W_DEPTH)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(w_valid_i),
      .ready_o(w_ready_o),
      .data_i (w_i),
      .valid_o(w_head_valid),
      .ready_i(w_pop),
      .data_o (w_head),
      .count_o(w_count)
  );

  // ===========================================================================
  // Burst context
  // ===========================================================================
  // A new burst is taken from the AW head in the cycle of its first beat.
  logic active_d, active_q;
  axi_ax_t ax_d, ax_q;
  logic posted_d, posted_q;
  logic local_d, local_q;
  logic [7:0] left_d, left_q;
  logic [3:0] txn_d, txn_q;
  logic [3:0] beat_d, beat_q;
  logic [3:0] txn_len_d, txn_len_q;
  logic [5:0] lane_d, lane_q;
  logic [5:0] mask_d, mask_q;
  logic [ADDR_MAX_W-1:0] txn_addr_d, txn_addr_q;
  logic [2:0] chunk_beat_d, chunk_beat_q;
  logic [3:0] chunk_first_d, chunk_first_q;

  axi_ax_t                  cur_ax;
  logic                     cur_posted;
  logic                     cur_local;
  logic    [           7:0] cur_left;
  logic    [           3:0] cur_txn;
  logic    [           3:0] cur_beat;
  logic    [           3:0] cur_txn_len;
  logic    [           5:0] cur_lane;
  logic    [           5:0] cur_mask;
  logic    [ADDR_MAX_W-1:0] cur_txn_addr;
  logic    [           2:0] cur_chunk_beat;
  logic    [           3:0] cur_chunk_first;
  logic                     ctx_valid;

  always_comb begin
    if (active_q) begin
      cur_ax          = ax_q;
      cur_posted      = posted_q;
      cur_local       = local_q;
      cur_left        = left_q;
      cur_txn         = txn_q;
      cur_beat        = beat_q;
      cur_txn_len     = txn_len_q;
      cur_lane        = lane_q;
      cur_mask        = mask_q;
      cur_txn_addr    = txn_addr_q;
      cur_chunk_beat  = chunk_beat_q;
      cur_chunk_first = chunk_first_q;
    end else begin
      cur_ax          = aw_head.ax;
      cur_posted      = aw_head.posted;
      cur_local       = aw_head.local_answer;
      cur_left        = aw_head.ax.len;
      cur_txn         = '0;
      cur_beat        = '0;
      cur_txn_len     = (aw_head.ax.len > 8'd15) ? 4'd15 : aw_head.ax.len[3:0];
      cur_lane        = align_lane(aw_head.ax.addr[5:0], aw_head.ax.size);
      cur_mask        = wrap_mask(aw_head.ax.burst, aw_head.ax.size, cur_txn_len);
      cur_txn_addr    = aw_head.ax.addr;
      cur_chunk_beat  = '0;
      cur_chunk_first = '0;
    end
  end

  assign ctx_valid = active_q || aw_head_valid;

  // ===========================================================================
  // Beat container
  // ===========================================================================
  logic  [    DATA_W-1:0] shifted_data;
  logic  [    STRB_W-1:0] shifted_strb;
  logic  [    STRB_W-1:0] byte_mask;
  logic  [    STRB_W-1:0] cont_strb;
  logic                   cont_full;
  logic  [           2:0] spb;
  logic  [           3:0] bpc;
  logic  [           2:0] slot_pos;
  slot_t                  cont_slot     [BEAT_SLOTS];
  logic  [SLOT_BYTES-1:0] cont_strb_slot[BEAT_SLOTS];

  assign shifted_data = w_head.data >> {cur_lane, 3'b000};
  assign shifted_strb = w_head.strb >> cur_lane;
  assign byte_mask = (cur_ax.size >= 3'd6) ? '1 : STRB_W'((65'd1 << (7'd1 << cur_ax.size)) - 65'd1);
  assign cont_strb = shifted_strb & byte_mask;
  assign cont_full = &(shifted_strb | ~byte_mask);
  assign spb = beat_slots(cur_ax.size);
  assign bpc = chunk_beats(cur_ax.size);
  assign slot_pos = 3'(cur_chunk_beat * spb);

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      cont_slot[s]      = shifted_data[s*SLOT_W+:SLOT_W];
      cont_strb_slot[s] = cont_strb[s*SLOT_BYTES+:SLOT_BYTES];
      for (int b = 0; b < SLOT_BYTES; b++) begin
        if (!byte_mask[s*SLOT_BYTES+b]) begin
          cont_slot[s][b*8+:8] = 8'h00;
        end
      end
    end
  end

  // ===========================================================================
  // Chunk assembly
  // ===========================================================================
  slot_t                  asm_slot_d[CHUNK_SLOTS];
  slot_t                  asm_slot_q[CHUNK_SLOTS];
  logic  [SLOT_BYTES-1:0] asm_strb_d[CHUNK_SLOTS];
  logic  [SLOT_BYTES-1:0] asm_strb_q[CHUNK_SLOTS];
  logic asm_full_d, asm_full_q;
  slot_t                  merged_slot [CHUNK_SLOTS];
  logic  [SLOT_BYTES-1:0] merged_strb [CHUNK_SLOTS];
  logic                   merged_full;

  always_comb begin
    for (int i = 0; i < CHUNK_SLOTS; i++) begin
      merged_slot[i] = asm_slot_q[i];
      merged_strb[i] = asm_strb_q[i];
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (s < int'(spb) && i == int'(slot_pos) + s) begin
          merged_slot[i] = cont_slot[s];
          merged_strb[i] = cont_strb_slot[s];
        end
      end
    end
  end

  assign merged_full = asm_full_q && cont_full;

  // ===========================================================================
  // Beat step
  // ===========================================================================
  logic beat_here;
  logic chunk_close;
  logic txn_end;
  logic burst_end;
  logic em_free;
  logic em_load;
  logic pb_fifo_ready;
  logic em_needs_pb;
  logic em_ok;
  logic local_end;
  logic last_txn;

  assign beat_here     = ctx_valid && w_head_valid;
  assign txn_end       = cur_beat == cur_txn_len;
  assign burst_end     = cur_left == '0;
  assign last_txn      = cur_left == 8'(cur_txn_len - cur_beat);
  assign chunk_close   = (4'(cur_chunk_beat) == bpc - 4'd1) || txn_end;
  assign em_needs_pb   = cur_posted && burst_end;
  assign em_ok         = cur_posted ? (!burst_end || pb_fifo_ready) : np_grant_i;
  assign local_end     = beat_here && cur_local && burst_end;

  assign local_valid_o = local_end;
  assign local_o       = '{id: cur_ax.id, beats_m1: '0};

  always_comb begin
    w_pop   = 1'b0;
    em_load = 1'b0;
    if (beat_here) begin
      if (cur_local) begin
        w_pop = !burst_end || local_ready_i;
      end else if (!chunk_close) begin
        w_pop = 1'b1;
      end else if (em_free && em_ok) begin
        w_pop   = 1'b1;
        em_load = 1'b1;
      end
    end
  end

  assign aw_pop = w_pop && !active_q;

  // Context after the beat
  always_comb begin
    logic [ADDR_MAX_W-1:0] aligned;
    active_d      = active_q;
    ax_d          = ax_q;
    posted_d      = posted_q;
    local_d       = local_q;
    left_d        = left_q;
    txn_d         = txn_q;
    beat_d        = beat_q;
    txn_len_d     = txn_len_q;
    lane_d        = lane_q;
    mask_d        = mask_q;
    txn_addr_d    = txn_addr_q;
    chunk_beat_d  = chunk_beat_q;
    chunk_first_d = chunk_first_q;
    asm_slot_d    = asm_slot_q;
    asm_strb_d    = asm_strb_q;
    asm_full_d    = asm_full_q;
    aligned       = cur_ax.addr & ~((ADDR_MAX_W'(1) << cur_ax.size) - ADDR_MAX_W'(1));

    if (w_pop) begin
      active_d = !burst_end;
      ax_d     = cur_ax;
      posted_d = cur_posted;
      local_d  = cur_local;
      left_d   = cur_left - 8'd1;
      lane_d   = (cur_lane & ~cur_mask) | ((cur_lane + 6'((7'd1 << cur_ax.size))) & cur_mask);

      if (txn_end) begin
        txn_d         = cur_txn + 4'd1;
        beat_d        = '0;
        txn_len_d     = (cur_left - 8'd1 > 8'd15) ? 4'd15 : 4'(cur_left - 8'd1);
        mask_d        = wrap_mask(cur_ax.burst, cur_ax.size, txn_len_d);
        txn_addr_d    = aligned + (ADDR_MAX_W'(cur_txn + 4'd1) << (4'(cur_ax.size) + 4'd4));
        chunk_beat_d  = '0;
        chunk_first_d = '0;
      end else begin
        txn_d         = cur_txn;
        beat_d        = cur_beat + 4'd1;
        txn_len_d     = cur_txn_len;
        mask_d        = cur_mask;
        txn_addr_d    = cur_txn_addr;
        chunk_beat_d  = chunk_close ? 3'd0 : cur_chunk_beat + 3'd1;
        chunk_first_d = chunk_close ? cur_beat + 4'd1 : cur_chunk_first;
      end

      if (chunk_close) begin
        asm_full_d = 1'b1;
      end else begin
        asm_slot_d = merged_slot;
        asm_strb_d = merged_strb;
        asm_full_d = merged_full;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      posted_q      <= 1'b0;
      local_q       <= 1'b0;
      left_q        <= '0;
      txn_q         <= '0;
      beat_q        <= '0;
      txn_len_q     <= '0;
      lane_q        <= '0;
      mask_q        <= '0;
      chunk_beat_q  <= '0;
      chunk_first_q <= '0;
      asm_full_q    <= 1'b1;
    end else begin
      active_q      <= active_d;
      posted_q      <= posted_d;
      local_q       <= local_d;
      left_q        <= left_d;
      txn_q         <= txn_d;
      beat_q        <= beat_d;
      txn_len_q     <= txn_len_d;
      lane_q        <= lane_d;
      mask_q        <= mask_d;
      chunk_beat_q  <= chunk_beat_d;
      chunk_first_q <= chunk_first_d;
      asm_full_q    <= asm_full_d;
    end
  end

  // Data path, qualified by the context above
  always_ff @(posedge clk_i) begin
    ax_q       <= ax_d;
    txn_addr_q <= txn_addr_d;
    asm_slot_q <= asm_slot_d;
    asm_strb_q <= asm_strb_d;
  end

  // ===========================================================================
  // Message build
  // ===========================================================================
  req_hdr_t       hdr;
  logic     [3:0] data_slots;
  logic           need_strb;
  logic     [3:0] body_slots;
  logic           first_msg;
  slot_t          strb_slot;
  slot_t          body_slot  [BODY_SLOTS];

  assign first_msg  = cur_chunk_first == '0;
  assign data_slots = 4'((4'(cur_chunk_beat) + 4'd1) * 4'(spb));
  assign need_strb  = !merged_full;
  assign body_slots = 4'(need_strb) + data_slots;

  always_comb begin
    hdr = '0;
    hdr.common.len = body_slots;
    hdr.common.mtype  = cur_posted ? (first_msg ? MSG_P_WR : MSG_P_DATA)
                                   : (first_msg ? MSG_NP_WR : MSG_NP_DATA);
    hdr.common.id = cur_ax.id;
    hdr.common.beat = cur_chunk_first;
    hdr.common.nbeats = 5'(cur_chunk_beat) + 5'd1;
    hdr.common.last = txn_end;
    hdr.common.strb = need_strb;
    hdr.common.relaxed = cur_ax.relaxed;
    hdr.common.qos = cur_ax.qos;
    if (first_msg) begin
      hdr.axlen = cur_txn_len;
      hdr.size  = cur_ax.size;
      hdr.burst = cur_ax.burst;
      hdr.cache = cur_ax.cache;
      hdr.prot  = cur_ax.prot;
      hdr.addr  = cur_txn_addr;
    end
  end

  // Strobe slot, if any, ahead of the data
  always_comb begin
    for (int i = 0; i < CHUNK_SLOTS; i++) begin
      strb_slot[i*SLOT_BYTES+:SLOT_BYTES] = (i < int'(data_slots)) ? merged_strb[i] : '0;
    end
    body_slot[CHUNK_SLOTS] = '0;
    if (need_strb) begin
      body_slot[0] = strb_slot;
      for (int i = 0; i < CHUNK_SLOTS; i++) begin
        body_slot[1+i] = merged_slot[i];
      end
    end else begin
      for (int i = 0; i < CHUNK_SLOTS; i++) begin
        body_slot[i] = merged_slot[i];
      end
    end
  end

  // ===========================================================================
  // Emission
  // ===========================================================================
  // The sop beat carries the header beside the first four body slots, so a
  // chunk of eight data slots leaves in two beats.
  logic em_valid_d, em_valid_q;
  slot_t em_hdr_q;
  slot_t em_slot_q[BODY_SLOTS];
  logic [3:0] em_body_d, em_body_q;
  logic [1:0] em_index_d, em_index_q;
  logic em_np_d, em_np_q;
  logic                     em_first_q;
  logic                     em_txn_last_q;
  logic                     em_burst_last_q;
  logic                     em_pb_q;
  logic      [ID_MAX_W-1:0] em_id_q;
  logic                     em_relaxed_q;
  msg_beat_t                em_beat;
  logic                     em_eop;
  logic                     em_take;
  logic                     pb_push;

  always_comb begin
    logic [4:0] start;
    logic [4:0] rest;
    start       = 5'(em_index_q) << 2;
    rest        = 5'(em_body_q) - start;
    em_beat     = '0;
    em_beat.hdr = em_hdr_q;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      em_beat.slots[s] = (int'(start) + s < BODY_SLOTS) ? em_slot_q[int'(start)+s] : '0;
    end
    em_eop        = rest <= 5'd4;
    em_beat.count = em_eop ? SLOT_CNT_W'(rest) : SLOT_CNT_W'(4);
    em_beat.sop   = em_index_q == '0;
    em_beat.eop   = em_eop;
  end

  assign em_take = em_valid_q && (em_np_q ? np_ready_i : p_ready_i);
  assign em_free = !em_valid_q || (em_take && em_eop);
  assign pb_push = em_take && em_eop && em_pb_q;

  // The NP arbiter decides on a message, and takes its tag, as it loads here,
  // so the output stage can show it on the NP port in the next cycle.
  assign np_offer_o = beat_here && !cur_local && chunk_close && !cur_posted && em_free;
  assign np_offer_msg_o = '{
          first_msg: first_msg,
          last_msg: txn_end,
          id: cur_ax.id,
          relaxed: cur_ax.relaxed,
          burst_last: last_txn
      };

  assign p_valid_o = em_valid_q && !em_np_q;
  assign p_beat_o = em_beat;
  assign np_valid_o = em_valid_q && em_np_q;
  assign np_o = '{
          beat: em_beat,
          msg: '{
              first_msg: em_first_q,
              last_msg: em_txn_last_q,
              id: em_id_q,
              relaxed: em_relaxed_q,
              burst_last: em_burst_last_q
          }
      };

  always_comb begin
    em_valid_d = em_valid_q;
    em_body_d  = em_body_q;
    em_index_d = em_index_q;
    em_np_d    = em_np_q;
    if (em_take) begin
      em_index_d = em_index_q + 2'd1;
      if (em_eop) begin
        em_valid_d = 1'b0;
      end
    end
    if (em_load) begin
      em_valid_d = 1'b1;
      em_body_d  = body_slots;
      em_index_d = '0;
      em_np_d    = !cur_posted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      em_valid_q <= 1'b0;
      em_body_q  <= '0;
      em_index_q <= '0;
      em_np_q    <= 1'b0;
    end else begin
      em_valid_q <= em_valid_d;
      em_body_q  <= em_body_d;
      em_index_q <= em_index_d;
      em_np_q    <= em_np_d;
    end
  end

  // Message content, qualified by em_valid_q
  always_ff @(posedge clk_i) begin
    if (em_load) begin
      em_hdr_q        <= hdr;
      em_slot_q       <= body_slot;
      em_first_q      <= first_msg;
      em_txn_last_q   <= txn_end;
      em_burst_last_q <= last_txn;
      em_pb_q         <= em_needs_pb;
      em_id_q         <= cur_ax.id;
      em_relaxed_q    <= cur_ax.relaxed;
    end
  end

  // ===========================================================================
  // Posted answers
  // ===========================================================================
  logic [2:0] pb_count;

  pyl_tl_req_fifo #(
      .data_t(b_entry_t),
      .DEPTH (4)
  ) u_pb_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pb_push),
      .ready_o(pb_fifo_ready),
      .data_i ('{from_np: 1'b0, id: em_id_q, resp: RESP_OKAY}),
      .valid_o(pb_valid_o),
      .ready_i(pb_ready_i),
      .data_o (pb_o),
      .count_o(pb_count)
  );

  assign busy_o = aw_head_valid || w_head_valid || active_q || em_valid_q || pb_count != '0
                  || ids_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_p, p_valid_o, p_ready_i, p_beat_o)
  `PYL_ASSERT_HANDSHAKE(a_np, np_valid_o, np_ready_i, np_o)
  `PYL_ASSERT(a_wlast, beat_here |-> w_head.last == burst_end)
  `PYL_ASSERT(a_queue_bound, aw_count <= 3'(AW_DEPTH) && w_count <= 2'(W_DEPTH))
  `PYL_ASSERT(a_pb_room, pb_push |-> pb_fifo_ready)
  `PYL_ASSERT(a_np_load_granted, (em_load && !cur_posted) |-> (np_offer_o && np_grant_i))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {aw_ready_o, w_ready_o, p_valid_o, np_valid_o, busy_o})
  `PYL_COVER(c_strobe_slot, em_load && need_strb)
  `PYL_COVER(c_split, w_pop && txn_end && !burst_end)

endmodule
