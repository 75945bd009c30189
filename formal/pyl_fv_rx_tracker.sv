// =============================================================================
// pyl_fv_rx_tracker.sv : Proof harness of the receive tracker
// =============================================================================

module pyl_fv_rx_tracker
  import pyl_pkg::*;
(
    input logic            clk_i,
    input logic            link_up_i,
    input logic            restart_i,
    input logic            flit_valid_i,
    input logic            flit_good_i,
    input logic      [1:0] ftype_i,
    input seq_t            seq_i,
    input slot_idx_t       slots_i,
    input slot_idx_t       first_i,
    input logic            last_seq_valid_i,
    input seq_t            last_seq_i,
    input logic            nak_sent_i,
    input seq_t            nak_sent_seq_i,
    input logic            nak_timeout_i,
    input logic            up_ready_i,
    input logic            up_done_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ROWS = 4;
  localparam int unsigned ROW_IDX_W = 2;
  localparam int unsigned ROW_W = BEAT_W;
  localparam int unsigned RAM_DEPTH = WINDOW * ROWS;
  localparam int unsigned RAM_ADDR_W = WIN_IDX_W + ROW_IDX_W;
  localparam int unsigned GAP = 4;
  localparam int unsigned GAP_W = 2;
  localparam int unsigned COUNT_W = WIN_IDX_W + 2;
  localparam seq_t SEQ_HALF = seq_t'(SEQ_MOD / 2);

  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WIN_IDX_W:0] win_count_t;

  // ===========================================================================
  // Reset and the watched sequence number
  // ===========================================================================
  logic rst_nq = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  assign rst_ni = rst_nq;

  // Unreset and never written, so the solver picks it once
  seq_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  // ===========================================================================
  // Flit with its sequence number as payload tag
  // ===========================================================================

  // The tag sits at the low end of every RAM row, so each row read back names its flit
  rx_flit_t flit;

  always_comb begin
    flit           = '0;
    flit.hdr.ftype = flit_type_e'(ftype_i);
    flit.hdr.seq   = seq_i;
    flit.hdr.slots = slots_i;
    flit.hdr.first = first_i;
    for (int row = 0; row < ROWS; row++) begin
      flit.payload[row*ROW_W+:SEQ_W] = seq_i;
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  seq_t     ack_seq;
  logic     nak_valid;
  seq_t     nak_seq;
  credit_t  credit;
  logic     up_valid;
  up_flit_t up_flit;
  logic     unused_outputs;
  logic     nak_timer_run;
  logic     nak_timer_restart;
  logic     dup;
  logic     lc_update;
  logic     bypass_open;
  seq_t     bypass_seq;
  logic     bypass_take;
  logic     taken_q;
  logic     empty;
  logic     dup_event;
  logic     proto_drop;
  logic     busy;

  pyl_rx_tracker u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .link_up_i          (link_up_i),
      .restart_i          (restart_i),
      .flit_valid_i       (flit_valid_i),
      .flit_good_i        (flit_good_i),
      .flit_i             (flit),
      .last_seq_valid_i   (last_seq_valid_i),
      .last_seq_i         (last_seq_i),
      .nak_sent_i         (nak_sent_i),
      .nak_sent_seq_i     (nak_sent_seq_i),
      .nak_timeout_i      (nak_timeout_i),
      .nak_timer_run_o    (nak_timer_run),
      .nak_timer_restart_o(nak_timer_restart),
      .ack_seq_o          (ack_seq),
      .nak_valid_o        (nak_valid),
      .nak_seq_o          (nak_seq),
      .credit_o           (credit),
      .dup_o              (dup),
      .lc_update_o        (lc_update),
      .up_valid_o         (up_valid),
      .up_ready_i         (up_ready_i),
      .up_flit_o          (up_flit),
      .bypass_open_o      (bypass_open),
      .bypass_seq_o       (bypass_seq),
      .bypass_taken_i     (taken_q),
      .up_done_i          (up_done_i),
      .empty_o            (empty),
      .dup_event_o        (dup_event),
      .proto_drop_o       (proto_drop),
      .busy_o             (busy)
  );

  assign unused_outputs = ^{nak_timer_run, nak_timer_restart, nak_valid, nak_seq, dup, lc_update,
                            empty, dup_event, proto_drop, busy};

  // ===========================================================================
  // Unit state
  // ===========================================================================

  // Every name inside the unit is taken here, for the RAM ports and the invariants
  logic                      unit_ram_we;
  logic     [RAM_ADDR_W-1:0] unit_ram_waddr;
  logic                      unit_ram_re;
  logic     [RAM_ADDR_W-1:0] unit_ram_raddr;
  seq_t                      unit_base;
  logic     [    WINDOW-1:0] unit_rcvd;
  logic     [    WINDOW-1:0] unit_held;
  logic                      unit_run_valid;
  logic     [   WIN_IDX_W:0] unit_run_len;
  logic                      unit_store;
  win_idx_t                  unit_store_offset;
  win_idx_t                  unit_store_index;
  logic                      unit_bypass;
  logic                      unit_write_active;
  row_idx_t                  unit_write_row;
  win_idx_t                  unit_write_index;
  seq_t                      unit_fetch;
  seq_t                      unit_free;
  logic                      unit_read_active;
  row_idx_t                  unit_read_row;
  win_idx_t                  unit_read_index;
  logic                      unit_capture;
  row_idx_t                  unit_capture_row;
  logic                      unit_stage_valid;
  seq_t     [      ROWS-2:0] unit_stage_tag;
  seq_t                      unit_ram_out;
  seq_t     [ RAM_DEPTH-1:0] unit_ram_tag;

  assign unit_ram_we       = u_dut.ram_we;
  assign unit_ram_waddr    = u_dut.ram_waddr;
  assign unit_ram_re       = u_dut.ram_re;
  assign unit_ram_raddr    = u_dut.ram_raddr;
  assign unit_base         = u_dut.base_q;
  assign unit_rcvd         = u_dut.rcvd_q;
  assign unit_held         = u_dut.held_q;
  assign unit_run_valid    = u_dut.run_valid_q;
  assign unit_run_len      = u_dut.run_len_q;
  assign unit_store        = u_dut.store_q;
  assign unit_store_offset = u_dut.store_offset_q;
  assign unit_store_index  = u_dut.store_index_q;
  assign unit_bypass       = taken_q;
  assign unit_write_active = u_dut.write_active_q;
  assign unit_write_row    = u_dut.write_row_q;
  assign unit_write_index  = u_dut.write_index_q;
  assign unit_fetch        = u_dut.fetch_q;
  assign unit_free         = u_dut.free_q;
  assign unit_read_active  = u_dut.read_active_q;
  assign unit_read_row     = u_dut.read_row_q;
  assign unit_read_index   = u_dut.read_index_q;
  assign unit_capture      = u_dut.capture_q;
  assign unit_capture_row  = u_dut.capture_row_q;
  assign unit_stage_valid  = u_dut.stage_valid_q;
  assign unit_ram_out      = u_dut.ram_rdata[SEQ_W-1:0];

  always_comb begin
    for (int row = 0; row < ROWS - 1; row++) begin
      unit_stage_tag[row] = u_dut.stage_q[row][SEQ_W-1:0];
    end
    for (int addr = 0; addr < RAM_DEPTH; addr++) begin
      unit_ram_tag[addr] = u_dut.u_ram.tag_q[addr];
    end
  end

  // ===========================================================================
  // Harness state
  // ===========================================================================
  logic                   up_take;
  seq_t                   up_tag;
  logic                   arrive;
  logic                   got;
  seq_t                   ack_step;
  seq_t                   watch_offset;
  logic                   watch_passed;
  logic                   wrap_passed;
  logic                   write_first;
  win_idx_t               write_index;
  row_idx_t               write_row;
  win_idx_t               read_index;
  win_idx_t               free_index;

  logic      [ GAP_W-1:0] gap_q;
  logic                   restart_q;
  logic      [       1:0] ftype_q;
  seq_t                   seq_q;
  slot_idx_t              slots_q;
  slot_idx_t              first_q;
  seq_t                   hand_q;
  seq_t                   done_q;
  count_t                 owed_q;
  seq_t                   ack_q;
  logic                   got_q;
  logic                   handed_q;
  logic      [WINDOW-1:0] busy_q;
  logic                   wrote_q;
  win_idx_t               wrote_index_q;
  row_idx_t               wrote_row_q;

  // The unpacker takes the next in-order flit from the verdict while the bypass is open
  assign arrive = flit_valid_i & flit_good_i & link_up_i & ~restart_i & (ftype_i == FLIT_PAYLOAD);
  assign bypass_take = arrive & bypass_open & (seq_i == bypass_seq) & up_ready_i;
  assign up_take = (up_valid & up_ready_i & ~restart_i) | bypass_take;
  assign up_tag = bypass_take ? seq_i : up_flit.payload[SEQ_W-1:0];

  // A bypassed flit is handed over in its verdict cycle
  assign got = got_q | (arrive & (seq_i == watch_q));

  // ACK movement against the watched number and its wrap partner
  assign ack_step = ack_seq - ack_q;
  assign watch_offset = watch_q - ack_q;
  assign watch_passed = ~restart_q & (watch_offset != '0) & (watch_offset <= ack_step);
  assign wrap_passed  = ~restart_q & (seq_t'(watch_offset + SEQ_HALF) != '0)
                      & (seq_t'(watch_offset + SEQ_HALF) <= ack_step);

  // RAM ports of the unit
  assign write_index = unit_ram_waddr[ROW_IDX_W+:WIN_IDX_W];
  assign write_row = unit_ram_waddr[ROW_IDX_W-1:0];
  assign write_first = unit_ram_we & (write_row == '0);
  assign read_index = unit_ram_raddr[ROW_IDX_W+:WIN_IDX_W];
  assign free_index = done_q[WIN_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q         <= GAP_W'(GAP - 1);
      restart_q     <= 1'b0;
      taken_q       <= 1'b0;
      hand_q        <= '0;
      done_q        <= '0;
      owed_q        <= '0;
      ack_q         <= seq_t'(SEQ_MOD - 1);
      got_q         <= 1'b0;
      handed_q      <= 1'b0;
      busy_q        <= '0;
      wrote_q       <= 1'b0;
      wrote_index_q <= '0;
      wrote_row_q   <= '0;
    end else begin
      if (flit_valid_i) begin
        gap_q <= '0;
      end else if (gap_q != GAP_W'(GAP - 1)) begin
        gap_q <= gap_q + 1'b1;
      end
      restart_q     <= restart_i;
      taken_q       <= bypass_take;
      ack_q         <= ack_seq;
      wrote_q       <= unit_ram_we & ~restart_i;
      wrote_index_q <= write_index;
      wrote_row_q   <= write_row;

      if (restart_i) begin
        hand_q   <= '0;
        done_q   <= '0;
        owed_q   <= '0;
        got_q    <= 1'b0;
        handed_q <= 1'b0;
        busy_q   <= '0;
      end else begin
        hand_q <= hand_q + seq_t'(up_take);
        done_q <= done_q + seq_t'(up_done_i);
        owed_q <= owed_q + count_t'(up_take) - count_t'(up_done_i);

        // Watched number received, handed over, forgotten half a space later
        if (wrap_passed) begin
          got_q    <= 1'b0;
          handed_q <= 1'b0;
        end
        if (arrive && (seq_i == watch_q)) begin
          got_q <= 1'b1;
        end
        if (up_take && (up_tag == watch_q)) begin
          handed_q <= 1'b1;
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

  // Flit fields as last seen, for the stability assumption
  always_ff @(posedge clk_i) begin
    ftype_q <= ftype_i;
    seq_q   <= seq_i;
    slots_q <= slots_i;
    first_q <= first_i;
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Decoder holds the flit between verdicts, verdicts at least four cycles apart
      assume (flit_valid_i || ({ftype_i, seq_i, slots_i, first_i}
                               == {ftype_q, seq_q, slots_q, first_q}));
      assume (!flit_valid_i || (gap_q == GAP_W'(GAP - 1)));

      // Restart is a pulse, done only for a flit handed over
      assume (!(restart_i && restart_q));
      assume (!up_done_i || (owed_q != '0));
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Sequence numbers acknowledged since restart, up to half the space
  seq_t acked_q;
  seq_t acked_now;

  always_comb begin
    acked_now = acked_q;
    if (!restart_q) begin
      acked_now = (seq_t'(SEQ_HALF - acked_q) <= ack_step) ? SEQ_HALF : seq_t'(acked_q + ack_step);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else if (restart_i) begin
      acked_q <= '0;
    end else begin
      acked_q <= acked_now;
    end
  end

  // Entries owed to the unpacker sit behind the base, received ones ahead of it
  seq_t                       behind;
  win_count_t                 first_gap;
  seq_t       [   WINDOW-1:0] entry_seq;
  logic       [   WINDOW-1:0] held_expect;
  logic       [   WINDOW-1:0] room;
  logic       [RAM_DEPTH-1:0] tag_wrong;
  logic       [     ROWS-2:0] stage_wrong;
  seq_t                       watch_ahead;

  assign behind = unit_base - unit_free;
  assign watch_ahead = watch_q - unit_base;

  // Offsets ahead of the base that no owed entry blocks, and the first not received
  always_comb begin
    first_gap = win_count_t'(WINDOW);
    for (int offset = WINDOW - 1; offset >= 0; offset--) begin
      room[offset] = seq_t'(offset) < seq_t'(seq_t'(WINDOW) - behind);
      if (!unit_rcvd[offset]) begin
        first_gap = win_count_t'(offset);
      end
    end
  end

  // Each entry holds the one number from the oldest owed onwards that maps to it
  always_comb begin
    for (int index = 0; index < WINDOW; index++) begin
      entry_seq[index] = unit_free
                       + seq_t'(win_idx_t'(win_idx_t'(index) - unit_free[WIN_IDX_W-1:0]));
      held_expect[index] = (seq_t'(entry_seq[index] - unit_free) < behind)
                         || unit_rcvd[win_idx_t'(entry_seq[index] - unit_base)];
    end
  end

  // Rows of held entries carry their tag, except those still to be written
  always_comb begin
    for (int addr = 0; addr < RAM_DEPTH; addr++) begin
      win_idx_t index;
      row_idx_t row;
      index = win_idx_t'(addr / ROWS);
      row = row_idx_t'(addr % ROWS);
      tag_wrong[addr] = (unit_held[index] || (unit_store && (unit_store_index == index)))
                      && !(unit_write_active && (unit_write_index == index)
                           && (row >= unit_write_row))
                      && (unit_ram_tag[addr] != entry_seq[index]);
    end
    for (int row = 0; row < ROWS - 1; row++) begin
      stage_wrong[row] = (unit_stage_valid
                          || (unit_read_active && ((row + 2) <= int'(unit_read_row))))
                       && (unit_stage_tag[row] != seq_t'(unit_fetch - 1'b1));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Window and hand-off counts
      ai_ack_base : assert (unit_base == seq_t'(ack_seq + 1'b1));
      ai_behind : assert ((behind <= seq_t'(WINDOW)) && (behind <= acked_now));
      ai_fetch : assert (seq_t'(unit_base - unit_fetch) <= behind);
      ai_hand :
      assert (hand_q == seq_t'(unit_fetch + seq_t'(unit_bypass)
                               - seq_t'(unit_read_active || unit_stage_valid)));
      ai_hand_free : assert (!(unit_read_active || unit_stage_valid) || (unit_fetch != unit_free));
      ai_owed : assert (owed_q == count_t'(seq_t'(hand_q - unit_free)));
      ai_done : assert (done_q == unit_free);
      ai_credit : assert (credit == unit_free[CREDIT_W-1:0]);

      // Buffer entries and the harness's view of them
      ai_held : assert (unit_held == held_expect);
      ai_room : assert ((unit_rcvd & ~room) == '0);
      ai_busy :
      assert (busy_q == (unit_held | (unit_store ? (WINDOW'(1) << unit_store_index) : '0)));

      // ACK steps only after a store and over the received run
      ai_run : assert (!unit_run_valid || (unit_run_len == first_gap));
      ai_quiet :
      assert ((gap_q != GAP_W'(GAP - 1)) || !(unit_store || unit_rcvd[0] || unit_write_active));
      ai_run_gap : assert ((gap_q != GAP_W'(GAP - 2)) || unit_run_valid);
      ai_first_gap : assert (!unit_rcvd[0] || (gap_q != '0));

      // Registered verdict and its row writes
      ai_store :
      assert (!unit_store || ((gap_q == '0) && unit_write_active
                              && (unit_write_row == row_idx_t'(1))
                              && (unit_write_index == unit_store_index)
                              && (unit_store_index
                                  == win_idx_t'(unit_base + seq_t'(unit_store_offset)))
                              && room[unit_store_offset] && !unit_rcvd[unit_store_offset]));
      ai_write :
      assert (!unit_write_active || ((unit_write_row != '0)
                                     && (gap_q == GAP_W'(unit_write_row - 1'b1))
                                     && wrote_q && (wrote_index_q == unit_write_index)
                                     && (wrote_row_q == row_idx_t'(unit_write_row - 1'b1))));
      ai_bypass :
      assert (!unit_bypass || (!unit_read_active && !unit_stage_valid && (unit_fetch == unit_base)
                               && unit_store && (unit_store_offset == '0)));

      // Buffer reads and the staged rows
      ai_read :
      assert (!unit_read_active || ((unit_read_row != '0) && !unit_stage_valid
                                    && (unit_read_index == win_idx_t'(unit_fetch - 1'b1))
                                    && unit_capture
                                    && (unit_capture_row == row_idx_t'(unit_read_row - 1'b1))
                                    && (unit_ram_out == seq_t'(unit_fetch - 1'b1))
                                    && !(unit_write_active && (unit_write_index == unit_read_index)
                                         && (unit_read_row >= unit_write_row))));
      ai_capture : assert (!unit_capture || unit_read_active);
      ai_stage : assert (!unit_stage_valid || (unit_ram_out == hand_q));
      ai_stage_rows : assert (stage_wrong == '0);
      ai_tags : assert (tag_wrong == '0);

      // The watched number is known as received while the ACK is within half a space of it
      ai_acked : assert (acked_q <= SEQ_HALF);
      ai_acked_start :
      assert (restart_q || (acked_q == SEQ_HALF) || (seq_t'(ack_q + 1'b1) == acked_q));
      ai_got_acked : assert (!(seq_t'(ack_seq - watch_q) < acked_now) || got_q);
      ai_got_rcvd :
      assert (!((watch_ahead < seq_t'(WINDOW)) && unit_rcvd[watch_ahead[WIN_IDX_W-1:0]]) || got_q);
      ai_got_store : assert (!(unit_store && (watch_ahead == seq_t'(unit_store_offset))) || got_q);
      ai_handed_ack :
      assert (!handed_q || (!restart_q && (seq_t'(ack_q - watch_q + 1'b1) <= SEQ_HALF)));
      ai_handed_hand :
      assert (!handed_q || (seq_t'(hand_q - watch_q - 1'b1) <= seq_t'(ack_seq - watch_q + 1'b1)));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_ni) begin
      // Hand-off in sequence order, of received flits, each once, with its own data
      ap_up_order : assert (!up_take || (up_tag == hand_q));
      ap_up_rows :
      assert (!up_take || bypass_take || ((up_flit.payload[1*ROW_W+:SEQ_W] == up_tag)
                                    && (up_flit.payload[2*ROW_W+:SEQ_W] == up_tag)
                                    && (up_flit.payload[3*ROW_W+:SEQ_W] == up_tag)));
      ap_up_received : assert (!(up_take && (up_tag == watch_q)) || got);
      ap_up_once : assert (!(up_take && (up_tag == watch_q)) || !handed_q);

      // ACK steps forward by at most a window and only over received flits
      ap_ack_forward : assert (restart_q || (ack_step <= seq_t'(WINDOW)));
      ap_ack_received : assert (!watch_passed || got_q);

      // Credit counts exactly the flits done, never more than those handed over
      ap_credit_done : assert (credit == done_q[CREDIT_W-1:0]);
      ap_credit_bound : assert (credit_t'(hand_q[CREDIT_W-1:0] - credit) <= credit_t'(WINDOW));

      // A held entry is neither overwritten nor read once freed
      ap_write_free : assert (!write_first || !busy_q[write_index]);
      ap_write_rows :
      assert (!unit_ram_we || write_first
                              || (wrote_q && (write_index == wrote_index_q)
                                  && (write_row == row_idx_t'(wrote_row_q + 1'b1))));
      ap_read_held : assert (!unit_ram_re || busy_q[read_index]);

      // Reached cases
      cp_hand_buffered : cover (up_take && unit_stage_valid);
      cp_ack_run : cover (!restart_q && (ack_step > seq_t'(1)));
      cp_all_owed : cover (owed_q == count_t'(WINDOW));
      cp_wrap_full : cover ((owed_q == count_t'(WINDOW)) && (seq_t'(hand_q - 1'b1) < done_q));
    end
  end

endmodule
