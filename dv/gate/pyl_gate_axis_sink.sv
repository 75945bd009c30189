// =============================================================================
// pyl_gate_axis_sink.sv : AXI4-Stream slot sink and checker
// =============================================================================

`timescale 1ns / 1ps

module pyl_gate_axis_sink
  import pyl_pkg::*;
  import pyl_gate_pkg::*;
#(
  parameter int unsigned DIR = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [AXIS_DATA_W-1:0]    tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    tkeep_i,
  input  logic [AXIS_RX_USER_W-1:0] tuser_i,
  input  logic                      tlast_i,
  input  logic                      tvalid_i,
  output logic                      tready_o
);

  localparam int unsigned MAX_REPORTED = 10;

  logic [31:0] seed;
  int unsigned ready_percent;
  logic [63:0] rng;

  int unsigned received;
  int unsigned slots;
  int unsigned errors;
  bit          in_message;
  int unsigned slot_index;
  int unsigned length;

  logic [AXIS_DATA_W-1:0]    tdata_s;
  logic [AXIS_KEEP_W-1:0]    tkeep_s;
  logic [AXIS_RX_USER_W-1:0] tuser_s;
  logic                      tlast_s;
  logic                      tvalid_s;
  logic                      waiting;
  logic [AXIS_DATA_W-1:0]    held_data;
  logic [AXIS_KEEP_W-1:0]    held_keep;
  logic [AXIS_RX_USER_W-1:0] held_user;
  logic                      held_last;

  initial begin
    seed          = 32'd1;
    ready_percent = 90;
    rng           = 64'h9e3779b97f4a7c15 ^ (64'(DIR + 1) << 36);
    received      = 0;
    slots         = 0;
    errors        = 0;
    in_message    = 1'b0;
    slot_index    = 0;
    length        = 0;
    tready_o      = 1'b0;
    tvalid_s      = 1'b0;
    waiting       = 1'b0;
  end

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return low + int'(rng % 64'(high - low + 1));
  endfunction

  task automatic set_seed(input logic [31:0] value);
    seed = value;
    rng  = mix64({value, 32'(DIR + 2)});
  endtask

  task automatic error(input string text);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR %0t: sink %0d: %s", $time, DIR, text);
  endtask

  // ===========================================================================
  // Beat check against the rebuilt messages
  // ===========================================================================
  task automatic take_beat();
    int unsigned       kept;
    bit                ends;
    logic [15:0]       group;
    logic [SLOT_W-1:0] expected;

    if (tuser_s[AXIS_ABORT_BIT] !== 1'b0) begin
      error($sformatf("abort bit %b on a link that never restarts", tuser_s[AXIS_ABORT_BIT]));
      return;
    end

    // Keep is a prefix of whole slots
    kept = 0;
    for (int unsigned s = 0; s < BEAT_SLOTS; s++) begin
      group = tkeep_s[SLOT_BYTES*s+:SLOT_BYTES];
      if (group === '1 && kept == s) kept++;
      else if (group !== '0) kept = BEAT_SLOTS + 1;
    end
    if (kept == 0 || kept > BEAT_SLOTS) begin
      error($sformatf("TKEEP %h is not a prefix of 1 to 4 whole slots", tkeep_s));
      return;
    end
    for (int unsigned s = kept; s < BEAT_SLOTS; s++) begin
      if (tuser_s[s] !== 1'b0) error($sformatf("start mark %b on dropped slot %0d", tuser_s[s], s));
    end

    ends = 1'b0;
    for (int unsigned s = 0; s < kept; s++) begin
      if (tuser_s[s] !== !in_message) begin
        error($sformatf("start mark %b on slot %0d of message %0d, slot %0d", tuser_s[s], s,
                        received, slot_index));
      end
      if (!in_message) begin
        in_message = 1'b1;
        slot_index = 0;
        length     = msg_len(seed, DIR, received);
      end
      expected = msg_slot(seed, DIR, received, slot_index);
      if (tdata_s[SLOT_W*s+:SLOT_W] !== expected) begin
        error($sformatf("message %0d slot %0d: %h, expected %h", received, slot_index,
                        tdata_s[SLOT_W*s+:SLOT_W], expected));
      end
      slot_index++;
      slots++;
      ends = (slot_index == length);
      if (ends) begin
        in_message = 1'b0;
        received++;
      end
    end
    if (tlast_s !== ends) begin
      error($sformatf("TLAST %b, but the last kept slot %s a message", tlast_s,
                      ends ? "ends" : "does not end"));
    end
  endtask

  // ===========================================================================
  // Sink process
  // ===========================================================================
  always @(negedge clk_i) begin
    tdata_s  = tdata_i;
    tkeep_s  = tkeep_i;
    tuser_s  = tuser_i;
    tlast_s  = tlast_i;
    tvalid_s = tvalid_i;
  end

  always @(posedge clk_i) begin
    // Held beat stays stable until taken
    if (rst_ni && waiting) begin
      if (tvalid_s !== 1'b1) error("TVALID dropped before TREADY");
      else if (tdata_s !== held_data || tkeep_s !== held_keep || tuser_s !== held_user ||
               tlast_s !== held_last)
        error("beat changed before TREADY");
    end

    waiting = 1'b0;
    if (rst_ni && tvalid_s === 1'b1) begin
      if (tready_o) begin
        take_beat();
      end else begin
        waiting   = 1'b1;
        held_data = tdata_s;
        held_keep = tkeep_s;
        held_user = tuser_s;
        held_last = tlast_s;
      end
    end
    tready_o <= rst_ni && rand_range(0, 99) < ready_percent;
  end

endmodule
