// =============================================================================
// pyl_rx_unpacker.sv : Receive flit unpacker and message framer
// =============================================================================

module pyl_rx_unpacker
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic restart_i,

    // Flits in sequence order from the buffer
    input  logic     flit_valid_i,
    output logic     flit_ready_o,
    input  up_flit_t flit_i,
    output logic     flit_done_o,

    // Next in-order flit straight from the decoder
    input  logic     verdict_valid_i,
    input  logic     verdict_good_i,
    input  rx_flit_t verdict_flit_i,
    input  logic     bypass_open_i,
    input  seq_t     bypass_seq_i,
    output logic     bypass_taken_o,

    // Receive AXI4-Stream
    output logic [   AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [   AXIS_KEEP_W-1:0] m_axis_tkeep_o,
    output logic [AXIS_RX_USER_W-1:0] m_axis_tuser_o,
    output logic                      m_axis_tlast_o,
    output logic                      m_axis_tvalid_o,
    input  logic                      m_axis_tready_i,

    output logic first_mismatch_o,
    output logic empty_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Types and helpers
  // ===========================================================================
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned NEXT_W = SLOT_IDX_W + 1;

  localparam slot_idx_t NONE_FIRST = slot_idx_t'(NO_FIRST);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NEXT_W-1:0] next_t;
  typedef logic [BEAT_SLOTS-1:0][SLOT_W-1:0] beat_slots_t;
  typedef logic [BEAT_SLOTS-1:0][SLOT_IDX_W-1:0] beat_lengths_t;

  // Parse of one output beat
  typedef struct packed {
    logic [BEAT_SLOTS-1:0] keep;
    logic [BEAT_SLOTS-1:0] start;
    logic                  last;
    slot_idx_t             remain;
  } beat_parse_t;

  function automatic beat_parse_t parse_beat(beat_lengths_t lengths, count_t count,
                                             slot_idx_t remain);
    parse_beat = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (count_t'(s) < count) begin
        parse_beat.keep[s] = 1'b1;
        if (remain == '0) begin
          parse_beat.start[s] = 1'b1;
          remain              = lengths[s];
        end else begin
          remain = remain - slot_idx_t'(1);
        end
        if (count_t'(s) == count - count_t'(1)) parse_beat.last = (remain == '0);
      end
    end
    parse_beat.remain = remain;
  endfunction

  function automatic beat_lengths_t lengths_of(beat_slots_t slots);
    for (int s = 0; s < BEAT_SLOTS; s++) lengths_of[s] = slots[s][SLOT_IDX_W-1:0];
  endfunction

  // Slots left from an index, capped at one beat
  function automatic count_t beat_count(slot_idx_t count, next_t index);
    next_t left;
    left = {1'b0, count} - index;
    return (left >= next_t'(BEAT_SLOTS)) ? count_t'(BEAT_SLOTS) : count_t'(left);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  logic                         run_q;

  // Held flit
  payload_t                     flit_q;
  slot_idx_t                    count_q;
  next_t                        next_q;
  logic                         held_q;

  // Parse
  slot_idx_t                    remain_q;
  logic                         resync_q;
  logic                         abort_q;

  // Output beat
  logic                         out_valid_q;
  beat_slots_t                  out_data_q;
  logic        [BEAT_SLOTS-1:0] out_keep_q;
  logic        [BEAT_SLOTS-1:0] out_start_q;
  logic                         out_abort_q;
  logic                         out_last_q;
  logic                         out_done_q;

  // Events
  logic        [           1:0] done_count_q;
  logic                         mismatch_q;
  logic                         bypass_taken_q;

  // ===========================================================================
  // Flit intake and offset check
  // ===========================================================================
  up_flit_t                     flit;
  logic                         bypass_hit;
  logic                         take;
  logic                         out_free;
  slot_idx_t                    valid_first;
  slot_idx_t                    expected_first;
  logic                         mismatch;
  logic                         skip_all;
  slot_idx_t                    start_index;
  logic                         abort_new;

  // The buffer never offers a flit while the bypass is open, so the source follows the
  // registered valid and the verdict only qualifies the take
  assign flit = flit_valid_i ? flit_i : '{
          slots: verdict_flit_i.hdr.slots,
          first: verdict_flit_i.hdr.first,
          payload: verdict_flit_i.payload
      };
  assign bypass_hit = verdict_valid_i & verdict_good_i & link_up_i & bypass_open_i
                    & (verdict_flit_i.hdr.ftype == FLIT_PAYLOAD)
                    & (verdict_flit_i.hdr.seq == bypass_seq_i);

  assign flit_ready_o = run_q & ~held_q & (done_count_q < 2'd2);
  assign take = (flit_valid_i | bypass_hit) & flit_ready_o & ~restart_i;
  assign out_free = ~out_valid_q | m_axis_tready_i;

  always_comb begin
    valid_first    = (flit.first < flit.slots) ? flit.first : NONE_FIRST;
    expected_first = (remain_q < flit.slots) ? remain_q : NONE_FIRST;
    mismatch       = ~resync_q & (flit.first != expected_first);
    abort_new      = mismatch & (remain_q != '0);

    // After a mismatch or a restart, delivery resumes at the offset
    if (resync_q || mismatch) begin
      start_index = valid_first;
      skip_all    = (valid_first == NONE_FIRST);
    end else begin
      start_index = '0;
      skip_all    = 1'b0;
    end
  end

  // ===========================================================================
  // Next output beat
  // ===========================================================================
  beat_slots_t group;
  count_t      held_count;
  beat_slots_t held_slots;
  beat_parse_t held_parse;
  count_t      new_count;
  beat_slots_t new_slots;
  beat_parse_t new_parse;
  logic        load_new;
  logic        load_abort;
  logic        load_held;

  // A flit resumed inside a group leaves one slot a beat until aligned
  always_comb begin
    group = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (int'(next_q[SLOT_IDX_W-1:2]) * BEAT_SLOTS + s < SLOTS) begin
        group[s] = flit_q[(int'(next_q[SLOT_IDX_W-1:2])*BEAT_SLOTS+s)*SLOT_W+:SLOT_W];
      end
    end

    if (next_q[1:0] == 2'b00) begin
      held_count = beat_count(count_q, next_q);
      held_slots = group;
    end else begin
      held_count    = count_t'(1);
      held_slots    = '0;
      held_slots[0] = group[next_q[1:0]];
    end
    held_parse = parse_beat(lengths_of(held_slots), held_count, remain_q);

    new_count = beat_count(flit.slots, '0);
    new_slots = flit.payload[BEAT_SLOTS*SLOT_W-1:0];
    new_parse = parse_beat(lengths_of(new_slots), new_count, (resync_q | mismatch) ? '0 : remain_q);

    load_abort = ~restart_i & abort_q & out_free;
    load_held = ~restart_i & ~abort_q & held_q & out_free;
    load_new = take & ~abort_q & ~abort_new & ~skip_all & (start_index == '0) & out_free;
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic                         held_d;
  next_t                        next_d;
  slot_idx_t                    remain_d;
  logic                         resync_d;
  logic                         abort_d;
  logic                         out_valid_d;
  logic                         out_load;
  beat_slots_t                  out_data_d;
  logic        [BEAT_SLOTS-1:0] out_keep_d;
  logic        [BEAT_SLOTS-1:0] out_start_d;
  logic                         out_abort_d;
  logic                         out_last_d;
  logic                         out_done_d;
  logic        [           1:0] done_count_d;

  always_comb begin
    held_d       = held_q;
    next_d       = next_q;
    remain_d     = remain_q;
    resync_d     = resync_q;
    abort_d      = abort_q;
    out_valid_d  = out_valid_q & ~m_axis_tready_i;
    out_load     = 1'b0;
    out_data_d   = held_slots;
    out_keep_d   = '0;
    out_start_d  = '0;
    out_abort_d  = 1'b0;
    out_last_d   = 1'b0;
    out_done_d   = 1'b0;
    done_count_d = done_count_q;

    if (done_count_q != '0) done_count_d = done_count_d - 2'd1;
    if (out_valid_q && m_axis_tready_i && out_done_q) done_count_d = done_count_d + 2'd1;

    // Taken flit
    if (take) begin
      held_d = ~skip_all;
      next_d = next_t'(start_index);
      if (resync_q || mismatch) remain_d = '0;
      resync_d = skip_all;
      if (abort_new) abort_d = 1'b1;
      if (skip_all) done_count_d = done_count_d + 2'd1;
    end

    // Output beat, abort first
    if (load_abort) begin
      out_load    = 1'b1;
      out_abort_d = 1'b1;
      out_last_d  = 1'b1;
      abort_d     = 1'b0;
    end else if (load_held) begin
      out_load    = 1'b1;
      out_keep_d  = held_parse.keep;
      out_start_d = held_parse.start;
      out_last_d  = held_parse.last;
      out_done_d  = (next_q + next_t'(held_count)) == {1'b0, count_q};
      remain_d    = held_parse.remain;
      next_d      = next_q + next_t'(held_count);
      held_d      = ~out_done_d;
    end else if (load_new) begin
      out_load    = 1'b1;
      out_data_d  = new_slots;
      out_keep_d  = new_parse.keep;
      out_start_d = new_parse.start;
      out_last_d  = new_parse.last;
      out_done_d  = (next_t'(new_count) == {1'b0, flit.slots});
      remain_d    = new_parse.remain;
      next_d      = next_t'(new_count);
      held_d      = ~out_done_d;
    end
    if (out_load) out_valid_d = 1'b1;

    // Restart drops the held flit and every credit still owed
    if (restart_i) begin
      held_d       = 1'b0;
      next_d       = '0;
      remain_d     = '0;
      resync_d     = 1'b1;
      abort_d      = abort_q | (remain_q != '0);
      done_count_d = '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    m_axis_tvalid_o = out_valid_q;
    m_axis_tdata_o  = out_data_q;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      m_axis_tkeep_o[s*SLOT_BYTES+:SLOT_BYTES] = {SLOT_BYTES{out_keep_q[s]}};
    end
    m_axis_tuser_o = {out_abort_q, out_start_q};
    m_axis_tlast_o = out_last_q;
  end

  assign flit_done_o = (done_count_q != '0);
  assign bypass_taken_o = bypass_taken_q;
  assign first_mismatch_o = mismatch_q;
  assign empty_o = ~out_valid_q & ~held_q & ~abort_q & (done_count_q == '0);
  assign busy_o = ~run_q | out_valid_q | held_q | abort_q | (done_count_q != '0) | mismatch_q;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      count_q        <= '0;
      next_q         <= '0;
      held_q         <= 1'b0;
      remain_q       <= '0;
      resync_q       <= 1'b0;
      abort_q        <= 1'b0;
      out_valid_q    <= 1'b0;
      out_keep_q     <= '0;
      out_start_q    <= '0;
      out_abort_q    <= 1'b0;
      out_last_q     <= 1'b0;
      out_done_q     <= 1'b0;
      done_count_q   <= '0;
      mismatch_q     <= 1'b0;
      bypass_taken_q <= 1'b0;
    end else begin
      run_q          <= 1'b1;
      next_q         <= next_d;
      held_q         <= held_d;
      remain_q       <= remain_d;
      resync_q       <= resync_d;
      abort_q        <= abort_d;
      out_valid_q    <= out_valid_d;
      done_count_q   <= done_count_d;
      mismatch_q     <= take & mismatch;
      bypass_taken_q <= take & ~flit_valid_i;
      if (take) count_q <= flit.slots;
      if (out_load) begin
        out_keep_q  <= out_keep_d;
        out_start_q <= out_start_d;
        out_abort_q <= out_abort_d;
        out_last_q  <= out_last_d;
        out_done_q  <= out_done_d;
      end else if (restart_i) begin
        out_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) flit_q <= flit.payload;
    if (out_load) out_data_q <= out_data_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic keep_prefix;
  always_comb begin
    keep_prefix = 1'b1;
    for (int s = 1; s < BEAT_SLOTS; s++) keep_prefix &= ~out_keep_q[s] | out_keep_q[s-1];
  end

`ifndef SYNTHESIS
  // Flits taken and not yet done, for the credit check
  int unsigned owed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owed_q <= 0;
    else if (restart_i) owed_q <= 0;
    else owed_q <= owed_q + (take ? 1 : 0) - (flit_done_o ? 1 : 0);
  end
  `PYL_ASSERT(done_owed, flit_done_o |-> owed_q != 0)
`endif

  `PYL_ASSERT_HANDSHAKE(m_axis, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                   m_axis_tuser_o, m_axis_tlast_o})
  `PYL_ASSERT(flit_in_hold,
              (flit_valid_i && !flit_ready_o && !restart_i) |=> flit_valid_i || restart_i)
  `PYL_ASSERT(flit_in_stable, (flit_valid_i && !flit_ready_o && !restart_i) |=> $stable(flit_i)
                              || restart_i)
  `PYL_ASSERT(flit_in_slots, take |-> flit.slots != '0)
  `PYL_ASSERT(bypass_exclusive, !(flit_valid_i && bypass_open_i))
  `PYL_ASSERT(keep_slot_prefix, m_axis_tvalid_o |-> keep_prefix)
  `PYL_ASSERT(keep_nonempty, m_axis_tvalid_o && !m_axis_tuser_o[AXIS_ABORT_BIT] |-> out_keep_q[0])
  `PYL_ASSERT(
      abort_beat_form,
      m_axis_tvalid_o && m_axis_tuser_o[AXIS_ABORT_BIT] |-> (out_keep_q == '0) && (out_start_q == '0) && m_axis_tlast_o)
  `PYL_ASSERT(start_on_kept, m_axis_tvalid_o |-> (out_start_q & ~out_keep_q) == '0)
  `PYL_ASSERT(held_in_flit, held_q |-> next_q < {1'b0, count_q})
  `PYL_ASSERT(resync_parse, resync_q |-> remain_q == '0)
  `PYL_ASSERT(busy_while_valid, m_axis_tvalid_o |-> busy_o)
  // A taken flit leaves a beat, a held flit or a done, so the report always clears
  `PYL_ASSERT(busy_after_take, bypass_taken_o |-> busy_o)
  `PYL_ASSERT_KNOWN(tvalid_known, m_axis_tvalid_o)
  `PYL_ASSERT_KNOWN(ready_known, flit_ready_o)
  `PYL_COVER(cover_mismatch, take && mismatch)
  `PYL_COVER(cover_bypass, take && !flit_valid_i)
  `PYL_COVER(cover_load_new, load_new)
  `PYL_COVER(cover_abort, load_abort)

endmodule
