// =============================================================================
// pyl_gate_axis_src.sv : AXI4-Stream slot source of the gate-level bench
// =============================================================================

`timescale 1ns / 1ps

module pyl_gate_axis_src
  import pyl_pkg::*;
  import pyl_gate_pkg::*;
#(
  parameter int unsigned DIR = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  output logic [AXIS_DATA_W-1:0]    tdata_o,
  output logic [AXIS_KEEP_W-1:0]    tkeep_o,
  output logic [AXIS_TX_USER_W-1:0] tuser_o,
  output logic                      tlast_o,
  output logic                      tvalid_o,
  input  logic                      tready_i
);

  logic [31:0] seed;
  int unsigned limit;
  int unsigned gap_percent;
  int unsigned partial_percent;
  logic [63:0] rng;

  int unsigned next_id;
  int unsigned next_slot;
  int unsigned beat_ends;
  int unsigned accepted;
  logic        tready_s;

  initial begin
    seed            = 32'd1;
    limit           = 0;
    gap_percent     = 10;
    partial_percent = 20;
    rng             = 64'h2545f4914f6cdd1d ^ (64'(DIR + 1) << 40);
    next_id         = 0;
    next_slot       = 0;
    beat_ends       = 0;
    accepted        = 0;
    tdata_o         = '0;
    tkeep_o         = '0;
    tuser_o         = '0;
    tlast_o         = 1'b0;
    tvalid_o        = 1'b0;
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return low + int'(rng % 64'(high - low + 1));
  endfunction

  task automatic set_seed(input logic [31:0] value);
    seed = value;
    rng  = mix64({value, 32'(DIR)});
  endtask

  // Raise the number of messages to send
  task automatic start(input int unsigned messages);
    limit = messages;
  endtask

  function automatic bit done();
    return accepted >= limit;
  endfunction

  // ===========================================================================
  // Beat building
  // ===========================================================================
  task automatic build_beat();
    logic [AXIS_DATA_W-1:0]    data;
    logic [AXIS_KEEP_W-1:0]    keep;
    logic [AXIS_TX_USER_W-1:0] user;
    logic                      last;
    int unsigned               target;
    int unsigned               count;

    data      = '0;
    keep      = '0;
    user      = '0;
    last      = 1'b0;
    count     = 0;
    beat_ends = 0;
    target    = (rand_range(0, 99) < partial_percent) ? rand_range(1, BEAT_SLOTS) : BEAT_SLOTS;
    while (count < target && next_id < limit) begin
      data[SLOT_W*count+:SLOT_W]         = msg_slot(seed, DIR, next_id, next_slot);
      keep[SLOT_BYTES*count+:SLOT_BYTES] = '1;
      user[count]                        = (next_slot == 0);
      next_slot++;
      last = (next_slot == msg_len(seed, DIR, next_id));
      if (last) begin
        next_slot = 0;
        next_id++;
        beat_ends++;
      end
      count++;
    end

    tdata_o  <= data;
    tkeep_o  <= keep;
    tuser_o  <= user;
    tlast_o  <= last;
    tvalid_o <= (count != 0);
  endtask

  // ===========================================================================
  // Source process
  // ===========================================================================
  // Outputs of the link are sampled mid-cycle, where the zero-delay netlist has
  // settled, and used at the next rising edge.
  always @(negedge clk_i) tready_s = tready_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (tvalid_o && tready_s) begin
        accepted += beat_ends;
        beat_ends = 0;
      end
      if (!tvalid_o || tready_s) begin
        if (next_id < limit && rand_range(0, 99) >= gap_percent) begin
          build_beat();
        end else begin
          tvalid_o <= 1'b0;
          beat_ends = 0;
        end
      end
    end
  end

endmodule
