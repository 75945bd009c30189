// =============================================================================
// pyl_tl_tx_format.sv : Transmit arbiter and slot stream formatter
// =============================================================================

module pyl_tl_tx_format
  import pyl_tl_pkg::*;
#(
    localparam int unsigned CLASSES = 3,
    localparam int unsigned LEN_W   = $clog2(MSG_MAX + 1),
    localparam int unsigned ADV_W   = $clog2(BEAT_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue heads and read windows
    input  slot_t [CLASSES-1:0][BEAT_SLOTS-1:0] window_i,
    input  logic  [CLASSES-1:0]                 head_valid_i,
    input  logic  [CLASSES-1:0][     LEN_W-1:0] head_len_i,
    output logic  [CLASSES-1:0]                 hold_o,
    output logic                                load_o,
    output logic  [CLASSES-1:0][     ADV_W-1:0] taken_o,
    output logic  [CLASSES-1:0][     ADV_W-1:0] placed_o,
    output logic  [CLASSES-1:0]                 start_o,

    // P counts for the stamps
    input  logic               p_pushed_i,
    input  logic               p_dropped_i,
    output logic [STAMP_W-1:0] stamp_o,
    output logic [STAMP_W-1:0] p_stamp_o,
    output logic [STAMP_W-1:0] released_o,

    input logic session_up_i,
    input logic session_end_i,

    // Credit
    input  credit_cap_t             avail_i,
    output logic                    consume_p_o,
    output logic                    consume_np_o,
    output logic        [LEN_W-1:0] consume_data_o,

    // Control messages
    input  logic  ctrl_valid_i,
    input  logic  ctrl_init_i,
    input  slot_t ctrl_slot_i,
    output logic  ctrl_taken_o,
    output logic  init_accepted_o,

    // Slot stream
    output logic [     DATA_W-1:0] tx_axis_tdata_o,
    output logic [AXIS_KEEP_W-1:0] tx_axis_tkeep_o,
    output logic [ BEAT_SLOTS-1:0] tx_axis_tuser_o,
    output logic                   tx_axis_tlast_o,
    output logic                   tx_axis_tvalid_o,
    input  logic                   tx_axis_tready_i,

    output logic p_sent_o,
    output logic np_sent_o,
    output logic cpl_sent_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned CLASS_W = 2;

  // ===========================================================================
  // State
  // ===========================================================================
  slot_t [BEAT_SLOTS-1:0] out_slots_d, out_slots_q;
  logic [BEAT_SLOTS-1:0] out_keep_d, out_keep_q;
  logic [BEAT_SLOTS-1:0] out_start_d, out_start_q;
  logic out_last_d, out_last_q;
  logic out_valid_d, out_valid_q;
  logic [CLASSES-1:0] out_class_d, out_class_q;
  logic out_init_d, out_init_q;

  logic [LEN_W-1:0] remaining_d, remaining_q;
  logic [CLASS_W-1:0] current_d, current_q;
  logic [CLASS_W-1:0] last_grant_d, last_grant_q;

  logic [STAMP_W-1:0] p_queued_q;
  logic [STAMP_W-1:0] p_released_d, p_released_q;

  logic sent_p_q;
  logic sent_np_q;
  logic sent_cpl_q;

  // ===========================================================================
  // Eligibility
  // ===========================================================================
  logic load;
  logic accepted;
  logic send_ok;
  logic [CLASSES-1:0] eligible;
  logic [CLASSES-1:0][LEN_W-1:0] data_need;

  assign load     = !out_valid_q || tx_axis_tready_i;
  assign accepted = out_valid_q && tx_axis_tready_i;
  assign send_ok  = session_up_i && !session_end_i;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_need
    assign data_need[cls] = head_len_i[cls] - LEN_W'(1);
  end

  assign eligible[CLASS_P] = head_valid_i[CLASS_P] && send_ok && avail_i.p_hdr != '0
      && avail_i.p_data >= CAP_DATA_W'(data_need[CLASS_P]);
  assign eligible[CLASS_NP] = head_valid_i[CLASS_NP] && send_ok
      && avail_i.np_hdr != '0 && avail_i.np_data >= CAP_DATA_W'(data_need[CLASS_NP]);
  assign eligible[CLASS_CPL] = head_valid_i[CLASS_CPL] && send_ok;

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  // Control goes first, then round robin from the class after the last grant
  logic [ADV_W-1:0] take;
  logic [ADV_W-1:0] room;
  logic can_start;
  logic ctrl_go;
  logic grant_valid;
  logic [CLASS_W-1:0] grant;

  assign take      = (remaining_q >= LEN_W'(BEAT_SLOTS)) ? ADV_W'(BEAT_SLOTS) : ADV_W'(remaining_q);
  assign room      = ADV_W'(BEAT_SLOTS) - take;
  assign can_start = load && room != '0;
  assign ctrl_go   = can_start && ctrl_valid_i;

  always_comb begin
    logic [CLASS_W:0] candidate;
    grant_valid = 1'b0;
    grant       = last_grant_q;
    for (int step = 1; step <= CLASSES; step++) begin
      candidate = {1'b0, last_grant_q} + (CLASS_W + 1)'(step);
      if (candidate >= (CLASS_W + 1)'(CLASSES)) begin
        candidate = candidate - (CLASS_W + 1)'(CLASSES);
      end
      if (!grant_valid && eligible[candidate[CLASS_W-1:0]]) begin
        grant_valid = 1'b1;
        grant       = candidate[CLASS_W-1:0];
      end
    end
    grant_valid = grant_valid && can_start && !ctrl_valid_i;
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  // A beat holds the tail of the current message, then at most one new
  // message. A new message from the current class continues the same window.
  logic start_any;
  logic [LEN_W-1:0] new_len;
  logic [ADV_W-1:0] placed;
  logic same_class;

  assign start_any  = ctrl_go || grant_valid;
  assign new_len    = ctrl_go ? LEN_W'(1) : head_len_i[grant];
  assign placed     = !start_any ? '0 : (new_len >= LEN_W'(room)) ? room : ADV_W'(new_len);
  assign same_class = grant_valid && grant == current_q;

  always_comb begin
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      logic [ADV_W-1:0] lane;
      logic [      1:0] shifted;
      lane              = ADV_W'(slot);
      shifted           = 2'(slot) - 2'(take);
      out_slots_d[slot] = '0;
      out_keep_d[slot]  = 1'b0;
      out_start_d[slot] = 1'b0;
      if (lane < take) begin
        out_slots_d[slot] = window_i[current_q][slot];
        out_keep_d[slot]  = 1'b1;
      end else if (lane < take + placed) begin
        out_keep_d[slot]  = 1'b1;
        out_start_d[slot] = lane == take;
        if (ctrl_go) begin
          out_slots_d[slot] = ctrl_slot_i;
        end else if (same_class) begin
          out_slots_d[slot] = window_i[current_q][slot];
        end else begin
          out_slots_d[slot] = window_i[grant][shifted];
        end
      end
    end
  end

  always_comb begin
    remaining_d  = remaining_q;
    current_d    = current_q;
    last_grant_d = last_grant_q;
    out_valid_d  = out_valid_q && !tx_axis_tready_i;
    if (load) begin
      remaining_d = start_any ? new_len - LEN_W'(placed) : remaining_q - LEN_W'(take);
      out_valid_d = |out_keep_d;
    end
    if (grant_valid) begin
      current_d    = grant;
      last_grant_d = grant;
    end
  end

  assign out_last_d = remaining_d == '0;
  assign out_init_d = ctrl_go && ctrl_init_i;

  // Each queue gets the slots of its message in progress and those of its
  // head if it starts, both from flops, and picks with the late load and start
  assign load_o = load;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_queue_ctrl
    assign out_class_d[cls] = grant_valid && grant == CLASS_W'(cls);
    assign start_o[cls]     = out_class_d[cls];
    assign hold_o[cls]      = remaining_q != '0 && current_q == CLASS_W'(cls);
    assign taken_o[cls]     = (current_q == CLASS_W'(cls)) ? take : '0;
    assign placed_o[cls]    = (head_len_i[cls] >= LEN_W'(room)) ? room : ADV_W'(head_len_i[cls]);
  end

  // ===========================================================================
  // Credit, control and stamp counts
  // ===========================================================================
  assign consume_p_o    = start_o[CLASS_P];
  assign consume_np_o   = start_o[CLASS_NP];
  assign consume_data_o = data_need[grant];
  assign ctrl_taken_o   = ctrl_go;

  assign p_released_d   = p_released_q + STAMP_W'(start_o[CLASS_P] || p_dropped_i);
  assign stamp_o        = p_queued_q + STAMP_W'(p_pushed_i);
  assign p_stamp_o      = p_queued_q;
  assign released_o     = p_released_q;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_keep_q   <= '0;
      out_start_q  <= '0;
      out_last_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      out_class_q  <= '0;
      out_init_q   <= 1'b0;
      remaining_q  <= '0;
      current_q    <= '0;
      last_grant_q <= CLASS_W'(CLASS_CPL);
      p_queued_q   <= '0;
      p_released_q <= '0;
      sent_p_q     <= 1'b0;
      sent_np_q    <= 1'b0;
      sent_cpl_q   <= 1'b0;
    end else begin
      if (load) begin
        out_keep_q  <= out_keep_d;
        out_start_q <= out_start_d;
        out_last_q  <= out_last_d;
        out_class_q <= out_class_d;
        out_init_q  <= out_init_d;
      end
      out_valid_q  <= out_valid_d;
      remaining_q  <= remaining_d;
      current_q    <= current_d;
      last_grant_q <= last_grant_d;
      p_queued_q   <= stamp_o;
      p_released_q <= p_released_d;
      sent_p_q     <= accepted && out_class_q[CLASS_P];
      sent_np_q    <= accepted && out_class_q[CLASS_NP];
      sent_cpl_q   <= accepted && out_class_q[CLASS_CPL];
    end
  end

  // Data path, qualified by the keep and valid above
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_slots_q <= out_slots_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  for (genvar slot = 0; slot < BEAT_SLOTS; slot++) begin : g_keep
    assign tx_axis_tkeep_o[slot*SLOT_BYTES+:SLOT_BYTES] = {SLOT_BYTES{out_keep_q[slot]}};
  end

  assign tx_axis_tdata_o  = out_slots_q;
  assign tx_axis_tuser_o  = out_start_q;
  assign tx_axis_tlast_o  = out_last_q;
  assign tx_axis_tvalid_o = out_valid_q;

  assign init_accepted_o  = accepted && out_init_q;
  assign p_sent_o         = sent_p_q;
  assign np_sent_o        = sent_np_q;
  assign cpl_sent_o       = sent_cpl_q;

  assign busy_o           = out_valid_d || remaining_d != '0 || accepted;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_tx_axis, tx_axis_tvalid_o, tx_axis_tready_i, {
                        tx_axis_tdata_o, tx_axis_tkeep_o, tx_axis_tuser_o, tx_axis_tlast_o})
  `PYL_ASSERT(
      a_keep_prefix,
      tx_axis_tvalid_o |-> (out_keep_q != '0 && ((out_keep_q + BEAT_SLOTS'(1)) & out_keep_q) == '0))
  `PYL_ASSERT(a_start_kept, tx_axis_tvalid_o |-> (out_start_q & ~out_keep_q) == '0)
  `PYL_ASSERT(a_one_start, $onehot0(out_start_q))
  `PYL_ASSERT(a_grant_eligible, grant_valid |-> eligible[grant])
  `PYL_ASSERT(a_ctrl_alone, !(ctrl_go && grant_valid))
  `PYL_ASSERT(a_placed_class, grant_valid |-> placed == placed_o[grant])
  `PYL_ASSERT(a_remaining_range, remaining_q < LEN_W'(MSG_MAX))
  `PYL_ASSERT(a_current_class, remaining_q != '0 |-> current_q < CLASS_W'(CLASSES))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {tx_axis_tvalid_o, tx_axis_tlast_o, tx_axis_tuser_o,
                                   tx_axis_tkeep_o, busy_o})
  `PYL_COVER(c_two_messages, tx_axis_tvalid_o && out_start_q != '0 && !out_start_q[0])
  `PYL_COVER(c_full_beat, tx_axis_tvalid_o && &out_keep_q)
  `PYL_COVER(c_p_passes_np, start_o[CLASS_P] && head_valid_i[CLASS_NP] && !eligible[CLASS_NP])

endmodule
