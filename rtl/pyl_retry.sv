// =============================================================================
// pyl_retry.sv : Replay buffer and retry controller
// =============================================================================

module pyl_retry
  import pyl_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_up_i,
    input  logic                  restart_i,
    input  logic                  retrain_replay_i,
    input  logic                  tx_hold_i,
    input  logic                  flit_valid_i,
    output logic                  flit_ready_o,
    input  tx_flit_t              flit_i,
    input  logic                  ctrl_req_i,
    input  logic                  init_req_i,
    input  logic     [PMSG_W-1:0] init_pmsg_i,
    input  logic                  ack_valid_i,
    input  seq_t                  ack_seq_i,
    input  logic                  nak_valid_i,
    input  seq_t                  nak_seq_i,
    input  logic                  credit_valid_i,
    input  credit_t               credit_count_i,
    input  logic                  replay_timeout_i,
    output logic                  beat_valid_o,
    input  logic                  beat_ready_i,
    output tx_beat_t              beat_o,
    output logic                  replay_timer_run_o,
    output logic                  replay_timer_restart_o,
    output logic                  credit_stall_o,
    output logic                  credit_update_o,
    output logic                  retrain_req_o,
    output logic                  empty_o,
    output logic                  replay_o,
    output logic                  ack_bad_o,
    output logic                  busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned RAM_DEPTH = WINDOW * BEATS;
  localparam int unsigned RAM_ADDR_W = WIN_IDX_W + BEAT_IDX_W;
  localparam int unsigned PAD_W = FLIT_W - HDR_W - PAYLOAD_W;
  localparam int unsigned LAST_BEAT = BEATS - 1;
  localparam int unsigned TAIL_BASE = LAST_BEAT * BEAT_W;
  localparam int unsigned TAIL_W = HDR_W + PAYLOAD_W - TAIL_BASE;

  typedef logic [WIN_IDX_W-1:0] entry_t;
  typedef logic [WINDOW-1:0] entry_mask_t;
  typedef logic [WIN_IDX_W:0] entry_count_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [REPLAY_CNT_W-1:0] replay_cnt_t;
  typedef logic [WINDOW-1:0][REPLAY_CNT_W-1:0] replay_cnts_t;
  typedef logic [FLIT_W-1:0] flit_image_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [TAIL_W-1:0] tail_t;

  typedef enum logic [1:0] {
    KIND_NEW  = 2'd0,
    KIND_RETX = 2'd1,
    KIND_CTRL = 2'd2,
    KIND_INIT = 2'd3
  } kind_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Window and sequence
  seq_t         oldest_q;
  seq_t         oldest_d;
  seq_t         next_q;
  seq_t         next_d;
  entry_count_t outstanding_q;
  entry_count_t outstanding_d;
  entry_t       oldest_entry;
  entry_t       next_entry;

  // Credit
  credit_t      credit_sent_q;
  credit_t      credit_sent_d;
  credit_t      credit_used_q;
  credit_t      credit_used_d;
  credit_t      credit_used_new;
  logic         credit_reject;
  logic         credit_take;
  logic         window_full;
  logic         credit_empty;

  // Received ACK and NAK
  seq_t         ack_delta;
  logic         ack_retire;
  logic         ack_stale;
  logic         ack_reject;
  entry_count_t retire_count;
  seq_t         nak_delta;
  logic         nak_live;
  entry_t       entry_age       [WINDOW];
  entry_mask_t  retire_mask;
  entry_mask_t  live_mask;

  // Retransmission requests
  entry_mask_t  pending_q;
  entry_mask_t  pending_d;
  entry_mask_t  sweep_q;
  entry_mask_t  sweep_d;
  entry_mask_t  request;
  replay_cnts_t replay_cnt_q;
  replay_cnts_t replay_cnt_d;
  logic         timeout_q;
  logic         timeout_d;
  logic         retrain_req_q;
  logic         retrain_req_d;
  logic         pick_valid;
  entry_t       pick_entry;

  // Flit selection
  logic         load;
  logic         boundary_free;
  logic         boundary;
  logic         replay_settle_q;
  logic         pick_live;
  entry_t       retx_entry;
  logic         retx_sweep;
  logic         retx_spent;
  logic         retx_wait;
  logic         retx_due;
  logic         new_ready;
  logic         ctrl_ready;
  logic         init_ready;
  logic         start_init;
  logic         retx_take;
  logic         start_retx;
  logic         retx_escalate;
  logic         start_new;
  logic         start_ctrl;
  logic         start;
  kind_e        start_kind;
  logic         oldest_taken;
  logic         init_pend_q;
  logic         init_pend_d;
  logic         init_pend_up_q;

  // Beat stream
  logic         active_q;
  logic         active_d;
  kind_e        kind_q;
  kind_e        kind_d;
  beat_idx_t    beat_idx_q;
  beat_idx_t    beat_idx_d;
  entry_t       entry_q;
  entry_t       entry_d;
  kind_e        cur_kind;
  beat_idx_t    cur_beat;
  entry_t       cur_entry;
  logic         beat_load;
  hdr_t         new_hdr;
  hdr_t         side_hdr;
  flit_image_t  flit_image;
  beat_data_t   beat_data;
  logic         tail_load;
  tail_t        tail_q;
  logic         flit_ready_q;
  logic         out_valid_q;
  logic         out_valid_d;
  logic         out_ram_q;
  logic         out_ram_d;
  logic         out_sof_q;
  logic         out_sof_d;
  logic         out_eof_q;
  logic         out_eof_d;
  beat_data_t   out_data_q;
  beat_data_t   out_data_d;

  // Replay RAM
  logic         ram_ce;
  logic         ram_we;
  ram_addr_t    ram_addr;
  beat_data_t   ram_rdata;

  // Events
  logic         replay_q;
  logic         ack_bad_q;
  logic         credit_update_q;
  logic         timer_restart_q;
  logic         timer_restart_d;
  logic         timeout_in;
  logic         credit_stall_q;
  logic         credit_stall_d;

  assign oldest_entry = oldest_q[WIN_IDX_W-1:0];
  assign next_entry = next_q[WIN_IDX_W-1:0];
  assign window_full = outstanding_q[WIN_IDX_W];
  assign credit_empty = credit_used_q >= credit_t'(CREDITS_INIT);

  // ===========================================================================
  // Received ACK, NAK and credit
  // ===========================================================================

  // ACK against the window
  assign ack_delta = ack_seq_i - oldest_q;
  assign ack_retire = ack_valid_i && (ack_delta < seq_t'(outstanding_q));
  assign ack_stale = ack_valid_i && (ack_delta == '1);
  assign ack_reject = ack_valid_i && !ack_retire && !ack_stale;
  assign retire_count = entry_count_t'(ack_delta[WIN_IDX_W-1:0]) + 1'b1;

  // A NAK from the same header applies after its ACK
  assign nak_delta = nak_seq_i - oldest_q;
  assign nak_live  = nak_valid_i && (nak_delta < seq_t'(outstanding_q))
                  && !(ack_retire && (nak_delta <= ack_delta));

  // Entry masks relative to the oldest
  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      entry_age[entry]   = entry_t'(entry) - oldest_entry;
      retire_mask[entry] = ack_retire && (entry_age[entry] <= ack_delta[WIN_IDX_W-1:0]);
      live_mask[entry]   = {1'b0, entry_age[entry]} < outstanding_q;
    end
  end

  // Credit count, a running total of returns
  assign credit_used_new = credit_sent_q - credit_count_i;
  // A returned count never moves backwards, so a count that takes credit away is bad
  assign credit_reject   = credit_valid_i && (credit_used_new > credit_used_q);
  assign credit_take     = credit_valid_i && !credit_reject;
  assign credit_stall_d  = link_up_i && !restart_i && flit_valid_i && credit_empty;

  // ===========================================================================
  // Flit selection
  // ===========================================================================
  assign request         = pending_q | sweep_q;
  assign load            = !out_valid_q || beat_ready_i;
  assign boundary_free   = load && !active_q && !tx_hold_i && !restart_i;
  // The picker chooses from the requests of the cycle before, so it sees the retrain sweep two
  // cycles after the pulse. Until then only an init flit, which it does not choose, may start.
  assign boundary        = boundary_free && !retrain_replay_i && !replay_settle_q;
  assign pick_live       = pick_valid && request[pick_entry];

  // Retransmission source, the timeout always names the oldest
  assign retx_entry      = timeout_q ? oldest_entry : pick_entry;
  assign retx_sweep      = !timeout_q && sweep_q[pick_entry];
  assign retx_spent      = !retx_sweep && (replay_cnt_q[retx_entry] == replay_cnt_t'(MAX_REPLAYS));

  // New flits wait for every retransmission, including one still being picked
  assign retx_wait       = link_up_i && (timeout_q || (|request));
  assign retx_due        = link_up_i && (timeout_q || pick_live);
  assign new_ready       = link_up_i && flit_valid_i && !window_full && !credit_empty;
  assign ctrl_ready      = link_up_i && ctrl_req_i;
  // Each request pulse waits for an init flit started in or after its cycle. A request of the
  // link down is void once the link is up, unless a request comes with it.
  assign init_ready      = init_req_i || (init_pend_q && (init_pend_up_q || !link_up_i));

  // Priority: init, retransmission, new payload, control
  assign start_init      = boundary_free && init_ready;
  assign retx_take       = boundary && !init_ready && retx_due;
  assign start_retx      = retx_take && !retx_spent;
  assign retx_escalate   = retx_take && retx_spent;
  assign start_new       = boundary && !init_ready && !retx_wait && new_ready;
  assign start_ctrl      = boundary && !init_ready && !retx_wait && !new_ready && ctrl_ready;
  assign start           = start_init || start_retx || start_new || start_ctrl;
  assign oldest_taken    = retx_take && (retx_entry == oldest_entry);

  always_comb begin
    if (start_init) begin
      start_kind = KIND_INIT;
    end else if (start_retx) begin
      start_kind = KIND_RETX;
    end else if (start_new) begin
      start_kind = KIND_NEW;
    end else begin
      start_kind = KIND_CTRL;
    end
  end

  // One init flit serves every request up to its start
  assign init_pend_d = init_ready && !start_init;

  // ===========================================================================
  // Beat generation
  // ===========================================================================
  assign cur_kind = active_q ? kind_q : start_kind;
  assign cur_beat = active_q ? beat_idx_q : '0;
  assign cur_entry = active_q ? entry_q : (start_new ? next_entry : retx_entry);
  assign beat_load = load && (active_q || start);

  // Headers, the encoder fills the link-control fields
  always_comb begin
    new_hdr        = '0;
    new_hdr.ftype  = FLIT_PAYLOAD;
    new_hdr.seq    = next_q;
    new_hdr.first  = flit_i.first;
    new_hdr.slots  = flit_i.slots;

    side_hdr       = '0;
    side_hdr.first = slot_idx_t'(NO_FIRST);
    if (start_init) begin
      side_hdr.ftype = FLIT_INIT;
      side_hdr.pmsg  = init_pmsg_i;
    end else begin
      side_hdr.ftype = FLIT_CONTROL;
      side_hdr.seq   = next_q - 1'b1;
    end
  end

  assign flit_image = {{PAD_W{1'b0}}, flit_i.payload, new_hdr};

  // The last beat of a new flit comes from a copy taken with beat 2, because
  // the packer's flit is released before the last beat is loaded
  always_comb begin
    beat_data = flit_image[cur_beat*BEAT_W+:BEAT_W];
    if (cur_beat == beat_idx_t'(LAST_BEAT)) begin
      beat_data = BEAT_W'(tail_q);
    end
    if (cur_kind != KIND_NEW) begin
      beat_data = '0;
      if (cur_beat == '0) begin
        beat_data[HDR_W-1:0] = side_hdr;
      end
    end
  end

  // Flit progress
  always_comb begin
    active_d   = active_q;
    kind_d     = kind_q;
    beat_idx_d = beat_idx_q;
    entry_d    = entry_q;
    if (beat_load) begin
      active_d   = cur_beat != beat_idx_t'(LAST_BEAT);
      kind_d     = cur_kind;
      beat_idx_d = cur_beat + 1'b1;
      entry_d    = cur_entry;
    end
  end

  // Output register, a retransmitted beat comes straight from the RAM
  always_comb begin
    out_valid_d = out_valid_q;
    out_ram_d   = out_ram_q;
    out_sof_d   = out_sof_q;
    out_eof_d   = out_eof_q;
    out_data_d  = out_data_q;
    if (load) begin
      out_valid_d = beat_load;
    end
    if (beat_load) begin
      out_ram_d = cur_kind == KIND_RETX;
      out_sof_d = cur_beat == '0;
      out_eof_d = cur_beat == beat_idx_t'(LAST_BEAT);
      if (cur_kind != KIND_RETX) begin
        out_data_d = beat_data;
      end
    end
  end

  // The packer's flit is released from a register, a cycle after beat 2 is loaded
  assign tail_load = beat_load && active_q && (kind_q == KIND_NEW)
                  && (beat_idx_q == beat_idx_t'(LAST_BEAT - 1));

  // ===========================================================================
  // Replay RAM, written through as new flits are sent
  // ===========================================================================
  assign ram_ce = beat_load && ((cur_kind == KIND_NEW) || (cur_kind == KIND_RETX));
  assign ram_we = cur_kind == KIND_NEW;
  assign ram_addr = {cur_entry, cur_beat};

  pyl_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W)
  ) u_replay_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(beat_data),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Retransmission requests
  // ===========================================================================
  pyl_retry_pick u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .base_i   (oldest_entry),
      .valid_o  (pick_valid),
      .entry_o  (pick_entry)
  );

  // A NAK in the cycle its flit starts again asks for one more copy
  always_comb begin
    pending_d = pending_q & ~retire_mask;
    sweep_d   = sweep_q & ~retire_mask;
    if (retx_take && !timeout_q) begin
      pending_d[pick_entry] = 1'b0;
      sweep_d[pick_entry]   = 1'b0;
    end
    if (retrain_replay_i) begin
      pending_d = '0;
      sweep_d   = live_mask & ~retire_mask;
    end
    if (nak_live) begin
      pending_d[nak_seq_i[WIN_IDX_W-1:0]] = 1'b1;
    end
    if (restart_i) begin
      pending_d = '0;
      sweep_d   = '0;
    end
  end

  // Replay counts, the retrain sweep does not count
  always_comb begin
    replay_cnt_d = replay_cnt_q;
    if (start_retx && !retx_sweep) begin
      replay_cnt_d[retx_entry] = replay_cnt_q[retx_entry] + 1'b1;
    end
    if (start_new) begin
      replay_cnt_d[next_entry] = '0;
    end
    if (retrain_replay_i || restart_i) begin
      replay_cnt_d = '0;
    end
  end

  // The timer restart leaves a cycle after its cause, so an expiry in that
  // cycle was counted without the restart and is dropped
  assign timer_restart_d = ack_retire || (start_retx && (retx_entry == oldest_entry))
                        || (start_new && (outstanding_q == '0));
  assign timeout_in = replay_timeout_i && !timer_restart_q;

  // A timeout is void once the oldest changes or is sent again
  assign timeout_d = (timeout_q || (timeout_in && (outstanding_q != '0)))
                  && !ack_retire && !oldest_taken && !retrain_replay_i && !restart_i;

  assign retrain_req_d = (retrain_req_q || retx_escalate) && !retrain_replay_i && !restart_i;

  // ===========================================================================
  // Window, sequence and credit
  // ===========================================================================
  always_comb begin
    oldest_d      = oldest_q;
    next_d        = next_q + seq_t'(start_new);
    outstanding_d = outstanding_q + entry_count_t'(start_new);
    credit_sent_d = credit_sent_q + credit_t'(start_new);
    credit_used_d = credit_used_q + credit_t'(start_new);
    if (ack_retire) begin
      oldest_d      = ack_seq_i + 1'b1;
      outstanding_d = outstanding_q - retire_count + entry_count_t'(start_new);
    end
    if (credit_take) begin
      credit_used_d = credit_used_new + credit_t'(start_new);
    end
    if (restart_i) begin
      oldest_d      = '0;
      next_d        = '0;
      outstanding_d = '0;
      credit_sent_d = '0;
      credit_used_d = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q        <= '0;
      next_q          <= '0;
      outstanding_q   <= '0;
      credit_sent_q   <= '0;
      credit_used_q   <= '0;
      pending_q       <= '0;
      sweep_q         <= '0;
      replay_cnt_q    <= '0;
      timeout_q       <= 1'b0;
      retrain_req_q   <= 1'b0;
      init_pend_q     <= 1'b0;
      init_pend_up_q  <= 1'b0;
      replay_settle_q <= 1'b0;
      active_q        <= 1'b0;
      kind_q          <= KIND_CTRL;
      beat_idx_q      <= '0;
      entry_q         <= '0;
      out_valid_q     <= 1'b0;
      out_ram_q       <= 1'b0;
      out_sof_q       <= 1'b0;
      out_eof_q       <= 1'b0;
      replay_q        <= 1'b0;
      ack_bad_q       <= 1'b0;
      credit_update_q <= 1'b0;
      timer_restart_q <= 1'b0;
      credit_stall_q  <= 1'b0;
      flit_ready_q    <= 1'b0;
    end else begin
      oldest_q      <= oldest_d;
      next_q        <= next_d;
      outstanding_q <= outstanding_d;
      credit_sent_q <= credit_sent_d;
      credit_used_q <= credit_used_d;
      pending_q     <= pending_d;
      sweep_q       <= sweep_d;
      replay_cnt_q  <= replay_cnt_d;
      timeout_q     <= timeout_d;
      retrain_req_q <= retrain_req_d;
      init_pend_q   <= init_pend_d;
      if (init_req_i) init_pend_up_q <= link_up_i;
      replay_settle_q <= retrain_replay_i;
      active_q        <= active_d;
      kind_q          <= kind_d;
      beat_idx_q      <= beat_idx_d;
      entry_q         <= entry_d;
      out_valid_q     <= out_valid_d;
      out_ram_q       <= out_ram_d;
      out_sof_q       <= out_sof_d;
      out_eof_q       <= out_eof_d;
      replay_q        <= start_retx;
      ack_bad_q       <= !restart_i && (ack_reject || credit_reject);
      credit_update_q <= !restart_i && credit_take && (credit_used_new < credit_used_q);
      timer_restart_q <= timer_restart_d;
      credit_stall_q  <= credit_stall_d;
      flit_ready_q    <= tail_load;
    end
  end

  // Beat data needs no reset, it is qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    out_data_q <= out_data_d;
  end

  // Tail of a new flit, read only by its last beat
  always_ff @(posedge clk_i) begin
    if (tail_load) tail_q <= flit_image[TAIL_BASE+:TAIL_W];
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign beat_valid_o = out_valid_q;
  assign beat_o.sof = out_sof_q;
  assign beat_o.eof = out_eof_q;
  assign beat_o.data = out_ram_q ? ram_rdata : out_data_q;

  assign flit_ready_o = flit_ready_q;
  assign replay_timer_run_o = outstanding_q != '0;
  assign replay_timer_restart_o = timer_restart_q;
  assign credit_stall_o = credit_stall_q;
  assign credit_update_o = credit_update_q;
  assign retrain_req_o = retrain_req_q;
  assign empty_o = outstanding_q == '0;
  assign replay_o = replay_q;
  assign ack_bad_o = ack_bad_q;

  // Clocked while a beat, a request, a timer or an event is in flight
  assign busy_o = out_valid_q || active_q || timeout_q || (|request) || pick_valid
               || init_pend_q || replay_settle_q || replay_q || ack_bad_q || credit_update_q
               || timer_restart_q || credit_stall_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_beat, beat_valid_o, beat_ready_i, beat_o)
  `PYL_ASSERT_HANDSHAKE(a_flit, flit_valid_i, flit_ready_o, flit_i)
  `PYL_ASSERT_KNOWN(a_outputs_known, {beat_valid_o, flit_ready_o, replay_timer_run_o,
                                      replay_timer_restart_o, credit_stall_o, credit_update_o,
                                      retrain_req_o, empty_o, replay_o, ack_bad_o, busy_o})
  `PYL_ASSERT(a_sideband_known, beat_valid_o |-> !$isunknown({beat_o.sof, beat_o.eof}))

  // Window and credit bounds
  `PYL_ASSERT(a_window_bound, outstanding_q <= entry_count_t'(WINDOW))
  `PYL_ASSERT(a_credit_bound, credit_used_q <= credit_t'(CREDITS_INIT))
  `PYL_ASSERT(a_new_has_room, start_new |-> !window_full && !credit_empty && link_up_i)
  `PYL_ASSERT(a_next_follows, next_q == oldest_q + seq_t'(outstanding_q))

  // Flit framing
  `PYL_ASSERT(a_one_start, $onehot0({start_init, start_retx, start_new, start_ctrl}))
  `PYL_ASSERT(a_no_start_held,
              (tx_hold_i || !link_up_i) |-> !(start_retx || start_new || start_ctrl))
  `PYL_ASSERT(a_sof_first, beat_valid_o && beat_o.sof |-> !beat_o.eof)
  `PYL_ASSERT(a_flit_ready_new, flit_ready_o |-> flit_valid_i)
  `PYL_ASSERT(a_flit_ready_pulse, flit_ready_o |=> !flit_ready_o)
  `PYL_ASSERT(a_retx_live, start_retx && !timeout_q |-> request[pick_entry])

  // Requests only for unacknowledged flits
  `PYL_ASSERT(a_pending_live, (pending_q | sweep_q) == ((pending_q | sweep_q) & live_mask))
  `PYL_ASSERT(a_replay_bound,
              start_retx && !retx_sweep |-> replay_cnt_q[retx_entry] < replay_cnt_t'(MAX_REPLAYS))
  `PYL_ASSERT(a_retrain_held, retrain_req_o && !retrain_replay_i && !restart_i |=> retrain_req_o)

  // Init requests: each is served by an init flit started in or after its cycle, one for all
  `PYL_ASSERT(a_init_kept, init_ready && !start_init |=> init_pend_q)
  `PYL_ASSERT(a_init_once, start_init |=> !init_pend_q)

  // Retrain pass: nothing the picker chooses starts before it has seen the sweep, and the first
  // payload flit is the oldest unacknowledged one
  `PYL_ASSERT(a_replay_settle,
              retrain_replay_i || replay_settle_q |-> !(start_retx || start_new || start_ctrl))
`ifndef SYNTHESIS
  logic replay_first_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_first_q <= 1'b0;
    end else begin
      replay_first_q <= (replay_first_q || retrain_replay_i) && !start_retx && !start_new
                     && !restart_i;
    end
  end
  `PYL_ASSERT(a_replay_first_oldest, replay_first_q && start_retx |-> retx_entry == oldest_entry)
  `PYL_ASSERT(a_replay_first_swept, replay_first_q && start_new |-> outstanding_q == '0)
`endif

  `PYL_COVER(c_window_full, window_full && flit_valid_i)
  `PYL_COVER(c_seq_wrap, start_new && (next_q == '1))
  `PYL_COVER(c_escalate, retx_escalate)
  `PYL_COVER(c_sweep, start_retx && retx_sweep)
  `PYL_COVER(c_ack_nak_same, ack_retire && nak_live)

endmodule
