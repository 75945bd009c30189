// =============================================================================
// pyl_tl_rx_cpl.sv : Receive completion beat packing and FIFOs
// =============================================================================

module pyl_tl_rx_cpl
  import pyl_tl_pkg::*;
#(
    localparam int unsigned LEN_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots of the beat
    input logic                   fresh_i,
    input slot_t [BEAT_SLOTS-1:0] slots_i,

    // Tail of the open completion
    input logic             cpl_open_i,
    input logic             killed_i,
    input logic             tail_end_i,
    input logic             tail_cont_i,
    input logic             tail_cut_i,
    input logic             tail_abort_i,
    input logic [      2:0] tail_slots_i,
    input logic [      2:0] tail_take_i,
    input logic [LEN_W-1:0] open_left_i,

    // Completions taken ahead of the in-order head
    input logic                rd_take_i,
    input logic  [        2:0] rd_pos_i,
    input slot_t               rd_hdr_i,
    input logic  [        3:0] rd_len_i,
    input logic  [        2:0] rd_span_i,
    input logic                rd_fits_i,
    input logic  [STAMP_W-1:0] rd_stamp_i,
    input logic                wr_take_i,
    input logic  [        1:0] wr_pos_i,
    input logic  [STAMP_W-1:0] wr_stamp_i,

    // Read and write completions to the requester
    output logic      rd_cpl_valid_o,
    input  logic      rd_cpl_ready_i,
    output msg_beat_t rd_cpl_beat_o,
    output logic      wr_cpl_valid_o,
    input  logic      wr_cpl_ready_i,
    output msg_beat_t wr_cpl_beat_o,

    output logic       room_o,
    output logic [1:0] cpl_received_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [2:0] pos_t;

  // Three read completion beats can enter in one cycle: the tail's full beat
  // and last beat of a completion longer than nine slots, which the requester
  // drops, and the first beat of the next read completion
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned CPL_PUSH_MAX = 3;
  localparam int unsigned CPL_PTR_W = $clog2(CPL_DEPTH);

  // One write completion enters a cycle and one leaves
  localparam int unsigned WR_DEPTH = 2;
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================
  // Read completion beats, the open completion's partial beat apart
  msg_beat_t partial_q, partial_d;
  msg_beat_t cpl_fifo_q[CPL_DEPTH];
  logic [CPL_PTR_W-1:0] cpl_wr_q;
  logic [CPL_PTR_W-1:0] cpl_rd_q;
  logic [CPL_PTR_W:0] cpl_used_q, cpl_used_d;

  // Write completion beats
  msg_beat_t wr_fifo_q[WR_DEPTH];
  logic [WR_PTR_W-1:0] wr_wr_q;
  logic [WR_PTR_W-1:0] wr_rd_q;
  logic [WR_PTR_W:0] wr_used_q, wr_used_d;

  logic [1:0] cpl_received_q;

  // ===========================================================================
  // Read completion beats
  // ===========================================================================
  // Slots are packed into beats of four data slots behind the header. The
  // first beat of a completion of six to eight slots closes short, at the end
  // of the receive beat after which the rest fits in one beat, because the
  // requester takes one beat a cycle and the last receive beat must give it
  // one beat only. A completion cut short, by an abort beat, a cut or a
  // session end, is closed with an abort beat so the requester drops it.
  pos_t rd_data;
  logic tail_end;
  logic cpl_live;
  logic cpl_cut;
  logic cpl_tail;
  logic close_head;
  logic close_tail;
  pos_t partial_room;
  pos_t fill_take;
  pos_t rest_take;
  logic push_fill;
  logic push_rest;
  logic push_first;
  logic push_head;
  logic cpl_pop;
  msg_beat_t fill_beat;
  msg_beat_t rest_beat;
  msg_beat_t abort_beat;
  msg_beat_t first_beat;
  msg_beat_t head_beat;
  logic [1:0] push_count;

  function automatic slot_t [BEAT_SLOTS-1:0] shift(slot_t [BEAT_SLOTS-1:0] slots, logic [1:0] from);
    for (int index = 0; index < BEAT_SLOTS; index++) begin
      shift[index] = slots[from+2'(index)];
    end
  endfunction

  assign rd_data = rd_fits_i ? pos_t'(rd_len_i) : rd_span_i - 1'b1;

  assign tail_end = tail_end_i;
  assign cpl_live = cpl_open_i && !killed_i;
  assign cpl_cut = cpl_open_i && (killed_i || tail_abort_i || tail_cut_i);
  assign cpl_tail = cpl_live && (tail_end || tail_cont_i) && tail_take_i != '0;
  assign partial_room = pos_t'(BEAT_SLOTS) - pos_t'(partial_q.count);
  assign fill_take = (tail_take_i < partial_room) ? tail_take_i : partial_room;
  assign rest_take = tail_take_i - fill_take;

  // Short first beat, closed at the header's receive beat or a later one
  assign close_head = rd_len_i > 4'(BEAT_SLOTS)
      && LEN_W'(rd_len_i) < LEN_W'(rd_span_i) + LEN_W'(BEAT_SLOTS);
  assign close_tail = tail_cont_i && partial_q.sop
      && LEN_W'(partial_q.count) + open_left_i > LEN_W'(BEAT_SLOTS)
      && open_left_i <= LEN_W'(tail_slots_i) + LEN_W'(BEAT_SLOTS);

  assign push_fill = cpl_tail
      && (fill_take == partial_room || (tail_end && rest_take == '0) || close_tail);
  assign push_rest = cpl_tail && tail_end && rest_take != '0;
  assign push_first = push_fill || cpl_cut;
  assign push_head = rd_take_i && (rd_fits_i || close_head);

  always_comb begin
    fill_beat       = partial_q;
    fill_beat.count = SLOT_CNT_W'(pos_t'(partial_q.count) + fill_take);
    fill_beat.eop   = tail_end && rest_take == '0;
    for (int lane = 0; lane < BEAT_SLOTS; lane++) begin
      if (pos_t'(lane) >= pos_t'(partial_q.count) && pos_t'(lane) < pos_t'(fill_beat.count)) begin
        fill_beat.slots[lane] = slots_i[2'(pos_t'(lane)-pos_t'(partial_q.count))];
      end
    end

    rest_beat        = '0;
    rest_beat.slots  = shift(slots_i, 2'(fill_take));
    rest_beat.count  = SLOT_CNT_W'(rest_take);
    rest_beat.eop    = tail_end;

    // Beats without sop need a slot, which the requester discards
    abort_beat       = partial_q;
    abort_beat.eop   = 1'b1;
    abort_beat.abort = 1'b1;
    if (!partial_q.sop && partial_q.count == '0) abort_beat.count = SLOT_CNT_W'(1);

    first_beat      = cpl_cut ? abort_beat : fill_beat;

    head_beat       = '0;
    head_beat.hdr   = rd_hdr_i;
    head_beat.slots = shift(slots_i, 2'(rd_pos_i + 1'b1));
    head_beat.count = SLOT_CNT_W'(rd_data);
    head_beat.sop   = 1'b1;
    head_beat.eop   = rd_fits_i;
    head_beat.stamp = rd_stamp_i;

    partial_d       = partial_q;
    if (cpl_cut || push_fill) partial_d = '0;
    if (cpl_tail && !push_fill) partial_d = fill_beat;
    if (cpl_tail && rest_take != '0 && !tail_end) partial_d = rest_beat;
    if (rd_take_i && !rd_fits_i) partial_d = close_head ? '0 : head_beat;
  end

  assign push_count = 2'(push_first) + 2'(push_rest) + 2'(push_head);
  assign cpl_pop = cpl_used_q != '0 && rd_cpl_ready_i;
  assign cpl_used_d = cpl_used_q + (CPL_PTR_W + 1)'(push_count) - (CPL_PTR_W + 1)'(cpl_pop);

  always_ff @(posedge clk_i) begin
    if (push_first) cpl_fifo_q[cpl_wr_q] <= first_beat;
    if (push_rest) cpl_fifo_q[cpl_wr_q+CPL_PTR_W'(push_first)] <= rest_beat;
    if (push_head) cpl_fifo_q[cpl_wr_q+CPL_PTR_W'(push_first)+CPL_PTR_W'(push_rest)] <= head_beat;
  end

  // ===========================================================================
  // Write completion beats
  // ===========================================================================
  msg_beat_t wr_beat;
  logic      wr_pop;

  always_comb begin
    wr_beat = '0;
    wr_beat.hdr = slots_i[wr_pos_i];
    wr_beat.sop = 1'b1;
    wr_beat.eop = 1'b1;
    wr_beat.stamp = wr_stamp_i;
  end

  assign wr_pop = wr_used_q != '0 && wr_cpl_ready_i;
  assign wr_used_d = wr_used_q + (WR_PTR_W + 1)'(wr_take_i) - (WR_PTR_W + 1)'(wr_pop);

  always_ff @(posedge clk_i) begin
    if (wr_take_i) wr_fifo_q[wr_wr_q] <= wr_beat;
  end

  // A fresh beat waits while its completion beats might not fit, which needs
  // more than one read completion beat waiting for the requester
  assign room_o = cpl_used_d <= (CPL_PTR_W + 1)'(CPL_DEPTH - CPL_PUSH_MAX)
      && wr_used_d <= (WR_PTR_W + 1)'(WR_DEPTH - 1);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q      <= '0;
      cpl_wr_q       <= '0;
      cpl_rd_q       <= '0;
      cpl_used_q     <= '0;
      wr_wr_q        <= '0;
      wr_rd_q        <= '0;
      wr_used_q      <= '0;
      cpl_received_q <= '0;
    end else begin
      partial_q      <= partial_d;
      cpl_wr_q       <= cpl_wr_q + CPL_PTR_W'(push_count);
      cpl_rd_q       <= cpl_rd_q + CPL_PTR_W'(cpl_pop);
      cpl_used_q     <= cpl_used_d;
      wr_wr_q        <= wr_wr_q + WR_PTR_W'(wr_take_i);
      wr_rd_q        <= wr_rd_q + WR_PTR_W'(wr_pop);
      wr_used_q      <= wr_used_d;
      cpl_received_q <= 2'(cpl_pop && rd_cpl_beat_o.eop && !rd_cpl_beat_o.abort) + 2'(wr_pop);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rd_cpl_valid_o = cpl_used_q != '0;
  assign rd_cpl_beat_o = cpl_fifo_q[cpl_rd_q];
  assign wr_cpl_valid_o = wr_used_q != '0;
  assign wr_cpl_beat_o = wr_fifo_q[wr_rd_q];
  assign cpl_received_o = cpl_received_q;
  assign busy_o = cpl_used_q != '0 || wr_used_q != '0 || cpl_received_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_rd_cpl, rd_cpl_valid_o, rd_cpl_ready_i, rd_cpl_beat_o)
  `PYL_ASSERT_HANDSHAKE(a_wr_cpl, wr_cpl_valid_o, wr_cpl_ready_i, wr_cpl_beat_o)
  `PYL_ASSERT(a_cpl_no_overflow, cpl_used_q <= (CPL_PTR_W + 1)'(CPL_DEPTH))
  `PYL_ASSERT(a_wr_no_overflow, wr_used_q <= (WR_PTR_W + 1)'(WR_DEPTH))
  `PYL_ASSERT(a_rd_cpl_ready_high, rd_cpl_valid_o |-> rd_cpl_ready_i)
  `PYL_ASSERT(a_wr_cpl_ready_high, wr_cpl_valid_o |-> wr_cpl_ready_i)
  `PYL_ASSERT(a_cpl_tail_fresh, cpl_tail |-> fresh_i)
  `PYL_ASSERT(a_hold_one_push, !fresh_i |-> push_count <= 2'd1)
  `PYL_ASSERT(a_partial_short, partial_q.count < SLOT_CNT_W'(BEAT_SLOTS))
  `PYL_ASSERT(
      a_cpl_count,
      rd_cpl_valid_o |-> rd_cpl_beat_o.count <= SLOT_CNT_W'(BEAT_SLOTS) && (rd_cpl_beat_o.sop || rd_cpl_beat_o.count != '0))
  `PYL_ASSERT(a_cpl_abort_eop, rd_cpl_valid_o && rd_cpl_beat_o.abort |-> rd_cpl_beat_o.eop)
  `PYL_ASSERT(
      a_wr_cpl_beat,
      wr_cpl_valid_o |-> wr_cpl_beat_o.sop && wr_cpl_beat_o.eop && wr_cpl_beat_o.count == '0 && !wr_cpl_beat_o.abort)
  `PYL_ASSERT(
      a_short_cpl_one_close,
      push_rest && partial_q.sop |-> LEN_W'(partial_q.count) + open_left_i > LEN_W'(2 * BEAT_SLOTS))
  `PYL_COVER(c_three_pushes, push_first && push_rest && push_head)
  `PYL_COVER(c_close_head, push_head && close_head)
  `PYL_COVER(c_close_tail, push_fill && close_tail && fill_take != partial_room)
  `PYL_COVER(c_tail_and_head, push_first && push_head)
  `PYL_COVER(c_rd_and_wr, push_head && wr_take_i)

endmodule
