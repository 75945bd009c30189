// =============================================================================
// pyl_lane_tx.sv : Transmit beat striping over the PHY lanes
// =============================================================================

module pyl_lane_tx
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Width and lane state from the manager
    input width_e     width_i,
    input lane_mask_t lane_en_i,
    input lane_mask_t lane_ready_i,

    // Beats from the encoder
    input  logic     beat_valid_i,
    output logic     beat_ready_o,
    input  tx_beat_t beat_i,

    // PHY transmit
    output logic       [LANES-1:0][LANE_W-1:0] phy_tx_data_o,
    output lane_mask_t                         phy_tx_valid_o,

    output width_e width_o,
    output logic   idle_o,
    output logic   busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned CHUNK_W = BEAT_W / 4;

  typedef logic [CHUNK_W-1:0] chunk_t;

  // ===========================================================================
  // Flit start and beat acceptance
  // ===========================================================================
  logic run_q;
  logic in_flit_d, in_flit_q;
  logic start_wait_d, start_wait_q;
  width_e width_d, width_q;
  logic [1:0] pending_d, pending_q;
  logic [1:0] slice_d, slice_q;
  beat_data_t held_d, held_q;
  logic [LANES-1:0][LANE_W-1:0] lanes_d, lanes_q;
  lane_mask_t valid_d, valid_q;

  logic             lanes_up;
  logic             accept;
  logic             start;
  logic             send;
  beat_data_t       send_data;
  width_e           send_width;
  logic       [1:0] send_slice;

  // Every lane of the requested width enabled and ready
  assign lanes_up     = ((width_lanes(width_i) & ~(lane_en_i & lane_ready_i)) == '0);

  // Beat 0 is taken whatever the lanes and waits here until they are up, so
  // the ready depends on the unit's own state alone
  assign beat_ready_o = run_q && (pending_q == '0) && !start_wait_q;
  assign accept       = beat_valid_i && beat_ready_o;
  assign start        = lanes_up && (start_wait_q || (accept && !in_flit_q));

  // Next lane cycle: a flit start, a following beat, or the next slice
  assign send         = start || (accept && in_flit_q) || (pending_q != '0);
  assign send_data    = accept ? beat_i.data : held_q;
  assign send_width   = start ? width_i : width_q;
  assign send_slice   = (accept || start_wait_q) ? 2'd0 : slice_q;

  // ===========================================================================
  // Lane striping
  // ===========================================================================
  // Slice s of a beat: x8 the whole beat, x4 bytes 32s to 32s+31 on lanes 0
  // to 3, x2 bytes 16s to 16s+15 on lanes 0 and 1
  function automatic logic [LANES-1:0][LANE_W-1:0] stripe(beat_data_t data, width_e width,
                                                          logic [1:0] slice);
    chunk_t [3:0] chunks;
    chunk_t [3:0] lanes;
    chunks = data;
    lanes  = '0;
    unique case (width)
      WIDTH_X8: lanes = chunks;
      WIDTH_X4: begin
        lanes[0] = chunks[{slice[0], 1'b0}];
        lanes[1] = chunks[{slice[0], 1'b1}];
      end
      default:  lanes[0] = chunks[slice];
    endcase
    return lanes;
  endfunction

  always_comb begin
    in_flit_d    = in_flit_q;
    start_wait_d = (start_wait_q || (accept && !in_flit_q)) && !lanes_up;
    width_d      = width_q;
    pending_d    = pending_q;
    slice_d      = slice_q;
    held_d       = held_q;
    lanes_d      = lanes_q;
    valid_d      = '0;

    if (accept) begin
      in_flit_d = !beat_i.eof;
      held_d    = beat_i.data;
    end

    if (start) begin
      width_d = width_i;
    end

    if (send) begin
      lanes_d = stripe(send_data, send_width, send_slice);
      valid_d = width_lanes(send_width);
      if (pending_q == '0) begin
        pending_d = 2'(width_beat_cycles(send_width) - 1);
        slice_d   = 2'd1;
      end else begin
        pending_d = pending_q - 1'b1;
        slice_d   = slice_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      in_flit_q    <= 1'b0;
      start_wait_q <= 1'b0;
      width_q      <= WIDTH_X2;
      pending_q    <= '0;
      slice_q      <= '0;
      valid_q      <= '0;
    end else begin
      run_q        <= 1'b1;
      in_flit_q    <= in_flit_d;
      start_wait_q <= start_wait_d;
      width_q      <= width_d;
      pending_q    <= pending_d;
      slice_q      <= slice_d;
      valid_q      <= valid_d;
    end
  end

  // Data path, qualified by valid_q and pending_q
  always_ff @(posedge clk_i) begin
    held_q  <= held_d;
    lanes_q <= lanes_d;
  end

  assign phy_tx_data_o  = lanes_q;
  assign phy_tx_valid_o = valid_q;
  assign width_o        = width_q;
  assign idle_o         = run_q && !in_flit_q && (pending_q == '0) && (valid_q == '0);
  assign busy_o         = !idle_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The flit must keep the lanes busy once started, so beats 1 to 3 have to be
  // offered as soon as the previous one has left
`ifndef SYNTHESIS
  // The wait flag is reset with the unit because the gated clock may not tick
  // while rst_ni is low, which would leave a pending check alive
  logic     in_wait_q;
  tx_beat_t in_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_wait_q <= 1'b0;
    else in_wait_q <= beat_valid_i && !beat_ready_o;
  end

  always_ff @(posedge clk_i) in_beat_q <= beat_i;

  `PYL_ASSERT(a_beat_in_hold, in_wait_q |-> beat_valid_i)
  `PYL_ASSERT(a_beat_in_stable, in_wait_q |-> (beat_i == in_beat_q))
`endif
  `PYL_ASSERT(a_sof_between, accept |-> (beat_i.sof == !in_flit_q))
  `PYL_ASSERT(a_no_underrun, (in_flit_q && !start_wait_q && pending_q == '0) |-> beat_valid_i)
  `PYL_ASSERT(a_valid_pattern, phy_tx_valid_o inside {8'h00, 8'h03, 8'h0f, 8'hff})
  `PYL_ASSERT(a_start_lanes, start |-> ((width_lanes(width_i) & ~(lane_en_i & lane_ready_i)) == '0))
  `PYL_ASSERT(a_wait_no_lanes, start_wait_q |-> (valid_q == '0) && (pending_q == '0))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {beat_ready_o, phy_tx_valid_o, width_o, idle_o, busy_o})
  `PYL_COVER(c_back_to_back, accept && beat_i.sof && valid_q != '0)
  `PYL_COVER(c_width_change, start && width_i != width_q)
  `PYL_COVER(c_lanes_wait, start_wait_q && start)

endmodule
