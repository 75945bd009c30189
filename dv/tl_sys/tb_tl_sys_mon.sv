// =============================================================================
// tb_tl_sys_mon.sv : Message monitor of one slot stream
// =============================================================================

module tb_tl_sys_mon
  import tb_tl_sys_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter string NAME = "stream"
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [63:0]          cycle_i,
  input  logic [BUS_W-1:0]     tdata_i,
  input  logic [BUS_BYTES-1:0] tkeep_i,
  input  logic [4:0]           tuser_i,
  input  logic                 tlast_i,
  input  logic                 tvalid_i,
  input  logic                 tready_i
);

  localparam int unsigned BEAT_SLOTS = 4;
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned ABORT_BIT  = 4;

  // ===========================================================================
  // Record
  // ===========================================================================
  stream_msg_t        messages[$];
  bit              recording;
  longint unsigned starts[16];
  longint unsigned last_start;
  longint unsigned last_end;
  longint unsigned slots_taken;
  longint unsigned aborts;
  longint unsigned stall_cycles;
  longint unsigned beats_taken;
  longint unsigned packed_beats;
  longint unsigned empty_cycles;

  stream_msg_t        current;
  int unsigned     remaining;
  bit              valid_q;
  longint unsigned valid_since;

  initial begin
    recording   = 1'b0;
    last_start  = 0;
    last_end    = 0;
    slots_taken = 0;
    aborts      = 0;
    stall_cycles = 0;
    beats_taken  = 0;
    packed_beats = 0;
    empty_cycles = 0;
    remaining   = 0;
    valid_q     = 1'b0;
    valid_since = 0;
    foreach (starts[k]) starts[k] = 0;
  end

  function automatic void clear();
    messages.delete();
    foreach (starts[k]) starts[k] = 0;
  endfunction

  function automatic void show();
    foreach (messages[i]) begin
      $display("INFO %s: type %0h header %032h, slots %0d, first slot at %0d", NAME,
               messages[i].kind, messages[i].header, messages[i].slots, messages[i].start_valid);
    end
  endfunction

  function automatic longint unsigned started_since(longint unsigned from);
    longint unsigned total;
    total = 0;
    foreach (messages[i]) if (messages[i].start_valid >= from) total++;
    if (remaining != 0 && current.start_valid >= from) total++;
    return total;
  endfunction

  // First recorded message of a kind that started at or after a cycle
  function automatic bit find(logic [3:0] kind, longint unsigned from, output stream_msg_t found);
    foreach (messages[i]) begin
      if (messages[i].kind == kind && messages[i].start_valid >= from) begin
        found = messages[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Parse on every handshake
  // ===========================================================================
  always @(posedge clk_i) begin
    int unsigned kept;
    logic [7:0]  head;
    if (!rst_ni) begin
      remaining = 0;
      valid_q   = 1'b0;
    end else begin
      if (tvalid_i && !valid_q) valid_since = cycle_i;
      if (tvalid_i && !tready_i) stall_cycles++;
      if (!tvalid_i) empty_cycles++;
      if (tvalid_i && tready_i) begin
        kept = 0;
        for (int s = 0; s < BEAT_SLOTS; s++) if (tkeep_i[SLOT_BYTES*s]) kept = s + 1;
        beats_taken++;
        if (remaining != 0 && remaining < kept && tuser_i[remaining]) packed_beats++;
        if (tuser_i[ABORT_BIT]) begin
          if (remaining != 0) aborts++;
          remaining = 0;
        end
        for (int s = 0; s < kept; s++) begin
          slots_taken++;
          if (tuser_i[s]) begin
            if (remaining != 0) sb_error($sformatf("%s: message start inside a message", NAME));
            head                = tdata_i[128*s+:8];
            current.kind        = head[7:4];
            current.header      = tdata_i[128*s+:128];
            current.slots       = head[3:0] + 1;
            current.start_valid = valid_since;
            current.start_taken = cycle_i;
            remaining           = current.slots;
            starts[current.kind]++;
            last_start = cycle_i;
          end else if (remaining == 0) begin
            sb_error($sformatf("%s: slot outside a message", NAME));
            continue;
          end
          remaining--;
          if (remaining == 0) begin
            current.end_valid = valid_since;
            current.end_taken = cycle_i;
            last_end          = cycle_i;
            if (recording) messages.push_back(current);
          end
        end
      end
      valid_q = tvalid_i && !tready_i;
    end
  end

endmodule
