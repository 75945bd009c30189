// =============================================================================
// pyl_tx_packer.sv : Transmit message framer and flit packer
// =============================================================================

module pyl_tx_packer
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Transmit AXI4-Stream
    input  logic [   AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [   AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [AXIS_TX_USER_W-1:0] s_axis_tuser_i,
    input  logic                      s_axis_tlast_i,
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,

    // Coalescing timers of the manager
    input logic [1:0] hold_recent_i,

    // Closed flits
    output logic     flit_valid_o,
    input  logic     flit_ready_i,
    output tx_flit_t flit_o,

    output logic [1:0] hold_wait_o,
    output logic       empty_o,
    output logic       malformed_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Types and helpers
  // ===========================================================================
  localparam int unsigned BUFFERS = 3;
  localparam int unsigned EVENT_W = 3;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned COUNT_W = 3;

  localparam slot_idx_t LAST_SLOT = slot_idx_t'(SLOTS - 1);
  localparam slot_idx_t FULL_COUNT = slot_idx_t'(SLOTS);
  localparam slot_idx_t NONE_FIRST = slot_idx_t'(NO_FIRST);

  typedef logic [1:0] buffer_idx_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [EVENT_W-1:0] event_count_t;

  typedef struct packed {
    buffer_idx_t buffer;
    slot_idx_t   slot;
  } ring_pos_t;

  // Slot position relative to the write or the commit pointer at write time
  typedef struct packed {
    logic    commit;
    offset_t offset;
  } ring_ref_t;

  // Framing result of one beat, applied to the slot ring one cycle later
  typedef struct packed {
    logic [BEAT_SLOTS-1:0]      write;
    logic [BEAT_SLOTS-1:0]      start;
    logic [BEAT_SLOTS-1:0]      trail;
    logic                       trail_new;
    ring_ref_t [BEAT_SLOTS-1:0] place;
    logic [BEAT_SLOTS-1:0][1:0] trail_offset;
    ring_ref_t                  write_end;
    ring_ref_t                  commit_end;
    count_t                     span;
  } beat_plan_t;

  typedef logic [BEAT_SLOTS-1:0][SLOT_W-1:0] beat_slots_t;
  typedef logic [SLOTS-1:0][SLOT_W-1:0] buffer_data_t;
  typedef buffer_data_t [BUFFERS-1:0] ring_data_t;
  typedef logic [BUFFERS-1:0][SLOTS-1:0] ring_flags_t;

  function automatic buffer_idx_t buffer_next(buffer_idx_t buffer);
    return (buffer == buffer_idx_t'(BUFFERS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  function automatic ring_pos_t ring_add(ring_pos_t pos, offset_t offset);
    logic [SLOT_IDX_W:0] sum;
    sum = {1'b0, pos.slot} + {2'b00, offset};
    if (sum >= {1'b0, FULL_COUNT}) begin
      ring_add.buffer = buffer_next(pos.buffer);
      ring_add.slot   = slot_idx_t'(sum - {1'b0, FULL_COUNT});
    end else begin
      ring_add.buffer = pos.buffer;
      ring_add.slot   = slot_idx_t'(sum);
    end
  endfunction

  function automatic slot_idx_t first_start(logic [SLOTS-1:0] starts, slot_idx_t count);
    first_start = NONE_FIRST;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (starts[k] && (slot_idx_t'(k) < count)) first_start = slot_idx_t'(k);
    end
  endfunction

  // Flit as it leaves, unused slots as zeros
  function automatic tx_flit_t flit_view(buffer_data_t data, logic [SLOTS-1:0] starts,
                                         slot_idx_t count);
    flit_view.slots = count;
    flit_view.first = first_start(starts, count);
    for (int k = 0; k < SLOTS; k++) begin
      flit_view.payload[k*SLOT_W+:SLOT_W] = (slot_idx_t'(k) < count) ? data[k] : '0;
    end
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  logic                          run_q;

  // Framing
  slot_idx_t                     remain_q;
  logic                          drop_q;
  event_count_t                  event_count_q;

  // Beat register
  logic                          beat_valid_q;
  beat_plan_t                    beat_plan_q;
  beat_slots_t                   beat_data_q;

  // Slot ring of three flit buffers
  ring_data_t                    ring_q;
  ring_flags_t                   ring_start_q;
  logic         [   BUFFERS-1:0] closed_q;
  slot_idx_t    [   BUFFERS-1:0] count_q;
  buffer_idx_t                   head_q;
  buffer_idx_t                   open_q;
  ring_pos_t                     write_q;
  ring_pos_t                     commit_q;

  // Output register, a copy of the head buffer
  logic                          flit_valid_q;
  slot_idx_t                     flit_slots_q;
  slot_idx_t                     flit_first_q;
  payload_t                      flit_payload_q;

  // ===========================================================================
  // Port beat framing
  // ===========================================================================
  logic         [BEAT_SLOTS-1:0] keep_full;
  logic         [BEAT_SLOTS-1:0] keep_none;
  logic                          keep_good;
  count_t                        keep_count;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      keep_full[s] = &s_axis_tkeep_i[s*SLOT_BYTES+:SLOT_BYTES];
      keep_none[s] = ~|s_axis_tkeep_i[s*SLOT_BYTES+:SLOT_BYTES];
    end

    keep_good  = keep_full[0];
    keep_count = count_t'(keep_full[0]);
    for (int s = 1; s < BEAT_SLOTS; s++) begin
      keep_good  = keep_good & (keep_full[s] | keep_none[s]) & (keep_full[s-1] | ~keep_full[s]);
      keep_count = keep_count + count_t'(keep_full[s]);
    end
  end

  beat_plan_t   plan;
  slot_idx_t    remain_d;
  logic         drop_d;
  event_count_t frame_events;

  // Slot by slot walk of the beat. A slot is written at the position it would
  // take if its message commits, and slots of a message dropped inside the
  // beat are not written at all.
  always_comb begin
    slot_idx_t                     remain;
    logic                          dropping;
    logic                          ends;
    logic                          last;
    logic                          began;
    logic         [BEAT_SLOTS-1:0] message;
    ring_ref_t                     write_ref;
    ring_ref_t                     commit_ref;
    event_count_t                  events;
    logic         [           1:0] trail_count;

    remain     = remain_q;
    dropping   = drop_q;
    ends       = 1'b0;
    last       = 1'b0;
    began      = 1'b0;
    message    = '0;
    write_ref  = '{commit: 1'b0, offset: '0};
    commit_ref = '{commit: 1'b1, offset: '0};
    events     = '0;
    plan       = '0;

    if (!keep_good) begin
      // Bad TKEEP, the beat goes with the message it belongs to. While
      // dropping, a start mark in the beat begins a new malformed message.
      if (remain != '0 || !dropping || (|s_axis_tuser_i)) events = event_count_t'(1);
      if (remain != '0) write_ref = commit_ref;
      remain   = '0;
      dropping = 1'b1;
    end else begin
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (keep_full[s]) begin
          last = (count_t'(s) == keep_count - count_t'(1));
          ends = 1'b0;

          if (s_axis_tuser_i[s]) begin
            // Start mark, ends a message in progress as malformed
            if (remain != '0) begin
              events     = events + event_count_t'(1);
              plan.write = plan.write & ~message;
              message    = '0;
              write_ref  = commit_ref;
            end
            dropping         = 1'b0;
            began            = 1'b1;
            remain           = s_axis_tdata_i[s*SLOT_W+:SLOT_IDX_W];
            plan.write[s]    = 1'b1;
            plan.start[s]    = 1'b1;
            plan.place[s]    = write_ref;
            write_ref.offset = write_ref.offset + offset_t'(1);
            message[s]       = 1'b1;
            ends             = (remain == '0);
          end else if (remain != '0) begin
            plan.write[s]    = 1'b1;
            plan.place[s]    = write_ref;
            write_ref.offset = write_ref.offset + offset_t'(1);
            message[s]       = 1'b1;
            remain           = remain - slot_idx_t'(1);
            ends             = (remain == '0);
          end else if (!dropping) begin
            // Slot that should start a message
            events   = events + event_count_t'(1);
            dropping = 1'b1;
          end

          // Message end and TLAST
          if (ends && last && !s_axis_tlast_i) begin
            events     = events + event_count_t'(1);
            plan.write = plan.write & ~message;
            message    = '0;
            write_ref  = commit_ref;
            dropping   = 1'b1;
            began      = 1'b0;
          end else if (ends) begin
            commit_ref = write_ref;
            message    = '0;
            began      = 1'b0;
          end else if (last && s_axis_tlast_i && remain != '0) begin
            events     = events + event_count_t'(1);
            plan.write = plan.write & ~message;
            message    = '0;
            write_ref  = commit_ref;
            remain     = '0;
            dropping   = 1'b1;
            began      = 1'b0;
          end
        end
      end
    end

    // Trailing message still in progress
    trail_count = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      plan.trail_offset[s] = trail_count;
      trail_count          = trail_count + 2'(message[s]);
    end
    plan.trail      = message;
    plan.trail_new  = began & (|message);
    plan.write_end  = write_ref;
    plan.commit_end = commit_ref;
    plan.span       = keep_good ? keep_count : '0;

    remain_d        = remain;
    drop_d          = dropping;
    frame_events    = events;
  end

  // ===========================================================================
  // Handshake and malformed events
  // ===========================================================================
  logic         beat_go;
  logic         accept;
  event_count_t event_count_d;

  assign s_axis_tready_o = run_q & (event_count_q <= event_count_t'(1)) & (~beat_valid_q | beat_go);
  assign accept = s_axis_tvalid_i & s_axis_tready_o;

  // Several messages can fail in one beat, so events queue and leave one a cycle
  always_comb begin
    event_count_d = event_count_q;
    if (event_count_q != '0) event_count_d = event_count_d - event_count_t'(1);
    if (accept) event_count_d = event_count_d + frame_events;
  end

  assign malformed_o = (event_count_q != '0);

  // ===========================================================================
  // Slot ring placement
  // ===========================================================================
  logic                       overflow;
  ring_pos_t                  write_end;
  ring_pos_t                  commit_end;
  logic      [           1:0] full_closes;
  logic                       open_tail;
  logic                       hold;
  logic                       partial;
  logic                       jump;
  logic      [           2:0] trail_slots;
  ring_pos_t [BEAT_SLOTS-1:0] place;
  logic      [BEAT_SLOTS-1:0] place_write;

  function automatic ring_pos_t resolve(ring_ref_t ref_pos, ring_pos_t write_pos,
                                        ring_pos_t commit_pos);
    return ring_add(ref_pos.commit ? commit_pos : write_pos, ref_pos.offset);
  endfunction

  // The beat may only write into buffers that are not waiting to leave
  assign overflow = ({1'b0, write_q.slot} + {2'b00, beat_plan_q.span}) > {1'b0, FULL_COUNT};
  assign beat_go = beat_valid_q & ~closed_q[write_q.buffer] & (~overflow | ~closed_q[buffer_next(
      write_q.buffer
  )]);

  always_comb begin
    write_end  = write_q;
    commit_end = commit_q;
    if (beat_go) begin
      write_end  = resolve(beat_plan_q.write_end, write_q, commit_q);
      commit_end = resolve(beat_plan_q.commit_end, write_q, commit_q);
    end

    // Buffers completed by the commit pointer
    if (commit_end.buffer == open_q) full_closes = 2'd0;
    else if (commit_end.buffer == buffer_next(open_q)) full_closes = 2'd1;
    else full_closes = 2'd2;

    // Coalescing hold of the open flit
    open_tail = (write_q != ring_pos_t'{buffer: open_q, slot: '0}) & ~ring_start_q[open_q][0];
    hold      = open_tail ? hold_recent_i[1] : hold_recent_i[0];

    // Partial close, moving a message begun in this beat to the next buffer
    partial   = 1'b0;
    jump      = 1'b0;
    if (full_closes == 2'd0 && commit_end.slot != '0 && !hold) begin
      if (write_end == commit_end) begin
        partial = 1'b1;
      end else if (beat_go && beat_plan_q.trail_new && !closed_q[buffer_next(open_q)]) begin
        partial = 1'b1;
        jump    = 1'b1;
      end
    end

    trail_slots = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      trail_slots    = trail_slots + 3'(beat_plan_q.trail[s]);
      place_write[s] = beat_go & beat_plan_q.write[s];
      if (jump && beat_plan_q.trail[s]) begin
        place[s] = '{buffer: buffer_next(open_q), slot: slot_idx_t'(beat_plan_q.trail_offset[s])};
      end else begin
        place[s] = resolve(beat_plan_q.place[s], write_q, commit_q);
      end
    end
  end

  // ===========================================================================
  // Slot ring writes
  // ===========================================================================
  ring_data_t  ring_d;
  ring_flags_t ring_start_d;

  always_comb begin
    logic [BEAT_SLOTS-1:0] hit;
    logic [    SLOT_W-1:0] data;

    ring_d       = ring_q;
    ring_start_d = ring_start_q;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < SLOTS; k++) begin
        data = '0;
        for (int s = 0; s < BEAT_SLOTS; s++) begin
          hit[s] = place_write[s] & (place[s] == ring_pos_t
'{buffer: buffer_idx_t'(b), slot: slot_idx_t'(k)}
          );
          data = data | ({SLOT_W{hit[s]}} & beat_data_q[s]);
        end
        if (|hit) begin
          ring_d[b][k]       = data;
          ring_start_d[b][k] = |(hit & beat_plan_q.start);
        end
      end
    end
  end

  // ===========================================================================
  // Flit closing and hand-off
  // ===========================================================================
  logic                      take;
  logic        [BUFFERS-1:0] closed_d;
  slot_idx_t   [BUFFERS-1:0] count_d;
  buffer_idx_t               head_d;
  buffer_idx_t               open_d;
  ring_pos_t                 write_d;
  ring_pos_t                 commit_d;

  assign take   = flit_valid_q & flit_ready_i;
  assign head_d = take ? buffer_next(head_q) : head_q;

  always_comb begin
    closed_d = closed_q;
    count_d  = count_q;
    open_d   = open_q;
    write_d  = write_end;
    commit_d = commit_end;

    if (take) closed_d[head_q] = 1'b0;

    if (full_closes != 2'd0) begin
      closed_d[open_q] = 1'b1;
      count_d[open_q]  = FULL_COUNT;
      open_d           = buffer_next(open_q);
    end
    if (full_closes == 2'd2) begin
      closed_d[buffer_next(open_q)] = 1'b1;
      count_d[buffer_next(open_q)]  = FULL_COUNT;
      open_d                        = buffer_next(buffer_next(open_q));
    end

    if (partial) begin
      closed_d[open_q] = 1'b1;
      count_d[open_q]  = commit_end.slot;
      open_d           = buffer_next(open_q);
      commit_d         = '{buffer: buffer_next(open_q), slot: '0};
      write_d          = '{buffer: buffer_next(open_q), slot: jump ? slot_idx_t'(trail_slots) : '0};
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  // The output register is loaded from the next state of the ring, so it always
  // equals the head buffer's flit. A mux over the buffers at the port would not
  // fit the output budget of the unit.
  logic     flit_valid_d;
  logic     flit_load;
  tx_flit_t flit_d;

  assign flit_valid_d = closed_d[head_d];
  assign flit_load    = flit_valid_d & (~flit_valid_q | take);
  assign flit_d       = flit_view(ring_d[head_d], ring_start_d[head_d], count_d[head_d]);

  assign flit_valid_o = flit_valid_q;
  assign flit_o       = '{slots: flit_slots_q, first: flit_first_q, payload: flit_payload_q};

  // ===========================================================================
  // Status
  // ===========================================================================
  logic open_partial;

  // A partial flit waiting for its coalescing hold needs no clock. Its hold
  // bit goes out instead, and pyl_link wakes the unit when that hold drops.
  assign open_partial = (commit_q.slot != '0) & (write_q == commit_q);
  assign hold_wait_o = {open_partial & open_tail, open_partial & ~open_tail};

  assign empty_o = ~beat_valid_q & ~(|closed_q) & (commit_q.slot == '0) & (write_q == commit_q);
  assign busy_o = ~run_q | beat_valid_q | (|closed_q) | (event_count_q != '0);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      remain_q      <= '0;
      drop_q        <= 1'b0;
      event_count_q <= '0;
      beat_valid_q  <= 1'b0;
      beat_plan_q   <= '0;
    end else begin
      run_q         <= 1'b1;
      event_count_q <= event_count_d;
      if (accept) begin
        remain_q     <= remain_d;
        drop_q       <= drop_d;
        beat_valid_q <= 1'b1;
        beat_plan_q  <= plan;
      end else if (beat_go) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) beat_data_q <= s_axis_tdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_start_q <= '0;
      closed_q     <= '0;
      count_q      <= '0;
      head_q       <= '0;
      open_q       <= '0;
      write_q      <= '0;
      commit_q     <= '0;
    end else begin
      ring_start_q <= ring_start_d;
      closed_q     <= closed_d;
      count_q      <= count_d;
      head_q       <= head_d;
      open_q       <= open_d;
      write_q      <= write_d;
      commit_q     <= commit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ring_q <= ring_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_slots_q <= '0;
      flit_first_q <= NONE_FIRST;
    end else begin
      flit_valid_q <= flit_valid_d;
      if (flit_load) begin
        flit_slots_q <= flit_d.slots;
        flit_first_q <= flit_d.first;
      end
    end
  end

  // Payload needs no reset, it is qualified by the valid
  always_ff @(posedge clk_i) begin
    if (flit_load) flit_payload_q <= flit_d.payload;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic     [1:0] closed_span;
  logic     [1:0] closed_total;
  logic     [4:0] ahead;
  tx_flit_t       head_flit;

  assign head_flit = flit_view(ring_q[head_q], ring_start_q[head_q], count_q[head_q]);

  always_comb begin
    closed_total = '0;
    for (int b = 0; b < BUFFERS; b++) closed_total = closed_total + 2'(closed_q[b]);
    if (open_q == head_q) closed_span = closed_q[head_q] ? 2'd3 : 2'd0;
    else if (open_q == buffer_next(head_q)) closed_span = 2'd1;
    else closed_span = 2'd2;

    // Uncommitted slots between the commit and write pointers
    if (write_q.buffer == commit_q.buffer) ahead = {1'b0, write_q.slot} - {1'b0, commit_q.slot};
    else ahead = {1'b0, write_q.slot} + {1'b0, FULL_COUNT} - {1'b0, commit_q.slot};
  end

  `PYL_ASSERT_HANDSHAKE(s_axis, s_axis_tvalid_i, s_axis_tready_o, {s_axis_tdata_i, s_axis_tkeep_i,
                                                                   s_axis_tuser_i, s_axis_tlast_i})
  `PYL_ASSERT_HANDSHAKE(flit, flit_valid_o, flit_ready_i, flit_o)
  `PYL_ASSERT(flit_slots_range, flit_valid_o |-> flit_o.slots != '0)
  `PYL_ASSERT(flit_first_range,
              flit_valid_o |-> (flit_o.first < flit_o.slots) || (flit_o.first == NONE_FIRST))
  `PYL_ASSERT(
      pointers_in_ring,
      (head_q != 2'd3) && (open_q != 2'd3) && (write_q.buffer != 2'd3) && (write_q.slot <= LAST_SLOT) && (commit_q.slot <= LAST_SLOT))
  `PYL_ASSERT(commit_in_open, commit_q.buffer == open_q)
  `PYL_ASSERT(write_near_commit, (write_q.buffer == open_q || write_q.buffer == buffer_next(open_q
              )) && ahead <= 5'(SLOTS))
  `PYL_ASSERT(closed_contiguous, closed_total == closed_span)
  `PYL_ASSERT(spec_matches_frame, !beat_valid_q |-> ((write_q != commit_q) == (remain_q != '0)))
  `PYL_ASSERT(frame_state, drop_q |-> (remain_q == '0))
  `PYL_ASSERT(events_bounded, event_count_q <= event_count_t'(5))
  `PYL_ASSERT(output_is_head, flit_valid_o == closed_q[head_q])
  `PYL_ASSERT(output_matches_head, flit_valid_o |-> flit_o == head_flit)
  `PYL_ASSERT(busy_while_valid, flit_valid_o |-> busy_o)
  `PYL_ASSERT(empty_when_idle, empty_o |-> !flit_valid_o && !beat_valid_q)
  `PYL_ASSERT_KNOWN(tready_known, s_axis_tready_o)
  `PYL_ASSERT_KNOWN(flit_valid_known, flit_valid_o)
  `PYL_COVER(cover_jump, jump)
  `PYL_COVER(cover_two_full, full_closes == 2'd2)
  `PYL_COVER(cover_tail_hold, partial && open_tail)

endmodule
