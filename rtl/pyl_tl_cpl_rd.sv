// =============================================================================
// pyl_tl_cpl_rd.sv : Completer read issue and R mapping
// =============================================================================

module pyl_tl_cpl_rd
  import pyl_tl_pkg::*;
#(
    parameter  int unsigned READS   = 64,
    localparam int unsigned ENTRY_W = $clog2(READS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      np_valid_i,
    input  msg_beat_t                 np_beat_i,
    input  logic                      np_go_i,
    output logic                      np_pop_o,
    input  logic                      stale_i,
    input  logic                      session_end_i,
    output logic                      ar_valid_o,
    input  logic                      ar_ready_i,
    output axi_ax_t                   ar_o,
    input  logic                      r_valid_i,
    output logic                      r_ready_o,
    input  axi_r_t                    r_i,
    output logic                      r_held_o,
    output logic                      chunk_valid_o,
    output slot_t     [CHUNK_SLOTS:0] chunk_o,
    input  logic                      chunk_room_i,
    output logic      [    ENTRY_W:0] count_o,
    output logic                      open_o
);

  `include "pyl_assert.svh"

  localparam int unsigned LANE_W = $clog2(DATA_BYTES);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [READS-1:0] entry_mask_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [3:0] beat_idx_t;
  typedef logic [3:0] slot_cnt_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Read table: per-ID lists from head to tail, linked by next
  entry_mask_t                   valid_q;
  entry_mask_t                   head_q;
  entry_mask_t                   tail_q;
  entry_mask_t                   stale_q;
  entry_t                        next_q   [READS];
  logic        [   ID_MAX_W-1:0] id_q     [READS];
  logic        [TAG_FIELD_W-1:0] tag_q    [READS];
  logic                          relaxed_q[READS];
  logic        [            2:0] size_q   [READS];
  logic        [            1:0] burst_q  [READS];
  beat_idx_t                     len_q    [READS];
  lane_t                         off_q    [READS];
  beat_idx_t                     beats_q  [READS];
  logic [ENTRY_W:0] count_d, count_q;

  // R entries with their table entry, looked up as the beat is accepted
  logic main_valid_d, main_valid_q;
  axi_r_t main_d, main_q;
  entry_t main_idx_d, main_idx_q;
  logic main_hit_d, main_hit_q;
  logic spare_valid_d, spare_valid_q;
  axi_r_t spare_d, spare_q;
  entry_t spare_idx_d, spare_idx_q;
  logic spare_hit_d, spare_hit_q;
  logic r_ready_d, r_ready_q;

  // Completion in assembly
  logic asm_valid_d, asm_valid_q;
  entry_t asm_idx_d, asm_idx_q;
  logic [TAG_FIELD_W-1:0] asm_tag_d, asm_tag_q;
  logic [ID_MAX_W-1:0] asm_id_d, asm_id_q;
  logic asm_relaxed_d, asm_relaxed_q;
  beat_idx_t asm_first_d, asm_first_q;
  slot_cnt_t asm_nbeats_d, asm_nbeats_q;
  slot_cnt_t asm_used_d, asm_used_q;
  logic [2*CHUNK_SLOTS-1:0] asm_resp_d, asm_resp_q;
  slot_t [CHUNK_SLOTS-1:0] asm_data_d, asm_data_q;

  // Address channel
  logic ar_valid_d, ar_valid_q;
  axi_ax_t ar_d, ar_q;

  // ===========================================================================
  // Read issue
  // ===========================================================================
  req_hdr_t np_hdr;
  logic rd_cand;
  logic issue;
  logic free_any;
  entry_t free_idx;

  assign np_hdr  = req_hdr_t'(np_beat_i.hdr);
  assign rd_cand = np_valid_i && np_beat_i.sop && np_hdr.common.mtype == MSG_NP_RD && np_go_i;

  // Lowest free entry
  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_any = 1'b1;
        free_idx = entry_t'(e);
      end
    end
  end

  assign issue = rd_cand && free_any && (!ar_valid_q || ar_ready_i);

  // Tail of the new read's ID, taken from the table as it stands
  entry_mask_t tail_match;
  logic tail_exists;
  entry_t tail_idx;

  always_comb begin
    for (int e = 0; e < READS; e++) begin
      tail_match[e] = valid_q[e] && tail_q[e] && id_q[e] == np_hdr.common.id;
    end
  end

  always_comb begin
    tail_idx = '0;
    for (int e = 0; e < READS; e++) begin
      if (tail_match[e]) tail_idx = tail_idx | entry_t'(e);
    end
  end

  assign tail_exists = |tail_match;

  // ===========================================================================
  // Completion stage: the main R entry against its table entry
  // ===========================================================================
  entry_t idx;
  logic hit;
  logic hit_stale;
  beat_idx_t hit_beat;
  logic hit_last;
  logic [2:0] hit_size;
  lane_t hit_off;
  slot_cnt_t k_slots;
  logic retire;

  assign idx       = main_idx_q;
  assign hit       = main_hit_q;
  assign hit_stale = stale_q[idx] || session_end_i;
  assign hit_beat  = beats_q[idx];
  assign hit_last  = hit_beat == len_q[idx];
  assign hit_size  = size_q[idx];
  assign hit_off   = off_q[idx] & ~((lane_t'(1) << hit_size) - lane_t'(1));
  assign k_slots   = slot_cnt_t'(beat_slots(hit_size));

  // Next lane offset of the entry
  lane_t step;
  lane_t wrap_mask;
  lane_t off_next;
  logic [10:0] wrap_bytes;

  assign step       = lane_t'(1) << hit_size;
  assign wrap_bytes = (11'(len_q[idx]) + 11'd1) << hit_size;
  assign wrap_mask  = (wrap_bytes < 11'(DATA_BYTES)) ? lane_t'(wrap_bytes - 11'd1) : {LANE_W{1'b1}};

  always_comb begin
    unique case (burst_q[idx])
      BURST_FIXED: off_next = off_q[idx];
      BURST_WRAP:  off_next = (off_q[idx] & ~wrap_mask) | ((off_q[idx] + step) & wrap_mask);
      default:     off_next = off_q[idx] + step;
    endcase
  end

  // Container moved down to byte 0, bytes past it cleared
  logic [DATA_W-1:0] shifted;
  logic [DATA_W-1:0] container;
  slot_t [BEAT_SLOTS-1:0] cont_slot;

  assign shifted = main_q.data >> {hit_off, 3'b000};

  always_comb begin
    for (int b = 0; b < DATA_BYTES; b++) begin
      container[b*8+:8] = (b < (1 << hit_size)) ? shifted[b*8+:8] : 8'h00;
    end
  end

  assign cont_slot = container;

  // ===========================================================================
  // Completion assembly
  // ===========================================================================
  // A beat of another transaction closes the open completion first. When that
  // beat would close its own completion too, it waits a cycle, so at most one
  // completion is pushed per cycle.
  logic other;
  logic fresh;
  slot_cnt_t base;
  slot_cnt_t used_new;
  logic closes;
  logic take;
  logic push_old;
  logic push_new;
  slot_t [CHUNK_SLOTS-1:0] merged_data;
  slot_cnt_t resp_pos;
  logic [2*CHUNK_SLOTS-1:0] merged_resp;

  assign other    = asm_valid_q && asm_idx_q != idx;
  assign fresh    = !asm_valid_q || other;
  assign base     = fresh ? '0 : asm_used_q;
  assign used_new = base + k_slots;
  assign closes   = hit_last || used_new == slot_cnt_t'(CHUNK_SLOTS);
  assign resp_pos = fresh ? '0 : asm_nbeats_q;

  always_comb begin
    take     = 1'b0;
    push_old = 1'b0;
    push_new = 1'b0;
    if (main_valid_q) begin
      if (!hit || hit_stale) begin
        take = 1'b1;
      end else if (other) begin
        push_old = chunk_room_i;
        take     = chunk_room_i && !closes;
      end else if (closes) begin
        push_new = chunk_room_i;
        take     = chunk_room_i;
      end else begin
        take = 1'b1;
      end
    end
  end

  assign retire = take && hit && hit_last;

  always_comb begin
    merged_data = fresh ? '0 : asm_data_q;
    merged_resp = fresh ? '0 : asm_resp_q;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (s < int'(k_slots)) begin
        merged_data[(int'(base)+s)%CHUNK_SLOTS] = cont_slot[s];
      end
    end
    merged_resp[2*int'(resp_pos)+:2] = main_q.resp;
  end

  // Completion header and data
  cpl_hdr_t push_hdr;

  always_comb begin
    push_hdr                = '0;
    push_hdr.common.mtype   = MSG_CPL_RD;
    push_hdr.common.tag     = asm_tag_q;
    push_hdr.common.id      = asm_id_q;
    push_hdr.common.relaxed = asm_relaxed_q;
    push_hdr.common.beat    = asm_first_q;
    push_hdr.common.nbeats  = 5'(asm_nbeats_q);
    push_hdr.common.len     = asm_used_q;
    push_hdr.common.last    = 1'b0;
    push_hdr.resp           = 32'(asm_resp_q);
    if (push_new) begin
      push_hdr.common.tag     = tag_q[idx];
      push_hdr.common.id      = id_q[idx];
      push_hdr.common.relaxed = relaxed_q[idx];
      push_hdr.common.beat    = fresh ? hit_beat : asm_first_q;
      push_hdr.common.nbeats  = 5'(fresh ? slot_cnt_t'(1) : asm_nbeats_q + slot_cnt_t'(1));
      push_hdr.common.len     = used_new;
      push_hdr.common.last    = hit_last;
      push_hdr.resp           = 32'(merged_resp);
    end
  end

  assign chunk_valid_o = push_old || push_new;
  assign chunk_o       = {(push_new ? merged_data : asm_data_q), slot_t'(push_hdr)};

  // ===========================================================================
  // R lookup on accept
  // ===========================================================================
  // The ID compare runs in the cycle a beat is accepted, against the heads as
  // they stand after this cycle's retire, so the completion stage starts from
  // a registered entry index. A waiting spare beat whose head retires moves on
  // to the next read of its ID in the same way.
  entry_mask_t head_after;
  entry_mask_t port_match;
  logic port_hit;
  entry_t port_idx;
  logic spare_moves;
  logic accept;
  logic drain;

  always_comb begin
    head_after = head_q;
    if (retire) begin
      head_after[idx] = 1'b0;
      if (!tail_q[idx]) head_after[next_q[idx]] = 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < READS; e++) begin
      port_match[e] = valid_q[e] && head_after[e] && id_q[e] == r_i.id;
    end
  end

  always_comb begin
    port_idx = '0;
    for (int e = 0; e < READS; e++) begin
      if (port_match[e]) port_idx = port_idx | entry_t'(e);
    end
  end

  assign port_hit    = |port_match;
  assign spare_moves = retire && spare_hit_q && spare_idx_q == idx;

  assign accept      = r_valid_i && r_ready_q;
  assign drain       = !main_valid_q || take;

  always_comb begin
    main_valid_d  = main_valid_q;
    main_d        = main_q;
    main_idx_d    = main_idx_q;
    main_hit_d    = main_hit_q;
    spare_valid_d = spare_valid_q;
    spare_d       = spare_q;
    spare_idx_d   = spare_idx_q;
    spare_hit_d   = spare_hit_q;

    if (spare_moves) begin
      spare_idx_d = next_q[idx];
      spare_hit_d = !tail_q[idx];
    end

    if (drain && spare_valid_q) begin
      main_valid_d  = 1'b1;
      main_d        = spare_q;
      main_idx_d    = spare_idx_d;
      main_hit_d    = spare_hit_d;
      spare_valid_d = 1'b0;
    end else if (drain) begin
      main_valid_d = accept;
      main_d       = r_i;
      main_idx_d   = port_idx;
      main_hit_d   = port_hit;
    end else if (accept) begin
      spare_valid_d = 1'b1;
      spare_d       = r_i;
      spare_idx_d   = port_idx;
      spare_hit_d   = port_hit;
    end
  end

  assign r_ready_d = !spare_valid_d;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    asm_valid_d   = asm_valid_q;
    asm_idx_d     = asm_idx_q;
    asm_tag_d     = asm_tag_q;
    asm_id_d      = asm_id_q;
    asm_relaxed_d = asm_relaxed_q;
    asm_first_d   = asm_first_q;
    asm_nbeats_d  = asm_nbeats_q;
    asm_used_d    = asm_used_q;
    asm_resp_d    = asm_resp_q;
    asm_data_d    = asm_data_q;

    if (push_old) begin
      asm_valid_d = 1'b0;
    end

    if (take && hit && !hit_stale) begin
      if (closes) begin
        asm_valid_d = 1'b0;
      end else begin
        asm_valid_d   = 1'b1;
        asm_idx_d     = idx;
        asm_tag_d     = tag_q[idx];
        asm_id_d      = id_q[idx];
        asm_relaxed_d = relaxed_q[idx];
        asm_first_d   = fresh ? hit_beat : asm_first_q;
        asm_nbeats_d  = (fresh ? '0 : asm_nbeats_q) + slot_cnt_t'(1);
        asm_used_d    = used_new;
        asm_resp_d    = merged_resp;
        asm_data_d    = merged_data;
      end
    end

    // An ended session leaves nothing to complete
    if (session_end_i) begin
      asm_valid_d = 1'b0;
    end

    ar_valid_d = ar_valid_q && !ar_ready_i;
    ar_d       = ar_q;
    if (issue) begin
      ar_valid_d = 1'b1;
      ar_d = '{
          id      : np_hdr.common.id,
          addr    : np_hdr.addr,
          len     : 8'(np_hdr.axlen),
          size    : np_hdr.size,
          burst   : np_hdr.burst,
          lock    : 1'b0,
          cache   : np_hdr.cache,
          prot    : np_hdr.prot,
          qos     : np_hdr.common.qos,
          relaxed : np_hdr.common.relaxed
      };
    end

    count_d = count_q + (ENTRY_W + 1)'(issue) - (ENTRY_W + 1)'(retire);
  end

  // A tail that retires in the cycle of an append was the only entry of its
  // ID, so the new read becomes the head instead of its successor.
  logic link;

  assign link = tail_exists && !(retire && tail_idx == idx);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      stale_q       <= '0;
      count_q       <= '0;
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      r_ready_q     <= 1'b0;
      asm_valid_q   <= 1'b0;
      ar_valid_q    <= 1'b0;
    end else begin
      count_q       <= count_d;
      main_valid_q  <= main_valid_d;
      spare_valid_q <= spare_valid_d;
      r_ready_q     <= r_ready_d;
      asm_valid_q   <= asm_valid_d;
      ar_valid_q    <= ar_valid_d;

      if (session_end_i) begin
        stale_q <= '1;
      end

      // Retire the head, its successor becomes the head
      if (retire) begin
        valid_q[idx] <= 1'b0;
        head_q[idx]  <= 1'b0;
        tail_q[idx]  <= 1'b0;
        if (!tail_q[idx]) begin
          head_q[next_q[idx]] <= 1'b1;
        end
      end

      // Append to the list of its ID
      if (issue) begin
        valid_q[free_idx] <= 1'b1;
        head_q[free_idx]  <= !link;
        tail_q[free_idx]  <= 1'b1;
        stale_q[free_idx] <= stale_i;
        if (link) begin
          tail_q[tail_idx] <= 1'b0;
        end
      end
    end
  end

  // Table fields and R entries, qualified by valid_q and the entry valids
  always_ff @(posedge clk_i) begin
    main_q        <= main_d;
    main_idx_q    <= main_idx_d;
    main_hit_q    <= main_hit_d;
    spare_q       <= spare_d;
    spare_idx_q   <= spare_idx_d;
    spare_hit_q   <= spare_hit_d;
    asm_idx_q     <= asm_idx_d;
    asm_tag_q     <= asm_tag_d;
    asm_id_q      <= asm_id_d;
    asm_relaxed_q <= asm_relaxed_d;
    asm_first_q   <= asm_first_d;
    asm_nbeats_q  <= asm_nbeats_d;
    asm_used_q    <= asm_used_d;
    asm_resp_q    <= asm_resp_d;
    asm_data_q    <= asm_data_d;
    ar_q          <= ar_d;

    if (take && hit) begin
      beats_q[idx] <= hit_beat + beat_idx_t'(1);
      off_q[idx]   <= off_next;
    end

    if (issue) begin
      if (link) begin
        next_q[tail_idx] <= free_idx;
      end
      id_q[free_idx]      <= np_hdr.common.id;
      tag_q[free_idx]     <= np_hdr.common.tag;
      relaxed_q[free_idx] <= np_hdr.common.relaxed;
      size_q[free_idx]    <= np_hdr.size;
      burst_q[free_idx]   <= np_hdr.burst;
      len_q[free_idx]     <= np_hdr.axlen;
      off_q[free_idx]     <= lane_t'(np_hdr.addr);
      beats_q[free_idx]   <= '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign np_pop_o   = issue;
  assign r_ready_o  = r_ready_q;
  assign r_held_o   = main_valid_q;
  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;
  assign count_o    = count_q;
  assign open_o     = asm_valid_q;

  logic unused_fields;
  assign unused_fields = ^{np_beat_i.slots, np_beat_i.count, np_beat_i.eop, np_beat_i.abort,
                           np_beat_i.stamp, main_q.id, main_q.last};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_ar, ar_valid_o, ar_ready_i, ar_o)
  `PYL_ASSERT_HANDSHAKE(a_r, r_valid_i, r_ready_o, r_i)
  `PYL_ASSERT(a_r_known_id, main_valid_q |-> hit)
  `PYL_ASSERT(a_r_entry_id, (main_valid_q && hit) |-> id_q[idx] == main_q.id && head_q[idx])
  `PYL_ASSERT(a_r_last, (main_valid_q && hit) |-> main_q.last == hit_last)
  `PYL_ASSERT(a_one_head, $onehot0(port_match))
  `PYL_ASSERT(a_head_valid, (head_q & ~valid_q) == '0)
  `PYL_ASSERT(a_tail_valid, (tail_q & ~valid_q) == '0)
  `PYL_ASSERT(a_one_tail, $onehot0(tail_match))
  `PYL_ASSERT(a_no_overrun, accept |-> !spare_valid_q)
  `PYL_ASSERT(a_spare_behind_main, spare_valid_q |-> main_valid_q)
  `PYL_ASSERT(a_count, count_q <= (ENTRY_W + 1)'(READS))
  `PYL_ASSERT(a_push_room, chunk_valid_o |-> chunk_room_i)
  `PYL_ASSERT(a_issue_after_last, issue |-> !valid_q[free_idx])
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ar_valid_o, np_pop_o, r_ready_o, chunk_valid_o, count_o})
  `PYL_COVER(c_close_by_other, push_old)
  `PYL_COVER(c_issue_and_retire, issue && retire)
  `PYL_COVER(c_spare_moves, spare_moves)
  `PYL_COVER(c_append_to_retiring_tail, issue && retire && tail_exists && !link)

endmodule
