// =============================================================================
// pyl_tl_req_resp_b.sv : Requester B return
// =============================================================================

module pyl_tl_req_resp_b
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Arrival order of writes, and the entry being added to it
    input  logic    arr_valid_i,
    output logic    arr_ready_o,
    input  arrive_t arr_i,
    input  logic    arr_empty_i,
    input  logic    new_valid_i,
    input  arrive_t new_i,
    output logic    new_take_o,

    // Write completion being taken
    input logic [STAMP_W-1:0] up_stamp_i,
    input logic [        1:0] up_resp_i,

    // Tag queries and releases
    output tag_t                    rs_tag_o,
    input  tag_info_t               rs_info_i,
    input  logic      [        4:0] rs_received_i,
    input  logic                    rs_answered_i,
    input  logic      [STAMP_W-1:0] rs_stamp_i,
    input  logic      [        1:0] rs_resp_i,
    output logic                    rs_done_o,
    output tag_t                    rs_done_tag_o,

    input logic [STAMP_W-1:0] p_done_i,

    // AXI4 B
    output logic   b_valid_o,
    input  logic   b_ready_i,
    output axi_b_t b_o,

    // Posted answers
    input  logic     pb_valid_i,
    output logic     pb_ready_o,
    input  b_entry_t pb_i,

    // Non-posted answer taken
    output logic                npb_done_o,
    output logic [ID_MAX_W-1:0] npb_id_o,

    output logic txn_done_o,
    output logic slverr_o,
    output logic decerr_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Current entry
  // ===========================================================================
  // Every entry is one answer. A completion that arrives while nothing waits
  // skips the arrival queue and is served in its arrival cycle, with its
  // response and stamp taken from the intake's update register.
  logic cur_valid_d, cur_valid_q;
  arrive_t cur_d, cur_q;

  logic                  fast;
  logic                  serve_valid;
  arrive_t               serve;
  logic    [        4:0] received;
  logic    [STAMP_W-1:0] stamp;
  logic                  avail;
  logic                  wait_ok;
  logic                  data_answer;
  logic                  fill_answer;
  logic                  issue;
  logic    [        1:0] answer_resp;
  logic                  npb_room;

  assign fast        = new_valid_i && arr_empty_i && !cur_valid_q;
  assign serve_valid = cur_valid_q || fast;
  assign serve       = cur_valid_q ? cur_q : new_i;
  assign received    = fast ? 5'd1 : rs_received_i;
  assign stamp       = fast ? up_stamp_i : rs_stamp_i;
  assign rs_tag_o    = serve.tag;

  always_comb begin
    avail       = 1'b0;
    wait_ok     = 1'b1;
    data_answer = 1'b0;
    fill_answer = 1'b0;
    answer_resp = RESP_SLVERR;
    if (serve.is_local) begin
      fill_answer = 1'b1;
    end else begin
      avail       = received != '0;
      wait_ok     = rs_info_i.relaxed || stamp_ok(p_done_i, stamp);
      data_answer = avail && wait_ok;
      fill_answer = !avail && rs_answered_i;
      if (data_answer) begin
        answer_resp = fast ? up_resp_i : rs_resp_i;
      end
    end
  end

  assign issue       = serve_valid && (data_answer || fill_answer) && npb_room;
  assign arr_ready_o = !cur_valid_q || issue;
  assign new_take_o  = fast;

  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_d       = cur_q;
    if (issue) begin
      cur_valid_d = 1'b0;
    end
    if (arr_valid_i && arr_ready_o) begin
      cur_valid_d = 1'b1;
      cur_d       = arr_i;
    end else if (fast) begin
      cur_valid_d = !issue;
      cur_d       = new_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_q       <= cur_d;
    end
  end

  assign rs_done_o     = issue && !serve.is_local;
  assign rs_done_tag_o = serve.tag;

  // ===========================================================================
  // Burst accumulation
  // ===========================================================================
  // The arrival queue keeps the transactions of one ID in issue order, but
  // those of other IDs come between them. The worst response of an open burst
  // is therefore held per ID, and only a burst that has met an error holds an
  // entry. Every open burst has its ID among the non-posted IDs of the write
  // intake, so NP_IDS entries are enough.
  localparam int unsigned ACC_ENTRIES = NP_IDS;

  logic           npb_valid;
  logic           npb_pop;
  b_entry_t       npb_head;
  logic           npb_ready;
  logic           burst_end;
  logic     [1:0] npb_count;
  b_entry_t       b_new;
  logic           b_direct;
  logic           b_push;
  logic     [1:0] b_push_resp;

  logic [ACC_ENTRIES-1:0] acc_valid_d, acc_valid_q;
  logic [   ID_MAX_W-1:0] acc_id_d  [ACC_ENTRIES];
  logic [   ID_MAX_W-1:0] acc_id_q  [ACC_ENTRIES];
  logic [            1:0] acc_resp_d[ACC_ENTRIES];
  logic [            1:0] acc_resp_q[ACC_ENTRIES];
  logic [ACC_ENTRIES-1:0] acc_match;
  logic [            1:0] acc_held;
  logic [   ID_MAX_W-1:0] serve_id;

  assign serve_id = serve.is_local ? serve.local_answer.id : rs_info_i.id;

  // At most one entry matches, so the OR is its response
  always_comb begin
    acc_held = RESP_OKAY;
    for (int e = 0; e < ACC_ENTRIES; e++) begin
      acc_match[e] = acc_valid_q[e] && acc_id_q[e] == serve_id;
      if (acc_match[e]) begin
        acc_held = acc_held | acc_resp_q[e];
      end
    end
  end

  assign burst_end   = serve.is_local || rs_info_i.burst_last;
  assign b_push      = issue && burst_end;
  assign b_push_resp = worse(acc_held, answer_resp);
  assign npb_room    = npb_ready;

  always_comb begin
    logic placed;
    acc_valid_d = acc_valid_q;
    acc_id_d    = acc_id_q;
    acc_resp_d  = acc_resp_q;
    placed      = 1'b0;
    if (issue) begin
      for (int e = 0; e < ACC_ENTRIES; e++) begin
        if (acc_match[e]) begin
          acc_valid_d[e] = !burst_end;
          acc_resp_d[e]  = b_push_resp;
        end
      end
      if (!burst_end && acc_match == '0 && b_push_resp != RESP_OKAY) begin
        for (int e = 0; e < ACC_ENTRIES; e++) begin
          if (!placed && !acc_valid_q[e]) begin
            acc_valid_d[e] = 1'b1;
            acc_id_d[e]    = serve_id;
            acc_resp_d[e]  = b_push_resp;
            placed         = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= '0;
    end else begin
      acc_valid_q <= acc_valid_d;
    end
  end

  // Entry fields, qualified by acc_valid_q
  always_ff @(posedge clk_i) begin
    acc_id_q   <= acc_id_d;
    acc_resp_q <= acc_resp_d;
  end

  assign b_new = '{from_np: 1'b1, id: serve_id, resp: b_push_resp};

  pyl_tl_req_fifo #(
      .data_t(b_entry_t),
      .DEPTH (2)
  ) u_npb_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(b_push && !b_direct),
      .ready_o(npb_ready),
      .data_i (b_new),
      .valid_o(npb_valid),
      .ready_i(npb_pop),
      .data_o (npb_head),
      .count_o(npb_count)
  );

  // ===========================================================================
  // B channel
  // ===========================================================================
  logic     b_valid_q;
  b_entry_t b_q;
  logic     b_free;

  // Posted answers go first, and an answer skips the empty non-posted queue
  assign b_free     = !b_valid_q || b_ready_i;
  assign pb_ready_o = b_free;
  assign npb_pop    = b_free && !pb_valid_i && npb_valid;
  assign b_direct   = b_free && !pb_valid_i && !npb_valid && b_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else if (b_free) begin
      b_valid_q <= pb_valid_i || npb_valid || b_push;
      if (pb_valid_i) begin
        b_q <= pb_i;
      end else if (npb_valid) begin
        b_q <= npb_head;
      end else begin
        b_q <= b_new;
      end
    end
  end

  assign b_valid_o  = b_valid_q;
  assign b_o        = '{id: b_q.id, resp: b_q.resp};
  assign npb_done_o = b_valid_q && b_ready_i && b_q.from_np;
  assign npb_id_o   = b_q.id;

  // ===========================================================================
  // Events
  // ===========================================================================
  logic b_take;

  assign b_take = b_valid_q && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_done_o <= 1'b0;
      slverr_o   <= 1'b0;
      decerr_o   <= 1'b0;
    end else begin
      txn_done_o <= b_take;
      slverr_o   <= b_take && b_q.resp == RESP_SLVERR;
      decerr_o   <= b_take && b_q.resp == RESP_DECERR;
    end
  end

  // Fields a write answer does not use
  logic unused_info;
  assign unused_info = ^{rs_info_i.is_write, rs_info_i.size, rs_info_i.lane0,
                         rs_info_i.wrap_mask, rs_info_i.axlen, arr_i.local_answer.beats_m1,
                         new_i.local_answer};

  assign busy_o = cur_valid_q || b_valid_q || npb_valid || acc_valid_q != '0 || txn_done_o
                  || slverr_o || decerr_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_b, b_valid_o, b_ready_i, b_o)
  `PYL_ASSERT(a_writes_only, serve_valid |-> serve.is_write)
  `PYL_ASSERT(a_npb_bound, npb_count <= 2'd2)
  `PYL_ASSERT(a_npb_room, b_push |-> npb_ready)
  `PYL_ASSERT(a_acc_one_per_id, $onehot0(acc_match))
  `PYL_ASSERT(
      a_acc_room,
      (issue && !burst_end && acc_match == '0 && b_push_resp != RESP_OKAY) |-> acc_valid_q != '1)
  `PYL_ASSERT(a_fast_first, fast |-> !rs_answered_i && !new_i.is_local)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {b_valid_o, arr_ready_o, busy_o})
  `PYL_COVER(c_stamp_wait, cur_valid_q && !cur_q.is_local && avail && !wait_ok)
  `PYL_COVER(c_fill, issue && fill_answer && !serve.is_local)
  `PYL_COVER(c_fast_b, fast && issue)
  `PYL_COVER(c_direct_b, b_direct)
  `PYL_COVER(c_acc_open, issue && !burst_end && acc_match == '0 && b_push_resp != RESP_OKAY)
  `PYL_COVER(c_acc_two_ids, $countones(acc_valid_q) > 1)

endmodule
