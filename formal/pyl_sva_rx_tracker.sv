// =============================================================================
// pyl_sva_rx_tracker.sv : Bound hand-off and ACK checker of the tracker
// =============================================================================

`include "pyl_assert.svh"

module pyl_sva_rx_tracker
  import pyl_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = WIN_IDX_W + 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      link_up_i,
    input logic                      restart_i,
    input logic                      flit_valid_i,
    input logic                      flit_good_i,
    input rx_flit_t                  flit_i,
    input logic                      up_valid_i,
    input logic                      up_ready_i,
    input seq_t                      up_seq_i,
    input logic                      up_done_i,
    input seq_t                      ack_seq_i,
    input credit_t                   credit_i,
    input logic                      ram_we_i,
    input logic     [RAM_ADDR_W-1:0] ram_waddr_i,
    input logic                      write_active_i,
    input logic                      ram_re_i,
    input logic     [RAM_ADDR_W-1:0] ram_raddr_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ROW_IDX_W = RAM_ADDR_W - WIN_IDX_W;
  localparam int unsigned COUNT_W = WIN_IDX_W + 2;
  localparam seq_t SEQ_HALF = seq_t'(SEQ_MOD / 2);

  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  logic                   up_take;
  logic                   arrive;
  seq_t                   ack_step;
  logic                   ack_gap;
  logic                   write_first;
  win_idx_t               write_index;
  row_idx_t               write_row;
  win_idx_t               read_index;
  win_idx_t               free_index;

  logic                   restart_q;
  seq_t                   hand_q;
  seq_t                   done_q;
  count_t                 owed_q;
  seq_t                   ack_q;
  logic     [SEQ_MOD-1:0] got_q;
  logic     [SEQ_MOD-1:0] handed_q;
  logic     [ WINDOW-1:0] busy_q;
  logic                   wrote_q;
  win_idx_t               wrote_index_q;
  row_idx_t               wrote_row_q;

  assign up_take = up_valid_i & up_ready_i & ~restart_i;
  assign arrive      = flit_valid_i & flit_good_i & link_up_i & ~restart_i
                     & (flit_i.hdr.ftype == FLIT_PAYLOAD);
  assign ack_step = ack_seq_i - ack_q;
  assign write_index = ram_waddr_i[ROW_IDX_W+:WIN_IDX_W];
  assign write_row = ram_waddr_i[ROW_IDX_W-1:0];
  assign write_first = ram_we_i & (write_row == '0);
  assign read_index = ram_raddr_i[ROW_IDX_W+:WIN_IDX_W];
  assign free_index = done_q[WIN_IDX_W-1:0];

  logic unused_read_row;
  assign unused_read_row = ^ram_raddr_i[ROW_IDX_W-1:0];

  // ACK stepped over a flit never received
  always_comb begin
    ack_gap = 1'b0;
    for (int step = 1; step <= WINDOW; step++) begin
      if (!restart_q && (seq_t'(step) <= ack_step) && !got_q[seq_t'(ack_q+seq_t'(step))]) begin
        ack_gap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q     <= 1'b0;
      hand_q        <= '0;
      done_q        <= '0;
      owed_q        <= '0;
      ack_q         <= seq_t'(SEQ_MOD - 1);
      got_q         <= '0;
      handed_q      <= '0;
      busy_q        <= '0;
      wrote_q       <= 1'b0;
      wrote_index_q <= '0;
      wrote_row_q   <= '0;
    end else begin
      restart_q     <= restart_i;
      ack_q         <= ack_seq_i;
      wrote_q       <= ram_we_i & ~restart_i;
      wrote_index_q <= write_index;
      wrote_row_q   <= write_row;

      if (restart_i) begin
        hand_q   <= '0;
        done_q   <= '0;
        owed_q   <= '0;
        got_q    <= '0;
        handed_q <= '0;
        busy_q   <= '0;
      end else begin
        hand_q <= hand_q + seq_t'(up_take);
        done_q <= done_q + seq_t'(up_done_i);
        owed_q <= owed_q + count_t'(up_take) - count_t'(up_done_i);

        // Forget a number half a space behind the ACK, ready for its next use
        for (int step = 1; step <= WINDOW; step++) begin
          if (!restart_q && (seq_t'(step) <= ack_step)) begin
            got_q[seq_t'(ack_q + seq_t'(step) + SEQ_HALF)]    <= 1'b0;
            handed_q[seq_t'(ack_q + seq_t'(step) + SEQ_HALF)] <= 1'b0;
          end
        end
        if (arrive) begin
          got_q[flit_i.hdr.seq] <= 1'b1;
        end
        if (up_take) begin
          handed_q[up_seq_i] <= 1'b1;
        end

        // Entries between their first write and the unpacker's done
        if (up_done_i) begin
          busy_q[free_index] <= 1'b0;
        end
        if (write_first) begin
          busy_q[write_index] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Contract of the decoder and unpacker
  // ===========================================================================
  // The unit clock stops between verdicts that store nothing, so the gap is
  // checked as no verdict and no flit change while rows are still written
  `PYL_ASSUME(as_flit_stable, write_active_i |-> $stable(flit_i))
  `PYL_ASSUME(as_verdict_gap, flit_valid_i |-> !write_active_i)
  `PYL_ASSUME(as_restart_pulse, restart_i |=> !restart_i)
  `PYL_ASSUME(as_done_owed, up_done_i |-> (owed_q != '0))

  // ===========================================================================
  // Properties
  // ===========================================================================
  `PYL_ASSERT(ap_up_order, up_take |-> (up_seq_i == hand_q))
  `PYL_ASSERT(ap_up_received,
              up_take |-> (got_q[up_seq_i] || (arrive && (flit_i.hdr.seq == up_seq_i))))
  `PYL_ASSERT(ap_up_once, up_take |-> !handed_q[up_seq_i])
  `PYL_ASSERT(ap_ack_forward, !restart_q |-> (ack_step <= seq_t'(WINDOW)))
  `PYL_ASSERT(ap_ack_received, !ack_gap)
  `PYL_ASSERT(ap_credit_done, credit_i == done_q[CREDIT_W-1:0])
  `PYL_ASSERT(ap_credit_bound, credit_t'(hand_q[CREDIT_W-1:0] - credit_i) <= credit_t'(WINDOW))
  `PYL_ASSERT(ap_write_free, write_first |-> !busy_q[write_index])
  `PYL_ASSERT(
      ap_write_rows,
      (ram_we_i && !write_first) |-> (wrote_q && (write_index == wrote_index_q) && (write_row == row_idx_t'(wrote_row_q + 1'b1))))
  `PYL_ASSERT(ap_read_held, ram_re_i |-> busy_q[read_index])

  // Reached cases
  `PYL_COVER(cp_hand_buffered, up_take && (up_seq_i != flit_i.hdr.seq))
  `PYL_COVER(cp_ack_run, !restart_q && (ack_step > seq_t'(1)))
  `PYL_COVER(cp_all_owed, owed_q == count_t'(WINDOW))
  `PYL_COVER(cp_wrap_full, (owed_q == count_t'(WINDOW)) && (seq_t'(hand_q - 1'b1) < done_q))

endmodule

// Checker in every tracker, the flit on the hand-off port named by its stored sequence. The
// unpacker takes a bypassed flit from the verdict in its verdict cycle, so it counts there.
bind pyl_rx_tracker pyl_sva_rx_tracker #(
    .RAM_ADDR_W(RAM_ADDR_W)
) u_sva_rx_tracker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .link_up_i     (link_up_i),
    .restart_i     (restart_i),
    .flit_valid_i  (flit_valid_i),
    .flit_good_i   (flit_good_i),
    .flit_i        (flit_i),
    .up_valid_i    (up_valid_o | (payload & (flit_i.hdr.seq == base_q) & bypass_open_q)),
    .up_ready_i    (up_ready_i),
    .up_seq_i      (stage_valid_q ? read_entry.seq : flit_i.hdr.seq),
    .up_done_i     (up_done_i),
    .ack_seq_i     (ack_seq_o),
    .credit_i      (credit_o),
    .ram_we_i      (ram_we),
    .ram_waddr_i   (ram_waddr),
    .write_active_i(write_active_q),
    .ram_re_i      (ram_re),
    .ram_raddr_i   (ram_raddr)
);
