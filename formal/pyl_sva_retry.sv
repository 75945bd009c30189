// =============================================================================
// pyl_sva_retry.sv : Bound window, credit and progress checker of retry
// =============================================================================

`include "pyl_assert.svh"

module pyl_sva_retry
  import pyl_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     restart_i,
    input logic     retrain_replay_i,
    input logic     ack_valid_i,
    input seq_t     ack_seq_i,
    input logic     nak_valid_i,
    input seq_t     nak_seq_i,
    input logic     credit_valid_i,
    input credit_t  credit_count_i,
    input logic     replay_timeout_i,
    input logic     beat_valid_i,
    input logic     beat_ready_i,
    input tx_beat_t beat_i,
    input logic     from_ram_i,
    input seq_t     oldest_i,
    input logic     retrain_req_i,
    input logic     empty_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned COUNT_W = WIN_IDX_W + 2;
  localparam int unsigned START_W = WIN_IDX_W + 3;
  localparam int unsigned NAK_SLACK = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [START_W-1:0] start_count_t;

  // ===========================================================================
  // Flits seen on the beat port
  // ===========================================================================
  hdr_t hdr;
  logic offer_q;
  logic flit_start;
  logic vis_new;
  logic vis_retx;
  logic vis_counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= beat_valid_i & ~beat_ready_i;
    end
  end

  assign hdr = hdr_t'(beat_i.data[$bits(hdr_t)-1:0]);

  logic unused_fields;
  assign unused_fields = ^{beat_i.eof, hdr.slots, hdr.first, hdr.pmsg, hdr.credit, hdr.nak, hdr.ack};
  assign flit_start = beat_valid_i & ~offer_q & beat_i.sof;
  assign vis_new = flit_start & ~from_ram_i & (hdr.ftype == FLIT_PAYLOAD);
  assign vis_retx = flit_start & from_ram_i;
  assign vis_counted = flit_start & (from_ram_i | (hdr.ftype != FLIT_INIT));

  // ===========================================================================
  // Reference window and credit
  // ===========================================================================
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
  credit_t used_new;
  logic    credit_accept;
  seq_t    nak_delta;
  logic    nak_live;
  logic    credit_back;
  logic    peer_sane_q;

  assign unacked = out_q + count_t'(vis_new);
  assign ack_delta = ack_seq_i - oldest_q;
  assign retire = ack_valid_i & (ack_delta < seq_t'(unacked));
  assign sent_now = sent_q + credit_t'(vis_new);
  assign used_new = sent_now - credit_count_i;
  assign credit_accept = credit_valid_i & (used_new <= credit_t'(CREDITS_INIT));
  assign nak_delta = nak_seq_i - oldest_q;
  assign nak_live      = nak_valid_i & (nak_delta < seq_t'(unacked))
                       & ~(retire & (nak_delta <= ack_delta));

  // An accepted count that moves back voids the credit check until restart
  assign credit_back   = credit_accept & (credit_t'(credit_count_i - returned_q)
                                          > credit_t'(sent_now - returned_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_sane_q <= 1'b1;
    end else if (restart_i) begin
      peer_sane_q <= 1'b1;
    end else if (credit_back) begin
      peer_sane_q <= 1'b0;
    end
  end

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
  // Watched NAK, dropped if another request arrives before its replay
  // ===========================================================================
  logic         watch_q;
  seq_t         watch_seq_q;
  start_count_t ahead_q;
  start_count_t starts_q;
  logic         watch_done;
  logic         watch_void;

  assign watch_done = (vis_retx && (hdr.seq == watch_seq_q))
                    || (retire && (seq_t'(watch_seq_q - oldest_q) <= ack_delta)) || retrain_req_i;
  assign watch_void = nak_valid_i || replay_timeout_i || retrain_replay_i || restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q     <= 1'b0;
      watch_seq_q <= '0;
      ahead_q     <= '0;
      starts_q    <= '0;
    end else if (!watch_q) begin
      if (nak_live && !restart_i) begin
        watch_q <= 1'b1;
        watch_seq_q <= nak_seq_i;
        ahead_q     <= retire ? start_count_t'(seq_t'(nak_seq_i - ack_seq_i - 1'b1))
                              : start_count_t'(nak_delta);
        starts_q <= '0;
      end
    end else begin
      if (watch_done || watch_void) begin
        watch_q <= 1'b0;
      end
      if (vis_counted && (starts_q != '1)) begin
        starts_q <= starts_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Contract of the peer
  // ===========================================================================
  `PYL_ASSUME(as_restart_pulse, restart_i |=> !restart_i)
  `PYL_ASSUME(as_retrain_pulse, retrain_replay_i |=> !retrain_replay_i)

  // ===========================================================================
  // Properties
  // ===========================================================================
  `PYL_ASSERT(ap_window, unacked <= count_t'(WINDOW))
  `PYL_ASSERT(
      ap_credit,
      (vis_new && peer_sane_q) |-> (credit_t'(sent_q - returned_last_q) < credit_t'(CREDITS_INIT)))
  `PYL_ASSERT(ap_seq, vis_new |-> (hdr.seq == next_q))
  `PYL_ASSERT(ap_retire, oldest_i == oldest_q)
  `PYL_ASSERT(ap_empty, empty_i == (unacked == '0))
  `PYL_ASSERT(
      ap_retx_live,
      vis_retx |-> ((hdr.ftype == FLIT_PAYLOAD) && (seq_t'(hdr.seq - oldest_last_q) < seq_t'(unacked_last_q))))
  `PYL_ASSERT(ap_nak_progress, watch_q |-> (starts_q <= ahead_q + start_count_t'(NAK_SLACK)))

  // Reached cases
  `PYL_COVER(cp_nak_behind, watch_q && vis_retx && (hdr.seq == watch_seq_q) && (ahead_q != '0))
  `PYL_COVER(cp_window_full, unacked == count_t'(WINDOW))
  `PYL_COVER(cp_wrap_full, vis_new && (unacked == count_t'(WINDOW)) && (hdr.seq < oldest_q))
  `PYL_COVER(cp_last_credit,
             vis_new && (credit_t'(sent_q - returned_last_q) == credit_t'(CREDITS_INIT - 1)))

endmodule

// Checker in every retry controller, replayed beats told apart by the output select
bind pyl_retry pyl_sva_retry u_sva_retry (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .restart_i       (restart_i),
    .retrain_replay_i(retrain_replay_i),
    .ack_valid_i     (ack_valid_i),
    .ack_seq_i       (ack_seq_i),
    .nak_valid_i     (nak_valid_i),
    .nak_seq_i       (nak_seq_i),
    .credit_valid_i  (credit_valid_i),
    .credit_count_i  (credit_count_i),
    .replay_timeout_i(replay_timeout_i),
    .beat_valid_i    (beat_valid_o),
    .beat_ready_i    (beat_ready_i),
    .beat_i          (beat_o),
    .from_ram_i      (out_ram_q),
    .oldest_i        (oldest_q),
    .retrain_req_i   (retrain_req_o),
    .empty_i         (empty_o)
);
