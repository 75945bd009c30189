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

  // Place of a beat in its burst
  typedef struct packed {
    logic [7:0]            left;
    logic [3:0]            txn;
    logic [3:0]            beat;
    logic [3:0]            txn_len;
    logic [5:0]            lane;
    logic [5:0]            mask;
    logic [ADDR_MAX_W-1:0] txn_addr;
    logic [2:0]            chunk_beat;
    logic [3:0]            chunk_first;
  } ctx_t;

  // Place of the beat that follows one at c, in a burst from addr
  function automatic ctx_t next_ctx(input ctx_t c, input logic [ADDR_MAX_W-1:0] addr,
                                    input logic [2:0] size, input logic [1:0] burst);
    logic [ADDR_MAX_W-1:0] aligned;
    logic                  txn_end;
    logic                  chunk_close;
    ctx_t                  n;
    aligned     = addr & ~((ADDR_MAX_W'(1) << size) - ADDR_MAX_W'(1));
    txn_end     = c.beat == c.txn_len;
    chunk_close = (4'(c.chunk_beat) == chunk_beats(size) - 4'd1) || txn_end;
    n           = c;
    n.left      = c.left - 8'd1;
    n.lane      = (c.lane & ~c.mask) | ((c.lane + 6'((7'd1 << size))) & c.mask);
    if (txn_end) begin
      n.txn         = c.txn + 4'd1;
      n.beat        = '0;
      n.txn_len     = (c.left - 8'd1 > 8'd15) ? 4'd15 : 4'(c.left - 8'd1);
      n.mask        = wrap_mask(burst, size, n.txn_len);
      n.txn_addr    = aligned + (ADDR_MAX_W'(c.txn + 4'd1) << (4'(size) + 4'd4));
      n.chunk_beat  = '0;
      n.chunk_first = '0;
    end else begin
      n.beat        = c.beat + 4'd1;
      n.chunk_beat  = chunk_close ? 3'd0 : c.chunk_beat + 3'd1;
      n.chunk_first = chunk_close ? c.beat + 4'd1 : c.chunk_first;
    end
    return n;
  endfunction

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
  // AW queue
  // ===========================================================================
  logic            aw_head_valid;
  logic            aw_pop;
  aw_entry_t       aw_head;
  logic      [2:0] aw_count;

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

  // ===========================================================================
  // W queue
  // ===========================================================================
  // Both entries are visible, so the two beats of a chunk taken ahead of
  // their AW leave together and the chunk loads one cycle after the AW.
  axi_w_t       w_mem_q      [W_DEPTH];
  logic         w_read_q;
  logic   [1:0] w_count_d;
  logic   [1:0] w_count_q;
  logic         w_ready_q;
  logic         w_push;
  logic         w_pop;
  logic         w_pop_two;
  logic         w_head_valid;
  logic         w_next_valid;
  axi_w_t       w_head;
  axi_w_t       w_next;

  assign w_push    = w_valid_i && w_ready_q;
  assign w_count_d = w_count_q + 2'(w_push) - 2'(w_pop) - 2'(w_pop_two);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_read_q  <= 1'b0;
      w_count_q <= '0;
      w_ready_q <= 1'b0;
    end else begin
      w_read_q  <= w_read_q ^ (w_pop && !w_pop_two);
      w_count_q <= w_count_d;
      w_ready_q <= w_count_d < 2'(W_DEPTH);
    end
  end

  // Storage, qualified by the count
  always_ff @(posedge clk_i) begin
    if (w_push) begin
      w_mem_q[w_read_q^w_count_q[0]] <= w_i;
    end
  end

  assign w_ready_o    = w_ready_q;
  assign w_head_valid = w_count_q != '0;
  assign w_next_valid = w_count_q == 2'd2;
  assign w_head       = w_mem_q[w_read_q];
  assign w_next       = w_mem_q[!w_read_q];

  // ===========================================================================
  // Burst context
  // ===========================================================================
  // A new burst is taken from the AW head in the cycle of its first beat.
  logic active_d, active_q;
  axi_ax_t ax_d, ax_q;
  logic posted_d, posted_q;
  logic local_d, local_q;
  ctx_t ctx_d, ctx_q;

  axi_ax_t cur_ax;
  logic    cur_posted;
  logic    cur_local;
  ctx_t    cur;
  ctx_t    second;
  logic    ctx_valid;

  always_comb begin
    if (active_q) begin
      cur_ax     = ax_q;
      cur_posted = posted_q;
      cur_local  = local_q;
      cur        = ctx_q;
    end else begin
      cur_ax       = aw_head.ax;
      cur_posted   = aw_head.posted;
      cur_local    = aw_head.local_answer;
      cur          = '0;
      cur.left     = aw_head.ax.len;
      cur.txn_len  = (aw_head.ax.len > 8'd15) ? 4'd15 : aw_head.ax.len[3:0];
      cur.lane     = align_lane(aw_head.ax.addr[5:0], aw_head.ax.size);
      cur.mask     = wrap_mask(aw_head.ax.burst, aw_head.ax.size, cur.txn_len);
      cur.txn_addr = aw_head.ax.addr;
    end
  end

  assign second    = next_ctx(cur, cur_ax.addr, cur_ax.size, cur_ax.burst);
  assign ctx_valid = active_q || aw_head_valid;

  // ===========================================================================
  // Beat containers
  // ===========================================================================
  // Entry 0 is the W head at the current place, entry 1 the beat behind it.
  localparam int unsigned PAIR = 2;

  axi_w_t                  pair_w        [PAIR];
  logic   [           5:0] pair_lane     [PAIR];
  logic   [    STRB_W-1:0] byte_mask;
  logic   [      PAIR-1:0] cont_full;
  logic   [           2:0] spb;
  logic   [           3:0] bpc;
  logic   [           2:0] slot_pos;
  slot_t                   cont_slot     [PAIR] [BEAT_SLOTS];
  logic   [SLOT_BYTES-1:0] cont_strb_slot[PAIR] [BEAT_SLOTS];

  assign pair_w[0] = w_head;
  assign pair_w[1] = w_next;
  assign pair_lane[0] = cur.lane;
  assign pair_lane[1] = second.lane;
  assign byte_mask = (cur_ax.size >= 3'd6) ? '1 : STRB_W'((65'd1 << (7'd1 << cur_ax.size)) - 65'd1);
  assign spb = beat_slots(cur_ax.size);
  assign bpc = chunk_beats(cur_ax.size);
  assign slot_pos = 3'(cur.chunk_beat * spb);

  always_comb begin
    for (int p = 0; p < PAIR; p++) begin
      logic [DATA_W-1:0] shifted_data;
      logic [STRB_W-1:0] shifted_strb;
      logic [STRB_W-1:0] cont_strb;
      shifted_data = pair_w[p].data >> {pair_lane[p], 3'b000};
      shifted_strb = pair_w[p].strb >> pair_lane[p];
      cont_strb    = shifted_strb & byte_mask;
      cont_full[p] = &(shifted_strb | ~byte_mask);
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        cont_slot[p][s]      = shifted_data[s*SLOT_W+:SLOT_W];
        cont_strb_slot[p][s] = cont_strb[s*SLOT_BYTES+:SLOT_BYTES];
        for (int b = 0; b < SLOT_BYTES; b++) begin
          if (!byte_mask[s*SLOT_BYTES+b]) begin
            cont_slot[p][s][b*8+:8] = 8'h00;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Beat step
  // ===========================================================================
  logic       beat_here;
  logic       two_here;
  logic       chunk_close;
  logic       txn_end;
  logic       burst_end;
  logic       second_close;
  logic       second_txn_end;
  logic       second_burst_end;
  logic       close;
  logic       close_txn_end;
  logic       close_burst_end;
  logic [2:0] close_chunk_beat;
  logic       em_free;
  logic       em_load;
  logic       pb_fifo_ready;
  logic       em_needs_pb;
  logic       em_ok;
  logic       local_end;
  logic       posted_ahead;
  logic       last_txn;

  assign beat_here        = ctx_valid && w_head_valid;
  assign txn_end          = cur.beat == cur.txn_len;
  assign burst_end        = cur.left == '0;
  assign last_txn         = cur.left == 8'(cur.txn_len - cur.beat);
  assign chunk_close      = (4'(cur.chunk_beat) == bpc - 4'd1) || txn_end;

  // Beat behind the head in the same chunk
  assign two_here         = beat_here && w_next_valid && !cur_local && !chunk_close;
  assign second_txn_end   = second.beat == second.txn_len;
  assign second_burst_end = second.left == '0;
  assign second_close     = (4'(second.chunk_beat) == bpc - 4'd1) || second_txn_end;

  // Beat that would end the chunk
  assign close            = two_here ? second_close : chunk_close;
  assign close_txn_end    = two_here ? second_txn_end : txn_end;
  assign close_burst_end  = two_here ? second_burst_end : burst_end;
  assign close_chunk_beat = two_here ? second.chunk_beat : cur.chunk_beat;

  assign em_needs_pb      = cur_posted && close_burst_end;
  assign em_ok            = cur_posted ? (!close_burst_end || pb_fifo_ready) : np_grant_i;
  assign local_end        = beat_here && cur_local && burst_end;

  assign local_valid_o    = local_end && !posted_ahead;
  assign local_o          = '{id: cur_ax.id, beats_m1: '0};

  // When the pair cannot load, the head still goes in alone
  always_comb begin
    w_pop     = 1'b0;
    w_pop_two = 1'b0;
    em_load   = 1'b0;
    if (beat_here) begin
      if (cur_local) begin
        w_pop = !burst_end || (local_ready_i && !posted_ahead);
      end else if (!close) begin
        w_pop     = 1'b1;
        w_pop_two = two_here;
      end else if (em_free && em_ok) begin
        w_pop     = 1'b1;
        w_pop_two = two_here;
        em_load   = 1'b1;
      end else if (!chunk_close) begin
        w_pop = 1'b1;
      end
    end
  end

  assign aw_pop = w_pop && !active_q;

  // ===========================================================================
  // Chunk assembly
  // ===========================================================================
  // The beat behind the head is merged whenever it is in the chunk. If only
  // the head is taken, that beat is merged again at the same place next cycle.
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
          merged_slot[i] = cont_slot[0][s];
          merged_strb[i] = cont_strb_slot[0][s];
        end
        if (two_here && s < int'(spb) && i == int'(slot_pos) + int'(spb) + s) begin
          merged_slot[i] = cont_slot[1][s];
          merged_strb[i] = cont_strb_slot[1][s];
        end
      end
    end
  end

  assign merged_full = asm_full_q && cont_full[0] && (!two_here || cont_full[1]);

  // Context after the beats taken
  always_comb begin
    active_d   = active_q;
    ax_d       = ax_q;
    posted_d   = posted_q;
    local_d    = local_q;
    ctx_d      = ctx_q;
    asm_slot_d = asm_slot_q;
    asm_strb_d = asm_strb_q;
    asm_full_d = asm_full_q;

    if (w_pop) begin
      active_d = w_pop_two ? !second_burst_end : !burst_end;
      ax_d     = cur_ax;
      posted_d = cur_posted;
      local_d  = cur_local;
      ctx_d    = w_pop_two ? next_ctx(second, cur_ax.addr, cur_ax.size, cur_ax.burst) : second;

      if (w_pop_two ? second_close : chunk_close) begin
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
      active_q   <= 1'b0;
      posted_q   <= 1'b0;
      local_q    <= 1'b0;
      ctx_q      <= '0;
      asm_full_q <= 1'b1;
    end else begin
      active_q   <= active_d;
      posted_q   <= posted_d;
      local_q    <= local_d;
      ctx_q      <= ctx_d;
      asm_full_q <= asm_full_d;
    end
  end

  // Data path, qualified by the context above
  always_ff @(posedge clk_i) begin
    ax_q       <= ax_d;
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

  assign first_msg  = cur.chunk_first == '0;
  assign data_slots = 4'((4'(close_chunk_beat) + 4'd1) * 4'(spb));
  assign need_strb  = !merged_full;
  assign body_slots = 4'(need_strb) + data_slots;

  always_comb begin
    hdr = '0;
    hdr.common.len = body_slots;
    hdr.common.mtype  = cur_posted ? (first_msg ? MSG_P_WR : MSG_P_DATA)
                                   : (first_msg ? MSG_NP_WR : MSG_NP_DATA);
    hdr.common.id = cur_ax.id;
    hdr.common.beat = cur.chunk_first;
    hdr.common.nbeats = 5'(close_chunk_beat) + 5'd1;
    hdr.common.last = close_txn_end;
    hdr.common.strb = need_strb;
    hdr.common.relaxed = cur_ax.relaxed;
    hdr.common.qos = cur_ax.qos;
    if (first_msg) begin
      hdr.axlen = cur.txn_len;
      hdr.size  = cur_ax.size;
      hdr.burst = cur_ax.burst;
      hdr.cache = cur_ax.cache;
      hdr.prot  = cur_ax.prot;
      hdr.addr  = cur.txn_addr;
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
  assign np_offer_o = beat_here && !cur_local && close && !cur_posted && em_free;
  assign np_offer_msg_o = '{
          first_msg: first_msg,
          last_msg: close_txn_end,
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
      em_txn_last_q   <= close_txn_end;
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

  // A burst answered locally keeps its last beat while the emitter holds the
  // last chunk of a posted burst of its ID. The posted answer enters its FIFO
  // first, and the B channel serves that FIFO ahead of every other answer.
  assign posted_ahead = em_valid_q && em_pb_q && em_id_q == cur_ax.id;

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
  `PYL_ASSERT(a_wlast_second, two_here |-> w_next.last == second_burst_end)
  `PYL_ASSERT(a_queue_bound, aw_count <= 3'(AW_DEPTH) && w_count_q <= 2'(W_DEPTH))
  `PYL_ASSERT(a_w_no_overflow, w_push |-> w_count_q < 2'(W_DEPTH))
  `PYL_ASSERT(a_w_pop_two, w_pop_two |-> w_pop && w_next_valid)
  `PYL_ASSERT(a_pb_room, pb_push |-> pb_fifo_ready)
  `PYL_ASSERT(a_np_load_granted, (em_load && !cur_posted) |-> (np_offer_o && np_grant_i))
  `PYL_ASSERT(a_posted_answer_first, (npb_done_i && em_valid_q && em_pb_q) |-> npb_id_i != em_id_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {aw_ready_o, w_ready_o, p_valid_o, np_valid_o, busy_o})
  `PYL_COVER(c_strobe_slot, em_load && need_strb)
  `PYL_COVER(c_split, w_pop && txn_end && !burst_end)
  `PYL_COVER(c_pair_load, em_load && w_pop_two)
  `PYL_COVER(c_pair_alone, two_here && close && w_pop && !w_pop_two)
  `PYL_COVER(c_local_behind_posted, local_end && posted_ahead)

endmodule
