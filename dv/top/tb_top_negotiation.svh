// =============================================================================
// tb_top_negotiation.svh : Bring-up and width negotiation sweeps
// =============================================================================

// =============================================================================
// Header monitor at the PHY ports
// =============================================================================
localparam int unsigned SIDE_TX         = 0;
localparam int unsigned SIDE_RX         = 1;
localparam int unsigned X2_FLIT_CYCLES  = 16;
localparam int unsigned HDR_SEEN_BIT    = 36;
localparam int unsigned HDR_UP_BIT      = 37;
localparam int unsigned PHY_ACK_DEFAULT = 4;
localparam int unsigned PHY_READY_FAST  = 20;

// A received request is acted on within one x2 flit time of its last cycle
localparam int unsigned VERDICT_SLACK   = 16;

bit              neg_watch;
bit              neg_trace;
bit              neg_frame_in[2][2];
bit              neg_frame_wait[2][2];
lane_mask_t      neg_frame_pattern[2][2];
int unsigned     neg_frame_left[2][2];
logic [47:0]     neg_frame_hdr[2][2];
longint unsigned neg_frame_start[2][2];

// Init flit period and answers
int unsigned     neg_period[2];
bit              neg_armed[2];
longint unsigned neg_init_ref[2];
bit              neg_late_seen[2];
longint unsigned neg_gap_max[2];
longint unsigned neg_gap_over[2];
longint unsigned neg_late_count[2];
longint unsigned neg_init_tx[2];
bit              neg_rx_init_valid[2];
logic            neg_rx_init_seen[2];
logic            neg_rx_init_up[2];
longint unsigned neg_rx_init_end[2];
longint unsigned neg_answer_due[2];
longint unsigned neg_answer_after[2];
longint unsigned neg_answer_max[2];
longint unsigned neg_answer_misses[2];
logic            neg_link_up_q[2];
longint unsigned neg_seen_sent_at[2];
longint unsigned neg_trip_max[2];

// Width requests and acknowledges
bit              neg_req_valid[2];
int unsigned     neg_req_lanes[2];
logic            neg_req_tag[2];
bit              neg_req_done[2];
longint unsigned neg_req_done_at[2];
longint unsigned neg_tag_errors[2];
longint unsigned neg_rx_req_first[2];
longint unsigned neg_rx_req_last[2];
int unsigned     neg_rx_req_lanes[2];

function automatic void neg_clear_end(int unsigned e);
  neg_armed[e]         = 1'b0;
  neg_late_seen[e]     = 1'b0;
  neg_rx_init_valid[e] = 1'b0;
  neg_answer_due[e]    = 0;
  neg_req_valid[e]     = 1'b0;
  neg_req_done[e]      = 1'b0;
  neg_seen_sent_at[e]  = 0;
endfunction

initial begin
  neg_watch = 1'b0;
  neg_trace = $test$plusargs("trace_init");
  for (int e = 0; e < 2; e++) begin
    for (int s = 0; s < 2; s++) begin
      neg_frame_in[s][e]      = 1'b0;
      neg_frame_wait[s][e]    = 1'b0;
      neg_frame_pattern[s][e] = '0;
      neg_frame_left[s][e]    = 0;
      neg_frame_hdr[s][e]     = '0;
      neg_frame_start[s][e]   = 0;
    end
    neg_period[e]        = DEF_INIT_PERIOD;
    neg_init_ref[e]      = 0;
    neg_gap_max[e]       = 0;
    neg_gap_over[e]      = 0;
    neg_late_count[e]    = 0;
    neg_init_tx[e]       = 0;
    neg_rx_init_seen[e]  = 1'b0;
    neg_rx_init_up[e]    = 1'b0;
    neg_rx_init_end[e]   = 0;
    neg_answer_after[e]  = 0;
    neg_answer_max[e]    = 0;
    neg_trip_max[e]      = 0;
    neg_answer_misses[e] = 0;
    neg_link_up_q[e]     = 1'b0;
    neg_req_lanes[e]     = 2;
    neg_req_tag[e]       = 1'b0;
    neg_req_done_at[e]   = 0;
    neg_tag_errors[e]    = 0;
    neg_rx_req_first[e]  = 0;
    neg_rx_req_last[e]   = 0;
    neg_rx_req_lanes[e]  = 0;
    neg_clear_end(e);
  end
end

function automatic int unsigned neg_pattern_cycles(lane_mask_t pattern);
  case (pattern)
    8'hff:   return 4;
    8'h0f:   return 8;
    8'h03:   return 16;
    default: return 0;
  endcase
endfunction

function automatic lane_mask_t neg_lane_mask(int unsigned lanes);
  case (lanes)
    8:       return 8'hff;
    4:       return 8'h0f;
    default: return 8'h03;
  endcase
endfunction

// Receive framing rules, applied to either side of an end. The header is
// bits 47:0 of lane 0 in the first cycle at every width.
function automatic void neg_frame(int unsigned s, int unsigned e, lane_mask_t pattern,
                                  logic [63:0] lane0, output bit started, output bit ended);
  started = 1'b0;
  ended   = 1'b0;
  if (neg_frame_in[s][e]) begin
    if (pattern != neg_frame_pattern[s][e]) begin
      neg_frame_in[s][e] = 1'b0;
    end else begin
      neg_frame_left[s][e]--;
      if (neg_frame_left[s][e] == 0) begin
        neg_frame_in[s][e] = 1'b0;
        ended              = 1'b1;
      end
    end
  end else if (pattern != '0 && !neg_frame_wait[s][e]) begin
    if (neg_pattern_cycles(pattern) == 0) begin
      neg_frame_wait[s][e] = 1'b1;
    end else begin
      neg_frame_in[s][e]      = 1'b1;
      neg_frame_pattern[s][e] = pattern;
      neg_frame_left[s][e]    = neg_pattern_cycles(pattern) - 1;
      neg_frame_hdr[s][e]     = lane0[47:0];
      neg_frame_start[s][e]   = cycle;
      started                 = 1'b1;
    end
  end
  if (pattern == '0) neg_frame_wait[s][e] = 1'b0;
endfunction

// Power message codes of the specification, width 0 for none
function automatic int unsigned neg_req_width(logic [3:0] code);
  case (code)
    4'd1, 4'd10: return 8;
    4'd2, 4'd11: return 4;
    4'd3, 4'd12: return 2;
    default:     return 0;
  endcase
endfunction

function automatic int unsigned neg_ack_width(logic [3:0] code);
  case (code)
    4'd5, 4'd13: return 8;
    4'd6, 4'd14: return 4;
    4'd7, 4'd15: return 2;
    default:     return 0;
  endcase
endfunction

function automatic logic neg_code_tag(logic [3:0] code);
  return code >= 4'd10;
endfunction

// An answer goes out within one round trip of the flit it answers
function automatic longint unsigned neg_round_trip();
  return longint'(u_chan.delay[AB]) + longint'(u_chan.delay[BA]);
endfunction

function automatic void neg_expect_answer(int unsigned e, longint unsigned after);
  if (neg_answer_due[e] != 0) return;
  neg_answer_after[e] = after;
  neg_answer_due[e]   = after + neg_round_trip();
endfunction

function automatic void neg_note_gap(int unsigned e);
  longint unsigned gap;
  gap = cycle - neg_init_ref[e];
  if (gap > neg_gap_max[e]) neg_gap_max[e] = gap;
  if (gap > neg_period[e] && gap - neg_period[e] > neg_gap_over[e]) begin
    neg_gap_over[e] = gap - neg_period[e];
  end
endfunction

// Transmitted header of end e
function automatic void neg_tx_header(int unsigned e, logic [47:0] hdr);
  int unsigned width;
  logic        tag;
  string       name;
  name = end_name(e);

  if (neg_trace) begin
    $display("TRACE %0d end %s tx type %0d power %0d link_up %b", cycle, name, hdr[1:0],
             hdr[39:36], link_up[e]);
  end
  if (hdr[1:0] == FLIT_INIT) begin
    neg_init_tx[e]++;
    if (hdr[HDR_SEEN_BIT] && !hdr[HDR_UP_BIT] && link_up[e] !== 1'b1) neg_seen_sent_at[e] = cycle;
    if (neg_armed[e]) begin
      neg_note_gap(e);
      neg_init_ref[e]  = cycle;
      neg_late_seen[e] = 1'b0;
    end
    if (hdr[HDR_SEEN_BIT] && hdr[HDR_UP_BIT] && neg_answer_due[e] != 0 &&
        cycle > neg_answer_after[e]) begin
      if (cycle - neg_answer_after[e] > neg_answer_max[e]) begin
        neg_answer_max[e] = cycle - neg_answer_after[e];
      end
      neg_answer_due[e] = 0;
    end
    return;
  end

  // A new request toggles the tag, and only an outstanding request is repeated. A
  // request retargeted by a narrower crossing request keeps its tag and takes that width.
  width = neg_req_width(hdr[39:36]);
  if (width == 0) return;
  tag = neg_code_tag(hdr[39:36]);
  if (!neg_req_valid[e] && tag != 1'b0) begin
    neg_tag_errors[e]++;
    fail($sformatf("end %s: first width request after link-up (x%0d) carries tag 1", name,
                   width));
  end else if (neg_req_valid[e] && tag == neg_req_tag[e] && width != neg_req_lanes[e] &&
               !(width < neg_req_lanes[e] && width == neg_rx_req_lanes[e])) begin
    neg_tag_errors[e]++;
    fail($sformatf("end %s: request for x%0d carries tag %0d, the tag of its previous request for x%0d",
                   name, width, tag, neg_req_lanes[e]));
  end else if (neg_req_valid[e] && tag == neg_req_tag[e] && neg_req_done[e] &&
               cycle > neg_req_done_at[e] + X2_FLIT_CYCLES) begin
    neg_tag_errors[e]++;
    fail($sformatf("end %s: request for x%0d repeats tag %0d after that request was acknowledged at cycle %0d",
                   name, width, tag, neg_req_done_at[e]));
  end
  if (!neg_req_valid[e] || tag != neg_req_tag[e] || width != neg_req_lanes[e]) begin
    neg_req_done[e] = 1'b0;
  end
  neg_req_valid[e] = 1'b1;
  neg_req_lanes[e] = width;
  neg_req_tag[e]   = tag;
endfunction

// Header of a flit that end e has fully received
function automatic void neg_rx_header(int unsigned e, logic [47:0] hdr, longint unsigned first);
  int unsigned width;
  if (neg_trace) begin
    $display("TRACE %0d end %s rx type %0d power %0d link_up %b (first cycle %0d)", cycle,
             end_name(e), hdr[1:0], hdr[39:36], link_up[e], first);
  end
  if (hdr[1:0] == FLIT_INIT) begin
    neg_rx_init_valid[e] = 1'b1;
    neg_rx_init_seen[e]  = hdr[HDR_SEEN_BIT];
    neg_rx_init_up[e]    = hdr[HDR_UP_BIT];
    neg_rx_init_end[e]   = cycle;
    if (link_up[e] === 1'b1 && hdr[HDR_SEEN_BIT] && !hdr[HDR_UP_BIT]) neg_expect_answer(e, cycle);
    return;
  end
  if (neg_req_width(hdr[39:36]) != 0) begin
    if (neg_rx_req_first[e] == 0) neg_rx_req_first[e] = first;
    neg_rx_req_last[e]  = cycle;
    neg_rx_req_lanes[e] = neg_req_width(hdr[39:36]);
  end
  width = neg_ack_width(hdr[39:36]);
  if (width != 0 && neg_req_valid[e] && width == neg_req_lanes[e] &&
      neg_code_tag(hdr[39:36]) == neg_req_tag[e] && !neg_req_done[e]) begin
    neg_req_done[e]    = 1'b1;
    neg_req_done_at[e] = cycle;
  end
endfunction

always @(posedge clk) begin
  bit started;
  bit ended;
  for (int e = 0; e < 2; e++) begin
    if (!rst_n[e]) begin
      for (int s = 0; s < 2; s++) begin
        neg_frame_in[s][e]   = 1'b0;
        neg_frame_wait[s][e] = 1'b0;
      end
      neg_clear_end(e);
      neg_link_up_q[e] = 1'b0;
      continue;
    end
    if (!neg_watch) begin
      neg_link_up_q[e] = link_up[e];
      continue;
    end

    // Link-up and restart
    if (link_up[e] === 1'b1 && neg_link_up_q[e] !== 1'b1) begin
      neg_req_valid[e] = 1'b0;
      neg_req_done[e]  = 1'b0;

      // Round trip of an answered init flit, from its build 3 cycles before the
      // port: the channel delays plus 49 cycles, and one x2 flit time more
      if (neg_rx_init_valid[e] && neg_rx_init_up[e] && neg_seen_sent_at[e] != 0) begin
        longint unsigned trip;
        trip = cycle - neg_seen_sent_at[e] + 3;
        if (trip > neg_trip_max[e]) neg_trip_max[e] = trip;
        if (trip > neg_round_trip() + 49 + X2_FLIT_CYCLES) begin
          fail($sformatf("end %s: up %0d cycles after building its init flit, round trip %0d",
                         end_name(e), trip, neg_round_trip() + 49 + X2_FLIT_CYCLES));
        end
      end
      if (neg_rx_init_valid[e] && neg_rx_init_seen[e] && !neg_rx_init_up[e]) begin
        neg_expect_answer(e, neg_rx_init_end[e]);
      end
    end
    if (link_up[e] !== 1'b1 && neg_link_up_q[e] === 1'b1) begin
      neg_req_valid[e]     = 1'b0;
      neg_rx_init_valid[e] = 1'b0;
    end
    neg_link_up_q[e] = link_up[e];

    // Init flits are due whenever the end is down and out of electrical idle
    if (eidle_req[e] || eidle_ack[e] || link_up[e] === 1'b1) begin
      neg_armed[e] = 1'b0;
    end else if (!neg_armed[e]) begin
      neg_armed[e]     = 1'b1;
      neg_init_ref[e]  = cycle;
      neg_late_seen[e] = 1'b0;
    end

    neg_frame(SIDE_TX, e, tx_valid[e], tx_data[e][0], started, ended);
    if (started) neg_tx_header(e, neg_frame_hdr[SIDE_TX][e]);
    neg_frame(SIDE_RX, e, rx_valid[e], rx_data[e][0], started, ended);
    if (ended) neg_rx_header(e, neg_frame_hdr[SIDE_RX][e], neg_frame_start[SIDE_RX][e]);

    // Period of init flits, one flit time at x2 allowed for the build
    if (neg_armed[e] && !neg_late_seen[e] &&
        cycle - neg_init_ref[e] > neg_period[e] + X2_FLIT_CYCLES) begin
      neg_late_seen[e] = 1'b1;
      neg_late_count[e]++;
      neg_note_gap(e);
      fail($sformatf("end %s: down and out of electrical idle, no init flit for %0d cycles since cycle %0d (init period %0d)",
                     end_name(e), cycle - neg_init_ref[e], neg_init_ref[e], neg_period[e]));
    end

    if (neg_answer_due[e] != 0 && cycle > neg_answer_due[e]) begin
      neg_answer_misses[e]++;
      fail($sformatf("end %s: init flit with seen 1 and up 0 received at cycle %0d, no init flit with seen 1 and up 1 within %0d cycles",
                     end_name(e), neg_answer_after[e], neg_round_trip()));
      neg_answer_due[e] = 0;
    end
  end
end

// =============================================================================
// Helpers
// =============================================================================
// Cycles from the last reset release to link-up: the PHY's acknowledge and
// wake time, the quiet time, then three init periods and two round trips
function automatic longint unsigned neg_up_bound(int unsigned ack, int unsigned wake,
                                                 int unsigned period);
  return longint'(ack + wake + DEF_QUIET) + 3 * longint'(period + X2_FLIT_CYCLES) +
         2 * neg_round_trip();
endfunction

// One width change: the width timeout for a repeat, then twice the lane-ready
// time, a round trip and four flit times at x2
function automatic int unsigned neg_width_bound(int unsigned ready);
  return DEF_WIDTH_TIMEOUT + 2 * (ready + 32'(neg_round_trip()) + 4 * X2_FLIT_CYCLES);
endfunction

// Drain after the sources stop: the replay window and the receive buffer, one
// flit time at x2 each, then a replay timeout and a round trip
function automatic int unsigned neg_drain_bound();
  return (2 * WINDOW + 2) * X2_FLIT_CYCLES + DEF_REPLAY_TIMEOUT + 32'(neg_round_trip());
endfunction

// Both ends up and no answer outstanding, read from the ports
task automatic neg_wait_up(input longint unsigned from, input longint unsigned limit,
                           output bit ok);
  logic [31:0] status_a;
  logic [31:0] status_b;
  ok = 1'b0;
  while (cycle - from <= limit) begin
    if (link_up[END_A] === 1'b1 && link_up[END_B] === 1'b1 &&
        neg_answer_due[END_A] == 0 && neg_answer_due[END_B] == 0) begin
      ok = 1'b1;
      return;
    end
    @(posedge clk);
  end
  read_status(END_A, status_a);
  read_status(END_B, status_b);
  fail($sformatf("link not up %0d cycles after the reset release (STATUS A %08h B %08h, link_up_o A %b B %b)",
                 limit, status_a, status_b, link_up[END_A], link_up[END_B]));
endtask

task automatic neg_check_lanes(input int unsigned lanes, input string when);
  for (int e = 0; e < 2; e++) begin
    if (lane_en[e] !== neg_lane_mask(lanes)) begin
      fail($sformatf("end %s: phy_lane_en_o %02h at x%0d %s", end_name(e), lane_en[e], lanes,
                     when));
    end
  end
endtask

// Both ends up with one width in force each way and no change busy
task automatic neg_wait_settled(input int unsigned limit, output int unsigned lanes);
  logic [31:0]     status_a;
  logic [31:0]     status_b;
  longint unsigned start;
  start = cycle;
  lanes = 0;
  do begin
    read_status(END_A, status_a);
    read_status(END_B, status_b);
    if (cycle - start > limit) begin
      fail($sformatf("widths not settled after %0d cycles (STATUS A %08h B %08h)", limit,
                     status_a, status_b));
      return;
    end
  end while (status_a[2:0] != LINK_UP || status_b[2:0] != LINK_UP ||
             status_a[5:4] != status_a[7:6] || status_b[5:4] != status_b[7:6] ||
             status_a[5:4] != status_b[5:4] || status_a[26] || status_b[26]);
  case (status_a[5:4])
    WIDTH_X8: lanes = 8;
    WIDTH_X4: lanes = 4;
    default:  lanes = 2;
  endcase
endtask

task automatic neg_report();
  for (int e = 0; e < 2; e++) begin
    string name;
    name = (e == END_A) ? "a" : "b";
    measure($sformatf("init_gap_max_end_%s", name), real'(neg_gap_max[e]), "target report");
    measure($sformatf("init_gap_over_period_end_%s", name), real'(neg_gap_over[e]),
            $sformatf("target <=%0d", X2_FLIT_CYCLES));
    measure($sformatf("init_answer_max_end_%s", name), real'(neg_answer_max[e]),
            $sformatf("target <=%0d", neg_round_trip()));
    measure($sformatf("init_answer_misses_end_%s", name), real'(neg_answer_misses[e]), "target 0");
    measure($sformatf("init_round_trip_max_end_%s", name), real'(neg_trip_max[e]),
            $sformatf("target <=%0d", neg_round_trip() + 49 + X2_FLIT_CYCLES));
    measure($sformatf("width_tag_errors_end_%s", name), real'(neg_tag_errors[e]), "target 0");
  end
endtask

// Traffic both ways once the sweep is over, then the error counters. A reset
// cuts the flit in flight, so the counters restart from zero first.
task automatic neg_final_traffic(input int unsigned messages);
  logic [31:0] value;
  int unsigned list[6];
  wait_width(8, neg_width_bound(PHY_READY_FAST));
  if (failure != "") return;
  list = '{CNT_FEC_UNCORR, CNT_CRC_FAIL, CNT_FRAME_ERR, CNT_PROTO_DROP, CNT_ACK_BAD, CNT_RETRAIN};
  for (int e = 0; e < 2; e++) begin
    foreach (list[i]) apb_write(e, REG_COUNTERS + 12'(4 * list[i]), 32'h0);
  end

  // Two flits of four cycles at most per message
  start_traffic(messages, messages);
  wait_drained(messages * 8 + neg_drain_bound());
  for (int e = 0; e < 2; e++) begin
    check_clean_counters(e);
    read_counter(e, CNT_RETRAIN, value);
    if (value != 0) fail($sformatf("end %s: %0d retrains on a clean link", end_name(e), value));
  end
endtask

// =============================================================================
// Both ends reset together
// =============================================================================
localparam int unsigned BOTH_ACK_MAX   = 3;
localparam int unsigned BOTH_WAKE_LOW  = 60;
localparam int unsigned BOTH_WAKE_HIGH = 190;
localparam int unsigned BOTH_PEER_LOW  = 20;
localparam int unsigned BOTH_PEER_SPAN = 41;
localparam int unsigned BOTH_RESET     = 3;

task automatic test_init_both_reset();
  int unsigned     points;
  int unsigned     failed;
  int unsigned     wake_b;
  longint unsigned bound;
  longint unsigned release_at;
  longint unsigned up_cycles;
  longint unsigned up_max;
  bit              ok;
  points = (BOTH_WAKE_HIGH - BOTH_WAKE_LOW + 1) * BOTH_ACK_MAX;
  bound  = neg_up_bound(BOTH_ACK_MAX, BOTH_WAKE_HIGH, DEF_INIT_PERIOD);
  u_watchdog.set_limit(longint'(points) * (bound + 400) + 60000);
  neg_watch = 1'b1;
  bring_up(8, 1'b0);
  failed    = 0;
  up_max    = 0;

  for (int wake_a = BOTH_WAKE_LOW; wake_a <= BOTH_WAKE_HIGH; wake_a++) begin
    for (int ack_a = 1; ack_a <= BOTH_ACK_MAX; ack_a++) begin
      longint unsigned faults_before;
      longint unsigned init_before[2];
      faults_before = fail_count;
      init_before   = neg_init_tx;
      wake_b = BOTH_PEER_LOW + (wake_a * 7 + ack_a * 13) % BOTH_PEER_SPAN;
      u_chan.ack_latency[END_A] = ack_a;
      u_chan.wake_time[END_A]   = wake_a;
      u_chan.ack_latency[END_B] = PHY_ACK_DEFAULT;
      u_chan.wake_time[END_B]   = wake_b;

      // Both resets for three cycles
      @(posedge clk);
      rst_a_n <= 1'b0;
      rst_b_n <= 1'b0;
      wait_cycles(BOTH_RESET - 1);
      check_reset_ports(END_A);
      check_reset_ports(END_B);
      release_reset(1'b1, 1'b1);
      release_at = reset_release[END_A];
      for (int e = 0; e < 2; e++) neg_period[e] = DEF_INIT_PERIOD;

      neg_wait_up(release_at, bound, ok);
      if (ok) begin
        up_cycles = cycle - release_at;
        if (up_cycles > up_max) up_max = up_cycles;
        wait_cycles(32'(neg_round_trip()) + 2 * X2_FLIT_CYCLES);
      end
      if (!ok || fail_count != faults_before) begin
        failed++;
        $display("INFO point A acknowledge %0d, A wake %0d, B wake %0d: failed (%0d init flits from A, %0d from B)",
                 ack_a, wake_a, wake_b, neg_init_tx[END_A] - init_before[END_A],
                 neg_init_tx[END_B] - init_before[END_B]);
      end
    end
  end
  $display("INFO %0d of %0d reset points failed", failed, points);
  measure("init_both_reset_up_max", real'(up_max), $sformatf("target <=%0d", bound));
  neg_report();
  if (failed == 0) neg_final_traffic(200);
  neg_watch = 1'b0;
endtask

// =============================================================================
// One end reset while the link is up
// =============================================================================
localparam int unsigned PEER_PERIOD_LOW  = 140;
localparam int unsigned PEER_PERIOD_HIGH = 200;
localparam int unsigned PEER_WAKE_FIRST  = 39;
localparam int unsigned PEER_WAKES       = 3;
localparam int unsigned PEER_RESET       = 2;
localparam int unsigned PEER_PERIOD_SEED = 166;

task automatic test_init_peer_reset();
  int unsigned     points;
  int unsigned     failed;
  int unsigned     period;
  int unsigned     wake_b;
  longint unsigned bound;
  longint unsigned up_max;
  longint unsigned up_cycles;
  bit              ok;
  points = (PEER_PERIOD_HIGH - PEER_PERIOD_LOW + 2) * PEER_WAKES;
  bound  = neg_up_bound(PHY_ACK_DEFAULT, PEER_WAKE_FIRST + PEER_WAKES, PEER_PERIOD_HIGH);
  u_watchdog.set_limit(longint'(points) * (bound + neg_width_bound(PHY_READY_FAST) + 400) + 60000);
  neg_watch = 1'b1;
  bring_up(8, 1'b0);
  failed    = 0;
  up_max    = 0;

  // The first point is the period of the reported sequence
  for (int p = PEER_PERIOD_LOW - 1; p <= PEER_PERIOD_HIGH; p++) begin
    period = (p < int'(PEER_PERIOD_LOW)) ? PEER_PERIOD_SEED : p;
    for (int w = 0; w < PEER_WAKES; w++) begin
      longint unsigned faults_before;
      longint unsigned init_before[2];
      faults_before = fail_count;
      init_before   = neg_init_tx;
      wake_b = PEER_WAKE_FIRST + w;
      apb_write(END_A, REG_INIT_PERIOD, period);
      neg_period[END_A]       = period;
      u_chan.wake_time[END_B] = wake_b;

      reset_end(END_B, PEER_RESET);
      neg_period[END_B] = DEF_INIT_PERIOD;
      neg_wait_up(reset_release[END_B], bound, ok);
      if (ok) begin
        up_cycles = cycle - reset_release[END_B];
        if (up_cycles > up_max) up_max = up_cycles;
        wait_width(8, neg_width_bound(PHY_READY_FAST));
        neg_check_lanes(8, "after the link came up again");
      end
      if (!ok || fail_count != faults_before) begin
        failed++;
        $display("INFO point A init period %0d, B wake %0d: failed (%0d init flits from A, %0d from B)",
                 period, wake_b, neg_init_tx[END_A] - init_before[END_A],
                 neg_init_tx[END_B] - init_before[END_B]);
      end
    end
  end
  $display("INFO %0d of %0d reset points failed", failed, points);
  measure("init_peer_reset_up_max", real'(up_max), $sformatf("target <=%0d", bound));
  neg_report();
  if (failed == 0) neg_final_traffic(200);
  neg_watch = 1'b0;
endtask

// =============================================================================
// Widening request dropped before it left
// =============================================================================
localparam int unsigned WIDEN_READY_SLOW = 400;
localparam int unsigned WIDEN_STEP       = 20;
localparam int unsigned WIDEN_LAST       = 380;
localparam int unsigned WIDEN_SETTLE     = 600;

task automatic test_width_tag_widen();
  int unsigned points;
  logic [31:0] value;
  points = WIDEN_LAST / WIDEN_STEP + 1;
  u_watchdog.set_limit(longint'(points) * (3 * WIDEN_SETTLE + 2 * neg_width_bound(PHY_READY_FAST) +
                                           neg_width_bound(WIDEN_READY_SLOW)) + 80000);
  neg_watch = 1'b1;
  bring_up(8, 1'b0);
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(1000);

  for (int delay = WIDEN_STEP; delay <= WIDEN_LAST + WIDEN_STEP; delay += WIDEN_STEP) begin
    int unsigned offset;
    string       result;
    offset = (delay > WIDEN_LAST) ? 0 : delay;

    // x8 to x2
    set_ctrl(END_A, 2, 1'b0);
    wait_width(2, neg_width_bound(PHY_READY_FAST));
    wait_cycles(WIDEN_SETTLE);
    neg_check_lanes(2, "after the change to x2");
    if (failure != "") break;

    // A's x8 request waits for slow lanes while B asks for x4
    u_chan.ready_latency[END_A] = WIDEN_READY_SLOW;
    fork
      set_ctrl(END_A, 8, 1'b0);
      begin
        wait_cycles(offset);
        set_ctrl(END_B, 4, 1'b0);
      end
    join
    wait_width(4, neg_width_bound(WIDEN_READY_SLOW));
    u_chan.ready_latency[END_A] = PHY_READY_FAST;
    wait_cycles(WIDEN_SETTLE);
    wait_width(4, 100);
    neg_check_lanes(4, $sformatf("after B's x4 request %0d cycles behind A's x8 write", offset));
    if (failure != "") break;

    // A's next request
    set_ctrl(END_A, 8, 1'b0);
    wait_width(8, neg_width_bound(PHY_READY_FAST));
    wait_cycles(WIDEN_SETTLE);
    wait_width(8, 100);
    neg_check_lanes(8, "after A's next x8 request");
    result = (failure == "") ? "x4, then x8" : "failed";
    $display("INFO B's x4 write %0d cycles after A's x8 write: %s", offset, result);
    if (failure != "") break;
  end
  u_chan.ready_latency[END_A] = PHY_READY_FAST;
  neg_report();
  u_src_a.stop();
  u_src_b.stop();
  if (failure != "") return;
  wait_drained(neg_drain_bound());
  for (int e = 0; e < 2; e++) begin
    check_clean_counters(e);
    read_counter(e, CNT_RETRAIN, value);
    if (value != 0) fail($sformatf("end %s: %0d retrains during the width changes", end_name(e), value));
  end
  neg_watch = 1'b0;
endtask

// =============================================================================
// Narrowing request dropped before it left
// =============================================================================
localparam int unsigned NARROW_LAST   = 79;
localparam int unsigned NARROW_SETTLE = 200;

task automatic test_width_tag_narrow();
  int unsigned points;
  int unsigned lanes;
  int unsigned expected;
  logic [31:0] value;
  points = NARROW_LAST + 1;
  u_watchdog.set_limit(longint'(points) * (2 * NARROW_SETTLE + 3 * neg_width_bound(PHY_READY_FAST)) +
                       80000);
  neg_watch = 1'b1;
  bring_up(8, 1'b0);
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(1000);

  for (int offset = 0; offset <= NARROW_LAST; offset++) begin
    longint unsigned write_b;
    longint unsigned write_a;
    string           outcome;
    string           result;

    // B asks for x2, A for x4 a few cycles later
    neg_rx_req_first[END_A] = 0;
    fork
      begin
        set_ctrl(END_B, 2, 1'b0);
        write_b = cycle;
      end
      begin
        wait_cycles(offset);
        set_ctrl(END_A, 4, 1'b0);
        write_a = cycle;
      end
    join

    // x2 wins unless A's write came after it took B's request, when x4 follows
    neg_wait_settled(2 * neg_width_bound(PHY_READY_FAST), lanes);
    if (failure != "") break;
    if (neg_rx_req_first[END_A] == 0 || write_a < neg_rx_req_first[END_A]) expected = 2;
    else if (write_a > neg_rx_req_last[END_A] + VERDICT_SLACK) expected = 4;
    else expected = lanes;
    if (lanes != expected || (lanes != 2 && lanes != 4)) begin
      fail($sformatf("crossing x2 and x4 requests settled at x%0d, expected x%0d (A wrote at cycle %0d, B's request reached A at cycles %0d to %0d)",
                     lanes, expected, write_a, neg_rx_req_first[END_A], neg_rx_req_last[END_A]));
      break;
    end
    wait_cycles(NARROW_SETTLE);
    wait_width(lanes, 100);
    neg_check_lanes(lanes, $sformatf("after A's x4 write %0d cycles behind B's x2 write", offset));
    outcome = $sformatf("x%0d", lanes);
    if (failure != "") break;

    // A's next request
    set_ctrl(END_A, 8, 1'b0);
    wait_width(8, neg_width_bound(PHY_READY_FAST));
    wait_cycles(NARROW_SETTLE);
    wait_width(8, 100);
    neg_check_lanes(8, "after A's next x8 request");
    result = (failure == "") ? "x8" : "failed";
    $display("INFO A's x4 write %0d cycles after B's x2 write (B's request at A %0d cycles after B's write): %s, then %s",
             offset, neg_rx_req_first[END_A] - write_b, outcome, result);
    if (failure != "") break;
  end
  neg_report();
  u_src_a.stop();
  u_src_b.stop();
  if (failure != "") return;
  wait_drained(neg_drain_bound());
  for (int e = 0; e < 2; e++) begin
    check_clean_counters(e);
    read_counter(e, CNT_RETRAIN, value);
    if (value != 0) fail($sformatf("end %s: %0d retrains during the width changes", end_name(e), value));
  end
  neg_watch = 1'b0;
endtask
