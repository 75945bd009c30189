// =============================================================================
// pyl_sva_tl_tx_credit.sv : Bound peer credit and control checker
// =============================================================================

`include "pyl_assert.svh"

module pyl_sva_tl_tx_credit
  import pyl_tl_pkg::*;
#(
    parameter int unsigned LEN_W = $clog2(MSG_MAX + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    session_up_i,
    input logic                    session_end_i,
    input logic                    init_send_i,
    input logic                    init_reply_i,
    input credit_cap_t             init_cap_i,
    input logic                    peer_cap_valid_i,
    input credit_cap_t             peer_cap_i,
    input logic                    peer_freed_valid_i,
    input credit_cnt_t             peer_freed_i,
    input logic                    own_freed_valid_i,
    input credit_cnt_t             own_freed_i,
    input logic                    consume_p_i,
    input logic                    consume_np_i,
    input logic        [LEN_W-1:0] consume_data_i,
    input credit_cap_t             avail_o,
    input logic                    ctrl_valid_o,
    input logic                    ctrl_init_o,
    input slot_t                   ctrl_slot_o,
    input logic                    ctrl_taken_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ROOM_W = CREDIT_W + 1;
  localparam int unsigned KINDS = 4;
  localparam int unsigned HDR_LIMIT = (1 << CAP_HDR_W) - 1;
  localparam int unsigned DATA_LIMIT = 1 << (CREDIT_W - 1);
  localparam int unsigned UPDATE_BOUND = CREDIT_BOUND;

  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [CREDIT_W-1:0] count_t;

  // ===========================================================================
  // Credit kinds in the order p_hdr, p_data, np_hdr, np_data
  // ===========================================================================
  room_t  [KINDS-1:0] avail_kind;
  room_t  [KINDS-1:0] grant_kind;
  room_t  [KINDS-1:0] limit_kind;
  room_t  [KINDS-1:0] take_kind;
  count_t [KINDS-1:0] freed_kind;

  assign avail_kind = {room_t'(avail_o.p_hdr), room_t'(avail_o.p_data), room_t'(avail_o.np_hdr),
                       room_t'(avail_o.np_data)};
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
  room_t  [KINDS-1:0] room_q;
  count_t [KINDS-1:0] freed_q;
  count_t [KINDS-1:0] step;
  logic   [KINDS-1:0] avail_over;
  logic   [KINDS-1:0] room_over;
  logic               cleared_q;
  logic               up_q;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      step[kind]       = freed_kind[kind] - freed_q[kind];
      avail_over[kind] = avail_kind[kind] > room_q[kind];
      room_over[kind]  = peer_cap_valid_i ? (grant_kind[kind] > limit_kind[kind])
                                          : (room_t'(room_q[kind] + room_t'(step[kind]))
                                             > limit_kind[kind]);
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
  init_hdr_t           init_hdr;
  credit_hdr_t         credit_hdr;
  logic                init_reply_q;
  credit_cap_t         init_cap_q;
  logic                init_pending_q;
  logic                offer_q;
  credit_cnt_t         own_q;
  credit_cnt_t         reported_q;
  logic        [  4:0] owed_age_q;
  logic                own_over;

  assign init_hdr   = init_hdr_t'(ctrl_slot_o);
  assign credit_hdr = credit_hdr_t'(ctrl_slot_o);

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_reply_q   <= 1'b0;
      init_cap_q     <= '0;
      init_pending_q <= 1'b0;
      offer_q        <= 1'b0;
      own_q          <= '0;
      reported_q     <= '0;
      owed_age_q     <= '0;
    end else begin
      offer_q <= ctrl_valid_o & ~ctrl_taken_i;
      if (init_send_i) begin
        init_reply_q   <= init_reply_i;
        init_cap_q     <= init_cap_i;
        init_pending_q <= 1'b1;
      end else if (ctrl_valid_o && ctrl_init_o && ctrl_taken_i) begin
        init_pending_q <= 1'b0;
      end
      if (own_freed_valid_i) begin
        own_q <= own_freed_i;
      end
      if (ctrl_valid_o && !ctrl_init_o && ctrl_taken_i) begin
        reported_q <= credit_cnt_t'({credit_hdr.p_hdr, credit_hdr.p_data, credit_hdr.np_hdr,
                                     credit_hdr.np_data});
      end
      if (session_end_i || init_send_i) begin
        reported_q <= '0;
      end
      if (!session_up_i || (own_q == reported_q) || ctrl_valid_o) begin
        owed_age_q <= '0;
      end else if (owed_age_q != '1) begin
        owed_age_q <= owed_age_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Contract of the session unit, the peer and the arbiter
  // ===========================================================================
  `PYL_ASSUME(as_end_down, session_end_i |-> !session_up_i)
  `PYL_ASSUME(as_cap_down, peer_cap_valid_i |-> (!up_q || session_end_i))
  `PYL_ASSUME(as_freed_up, peer_freed_valid_i |-> (session_up_i || session_end_i))
  `PYL_ASSUME(as_init_down, init_send_i |-> !session_up_i)
  `PYL_ASSUME(as_up_granted, session_up_i |-> (!cleared_q || peer_cap_valid_i))
  `PYL_ASSUME(as_fall_end, (up_q && !session_up_i) |-> session_end_i)
  `PYL_ASSUME(as_peer_room, (peer_cap_valid_i || peer_freed_valid_i) |-> (room_over == '0))
  `PYL_ASSUME(as_own_unreported,
              own_freed_valid_i |-> (((own_freed_i == '0) && !session_up_i) || !own_over))
  `PYL_ASSUME(as_one_start, !(consume_p_i && consume_np_i))
  `PYL_ASSUME(as_start_up, (consume_p_i || consume_np_i) |-> session_up_i)
  `PYL_ASSUME(as_start_len, (consume_p_i || consume_np_i) |-> (consume_data_i < LEN_W'(MSG_MAX)))
  `PYL_ASSUME(as_start_p,
              consume_p_i |-> ((avail_o.p_hdr != '0) && (avail_o.p_data >= CAP_DATA_W'(consume_data_i))))
  `PYL_ASSUME(as_start_np,
              consume_np_i |-> ((avail_o.np_hdr != '0) && (avail_o.np_data >= CAP_DATA_W'(consume_data_i))))
  `PYL_ASSUME(as_taken_offered, ctrl_taken_i |-> ctrl_valid_o)

  // ===========================================================================
  // Properties
  // ===========================================================================
  `PYL_ASSERT(ap_avail_bound, avail_over == '0)
  `PYL_ASSERT(ap_avail_exact, avail_kind == room_q)
  `PYL_ASSERT(ap_cleared, cleared_q |-> (avail_o == '0))
  `PYL_ASSERT(ap_ctrl_hold, offer_q |-> (ctrl_valid_o || session_end_i))
  `PYL_ASSERT(ap_init_fields,
              (ctrl_valid_o && ctrl_init_o) |-> ((init_hdr.mtype == MSG_INIT) && (init_hdr.len == '0)
                                                 && (init_hdr.reply == init_reply_q)
                                                 && (init_hdr.p_hdr == init_cap_q.p_hdr)
                                                 && (init_hdr.p_data == init_cap_q.p_data)
                                                 && (init_hdr.np_hdr == init_cap_q.np_hdr)
                                                 && (init_hdr.np_data == init_cap_q.np_data)))
  `PYL_ASSERT(ap_init_offered, (init_pending_q && !offer_q) |-> (ctrl_valid_o && ctrl_init_o))
  `PYL_ASSERT(ap_credit_fields,
              (ctrl_valid_o && !ctrl_init_o) |-> ((credit_hdr.mtype == MSG_CREDIT) && (credit_hdr.len == '0)
                                                  && (credit_hdr.p_hdr == own_q.p_hdr)
                                                  && (credit_hdr.p_data == own_q.p_data)
                                                  && (credit_hdr.np_hdr == own_q.np_hdr)
                                                  && (credit_hdr.np_data == own_q.np_data)))
  `PYL_ASSERT(ap_credit_session, (ctrl_valid_o && !ctrl_init_o) |-> session_up_i)
  `PYL_ASSERT(ap_credit_owed, owed_age_q <= 5'(UPDATE_BOUND))

  `PYL_COVER(cp_zero_credit_init, ctrl_valid_o && ctrl_init_o && (avail_o == '0) && session_up_i)
  `PYL_COVER(cp_update, ctrl_valid_o && !ctrl_init_o && ctrl_taken_i)

endmodule

bind pyl_tl_tx_credit pyl_sva_tl_tx_credit #(
    .LEN_W(LEN_W)
) u_sva_tl_tx_credit (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .session_up_i      (session_up_i),
    .session_end_i     (session_end_i),
    .init_send_i       (init_send_i),
    .init_reply_i      (init_reply_i),
    .init_cap_i        (init_cap_i),
    .peer_cap_valid_i  (peer_cap_valid_i),
    .peer_cap_i        (peer_cap_i),
    .peer_freed_valid_i(peer_freed_valid_i),
    .peer_freed_i      (peer_freed_i),
    .own_freed_valid_i (own_freed_valid_i),
    .own_freed_i       (own_freed_i),
    .consume_p_i       (consume_p_i),
    .consume_np_i      (consume_np_i),
    .consume_data_i    (consume_data_i),
    .avail_o           (avail_o),
    .ctrl_valid_o      (ctrl_valid_o),
    .ctrl_init_o       (ctrl_init_o),
    .ctrl_slot_o       (ctrl_slot_o),
    .ctrl_taken_i      (ctrl_taken_i)
);
