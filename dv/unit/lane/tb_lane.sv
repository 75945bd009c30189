// =============================================================================
// tb_lane.sv : Transmit to receive lane loopback testbench
// =============================================================================

module tb_lane;

  import pyl_pkg::*;

  typedef logic [LANES-1:0][LANE_W-1:0] lanes_t;
  typedef logic [7:0] byte_t;

  localparam int unsigned WATCHDOG = 1_000_000;

  typedef struct {
    logic       sof;
    logic       eof;
    beat_data_t data;
  } exp_beat_t;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================
  logic       clk;
  logic       rst_n;

  width_e     width;
  lane_mask_t lane_en;
  lane_mask_t lane_ready;
  logic       src_valid;
  logic       src_ready;
  tx_beat_t   src_beat;
  lanes_t     tx_data;
  lane_mask_t tx_valid;
  width_e     tx_width;
  logic       tx_idle;
  logic       tx_busy;

  lanes_t     rx_data;
  lane_mask_t rx_valid;
  logic       rx_beat_valid;
  tx_beat_t   rx_beat;
  logic       rx_abort;
  width_e     rx_width;
  logic       rx_frame_err;
  logic       rx_busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pyl_lane_tx u_lane_tx (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .width_i        (width),
    .lane_en_i      (lane_en),
    .lane_ready_i   (lane_ready),
    .beat_valid_i   (src_valid),
    .beat_ready_o   (src_ready),
    .beat_i         (src_beat),
    .phy_tx_data_o  (tx_data),
    .phy_tx_valid_o (tx_valid),
    .width_o        (tx_width),
    .idle_o         (tx_idle),
    .busy_o         (tx_busy)
  );

  pyl_lane_rx u_lane_rx (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .phy_rx_data_i  (rx_data),
    .phy_rx_valid_i (rx_valid),
    .beat_valid_o   (rx_beat_valid),
    .beat_o         (rx_beat),
    .abort_o        (rx_abort),
    .width_o        (rx_width),
    .frame_err_o    (rx_frame_err),
    .busy_o         (rx_busy)
  );

  // ===========================================================================
  // Options
  // ===========================================================================
  string       test_name;
  int unsigned seed;
  int unsigned flits;
  int unsigned gap_pct;
  int unsigned corrupt_pct;
  int unsigned lanes_off_pct;
  string       widths;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endtask

  function automatic width_e pick_width();
    unique case (widths)
      "x8":    return WIDTH_X8;
      "x4":    return WIDTH_X4;
      "x2":    return WIDTH_X2;
      default: return width_e'($urandom % 3);
    endcase
  endfunction

  initial begin
    test_name = "lane";
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flits=%d", flits)) flits = 1000;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("corrupt=%d", corrupt_pct)) corrupt_pct = 0;
    if (!$value$plusargs("lanes_off=%d", lanes_off_pct)) lanes_off_pct = 0;
    if (!$value$plusargs("widths=%s", widths)) widths = "mix";
    void'($urandom(seed));
  end

  // ===========================================================================
  // Reset and cycle count
  // ===========================================================================
  int unsigned cycle;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Beat source, beats 1 to 3 offered without a gap
  // ===========================================================================
  int unsigned src_flits;
  int unsigned src_index;
  beat_data_t  sent_beats[$];

  function automatic beat_data_t random_beat();
    beat_data_t data;
    for (int unsigned word = 0; word < BEAT_W / 32; word++) data[32*word+:32] = $urandom;
    return data;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid  <= 1'b0;
      src_index  = 0;
      width      <= pick_width();
    end else begin
      if (src_valid && src_ready) begin
        sent_beats.push_back(src_beat.data);
        src_index = (src_index + 1) % BEATS;
        src_valid <= 1'b0;
        if (src_index == 0) src_flits++;
      end
      if (!src_valid || src_ready) begin
        if (src_index != 0 || (src_flits < flits && ($urandom % 100) >= gap_pct)) begin
          src_valid     <= 1'b1;
          src_beat.sof  <= (src_index == 0);
          src_beat.eof  <= (src_index == BEATS - 1);
          src_beat.data <= random_beat();
        end
      end

      // Width may change at any time, the transmitter samples it per flit
      if ($urandom % 8 == 0) width <= pick_width();
    end
  end

  // Lanes 2 to 7 come and go; 0 and 1 stay up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en    <= '1;
      lane_ready <= '1;
    end else if (lanes_off_pct != 0 && $urandom % 16 == 0) begin
      lane_en    <= ($urandom % 100 < lanes_off_pct) ? (8'h03 | 8'($urandom)) : '1;
      lane_ready <= ($urandom % 100 < lanes_off_pct) ? (8'h03 | 8'($urandom)) : '1;
    end
  end

  // ===========================================================================
  // Channel with framing faults
  // ===========================================================================
  int unsigned chan_count;
  int unsigned chan_total;
  int unsigned corrupt_cycle;
  int unsigned faults;
  lane_mask_t  chan_prev;

  function automatic lane_mask_t bad_pattern(lane_mask_t good);
    lane_mask_t choices[6] = '{8'h00, 8'h03, 8'h0f, 8'hff, 8'h07, 8'h3f};
    lane_mask_t pick;
    do pick = choices[$urandom % 6]; while (pick == good);
    return pick;
  endfunction

  always_comb begin
    rx_data  = tx_data;
    rx_valid = tx_valid;
    if (tx_valid != '0 && chan_count == corrupt_cycle) rx_valid = bad_pattern(tx_valid);
  end

  // Flit boundaries on the clean side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_count    <= 0;
      chan_total    <= 0;
      corrupt_cycle <= '1;
    end else if (tx_valid != '0) begin
      int unsigned count;
      int unsigned total;
      count = chan_count;
      total = chan_total;
      if (count == 0) total = BEATS * width_beat_cycles(width_e'(tx_valid == 8'hff ? WIDTH_X8 :
                                                               tx_valid == 8'h0f ? WIDTH_X4 :
                                                               WIDTH_X2));
      if (count == corrupt_cycle) faults++;
      count++;
      if (count == total) begin
        count = 0;
        corrupt_cycle <= ($urandom % 100 < corrupt_pct) ? $urandom % total : '1;
      end
      chan_count <= count;
      chan_total <= total;
    end else if (chan_count != 0) begin
      fail("transmit valid dropped inside a flit");
    end
  end

  // ===========================================================================
  // Receive model from the framing rules
  // ===========================================================================
  typedef enum {
    MODEL_IDLE,
    MODEL_FLIT,
    MODEL_WAIT
  } model_state_e;

  model_state_e model_state;
  lane_mask_t   model_pattern;
  int unsigned  model_count;
  int unsigned  model_beats;
  byte_t        model_bytes[BEAT_BYTES];
  width_e       model_width;
  logic         exp_valid;
  exp_beat_t    exp_beat;
  logic         exp_abort;
  logic         exp_frame_err;
  logic         exp_valid_q;
  exp_beat_t    exp_beat_q;
  logic         exp_abort_q;
  logic         exp_frame_err_q;
  width_e       model_width_q;

  function automatic logic known_pattern(lane_mask_t pattern);
    return pattern inside {8'h03, 8'h0f, 8'hff};
  endfunction

  task automatic model_take(lane_mask_t pattern, lanes_t data);
    int unsigned per_beat;
    int unsigned lanes;
    int unsigned slice;
    lanes    = $countones(pattern);
    per_beat = LANES / lanes;
    slice    = model_count % per_beat;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        model_bytes[slice*8*lanes+8*lane+k] = data[lane][8*k+:8];
      end
    end
    model_count++;
    if (slice == per_beat - 1) begin
      exp_valid    = 1'b1;
      exp_beat.sof = (model_beats == 0);
      exp_beat.eof = (model_beats == BEATS - 1);
      for (int unsigned n = 0; n < BEAT_BYTES; n++) exp_beat.data[8*n+:8] = model_bytes[n];
      model_beats++;
    end
    if (model_count == BEATS * per_beat) model_state = MODEL_IDLE;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_state   = MODEL_IDLE;
      model_width   = WIDTH_X2;
      exp_valid     = 1'b0;
      exp_abort     = 1'b0;
      exp_frame_err = 1'b0;
    end else begin
      exp_valid     = 1'b0;
      exp_abort     = 1'b0;
      exp_frame_err = 1'b0;
      unique case (model_state)
        MODEL_IDLE: begin
          if (rx_valid != '0) begin
            if (known_pattern(rx_valid)) begin
              model_state   = MODEL_FLIT;
              model_pattern = rx_valid;
              model_count   = 0;
              model_beats   = 0;
              model_width   = (rx_valid == 8'hff) ? WIDTH_X8 : (rx_valid == 8'h0f) ? WIDTH_X4 : WIDTH_X2;
              model_take(rx_valid, rx_data);
            end else begin
              exp_frame_err = 1'b1;
              model_state   = MODEL_WAIT;
            end
          end
        end
        MODEL_FLIT: begin
          if (rx_valid == model_pattern) begin
            model_take(rx_valid, rx_data);
          end else begin
            exp_frame_err = 1'b1;
            exp_abort     = (model_beats != 0);
            model_state   = MODEL_IDLE;
          end
        end
        default: begin
          if (rx_valid == '0) model_state = MODEL_IDLE;
        end
      endcase
    end
    exp_valid_q     <= exp_valid;
    exp_beat_q      <= exp_beat;
    exp_abort_q     <= exp_abort;
    exp_frame_err_q <= exp_frame_err;
    model_width_q   <= model_width;
  end

  // ===========================================================================
  // Scoreboard, cycle by cycle against the model, and end to end when clean
  // ===========================================================================
  int unsigned beats_seen;
  int unsigned beats_matched;
  int unsigned aborts_seen;
  int unsigned frame_errs_seen;
  int unsigned first_valid;
  int unsigned last_valid;
  int unsigned valid_cycles;
  logic        any_valid;

  initial begin
    exp_valid_q     = 1'b0;
    exp_abort_q     = 1'b0;
    exp_frame_err_q = 1'b0;
    any_valid       = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && cycle > 4) begin
      if (rx_beat_valid !== exp_valid_q) fail($sformatf("beat_valid_o %b, model %b", rx_beat_valid, exp_valid_q));
      if (rx_abort !== exp_abort_q) fail($sformatf("abort_o %b, model %b", rx_abort, exp_abort_q));
      if (rx_frame_err !== exp_frame_err_q)
        fail($sformatf("frame_err_o %b, model %b", rx_frame_err, exp_frame_err_q));
      if (rx_beat_valid) begin
        if (rx_beat.sof !== exp_beat_q.sof || rx_beat.eof !== exp_beat_q.eof || rx_beat.data !== exp_beat_q.data)
          fail($sformatf("beat %0d differs from the model", beats_seen));
        if (corrupt_pct == 0) begin
          if (sent_beats.size() == 0) fail("beat received that was not sent");
          if (rx_beat.data !== sent_beats.pop_front()) fail($sformatf("beat %0d differs from the one sent", beats_seen));
          beats_matched++;
        end
        beats_seen++;
      end
      if (rx_abort) aborts_seen++;
      if (rx_frame_err) frame_errs_seen++;
      // Transmitter width and occupancy
      if (tx_valid != '0) begin
        if (!any_valid) first_valid = cycle;
        any_valid  = 1'b1;
        last_valid = cycle;
        valid_cycles++;
        if (tx_idle) fail("idle_o high with a flit on the lanes");
      end
    end
  end

  // ===========================================================================
  // Flit starts and widths
  // ===========================================================================
  // Beat 0 may wait in the transmitter for its lanes, so a flit is checked
  // where its first lane cycle appears, against the width and lanes of the
  // cycle before
  width_e      prev_width;
  logic        prev_lanes_up;
  width_e      last_width;

  always @(posedge clk) begin
    prev_width    <= width;
    prev_lanes_up <= (width_lanes(width) & ~(lane_en & lane_ready)) == '0;
  end

  // Width outputs follow the last flit started or framed
  always @(posedge clk) begin
    if (!rst_n) begin
      last_width = WIDTH_X2;
    end else if (cycle > 4) begin
      if (tx_valid != '0 && chan_count == 0) begin
        if (!prev_lanes_up) fail("flit started on a lane that is not enabled and ready");
        if (tx_valid != width_lanes(prev_width)) fail("flit started at a width other than requested");
        last_width = prev_width;
      end
      if (rx_width !== model_width_q) fail($sformatf("rx width_o %0d, model %0d", rx_width, model_width_q));
      if (tx_width !== last_width) fail($sformatf("tx width_o %0d, last flit %0d", tx_width, last_width));
    end
  end

  // ===========================================================================
  // End of test and watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail("watchdog expired");
    if (rst_n && src_flits == flits && !src_valid && tx_idle && !tx_busy && !rx_busy && cycle > 10) begin
      if (corrupt_pct == 0) begin
        if (sent_beats.size() != 0) fail($sformatf("%0d beats not received", sent_beats.size()));
        if (beats_matched != BEATS * flits) fail($sformatf("%0d beats received", beats_matched));
        if (frame_errs_seen != 0) fail("frame error on a clean channel");
        if (gap_pct == 0 && lanes_off_pct == 0) begin
          if (last_valid - first_valid + 1 != valid_cycles)
            fail($sformatf("%0d idle cycles between back-to-back flits",
                           last_valid - first_valid + 1 - valid_cycles));
          $display("MEASURE lane %s %0d flits back to back in %0d cycles", widths, flits, valid_cycles);
        end
      end else if (faults == 0) begin
        fail("no framing fault injected");
      end
      $display("%0d beats, %0d faults, %0d frame errors, %0d aborts", beats_seen, faults,
               frame_errs_seen, aborts_seen);
      $display("PASS %s", test_name);
      $finish;
    end
  end

endmodule
