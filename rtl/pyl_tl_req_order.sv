// =============================================================================
// pyl_tl_req_order.sv : Requester arrival order of completions
// =============================================================================

module pyl_tl_req_order
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation and listing, from the NP arbiter
    input logic                alloc_valid_i,
    input tag_t                alloc_tag_i,
    input logic                alloc_write_i,
    input logic [ID_MAX_W-1:0] alloc_id_i,
    input logic                append_valid_i,
    input tag_t                append_tag_i,
    input logic                np_idle_i,

    // Tag table
    input logic [    TAGS-1:0] free_i,
    input logic [    TAGS-1:0] write_i,
    input logic [ID_MAX_W-1:0] id_i      [TAGS],
    input logic [         3:0] axlen_i   [TAGS],
    input logic [         4:0] received_i[TAGS],
    input logic [ STAMP_W-1:0] stamp_i   [TAGS],
    input logic [    TAGS-1:0] rx_done_i,
    input logic [    TAGS-1:0] queued_i,

    // Completion updates
    input logic               rd_up_valid_i,
    input tag_t               rd_up_tag_i,
    input logic [        3:0] rd_up_beat_i,
    input logic [        4:0] rd_up_nbeats_i,
    input logic               rd_up_last_i,
    input logic [STAMP_W-1:0] rd_up_stamp_i,
    input logic               wr_up_valid_i,
    input tag_t               wr_up_tag_i,

    // Issue order heads and their retirement
    input  logic rd_list_empty_i,
    input  tag_t rd_head_i,
    input  logic rd_retire_i,
    input  logic wr_list_empty_i,
    input  tag_t wr_head_i,
    input  logic wr_retire_i,
    output logic rd_wake_o,
    output logic wr_wake_o,

    // Arrival order of reads, and the entry being added to it
    output logic       rd_arr_valid_o,
    input  logic       rd_arr_ready_i,
    output rd_arrive_t rd_arr_o,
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
    input  local_t local_rd_i
);

  `include "pyl_assert.svh"

  // Reads and writes keep separate arrival queues
  localparam int unsigned DIRS = 2;
  localparam int unsigned DIR_RD = 0;
  localparam int unsigned DIR_WR = 1;

  // ===========================================================================
  // Inputs by direction
  // ===========================================================================
  logic   [DIRS-1:0] update;
  tag_t              update_tag  [DIRS];
  logic   [DIRS-1:0] list_empty;
  tag_t              head        [DIRS];
  logic   [DIRS-1:0] retire;
  logic   [DIRS-1:0] local_valid;
  local_t            local_answer[DIRS];

  assign update[DIR_RD]       = rd_up_valid_i;
  assign update_tag[DIR_RD]   = rd_up_tag_i;
  assign list_empty[DIR_RD]   = rd_list_empty_i;
  assign head[DIR_RD]         = rd_head_i;
  assign retire[DIR_RD]       = rd_retire_i;
  assign local_valid[DIR_RD]  = local_rd_valid_i;
  assign local_answer[DIR_RD] = local_rd_i;

  assign update[DIR_WR]       = wr_up_valid_i;
  assign update_tag[DIR_WR]   = wr_up_tag_i;
  assign list_empty[DIR_WR]   = wr_list_empty_i;
  assign head[DIR_WR]         = wr_head_i;
  assign retire[DIR_WR]       = wr_retire_i;
  assign local_valid[DIR_WR]  = local_wr_valid_i;
  assign local_answer[DIR_WR] = local_wr_i;

  // ===========================================================================
  // Order within each ID
  // ===========================================================================
  // Completions of one ID and direction can arrive out of issue order, for
  // example when one of them was lost and is retired later. A tag whose
  // completion comes while the tag issued before it in its ID and direction
  // has not put its last entry in the arrival queue is parked. Its chunks
  // are held, and they enter the queue as one entry right after that last
  // entry. A read enters once per chunk, and its last entry is that of its
  // last chunk or of its timeout. The previous tag is found a cycle after
  // the allocation, long before any completion can arrive. Retirement waits
  // while a parked tag of its direction enters, so a list head never waits
  // for a tag behind it.
  logic                link_valid_q;
  tag_t                link_tag_q;
  logic                link_write_q;
  logic [ID_MAX_W-1:0] link_id_q;
  logic [    TAGS-1:0] link_match;
  logic [TAGS-1:0] newest_d, newest_q;
  logic [TAGS-1:0] wait_d, wait_q;
  logic [TAGS-1:0] parked_d, parked_q;
  logic [TAGS-1:0] follower_valid_d, follower_valid_q;
  tag_t            follower_d [TAGS];
  tag_t            follower_q [TAGS];
  logic [TAGS-1:0] dir_vec    [DIRS];
  logic [TAGS-1:0] wake_vec   [DIRS];
  logic [DIRS-1:0] wake_any;
  tag_t            wake_tag   [DIRS];
  logic [DIRS-1:0] tag_push;
  logic [DIRS-1:0] final_push;
  tag_t            push_tag   [DIRS];

  assign dir_vec[DIR_RD] = ~write_i;
  assign dir_vec[DIR_WR] = write_i;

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
      link_tag_q   <= alloc_tag_i;
      link_write_q <= alloc_write_i;
      link_id_q    <= alloc_id_i;
    end
  end

  // A tag entering a queue in the link cycle needs no follower
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      link_match[t] = link_valid_q && newest_q[t] && write_i[t] == link_write_q
                    && id_i[t] == link_id_q
                    && !(final_push[DIR_RD] && push_tag[DIR_RD] == tag_t'(t))
                    && !(final_push[DIR_WR] && push_tag[DIR_WR] == tag_t'(t));
    end
  end

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      wake_vec[d] = parked_q & ~wait_q & dir_vec[d];
      wake_any[d] = |wake_vec[d];
      wake_tag[d] = '0;
      for (int t = TAGS - 1; t >= 0; t--) begin
        if (wake_vec[d][t]) begin
          wake_tag[d] = tag_t'(t);
        end
      end
    end
  end

  assign rd_wake_o = wake_any[DIR_RD];
  assign wr_wake_o = wake_any[DIR_WR];

  // ===========================================================================
  // Arrival order
  // ===========================================================================
  logic       [        DIRS-1:0] arr_push;
  arrive_t                       arr_entry    [DIRS];
  rd_arrive_t                    rd_entry;
  logic       [RD_ARR_CNT_W-1:0] rd_arr_count;
  logic       [   ARR_CNT_W-1:0] wr_arr_count;
  logic       [        DIRS-1:0] arr_room;
  logic       [        DIRS-1:0] held;
  logic       [        DIRS-1:0] chunk_push;
  logic       [        DIRS-1:0] chunk_park;
  logic       [        DIRS-1:0] wake_push;
  logic       [        DIRS-1:0] retire_push;
  logic       [        DIRS-1:0] local_ok;
  logic       [        DIRS-1:0] new_take;

  assign new_take[DIR_RD] = rd_new_take_i;
  assign new_take[DIR_WR] = wr_new_take_i;

  assign arr_room[DIR_RD] = rd_arr_count < RD_ARR_CNT_W'(TAGS);
  assign arr_room[DIR_WR] = wr_arr_count < ARR_CNT_W'(TAGS);

  // A local answer waits until every tag of its direction has entered the
  // queue, so it follows the answers of earlier transactions of its ID. A
  // held read waits to enter while any read completion is taken, so that its
  // entry covers every beat received.
  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      held[d]       = wait_q[update_tag[d]] || parked_q[update_tag[d]];
      chunk_push[d] = update[d] && !held[d];
      chunk_park[d] = update[d] && held[d];
      if (d == DIR_RD) begin
        wake_push[d]   = wake_any[d] && !update[d];
        retire_push[d] = retire[d];
      end else begin
        wake_push[d]   = wake_any[d] && !chunk_push[d];
        retire_push[d] = retire[d] && !queued_i[head[d]];
      end
      local_ok[d] = list_empty[d] && (parked_q & dir_vec[d]) == '0 && np_idle_i
                  && !update[d] && !retire[d] && arr_room[d];
    end
  end

  assign local_rd_ready_o = local_ok[DIR_RD];
  assign local_wr_ready_o = local_ok[DIR_WR];

  always_comb begin
    for (int d = 0; d < DIRS; d++) begin
      arr_push[d]           = 1'b0;
      arr_entry[d]          = '0;
      arr_entry[d].is_write = d == DIR_WR;
      if (chunk_push[d]) begin
        arr_push[d]      = 1'b1;
        arr_entry[d].tag = update_tag[d];
      end else if (wake_push[d]) begin
        arr_push[d]      = 1'b1;
        arr_entry[d].tag = wake_tag[d];
      end else if (retire_push[d]) begin
        arr_push[d]      = 1'b1;
        arr_entry[d].tag = head[d];
      end else if (local_valid[d] && local_ok[d]) begin
        arr_push[d]               = 1'b1;
        arr_entry[d].is_local     = 1'b1;
        arr_entry[d].local_answer = local_answer[d];
      end
      tag_push[d] = chunk_push[d] || wake_push[d] || retire_push[d];
      push_tag[d] = arr_entry[d].tag;
    end
  end

  // Read entry with its beat range. A woken read covers every beat held, and
  // waits for the stamp of its latest chunk. A timed-out read answers the
  // beats it never received.
  always_comb begin
    rd_entry              = '0;
    rd_entry.is_local     = arr_entry[DIR_RD].is_local;
    rd_entry.tag          = arr_entry[DIR_RD].tag;
    rd_entry.local_answer = arr_entry[DIR_RD].local_answer;
    if (chunk_push[DIR_RD]) begin
      rd_entry.beat     = rd_up_beat_i;
      rd_entry.beat_end = 5'(rd_up_beat_i) + rd_up_nbeats_i;
      rd_entry.stamp    = rd_up_stamp_i;
    end else if (wake_push[DIR_RD]) begin
      rd_entry.beat_end = received_i[wake_tag[DIR_RD]];
      rd_entry.stamp    = stamp_i[wake_tag[DIR_RD]];
    end else if (retire_push[DIR_RD]) begin
      rd_entry.beat     = received_i[head[DIR_RD]][3:0];
      rd_entry.beat_end = 5'(axlen_i[head[DIR_RD]]) + 5'd1;
      rd_entry.fill     = 1'b1;
    end
  end

  // A write has one entry, and a read's entry of its last chunk or its
  // timeout is its last
  always_comb begin
    final_push[DIR_WR] = tag_push[DIR_WR];
    final_push[DIR_RD] = (chunk_push[DIR_RD] && rd_up_last_i)
                       || (wake_push[DIR_RD] && rx_done_i[wake_tag[DIR_RD]]) || retire_push[DIR_RD];
  end

  always_comb begin
    newest_d         = newest_q;
    wait_d           = wait_q;
    parked_d         = parked_q;
    follower_valid_d = follower_valid_q;
    follower_d       = follower_q;

    if (alloc_valid_i) begin
      newest_d[alloc_tag_i]         = 1'b0;
      wait_d[alloc_tag_i]           = 1'b0;
      parked_d[alloc_tag_i]         = 1'b0;
      follower_valid_d[alloc_tag_i] = 1'b0;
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

    for (int d = 0; d < DIRS; d++) begin
      if (chunk_park[d]) begin
        parked_d[update_tag[d]] = 1'b1;
      end
      if (tag_push[d]) begin
        parked_d[push_tag[d]] = 1'b0;
      end

      // Last entry queued, its follower may enter next
      if (final_push[d]) begin
        newest_d[push_tag[d]] = 1'b0;
        if (follower_valid_q[push_tag[d]]) begin
          wait_d[follower_q[push_tag[d]]] = 1'b0;
        end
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

  // Each return path takes a completion itself while its queue is empty.
  // Other entries always pass through the queue, so nothing waits on the
  // return path's decision but a completion, and the entry offered is built
  // from the update register alone.
  assign rd_new_valid_o = chunk_push[DIR_RD];
  assign rd_new_o = '{
          is_local: 1'b0,
          tag: rd_up_tag_i,
          beat: rd_up_beat_i,
          beat_end: 5'(rd_up_beat_i) + rd_up_nbeats_i,
          stamp: rd_up_stamp_i,
          fill: 1'b0,
          local_answer: '0
      };
  assign wr_new_valid_o = chunk_push[DIR_WR];
  assign wr_new_o = '{is_local: 1'b0, is_write: 1'b1, tag: wr_up_tag_i, local_answer: '0};

  pyl_tl_req_arrive #(
      .DEPTH(RD_ARRIVE_DEPTH),
      .WIDTH($bits(rd_arrive_t))
  ) u_rd_arrive (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (arr_push[DIR_RD] && !new_take[DIR_RD]),
      .push_data_i(rd_entry),
      .valid_o    (rd_arr_valid_o),
      .ready_i    (rd_arr_ready_i),
      .data_o     (rd_arr_o),
      .empty_o    (rd_arr_empty_o),
      .count_o    (rd_arr_count)
  );

  pyl_tl_req_arrive #(
      .DEPTH(ARRIVE_DEPTH),
      .WIDTH($bits(arrive_t))
  ) u_wr_arrive (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (arr_push[DIR_WR] && !new_take[DIR_WR]),
      .push_data_i(arr_entry[DIR_WR]),
      .valid_o    (wr_arr_valid_o),
      .ready_i    (wr_arr_ready_i),
      .data_o     (wr_arr_o),
      .empty_o    (wr_arr_empty_o),
      .count_o    (wr_arr_count)
  );


  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_rd_take_offered, rd_new_take_i |-> rd_new_valid_o)
  `PYL_ASSERT(a_wr_take_offered, wr_new_take_i |-> wr_new_valid_o)
  `PYL_ASSERT(a_rd_push_in_turn, tag_push[DIR_RD] |-> !wait_q[push_tag[DIR_RD]])
  `PYL_ASSERT(a_wr_push_in_turn, tag_push[DIR_WR] |-> !wait_q[push_tag[DIR_WR]])
  `PYL_ASSERT(a_rd_push_kind, tag_push[DIR_RD] |-> !write_i[push_tag[DIR_RD]])
  `PYL_ASSERT(a_wr_push_kind, tag_push[DIR_WR] |-> write_i[push_tag[DIR_WR]])
  `PYL_ASSERT(a_link_single, $onehot0(link_match))
  `PYL_ASSERT(a_link_fresh, (link_match & follower_valid_q) == '0)
  `PYL_ASSERT(a_parked_held, (parked_q & free_i) == '0)
  `PYL_ASSERT(a_rd_one_push, $onehot0({chunk_push[DIR_RD], wake_push[DIR_RD], retire_push[DIR_RD]}))
  `PYL_ASSERT(a_wr_one_push, $onehot0({chunk_push[DIR_WR], wake_push[DIR_WR], retire_push[DIR_WR]}))
  `PYL_ASSERT(a_wr_one_entry, chunk_push[DIR_WR] |-> !queued_i[wr_up_tag_i])
  `PYL_ASSERT(a_rd_head_not_held,
              retire[DIR_RD] |-> !wait_q[head[DIR_RD]] && !parked_q[head[DIR_RD]])
  `PYL_ASSERT(a_rd_park_from_start,
              (chunk_park[DIR_RD] && !parked_q[rd_up_tag_i]) |-> received_i[rd_up_tag_i] == '0)
`ifndef SYNTHESIS
  // Beats of a read entry lie inside its transaction
  logic rd_entry_in_range;
  assign rd_entry_in_range = 5'(rd_entry.beat) < rd_entry.beat_end
                           && rd_entry.beat_end <= 5'(axlen_i[rd_entry.tag]) + 5'd1;
  `PYL_ASSERT(a_rd_range, (arr_push[DIR_RD] && !rd_entry.is_local) |-> rd_entry_in_range)

  // A tag is linked to its predecessor before any completion or timeout of it
  logic link_in_use;
  assign link_in_use = (rd_up_valid_i && rd_up_tag_i == link_tag_q)
                     || (wr_up_valid_i && wr_up_tag_i == link_tag_q)
                     || (retire[DIR_RD] && head[DIR_RD] == link_tag_q)
                     || (retire[DIR_WR] && head[DIR_WR] == link_tag_q);
  `PYL_ASSERT(a_link_before_use, link_valid_q |-> !link_in_use)

  // Write tags taken and not yet listed, whose answers go ahead of any local
  // write answer
  logic [1:0] unlisted_wr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlisted_wr_q <= '0;
    end else begin
      unlisted_wr_q <= unlisted_wr_q + 2'(alloc_valid_i && alloc_write_i)
                     - 2'(append_valid_i && write_i[append_tag_i]);
    end
  end
  `PYL_ASSERT(a_unlisted_wr_bound, unlisted_wr_q <= 2'd1)
  `PYL_ASSERT(a_local_wr_behind_tags,
              (arr_push[DIR_WR] && arr_entry[DIR_WR].is_local) |-> unlisted_wr_q == '0)
`endif
  `PYL_COVER(c_parked, |chunk_park)
  `PYL_COVER(c_rd_park_later_chunk, chunk_park[DIR_RD] && parked_q[rd_up_tag_i])
  `PYL_COVER(c_rd_partial_wake, wake_push[DIR_RD] && !final_push[DIR_RD])
  `PYL_COVER(c_rd_queue_deep, rd_arr_count > RD_ARR_CNT_W'(ARRIVE_DEPTH))
  `PYL_COVER(c_wake, |wake_push)
  `PYL_COVER(c_two_pushes, &arr_push)

endmodule
