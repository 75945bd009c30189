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

    // Lookup and updates, from the read completion intake
    input  tag_t                           rd_lk_tag_i,
    output logic       [              1:0] rd_lk_state_o,
    output logic                           rd_lk_rx_done_o,
    output tag_info_t                      rd_lk_info_o,
    output logic       [              4:0] rd_lk_received_o,
    output cbuf_addr_t                     rd_lk_base_o,
    input  logic                           rd_ik_active_i,
    input  tag_t                           rd_ik_tag_i,
    input  logic                           rd_up_valid_i,
    input  tag_t                           rd_up_tag_i,
    input  logic       [              3:0] rd_up_beat_i,
    input  logic       [              4:0] rd_up_nbeats_i,
    input  logic                           rd_up_last_i,
    input  logic       [      STAMP_W-1:0] rd_up_stamp_i,
    input  logic       [2*CHUNK_SLOTS-1:0] rd_up_resp_i,
    input  logic                           rd_late_last_i,
    input  tag_t                           rd_late_tag_i,

    // Lookup and updates, from the write completion intake
    input  tag_t                    wr_lk_tag_i,
    output logic      [        1:0] wr_lk_state_o,
    output logic                    wr_lk_rx_done_o,
    output tag_info_t               wr_lk_info_o,
    input  logic                    wr_ik_active_i,
    input  tag_t                    wr_ik_tag_i,
    input  logic                    wr_up_valid_i,
    input  tag_t                    wr_up_tag_i,
    input  logic      [STAMP_W-1:0] wr_up_stamp_i,
    input  logic      [        1:0] wr_up_resp_i,
    input  logic                    wr_late_last_i,
    input  tag_t                    wr_late_tag_i,

    // Queries and releases, from the R return
    input  tag_t              rs_tag_i,
    output tag_info_t         rs_info_o,
    output logic       [31:0] rs_resp_o,
    output cbuf_addr_t        rs_base_o,
    output res_t              rs_res_o,
    input  logic              rs_done_i,
    input  tag_t              rs_done_tag_i,
    input  logic              res_done_i,
    input  res_t              res_done_idx_i,

    // Queries and releases, from the B return
    input  tag_t                    bs_tag_i,
    output tag_info_t               bs_info_o,
    output logic      [        4:0] bs_received_o,
    output logic                    bs_answered_o,
    output logic      [STAMP_W-1:0] bs_stamp_o,
    output logic      [        1:0] bs_resp_o,
    input  logic                    bs_done_i,
    input  tag_t                    bs_done_tag_i,

    // Arrival order of reads, and the entry being added to it
    output logic       rd_arr_valid_o,
    input  logic       rd_arr_ready_i,
    output rd_arrive_t rd_arr_o,
    output cbuf_addr_t rd_arr_base_o,
    output logic       rd_arr_empty_o,
    output logic       rd_new_valid_o,
    output rd_arrive_t rd_new_o,
    input  logic       rd_new_take_i,

    // Arrival order of writes, and the entry being added to it
    output logic    wr_arr_valid_o,
    input  logic    wr_arr_ready_i,
    output arrive_t wr_arr_o,
    output logic    wr_arr_empty_o,
    output logic    wr_new_valid_o,
    output arrive_t wr_new_o,
    input  logic    wr_new_take_i,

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

  // Reads and writes keep separate issue lists
  localparam int unsigned DIRS = 2;
  localparam int unsigned DIR_RD = 0;
  localparam int unsigned DIR_WR = 1;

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
  logic [TAGS-1:0] write_vec;
  logic [ID_MAX_W-1:0] id_vec[TAGS];
  logic [3:0] axlen_vec[TAGS];

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      free_vec[t]  = state_q[t] == TAG_FREE;
      write_vec[t] = info_q[t].is_write;
      id_vec[t]    = info_q[t].id;
      axlen_vec[t] = info_q[t].axlen;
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
  cbuf_addr_t room_base;
  res_t       res_next;
  logic       room_busy;

  pyl_tl_req_room u_room (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .room_slots_i  (room_slots_i),
      .room_ok_o     (room_ok_o),
      .alloc_i       (alloc_valid_i && alloc_read_i),
      .base_o        (room_base),
      .res_next_o    (res_next),
      .res_done_i    (res_done_i),
      .res_done_idx_i(res_done_idx_i),
      .busy_o        (room_busy)
  );

  // ===========================================================================
  // Completion updates by direction
  // ===========================================================================
  logic [DIRS-1:0] update;
  logic [DIRS-1:0] update_last;
  tag_t            update_tag  [DIRS];
  logic [DIRS-1:0] ik_active;
  tag_t            ik_tag      [DIRS];

  assign update[DIR_RD]      = rd_up_valid_i;
  assign update_last[DIR_RD] = rd_up_last_i;
  assign update_tag[DIR_RD]  = rd_up_tag_i;
  assign ik_active[DIR_RD]   = rd_ik_active_i;
  assign ik_tag[DIR_RD]      = rd_ik_tag_i;

  // A write completion is always the last of its transaction
  assign update[DIR_WR]      = wr_up_valid_i;
  assign update_last[DIR_WR] = 1'b1;
  assign update_tag[DIR_WR]  = wr_up_tag_i;
  assign ik_active[DIR_WR]   = wr_ik_active_i;
  assign ik_tag[DIR_WR]      = wr_ik_tag_i;

  // ===========================================================================
  // Issue order lists
  // ===========================================================================
  // Doubly linked in flops, so a completion can unlink any tag while the
  // timer looks only at the oldest one. The two lists share the link arrays,
  // because a tag is in one list at most, and each unlink writes only links
  // of its own list.
  tag_t next_d[TAGS];
  tag_t next_q[TAGS];
  tag_t prev_d[TAGS];
  tag_t prev_q[TAGS];
  tag_t head_d[DIRS];
  tag_t head_q[DIRS];
  tag_t tail_d[DIRS];
  tag_t tail_q[DIRS];
  logic [TAG_W:0] list_count_d[DIRS];
  logic [TAG_W:0] list_count_q[DIRS];
  logic [DIRS-1:0] unlink;
  tag_t unlink_tag[DIRS];
  logic append_write;

  assign append_write = info_q[append_tag_i].is_write;

  always_comb begin
    tag_t link_prev;
    tag_t link_next;
    next_d       = next_q;
    prev_d       = prev_q;
    head_d       = head_q;
    tail_d       = tail_q;
    list_count_d = list_count_q;

    for (int d = 0; d < DIRS; d++) begin
      link_prev = prev_q[unlink_tag[d]];
      link_next = next_q[unlink_tag[d]];
      if (unlink[d]) begin
        if (head_q[d] == unlink_tag[d]) begin
          head_d[d] = link_next;
        end else begin
          next_d[link_prev] = link_next;
        end
        if (tail_q[d] == unlink_tag[d]) begin
          tail_d[d] = link_prev;
        end else begin
          prev_d[link_next] = link_prev;
        end
        list_count_d[d] = list_count_d[d] - (TAG_W + 1)'(1);
      end
    end

    for (int d = 0; d < DIRS; d++) begin
      if (append_valid_i && append_write == (d == DIR_WR)) begin
        if (list_count_d[d] == '0) begin
          head_d[d] = append_tag_i;
        end else begin
          next_d[tail_d[d]]    = append_tag_i;
          prev_d[append_tag_i] = tail_d[d];
        end
        tail_d[d]       = append_tag_i;
        list_count_d[d] = list_count_d[d] + (TAG_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < DIRS; d++) begin
        head_q[d]       <= '0;
        tail_q[d]       <= '0;
        list_count_q[d] <= '0;
      end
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
  // Completion timer
  // ===========================================================================
  // A tick every CPL_TIMEOUT cycles ages every queued tag, and a tag expires
  // at its second tick, so it is answered between CPL_TIMEOUT and twice that
  // after it was queued. Two bits per tag replace a time stamp.
  localparam logic [1:0] AGE_EXPIRED = 2'd2;

  logic [TIMEOUT_W-1:0] now_d, now_q;
  logic tick_d, tick_q;
  logic            timer_on_q;
  logic [DIRS-1:0] head_expired;
  logic [DIRS-1:0] retire_can;
  logic [DIRS-1:0] counted;
  logic [DIRS-1:0] retire;
  logic [DIRS-1:0] timed_out;
  logic [DIRS-1:0] wake_any;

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
  // A write that times out with a read waits a cycle, so the TIMEOUT
  // counter, which counts cycles, sees each one.
  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      head_expired[d] = !session_up_i || ended_q[head_q[d]]
                      || (timer_on_q && age_q[head_q[d]] == AGE_EXPIRED);
      retire_can[d]   = list_count_q[d] != '0 && head_expired[d] && !update[d] && !wake_any[d]
                      && !(ik_active[d] && ik_tag[d] == head_q[d]);
      counted[d] = session_up_i && !ended_q[head_q[d]];
    end
    retire[DIR_RD] = retire_can[DIR_RD];
    retire[DIR_WR] = retire_can[DIR_WR]
                   && !(retire_can[DIR_RD] && counted[DIR_RD] && counted[DIR_WR]);
    for (int d = 0; d < DIRS; d++) begin
      timed_out[d]  = retire[d] && counted[d];
      unlink[d]     = retire[d] || (update[d] && update_last[d]);
      unlink_tag[d] = retire[d] ? head_q[d] : update_tag[d];
    end
  end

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
      timeout_o  <= |timed_out;
      age_q      <= age_d;
    end
  end

  // ===========================================================================
  // Arrival order
  // ===========================================================================
  pyl_tl_req_order u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_tag_i     (tag_next_o),
      .alloc_write_i   (alloc_info_i.is_write),
      .alloc_id_i      (alloc_info_i.id),
      .append_valid_i  (append_valid_i),
      .append_tag_i    (append_tag_i),
      .np_idle_i       (np_idle_i),
      .free_i          (free_vec),
      .write_i         (write_vec),
      .id_i            (id_vec),
      .axlen_i         (axlen_vec),
      .received_i      (received_q),
      .stamp_i         (stamp_q),
      .rx_done_i       (rx_done_q),
      .queued_i        (queued_q),
      .rd_up_valid_i   (rd_up_valid_i),
      .rd_up_tag_i     (rd_up_tag_i),
      .rd_up_beat_i    (rd_up_beat_i),
      .rd_up_nbeats_i  (rd_up_nbeats_i),
      .rd_up_last_i    (rd_up_last_i),
      .rd_up_stamp_i   (rd_up_stamp_i),
      .wr_up_valid_i   (wr_up_valid_i),
      .wr_up_tag_i     (wr_up_tag_i),
      .rd_list_empty_i (list_count_q[DIR_RD] == '0),
      .rd_head_i       (head_q[DIR_RD]),
      .rd_retire_i     (retire[DIR_RD]),
      .wr_list_empty_i (list_count_q[DIR_WR] == '0),
      .wr_head_i       (head_q[DIR_WR]),
      .wr_retire_i     (retire[DIR_WR]),
      .rd_wake_o       (wake_any[DIR_RD]),
      .wr_wake_o       (wake_any[DIR_WR]),
      .rd_arr_valid_o  (rd_arr_valid_o),
      .rd_arr_ready_i  (rd_arr_ready_i),
      .rd_arr_o        (rd_arr_o),
      .rd_arr_empty_o  (rd_arr_empty_o),
      .rd_new_valid_o  (rd_new_valid_o),
      .rd_new_o        (rd_new_o),
      .rd_new_take_i   (rd_new_take_i),
      .wr_arr_valid_o  (wr_arr_valid_o),
      .wr_arr_ready_i  (wr_arr_ready_i),
      .wr_arr_o        (wr_arr_o),
      .wr_arr_empty_o  (wr_arr_empty_o),
      .wr_new_valid_o  (wr_new_valid_o),
      .wr_new_o        (wr_new_o),
      .wr_new_take_i   (wr_new_take_i),
      .local_wr_valid_i(local_wr_valid_i),
      .local_wr_ready_o(local_wr_ready_o),
      .local_wr_i      (local_wr_i),
      .local_rd_valid_i(local_rd_valid_i),
      .local_rd_ready_o(local_rd_ready_o),
      .local_rd_i      (local_rd_i)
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
    chunk_mask = ((32'd1 << {rd_up_nbeats_i, 1'b0}) - 32'd1) << {rd_up_beat_i, 1'b0};
    chunk_resp = 32'(rd_up_resp_i) << {rd_up_beat_i, 1'b0};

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

    if (rd_up_valid_i) begin
      received_d[rd_up_tag_i] = received_q[rd_up_tag_i] + rd_up_nbeats_i;
      resp_d[rd_up_tag_i]     = (resp_q[rd_up_tag_i] & ~chunk_mask) | (chunk_resp & chunk_mask);
      queued_d[rd_up_tag_i]   = 1'b1;
      if (rd_up_last_i) begin
        rx_done_d[rd_up_tag_i] = 1'b1;
      end
    end

    if (wr_up_valid_i) begin
      received_d[wr_up_tag_i]  = 5'd1;
      resp_d[wr_up_tag_i][1:0] = wr_up_resp_i;
      queued_d[wr_up_tag_i]    = 1'b1;
      rx_done_d[wr_up_tag_i]   = 1'b1;
    end

    if (rd_late_last_i) begin
      rx_done_d[rd_late_tag_i] = 1'b1;
    end
    if (wr_late_last_i) begin
      rx_done_d[wr_late_tag_i] = 1'b1;
    end

    for (int d = 0; d < DIRS; d++) begin
      if (retire[d]) begin
        state_d[head_q[d]]    = TAG_RETIRED;
        answered_d[head_q[d]] = 1'b1;
        queued_d[head_q[d]]   = 1'b1;
        if (!session_up_i || ended_q[head_q[d]]) begin
          rx_done_d[head_q[d]] = 1'b1;
        end
      end
    end

    if (rs_done_i) begin
      r_done_d[rs_done_tag_i] = 1'b1;
    end
    if (bs_done_i) begin
      r_done_d[bs_done_tag_i] = 1'b1;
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
      base_q[tag_next_o] <= room_base;
      res_q[tag_next_o]  <= res_next;
    end
    if (rd_up_valid_i) begin
      stamp_q[rd_up_tag_i] <= rd_up_stamp_i;
    end
    if (wr_up_valid_i) begin
      stamp_q[wr_up_tag_i] <= wr_up_stamp_i;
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

  assign rd_lk_state_o = state_q[rd_lk_tag_i];
  assign rd_lk_rx_done_o = rx_done_q[rd_lk_tag_i];
  assign rd_lk_info_o = info_q[rd_lk_tag_i];
  assign rd_lk_received_o = received_q[rd_lk_tag_i];
  assign rd_lk_base_o = base_q[rd_lk_tag_i];

  assign wr_lk_state_o = state_q[wr_lk_tag_i];
  assign wr_lk_rx_done_o = rx_done_q[wr_lk_tag_i];
  assign wr_lk_info_o = info_q[wr_lk_tag_i];

  assign rs_info_o = info_q[rs_tag_i];
  assign rs_resp_o = resp_q[rs_tag_i];
  assign rs_base_o = base_q[rs_tag_i];
  assign rs_res_o = res_q[rs_tag_i];

  // First slot of the entry at the queue head
  assign rd_arr_base_o = base_q[rd_arr_o.tag] + beat_offset(
      5'(rd_arr_o.beat), info_q[rd_arr_o.tag].size
  );

  assign bs_info_o = info_q[bs_tag_i];
  assign bs_received_o = received_q[bs_tag_i];
  assign bs_answered_o = answered_q[bs_tag_i];
  assign bs_stamp_o = stamp_q[bs_tag_i];
  assign bs_resp_o = resp_q[bs_tag_i][1:0];

  assign busy_o = used_q != '0 || list_count_q[DIR_RD] != '0 || list_count_q[DIR_WR] != '0
                  || room_busy || !rd_arr_empty_o || !wr_arr_empty_o || timeout_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_alloc_free, alloc_valid_i |-> tag_avail_o)
  `PYL_ASSERT(a_alloc_room, (alloc_valid_i && alloc_read_i) |-> room_ok_o)
  `PYL_ASSERT(a_append_out, append_valid_i |-> state_q[append_tag_i] == TAG_OUT)
  `PYL_ASSERT(a_rd_update_out, rd_up_valid_i |-> state_q[rd_up_tag_i] == TAG_OUT)
  `PYL_ASSERT(a_wr_update_out, wr_up_valid_i |-> state_q[wr_up_tag_i] == TAG_OUT)
  `PYL_ASSERT(a_rd_update_kind, rd_up_valid_i |-> !info_q[rd_up_tag_i].is_write)
  `PYL_ASSERT(a_wr_update_kind, wr_up_valid_i |-> info_q[wr_up_tag_i].is_write)
  `PYL_ASSERT(a_list_bound, 32'(list_count_q[DIR_RD]) + 32'(list_count_q[DIR_WR]) <= TAGS)
  `PYL_ASSERT(a_rd_list_kind, list_count_q[DIR_RD] != '0 |-> !info_q[head_q[DIR_RD]].is_write)
  `PYL_ASSERT(a_wr_list_kind, list_count_q[DIR_WR] != '0 |-> info_q[head_q[DIR_WR]].is_write)
  `PYL_ASSERT(a_rd_release_order, rs_done_i |-> state_q[rs_done_tag_i] != TAG_FREE)
  `PYL_ASSERT(a_wr_release_order, bs_done_i |-> state_q[bs_done_tag_i] != TAG_FREE)
  `PYL_ASSERT(a_rd_release_kind, rs_done_i |-> !info_q[rs_done_tag_i].is_write)
  `PYL_ASSERT(a_wr_release_kind, bs_done_i |-> info_q[bs_done_tag_i].is_write)
  `PYL_ASSERT(a_rd_fill_beats,
              retire[DIR_RD] |-> received_q[head_q[DIR_RD]] <= 5'(info_q[head_q[DIR_RD]].axlen))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {tag_avail_o, room_ok_o, rd_arr_valid_o, wr_arr_valid_o, busy_o})
  `PYL_ASSERT(a_one_timeout, !(&timed_out))
  `PYL_COVER(c_timeout, |timed_out)
  `PYL_COVER(c_timeout_turn, retire_can[DIR_WR] && !retire[DIR_WR])
  `PYL_COVER(c_two_retires, &retire)
  `PYL_COVER(c_ended_retire, retire[DIR_RD] && session_up_i && ended_q[head_q[DIR_RD]])
  `PYL_COVER(c_tags_exhausted, !tag_avail_o)
  `PYL_COVER(c_rd_partial_retire, retire[DIR_RD] && received_q[head_q[DIR_RD]] != '0)
  `PYL_COVER(c_two_updates, rd_up_valid_i && wr_up_valid_i)
  `PYL_COVER(c_two_unlinks, &unlink)

endmodule
