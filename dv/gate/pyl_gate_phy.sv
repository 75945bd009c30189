// =============================================================================
// pyl_gate_phy.sv : PHY and channel of one direction
// =============================================================================

`timescale 1ns / 1ps

module pyl_gate_phy
  import pyl_pkg::*;
  import pyl_gate_pkg::*;
#(
  parameter string       NAME          = "phy",
  parameter int unsigned DELAY         = 33,
  parameter int unsigned READY_LATENCY = 20,
  parameter int unsigned ACK_LATENCY   = 4,
  parameter int unsigned WAKE_TIME     = 40
) (
  input  logic                    clk_i,

  // Transmitting end
  input  logic [LANES*LANE_W-1:0] tx_data_i,
  input  logic [LANES-1:0]        tx_valid_i,
  input  logic [LANES-1:0]        lane_en_i,
  output logic [LANES-1:0]        lane_ready_o,
  input  logic                    eidle_req_i,
  output logic                    eidle_ack_o,

  // Receiving end
  output logic [LANES*LANE_W-1:0] rx_data_o,
  output logic [LANES-1:0]        rx_valid_o,
  input  logic [LANES-1:0]        rx_lane_ready_i
);

  localparam int unsigned DEPTH        = 64;
  localparam int unsigned MAX_REPORTED = 10;

  logic [LANES*LANE_W-1:0] line_data [DEPTH];
  logic [LANES-1:0]        line_valid[DEPTH];
  int unsigned             write_ptr;

  logic [LANES-1:0]        ready_q;
  int unsigned             ready_count[LANES];
  int unsigned             ack_count;

  int unsigned             errors;
  int unsigned             unknown_flits;
  longint unsigned         flits;
  bit                      in_flit;
  logic [LANES-1:0]        flit_pattern;
  int unsigned             flit_left;

  logic [LANES*LANE_W-1:0] tx_data_s;
  logic [LANES-1:0]        tx_valid_s;
  logic [LANES-1:0]        lane_en_s;
  logic                    eidle_req_s;
  logic [LANES-1:0]        rx_lane_ready_s;

  initial begin
    write_ptr     = 0;
    ready_q       = '0;
    ack_count     = 0;
    errors        = 0;
    unknown_flits = 0;
    flits         = 0;
    in_flit       = 1'b0;
    eidle_ack_o   = 1'b0;
    rx_data_o     = '0;
    rx_valid_o    = '0;
    tx_data_s     = '0;
    tx_valid_s    = '0;
    lane_en_s     = '0;
    eidle_req_s   = 1'b1;
    for (int l = 0; l < LANES; l++) ready_count[l] = 0;
    for (int i = 0; i < DEPTH; i++) begin
      line_data[i]  = '0;
      line_valid[i] = '0;
    end
  end

  // Ready falls at once with the enable
  assign lane_ready_o = ready_q & lane_en_i;

  task automatic error(input string text);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR %0t: %s: %s", $time, NAME, text);
  endtask

  function automatic int unsigned pattern_cycles(input logic [LANES-1:0] pattern);
    case (pattern)
      8'hff:   return 4;
      8'h0f:   return 8;
      8'h03:   return 16;
      default: return 0;
    endcase
  endfunction

  // ===========================================================================
  // Transmitter rules
  // ===========================================================================
  task automatic check_transmit(input logic [LANES-1:0] usable);
    if (tx_valid_s == '0) begin
      if (in_flit) error($sformatf("valid dropped with %0d cycles of the flit left", flit_left));
      in_flit = 1'b0;
      return;
    end
    if (eidle_req_s || eidle_ack_o) error($sformatf("valid %02h in electrical idle", tx_valid_s));
    if ((tx_valid_s & ~usable) != '0) begin
      error($sformatf("valid %02h on lanes not enabled and ready (%02h)", tx_valid_s, usable));
    end

    // Framing, a flit of 4, 8 or 16 cycles at one pattern
    if (!in_flit) begin
      flit_left = pattern_cycles(tx_valid_s);
      if (flit_left == 0) begin
        error($sformatf("invalid valid pattern %02h", tx_valid_s));
        return;
      end
      in_flit      = 1'b1;
      flit_pattern = tx_valid_s;
      flits++;
    end else if (tx_valid_s != flit_pattern) begin
      error($sformatf("valid pattern %02h inside a flit of %02h", tx_valid_s, flit_pattern));
    end
    check_data();
    flit_left--;
    if (flit_left == 0) in_flit = 1'b0;
  endtask

  // Flit bytes that are unknown on valid lanes, counted apart so that the run
  // goes on to show whether the peer's control outputs stay known
  task automatic check_data();
    int unsigned lanes;
    int unsigned base;
    string       bytes;
    lanes = (flit_pattern == 8'hff) ? 8 : (flit_pattern == 8'h0f) ? 4 : 2;
    base  = (pattern_cycles(flit_pattern) - flit_left) * lanes * LANE_W / 8;
    bytes = "";
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_W / 8; b++) begin
        if (tx_valid_s[l] && unknown(tx_data_s[LANE_W*l+8*b+:8])) begin
          bytes = {bytes, $sformatf(" %0d", base + 8 * l + b)};
        end
      end
    end
    if (bytes != "") begin
      unknown_flits++;
      if (unknown_flits <= MAX_REPORTED) begin
        $display("ERROR %0t: %s: flit %0d has unknown bytes%s", $time, NAME, flits, bytes);
      end
    end
  endtask

  // ===========================================================================
  // Clocked model
  // ===========================================================================
  always @(negedge clk_i) begin
    tx_data_s       = tx_data_i;
    tx_valid_s      = tx_valid_i;
    lane_en_s       = lane_en_i;
    eidle_req_s     = eidle_req_i;
    rx_lane_ready_s = rx_lane_ready_i;
  end

  always @(posedge clk_i) begin
    logic [LANES-1:0]        usable;
    logic [LANES-1:0]        valid;
    logic [LANES*LANE_W-1:0] data;
    int unsigned             read_ptr;

    // Delay line, lanes without valid carry zeros
    usable = ready_q & lane_en_s;
    check_transmit(usable);
    valid = tx_valid_s & usable;
    if (eidle_req_s || eidle_ack_o) valid = '0;
    data = '0;
    for (int l = 0; l < LANES; l++) begin
      if (valid[l]) data[LANE_W*l+:LANE_W] = tx_data_s[LANE_W*l+:LANE_W];
    end
    line_data[write_ptr]  = data;
    line_valid[write_ptr] = valid;
    read_ptr              = (write_ptr + DEPTH - (DELAY - 1)) % DEPTH;
    rx_data_o  <= line_data[read_ptr];
    rx_valid_o <= line_valid[read_ptr] & rx_lane_ready_s;
    write_ptr = (write_ptr + 1) % DEPTH;

    // Lane ready
    for (int l = 0; l < LANES; l++) begin
      if (!lane_en_s[l]) begin
        ready_count[l] = 0;
        ready_q[l]     <= 1'b0;
      end else if (ready_count[l] + 1 >= READY_LATENCY) begin
        ready_q[l] <= 1'b1;
      end else begin
        ready_count[l]++;
      end
    end

    // Electrical idle acknowledge
    if (eidle_req_s && !eidle_ack_o) begin
      ack_count++;
      if (ack_count >= ACK_LATENCY) begin
        eidle_ack_o <= 1'b1;
        ack_count = 0;
      end
    end else if (!eidle_req_s && eidle_ack_o) begin
      ack_count++;
      if (ack_count >= WAKE_TIME) begin
        eidle_ack_o <= 1'b0;
        ack_count = 0;
      end
    end else begin
      ack_count = 0;
    end
  end

endmodule
