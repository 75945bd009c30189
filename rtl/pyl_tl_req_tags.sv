// =============================================================================
// pyl_tl_req_tags.sv : Requester tags, room ring and completion timer
// =============================================================================

module pyl_tl_req_tags
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 session_up_i,
    input logic                 session_end_i,
    input logic [TIMEOUT_W-1:0] cpl_timeout_i,

    // Allocation, from the NP arbiter
    output logic                        tag_avail_o,
    output tag_t                        tag_next_o,
    input  logic      [TXN_SLOTS_W-1:0] room_slots_i,
    output logic                        room_ok_o,
    input  logic                        alloc_valid_i,
    input  logic                        alloc_read_i,
    input  tag_info_t                   alloc_info_i,
    input  logic                        append_valid_i,
    input  tag_t                        append_tag_i,
    input  logic                        np_idle_i,

    // Lookup and updates, from the completion intake
    input  tag_t                           lk_tag_i,
    output logic       [              1:0] lk_state_o,
    output logic                           lk_rx_done_o,
    output tag_info_t                      lk_info_o,
    output logic       [              4:0] lk_received_o,
    output cbuf_addr_t                     lk_base_o,
    input  logic                           ik_active_i,
    input  tag_t                           ik_tag_i,
    input  logic                           up_valid_i,
    input  tag_t                           up_tag_i,
    input  logic       [              3:0] up_beat_i,
    input  logic       [              4:0] up_nbeats_i,
    input  logic                           up_last_i,
    input  logic       [      STAMP_W-1:0] up_stamp_i,
    input  logic       [2*CHUNK_SLOTS-1:0] up_resp_i,
    input  logic                           late_last_i,
    input  tag_t                           late_tag_i,

    // Queries and releases, from the response path
    input  tag_t                     rs_tag_i,
    output tag_info_t                rs_info_o,
    output logic       [        4:0] rs_received_o,
    output logic                     rs_answered_o,
    output logic       [STAMP_W-1:0] rs_stamp_o,
    output logic       [       31:0] rs_resp_o,
    output cbuf_addr_t               rs_base_o,
    output res_t                     rs_res_o,
    input  logic                     rs_done_i,
    input  tag_t                     rs_done_tag_i,
    input  logic                     res_done_i,
    input  res_t                     res_done_idx_i,

    // Arrival order, and the entry being added to it
    output logic       arr_valid_o,
    input  logic       arr_ready_i,
    output arrive_t    arr_o,
    output cbuf_addr_t arr_base_o,
    output logic       arr_empty_o,
    output logic       new_valid_o,
    output arrive_t    new_o,
    input  logic       new_take_i,

    // Local answers
    input  logic   local_wr_valid_i,
    output logic   local_wr_ready_o,
    input  local_t local_wr_i,
    input  logic   local_rd_valid_i,
    output logic   local_rd_ready_o,
    input  local_t local_rd_i,

    output logic       timeout_o,
    output logic [7:0] tags_used_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  localparam logic [1:0] TAG_FREE = 2'd0;
  localparam logic [1:0] TAG_OUT = 2'd1;
  localparam logic [1:0] TAG_RETIRED = 2'd2;

  // ===========================================================================
  // Tag table
  // ===========================================================================
  logic       [        1:0] state_d   [TAGS];
  logic       [        1:0] state_q   [TAGS];
  tag_info_t                info_q    [TAGS];
  cbuf_addr_t               base_q    [TAGS];
  res_t                     res_q     [TAGS];
  logic       [        4:0] received_d[TAGS];
  logic       [        4:0] received_q[TAGS];
  logic       [STAMP_W-1:0] stamp_q   [TAGS];
  logic       [       31:0] resp_d    [TAGS];
  logic       [       31:0] resp_q    [TAGS];
  logic       [        1:0] age_d     [TAGS];
  logic       [        1:0] age_q     [TAGS];
  logic [TAGS-1:0] rx_done_d, rx_done_q;
  logic [TAGS-1:0] answered_d, answered_q;
  logic [TAGS-1:0] queued_d, queued_q;
  logic [TAGS-1:0] r_done_d, r_done_q;
  logic [TAGS-1:0] ended_d, ended_q;
  logic [TAGS-1:0] free_vec;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      free_vec[t] = state_q[t] == TAG_FREE;
    end
  end

  always_comb begin
    tag_next_o = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (free_vec[t]) begin
        tag_next_o = tag_t'(t);
      end
    end
  end

  assign tag_avail_o = |free_vec;

  // ===========================================================================
  // Room ring and reservations
  // ===========================================================================
  logic [ROOM_W-1:0] alloc_ptr_d, alloc_ptr_q;
  logic [ROOM_W-1:0] room_free_d, room_free_q;
  logic [TXN_SLOTS_W-1:0] res_size_q[RES_ENTRIES];
  logic [RES_ENTRIES-1:0] res_done_d, res_done_q;
  res_t res_head_d, res_head_q;
  res_t res_tail_d, res_tail_q;
  logic [RES_W:0] res_count_d, res_count_q;
  logic res_full_d, res_full_q;
  logic res_release;

  // Free room and a full reservation list are kept in registers, so the room
  // check is one compare against the transaction's slots.
  assign room_ok_o   = room_free_q >= ROOM_W'(room_slots_i) && !res_full_q;
  assign res_release = res_count_q != '0 && res_done_q[res_head_q];

  always_comb begin
    alloc_ptr_d = alloc_ptr_q;
    room_free_d = room_free_q;
    res_done_d  = res_done_q;
    res_head_d  = res_head_q;
    res_tail_d  = res_tail_q;
    res_count_d = res_count_q;

    if (res_done_i) begin
      res_done_d[res_done_idx_i] = 1'b1;
    end
    if (res_release) begin
      room_free_d = room_free_d + ROOM_W'(res_size_q[res_head_q]);
      res_head_d  = res_head_q + res_t'(1);
      res_count_d = res_count_d - (RES_W + 1)'(1);
    end
    if (alloc_valid_i && alloc_read_i) begin
      alloc_ptr_d            = alloc_ptr_q + ROOM_W'(room_slots_i);
      room_free_d            = room_free_d - ROOM_W'(room_slots_i);
      res_done_d[res_tail_q] = 1'b0;
      res_tail_d             = res_tail_q + res_t'(1);
      res_count_d            = res_count_d + (RES_W + 1)'(1);
    end
    res_full_d = res_count_d == (RES_W + 1)'(RES_ENTRIES);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      room_free_q <= ROOM_W'(CBUF_SLOTS);
      res_full_q  <= 1'b0;
      res_done_q  <= '0;
      res_head_q  <= '0;
      res_tail_q  <= '0;
      res_count_q <= '0;
    end else begin
      alloc_ptr_q <= alloc_ptr_d;
      room_free_q <= room_free_d;
      res_full_q  <= res_full_d;
      res_done_q  <= res_done_d;
      res_head_q  <= res_head_d;
      res_tail_q  <= res_tail_d;
      res_count_q <= res_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i && alloc_read_i) begin
      res_size_q[res_tail_q] <= room_slots_i;
    end
  end

  // ===========================================================================
  // Issue order list
  // ===========================================================================
  // Doubly linked in flops, so a completion can unlink any tag while the
  // timer looks only at the oldest one.
  tag_t next_d[TAGS];
  tag_t next_q[TAGS];
  tag_t prev_d[TAGS];
  tag_t prev_q[TAGS];
  tag_t head_d, head_q;
  tag_t tail_d, tail_q;
  logic [TAG_W:0] list_count_d, list_count_q;
  logic unlink;
  tag_t unlink_tag;

  always_comb begin
    tag_t link_prev;
    tag_t link_next;
    next_d       = next_q;
    prev_d       = prev_q;
    head_d       = head_q;
    tail_d       = tail_q;
    list_count_d = list_count_q;
    link_prev    = prev_q[unlink_tag];
    link_next    = next_q[unlink_tag];

    if (unlink) begin
      if (head_q == unlink_tag) begin
        head_d = link_next;
      end else begin
        next_d[link_prev] = link_next;
      end
      if (tail_q == unlink_tag) begin
        tail_d = link_prev;
      end else begin
        prev_d[link_next] = link_prev;
      end
      list_count_d = list_count_d - (TAG_W + 1)'(1);
    end

    if (append_valid_i) begin
      if (list_count_d == '0) begin
        head_d = append_tag_i;
      end else begin
        next_d[tail_d]       = append_tag_i;
        prev_d[append_tag_i] = tail_d;
      end
      tail_d       = append_tag_i;
      list_count_d = list_count_d + (TAG_W + 1)'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      list_count_q <= '0;
      for (int t = 0; t < TAGS; t++) begin
        next_q[t] <= '0;
        prev_q[t] <= '0;
      end
    end else begin
      head_q       <= head_d;
      tail_q       <= tail_d;
      list_count_q <= list_count_d;
      next_q       <= next_d;
      prev_q       <= prev_d;
    end
  end

  // ===========================================================================
  // Order within each ID
  // ===========================================================================
  // Completions of one ID and direction can arrive out of issue order, for
  // example when one of them was lost and is retired later. A tag whose first
  // chunk comes while the tag issued before it in its ID and direction is not
  // yet in the arrival queue is parked, and it enters the queue right after
  // that tag. The previous tag is found a cycle after the allocation, long
  // before any completion can arrive. Retirement waits while a parked tag
  // enters, so the list head never waits for a tag behind it.
  logic                link_valid_q;
  tag_t                link_tag_q;
  logic                link_write_q;
  logic [ID_MAX_W-1:0] link_id_q;
  logic [    TAGS-1:0] link_match;
  logic [TAGS-1:0] newest_d, newest_q;
  logic [TAGS-1:0] wait_d, wait_q;
  logic [TAGS-1:0] parked_d, parked_q;
  logic [TAGS-1:0] follower_valid_d, follower_valid_q;
  tag_t            follower_d[TAGS];
  tag_t            follower_q[TAGS];
  logic [TAGS-1:0] wake_vec;
  logic            wake_any;
  tag_t            wake_tag;
  logic            tag_push;
  tag_t            push_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= alloc_valid_i;
    end
  end

  // Link fields, qualified by link_valid_q
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      link_tag_q   <= tag_next_o;
      link_write_q <= alloc_info_i.is_write;
      link_id_q    <= alloc_info_i.id;
    end
  end

  // A tag entering the queue in the link cycle needs no follower
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      link_match[t] = link_valid_q && newest_q[t] && info_q[t].is_write == link_write_q
                    && info_q[t].id == link_id_q && !(tag_push && push_tag == tag_t'(t));
    end
  end

  assign wake_vec = parked_q & ~wait_q;
  assign wake_any = |wake_vec;

  always_comb begin
    wake_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (wake_vec[t]) begin
        wake_tag = tag_t'(t);
      end
    end
  end

  // ===========================================================================
  // Completion timer
  // ===========================================================================
  // A tick every CPL_TIMEOUT cycles ages every queued tag, and a tag expires
  // at its second tick, so it is answered between CPL_TIMEOUT and twice that
  // after it was queued. Two bits per tag replace a time stamp.
  localparam logic [1:0] AGE_EXPIRED = 2'd2;

  logic [TIMEOUT_W-1:0] now_d, now_q;
  logic tick_d, tick_q;
  logic timer_on_q;
  logic head_expired;
  logic retire;

  always_comb begin
    now_d  = now_q + TIMEOUT_W'(1);
    tick_d = 1'b0;
    if (cpl_timeout_i == '0) begin
      now_d = '0;
    end else if (now_d >= cpl_timeout_i) begin
      now_d  = '0;
      tick_d = 1'b1;
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      age_d[t] = age_q[t];
      if (tick_q && age_q[t] != AGE_EXPIRED) begin
        age_d[t] = age_q[t] + 2'd1;
      end
    end
    if (append_valid_i) begin
      age_d[append_tag_i] = '0;
    end
  end

  // Tags of an ended session keep retiring after the next session is up,
  // because the session can be down for fewer cycles than there are tags.
  assign head_expired = !session_up_i || ended_q[head_q]
                      || (timer_on_q && age_q[head_q] == AGE_EXPIRED);
  assign retire       = list_count_q != '0 && head_expired && !up_valid_i && !wake_any
                      && !(ik_active_i && ik_tag_i == head_q);

  assign unlink = retire || (up_valid_i && up_last_i);
  assign unlink_tag = retire ? head_q : up_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      tick_q     <= 1'b0;
      timer_on_q <= 1'b0;
      timeout_o  <= 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        age_q[t] <= '0;
      end
    end else begin
      now_q      <= now_d;
      tick_q     <= tick_d;
      timer_on_q <= cpl_timeout_i != '0;
      timeout_o  <= retire && session_up_i && !ended_q[head_q];
      age_q      <= age_d;
    end
  end

  // ===========================================================================
  // Arrival order
  // ===========================================================================
  logic                    arr_push;
  arrive_t                 arr_entry;
  logic    [ARR_CNT_W-1:0] arr_count;
  logic                    first_chunk;
  logic                    first_push;
  logic                    first_park;
  logic                    wake_push;
  logic                    retire_push;
  logic                    local_ok;

  assign first_chunk = up_valid_i && !queued_q[up_tag_i];
  assign first_push = first_chunk && !wait_q[up_tag_i];
  assign first_park = first_chunk && wait_q[up_tag_i];
  assign wake_push = wake_any && !first_push;
  assign retire_push = retire && !queued_q[head_q];
  assign local_ok    = list_count_q == '0 && parked_q == '0 && np_idle_i && !up_valid_i && !retire
                     && arr_count < ARR_CNT_W'(TAGS);

  assign local_wr_ready_o = local_ok;
  assign local_rd_ready_o = local_ok && !local_wr_valid_i;

  always_comb begin
    arr_push  = 1'b0;
    arr_entry = '0;
    if (first_push) begin
      arr_push           = 1'b1;
      arr_entry.tag      = up_tag_i;
      arr_entry.is_write = info_q[up_tag_i].is_write;
    end else if (wake_push) begin
      arr_push           = 1'b1;
      arr_entry.tag      = wake_tag;
      arr_entry.is_write = info_q[wake_tag].is_write;
    end else if (retire_push) begin
      arr_push           = 1'b1;
      arr_entry.tag      = head_q;
      arr_entry.is_write = info_q[head_q].is_write;
    end else if (local_wr_valid_i && local_ok) begin
      arr_push               = 1'b1;
      arr_entry.is_local     = 1'b1;
      arr_entry.is_write     = 1'b1;
      arr_entry.local_answer = local_wr_i;
    end else if (local_rd_valid_i && local_ok) begin
      arr_push               = 1'b1;
      arr_entry.is_local     = 1'b1;
      arr_entry.local_answer = local_rd_i;
    end
  end

  assign tag_push = first_push || wake_push || retire_push;
  assign push_tag = arr_entry.tag;

  always_comb begin
    newest_d         = newest_q;
    wait_d           = wait_q;
    parked_d         = parked_q;
    follower_valid_d = follower_valid_q;
    follower_d       = follower_q;

    if (alloc_valid_i) begin
      newest_d[tag_next_o]         = 1'b0;
      wait_d[tag_next_o]           = 1'b0;
      parked_d[tag_next_o]         = 1'b0;
      follower_valid_d[tag_next_o] = 1'b0;
    end

    // Previous tag of the same ID and direction
    if (link_valid_q) begin
      newest_d[link_tag_q] = 1'b1;
      wait_d[link_tag_q]   = |link_match;
      for (int t = 0; t < TAGS; t++) begin
        if (link_match[t]) begin
          newest_d[t]         = 1'b0;
          follower_valid_d[t] = 1'b1;
          follower_d[t]       = link_tag_q;
        end
      end
    end

    if (first_park) begin
      parked_d[up_tag_i] = 1'b1;
    end

    // Entry queued, its follower may enter next
    if (tag_push) begin
      newest_d[push_tag] = 1'b0;
      parked_d[push_tag] = 1'b0;
      if (follower_valid_q[push_tag]) begin
        wait_d[follower_q[push_tag]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q         <= '0;
      wait_q           <= '0;
      parked_q         <= '0;
      follower_valid_q <= '0;
      for (int t = 0; t < TAGS; t++) begin
        follower_q[t] <= '0;
      end
    end else begin
      newest_q         <= newest_d;
      wait_q           <= wait_d;
      parked_q         <= parked_d;
      follower_valid_q <= follower_valid_d;
      follower_q       <= follower_d;
    end
  end

  // The response path takes a completion itself while the queue is empty.
  // Other entries always pass through the queue, so nothing waits on the
  // response path's decision but a completion, and the entry offered is
  // built from the update register alone.
  assign new_valid_o = first_push;
  assign new_o = '{
          is_local: 1'b0,
          is_write: info_q[up_tag_i].is_write,
          tag: up_tag_i,
          local_answer: '0
      };

  pyl_tl_req_arrive u_arrive (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (arr_push && !new_take_i),
      .push_data_i(arr_entry),
      .valid_o    (arr_valid_o),
      .ready_i    (arr_ready_i),
      .data_o     (arr_o),
      .empty_o    (arr_empty_o),
      .count_o    (arr_count)
  );

  // ===========================================================================
  // Tag state
  // ===========================================================================
  always_comb begin
    logic [31:0] chunk_mask;
    logic [31:0] chunk_resp;
    state_d    = state_q;
    received_d = received_q;
    resp_d     = resp_q;
    rx_done_d  = rx_done_q;
    answered_d = answered_q;
    queued_d   = queued_q;
    r_done_d   = r_done_q;
    ended_d    = ended_q;
    chunk_mask = ((32'd1 << {up_nbeats_i, 1'b0}) - 32'd1) << {up_beat_i, 1'b0};
    chunk_resp = 32'(up_resp_i) << {up_beat_i, 1'b0};

    // Session end frees tags still waiting for a late completion
    if (session_end_i) begin
      for (int t = 0; t < TAGS; t++) begin
        if (state_q[t] == TAG_RETIRED) begin
          rx_done_d[t] = 1'b1;
        end
        if (state_q[t] == TAG_OUT) begin
          ended_d[t] = 1'b1;
        end
      end
    end

    if (up_valid_i) begin
      received_d[up_tag_i] = received_q[up_tag_i] + up_nbeats_i;
      resp_d[up_tag_i]     = (resp_q[up_tag_i] & ~chunk_mask) | (chunk_resp & chunk_mask);
      queued_d[up_tag_i]   = 1'b1;
      if (up_last_i) begin
        rx_done_d[up_tag_i] = 1'b1;
      end
    end

    if (late_last_i) begin
      rx_done_d[late_tag_i] = 1'b1;
    end

    if (retire) begin
      state_d[head_q]    = TAG_RETIRED;
      answered_d[head_q] = 1'b1;
      queued_d[head_q]   = 1'b1;
      if (!session_up_i || ended_q[head_q]) begin
        rx_done_d[head_q] = 1'b1;
      end
    end

    if (rs_done_i) begin
      r_done_d[rs_done_tag_i] = 1'b1;
    end

    for (int t = 0; t < TAGS; t++) begin
      if (state_q[t] != TAG_FREE && rx_done_q[t] && r_done_q[t]) begin
        state_d[t] = TAG_FREE;
      end
    end

    if (alloc_valid_i) begin
      state_d[tag_next_o]    = TAG_OUT;
      received_d[tag_next_o] = '0;
      resp_d[tag_next_o]     = '0;
      rx_done_d[tag_next_o]  = 1'b0;
      answered_d[tag_next_o] = 1'b0;
      queued_d[tag_next_o]   = 1'b0;
      r_done_d[tag_next_o]   = 1'b0;
      ended_d[tag_next_o]    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_done_q  <= '0;
      answered_q <= '0;
      queued_q   <= '0;
      r_done_q   <= '0;
      ended_q    <= '0;
      for (int t = 0; t < TAGS; t++) begin
        state_q[t]    <= TAG_FREE;
        received_q[t] <= '0;
        resp_q[t]     <= '0;
      end
    end else begin
      rx_done_q  <= rx_done_d;
      answered_q <= answered_d;
      queued_q   <= queued_d;
      r_done_q   <= r_done_d;
      ended_q    <= ended_d;
      state_q    <= state_d;
      received_q <= received_d;
      resp_q     <= resp_d;
    end
  end

  // Fields written once per allocation, qualified by the tag state
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      info_q[tag_next_o] <= alloc_info_i;
      base_q[tag_next_o] <= alloc_ptr_q[CBUF_ADDR_W-1:0];
      res_q[tag_next_o]  <= res_tail_q;
    end
    if (up_valid_i) begin
      stamp_q[up_tag_i] <= up_stamp_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic [7:0] used_d, used_q;

  // Counted from the registered states, one cycle behind
  always_comb begin
    used_d = '0;
    for (int t = 0; t < TAGS; t++) begin
      used_d = used_d + 8'(state_q[t] != TAG_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  assign tags_used_o = used_q;

  assign lk_state_o = state_q[lk_tag_i];
  assign lk_rx_done_o = rx_done_q[lk_tag_i];
  assign lk_info_o = info_q[lk_tag_i];
  assign lk_received_o = received_q[lk_tag_i];
  assign lk_base_o = base_q[lk_tag_i];

  assign rs_info_o = info_q[rs_tag_i];
  assign rs_received_o = received_q[rs_tag_i];
  assign rs_answered_o = answered_q[rs_tag_i];
  assign rs_stamp_o = stamp_q[rs_tag_i];
  assign rs_resp_o = resp_q[rs_tag_i];
  assign rs_base_o = base_q[rs_tag_i];
  assign rs_res_o = res_q[rs_tag_i];
  assign arr_base_o = base_q[arr_o.tag];

  assign busy_o = used_q != '0 || list_count_q != '0 || res_count_q != '0 || !arr_empty_o
                  || timeout_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_take_offered, new_take_i |-> new_valid_o)
  `PYL_ASSERT(a_alloc_free, alloc_valid_i |-> tag_avail_o)
  `PYL_ASSERT(a_alloc_room, (alloc_valid_i && alloc_read_i) |-> room_ok_o)
  `PYL_ASSERT(a_append_out, append_valid_i |-> state_q[append_tag_i] == TAG_OUT)
  `PYL_ASSERT(a_update_out, up_valid_i |-> state_q[up_tag_i] == TAG_OUT)
  `PYL_ASSERT(a_list_bound, list_count_q <= (TAG_W + 1)'(TAGS))
  `PYL_ASSERT(a_room_bound, room_free_q <= ROOM_W'(CBUF_SLOTS))
  `PYL_ASSERT(a_release_order, rs_done_i |-> state_q[rs_done_tag_i] != TAG_FREE)
  `PYL_ASSERT(a_push_in_turn, tag_push |-> !wait_q[push_tag])
  `PYL_ASSERT(a_link_single, $onehot0(link_match))
  `PYL_ASSERT(a_link_fresh, (link_match & follower_valid_q) == '0)
  `PYL_ASSERT(
      a_link_before_use,
      link_valid_q |-> !(up_valid_i && up_tag_i == link_tag_q) && !(retire && head_q == link_tag_q))
  `PYL_ASSERT(a_parked_held, (parked_q & free_vec) == '0)
  `PYL_ASSERT(a_one_push, $onehot0({first_push, wake_push, retire_push}))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {tag_avail_o, room_ok_o, arr_valid_o, busy_o})
`ifndef SYNTHESIS
  // Write tags taken and not yet listed, whose answers go ahead of any local
  // write answer
  logic [1:0] unlisted_wr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlisted_wr_q <= '0;
    end else begin
      unlisted_wr_q <= unlisted_wr_q + 2'(alloc_valid_i && alloc_info_i.is_write)
                     - 2'(append_valid_i && info_q[append_tag_i].is_write);
    end
  end
  `PYL_ASSERT(a_unlisted_wr_bound, unlisted_wr_q <= 2'd1)
  `PYL_ASSERT(a_local_wr_behind_tags,
              (arr_push && arr_entry.is_local && arr_entry.is_write) |-> unlisted_wr_q == '0)
`endif
  `PYL_COVER(c_timeout, retire && session_up_i)
  `PYL_COVER(c_ended_retire, retire && session_up_i && ended_q[head_q])
  `PYL_COVER(c_tags_exhausted, !tag_avail_o)
  `PYL_COVER(c_room_short, !room_ok_o && res_count_q != '0)
  `PYL_COVER(c_parked, first_park)
  `PYL_COVER(c_wake, wake_push)

endmodule
