// =============================================================================
// pyl_tb_phy_channel.sv : PHY and channel model between two ends
// =============================================================================

module pyl_tb_phy_channel
  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter int unsigned MAX_DELAY = 1024
) (
  input  logic                          clk_i,
  input  logic [63:0]                   cycle_i,

  // End A
  input  logic                          a_rst_ni,
  input  logic [LANES-1:0][LANE_W-1:0]  a_tx_data_i,
  input  lane_mask_t                    a_tx_valid_i,
  output logic [LANES-1:0][LANE_W-1:0]  a_rx_data_o,
  output lane_mask_t                    a_rx_valid_o,
  input  lane_mask_t                    a_lane_en_i,
  output lane_mask_t                    a_lane_ready_o,
  input  logic                          a_eidle_req_i,
  output logic                          a_eidle_ack_o,

  // End B
  input  logic                          b_rst_ni,
  input  logic [LANES-1:0][LANE_W-1:0]  b_tx_data_i,
  input  lane_mask_t                    b_tx_valid_i,
  output logic [LANES-1:0][LANE_W-1:0]  b_rx_data_o,
  output lane_mask_t                    b_rx_valid_o,
  input  lane_mask_t                    b_lane_en_i,
  output lane_mask_t                    b_lane_ready_o,
  input  logic                          b_eidle_req_i,
  output logic                          b_eidle_ack_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================
  localparam int unsigned ENDS       = 2;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned CODEWORDS  = 3;

  typedef logic [LANES-1:0][LANE_W-1:0] lanes_t;

  typedef enum int unsigned {
    STUCK_NONE,
    STUCK_DATA,
    STUCK_VALID
  } stuck_e;

  typedef struct packed {
    logic [31:0] flit;
    logic [7:0]  index;
    logic [7:0]  value;
  } inject_t;

  // One symbol error in codeword 1, or one value at two bytes of codeword 1,
  // which leaves S0 at zero and so is uncorrectable whatever the flit holds
  localparam int unsigned SYMBOL_BYTE  = 100;
  localparam int unsigned UNCORR_FIRST = 10;
  localparam int unsigned UNCORR_NEXT  = 13;
  localparam int unsigned TRACE_PLAN   = 3;

  // ===========================================================================
  // Configuration, per end and per direction (direction d leaves end d)
  // ===========================================================================
  int unsigned     ready_latency[ENDS];
  int unsigned     ack_latency[ENDS];
  int unsigned     wake_time[ENDS];
  int unsigned     delay[ENDS];
  real             byte_error_rate[ENDS];
  real             flit_error_rate[ENDS];
  bit              fec_safe[ENDS];
  stuck_e          stuck_mode[ENDS];
  int unsigned     stuck_lane[ENDS];
  logic [63:0]     stuck_value[ENDS];
  longint unsigned stuck_from[ENDS];
  longint unsigned stuck_until[ENDS];
  int unsigned     corrupt_payload[ENDS];
  inject_t         inject_q0[$];
  inject_t         inject_q1[$];
  seq_fault_e      trace_plan[ENDS][TRACE_PLAN];
  logic [63:0]     rng[ENDS];

  // ===========================================================================
  // Statistics
  // ===========================================================================
  longint unsigned flits[ENDS];
  longint unsigned flits_of_type[ENDS][4];
  longint unsigned corrupted_flits[ENDS];
  longint unsigned byte_errors[ENDS];
  longint unsigned safe_skips[ENDS];
  longint unsigned codeword_flits[ENDS][CODEWORDS];
  longint unsigned violations[ENDS];
  longint unsigned valid_cycles[ENDS];
  longint unsigned last_payload_start[ENDS];
  longint unsigned payload_gap_max[ENDS];
  bit              payload_gap_armed[ENDS];

  // Every transmission of one traced payload flit per direction
  bit              trace_armed[ENDS];
  bit              trace_active[ENDS];
  logic [9:0]      trace_seq[ENDS];
  longint unsigned trace_start0[$];
  longint unsigned trace_start1[$];
  int unsigned     trace_lanes0[$];
  int unsigned     trace_lanes1[$];

  // ===========================================================================
  // Model state
  // ===========================================================================
  lanes_t          tx_data[ENDS];
  lane_mask_t      tx_valid[ENDS];
  lane_mask_t      lane_en[ENDS];
  logic            eidle_req[ENDS];
  logic            end_rst_n[ENDS];
  lane_mask_t      ready_q[ENDS];
  int unsigned     ready_count[ENDS][LANES];
  logic            ack_q[ENDS];
  int unsigned     ack_count[ENDS];

  lanes_t          line_data[ENDS][MAX_DELAY];
  lane_mask_t      line_valid[ENDS][MAX_DELAY];
  int unsigned     write_ptr;
  lanes_t          rx_data_q[ENDS];
  lane_mask_t      rx_valid_q[ENDS];

  // Transmit framing per direction
  bit              in_flit[ENDS];
  bit              wait_idle[ENDS];
  lane_mask_t      flit_pattern[ENDS];
  int unsigned     flit_cycle[ENDS];
  int unsigned     flit_cycles[ENDS];
  bit              flit_corrupt[ENDS];
  logic [2:0]      flit_codewords[ENDS];
  longint unsigned error_countdown[ENDS];

  assign tx_data[0]   = a_tx_data_i;
  assign tx_data[1]   = b_tx_data_i;
  assign tx_valid[0]  = a_tx_valid_i;
  assign tx_valid[1]  = b_tx_valid_i;
  assign lane_en[0]   = a_lane_en_i;
  assign lane_en[1]   = b_lane_en_i;
  assign eidle_req[0] = a_eidle_req_i;
  assign eidle_req[1] = b_eidle_req_i;
  assign end_rst_n[0] = a_rst_ni;
  assign end_rst_n[1] = b_rst_ni;

  // Ready falls at once with the enable
  assign a_lane_ready_o = ready_q[0] & a_lane_en_i;
  assign b_lane_ready_o = ready_q[1] & b_lane_en_i;
  assign a_eidle_ack_o  = ack_q[0];
  assign b_eidle_ack_o  = ack_q[1];
  assign a_rx_data_o    = rx_data_q[0];
  assign a_rx_valid_o   = rx_valid_q[0];
  assign b_rx_data_o    = rx_data_q[1];
  assign b_rx_valid_o   = rx_valid_q[1];

  initial begin
    write_ptr = 0;
    for (int e = 0; e < ENDS; e++) begin
      ready_latency[e]      = 20;
      ack_latency[e]        = 4;
      wake_time[e]          = 40;
      delay[e]              = (e == 0) ? 33 : 34;
      byte_error_rate[e]    = 0.0;
      flit_error_rate[e]    = 0.0;
      fec_safe[e]           = 1'b0;
      stuck_mode[e]         = STUCK_NONE;
      stuck_lane[e]         = 0;
      stuck_value[e]        = '0;
      stuck_from[e]         = 0;
      stuck_until[e]        = 0;
      corrupt_payload[e]    = 0;
      rng[e]                = 64'h853c49e6748fea9b + 64'(e);
      ready_q[e]            = '0;
      ack_q[e]              = 1'b0;
      ack_count[e]          = 0;
      rx_data_q[e]          = '0;
      rx_valid_q[e]         = '0;
      in_flit[e]            = 1'b0;
      wait_idle[e]          = 1'b0;
      flit_pattern[e]       = '0;
      flit_cycle[e]         = 0;
      flit_cycles[e]        = 0;
      flit_corrupt[e]       = 1'b0;
      flit_codewords[e]     = '0;
      error_countdown[e]    = 64'hffff_ffff_ffff_ffff;
      payload_gap_armed[e]  = 1'b0;
      trace_armed[e]        = 1'b0;
      trace_active[e]       = 1'b0;
      trace_seq[e]          = '0;
      for (int k = 0; k < TRACE_PLAN; k++) trace_plan[e][k] = SEQ_CLEAN;
      for (int l = 0; l < LANES; l++) ready_count[e][l] = 0;
      for (int i = 0; i < MAX_DELAY; i++) begin
        line_data[e][i]  = '0;
        line_valid[e][i] = '0;
      end
    end
    clear_stats();
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  function automatic logic [63:0] rand64(int unsigned d);
    logic [63:0] x;
    x = rng[d];
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng[d] = x;
    return x;
  endfunction

  function automatic real rand_unit(int unsigned d);
    return real'(rand64(d) >> 11) / 9007199254740992.0;
  endfunction

  function automatic logic [7:0] rand_nonzero_byte(int unsigned d);
    logic [7:0] value;
    value = rand64(d) % 255;
    return value + 8'd1;
  endfunction

  // Bytes until the next error, geometric with the set rate
  function automatic longint unsigned draw_gap(int unsigned d);
    real u;
    if (byte_error_rate[d] <= 0.0) return 64'hffff_ffff_ffff_ffff;
    if (byte_error_rate[d] >= 1.0) return 0;
    u = rand_unit(d);
    if (u <= 0.0) u = 1.0e-300;
    return longint'($floor($ln(u) / $ln(1.0 - byte_error_rate[d])));
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================
  task automatic seed(input longint unsigned value);
    for (int d = 0; d < ENDS; d++) begin
      rng[d] = 64'h853c49e6748fea9b ^ (value * 64'hbf58476d1ce4e5b9) ^ (64'(d + 1) << 48);
      if (rng[d] == 0) rng[d] = 64'h1;
      error_countdown[d] = draw_gap(d);
    end
  endtask

  task automatic set_errors(input int unsigned d, input real byte_rate, input real flit_rate,
                            input bit safe);
    byte_error_rate[d] = byte_rate;
    flit_error_rate[d] = flit_rate;
    fec_safe[d]        = safe;
    error_countdown[d] = draw_gap(d);
  endtask

  task automatic set_stuck_data(input int unsigned d, input int unsigned lane,
                                input logic [63:0] value, input longint unsigned cycles);
    stuck_mode[d]  = STUCK_DATA;
    stuck_lane[d]  = lane;
    stuck_value[d] = value;
    stuck_from[d]  = cycle_i;
    stuck_until[d] = cycle_i + cycles;
  endtask

  task automatic set_stuck_valid(input int unsigned d, input int unsigned lane,
                                 input longint unsigned cycles);
    stuck_mode[d]  = STUCK_VALID;
    stuck_lane[d]  = lane;
    stuck_from[d]  = cycle_i;
    stuck_until[d] = cycle_i + cycles;
  endtask

  task automatic clear_stuck(input int unsigned d);
    stuck_mode[d] = STUCK_NONE;
  endtask

  // XOR value into flit byte index of flit number flit (counted from 0 per direction)
  task automatic inject(input int unsigned d, input longint unsigned flit, input int unsigned index,
                        input logic [7:0] value);
    inject_t entry;
    entry.flit  = 32'(flit);
    entry.index = 8'(index);
    entry.value = value;
    if (d == 0) inject_q0.push_back(entry);
    else inject_q1.push_back(entry);
  endtask

  task automatic corrupt_next_payload(input int unsigned d, input int unsigned count);
    corrupt_payload[d] += count;
  endtask

  // The next payload flit is traced by its sequence number. Its first three
  // transmissions get the faults given, later ones go clean.
  task automatic trace_next_payload(input int unsigned d, input seq_fault_e first,
                                    input seq_fault_e second = SEQ_CLEAN,
                                    input seq_fault_e third = SEQ_CLEAN);
    trace_armed[d]     = 1'b1;
    trace_active[d]    = 1'b0;
    trace_plan[d][0]   = first;
    trace_plan[d][1]   = second;
    trace_plan[d][2]   = third;
    if (d == 0) begin
      trace_start0.delete();
      trace_lanes0.delete();
    end else begin
      trace_start1.delete();
      trace_lanes1.delete();
    end
  endtask

  function automatic int unsigned trace_count(input int unsigned d);
    return (d == 0) ? trace_start0.size() : trace_start1.size();
  endfunction

  function automatic longint unsigned trace_start(input int unsigned d, input int unsigned k);
    return (d == 0) ? trace_start0[k] : trace_start1[k];
  endfunction

  function automatic int unsigned trace_lanes(input int unsigned d, input int unsigned k);
    return (d == 0) ? trace_lanes0[k] : trace_lanes1[k];
  endfunction

  task automatic arm_payload_gap(input int unsigned d);
    payload_gap_max[d]    = 0;
    last_payload_start[d] = cycle_i;
    payload_gap_armed[d]  = 1'b1;
  endtask

  task automatic disarm_payload_gap(input int unsigned d);
    payload_gap_armed[d] = 1'b0;
  endtask

  function automatic void clear_stats();
    for (int d = 0; d < ENDS; d++) begin
      flits[d]           = 0;
      corrupted_flits[d] = 0;
      byte_errors[d]     = 0;
      safe_skips[d]      = 0;
      violations[d]      = 0;
      valid_cycles[d]    = 0;
      payload_gap_max[d] = 0;
      for (int t = 0; t < 4; t++) flits_of_type[d][t] = 0;
      for (int c = 0; c < CODEWORDS; c++) codeword_flits[d][c] = 0;
    end
  endfunction

  function automatic void violation(int unsigned d, string text);
    violations[d]++;
    if (violations[d] <= 5) begin
      sb_error($sformatf("PHY %s cycle %0d: %s", d == 0 ? "A tx" : "B tx", cycle_i, text));
    end
  endfunction

  function automatic bit pattern_ok(lane_mask_t pattern);
    return pattern == 8'hff || pattern == 8'h0f || pattern == 8'h03;
  endfunction

  function automatic int unsigned pattern_cycles(lane_mask_t pattern);
    case (pattern)
      8'hff:   return 4;
      8'h0f:   return 8;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned pattern_lanes(lane_mask_t pattern);
    case (pattern)
      8'hff:   return 8;
      8'h0f:   return 4;
      default: return 2;
    endcase
  endfunction

  // ===========================================================================
  // Transmit side of one direction
  // ===========================================================================
  function automatic void apply_injections(int unsigned d, inout lanes_t data, input int unsigned lanes,
                                           input int unsigned cycle_in_flit);
    int unsigned base;
    int unsigned index;
    int unsigned size;
    inject_t     entry;
    base = cycle_in_flit * lanes * LANE_BYTES;
    size = (d == 0) ? inject_q0.size() : inject_q1.size();
    for (int i = size - 1; i >= 0; i--) begin
      entry = (d == 0) ? inject_q0[i] : inject_q1[i];
      if (longint'(entry.flit) != flits[d] - 1) continue;
      index = entry.index;
      if (index < base || index >= base + lanes * LANE_BYTES) continue;
      data[(index-base)/LANE_BYTES][8*((index-base)%LANE_BYTES)+:8] ^= entry.value;
      byte_errors[d]++;
      if (d == 0) inject_q0.delete(i);
      else inject_q1.delete(i);
    end
  endfunction

  function automatic void apply_byte_errors(int unsigned d, inout lanes_t data, input int unsigned lanes,
                                            input int unsigned cycle_in_flit);
    longint unsigned bytes;
    int unsigned     offset;
    int unsigned     index;
    int unsigned     codeword;
    bytes  = lanes * LANE_BYTES;
    offset = 0;
    while (error_countdown[d] < bytes - offset) begin
      offset   += int'(error_countdown[d]);
      index    = cycle_in_flit * lanes * LANE_BYTES + offset;
      codeword = index % CODEWORDS;
      if (fec_safe[d] && flit_codewords[d][codeword]) begin
        safe_skips[d]++;
      end else begin
        data[offset/LANE_BYTES][8*(offset%LANE_BYTES)+:8] ^= rand_nonzero_byte(d);
        if (!flit_codewords[d][codeword]) codeword_flits[d][codeword]++;
        flit_codewords[d][codeword] = 1'b1;
        byte_errors[d]++;
      end
      offset++;
      error_countdown[d] = draw_gap(d);
    end
    error_countdown[d] -= bytes - offset;
  endfunction

  // Whole-flit corruption hits the header and a random eighth of the rest
  function automatic void apply_corruption(int unsigned d, inout lanes_t data, input int unsigned lanes,
                                           input int unsigned cycle_in_flit);
    for (int unsigned l = 0; l < lanes; l++) begin
      for (int unsigned b = 0; b < LANE_BYTES; b++) begin
        if ((cycle_in_flit == 0 && l == 0) || rand64(d) % 8 == 0) begin
          data[l][8*b+:8] ^= rand_nonzero_byte(d);
        end
      end
    end
  endfunction

  // Fault of a traced flit, chosen when the flit starts
  function automatic void trace_flit(int unsigned d, logic [9:0] seq, int unsigned lanes);
    seq_fault_e fault;
    inject_t    entry;
    int unsigned k;
    if (trace_armed[d]) begin
      trace_armed[d]  = 1'b0;
      trace_active[d] = 1'b1;
      trace_seq[d]    = seq;
    end
    if (!trace_active[d] || seq != trace_seq[d]) return;
    k     = trace_count(d);
    fault = (k < TRACE_PLAN) ? trace_plan[d][k] : SEQ_CLEAN;
    if (d == 0) begin
      trace_start0.push_back(cycle_i);
      trace_lanes0.push_back(lanes);
    end else begin
      trace_start1.push_back(cycle_i);
      trace_lanes1.push_back(lanes);
    end
    entry.flit = 32'(flits[d] - 1);
    case (fault)
      SEQ_CORRUPT: flit_corrupt[d] = 1'b1;
      SEQ_SYMBOL: begin
        entry.index = 8'(SYMBOL_BYTE);
        entry.value = rand_nonzero_byte(d);
        push_injection(d, entry);
      end
      SEQ_UNCORR: begin
        entry.value = rand_nonzero_byte(d);
        entry.index = 8'(UNCORR_FIRST);
        push_injection(d, entry);
        entry.index = 8'(UNCORR_NEXT);
        push_injection(d, entry);
      end
      default: ;
    endcase
  endfunction

  function automatic void push_injection(int unsigned d, inject_t entry);
    if (d == 0) inject_q0.push_back(entry);
    else inject_q1.push_back(entry);
  endfunction

  function automatic void transmit(int unsigned d, output lanes_t data, output lane_mask_t valid);
    lane_mask_t  pattern;
    lane_mask_t  usable;
    int unsigned lanes;
    int unsigned ftype;

    data    = tx_data[d];
    pattern = tx_valid[d];
    usable  = lane_en[d] & ready_q[d];
    valid   = pattern;

    // Transmitter rules
    if (pattern != '0) begin
      valid_cycles[d]++;
      if (eidle_req[d] || ack_q[d]) violation(d, "valid while in electrical idle");
      if ((pattern & ~usable) != '0) begin
        violation(d, $sformatf("valid %02h on lanes not enabled and ready (%02h)", pattern, usable));
      end
    end

    // A reset cuts the flit in progress, which is not a transmitter fault
    if (!end_rst_n[d]) begin
      in_flit[d]   = 1'b0;
      wait_idle[d] = 1'b0;
    end

    // Framing
    if (in_flit[d]) begin
      if (pattern != flit_pattern[d]) begin
        violation(d, $sformatf("valid pattern %02h inside a flit of %02h", pattern, flit_pattern[d]));
        in_flit[d]   = 1'b0;
        wait_idle[d] = (pattern != '0);
      end
    end
    if (!in_flit[d] && pattern == '0) wait_idle[d] = 1'b0;
    if (!in_flit[d] && !wait_idle[d] && pattern != '0) begin
      if (!pattern_ok(pattern)) begin
        violation(d, $sformatf("invalid valid pattern %02h", pattern));
        wait_idle[d] = 1'b1;
      end else begin
        in_flit[d]         = 1'b1;
        flit_pattern[d]    = pattern;
        flit_cycle[d]      = 0;
        flit_cycles[d]     = pattern_cycles(pattern);
        flit_codewords[d]  = '0;
        flits[d]++;
        ftype = int'(data[0][1:0]);
        flits_of_type[d][ftype]++;
        flit_corrupt[d] = (flit_error_rate[d] > 0.0) && (rand_unit(d) < flit_error_rate[d]);
        if (ftype == FLIT_PAYLOAD && corrupt_payload[d] != 0) begin
          corrupt_payload[d]--;
          flit_corrupt[d] = 1'b1;
        end
        if (ftype == FLIT_PAYLOAD) trace_flit(d, data[0][11:2], pattern_lanes(pattern));
        if (flit_corrupt[d]) corrupted_flits[d]++;
        if (ftype == FLIT_PAYLOAD && payload_gap_armed[d]) begin
          if (cycle_i - last_payload_start[d] > payload_gap_max[d]) begin
            payload_gap_max[d] = cycle_i - last_payload_start[d];
          end
          last_payload_start[d] = cycle_i;
        end
      end
    end

    // Channel errors
    if (in_flit[d]) begin
      lanes = pattern_lanes(flit_pattern[d]);
      apply_injections(d, data, lanes, flit_cycle[d]);
      if (flit_corrupt[d]) apply_corruption(d, data, lanes, flit_cycle[d]);
      else apply_byte_errors(d, data, lanes, flit_cycle[d]);
      flit_cycle[d]++;
      if (flit_cycle[d] == flit_cycles[d]) in_flit[d] = 1'b0;
    end

    // Stuck lane
    if (stuck_mode[d] != STUCK_NONE && cycle_i >= stuck_from[d] && cycle_i < stuck_until[d]) begin
      if (stuck_mode[d] == STUCK_DATA) data[stuck_lane[d]] = stuck_value[d];
      else valid[stuck_lane[d]] = 1'b0;
    end

    // Only lanes the transmitter may use, nothing from a transmitter in electrical idle
    valid &= usable;
    if (eidle_req[d] || ack_q[d]) valid = '0;
  endfunction

  // ===========================================================================
  // Clocked model
  // ===========================================================================
  always @(posedge clk_i) begin
    lanes_t      data;
    lane_mask_t  valid;
    int unsigned read_ptr;
    int unsigned r;

    for (int unsigned d = 0; d < ENDS; d++) begin
      r = 1 - d;
      transmit(d, data, valid);
      line_data[d][write_ptr]  = data;
      line_valid[d][write_ptr] = valid;
      read_ptr = (write_ptr + MAX_DELAY - (delay[d] - 1)) % MAX_DELAY;
      rx_data_q[r]  <= line_data[d][read_ptr];
      rx_valid_q[r] <= line_valid[d][read_ptr] & lane_en[r] & ready_q[r];
    end
    write_ptr = (write_ptr + 1) % MAX_DELAY;

    // Lane ready and electrical idle per end
    for (int unsigned e = 0; e < ENDS; e++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (!lane_en[e][l]) begin
          ready_count[e][l] = 0;
          ready_q[e][l]     <= 1'b0;
        end else if (ready_count[e][l] + 1 >= ready_latency[e]) begin
          ready_q[e][l] <= 1'b1;
        end else begin
          ready_count[e][l]++;
        end
      end

      if (eidle_req[e] && !ack_q[e]) begin
        ack_count[e]++;
        if (ack_count[e] >= ack_latency[e]) begin
          ack_q[e]     <= 1'b1;
          ack_count[e] = 0;
        end
      end else if (!eidle_req[e] && ack_q[e]) begin
        ack_count[e]++;
        if (ack_count[e] >= wake_time[e]) begin
          ack_q[e]     <= 1'b0;
          ack_count[e] = 0;
        end
      end else begin
        ack_count[e] = 0;
      end
    end
  end

endmodule
