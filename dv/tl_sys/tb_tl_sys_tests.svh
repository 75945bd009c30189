// =============================================================================
// tb_tl_sys_tests.svh : System test sequences
// =============================================================================

// =============================================================================
// Throughput of one direction
// =============================================================================
localparam real TPUT_TARGET = 45.0;

// Bytes a cycle over a window that starts after the warm-up
task automatic measure_window(input int unsigned e, input bit far_writes,
                              input longint unsigned warm_bytes,
                              input longint unsigned window_bytes, input longint unsigned limit,
                              output real rate);
  longint unsigned start_cycle;
  longint unsigned start_bytes;
  longint unsigned now_bytes;
  longint unsigned begin_wait;
  longint unsigned tx_slots;
  longint unsigned tx_stalls;
  longint unsigned tx_empty;
  longint unsigned rx_slots;
  longint unsigned window;
  longint unsigned stalls;
  begin_wait = cycle;
  rate       = 0.0;
  do begin
    @(posedge clk);
    now_bytes = far_writes ? g_end[1].u_mem.w_bytes : g_end[0].u_mgr.r_bytes;
    if (cycle - begin_wait > limit) begin
      fail($sformatf("warm-up of %0d bytes not reached after %0d cycles", warm_bytes, limit));
      return;
    end
  end while (now_bytes < warm_bytes);
  start_cycle = cycle;
  start_bytes = now_bytes;
  tx_slots    = far_writes ? g_end[0].u_tx_mon.slots_taken : g_end[1].u_tx_mon.slots_taken;
  tx_stalls   = far_writes ? g_end[0].u_tx_mon.stall_cycles : g_end[1].u_tx_mon.stall_cycles;
  tx_empty    = far_writes ? g_end[0].u_tx_mon.empty_cycles : g_end[1].u_tx_mon.empty_cycles;
  rx_slots    = far_writes ? g_end[1].u_rx_mon.slots_taken : g_end[0].u_rx_mon.slots_taken;
  stalls      = far_writes ? g_end[0].u_mgr.w_stalls : g_end[0].u_mgr.ar_stalls;
  do begin
    @(posedge clk);
    now_bytes = far_writes ? g_end[1].u_mem.w_bytes : g_end[0].u_mgr.r_bytes;
    if (cycle - begin_wait > limit) begin
      fail($sformatf("window of %0d bytes not complete after %0d cycles", window_bytes, limit));
      return;
    end
  end while (now_bytes < start_bytes + window_bytes);
  window = cycle - start_cycle;
  rate   = real'(now_bytes - start_bytes) / real'(window);

  // Where the stream of the loaded direction spends its cycles
  tx_slots  = (far_writes ? g_end[0].u_tx_mon.slots_taken : g_end[1].u_tx_mon.slots_taken) - tx_slots;
  tx_stalls = (far_writes ? g_end[0].u_tx_mon.stall_cycles : g_end[1].u_tx_mon.stall_cycles) -
              tx_stalls;
  tx_empty  = (far_writes ? g_end[0].u_tx_mon.empty_cycles : g_end[1].u_tx_mon.empty_cycles) -
              tx_empty;
  rx_slots  = (far_writes ? g_end[1].u_rx_mon.slots_taken : g_end[0].u_rx_mon.slots_taken) - rx_slots;
  stalls = (far_writes ? g_end[0].u_mgr.w_stalls : g_end[0].u_mgr.ar_stalls) - stalls;
  measure({kind, far_writes ? "_w_stall_fraction" : "_ar_stall_fraction"},
          real'(stalls) / real'(window), "target report");
  measure({kind, "_tx_axis_slots_per_beat"},
          far_writes ? real'(g_end[0].u_tx_mon.slots_taken) / real'(g_end[0].u_tx_mon.beats_taken) :
                       real'(g_end[1].u_tx_mon.slots_taken) / real'(g_end[1].u_tx_mon.beats_taken),
          "target report");
  measure({kind, "_tx_axis_packed_beats"},
          real'(far_writes ? g_end[0].u_tx_mon.packed_beats : g_end[1].u_tx_mon.packed_beats),
          "target report");
  if (!far_writes) begin
    measure("tput_read_round_trip_mean_cycles", real'(g_end[0].u_mgr.read_time_sum) /
            real'(g_end[0].u_mgr.read_time_count), "target report");
  end
  measure({kind, "_tx_axis_slots_per_cycle"}, real'(tx_slots) / real'(window), "target report");
  measure({kind, "_tx_axis_stall_fraction"}, real'(tx_stalls) / real'(window), "target report");
  measure({kind, "_tx_axis_empty_fraction"}, real'(tx_empty) / real'(window), "target report");
  measure({kind, "_rx_axis_slots_per_cycle"}, real'(rx_slots) / real'(window), "target report");
endtask

task automatic test_tput_write();
  real         rate;
  int unsigned count;
  count = param_txns;
  u_watchdog.set_limit(longint'(count) * 40 + 60000);
  bring_up(1'b0);

  fork
    for (int unsigned n = 0; n < count; n++) g_end[0].u_mgr.write_burst(stream_request(0, n, 1'b1), 1'b1);
  join_none
  measure_window(END_A, 1'b1, longint'(count / 8) * 128, longint'(count * 5 / 8) * 128,
                 longint'(count) * 20 + 10000, rate);
  measure("tput_write_bytes_per_cycle", rate, "target 45");
  if (rate < TPUT_TARGET) fail($sformatf("posted write throughput %0.2f bytes a cycle, below 45",
                                         rate));

  wait fork;
  wait_drained(20000);
  check_far_ports();
  check_counters(1'b0);
endtask

task automatic test_tput_read();
  real         rate;
  int unsigned count;
  count = param_txns;
  u_watchdog.set_limit(longint'(count) * 40 + 60000);
  bring_up(1'b0);
  g_end[1].u_mem.read_latency = param_latency;

  fork
    for (int unsigned n = 0; n < count; n++) g_end[0].u_mgr.read_burst(stream_request(0, n, 1'b0));
  join_none
  measure_window(END_A, 1'b0, longint'(count / 8) * 128, longint'(count * 5 / 8) * 128,
                 longint'(count) * 20 + 10000, rate);
  measure("tput_read_bytes_per_cycle", rate, "target 45");
  if (rate < TPUT_TARGET) fail($sformatf("read throughput %0.2f bytes a cycle, below 45", rate));

  wait fork;
  wait_drained(20000);
  check_far_ports();
  check_counters(1'b0);
endtask

// =============================================================================
// Latency of single requests on an idle session
// =============================================================================
localparam int unsigned LAT_FIGURES = 13;
localparam string LAT_NAMES[LAT_FIGURES] = '{
  "latency_read_ar_to_far_arvalid",
  "latency_read_last_r_to_rvalid",
  "latency_tl_ar_to_tx_slot",
  "latency_tl_rx_request_to_arvalid",
  "latency_tl_last_r_to_tx_slot",
  "latency_tl_rx_completion_to_rvalid",
  "latency_link_request_a_to_b",
  "latency_link_completion_b_to_a",
  "latency_tl_aw_to_tx_slot_posted",
  "latency_tl_rx_request_to_awvalid",
  "latency_tl_aw_to_tx_slot_nonposted",
  "latency_tl_rx_completion_to_bvalid",
  "latency_tl_far_b_to_tx_slot"
};
// Bound of each figure, 0 for a figure that is only reported
localparam int unsigned LAT_BOUNDS[LAT_FIGURES] = '{
  0, 0, TL_LATENCY, TL_LATENCY, TL_LATENCY, TL_LATENCY, LINK_LATENCY, LINK_LATENCY,
  TL_LATENCY, TL_LATENCY, TL_LATENCY, TL_LATENCY, 0
};
localparam int unsigned LAT_E2E_AR      = 0;
localparam int unsigned LAT_E2E_R       = 1;
localparam int unsigned LAT_AR_TX       = 2;
localparam int unsigned LAT_RX_AR       = 3;
localparam int unsigned LAT_R_TX        = 4;
localparam int unsigned LAT_RX_R        = 5;
localparam int unsigned LAT_LINK_AB     = 6;
localparam int unsigned LAT_LINK_BA     = 7;
localparam int unsigned LAT_AW_TX_P     = 8;
localparam int unsigned LAT_RX_AW       = 9;
localparam int unsigned LAT_AW_TX_NP    = 10;
localparam int unsigned LAT_RX_B        = 11;
localparam int unsigned LAT_FAR_B_TX    = 12;

longint unsigned lat_worst[LAT_FIGURES];
longint unsigned lat_sum[LAT_FIGURES];
int unsigned     lat_count[LAT_FIGURES];

function automatic void lat_record(int unsigned figure, longint signed value);
  if (value < 0) begin
    fail($sformatf("%s: negative value %0d", LAT_NAMES[figure], value));
    return;
  end
  if (lat_count[figure] == 0 || value > lat_worst[figure]) lat_worst[figure] = value;
  lat_sum[figure] += value;
  lat_count[figure]++;
endfunction

function automatic void lat_clear_monitors();
  g_end[0].u_tx_mon.clear();
  g_end[0].u_rx_mon.clear();
  g_end[1].u_tx_mon.clear();
  g_end[1].u_rx_mon.clear();
endfunction

task automatic lat_settle();
  bit done;
  g_end[0].u_mgr.wait_done(5000, done);
  if (!done) fail("single request not answered within 5000 cycles");
  wait_cycles(300);
endtask

task automatic lat_read(input int unsigned index);
  ax_t                  ax;
  stream_msg_t found[4];
  longint unsigned      c_ar;
  longint unsigned      c_arvalid;
  longint unsigned      c_last_r;
  longint unsigned      c_rvalid;

  ax      = stream_request(0, index, 1'b0);
  ax.len  = 0;
  lat_clear_monitors();
  g_end[0].u_mgr.read_burst(ax);
  lat_settle();

  c_ar      = g_end[0].u_mgr.ar_handshake;
  c_arvalid = g_end[1].u_mem.arvalid_first;
  c_last_r  = g_end[1].u_mem.r_last_handshake;
  c_rvalid  = g_end[0].u_mgr.r_first_valid;
  if (!g_end[0].u_tx_mon.find(MSG_NP_RD, c_ar, found[0]) ||
      !g_end[1].u_rx_mon.find(MSG_NP_RD, found[0].start_valid, found[1]) ||
      !g_end[1].u_tx_mon.find(MSG_CPL_RD, c_last_r, found[2]) ||
      !g_end[0].u_rx_mon.find(MSG_CPL_RD, found[2].start_valid, found[3])) begin
    fail("read request or completion not seen at the slot streams");
    return;
  end
  lat_record(LAT_E2E_AR, longint'(c_arvalid) - longint'(c_ar));
  lat_record(LAT_E2E_R, longint'(c_rvalid) - longint'(c_last_r));
  lat_record(LAT_AR_TX, longint'(found[0].start_valid) - longint'(c_ar));
  lat_record(LAT_RX_AR, longint'(c_arvalid) - longint'(found[1].end_taken));
  lat_record(LAT_R_TX, longint'(found[2].start_valid) - longint'(c_last_r));
  lat_record(LAT_RX_R, longint'(c_rvalid) - longint'(found[3].end_taken));
  lat_record(LAT_LINK_AB, longint'(found[1].end_valid) - longint'(found[0].end_taken) -
             longint'(u_chan.delay[0]));
  lat_record(LAT_LINK_BA, longint'(found[3].end_valid) - longint'(found[2].end_taken) -
             longint'(u_chan.delay[1]));
endtask

task automatic lat_write(input int unsigned index, input bit posted);
  ax_t                  ax;
  stream_msg_t found[4];
  longint unsigned      c_first;
  longint unsigned      c_data;
  longint unsigned      c_awvalid;
  logic [3:0]           request;

  ax       = stream_request(0, index, 1'b1);
  ax.len   = 0;
  ax.cache = posted ? 4'b0011 : 4'b0000;
  request  = posted ? MSG_P_WR : MSG_NP_WR;
  lat_clear_monitors();
  g_end[0].u_mgr.write_burst(ax, 1'b1);
  lat_settle();

  // The message can leave once both the address and the data are in
  c_first   = g_end[0].u_mgr.aw_handshake;
  c_data    = g_end[0].u_mgr.w_last_handshake;
  if (c_data < c_first) begin
    c_first = c_data;
    c_data  = g_end[0].u_mgr.aw_handshake;
  end
  c_awvalid = g_end[1].u_mem.awvalid_first;
  if (!g_end[0].u_tx_mon.find(request, c_first, found[0]) ||
      !g_end[1].u_rx_mon.find(request, found[0].start_valid, found[1])) begin
    fail("write request not seen at the slot streams");
    return;
  end
  lat_record(posted ? LAT_AW_TX_P : LAT_AW_TX_NP, longint'(found[0].start_valid) - longint'(c_data));
  lat_record(LAT_RX_AW, longint'(c_awvalid) - longint'(found[1].end_taken));
  lat_record(LAT_LINK_AB, longint'(found[1].end_valid) - longint'(found[0].end_taken) -
             longint'(u_chan.delay[0]));
  if (posted) return;

  if (!g_end[1].u_tx_mon.find(MSG_CPL_WR, g_end[1].u_mem.b_handshake, found[2]) ||
      !g_end[0].u_rx_mon.find(MSG_CPL_WR, found[2].start_valid, found[3])) begin
    fail("write completion not seen at the slot streams");
    return;
  end
  lat_record(LAT_FAR_B_TX, longint'(found[2].start_valid) - longint'(g_end[1].u_mem.b_handshake));
  lat_record(LAT_RX_B, longint'(g_end[0].u_mgr.b_first_valid) - longint'(found[3].end_taken));
  lat_record(LAT_LINK_BA, longint'(found[3].end_valid) - longint'(found[2].end_taken) -
             longint'(u_chan.delay[1]));
endtask

task automatic test_latency();
  u_watchdog.set_limit(200000);
  for (int f = 0; f < LAT_FIGURES; f++) begin
    lat_worst[f] = 0;
    lat_sum[f]   = 0;
    lat_count[f] = 0;
  end
  bring_up(1'b0);
  recording = 1'b1;
  wait_cycles(300);

  for (int unsigned n = 0; n < 8; n++) begin
    lat_read(n);
    lat_write(n, 1'b1);
    lat_write(n + 8, 1'b0);
  end

  for (int f = 0; f < LAT_FIGURES; f++) begin
    if (lat_count[f] == 0) begin
      fail($sformatf("%s: never measured", LAT_NAMES[f]));
      continue;
    end
    measure({LAT_NAMES[f], "_max"}, real'(lat_worst[f]),
            LAT_BOUNDS[f] == 0 ? "target report" : $sformatf("target <=%0d", LAT_BOUNDS[f]));
    measure({LAT_NAMES[f], "_mean"}, real'(lat_sum[f]) / real'(lat_count[f]), "target report");
    if (LAT_BOUNDS[f] != 0 && lat_worst[f] > LAT_BOUNDS[f]) begin
      fail($sformatf("%s: %0d cycles, above %0d", LAT_NAMES[f], lat_worst[f], LAT_BOUNDS[f]));
    end
  end
  wait_drained(5000);
  check_far_ports();
  check_counters(1'b0);
endtask

// =============================================================================
// Completions of one end after posted writes of the other
// =============================================================================
// A posted write from B to A's memory, then a read and a non-posted write
// from A, in turn, so the completion wait at A has exactly one posted write
// to wait for
task automatic test_cross_order();
  ax_t         ax;
  bit          done;
  u_watchdog.set_limit(100000);
  bring_up(1'b0);
  recording = 1'b1;
  for (int unsigned n = 0; n < 8; n++) begin
    if (param_posted != 0) begin
      ax     = stream_request(END_B, n, 1'b1);
      ax.len = 0;
      g_end[1].u_mgr.write_burst(ax, 1'b1);
      g_end[1].u_mgr.wait_done(2000, done);
      if (!done) fail($sformatf("step %0d: posted write from B not answered", n));
    end

    ax       = stream_request(END_A, n, 1'b0);
    ax.len   = 0;
    g_end[0].u_mgr.read_burst(ax);
    g_end[0].u_mgr.wait_done(2000, done);
    if (!done) fail($sformatf("step %0d: read from A not answered", n));

    ax       = stream_request(END_A, n + 64, 1'b1);
    ax.len   = param_beats - 1;
    ax.cache = 4'b0000;
    g_end[0].u_mgr.write_burst(ax, 1'b1);
    g_end[0].u_mgr.wait_done(2000, done);
    if (!done) begin
      fail($sformatf("step %0d: non-posted write of %0d beats from A not answered", n,
                     param_beats));
      report_stuck();
      g_end[0].u_tx_mon.show();
      g_end[1].u_tx_mon.show();
      return;
    end
  end
  wait_drained(5000);
  check_far_ports();
  check_counters(1'b0);
endtask

// =============================================================================
// Mixed traffic over a noisy channel, with a width change and standby
// =============================================================================
task automatic wait_issued(input int unsigned e, input longint unsigned count,
                           input longint unsigned limit);
  longint unsigned start;
  start = cycle;
  while (traffic_issued[e] < count && traffic_busy[e]) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("manager %s issued only %0d requests in %0d cycles", end_name(e),
                     traffic_issued[e], limit));
      return;
    end
  end
endtask

task automatic wait_standby(input longint unsigned limit, output longint unsigned took);
  logic [31:0]     status[2];
  longint unsigned start;
  start = cycle;
  do begin
    link_read(END_A, LINK_STATUS, status[0]);
    link_read(END_B, LINK_STATUS, status[1]);
    if (cycle - start > limit) begin
      fail($sformatf("links not in standby after %0d cycles (STATUS A %08h B %08h)", limit,
                     status[0], status[1]));
      break;
    end
  end while (status[0][2:0] != STATE_STANDBY || status[1][2:0] != STATE_STANDBY);
  took = cycle - start;
endtask

task automatic set_noise(input bit on);
  for (int d = 0; d < 2; d++) begin
    u_chan.set_errors(d, on ? real'(param_byte_ppm) * 1.0e-6 : 0.0,
                      on ? real'(param_flit_ppm) * 1.0e-6 : 0.0, 1'b0);
  end
endtask

task automatic test_mixed();
  longint unsigned took;
  longint unsigned start;
  int unsigned     count;
  count = param_txns;
  u_watchdog.set_limit(longint'(count) * 80 + 100000);
  bring_up(param_standby != 0);
  for (int e = 0; e < 2; e++) begin
    model_interleave[e] = 1'b1;
    model_jitter[e]     = 24;
    model_ready[e]      = 80;
  end
  set_noise(1'b1);

  start_traffic(END_A, count);
  start_traffic(END_B, count);
  if (param_width_change != 0) begin
    wait_issued(END_A, count / 4, longint'(count) * 20);
    start = cycle;
    set_link_ctrl(END_A, 2, param_standby != 0);
    wait_link_width(2, 40000);
    measure("mixed_width_x8_to_x2_cycles", real'(cycle - start), "target report");
    wait_issued(END_A, count / 2, longint'(count) * 20);
    start = cycle;
    set_link_ctrl(END_A, 8, param_standby != 0);
    wait_link_width(8, 40000);
    measure("mixed_width_x2_to_x8_cycles", real'(cycle - start), "target report");
    if (traffic_busy[END_A] == 1'b0) fail("traffic ended before the width change back to x8");
  end
  wait_drained(longint'(count) * 40 + 20000);

  // Idle until both links park, then traffic again
  if (param_standby != 0) begin
    wait_standby(20000, took);
    measure("mixed_standby_entry_cycles", real'(took), "target report");
    start_traffic(END_A, count / 4);
    start_traffic(END_B, count / 4);
    wait_drained(longint'(count) * 20 + 20000);
  end

  set_noise(1'b0);
  wait_cycles(500);
  check_far_ports();
  check_counters(1'b0);
  report_link("mixed");
  measure("mixed_far_transactions_a", real'(far_seen[SIDE_A]), "target report");
  measure("mixed_far_transactions_b", real'(far_seen[SIDE_B]), "target report");
  measure("mixed_channel_corrupted_flits", real'(u_chan.corrupted_flits[0] +
          u_chan.corrupted_flits[1]), "target report");
endtask

// =============================================================================
// Clock gating and standby once traffic stops
// =============================================================================
task automatic test_idle_standby();
  longint unsigned last;
  longint unsigned starts_before[2][16];
  longint unsigned took;
  longint unsigned delay;
  longint unsigned after;
  logic [31:0]     status;
  u_watchdog.set_limit(longint'(param_txns) * 200 + 100000);
  bring_up(1'b1);
  recording = 1'b1;
  for (int e = 0; e < 2; e++) model_interleave[e] = 1'b1;
  idle_watch = 1'b1;

  start_traffic(END_A, param_txns);
  start_traffic(END_B, param_txns);
  wait_drained(longint'(param_txns) * 200 + 20000);
  for (int e = 0; e < 2; e++) begin
    for (int k = 0; k < 16; k++) starts_before[e][k] = tx_starts[e][k];
  end

  // No register access in this window, so the registers stay out of it
  wait_cycles(LINK_IDLE_DEFAULT * 4 + 2000);
  last = mgr_last_response[0];
  for (int e = 0; e < 2; e++) begin
    if (mgr_last_response[e] > last) last = mgr_last_response[e];
    if (mem_last_response[e] > last) last = mem_last_response[e];
  end

  for (int e = 0; e < 2; e++) begin
    // Units gated, and gated ever since
    if (gated_since[e] > cycle) begin
      fail($sformatf("end %s: layer units still clocked %0d cycles after the last response",
                     end_name(e), cycle - last));
    end else begin
      // The bound runs from the later of the last response and the last
      // message received, since a credit update can still be in the transport
      delay = gated_since[e] > last ? gated_since[e] - last : 0;
      measure($sformatf("idle_gate_cycles_after_last_response_%s", end_name(e)), real'(delay),
              "target report");
      took = rx_last_end[e] > last ? rx_last_end[e] : last;
      delay = gated_since[e] > took ? gated_since[e] - took : 0;
      measure($sformatf("idle_gate_cycles_after_last_response_or_message_%s", end_name(e)),
              real'(delay), $sformatf("target <=%0d", IDLE_GATE_BOUND));
      if (delay > IDLE_GATE_BOUND) begin
        fail($sformatf("end %s: layer units gated %0d cycles after the last response or message",
                       end_name(e), delay));
      end
      for (int u = 0; u < TL_UNITS; u++) begin
        if (((GATED_UNITS >> u) & 1) != 0 && unit_last_on[e][u] + 1 > last) begin
          $display("INFO end %s: unit %0d enabled until %0d cycles after the last response",
                   end_name(e), u, unit_last_on[e][u] + 1 - last);
        end
      end
      if (rx_last_end[e] > last) begin
        $display("INFO end %s: last message received %0d cycles after the last response",
                 end_name(e), rx_last_end[e] - last);
      end
      delay = rx_last_end[e] > last ? rx_last_end[e] : last;
      if (tx_last_start[e] > delay) delay = tx_last_start[e];
      measure($sformatf("idle_gate_cycles_after_last_message_%s", end_name(e)),
              real'(gated_since[e] > delay ? gated_since[e] - delay : 0), "target report");
    end

    // Only the credit update owed for the last freed entries may follow
    after = 0;
    for (int k = 0; k < 16; k++) begin
      if (tx_starts[e][k] != starts_before[e][k]) begin
        after += tx_starts[e][k] - starts_before[e][k];
        if (k != MSG_CREDIT) begin
          fail($sformatf("end %s: message type %0h sent after the traffic", end_name(e), k));
        end
      end
    end
    measure($sformatf("idle_messages_after_traffic_%s", end_name(e)), real'(after),
            "target <=1 credit update");
    if (after > 1) fail($sformatf("end %s: %0d messages sent after the traffic", end_name(e),
                                  after));
    if (tx_last_start[e] > last + CREDIT_SEND_BOUND) begin
      fail($sformatf("end %s: message started %0d cycles after the last response", end_name(e),
                     tx_last_start[e] - last));
    end
  end

  // Both links parked, each within its idle count of its last port activity
  wait_standby(2000, took);
  for (int e = 0; e < 2; e++) begin
    link_read(e, LINK_STATUS, status);
    if (standby_at[e] <= link_last_activity[e] && status[2:0] == STATE_STANDBY) begin
      fail($sformatf("end %s: standby entry not seen after the last port activity", end_name(e)));
    end
    measure($sformatf("idle_standby_cycles_after_last_response_%s", end_name(e)),
            real'(standby_at[e] - last), "target report");
    if (standby_at[e] - link_last_activity[e] > LINK_IDLE_DEFAULT + LINK_STANDBY_SLACK) begin
      fail($sformatf("end %s: standby %0d cycles after the last port activity", end_name(e),
                     standby_at[e] - link_last_activity[e]));
    end
  end
  check_far_ports();
  check_counters(1'b0);
endtask

// =============================================================================
// Reset of one end in mid-traffic
// =============================================================================
task automatic test_peer_reset();
  int unsigned     reset_end;
  int unsigned     other;
  longint unsigned reset_at;
  longint unsigned start;
  logic [31:0]     value;
  logic [31:0]     link_id;
  logic [31:0]     tl_id;
  ax_t             probe;
  bit              done;

  reset_end = (param_end == "a") ? END_A : END_B;
  other     = 1 - reset_end;
  u_watchdog.set_limit(longint'(param_txns) * 100 + 200000);
  bring_up(1'b0);
  for (int e = 0; e < 2; e++) begin
    model_interleave[e] = 1'b1;
    model_jitter[e]     = 24;
  end

  start_traffic(END_A, 1000000);
  start_traffic(END_B, 1000000);
  wait_issued(other, param_txns, longint'(param_txns) * 80);
  wait_issued(reset_end, param_txns, longint'(param_txns) * 80);

  // Both managers may now see errors, and nothing sent so far must arrive
  traffic_halt[END_A] = 1'b1;
  traffic_halt[END_B] = 1'b1;
  for (int e = 0; e < 2; e++) begin
    if (e == END_A) begin
      g_end[0].u_mgr.errors_allowed = 1'b1;
      g_end[0].u_mgr.forget_all();
    end else begin
      g_end[1].u_mgr.errors_allowed = 1'b1;
      g_end[1].u_mgr.forget_all();
    end
  end
  far_make_lossy();

  // Reset the link, the layer, the manager and the memory of one end
  @(posedge clk);
  reset_at            = cycle;
  rst_n[reset_end]   <= 1'b0;
  @(posedge clk);
  if (reset_end == END_A) g_end[0].u_mgr.drop_all();
  else g_end[1].u_mgr.drop_all();
  wait_cycles(14);

  // A read in the first cycle after the release, which no session can carry
  probe       = stream_request(reset_end, 0, 1'b0);
  probe.id    = IDS - 1;
  probe.addr  = RO_BASE;
  if (reset_end == END_A) g_end[0].u_mgr.read_at_release(probe);
  else g_end[1].u_mgr.read_at_release(probe);
  @(posedge clk);
  rst_n[reset_end] <= 1'b1;
  fork
    link_read(reset_end, LINK_ID, link_id);
    tl_read(reset_end, TL_ID, tl_id);
  join
  if (link_id != LINK_ID_VALUE) fail($sformatf("link ID %08h after reset", link_id));
  if (tl_id != TL_ID_VALUE) fail($sformatf("layer ID %08h after reset", tl_id));
  set_link_ctrl(reset_end, 8, 1'b0);

  // The other end loses its link and answers what it had outstanding
  start = cycle;
  while (link_down_at[other] < reset_at) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      fail("link_up_o of the other end did not fall");
      break;
    end
  end
  measure("peer_reset_link_down_cycles", real'(link_down_at[other] - reset_at), "target report");
  start = cycle;
  while (mgr_pending[other] != 0 || traffic_busy[other]) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail($sformatf("manager %s still has %0d transactions outstanding after the session end",
                     end_name(other), mgr_pending[other]));
      break;
    end
  end
  measure("peer_reset_outstanding_answered_cycles", real'(cycle - link_down_at[other]),
          "target report");
  measure("peer_reset_error_responses_other_end",
          real'(other == END_A ? g_end[0].u_mgr.error_responses : g_end[1].u_mgr.error_responses),
          "target report");

  // The probe read is answered SLVERR at once
  if (reset_end == END_A) g_end[0].u_mgr.wait_done(2000, done);
  else g_end[1].u_mgr.wait_done(2000, done);
  if (!done) fail("read in the first cycle after reset not answered");
  if ((reset_end == END_A ? g_end[0].u_mgr.last_rresp[IDS-1] : g_end[1].u_mgr.last_rresp[IDS-1])
      != RESP_SLVERR) begin
    fail("read in the first cycle after reset not answered SLVERR");
  end

  // New session, then traffic on fresh addresses that must all complete
  wait_link_width(8, 20000);
  wait_sessions(10000);
  measure("peer_reset_session_up_cycles", real'(cycle - reset_at), "target report");

  // A request that a halted traffic process had already begun can be taken
  // just before the reset, answered OKAY as posted, and then lost with the
  // session, so every transaction issued so far may be missing
  start = cycle;
  while (traffic_busy[END_A] || traffic_busy[END_B] || mgr_pending[END_A] != 0 ||
         mgr_pending[END_B] != 0) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail("old traffic not finished after the new session started");
      break;
    end
  end
  far_make_lossy();
  wait_drained(20000);
  g_end[0].u_mgr.errors_allowed = 1'b0;
  g_end[1].u_mgr.errors_allowed = 1'b0;
  rw_base[END_A] += FRESH_STEP;
  rw_base[END_B] += FRESH_STEP;
  start_traffic(END_A, param_txns);
  start_traffic(END_B, param_txns);
  wait_drained(longint'(param_txns) * 40 + 20000);

  wait_cycles(200);
  check_far_ports();
  check_counters(1'b1);
  tl_counter(other, TL_SESSION_END, value);
  if (value == 0) fail("the other end counted no session end");
  tl_counter(other, TL_SESSION_START, value);
  if (value != 2) fail($sformatf("the other end counted %0d session starts, expected 2", value));
  tl_counter(reset_end, TL_SESSION_START, value);
  if (value != 1) fail($sformatf("the reset end counted %0d session starts, expected 1", value));
  tl_counter(other, TL_P_LOST, value);
  measure("peer_reset_p_lost_other_end", real'(value), "target report");
endtask
