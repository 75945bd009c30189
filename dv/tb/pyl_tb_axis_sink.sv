// =============================================================================
// pyl_tb_axis_sink.sv : AXI4-Stream slot stream sink and checker
// =============================================================================

module pyl_tb_axis_sink
  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter int unsigned DIR = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [63:0]               cycle_i,
  input  logic [AXIS_DATA_W-1:0]    tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    tkeep_i,
  input  logic [AXIS_RX_USER_W-1:0] tuser_i,
  input  logic                      tlast_i,
  input  logic                      tvalid_i,
  output logic                      tready_o
);

  // ===========================================================================
  // Configuration
  // ===========================================================================
  int unsigned     ready_percent;
  int unsigned     stall_percent;
  int unsigned     stall_max;
  bit              hold;
  logic [63:0]     rng;

  // ===========================================================================
  // State and statistics
  // ===========================================================================
  logic                      ready_q;
  int unsigned               stall_left;
  bit                        waiting;
  longint unsigned           present_cycle;
  logic [AXIS_DATA_W-1:0]    held_data;
  logic [AXIS_KEEP_W-1:0]    held_keep;
  logic [AXIS_RX_USER_W-1:0] held_user;
  logic                      held_last;

  bit                        in_message;
  int unsigned               message_len;
  int unsigned               message_slots;
  msg_data_t                 message;

  longint unsigned           beats;
  longint unsigned           slots;
  longint unsigned           messages;

  initial begin
    ready_percent    = 100;
    stall_percent    = 0;
    stall_max        = 0;
    hold             = 1'b0;
    rng              = 64'hc2b2ae3d27d4eb4f ^ (64'(DIR + 1) << 36);
    ready_q          = 1'b0;
    stall_left       = 0;
    waiting          = 1'b0;
    present_cycle    = 0;
    in_message       = 1'b0;
    message_len      = 0;
    message_slots    = 0;
    message          = '0;
    beats            = 0;
    slots            = 0;
    messages         = 0;
  end

  assign tready_o = ready_q;

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  function automatic logic [63:0] rand64();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  task automatic seed(input longint unsigned value);
    rng = 64'hc2b2ae3d27d4eb4f ^ (value * 64'h9e3779b97f4a7c15) ^ (64'(DIR + 1) << 36);
    if (rng == 0) rng = 64'h1;
  endtask

  function automatic bit idle();
    return !in_message && !tvalid_i;
  endfunction

  function automatic void fail(string text);
    sb_error($sformatf("sink %0d cycle %0d: %s", DIR, cycle_i, text));
  endfunction

  // ===========================================================================
  // Beat rules
  // ===========================================================================
  function automatic void take_beat();
    int unsigned kept;
    bit          prefix;
    bit          abort;
    bit          ends;
    logic [15:0] group;

    beats++;
    abort = tuser_i[AXIS_ABORT_BIT];

    // Abort beat
    if (abort) begin
      if (tkeep_i != '0) fail("abort beat with TKEEP set");
      if (!tlast_i) fail("abort beat without TLAST");
      if (tuser_i[BEAT_SLOTS-1:0] != '0) fail("abort beat with a start mark");
      if (!in_message) fail("abort beat outside a message");
      in_message = 1'b0;
      sb_aborted(DIR);
      return;
    end

    // Keep is a prefix of whole slots
    kept   = 0;
    prefix = 1'b1;
    for (int unsigned s = 0; s < BEAT_SLOTS; s++) begin
      group = tkeep_i[SLOT_BYTES*s+:SLOT_BYTES];
      if (group == '1) begin
        if (kept != s) prefix = 1'b0;
        kept++;
      end else if (group != '0) begin
        prefix = 1'b0;
      end
    end
    if (!prefix || kept == 0) begin
      fail($sformatf("TKEEP %h is not a prefix of 1 to 4 whole slots", tkeep_i));
      return;
    end
    for (int unsigned s = kept; s < BEAT_SLOTS; s++) begin
      if (tuser_i[s]) fail($sformatf("start mark on dropped slot %0d", s));
    end

    // Slot framing
    ends = 1'b0;
    for (int unsigned s = 0; s < kept; s++) begin
      ends = 1'b0;
      if (!in_message) begin
        if (!tuser_i[s]) fail($sformatf("slot %0d starts a message without a start mark", s));
        in_message    = 1'b1;
        message_len   = int'(tdata_i[SLOT_W*s+:4]) + 1;
        message_slots = 0;
        message       = '0;
      end else if (tuser_i[s]) begin
        fail($sformatf("start mark on slot %0d inside a message", s));
        message_len   = int'(tdata_i[SLOT_W*s+:4]) + 1;
        message_slots = 0;
        message       = '0;
      end
      message[SLOT_W*message_slots+:SLOT_W] = tdata_i[SLOT_W*s+:SLOT_W];
      message_slots++;
      slots++;
      if (message_slots == message_len) begin
        ends       = 1'b1;
        in_message = 1'b0;
        messages++;
        if (msg_sum_field(message) != msg_checksum(message, message_len)) begin
          fail($sformatf("message id %0d fails its checksum", msg_id(message)));
        end
        sb_received(DIR, message, message_len, present_cycle);
      end
    end
    if (tlast_i != ends) begin
      fail($sformatf("TLAST %0b but the last kept slot %s a message", tlast_i,
                     ends ? "ends" : "does not end"));
    end
  endfunction

  // ===========================================================================
  // Sink process
  // ===========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_message = 1'b0;
      waiting    = 1'b0;
    end else begin
      // Held beat stays stable
      if (waiting) begin
        if (!tvalid_i) fail("TVALID dropped before TREADY");
        else if (tdata_i != held_data || tkeep_i != held_keep || tuser_i != held_user ||
                 tlast_i != held_last)
          fail("beat changed before TREADY");
      end

      if (tvalid_i) begin
        if (!waiting) present_cycle = cycle_i;
        if (ready_q) begin
          take_beat();
          waiting = 1'b0;
        end else begin
          waiting   = 1'b1;
          held_data = tdata_i;
          held_keep = tkeep_i;
          held_user = tuser_i;
          held_last = tlast_i;
        end
      end else begin
        waiting = 1'b0;
      end
    end

    // Backpressure
    if (hold) begin
      ready_q <= 1'b0;
    end else if (stall_left != 0) begin
      stall_left--;
      ready_q <= 1'b0;
    end else if (stall_percent != 0 && rand_range(0, 999) < stall_percent) begin
      stall_left = rand_range(1, stall_max);
      ready_q <= 1'b0;
    end else begin
      ready_q <= (ready_percent >= 100) || (rand_range(0, 99) < ready_percent);
    end
  end

endmodule
