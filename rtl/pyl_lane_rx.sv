// =============================================================================
// pyl_lane_rx.sv : Receive lane framing and beat assembly
// =============================================================================

module pyl_lane_rx
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PHY receive
    input logic       [LANES-1:0][LANE_W-1:0] phy_rx_data_i,
    input lane_mask_t                         phy_rx_valid_i,

    // Beats to the decoder
    output logic     beat_valid_o,
    output tx_beat_t beat_o,
    output logic     abort_o,

    output width_e width_o,
    output logic   frame_err_o,
    output logic   busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned CHUNK_W = BEAT_W / 4;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned PART_CHUNKS = CHUNKS - 1;
  localparam int unsigned CYCLE_W = 4;
  localparam lane_mask_t PATTERN_X8 = width_lanes(WIDTH_X8);
  localparam lane_mask_t PATTERN_X4 = width_lanes(WIDTH_X4);
  localparam lane_mask_t PATTERN_X2 = width_lanes(WIDTH_X2);

  typedef logic [CHUNK_W-1:0] chunk_t;

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_FLIT = 2'd1,
    FRAME_WAIT = 2'd2
  } frame_state_e;

  // ===========================================================================
  // Pattern decode
  // ===========================================================================
  logic   pattern_zero;
  logic   pattern_known;
  width_e pattern_width;

  always_comb begin
    pattern_zero  = (phy_rx_valid_i == '0);
    pattern_known = 1'b1;
    pattern_width = WIDTH_X2;
    unique case (phy_rx_valid_i)
      PATTERN_X8: pattern_width = WIDTH_X8;
      PATTERN_X4: pattern_width = WIDTH_X4;
      PATTERN_X2: pattern_width = WIDTH_X2;
      default:    pattern_known = 1'b0;
    endcase
  end

  // ===========================================================================
  // Framing
  // ===========================================================================
  frame_state_e state_d, state_q;
  width_e width_d, width_q;
  logic [CYCLE_W-1:0] cycle_d, cycle_q;
  logic sent_d, sent_q;
  width_e last_width_d, last_width_q;

  logic                 start;
  logic                 take;
  width_e               cur_width;
  logic   [CYCLE_W-1:0] cur_cycle;
  logic   [        1:0] slice;
  logic   [        1:0] beat_num;
  logic                 slice_last;
  logic                 beat_done;
  logic                 flit_done;
  logic                 discard;
  logic                 bad_start;

  assign start     = (state_q == FRAME_IDLE) && !pattern_zero && pattern_known;
  assign bad_start = (state_q == FRAME_IDLE) && !pattern_zero && !pattern_known;
  assign take      = start || ((state_q == FRAME_FLIT) && (phy_rx_valid_i == width_lanes(width_q)));
  assign discard   = (state_q == FRAME_FLIT) && !take;
  assign cur_width = start ? pattern_width : width_q;
  assign cur_cycle = start ? '0 : cycle_q;

  // Slice of the beat and beat of the flit
  always_comb begin
    unique case (cur_width)
      WIDTH_X8: begin
        slice      = 2'd0;
        beat_num   = cur_cycle[1:0];
        slice_last = 1'b1;
      end
      WIDTH_X4: begin
        slice      = {1'b0, cur_cycle[0]};
        beat_num   = cur_cycle[2:1];
        slice_last = cur_cycle[0];
      end
      default: begin
        slice      = cur_cycle[1:0];
        beat_num   = cur_cycle[3:2];
        slice_last = &cur_cycle[1:0];
      end
    endcase
  end

  assign beat_done = take && slice_last;
  assign flit_done = beat_done && (beat_num == BEAT_IDX_W'(BEATS - 1));

  // A pattern change ends the flit, and the next nonzero cycle may start one
  always_comb begin
    state_d      = state_q;
    width_d      = width_q;
    cycle_d      = cycle_q;
    sent_d       = sent_q;
    last_width_d = last_width_q;

    unique case (state_q)
      FRAME_IDLE: begin
        if (start) begin
          state_d      = FRAME_FLIT;
          width_d      = pattern_width;
          last_width_d = pattern_width;
          cycle_d      = CYCLE_W'(1);
          sent_d       = beat_done;
        end else if (bad_start) begin
          state_d = FRAME_WAIT;
        end
      end
      FRAME_FLIT: begin
        if (take) begin
          cycle_d = cycle_q + 1'b1;
          if (beat_done) sent_d = 1'b1;
          if (flit_done) state_d = FRAME_IDLE;
        end else begin
          state_d = FRAME_IDLE;
        end
      end
      default: begin
        if (pattern_zero) state_d = FRAME_IDLE;
      end
    endcase
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  chunk_t [LANES/2-1:0] lane_pair;
  chunk_t [PART_CHUNKS-1:0] part_d, part_q;
  chunk_t [CHUNKS-1:0] assembled;

  for (genvar pair = 0; pair < LANES / 2; pair++) begin : g_pair
    assign lane_pair[pair] = {phy_rx_data_i[2*pair+1], phy_rx_data_i[2*pair]};
  end

  // Earlier slices of the beat
  always_comb begin
    part_d = part_q;
    if (take && !slice_last) begin
      if (cur_width == WIDTH_X4) begin
        part_d[0] = lane_pair[0];
        part_d[1] = lane_pair[1];
      end else begin
        part_d[slice] = lane_pair[0];
      end
    end
  end

  always_comb begin
    unique case (cur_width)
      WIDTH_X8: assembled = lane_pair;
      WIDTH_X4: assembled = {lane_pair[1], lane_pair[0], part_q[1], part_q[0]};
      default:  assembled = {lane_pair[0], part_q};
    endcase
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic     beat_valid_q;
  tx_beat_t beat_q;
  logic     abort_q;
  logic     frame_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FRAME_IDLE;
      width_q      <= WIDTH_X2;
      cycle_q      <= '0;
      sent_q       <= 1'b0;
      last_width_q <= WIDTH_X2;
      beat_valid_q <= 1'b0;
      abort_q      <= 1'b0;
      frame_err_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      width_q      <= width_d;
      cycle_q      <= cycle_d;
      sent_q       <= sent_d;
      last_width_q <= last_width_d;
      beat_valid_q <= beat_done;
      abort_q      <= discard && sent_q;
      frame_err_q  <= discard || bad_start;
    end
  end

  // Data path, qualified by beat_valid_q
  always_ff @(posedge clk_i) begin
    part_q <= part_d;
    if (beat_done) begin
      beat_q.sof  <= (beat_num == '0);
      beat_q.eof  <= (beat_num == BEAT_IDX_W'(BEATS - 1));
      beat_q.data <= assembled;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;
  assign abort_o      = abort_q;
  assign frame_err_o  = frame_err_q;
  assign width_o      = last_width_q;
  assign busy_o       = (state_q != FRAME_IDLE) || beat_valid_q || abort_q || frame_err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_abort_counted, abort_o |-> frame_err_o)
  `PYL_ASSERT(a_abort_no_beat, abort_o |-> !beat_valid_o)
  `PYL_ASSERT(a_flit_width,
              (state_q == FRAME_FLIT) |-> (width_q inside {WIDTH_X8, WIDTH_X4, WIDTH_X2}))
  `PYL_ASSERT(
      a_cycle_range,
      (state_q == FRAME_FLIT) |-> ({1'b0, cycle_q} < (CYCLE_W + 1)'(BEATS * width_beat_cycles(
      width_q))))
  `PYL_ASSERT(a_busy_flit, (state_q != FRAME_IDLE) |-> busy_o)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {beat_valid_o, abort_o, frame_err_o, width_o, busy_o})
  `PYL_ASSERT_KNOWN(a_known_flags, beat_valid_o ? {beat_o.sof, beat_o.eof} : 2'b00)
  `PYL_COVER(c_flit_x8, flit_done && cur_width == WIDTH_X8)
  `PYL_COVER(c_flit_x4, flit_done && cur_width == WIDTH_X4)
  `PYL_COVER(c_flit_x2, flit_done && cur_width == WIDTH_X2)
  `PYL_COVER(c_back_to_back, flit_done ##1 start)
  `PYL_COVER(c_bad_start, bad_start)
  `PYL_COVER(c_abort, abort_o)

endmodule
