// =============================================================================
// pyl_fv_retry.sv : Proof harness of the retry controller
// =============================================================================

module pyl_fv_retry
  import pyl_pkg::*;
(
    input logic                   clk_i,
    input logic                   link_up_i,
    input logic                   restart_i,
    input logic                   retrain_replay_i,
    input logic                   tx_hold_i,
    input logic                   flit_valid_i,
    input slot_idx_t              slots_i,
    input slot_idx_t              first_i,
    input logic                   ctrl_req_i,
    input logic                   init_req_i,
    input logic      [PMSG_W-1:0] init_pmsg_i,
    input logic                   ack_valid_i,
    input seq_t                   ack_seq_i,
    input logic                   nak_valid_i,
    input seq_t                   nak_seq_i,
    input logic                   credit_valid_i,
    input credit_t                credit_count_i,
    input logic                   replay_timeout_i,
    input logic                   beat_ready_i,
    input logic                   choose_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned COUNT_W = WIN_IDX_W + 2;
  localparam int unsigned START_W = WIN_IDX_W + 3;

  // Starts allowed ahead of a NAKed flit beyond the older unacknowledged ones:
  // one begun in the NAK cycle and one for a replay timeout already taken
  localparam int unsigned NAK_SLACK = 2;

  // Type and sequence, the low bits of a header
  localparam int unsigned KEEP_W = $bits(flit_type_e) + SEQ_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [START_W-1:0] start_count_t;
  typedef logic [WIN_IDX_W-1:0] entry_t;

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
  tx_flit_t flit;
  logic     flit_ready;
  logic     beat_valid;
  tx_beat_t beat;
  logic     retrain_req;
  logic     empty;
  logic     unused_outputs;
  logic     replay_timer_run;
  logic     replay_timer_restart;
  logic     credit_stall;
  logic     credit_update;
  logic     replay;
  logic     ack_bad;
  logic     busy;

  // Payload is left zero, the properties do not depend on it
  always_comb begin
    flit       = '0;
    flit.slots = slots_i;
    flit.first = first_i;
  end

  pyl_retry u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .link_up_i             (link_up_i),
      .restart_i             (restart_i),
      .retrain_replay_i      (retrain_replay_i),
      .tx_hold_i             (tx_hold_i),
      .flit_valid_i          (flit_valid_i),
      .flit_ready_o          (flit_ready),
      .flit_i                (flit),
      .ctrl_req_i            (ctrl_req_i),
      .init_req_i            (init_req_i),
      .init_pmsg_i           (init_pmsg_i),
      .ack_valid_i           (ack_valid_i),
      .ack_seq_i             (ack_seq_i),
      .nak_valid_i           (nak_valid_i),
      .nak_seq_i             (nak_seq_i),
      .credit_valid_i        (credit_valid_i),
      .credit_count_i        (credit_count_i),
      .replay_timeout_i      (replay_timeout_i),
      .beat_valid_o          (beat_valid),
      .beat_ready_i          (beat_ready_i),
      .beat_o                (beat),
      .replay_timer_run_o    (replay_timer_run),
      .replay_timer_restart_o(replay_timer_restart),
      .credit_stall_o        (credit_stall),
      .credit_update_o       (credit_update),
      .retrain_req_o         (retrain_req),
      .empty_o               (empty),
      .replay_o              (replay),
      .ack_bad_o             (ack_bad),
      .busy_o                (busy)
  );

  assign unused_outputs = ^{replay_timer_run, replay_timer_restart, credit_stall, credit_update,
                            replay, ack_bad, busy};

  // ===========================================================================
  // Unit state
  // ===========================================================================

  // Every name inside the unit is taken here, for the invariants below
  seq_t                                 unit_oldest;
  seq_t                                 unit_next;
  logic    [   WIN_IDX_W:0]             unit_outstanding;
  credit_t                              unit_sent;
  credit_t                              unit_used;
  logic    [    WINDOW-1:0]             unit_request;
  logic                                 unit_timeout;
  logic                                 unit_active;
  logic    [BEAT_IDX_W-1:0]             unit_beat;
  logic                                 unit_pick_valid;
  entry_t                               unit_pick_entry;
  logic    [    WINDOW-1:0][KEEP_W-1:0] unit_ram_hdr;

  assign unit_oldest      = u_dut.oldest_q;
  assign unit_next        = u_dut.next_q;
  assign unit_outstanding = u_dut.outstanding_q;
  assign unit_sent        = u_dut.credit_sent_q;
  assign unit_used        = u_dut.credit_used_q;
  assign unit_request     = u_dut.pending_q | u_dut.sweep_q;
  assign unit_timeout     = u_dut.timeout_q;
  assign unit_active      = u_dut.active_q;
  assign unit_beat        = u_dut.beat_idx_q;
  assign unit_pick_valid  = u_dut.pick_valid;
  assign unit_pick_entry  = u_dut.pick_entry;
  assign unit_ram_hdr     = u_dut.u_replay_ram.hdr_q;

  // ===========================================================================
  // Flits seen on the beat port
  // ===========================================================================

  // The proof RAM sets the top data bit, which a built beat never has
  hdr_t hdr;
  logic offer_q;
  logic beat_first;
  logic flit_start;
  logic from_ram;
  logic vis_new;
  logic vis_retx;
  logic vis_counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= beat_valid & ~beat_ready_i;
    end
  end

  assign hdr         = hdr_t'(beat.data[$bits(hdr_t)-1:0]);
  assign from_ram    = beat.data[BEAT_W-1];
  assign beat_first  = beat_valid & ~offer_q;
  assign flit_start  = beat_first & beat.sof;
  assign vis_new     = flit_start & ~from_ram & (hdr.ftype == FLIT_PAYLOAD);
  assign vis_retx    = flit_start & from_ram;
  assign vis_counted = flit_start & (from_ram | (hdr.ftype != FLIT_INIT));

  // ===========================================================================
  // Reference window and credit
  // ===========================================================================

  // A flit counts as sent from the cycle its first beat shows, which is when
  // the unit has counted it too
  seq_t    next_q;
  seq_t    oldest_q;
  count_t  out_q;
  credit_t sent_q;
  credit_t returned_q;
  credit_t returned_last_q;
  seq_t    oldest_last_q;
  count_t  unacked_last_q;
  count_t  unacked;
  seq_t    ack_delta;
  logic    retire;
  credit_t sent_now;
  logic    credit_accept;
  logic    credit_fwd;
  logic    credit_back;
  seq_t    nak_delta;
  logic    nak_live;

  assign unacked = out_q + count_t'(vis_new);
  assign ack_delta = ack_seq_i - oldest_q;
  assign retire = ack_valid_i & (ack_delta < seq_t'(unacked));
  assign sent_now = sent_q + credit_t'(vis_new);
  // A returned count is taken only when it moves forward, up to the flits sent
  assign credit_fwd    = credit_t'(credit_count_i - returned_q) <= credit_t'(sent_now - returned_q);
  assign credit_back   = credit_t'(returned_q - credit_count_i) <= credit_t'(CREDITS_INIT);
  assign credit_accept = credit_valid_i & credit_fwd;
  assign nak_delta = nak_seq_i - oldest_q;
  assign nak_live      = nak_valid_i & (nak_delta < seq_t'(unacked))
                       & ~(retire & (nak_delta <= ack_delta));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      oldest_q        <= '0;
      out_q           <= '0;
      sent_q          <= '0;
      returned_q      <= '0;
      returned_last_q <= '0;
      oldest_last_q   <= '0;
      unacked_last_q  <= '0;
    end else begin
      returned_last_q <= returned_q;
      oldest_last_q   <= oldest_q;
      unacked_last_q  <= unacked;
      if (restart_i) begin
        next_q     <= '0;
        oldest_q   <= '0;
        out_q      <= '0;
        sent_q     <= '0;
        returned_q <= '0;
      end else begin
        next_q <= next_q + seq_t'(vis_new);
        sent_q <= sent_now;
        if (retire) begin
          oldest_q <= ack_seq_i + 1'b1;
          out_q    <= unacked - count_t'(ack_delta) - 1'b1;
        end else begin
          out_q <= unacked;
        end
        if (credit_accept) begin
          returned_q <= credit_count_i;
        end
      end
    end
  end

  // ===========================================================================
  // Watched NAK
  // ===========================================================================
  logic         watch_q;
  seq_t         watch_seq_q;
  start_count_t ahead_q;
  start_count_t starts_q;
  logic         watch_start;
  logic         watch_done;

  assign watch_start = choose_i & nak_live & ~watch_q & ~restart_i;
  assign watch_done  = (vis_retx && (hdr.seq == watch_seq_q))
                     || (retire && (seq_t'(watch_seq_q - oldest_q) <= ack_delta))
                     || retrain_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q     <= 1'b0;
      watch_seq_q <= '0;
      ahead_q     <= '0;
      starts_q    <= '0;
    end else begin
      if (watch_start) begin
        watch_q <= 1'b1;
        watch_seq_q <= nak_seq_i;
        ahead_q     <= retire ? start_count_t'(seq_t'(nak_seq_i - ack_seq_i - 1'b1))
                              : start_count_t'(nak_delta);
        starts_q <= '0;
      end else if (watch_q) begin
        if (watch_done) begin
          watch_q <= 1'b0;
        end
        if (vis_counted && (starts_q != '1)) begin
          starts_q <= starts_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  logic      flit_wait_q;
  slot_idx_t slots_q;
  slot_idx_t first_q;
  logic      restart_q;
  logic      retrain_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_wait_q      <= 1'b0;
      restart_q        <= 1'b0;
      retrain_replay_q <= 1'b0;
    end else begin
      flit_wait_q      <= flit_valid_i & ~flit_ready & ~restart_i;
      restart_q        <= restart_i;
      retrain_replay_q <= retrain_replay_i;
    end
  end

  always_ff @(posedge clk_i) begin
    slots_q <= slots_i;
    first_q <= first_i;
  end

  always_comb begin
    if (rst_ni) begin
      // Packer holds its flit until taken
      assume (!flit_wait_q || (flit_valid_i && (slots_i == slots_q) && (first_i == first_q)));

`ifndef PYL_FV_ANY_CREDIT
      // A correct peer's count only moves forward
      assume (!credit_valid_i || credit_fwd);
`else
      // Any count that is not ahead of the flits on the port, backward ones included
      assume (!credit_valid_i || credit_fwd || credit_back);
`endif

      // Restart and retrain replay are pulses
      assume (!(restart_i && restart_q));
      assume (!(retrain_replay_i && retrain_replay_q));

      // Nothing else asks for a retransmission while a NAK is watched
      assume (!watch_q || !(nak_valid_i || replay_timeout_i || retrain_replay_i || restart_i));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Unit entries by age from the oldest, and the work owed ahead of the watched flit
  entry_t                    oldest_entry;
  entry_t                    watch_entry;
  entry_t                    watch_age;
  logic         [WINDOW-1:0] live;
  logic         [WINDOW-1:0] ram_wrong;
  start_count_t              older_requests;
  logic                      pick_stale;
  logic                      watch_sent;
  start_count_t              watch_owed;

  assign oldest_entry = unit_oldest[WIN_IDX_W-1:0];
  assign watch_entry  = watch_seq_q[WIN_IDX_W-1:0];
  assign watch_age    = watch_entry - oldest_entry;

  always_comb begin
    older_requests = '0;
    for (int entry = 0; entry < WINDOW; entry++) begin
      entry_t age;
      age = entry_t'(entry) - oldest_entry;
      live[entry] = {1'b0, age} < unit_outstanding;
      ram_wrong[entry] = live[entry]
                       && (unit_ram_hdr[entry] != {seq_t'(unit_oldest + age), FLIT_PAYLOAD});
      if (unit_request[entry] && (age < watch_age)) begin
        older_requests = older_requests + 1'b1;
      end
    end
  end

  // A pick made before the NAK landed can still send a younger flit once
  assign pick_stale = !unit_active && !unit_timeout && unit_pick_valid
                    && unit_request[unit_pick_entry]
                    && (entry_t'(unit_pick_entry - oldest_entry) > watch_age);

  assign watch_sent = vis_retx && (hdr.seq == watch_seq_q);
  assign watch_owed = older_requests + start_count_t'(unit_timeout && (watch_age != '0))
                    + start_count_t'(vis_counted && !watch_sent) + start_count_t'(pick_stale);

  always_comb begin
    if (rst_ni) begin
      // Window, sequence and credit against the reference
      ai_outstanding : assert (count_t'(unit_outstanding) == unacked);
      ai_window : assert (unit_outstanding <= (WIN_IDX_W + 1)'(WINDOW));
      ai_next : assert (unit_next == next_q + seq_t'(vis_new));
      ai_next_follows : assert (unit_next == unit_oldest + seq_t'(unit_outstanding));
      ai_sent : assert (unit_sent == sent_now);
      ai_used : assert (unit_used == credit_t'(sent_now - returned_q));
      ai_credit : assert (unit_used <= credit_t'(CREDITS_INIT));

      // Requests, timeout and replay RAM only for unacknowledged flits
      ai_request_live : assert ((unit_request & ~live) == '0);
      ai_timeout_live : assert (!unit_timeout || (unit_outstanding != '0));
      ai_ram : assert (ram_wrong == '0);
      ai_beat : assert (!unit_active || (unit_beat != '0));

      // The watched flit stays requested until sent, and the work ahead of it is paid for
      ai_watch_live :
      assert (!watch_q || ((seq_t'(watch_seq_q - unit_oldest) < seq_t'(unit_outstanding))
                           && (unit_request[watch_entry] || retrain_req || watch_sent)));
      ai_watch_ahead : assert (!watch_q || (ahead_q < start_count_t'(WINDOW)));
      ai_watch_owed :
      assert (!watch_q || ((START_W + 1)'(starts_q) + (START_W + 1)'(watch_owed)
                           <= (START_W + 1)'(ahead_q) + (START_W + 1)'(NAK_SLACK)));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Window and credit
      ap_window : assert (unacked <= count_t'(WINDOW));
      ap_credit :
      assert (!vis_new || (credit_t'(sent_q - returned_last_q) < credit_t'(CREDITS_INIT)));

      // New flits numbered in order
      ap_seq : assert (!vis_new || (hdr.seq == next_q));

      // Retired only by an ACK, retransmitted only while unacknowledged
      ap_retire : assert (u_dut.oldest_q == oldest_q);
      ap_empty : assert (empty == (unacked == '0));
      ap_retx_live :
      assert (!vis_retx || ((hdr.ftype == FLIT_PAYLOAD)
                             && (seq_t'(hdr.seq - oldest_last_q) < seq_t'(unacked_last_q))));

      // A NAKed flit goes again within the bound
      ap_nak_progress : assert (!watch_q || (starts_q <= ahead_q + start_count_t'(NAK_SLACK)));

      // Reached cases
      cp_nak_behind : cover (watch_q && vis_retx && (hdr.seq == watch_seq_q) && (ahead_q != '0));
      cp_window_full : cover (unacked == count_t'(WINDOW));
      cp_wrap_full : cover (vis_new && (unacked == count_t'(WINDOW)) && (hdr.seq < oldest_q));
      cp_last_credit :
      cover (vis_new && (credit_t'(sent_q - returned_last_q) == credit_t'(CREDITS_INIT - 1)));
    end
  end

endmodule
