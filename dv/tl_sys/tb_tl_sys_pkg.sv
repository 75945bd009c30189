// =============================================================================
// tb_tl_sys_pkg.sv : Types and AXI4 address rules of the system bench
// =============================================================================

package tb_tl_sys_pkg;

  import pyl_tb_scoreboard_pkg::*;

  // ===========================================================================
  // Geometry and codes
  // ===========================================================================
  localparam int unsigned SIDES      = 2;
  localparam int unsigned SIDE_A     = 0;
  localparam int unsigned SIDE_B     = 1;
  localparam int unsigned BUS_BYTES  = 64;
  localparam int unsigned BUS_W      = BUS_BYTES * 8;
  localparam int unsigned ID_W       = 8;
  localparam int unsigned ADDR_W     = 48;
  localparam int unsigned IDS        = 8;
  localparam int unsigned SPLIT_BEATS = 16;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR  = 2'd1;
  localparam logic [1:0] BURST_WRAP  = 2'd2;

  localparam logic [1:0] RESP_OKAY   = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // Message types at the slot streams
  localparam logic [3:0] MSG_P_WR    = 4'h0;
  localparam logic [3:0] MSG_P_DATA  = 4'h1;
  localparam logic [3:0] MSG_NP_WR   = 4'h4;
  localparam logic [3:0] MSG_NP_DATA = 4'h5;
  localparam logic [3:0] MSG_NP_RD   = 4'h6;
  localparam logic [3:0] MSG_CPL_WR  = 4'h8;
  localparam logic [3:0] MSG_CPL_RD  = 4'h9;
  localparam logic [3:0] MSG_INIT    = 4'hC;
  localparam logic [3:0] MSG_CREDIT  = 4'hD;

  typedef logic [BUS_W-1:0]     line_t;
  typedef logic [BUS_BYTES-1:0] mask_t;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    logic [1:0]      burst;
    bit              lock;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [3:0]      qos;
    bit              user;
  } ax_t;

  // One message seen at a slot stream, with the cycles in which its first and
  // last slot were first presented and taken
  typedef struct {
    logic [3:0]      kind;
    logic [127:0]    header;
    int unsigned     slots;
    longint unsigned start_valid;
    longint unsigned start_taken;
    longint unsigned end_valid;
    longint unsigned end_taken;
  } stream_msg_t;

  // ===========================================================================
  // Beat addresses and lanes
  // ===========================================================================
  function automatic longint unsigned beat_address(ax_t ax, int unsigned beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned address;
    bytes   = 64'd1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    case (ax.burst)
      BURST_FIXED: return ax.addr;
      BURST_WRAP: begin
        total   = bytes * longint'(ax.len + 1);
        lower   = ax.addr & ~(total - 1);
        address = aligned + longint'(beat) * bytes;
        if (address >= lower + total) address -= total;
        return address;
      end
      default: return (beat == 0) ? ax.addr : aligned + longint'(beat) * bytes;
    endcase
  endfunction

  // Valid byte lanes of one beat
  function automatic mask_t beat_lanes(ax_t ax, int unsigned beat);
    longint unsigned address;
    int unsigned     low;
    int unsigned     high;
    mask_t           lanes;
    address = beat_address(ax, beat);
    low     = int'(address % BUS_BYTES);
    high    = int'((address & ~((64'd1 << ax.size) - 1)) % BUS_BYTES) + (1 << ax.size) - 1;
    lanes   = '0;
    for (int unsigned b = low; b <= high; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  function automatic longint unsigned beat_line(ax_t ax, int unsigned beat);
    return beat_address(ax, beat) / BUS_BYTES;
  endfunction

  // Lowest and highest line that a burst touches
  function automatic void burst_lines(ax_t ax, output longint unsigned low,
                                      output longint unsigned high);
    longint unsigned line;
    low  = beat_line(ax, 0);
    high = low;
    for (int unsigned n = 1; n <= ax.len; n++) begin
      line = beat_line(ax, n);
      if (line < low) low = line;
      if (line > high) high = line;
    end
  endfunction

  // INCR bursts past 16 beats reach the far port as 16-beat transactions
  function automatic void split_burst(ax_t ax, ref ax_t parts[$]);
    ax_t             part;
    int unsigned     beats;
    longint unsigned bytes;
    parts.delete();
    beats = ax.len + 1;
    if (ax.burst != BURST_INCR || beats <= SPLIT_BEATS) begin
      parts.push_back(ax);
      return;
    end
    bytes = 64'd1 << ax.size;
    for (int unsigned k = 0; k * SPLIT_BEATS < beats; k++) begin
      part     = ax;
      part.len = ((beats - k * SPLIT_BEATS) < SPLIT_BEATS ? beats - k * SPLIT_BEATS :
                  SPLIT_BEATS) - 1;
      if (k != 0) part.addr = (ax.addr & ~(bytes - 1)) + longint'(k * SPLIT_BEATS) * bytes;
      parts.push_back(part);
    end
  endfunction

  // ===========================================================================
  // Memory contents before any write
  // ===========================================================================
  function automatic line_t initial_line(int unsigned side, longint unsigned line);
    line_t           value;
    logic [63:0]     word;
    for (int w = 0; w < BUS_BYTES / 8; w++) begin
      word = (64'(line) * 64'h9e3779b97f4a7c15) ^ (64'(w) * 64'hc2b2ae3d27d4eb4f) ^
             (64'(side + 1) << 56);
      word = word ^ (word >> 29);
      word = word * 64'hbf58476d1ce4e5b9;
      word = word ^ (word >> 32);
      value[64*w+:64] = word;
    end
    return value;
  endfunction

  // ===========================================================================
  // Transactions expected at each far manager port
  // ===========================================================================
  // Keyed by the fields that must arrive unchanged. A key counted in the lossy
  // map belongs to a session that has ended and may never arrive.
  int unsigned expected_a[string];
  int unsigned expected_b[string];
  int unsigned lossy_a[string];
  int unsigned lossy_b[string];
  longint unsigned far_seen[SIDES];

  function automatic string far_key(ax_t ax, bit read);
    return $sformatf("%s id %0d addr %0h len %0d size %0d burst %0d cache %0h prot %0h qos %0h user %0b",
                     read ? "AR" : "AW", read ? ax.id : 0, ax.addr, ax.len, ax.size, ax.burst,
                     ax.cache, ax.prot, ax.qos, ax.user);
  endfunction

  function automatic void far_expect(int unsigned side, string key);
    if (side == SIDE_A) begin
      if (expected_a.exists(key)) expected_a[key]++;
      else expected_a[key] = 1;
    end else begin
      if (expected_b.exists(key)) expected_b[key]++;
      else expected_b[key] = 1;
    end
  endfunction

  // Takes one expected arrival, and reports an arrival nobody sent
  function automatic void far_arrival(int unsigned side, string key);
    far_seen[side]++;
    if (side == SIDE_A) begin
      if (expected_a.exists(key)) begin
        if (--expected_a[key] == 0) expected_a.delete(key);
      end else if (lossy_a.exists(key)) begin
        if (--lossy_a[key] == 0) lossy_a.delete(key);
      end else sb_error($sformatf("far port A: unexpected or duplicate %s", key));
    end else begin
      if (expected_b.exists(key)) begin
        if (--expected_b[key] == 0) expected_b.delete(key);
      end else if (lossy_b.exists(key)) begin
        if (--lossy_b[key] == 0) lossy_b.delete(key);
      end else sb_error($sformatf("far port B: unexpected or duplicate %s", key));
    end
  endfunction

  // Every transaction still expected may now be lost
  function automatic void far_make_lossy();
    foreach (expected_a[key]) begin
      if (lossy_a.exists(key)) lossy_a[key] += expected_a[key];
      else lossy_a[key] = expected_a[key];
    end
    foreach (expected_b[key]) begin
      if (lossy_b.exists(key)) lossy_b[key] += expected_b[key];
      else lossy_b[key] = expected_b[key];
    end
    expected_a.delete();
    expected_b.delete();
  endfunction

  // One expected arrival may now be lost
  function automatic void far_forgive(int unsigned side, string key);
    if (side == SIDE_A && expected_a.exists(key)) begin
      if (--expected_a[key] == 0) expected_a.delete(key);
      if (lossy_a.exists(key)) lossy_a[key]++;
      else lossy_a[key] = 1;
    end else if (side == SIDE_B && expected_b.exists(key)) begin
      if (--expected_b[key] == 0) expected_b.delete(key);
      if (lossy_b.exists(key)) lossy_b[key]++;
      else lossy_b[key] = 1;
    end
  endfunction

  function automatic int unsigned far_outstanding();
    int unsigned total;
    total = 0;
    foreach (expected_a[key]) total += expected_a[key];
    foreach (expected_b[key]) total += expected_b[key];
    return total;
  endfunction

  function automatic int unsigned far_missing(int unsigned side);
    int unsigned total;
    string       shown;
    total = 0;
    if (side == SIDE_A) begin
      foreach (expected_a[key]) begin
        total += expected_a[key];
        shown = key;
      end
    end else begin
      foreach (expected_b[key]) begin
        total += expected_b[key];
        shown = key;
      end
    end
    if (total != 0) $display("INFO far port %s: %0d transactions missing, one is %s",
                             side == SIDE_A ? "A" : "B", total, shown);
    return total;
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  // A state of zero would stay at zero, so it restarts from a constant
  function automatic logic [63:0] xorshift(inout logic [63:0] state);
    if (state == 0) state = 64'h853c49e6748fea9b;
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

endpackage
