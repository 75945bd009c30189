// =============================================================================
// pyl_tl_tx_credit.sv : Peer credits, credit updates and init
// =============================================================================

module pyl_tl_tx_credit
  import pyl_tl_pkg::*;
#(
    localparam int unsigned LEN_W = $clog2(MSG_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic session_up_i,
    input logic session_end_i,

    input  logic        init_send_i,
    input  logic        init_reply_i,
    input  credit_cap_t init_cap_i,
    output logic        init_sent_o,

    input logic                        peer_cap_valid_i,
    input credit_cap_t                 peer_cap_i,
    input logic        [CAP_HDR_W-1:0] peer_held_i,
    input logic                        peer_freed_valid_i,
    input credit_cnt_t                 peer_freed_i,
    input logic                        own_freed_valid_i,
    input credit_cnt_t                 own_freed_i,

    // Credit taken by a message start
    input  logic                    consume_p_i,
    input  logic                    consume_np_i,
    input  logic        [LEN_W-1:0] consume_data_i,
    output credit_cap_t             avail_o,

    // Control message offered to the formatter
    output logic  ctrl_valid_o,
    output logic  ctrl_init_o,
    output slot_t ctrl_slot_o,
    input  logic  ctrl_taken_i,
    input  logic  init_accepted_i,

    output logic               p_lost_o,
    output logic [COUNT_W-1:0] p_lost_count_o,

    input  logic queued_i,
    output logic busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned AGE_W = $clog2(CREDIT_BOUND + 1);

  localparam logic [CREDIT_W-1:0] QUARTER_P_HDR = CREDIT_W'(RX_P_HDR / 4);
  localparam logic [CREDIT_W-1:0] QUARTER_P_DATA = CREDIT_W'(RX_P_DATA / 4);
  localparam logic [CREDIT_W-1:0] QUARTER_NP_HDR = CREDIT_W'(RX_NP_HDR / 4);
  localparam logic [CREDIT_W-1:0] QUARTER_NP_DATA = CREDIT_W'(RX_NP_DATA / 4);

  // Field tops for the range check of returned credit
  localparam int unsigned SUM_W = CAP_DATA_W + 1;
  localparam logic [SUM_W-1:0] HDR_TOP = SUM_W'((1 << CAP_HDR_W) - 1);
  localparam logic [SUM_W-1:0] DATA_TOP = SUM_W'((1 << CAP_DATA_W) - 1);

  // ===========================================================================
  // Peer credits
  // ===========================================================================
  // Available credit is held directly and moves by the consumption of each
  // start and by the growth of the peer's running counts, modulo 4,096. It
  // passes the grant when the peer frees work that it held at its init.
  logic peer_valid_d, peer_valid_q;
  logic [CAP_HDR_W:0] p_cap_d, p_cap_q;
  logic [CAP_HDR_W-1:0] p_sent_d, p_sent_q;
  credit_cap_t avail_d, avail_q;
  credit_cnt_t freed_d, freed_q;
  credit_cnt_t freed_delta;
  logic [CAP_HDR_W-1:0] p_outstanding;
  logic p_lost_d, p_lost_q;
  logic [COUNT_W-1:0] p_lost_count_d, p_lost_count_q;

  assign freed_delta = '{
          p_hdr   : peer_freed_i.p_hdr - freed_q.p_hdr,
          p_data  : peer_freed_i.p_data - freed_q.p_data,
          np_hdr  : peer_freed_i.np_hdr - freed_q.np_hdr,
          np_data : peer_freed_i.np_data - freed_q.np_data
      };

  always_comb begin
    peer_valid_d = peer_valid_q;
    p_cap_d      = p_cap_q;
    p_sent_d     = p_sent_q;
    avail_d      = avail_q;
    freed_d      = freed_q;

    // Returned credit
    if (peer_valid_q && peer_freed_valid_i) begin
      freed_d         = peer_freed_i;
      avail_d.p_hdr   = avail_q.p_hdr + CAP_HDR_W'(freed_delta.p_hdr);
      avail_d.p_data  = avail_q.p_data + CAP_DATA_W'(freed_delta.p_data);
      avail_d.np_hdr  = avail_q.np_hdr + CAP_HDR_W'(freed_delta.np_hdr);
      avail_d.np_data = avail_q.np_data + CAP_DATA_W'(freed_delta.np_data);
    end

    // Consumed credit
    if (consume_p_i) begin
      if (p_sent_q != '1) p_sent_d = p_sent_q + CAP_HDR_W'(1);
      avail_d.p_hdr  = avail_d.p_hdr - CAP_HDR_W'(1);
      avail_d.p_data = avail_d.p_data - CAP_DATA_W'(consume_data_i);
    end
    if (consume_np_i) begin
      avail_d.np_hdr  = avail_d.np_hdr - CAP_HDR_W'(1);
      avail_d.np_data = avail_d.np_data - CAP_DATA_W'(consume_data_i);
    end

    // Session end, then a new init of the peer
    if (session_end_i) begin
      peer_valid_d = 1'b0;
      avail_d      = '0;
    end
    if (peer_cap_valid_i) begin
      peer_valid_d = 1'b1;
      p_cap_d      = {1'b0, peer_cap_i.p_hdr} + {1'b0, peer_held_i};
      p_sent_d     = '0;
      avail_d      = peer_cap_i;
      freed_d      = '0;
    end
  end

  // P messages of this session whose header credit has not come back, with
  // this cycle's return. The peer frees its P queue in order, so returns pay
  // first for the work that its init held back. Its capacity (grant plus held)
  // less the available credit is then what this session has outstanding, but
  // never more than it has sent. The sent count saturates, because the
  // outstanding messages always fit the capacity.
  logic [CAP_HDR_W-1:0] p_hdr_returned;
  logic [  CAP_HDR_W:0] p_hdr_back;
  logic [  CAP_HDR_W:0] p_hdr_short;

  assign p_hdr_returned = (peer_valid_q && peer_freed_valid_i) ? CAP_HDR_W'(freed_delta.p_hdr) : '0;
  assign p_hdr_back = {1'b0, avail_q.p_hdr} + {1'b0, p_hdr_returned};
  assign p_hdr_short = (p_hdr_back >= p_cap_q) ? '0 : p_cap_q - p_hdr_back;
  assign p_outstanding = (p_hdr_short > {1'b0, p_sent_q}) ? p_sent_q : p_hdr_short[CAP_HDR_W-1:0];
  assign p_lost_d = session_end_i && peer_valid_q && p_outstanding != '0;
  assign p_lost_count_d = p_lost_d ? COUNT_W'(p_outstanding) : '0;

  // ===========================================================================
  // Credit updates
  // ===========================================================================
  // The reported counts follow the receiver's running counts, which restart
  // from 0 at an opening init. No update goes out while the session is down,
  // so the reported counts restart at the session end.
  credit_cnt_t own_d, own_q;
  credit_cnt_t reported_d, reported_q;
  credit_cnt_t unreported;
  logic [AGE_W-1:0] age_d, age_q;
  logic due_d, due_q;
  logic update_taken;
  logic freed_any;
  logic freed_quarter;

  assign update_taken = ctrl_taken_i && !ctrl_init_o;

  always_comb begin
    own_d      = own_freed_valid_i ? own_freed_i : own_q;
    reported_d = update_taken ? own_q : reported_q;
    if (session_end_i) reported_d = '0;
  end

  assign unreported = '{
          p_hdr   : own_d.p_hdr - reported_d.p_hdr,
          p_data  : own_d.p_data - reported_d.p_data,
          np_hdr  : own_d.np_hdr - reported_d.np_hdr,
          np_data : own_d.np_data - reported_d.np_data
      };

  assign freed_any = unreported != '0;
  assign freed_quarter = unreported.p_hdr >= QUARTER_P_HDR || unreported.p_data >= QUARTER_P_DATA
      || unreported.np_hdr >= QUARTER_NP_HDR || unreported.np_data >= QUARTER_NP_DATA;

  // Age of the oldest unreported freeing, counted only while in session
  always_comb begin
    age_d = '0;
    if (freed_any && session_up_i && !session_end_i) begin
      if (update_taken) begin
        age_d = AGE_W'(1);
      end else if (age_q != AGE_W'(CREDIT_BOUND)) begin
        age_d = age_q + AGE_W'(1);
      end else begin
        age_d = age_q;
      end
    end
  end

  assign due_d = freed_any && session_up_i && !session_end_i
      && (freed_quarter || age_d == AGE_W'(CREDIT_BOUND));

  // ===========================================================================
  // Init
  // ===========================================================================
  logic init_pending_d, init_pending_q;
  logic init_reply_d, init_reply_q;
  credit_cap_t init_cap_d, init_cap_q;
  logic init_sent_q;

  always_comb begin
    init_pending_d = init_pending_q;
    init_reply_d   = init_reply_q;
    init_cap_d     = init_cap_q;
    if (ctrl_taken_i && ctrl_init_o) begin
      init_pending_d = 1'b0;
    end
    if (init_send_i) begin
      init_pending_d = 1'b1;
      init_reply_d   = init_reply_i;
      init_cap_d     = init_cap_i;
    end
  end

  // ===========================================================================
  // Control slot
  // ===========================================================================
  init_hdr_t   init_hdr;
  credit_hdr_t credit_hdr;

  always_comb begin
    init_hdr           = '0;
    init_hdr.mtype     = MSG_INIT;
    init_hdr.reply     = init_reply_q;
    init_hdr.p_hdr     = init_cap_q.p_hdr;
    init_hdr.p_data    = init_cap_q.p_data;
    init_hdr.np_hdr    = init_cap_q.np_hdr;
    init_hdr.np_data   = init_cap_q.np_data;
    init_hdr.p_held    = CAP_HDR_W'(RX_P_HDR) - init_cap_q.p_hdr;

    credit_hdr         = '0;
    credit_hdr.mtype   = MSG_CREDIT;
    credit_hdr.p_hdr   = own_q.p_hdr;
    credit_hdr.p_data  = own_q.p_data;
    credit_hdr.np_hdr  = own_q.np_hdr;
    credit_hdr.np_data = own_q.np_data;
  end

  assign ctrl_init_o  = init_pending_q;
  assign ctrl_valid_o = init_pending_q || (due_q && session_up_i && !session_end_i);
  assign ctrl_slot_o  = init_pending_q ? slot_t'(init_hdr) : slot_t'(credit_hdr);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_valid_q   <= 1'b0;
      p_cap_q        <= '0;
      p_sent_q       <= '0;
      avail_q        <= '0;
      freed_q        <= '0;
      p_lost_q       <= 1'b0;
      p_lost_count_q <= '0;
      own_q          <= '0;
      reported_q     <= '0;
      age_q          <= '0;
      due_q          <= 1'b0;
      init_pending_q <= 1'b0;
      init_reply_q   <= 1'b0;
      init_cap_q     <= '0;
      init_sent_q    <= 1'b0;
    end else begin
      peer_valid_q   <= peer_valid_d;
      p_cap_q        <= p_cap_d;
      p_sent_q       <= p_sent_d;
      avail_q        <= avail_d;
      freed_q        <= freed_d;
      p_lost_q       <= p_lost_d;
      p_lost_count_q <= p_lost_count_d;
      own_q          <= own_d;
      reported_q     <= reported_d;
      age_q          <= age_d;
      due_q          <= due_d;
      init_pending_q <= init_pending_d;
      init_reply_q   <= init_reply_d;
      init_cap_q     <= init_cap_d;
      init_sent_q    <= init_accepted_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign avail_o = avail_q;
  assign init_sent_o = init_sent_q;
  assign p_lost_o = p_lost_q;
  assign p_lost_count_o = p_lost_count_q;

  // The clock also runs from the peer's init until the session starts while
  // freeing is unreported, because the start wakes nothing and the update is
  // due from it
  assign busy_o = init_pending_d || init_accepted_i || p_lost_d || (freed_any && session_up_i)
      || (peer_valid_d && (queued_i || freed_any));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(
      a_no_overdraw_p,
      consume_p_i |-> (avail_q.p_hdr != '0 && avail_q.p_data >= CAP_DATA_W'(consume_data_i)))
  `PYL_ASSERT(
      a_no_overdraw_np,
      consume_np_i |-> (avail_q.np_hdr != '0 && avail_q.np_data >= CAP_DATA_W'(consume_data_i)))
  // Returned credit never carries the available credit past its field
  `PYL_ASSERT(
      a_return_in_range,
      (peer_valid_q && peer_freed_valid_i) |-> (SUM_W'(avail_q.p_hdr) + SUM_W'(freed_delta.p_hdr) <= HDR_TOP && SUM_W'(avail_q.p_data) + SUM_W'(freed_delta.p_data) <= DATA_TOP && SUM_W'(avail_q.np_hdr) + SUM_W'(freed_delta.np_hdr) <= HDR_TOP && SUM_W'(avail_q.np_data) + SUM_W'(freed_delta.np_data) <= DATA_TOP))
  `PYL_ASSERT(a_consume_in_session, (consume_p_i || consume_np_i) |-> peer_valid_q)
  `PYL_ASSERT(a_taken_offered, ctrl_taken_i |-> ctrl_valid_o)
  `PYL_ASSERT(a_update_has_news, (ctrl_taken_i && !ctrl_init_o) |-> own_q != reported_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ctrl_valid_o, init_sent_o, p_lost_o, busy_o})
  `PYL_COVER(c_lost_behind_held, p_lost_d && p_hdr_short > {1'b0, p_sent_q})
  `PYL_COVER(c_quarter, due_d && !due_q && freed_quarter)
  `PYL_COVER(c_bound, due_d && !due_q && !freed_quarter)

endmodule
