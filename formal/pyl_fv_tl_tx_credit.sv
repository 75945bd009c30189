// =============================================================================
// pyl_fv_tl_tx_credit.sv : Proof harness of the transmit credit unit
// =============================================================================

module pyl_fv_tl_tx_credit
  import pyl_tl_pkg::*;
#(
    localparam int unsigned LEN_W = $clog2(MSG_MAX + 1)
) (
    input logic                        clk_i,
    input logic                        session_up_i,
    input logic                        session_end_i,
    input logic                        init_send_i,
    input logic                        init_reply_i,
    input credit_cap_t                 init_cap_i,
    input logic                        peer_cap_valid_i,
    input credit_cap_t                 peer_cap_i,
    input logic        [CAP_HDR_W-1:0] peer_held_i,
    input logic                        peer_freed_valid_i,
    input credit_cnt_t                 peer_freed_i,
    input logic                        own_freed_valid_i,
    input credit_cnt_t                 own_freed_i,
    input logic                        consume_p_i,
    input logic                        consume_np_i,
    input logic        [LEN_W-1:0]     consume_data_i,
    input logic                        ctrl_taken_i,
    input logic                        init_accepted_i,
    input logic                        queued_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ROOM_W = CREDIT_W + 1;
  localparam int unsigned KINDS = 4;

  // Largest grant of a kind, so that counts modulo 4,096 stay unambiguous
  localparam int unsigned HDR_LIMIT = (1 << CAP_HDR_W) - 1;
  localparam int unsigned DATA_LIMIT = 1 << (CREDIT_W - 1);

  // Cycles from a freeing to its update on the control port
  localparam int unsigned UPDATE_BOUND = CREDIT_BOUND;

  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [CREDIT_W-1:0] count_t;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_nq = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  assign rst_ni = rst_nq;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic               init_sent;
  credit_cap_t        avail;
  logic               ctrl_valid;
  logic               ctrl_init;
  slot_t              ctrl_slot;
  logic               p_lost;
  logic [COUNT_W-1:0] p_lost_count;
  logic               busy;

  pyl_tl_tx_credit u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .session_up_i      (session_up_i),
      .session_end_i     (session_end_i),
      .init_send_i       (init_send_i),
      .init_reply_i      (init_reply_i),
      .init_cap_i        (init_cap_i),
      .init_sent_o       (init_sent),
      .peer_cap_valid_i  (peer_cap_valid_i),
      .peer_cap_i        (peer_cap_i),
      .peer_held_i       (peer_held_i),
      .peer_freed_valid_i(peer_freed_valid_i),
      .peer_freed_i      (peer_freed_i),
      .own_freed_valid_i (own_freed_valid_i),
      .own_freed_i       (own_freed_i),
      .consume_p_i       (consume_p_i),
      .consume_np_i      (consume_np_i),
      .consume_data_i    (consume_data_i),
      .avail_o           (avail),
      .ctrl_valid_o      (ctrl_valid),
      .ctrl_init_o       (ctrl_init),
      .ctrl_slot_o       (ctrl_slot),
      .ctrl_taken_i      (ctrl_taken_i),
      .init_accepted_i   (init_accepted_i),
      .p_lost_o          (p_lost),
      .p_lost_count_o    (p_lost_count),
      .queued_i          (queued_i),
      .busy_o            (busy)
  );

  // ===========================================================================
  // Credit kinds in the order p_hdr, p_data, np_hdr, np_data
  // ===========================================================================
  room_t [KINDS-1:0] avail_kind;
  room_t [KINDS-1:0] grant_kind;
  room_t [KINDS-1:0] limit_kind;
  room_t [KINDS-1:0] take_kind;
  count_t [KINDS-1:0] freed_kind;

  assign avail_kind = {room_t'(avail.p_hdr), room_t'(avail.p_data), room_t'(avail.np_hdr),
                       room_t'(avail.np_data)};
  assign grant_kind = {room_t'(peer_cap_i.p_hdr), room_t'(peer_cap_i.p_data),
                       room_t'(peer_cap_i.np_hdr), room_t'(peer_cap_i.np_data)};
  assign limit_kind = {room_t'(HDR_LIMIT), room_t'(DATA_LIMIT), room_t'(HDR_LIMIT),
                       room_t'(DATA_LIMIT)};
  assign take_kind = {room_t'(consume_p_i), consume_p_i ? room_t'(consume_data_i) : '0,
                      room_t'(consume_np_i), consume_np_i ? room_t'(consume_data_i) : '0};
  assign freed_kind = {peer_freed_i.p_hdr, peer_freed_i.p_data, peer_freed_i.np_hdr,
                       peer_freed_i.np_data};

  // ===========================================================================
  // Reference peer
  // ===========================================================================
  // Room is the peer's true free space for this end's messages, the grant of its
  // init plus what it freed since, less what this end sent
  room_t  [KINDS-1:0] room_q;
  count_t [KINDS-1:0] freed_q;
  count_t [KINDS-1:0] step;
  logic               cleared_q;
  logic               up_q;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      step[kind] = freed_kind[kind] - freed_q[kind];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= '0;
      freed_q   <= '0;
      cleared_q <= 1'b1;
      up_q      <= 1'b0;
    end else begin
      up_q <= session_up_i;
      if (peer_cap_valid_i) begin
        room_q    <= grant_kind;
        freed_q   <= '0;
        cleared_q <= 1'b0;
      end else if (session_end_i) begin
        room_q    <= '0;
        freed_q   <= '0;
        cleared_q <= 1'b1;
      end else begin
        for (int kind = 0; kind < KINDS; kind++) begin
          room_q[kind] <= room_q[kind] - take_kind[kind]
                        + (peer_freed_valid_i ? room_t'(step[kind]) : '0);
        end
        if (peer_freed_valid_i) begin
          freed_q <= freed_kind;
        end
      end
    end
  end

  // ===========================================================================
  // Control messages
  // ===========================================================================
  init_hdr_t   init_hdr;
  credit_hdr_t credit_hdr;
  logic        init_reply_q;
  credit_cap_t init_cap_q;
  logic        init_pending_q;
  logic        init_taken_q;
  logic        offer_q;
  credit_cnt_t own_q;
  credit_cnt_t reported_q;
  logic [4:0]  owed_age_q;
  logic        own_over;

  // Freed and not yet reported, never less than before, at most what a kind holds
  always_comb begin
    own_over = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      if ((room_t'(count_t'(own_freed_i[kind*CREDIT_W+:CREDIT_W]
                            - reported_q[kind*CREDIT_W+:CREDIT_W])) > limit_kind[kind])
          || (count_t'(own_freed_i[kind*CREDIT_W+:CREDIT_W] - reported_q[kind*CREDIT_W+:CREDIT_W])
              < count_t'(own_q[kind*CREDIT_W+:CREDIT_W] - reported_q[kind*CREDIT_W+:CREDIT_W]))) begin
        own_over = 1'b1;
      end
    end
  end

  assign init_hdr   = init_hdr_t'(ctrl_slot);
  assign credit_hdr = credit_hdr_t'(ctrl_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_reply_q   <= 1'b0;
      init_cap_q     <= '0;
      init_pending_q <= 1'b0;
      init_taken_q   <= 1'b0;
      offer_q        <= 1'b0;
      own_q          <= '0;
      reported_q     <= '0;
      owed_age_q     <= '0;
    end else begin
      offer_q <= ctrl_valid & ~ctrl_taken_i;

      // Init requested, taken by the formatter, accepted at the port
      if (init_send_i) begin
        init_reply_q   <= init_reply_i;
        init_cap_q     <= init_cap_i;
        init_pending_q <= 1'b1;
      end else if (ctrl_valid && ctrl_init && ctrl_taken_i) begin
        init_pending_q <= 1'b0;
      end
      if (ctrl_valid && ctrl_init && ctrl_taken_i) begin
        init_taken_q <= 1'b1;
      end else if (init_accepted_i) begin
        init_taken_q <= 1'b0;
      end

      // Freed counts of this end and the last ones reported
      if (own_freed_valid_i) begin
        own_q <= own_freed_i;
      end
      if (ctrl_valid && !ctrl_init && ctrl_taken_i) begin
        reported_q <= credit_cnt_t'({credit_hdr.p_hdr, credit_hdr.p_data, credit_hdr.np_hdr,
                                     credit_hdr.np_data});
      end
      if (session_end_i || init_send_i) begin
        reported_q <= '0;
      end
      if (!session_up_i || (own_q == reported_q) || ctrl_valid) begin
        owed_age_q <= '0;
      end else if (owed_age_q != '1) begin
        owed_age_q <= owed_age_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Session unit: an end leaves the session down, inits arrive while down
      assume (!session_end_i || !session_up_i);
      assume (!peer_cap_valid_i || !up_q || session_end_i);
      assume (!peer_freed_valid_i || session_up_i || session_end_i);
      assume (!(init_send_i && session_up_i));
      assume (!session_up_i || !cleared_q || peer_cap_valid_i);
      assume (!(up_q && !session_up_i) || session_end_i);

      // Peer grants fit the counts, and it frees only what it holds
      for (int kind = 0; kind < KINDS; kind++) begin
        assume (!peer_cap_valid_i || (grant_kind[kind] <= limit_kind[kind]));
        assume (!peer_freed_valid_i || (room_t'(room_q[kind] + room_t'(step[kind]))
                                        <= limit_kind[kind]));
      end

      // Counts start again at 0 between sessions, and never run ahead of the
      // last report by more than a kind can hold
      assume (!own_freed_valid_i || ((own_freed_i == '0) && !session_up_i) || !own_over);

      // Arbiter: one start a cycle, in session, within the credits offered
      assume (!(consume_p_i && consume_np_i));
      assume (!(consume_p_i || consume_np_i) || session_up_i);
      assume (!(consume_p_i || consume_np_i) || (consume_data_i < LEN_W'(MSG_MAX)));
      assume (!consume_p_i || ((avail.p_hdr != '0) && (avail.p_data >= CAP_DATA_W'(consume_data_i))));
      assume (!consume_np_i || ((avail.np_hdr != '0) && (avail.np_data >= CAP_DATA_W'(consume_data_i))));

      // Formatter: takes only what is offered, accepts only an init it took
      assume (!ctrl_taken_i || ctrl_valid);
      assume (!init_accepted_i || init_taken_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [KINDS-1:0] avail_over;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      avail_over[kind] = avail_kind[kind] > room_q[kind];
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Never more credit than the peer holds, exactly the reference otherwise
      ap_avail_bound : assert (avail_over == '0);
      ap_avail_exact : assert (avail_kind == room_q);

      // Cleared from a session end until the next init of the peer
      ap_cleared : assert (!cleared_q || (avail == '0));

      // Control messages go without credit and hold until taken
      ap_ctrl_hold : assert (!offer_q || ctrl_valid || session_end_i);
      ap_init_fields :
      assert (!(ctrl_valid && ctrl_init) || ((init_hdr.mtype == MSG_INIT) && (init_hdr.len == '0)
                                             && (init_hdr.reply == init_reply_q)
                                             && (init_hdr.p_hdr == init_cap_q.p_hdr)
                                             && (init_hdr.p_data == init_cap_q.p_data)
                                             && (init_hdr.np_hdr == init_cap_q.np_hdr)
                                             && (init_hdr.np_data == init_cap_q.np_data)));
      ap_init_offered : assert (!(init_pending_q && !offer_q) || (ctrl_valid && ctrl_init));
      ap_credit_fields :
      assert (!(ctrl_valid && !ctrl_init) || ((credit_hdr.mtype == MSG_CREDIT)
                                              && (credit_hdr.len == '0)
                                              && (credit_hdr.p_hdr == own_q.p_hdr)
                                              && (credit_hdr.p_data == own_q.p_data)
                                              && (credit_hdr.np_hdr == own_q.np_hdr)
                                              && (credit_hdr.np_data == own_q.np_data)));
      ap_credit_session : assert (!(ctrl_valid && !ctrl_init) || session_up_i);
      ap_credit_owed : assert (owed_age_q <= 5'(UPDATE_BOUND));

      // Reached cases
      cp_zero_credit_init : cover (ctrl_valid && ctrl_init && (avail == '0) && session_up_i);
      cp_update : cover (ctrl_valid && !ctrl_init && ctrl_taken_i);
      cp_p_spent : cover (consume_p_i && (avail.p_hdr == CAP_HDR_W'(1)));
      cp_lost : cover (p_lost);
    end
  end

endmodule
