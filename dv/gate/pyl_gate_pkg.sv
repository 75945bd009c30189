// =============================================================================
// pyl_gate_pkg.sv : Message contents of the gate-level bench
// =============================================================================

package pyl_gate_pkg;

  import pyl_pkg::*;

  // ===========================================================================
  // Layout
  // ===========================================================================
  localparam int unsigned DIR_AB  = 0;
  localparam int unsigned DIR_BA  = 1;
  localparam int unsigned ID_BYTE = 1;

  // Icarus misreads $isunknown of part-selects and concatenations, so this
  // reduction, unknown exactly when a bit is, is used instead
  function automatic bit unknown(input logic [AXIS_DATA_W-1:0] value);
    return (^value) === 1'bx;
  endfunction

  // Contents are a function of seed, direction, message id and slot, so the
  // sink rebuilds what the source sent without a queue
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9e3779b97f4a7c15;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [63:0] msg_key(input logic [31:0] seed, input int unsigned dir,
                                          input logic [31:0] id);
    return mix64({seed, 32'h0} ^ (64'(dir) << 62) ^ 64'(id));
  endfunction

  function automatic int unsigned msg_len(input logic [31:0] seed, input int unsigned dir,
                                          input logic [31:0] id);
    return 1 + int'(msg_key(seed, dir, id) % MSG_MAX_SLOTS);
  endfunction

  function automatic logic [SLOT_W-1:0] msg_slot(input logic [31:0] seed, input int unsigned dir,
                                                 input logic [31:0] id, input int unsigned slot);
    logic [63:0]       key;
    logic [SLOT_W-1:0] data;
    key  = msg_key(seed, dir, id);
    data = {mix64(key ^ 64'(2 * slot + 1)), mix64(key ^ 64'(2 * slot + 2))};

    // Length field and id in the first slot
    if (slot == 0) begin
      data[7:0]              = {4'(dir + 1), 4'(msg_len(seed, dir, id) - 1)};
      data[8*ID_BYTE+:32]    = id;
    end
    return data;
  endfunction

endpackage
