// =============================================================================
// tb_top_tests.svh : Top-level test sequences
// =============================================================================

// =============================================================================
// Traffic at one width
// =============================================================================
task automatic test_traffic();
  real ceiling;
  u_watchdog.set_limit(longint'(param_msgs) * 24 + 60000);
  bring_up(param_width, 1'b0);
  sb_clear_stats();
  start_traffic(param_msgs, param_msgs);
  wait_drained(param_msgs * 20 + 20000);
  ceiling = 15.0 * real'(param_width) / 32.0;
  measure($sformatf("slots_per_cycle_x%0d_a_to_b", param_width), slots_per_cycle(AB),
          $sformatf("target report, ceiling %0.4f", ceiling));
  measure($sformatf("slots_per_cycle_x%0d_b_to_a", param_width), slots_per_cycle(BA),
          $sformatf("target report, ceiling %0.4f", ceiling));
  check_clean_counters(END_A);
  check_clean_counters(END_B);
endtask

// =============================================================================
// Byte errors within the correction limit
// =============================================================================
task automatic test_fec_correct();
  logic [31:0]     value;
  longint unsigned corrected;
  u_watchdog.set_limit(longint'(param_msgs) * 8 + 60000);
  bring_up(8, 1'b0);
  u_chan.clear_stats();
  for (int d = 0; d < 2; d++) u_chan.set_errors(d, real'(param_byte_ppm) * 1.0e-6, 0.0, 1'b1);
  start_traffic(param_msgs, param_msgs);
  wait_drained(param_msgs * 8 + 20000);
  for (int d = 0; d < 2; d++) u_chan.set_errors(d, 0.0, 0.0, 1'b0);
  wait_cycles(400);

  // Corrections counted per codeword against the injected errors
  for (int e = 0; e < 2; e++) begin
    corrected = 0;
    for (int c = 0; c < 3; c++) begin
      read_counter(e, CNT_FEC_CORR0 + c, value);
      corrected += value;
      if (value != u_chan.codeword_flits[1-e][c]) begin
        fail($sformatf("end %0d: FEC_CORR%0d is %0d, %0d flits carried an error there", e, c,
                       value, u_chan.codeword_flits[1-e][c]));
      end
    end
    measure($sformatf("fec_corrected_flits_end_%s", e == 0 ? "a" : "b"), real'(corrected),
            "target >0");
    if (corrected == 0) fail($sformatf("end %0d: no FEC correction counted", e));
    read_counter(e, CNT_FEC_UNCORR, value);
    if (value != 0) fail($sformatf("end %0d: FEC_UNCORR %0d", e, value));
    read_counter(e, CNT_CRC_FAIL, value);
    if (value != 0) fail($sformatf("end %0d: CRC_FAIL %0d", e, value));
    read_counter(e, CNT_TX_REPLAY, value);
    measure($sformatf("replays_end_%s", e == 0 ? "a" : "b"), real'(value), "target 0");
    if (value != 0) fail($sformatf("end %0d: %0d retransmissions with every flit corrected", e, value));
  end
endtask

// =============================================================================
// Receive backpressure
// =============================================================================
task automatic test_backpressure();
  longint unsigned limit;
  longint unsigned start;
  bring_up(8, 1'b0);
  u_sink_a.ready_percent = param_ready;
  u_sink_b.ready_percent = param_ready;
  u_sink_a.stall_percent = 3;
  u_sink_b.stall_percent = 3;
  u_sink_a.stall_max     = 300;
  u_sink_b.stall_max     = 300;
  u_src_a.partial_percent = 20;
  u_src_b.partial_percent = 20;
  limit = sink_drain_limit(param_msgs);
  start = cycle;
  u_watchdog.set_limit(start + limit + DRAIN_SETTLE);
  start_traffic(param_msgs, param_msgs);
  wait_drained(32'(limit));
  $display("INFO drained in %0d cycles at a sink ready of %0d%%, limit %0d", cycle - start,
           param_ready, limit);
  check_clean_counters(END_A);
  check_clean_counters(END_B);
endtask

// =============================================================================
// Malformed transmit messages
// =============================================================================
task automatic test_malformed();
  logic [31:0] value;
  u_watchdog.set_limit(longint'(param_msgs) * 24 + 60000);
  bring_up(8, 1'b0);
  u_src_a.malformed_percent = 5;
  u_src_b.malformed_percent = 5;
  u_src_a.malformed_kinds   = param_kinds;
  u_src_b.malformed_kinds   = param_kinds;
  u_src_a.partial_percent   = 30;
  u_src_b.partial_percent   = 30;
  u_src_a.gap_percent       = 10;
  u_src_b.gap_percent       = 10;
  start_traffic(param_msgs, param_msgs);
  wait_drained(param_msgs * 20 + 20000);
  wait_cycles(100);
  for (int e = 0; e < 2; e++) begin
    longint unsigned injected;
    injected = (e == END_A) ? u_src_a.malformed_sent : u_src_b.malformed_sent;
    read_counter(e, CNT_MALFORMED, value);
    measure($sformatf("malformed_dropped_end_%s", e == 0 ? "a" : "b"), real'(value),
            $sformatf("target %0d", injected));
    if (value != injected) begin
      fail($sformatf("end %0d: MALFORMED %0d, %0d injected (bad TKEEP %0d, no start %0d, extra start %0d, TLAST %0d)",
                     e, value, injected,
                     e == END_A ? u_src_a.malformed_of_kind[1] : u_src_b.malformed_of_kind[1],
                     e == END_A ? u_src_a.malformed_of_kind[2] : u_src_b.malformed_of_kind[2],
                     e == END_A ? u_src_a.malformed_of_kind[3] : u_src_b.malformed_of_kind[3],
                     e == END_A ? u_src_a.malformed_of_kind[4] : u_src_b.malformed_of_kind[4]));
    end
    apb_read(e, REG_IRQ_STATUS, value);
    if (injected != 0 && !value[IRQ_MALFORMED]) fail($sformatf("end %0d: MALFORMED interrupt not set", e));
  end
endtask

// =============================================================================
// Clean latency, one message at a time
// =============================================================================
task automatic test_latency();
  longint unsigned worst;
  u_watchdog.set_limit(200000);
  bring_up(8, 1'b0);
  sb_clear_stats();
  for (int d = 0; d < 2; d++) begin
    for (int len = 1; len <= MSG_MAX_SLOTS; len++) begin
      for (int prefix = 0; prefix < MSG_MAX_SLOTS; prefix++) begin
        // A prefix message in the same beats moves the start slot
        if (d == AB) begin
          if (prefix != 0) u_src_a.send(prefix);
          u_src_a.send(len);
        end else begin
          if (prefix != 0) u_src_b.send(prefix);
          u_src_b.send(len);
        end
        wait_drained(2000);
        wait_cycles(100);
      end
    end
  end
  worst = (latency_max[AB] > latency_max[BA]) ? latency_max[AB] : latency_max[BA];
  measure("latency_clean_max_a_to_b", real'(latency_max[AB]), "target <=24");
  measure("latency_clean_max_b_to_a", real'(latency_max[BA]), "target <=24");
  measure("latency_clean_mean", real'(latency_sum[AB] + latency_sum[BA]) /
          real'(latency_count[AB] + latency_count[BA]), "target report");
  if (worst > 24) fail($sformatf("clean latency %0d cycles over the limit of 24", worst));
endtask

// =============================================================================
// Latency under load
// =============================================================================
task automatic test_latency_load();
  u_watchdog.set_limit(longint'(param_cycles) * 2 + 60000);
  bring_up(8, 1'b0);
  sb_clear_stats();
  u_src_a.load_permille = param_load;
  u_src_b.load_permille = param_load;
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(param_cycles);
  u_src_a.stop();
  u_src_b.stop();
  wait_drained(20000);
  for (int d = 0; d < 2; d++) begin
    measure($sformatf("latency_load%0d_max_%s", param_load / 10, d == AB ? "a_to_b" : "b_to_a"),
            real'(latency_max[d]), "target report");
    measure($sformatf("latency_load%0d_mean_%s", param_load / 10, d == AB ? "a_to_b" : "b_to_a"),
            real'(latency_sum[d]) / real'(latency_count[d] == 0 ? 1 : latency_count[d]),
            "target report");
  end
endtask

// =============================================================================
// Reset of one end in mid-traffic
// =============================================================================
task automatic test_reset();
  int unsigned     e;
  int unsigned     other;
  logic [31:0]     value;
  longint unsigned resumed_at[2];
  e     = (param_end == "b") ? END_B : END_A;
  other = 1 - e;
  u_watchdog.set_limit(150000);
  bring_up(param_width, 1'b0);
  u_src_a.partial_percent = 20;
  u_src_b.partial_percent = 20;
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(3000);

  // Reset in mid-traffic
  sb_set_at_most_once(AB, 1'b1);
  sb_set_at_most_once(BA, 1'b1);
  abort_since[other] = cycle;
  reset_end(e, param_reset);
  set_ctrl(e, param_width, 1'b0);
  wait_up(20000);
  wait_width(param_width, 20000);

  // Everything offered from here on arrives
  sb_set_strict_from(AB, 32'(u_src_a.next_id));
  sb_set_strict_from(BA, 32'(u_src_b.next_id));
  resumed_at[AB] = delivered[AB];
  resumed_at[BA] = delivered[BA];
  wait_cycles(4000);
  u_src_a.stop();
  u_src_b.stop();
  wait_drained(30000);
  sb_check_drained(AB);
  sb_check_drained(BA);

  for (int d = 0; d < 2; d++) begin
    measure($sformatf("reset_lost_messages_%s", d == AB ? "a_to_b" : "b_to_a"), real'(lost[d]),
            "target report");
    if (delivered[d] - resumed_at[d] < 100) fail($sformatf("direction %0d: traffic did not resume", d));
  end
  measure("reset_abort_beats", real'(aborts[AB] + aborts[BA]), "target report");
  read_counter(other, CNT_PEER_RESET, value);
  if (value != 1) fail($sformatf("end %0d: PEER_RESET %0d after one peer reset", other, value));
  read_counter(e, CNT_PEER_RESET, value);
  if (value != 0) fail($sformatf("end %0d: PEER_RESET %0d after its own reset", e, value));
  check_link_up_reset(e);
endtask

// =============================================================================
// Register access and reset values
// =============================================================================
task automatic test_apb_regs();
  logic [31:0] value;
  logic [31:0] id_b;
  u_watchdog.set_limit(60000);
  wait_cycles(20);
  check_reset_ports(END_A);
  check_reset_ports(END_B);

  // A write and a read in the first cycle after reset
  @(posedge clk);
  rst_a_n <= 1'b1;
  rst_b_n <= 1'b1;
  fork
    u_apb_a.write(REG_HOLD, 32'h0000_1234);
    u_apb_b.read(REG_ID, id_b);
  join
  if (id_b != ID_VALUE) fail($sformatf("end B: ID %08h in the first cycle after reset", id_b));
  u_apb_a.check(REG_HOLD, 32'h0000_1234);

  // Reset values
  for (int e = 0; e < 2; e++) begin
    apb_check(e, REG_ID, ID_VALUE);
    apb_check(e, REG_CTRL, CTRL_RESET);
    apb_check(e, REG_IRQ_ENABLE, 32'h0);
    apb_check(e, REG_ACK_BOUND, 32'h0010_0040);
    apb_check(e, REG_REPLAY_TIMEOUT, 32'h200);
    apb_check(e, REG_NAK_TIMEOUT, 32'h100);
    apb_check(e, REG_IDLE_COUNT, 32'h100);
    apb_check(e, REG_INIT_PERIOD, 32'h80);
    apb_check(e, REG_WIDTH_TIMEOUT, 32'h200);
    apb_check(e, REG_CREDIT_TIMEOUT, 32'h200);
    apb_check(e, REG_QUIET, 32'h200);
  end
  apb_check(END_B, REG_HOLD, 32'h28);

  // Byte strobes and reserved bits
  apb_write(END_A, REG_HOLD, 32'haabb_ccdd, 4'b0001);
  apb_check(END_A, REG_HOLD, 32'h0000_12dd);
  apb_write(END_A, REG_HOLD, 32'h0000_ee00, 4'b0010);
  apb_check(END_A, REG_HOLD, 32'h0000_eedd);
  apb_write(END_A, REG_HOLD, 32'hffff_0000, 4'b1100);
  apb_check(END_A, REG_HOLD, 32'h0000_eedd);
  apb_write(END_A, REG_HOLD, 32'h28);

  // Errors
  apb_write(END_A, REG_ID, 32'h0, 4'hf, 1'b1);
  apb_check(END_A, REG_ID, ID_VALUE);
  apb_write(END_A, REG_STATUS, 32'hffff_ffff, 4'hf, 1'b1);
  apb_read(END_A, 12'h038, value, 1'b1);
  apb_write(END_A, 12'h038, 32'h1, 4'hf, 1'b1);
  apb_read(END_A, 12'h0fc, value, 1'b1);
  apb_read(END_A, 12'h160, value, 1'b1);
  apb_read(END_B, 12'hffc, value, 1'b1);
  apb_write(END_B, 12'h800, 32'h1, 4'hf, 1'b1);

  // A width code of 3 is ignored
  apb_write(END_A, REG_CTRL, 32'h0000_0103);
  apb_check(END_A, REG_CTRL, CTRL_RESET);
  set_ctrl(END_A, 8, 1'b0);
  set_ctrl(END_B, 8, 1'b0);
  wait_up(20000);
  wait_width(8, 20000);

  // Interrupts
  for (int e = 0; e < 2; e++) begin
    apb_read(e, REG_IRQ_STATUS, value);
    if (!value[IRQ_LINK_UP]) fail($sformatf("end %0d: LINK_UP interrupt not pending", e));
    wait_cycles(2);
    if (irq[e]) fail($sformatf("end %0d: irq_o high with no source enabled", e));
    apb_write(e, REG_IRQ_ENABLE, 32'h1 << IRQ_LINK_UP);
    wait_cycles(2);
    if (!irq[e]) fail($sformatf("end %0d: irq_o low with LINK_UP pending and enabled", e));
    apb_write(e, REG_IRQ_STATUS, 32'h1 << IRQ_LINK_UP);
    wait_cycles(2);
    if (irq[e]) fail($sformatf("end %0d: irq_o high after the W1C write", e));
    apb_read(e, REG_IRQ_STATUS, value);
    if (value[IRQ_LINK_UP]) fail($sformatf("end %0d: LINK_UP still pending after W1C", e));
  end

  // Counters
  for (int e = 0; e < 2; e++) begin
    read_counter(e, CNT_LINK_UP, value);
    if (value != 1) fail($sformatf("end %0d: LINK_UP counter %0d", e, value));
    read_counter(e, CNT_TX_INIT, value);
    if (value == 0) fail($sformatf("end %0d: TX_INIT counter 0 after link-up", e));
    apb_write(e, REG_COUNTERS + 12'(4 * CNT_MALFORMED), 32'hffff_fffe);
    apb_check(e, REG_COUNTERS + 12'(4 * CNT_MALFORMED), 32'hffff_fffe);
    apb_write(e, REG_COUNTERS + 12'(4 * CNT_MALFORMED), 32'h0);
  end
endtask

// =============================================================================
// No init flit once both ends are up
// =============================================================================
task automatic test_no_init();
  longint unsigned settled[2];
  longint unsigned answers;
  longint unsigned late;
  u_watchdog.set_limit(60000);
  wait_cycles(20);
  release_reset(1'b1, 1'b1);

  // The LINK_UP interrupt marks the link-up of each end
  apb_write(END_A, REG_IRQ_ENABLE, 32'h1 << IRQ_LINK_UP);
  apb_write(END_B, REG_IRQ_ENABLE, 32'h1 << IRQ_LINK_UP);
  wait_up(20000);

  // One round trip for init flits already under way
  wait_cycles(300);
  for (int d = 0; d < 2; d++) settled[d] = u_chan.flits_of_type[d][FLIT_INIT];
  wait_width(8, 20000);
  start_traffic(500, 500);
  wait_drained(30000);
  wait_cycles(3000);

  // At most one answer per end after its own link-up, none after a round trip
  late = 0;
  for (int e = 0; e < 2; e++) begin
    if (!init_up_seen[e]) begin
      fail($sformatf("end %0d: no LINK_UP interrupt at link-up", e));
      continue;
    end
    answers = u_chan.flits_of_type[e][FLIT_INIT] - init_at_up[e];
    late += u_chan.flits_of_type[e][FLIT_INIT] - settled[e];
    measure($sformatf("init_flits_after_up_end_%s", e == END_A ? "a" : "b"), real'(answers),
            "target <=1");
    if (answers > 1) fail($sformatf("end %0d: %0d init flits after its own link-up", e, answers));
  end
  measure("init_flits_after_up_plus_300", real'(late), "target 0");
  if (late != 0) fail($sformatf("%0d init flits sent after both ends were up", late));
endtask

// =============================================================================
// Use case 1, noisy link
// =============================================================================
task automatic test_noisy();
  logic [31:0] value;
  real         goodput;
  u_watchdog.set_limit(longint'(param_msgs) * 6 + 100000);
  bring_up(8, 1'b0);
  u_chan.clear_stats();
  for (int d = 0; d < 2; d++) begin
    u_chan.set_errors(d, real'(param_byte_ppm) * 1.0e-6, real'(param_flit_ppm) * 1.0e-6, 1'b0);
  end
  sb_clear_stats();
  start_traffic(param_msgs, param_msgs);
  wait_drained(param_msgs * 6 + 50000);
  for (int d = 0; d < 2; d++) u_chan.set_errors(d, 0.0, 0.0, 1'b0);

  for (int d = 0; d < 2; d++) begin
    goodput = slots_per_cycle(d) * real'(SLOT_BYTES) / (64.0 * 240.0 / 256.0);
    measure($sformatf("goodput_%s", d == AB ? "a_to_b" : "b_to_a"), goodput, "target >=0.97");
    if (goodput < 0.97) fail($sformatf("direction %0d: goodput %0.4f below 0.97", d, goodput));
    measure($sformatf("channel_corrupted_flits_%s", d == AB ? "a_to_b" : "b_to_a"),
            real'(u_chan.corrupted_flits[d]), "target report");
    measure($sformatf("channel_byte_errors_%s", d == AB ? "a_to_b" : "b_to_a"),
            real'(u_chan.byte_errors[d]), "target report");
  end
  for (int e = 0; e < 2; e++) begin
    read_counter(e, CNT_TX_REPLAY, value);
    measure($sformatf("replays_end_%s", e == 0 ? "a" : "b"), real'(value), "target report");
    read_counter(e, CNT_RETRAIN, value);
    measure($sformatf("retrains_end_%s", e == 0 ? "a" : "b"), real'(value), "target report");
  end
endtask

// =============================================================================
// Use case 2, idle power
// =============================================================================
task automatic measure_wake(input int unsigned d, input int unsigned len,
                            output longint unsigned latency);
  longint unsigned start;
  longint unsigned count;
  start = cycle;
  count = delivered[d];
  if (d == AB) u_src_a.send(len);
  else u_src_b.send(len);
  while (delivered[d] == count) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail($sformatf("direction %0d: message after wake not delivered", d));
      latency = cycle - start;
      return;
    end
  end
  latency = last_delivery[d] - start;
endtask

task automatic test_idle_power();
  real             fraction;
  longint unsigned latency;
  longint unsigned worst_wake;
  longint unsigned worst_entry;
  u_watchdog.set_limit(longint'(param_cycles) + 200000);
  bring_up(8, 1'b1);
  if (param_idle != DEF_IDLE_COUNT) begin
    apb_write(END_A, REG_IDLE_COUNT, param_idle);
    apb_write(END_B, REG_IDLE_COUNT, param_idle);
  end

  // Offered load, with no register access while it runs
  u_src_a.load_permille = param_load;
  u_src_b.load_permille = param_load;
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(1000);
  power_on = 1'b1;
  wait_cycles(param_cycles);
  power_on = 1'b0;
  fraction = real'(power_enables) / (20.0 * real'(power_cycles));
  measure($sformatf("clock_enable_fraction_load%0d", param_load / 10), fraction, "target <=0.20");
  for (int u = 0; u < UNITS; u++) begin
    measure($sformatf("clock_enable_fraction_unit%0d", u),
            real'(power_unit[u]) / (2.0 * real'(power_cycles)), "report");
  end
  if (fraction > 0.20) fail($sformatf("clock enables high in %0.4f of unit-cycles", fraction));

  // Standby entry once the traffic stops
  u_src_a.stop();
  u_src_b.stop();
  u_src_a.load_permille = 0;
  u_src_b.load_permille = 0;
  standby_on = 1'b1;
  wait_drained(20000);
  wait_parked(param_idle * 4 + 5000);

  // First message after a wake, each way
  worst_wake = 0;
  for (int d = 0; d < 2; d++) begin
    wait_cycles(param_idle);
    measure_wake(d, 4, latency);
    if (latency > worst_wake) worst_wake = latency;
    wait_drained(20000);
    wait_parked(param_idle * 4 + 5000);
  end
  standby_on = 1'b0;

  worst_entry = (standby_delay_max[END_A] > standby_delay_max[END_B]) ?
                standby_delay_max[END_A] : standby_delay_max[END_B];
  measure("standby_entry_after_idle", real'(worst_entry),
          $sformatf("target <=%0d", param_idle + 32));
  if (worst_entry > param_idle + 32) fail($sformatf("standby requested %0d cycles after the last activity", worst_entry));
  if (standby_entries[END_A] == 0 || standby_entries[END_B] == 0) fail("an end never entered standby");
  measure("wake_first_message", real'(worst_wake), $sformatf("target <=%0d", 64 + param_wake));
  if (worst_wake > 64 + param_wake) fail($sformatf("first message after wake took %0d cycles", worst_wake));
endtask

// =============================================================================
// Use case 3, width change under traffic
// =============================================================================
task automatic test_width_change();
  logic [31:0]     value;
  int unsigned     steps[2] = '{2, 8};
  int unsigned     from;
  longint unsigned start;
  longint unsigned gap;
  longint unsigned width_cycles;
  u_watchdog.set_limit(150000);
  bring_up(8, 1'b0);
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(2000);
  from = 8;
  foreach (steps[i]) begin
    for (int d = 0; d < 2; d++) u_chan.arm_payload_gap(d);
    if (param_replay != 0) begin
      for (int d = 0; d < 2; d++) u_chan.trace_next_payload(d, SEQ_CORRUPT);
      for (int d = 0; d < 2; d++) wait_trace(d, 1, 200);
      wait_cycles(8);
    end
    start = cycle;
    set_ctrl(END_A, steps[i], 1'b0);
    wait_width(steps[i], 20000);
    width_cycles = cycle - start;
    measure($sformatf("width_change_x%0d_to_x%0d_cycles", from, steps[i]), real'(width_cycles),
            "target report");
    wait_cycles(600);

    // The discarded flit of each direction is still waiting for its
    // retransmission when the width write arrives
    if (param_replay != 0) begin
      for (int d = 0; d < 2; d++) begin
        if (u_chan.trace_count(d) < 2) begin
          fail($sformatf("x%0d to x%0d: direction %0d flit corrupted but not retransmitted", from,
                         steps[i], d));
        end else begin
          $display("INFO x%0d to x%0d direction %0d: flit corrupted at x%0d cycle %0d, width write at cycle %0d, retransmitted at x%0d cycle %0d, change done by cycle %0d",
                   from, steps[i], d, u_chan.trace_lanes(d, 0), u_chan.trace_start(d, 0), start,
                   u_chan.trace_lanes(d, 1), u_chan.trace_start(d, 1), start + width_cycles);
          if (u_chan.trace_start(d, 0) >= start || u_chan.trace_start(d, 1) <= start)
            fail($sformatf("x%0d to x%0d: direction %0d replay not pending at the width write",
                           from, steps[i], d));
        end
      end
    end
    gap = (u_chan.payload_gap_max[AB] > u_chan.payload_gap_max[BA]) ?
          u_chan.payload_gap_max[AB] : u_chan.payload_gap_max[BA];
    for (int d = 0; d < 2; d++) u_chan.disarm_payload_gap(d);
    measure($sformatf("width_change_x%0d_to_x%0d_gap", from, steps[i]), real'(gap),
            "target <=128");
    if (gap > 128) fail($sformatf("x%0d to x%0d: %0d cycles without a payload flit", from,
                                  steps[i], gap));
    from = steps[i];
  end
  u_src_a.stop();
  u_src_b.stop();
  wait_drained(40000);
  for (int e = 0; e < 2; e++) begin
    read_counter(e, CNT_WIDTH_CHANGE, value);
    if (value < 3) fail($sformatf("end %0d: WIDTH_CHANGE %0d after x2 to x8 and back", e, value));
    if (param_replay != 0) begin
      read_counter(e, CNT_TX_REPLAY, value);
      measure($sformatf("replays_end_%s", e == 0 ? "a" : "b"), real'(value), "target >0");
      if (value == 0) fail($sformatf("end %0d: no replay during the width change", e));
    end
  end
endtask

// =============================================================================
// Width requests crossing
// =============================================================================
task automatic test_width_cross();
  int unsigned a_width[2] = '{4, 8};
  int unsigned b_width[2] = '{2, 4};
  u_watchdog.set_limit(150000);
  bring_up(8, 1'b0);
  u_src_a.load_permille = 300;
  u_src_b.load_permille = 300;
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(1000);
  foreach (a_width[i]) begin
    int unsigned narrow;
    narrow = (a_width[i] < b_width[i]) ? a_width[i] : b_width[i];
    @(posedge clk);
    fork
      set_ctrl(END_A, a_width[i], 1'b0);
      set_ctrl(END_B, b_width[i], 1'b0);
    join
    wait_width(narrow, 20000);
    wait_cycles(3000);
    wait_width(narrow, 100);
  end
  u_src_a.stop();
  u_src_b.stop();
  wait_drained(40000);
endtask

// =============================================================================
// Retrain with a stuck lane in the direction that carries only ACKs
// =============================================================================
task automatic test_retrain();
  logic [31:0]     value;
  longint unsigned start;
  u_watchdog.set_limit(200000);
  bring_up(8, 1'b0);
  u_src_a.start(param_msgs);
  wait_cycles(1000);
  start = cycle;
  if (param_stuck == "valid") u_chan.set_stuck_valid(BA, 1, 64'hffff_ffff);
  else u_chan.set_stuck_data(BA, 1, 64'h5a5a_5a5a_5a5a_5a5a, 64'hffff_ffff);

  // Release once the ACK-only direction has retrained
  do begin
    wait_cycles(100);
    read_counter(END_B, CNT_RETRAIN, value);
    if (cycle - start > 60000) begin
      fail("no retrain of the stuck direction within 60000 cycles");
      break;
    end
  end while (value == 0);
  u_chan.clear_stuck(BA);
  measure("retrain_escalation_cycles", real'(cycle - start), "target report");
  wait_drained(60000);
  read_counter(END_A, CNT_RETRAIN, value);
  if (value == 0) fail("end A never retrained");

  // Each retrain passes through electrical idle with the link up
  for (int e = 0; e < 2; e++) begin
    if (link_up_eidle[e] == 0) fail($sformatf("end %0d: link_up_o never high in electrical idle", e));
  end
endtask

// =============================================================================
// Standby with the receive sink stalled
// =============================================================================
task automatic test_standby_stall();
  u_watchdog.set_limit(100000);
  bring_up(8, 1'b1);
  u_sink_b.hold = 1'b1;
  u_src_a.start(30);
  wait_cycles(3 * param_idle + 1000);
  if (!m_tvalid[END_B]) fail("end B presents no beat while its sink is stalled");
  u_sink_b.hold = 1'b0;
  wait_drained(20000);
  wait_parked(param_idle * 4 + 5000);
  u_src_a.send(5);
  u_src_b.send(7);
  wait_drained(20000);
  if (stall_standby[END_A] != 0 || stall_standby[END_B] != 0) begin
    fail("electrical idle requested with a beat waiting at the receive port");
  end
endtask

// =============================================================================
// Both ends parked for ten idle counts
// =============================================================================
task automatic test_idle_parked();
  longint unsigned flits_before[2];
  longint unsigned sent;
  u_watchdog.set_limit(100000);
  bring_up(8, 1'b1);
  start_traffic(200, 200);
  wait_drained(20000);
  wait_parked(param_idle * 4 + 5000);
  for (int d = 0; d < 2; d++) flits_before[d] = u_chan.flits[d];
  parked_watch = 1'b1;
  wait_cycles(10 * param_idle);
  parked_watch = 1'b0;
  sent = (u_chan.flits[AB] - flits_before[AB]) + (u_chan.flits[BA] - flits_before[BA]);
  measure("parked_flits", real'(sent), "target 0");
  measure("parked_wakes", real'(parked_breaks[END_A] + parked_breaks[END_B]), "target 0");
  if (sent != 0) fail($sformatf("%0d flits while both ends were parked", sent));
  if (parked_breaks[END_A] + parked_breaks[END_B] != 0) fail("an end left standby with no traffic");
  u_src_a.send(3);
  u_src_b.send(16);
  wait_drained(20000);
endtask

// =============================================================================
// Wake at one PHY wake time
// =============================================================================
task automatic test_wake();
  longint unsigned latency;
  longint unsigned worst;
  u_watchdog.set_limit(100000);
  bring_up(8, 1'b1);
  start_traffic(50, 50);
  wait_drained(20000);
  worst = 0;
  for (int d = 0; d < 2; d++) begin
    for (int len = 1; len <= MSG_MAX_SLOTS; len += 15) begin
      wait_parked(param_idle * 4 + 5000);
      wait_cycles(100);
      measure_wake(d, len, latency);
      if (latency > worst) worst = latency;
      wait_drained(20000);
    end
  end
  measure($sformatf("wake_first_message_w%0d", param_wake), real'(worst),
          $sformatf("target <=%0d", 64 + param_wake));
  if (worst > 64 + param_wake) fail($sformatf("first message after wake took %0d cycles", worst));
endtask

// =============================================================================
// Exact injection of two errors in one codeword
// =============================================================================
task automatic test_fec_exact();
  logic [31:0]     uncorrectable;
  logic [31:0]     crc_fail;
  logic [31:0]     replays;
  longint unsigned flit;
  u_watchdog.set_limit(100000);
  bring_up(8, 1'b0);
  start_traffic(param_msgs, param_msgs);
  for (int i = 0; i < 8; i++) begin
    wait_cycles(500);
    // Bytes 10 and 13 both belong to codeword 1
    flit = u_chan.flits[AB] + 4;
    u_chan.inject(AB, flit, 10, 8'h5a);
    u_chan.inject(AB, flit, 13, 8'h81);
  end
  wait_drained(40000);
  read_counter(END_B, CNT_FEC_UNCORR, uncorrectable);
  read_counter(END_B, CNT_CRC_FAIL, crc_fail);
  read_counter(END_A, CNT_TX_REPLAY, replays);
  measure("fec_exact_discarded_flits", real'(uncorrectable + crc_fail), "target 8");
  measure("fec_exact_replays", real'(replays), "target >=8");
  if (uncorrectable + crc_fail != 8) begin
    fail($sformatf("end B: FEC_UNCORR %0d plus CRC_FAIL %0d after 8 flits with two errors in one codeword",
                   uncorrectable, crc_fail));
  end
  if (replays < 8) fail($sformatf("end A: %0d retransmissions for 8 discarded flits", replays));
endtask

// =============================================================================
// Standby under register polling
// =============================================================================
longint unsigned poll_reads[2];
longint unsigned poll_state_reads[2][8];
longint unsigned poll_bad_state[2];
longint unsigned poll_counter_moves[2];
bit              poll_parked;
logic [31:0]     poll_counter[2][COUNTERS];
bit              poll_counter_seen[2][COUNTERS];

function automatic void poll_clear();
  for (int e = 0; e < 2; e++) begin
    poll_reads[e]         = 0;
    poll_bad_state[e]     = 0;
    poll_counter_moves[e] = 0;
    for (int v = 0; v < 8; v++) poll_state_reads[e][v] = 0;
    for (int k = 0; k < COUNTERS; k++) poll_counter_seen[e][k] = 1'b0;
  end
endfunction

function automatic string end_name(int unsigned e);
  return (e == END_A) ? "A" : "B";
endfunction

// STATUS, then every counter in turn, with a gap between accesses
task automatic poll_end(input int unsigned e, input int unsigned gap,
                        input longint unsigned stop_at);
  logic [31:0] value;
  int unsigned k;
  k = 0;
  while (cycle < stop_at) begin
    if (k == COUNTERS) begin
      read_status(e, value);
      poll_state_reads[e][value[2:0]]++;
      if (poll_parked && (value[2:0] != STATE_STANDBY || !value[STATUS_EIDLE_REQ])) begin
        poll_bad_state[e]++;
        if (poll_bad_state[e] <= 3) begin
          $display("INFO cycle %0d: end %s STATUS %08h (LINK_STATE %0d, EIDLE_REQ %0b) while parked",
                   cycle, end_name(e), value, value[2:0], value[STATUS_EIDLE_REQ]);
        end
      end
    end else begin
      read_counter(e, k, value);
      if (poll_parked && poll_counter_seen[e][k] && value != poll_counter[e][k]) begin
        poll_counter_moves[e]++;
        if (poll_counter_moves[e] <= 3) begin
          $display("INFO cycle %0d: end %s counter %0d moved from %0d to %0d while parked", cycle,
                   end_name(e), k, poll_counter[e][k], value);
        end
      end
      poll_counter[e][k]      = value;
      poll_counter_seen[e][k] = 1'b1;
    end
    poll_reads[e]++;
    k = (k + 1) % (COUNTERS + 1);
    wait_cycles(gap);
  end
endtask

task automatic poll_both(input int unsigned gap, input longint unsigned cycles);
  longint unsigned stop_at;
  stop_at = cycle + cycles;
  fork
    poll_end(END_A, gap, stop_at);
    poll_end(END_B, gap, stop_at);
  join
endtask

function automatic bit parked(int unsigned e);
  return eidle_req[e] && eidle_ack[e];
endfunction

task automatic test_standby_poll();
  int unsigned     gaps[2];
  longint unsigned entries_before[2];
  longint unsigned breaks_before[2];
  longint unsigned flits_before[2];
  longint unsigned latency;
  longint unsigned worst;
  longint unsigned start;
  logic [31:0]     value;
  logic [31:0]     ctrl_x8;
  u_watchdog.set_limit(300000);
  bring_up(8, 1'b1);
  if (param_idle != DEF_IDLE_COUNT) begin
    apb_write(END_A, REG_IDLE_COUNT, param_idle);
    apb_write(END_B, REG_IDLE_COUNT, param_idle);
  end
  gaps[0] = 16;
  gaps[1] = param_idle + 64;
  ctrl_x8 = 32'(WIDTH_X8) | (32'h1 << CTRL_STANDBY_BIT);
  start_traffic(100, 100);
  wait_drained(20000);
  standby_on    = 1'b1;
  release_watch = 1'b1;

  // Standby entry while both ends are polled more often than the idle count
  for (int e = 0; e < 2; e++) entries_before[e] = standby_entries[e];
  poll_clear();
  poll_both(gaps[0], 4 * (param_idle + 32));
  for (int e = 0; e < 2; e++) begin
    $display("INFO entry phase end %s: %0d reads every %0d cycles, STATUS read UP %0d times and STANDBY %0d times, %0d standby entries",
             end_name(e), poll_reads[e], gaps[0], poll_state_reads[e][LINK_UP],
             poll_state_reads[e][STATE_STANDBY], standby_entries[e] - entries_before[e]);
    if (standby_entries[e] == entries_before[e]) begin
      fail($sformatf("end %s: no electrical-idle request in %0d cycles of idle link polled every %0d cycles (last port activity at cycle %0d)",
                     end_name(e), 4 * (param_idle + 32), gaps[0], port_last[e]));
    end
  end

  // Without polling if the polling kept an end awake
  if (!parked(END_A) || !parked(END_B)) begin
    $display("INFO cycle %0d: polling stopped to let both ends park", cycle);
    wait_parked(param_idle * 4 + 5000);
  end

  // Both ends stay parked through polling at both gaps
  foreach (gaps[g]) begin
    if (!parked(END_A) || !parked(END_B)) wait_parked(param_idle * 4 + 5000);
    for (int e = 0; e < 2; e++) begin
      breaks_before[e] = parked_breaks[e];
      flits_before[e]  = u_chan.flits[e];
    end
    poll_clear();
    poll_parked  = 1'b1;
    parked_watch = 1'b1;
    poll_both(gaps[g], (g == 0) ? 4 * param_idle : 6 * (gaps[g] + 3));
    parked_watch = 1'b0;
    poll_parked  = 1'b0;
    for (int e = 0; e < 2; e++) begin
      $display("INFO parked phase end %s: %0d reads every %0d cycles, STATUS read STANDBY %0d times, %0d cycles out of electrical idle, %0d flits sent",
               end_name(e), poll_reads[e], gaps[g], poll_state_reads[e][STATE_STANDBY],
               parked_breaks[e] - breaks_before[e], u_chan.flits[e] - flits_before[e]);
      if (parked_breaks[e] != breaks_before[e]) begin
        fail($sformatf("end %s: left standby while polled every %0d cycles", end_name(e), gaps[g]));
      end
      if (poll_bad_state[e] != 0) begin
        fail($sformatf("end %s: STATUS did not read STANDBY with EIDLE_REQ in %0d of %0d reads",
                       end_name(e), poll_bad_state[e],
                       poll_bad_state[e] + poll_state_reads[e][STATE_STANDBY]));
      end
      if (poll_counter_moves[e] != 0) begin
        fail($sformatf("end %s: %0d counter reads changed while parked", end_name(e),
                       poll_counter_moves[e]));
      end
      if (u_chan.flits[e] != flits_before[e]) begin
        fail($sformatf("end %s: %0d flits sent while polled in standby", end_name(e),
                       u_chan.flits[e] - flits_before[e]));
      end
    end
  end

  // First message after the polling, each way
  worst = 0;
  for (int d = 0; d < 2; d++) begin
    wait_parked(param_idle * 4 + 5000);
    measure_wake(d, 4, latency);
    if (latency > worst) worst = latency;
    wait_drained(20000);
  end
  measure("wake_first_message_after_polling", real'(worst),
          $sformatf("target <=%0d", 64 + param_wake));
  if (worst > 64 + param_wake) fail($sformatf("first message after polling took %0d cycles", worst));

  // A write of 1 to CTRL.WAKE wakes a parked end and nothing else
  wait_parked(param_idle * 4 + 5000);
  breaks_before[END_B] = parked_breaks[END_B];
  flits_before[AB]     = u_chan.flits[AB];
  entries_before[END_A] = standby_entries[END_A];
  parked_watch = 1'b1;
  start = cycle;
  apb_write(END_A, REG_CTRL, ctrl_x8 | (32'h1 << CTRL_WAKE_BIT));
  while (eidle_req[END_A] && cycle - start < 200) @(posedge clk);
  if (eidle_req[END_A]) fail("end A: write of 1 to CTRL.WAKE did not release electrical idle");
  else measure("wake_write_to_release", real'(cycle - start), "target report");
  apb_read(END_A, REG_CTRL, value);
  if (value != ctrl_x8) fail($sformatf("end A: CTRL reads %08h after the wake write, expected %08h", value, ctrl_x8));
  start = cycle;
  while (standby_entries[END_A] == entries_before[END_A] && cycle - start < param_idle * 4 + 5000) begin
    @(posedge clk);
  end
  parked_watch = 1'b0;
  if (standby_entries[END_A] == entries_before[END_A]) begin
    fail("end A: no standby entry after the wake write");
  end else begin
    measure("standby_entry_after_wake_write", real'(standby_delay_last[END_A]),
            $sformatf("target <=%0d", param_idle + 32));
  end
  if (parked_breaks[END_B] != breaks_before[END_B]) fail("end B: woke when end A was woken by CTRL.WAKE");
  if (u_chan.flits[AB] != flits_before[AB]) begin
    fail($sformatf("end A: %0d flits sent after a wake with nothing to send",
                   u_chan.flits[AB] - flits_before[AB]));
  end

  // A width write in standby is held and does not wake
  wait_parked(param_idle * 4 + 5000);
  for (int e = 0; e < 2; e++) begin
    breaks_before[e] = parked_breaks[e];
    flits_before[e]  = u_chan.flits[e];
  end
  parked_watch = 1'b1;
  set_ctrl(END_A, 4, 1'b1);
  wait_cycles(2 * param_idle);
  read_status(END_A, value);
  parked_watch = 1'b0;
  $display("INFO cycle %0d: end A STATUS %08h %0d cycles after a TARGET_WIDTH write in standby", cycle,
           value, 2 * param_idle);
  if (parked_breaks[END_A] != breaks_before[END_A]) fail("end A: TARGET_WIDTH write in standby woke the end");
  if (value[2:0] != STATE_STANDBY) fail($sformatf("end A: LINK_STATE %0d after a TARGET_WIDTH write in standby", value[2:0]));
  if (value[5:4] != WIDTH_X8) fail("end A: transmit width changed in standby");
  if (u_chan.flits[AB] != flits_before[AB] || u_chan.flits[BA] != flits_before[BA]) begin
    fail("flits exchanged after a TARGET_WIDTH write in standby");
  end

  // The held width takes effect after the next wake
  wait_parked(param_idle * 4 + 5000);
  measure_wake(AB, 4, latency);
  if (latency > 64 + param_wake) fail($sformatf("first message after the width write took %0d cycles", latency));
  wait_width(4, 20000, 1'b1);
  wait_drained(20000);
  wait_parked(param_idle * 4 + 5000);
  standby_on    = 1'b0;
  release_watch = 1'b0;

  for (int e = 0; e < 2; e++) begin
    measure($sformatf("standby_entry_polled_end_%s", e == END_A ? "a" : "b"),
            real'(standby_delay_max[e]), $sformatf("target <=%0d", param_idle + 32));
    if (standby_delay_max[e] > param_idle + 32) begin
      fail($sformatf("end %s: standby requested %0d cycles after the idle condition", end_name(e),
                     standby_delay_max[e]));
    end
  end
endtask

// =============================================================================
// Standby while a NAKed flit waits for its retransmission
// =============================================================================
task automatic wait_trace(input int unsigned d, input int unsigned count,
                          input int unsigned limit);
  longint unsigned start;
  start = cycle;
  while (u_chan.trace_count(d) < count) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("direction %0d: traced flit sent %0d times in %0d cycles, waiting for %0d", d,
                     u_chan.trace_count(d), limit, count));
      return;
    end
  end
endtask

task automatic test_standby_replay();
  logic [31:0]     value;
  logic [31:0]     other;
  longint unsigned entries_before[2];
  longint unsigned replays_before[2];
  longint unsigned uncorr_before[2];
  u_watchdog.set_limit(100000);
  bring_up(8, 1'b1);
  apb_write(END_A, REG_IDLE_COUNT, param_idle);
  apb_write(END_B, REG_IDLE_COUNT, param_idle);
  start_traffic(20, 20);
  wait_drained(20000);
  wait_parked(param_idle * 4 + 5000);
  standby_on = 1'b1;

  for (int d = 0; d < 2; d++) begin
    int unsigned rx;
    rx = 1 - d;
    read_counter(d, CNT_TX_REPLAY, value);
    replays_before[d] = value;
    read_counter(rx, CNT_FEC_UNCORR, value);
    uncorr_before[rx] = value;
    wait_parked(param_idle * 4 + 5000);

    // Two flits from a parked end, the first lost twice
    u_chan.trace_next_payload(d, SEQ_UNCORR, SEQ_UNCORR);
    if (d == AB) begin
      u_src_a.send(15);
      u_src_a.send(15);
    end else begin
      u_src_b.send(15);
      u_src_b.send(15);
    end
    wait_trace(d, 1, 2000);

    // From the first transmission of the flit to its delivery
    for (int e = 0; e < 2; e++) begin
      entries_before[e] = standby_entries[e];
      quiet_max[e]      = 0;
    end
    quiet_watch = 1'b1;
    wait_trace(d, 3, 5000);
    quiet_watch = 1'b0;
    wait_drained(20000);

    $display("INFO direction %0d: flit sent %0d times, longest quiet stretch A %0d B %0d cycles, standby entries A %0d B %0d before delivery",
             d, u_chan.trace_count(d), quiet_max[END_A], quiet_max[END_B],
             standby_entries[END_A] - entries_before[END_A],
             standby_entries[END_B] - entries_before[END_B]);
    if (u_chan.trace_count(d) != 3) begin
      fail($sformatf("direction %0d: lost flit sent %0d times, expected 3", d, u_chan.trace_count(d)));
    end
    for (int e = 0; e < 2; e++) begin
      if (quiet_max[e] <= param_idle + 32) begin
        fail($sformatf("direction %0d: end %s never idle for the idle count while the flit waited (%0d cycles)",
                       d, end_name(e), quiet_max[e]));
      end
      if (standby_entries[e] != entries_before[e]) begin
        fail($sformatf("direction %0d: end %s requested electrical idle with a flit waiting for retransmission",
                       d, end_name(e)));
      end
    end
    measure($sformatf("standby_replay_quiet_%s", d == AB ? "a_to_b" : "b_to_a"),
            real'(quiet_max[END_A] < quiet_max[END_B] ? quiet_max[END_A] : quiet_max[END_B]),
            $sformatf("target >%0d", param_idle + 32));

    // Recovered by a second NAK, then both ends park
    wait_parked(param_idle * 4 + 5000);
    read_counter(d, CNT_TX_REPLAY, value);
    read_counter(rx, CNT_FEC_UNCORR, other);
    if (value - replays_before[d] != 2) begin
      fail($sformatf("end %s: %0d retransmissions of the flit lost twice", end_name(d),
                     value - replays_before[d]));
    end
    if (other - uncorr_before[rx] != 2) begin
      fail($sformatf("end %s: FEC_UNCORR rose by %0d for two uncorrectable flits", end_name(rx),
                     other - uncorr_before[rx]));
    end
    for (int e = 0; e < 2; e++) begin
      if (standby_entries[e] == entries_before[e]) begin
        fail($sformatf("direction %0d: end %s did not park after the replay", d, end_name(e)));
      end
    end
  end
  standby_on = 1'b0;

  for (int e = 0; e < 2; e++) begin
    measure($sformatf("standby_entry_after_replay_end_%s", e == END_A ? "a" : "b"),
            real'(standby_delay_max[e]), $sformatf("target <=%0d", param_idle + 32));
    if (standby_delay_max[e] > param_idle + 32) begin
      fail($sformatf("end %s: standby requested %0d cycles after the idle condition", end_name(e),
                     standby_delay_max[e]));
    end
  end
endtask

// =============================================================================
// Errors in retransmitted flits
// =============================================================================
task automatic test_replay_error();
  logic [31:0] value;
  int unsigned rx;
  u_watchdog.set_limit(200000);
  bring_up(8, 1'b0);
  start_traffic(32'hffff_ffff, 32'hffff_ffff);
  wait_cycles(1000);

  // One symbol error in the retransmission, corrected
  for (int d = 0; d < 2; d++) u_chan.trace_next_payload(d, SEQ_UNCORR, SEQ_SYMBOL);
  wait_cycles(2000);
  for (int d = 0; d < 2; d++) begin
    if (u_chan.trace_count(d) != 2) begin
      fail($sformatf("direction %0d: flit lost once sent %0d times, expected 2", d,
                     u_chan.trace_count(d)));
    end
  end

  // The retransmission discarded as well, recovered by the next NAK
  for (int d = 0; d < 2; d++) u_chan.trace_next_payload(d, SEQ_UNCORR, SEQ_UNCORR);
  wait_cycles(2000);
  u_src_a.stop();
  u_src_b.stop();
  wait_drained(40000);
  wait_cycles(200);

  for (int d = 0; d < 2; d++) begin
    logic [31:0] replays;
    logic [31:0] timeouts;
    rx = 1 - d;
    if (u_chan.trace_count(d) != 3) begin
      fail($sformatf("direction %0d: flit lost twice sent %0d times, expected 3", d,
                     u_chan.trace_count(d)));
    end
    read_counter(d, CNT_TX_REPLAY, replays);
    read_counter(d, CNT_REPLAY_TIMEOUT, timeouts);
    measure($sformatf("replays_end_%s", d == AB ? "a" : "b"), real'(replays), "target 3");
    if (replays != 3 + timeouts) begin
      fail($sformatf("end %s: %0d retransmissions with %0d timeouts, expected 3 from NAKs",
                     end_name(d), replays, timeouts));
    end
    read_counter(rx, CNT_FEC_UNCORR, value);
    if (value != 3) fail($sformatf("end %s: FEC_UNCORR %0d, expected 3", end_name(rx), value));
    read_counter(rx, CNT_CRC_FAIL, value);
    if (value != 0) fail($sformatf("end %s: CRC_FAIL %0d, expected 0", end_name(rx), value));
    for (int c = 0; c < 3; c++) begin
      read_counter(rx, CNT_FEC_CORR0 + c, value);
      if (value != ((c == 1) ? 1 : 0)) begin
        fail($sformatf("end %s: FEC_CORR%0d %0d after one corrected retransmission",
                       end_name(rx), c, value));
      end
    end
  end
endtask

// =============================================================================
// Register access between the idle count expiry and the electrical-idle request
// =============================================================================
typedef enum int unsigned {
  RACE_WAKE,
  RACE_WAKE_MESSAGE,
  RACE_WRITE_ZERO,
  RACE_READ
} race_kind_e;

// Offsets around the window, and the release bound taken for "at once"
localparam int unsigned RACE_KINDS       = 4;
localparam int unsigned RACE_BEFORE      = 2;
localparam int unsigned RACE_AFTER       = 2;
localparam int unsigned RACE_RELEASE_MAX = 2;
localparam int unsigned RACE_MESSAGE_LEN = 4;
localparam int unsigned RACE_TRAFFIC     = 6;

// End A seen at each edge, in the same way as the monitors of tb_top
longint unsigned race_access_at;
longint unsigned race_req_rise_at;
longint unsigned race_req_fall_at;
longint unsigned race_ack_rise_at;
longint unsigned race_ack_fall_at;
longint unsigned race_rx_at;
logic            race_req_q;
logic            race_ack_q;

// Requests withdrawn before the acknowledge, both ends
longint unsigned race_withdrawn[2];
logic            race_pending_q[2];

initial begin
  race_access_at   = 0;
  race_req_rise_at = 0;
  race_req_fall_at = 0;
  race_ack_rise_at = 0;
  race_ack_fall_at = 0;
  race_rx_at       = 0;
  race_req_q       = 1'b1;
  race_ack_q       = 1'b1;
  for (int e = 0; e < 2; e++) begin
    race_withdrawn[e] = 0;
    race_pending_q[e] = 1'b0;
  end
end

always @(posedge clk) begin
  if (psel[END_A] && penable[END_A] && pready[END_A]) race_access_at = cycle;
  if (eidle_req[END_A] && !race_req_q) race_req_rise_at = cycle;
  if (!eidle_req[END_A] && race_req_q) race_req_fall_at = cycle;
  if (eidle_ack[END_A] && !race_ack_q) race_ack_rise_at = cycle;
  if (!eidle_ack[END_A] && race_ack_q) race_ack_fall_at = cycle;
  if (rx_valid[END_A] != '0) race_rx_at = cycle;
  race_req_q = eidle_req[END_A];
  race_ack_q = eidle_ack[END_A];

  // A request stays up until the PHY acknowledges it
  for (int e = 0; e < 2; e++) begin
    if (!rst_n[e]) race_pending_q[e] = 1'b0;
    else if (eidle_req[e] && !eidle_ack[e]) race_pending_q[e] = 1'b1;
    else if (eidle_ack[e]) race_pending_q[e] = 1'b0;
    else if (race_pending_q[e]) begin
      race_withdrawn[e]++;
      race_pending_q[e] = 1'b0;
      if (race_withdrawn[e] <= 3) begin
        $display("INFO cycle %0d: end %s withdrew its electrical-idle request before the acknowledge",
                 cycle, end_name(e));
      end
    end
  end
end

function automatic string race_kind_name(race_kind_e race_kind);
  case (race_kind)
    RACE_WAKE:         return "WAKE write";
    RACE_WAKE_MESSAGE: return "WAKE write and message";
    RACE_WRITE_ZERO:   return "write of 0 to WAKE";
    default:           return "CTRL read";
  endcase
endfunction

// Waits for a monitor time stamp to pass a given cycle
task automatic race_wait_after(ref longint unsigned stamp, input longint unsigned after,
                               input longint unsigned limit, input string what);
  longint unsigned start;
  start = cycle;
  while (stamp <= after) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("end A: %s not seen within %0d cycles", what, limit));
      return;
    end
  end
endtask

// Wakes a parked end A with CTRL.WAKE and returns once the PHY has dropped the
// acknowledge, with the last cycle the acknowledge was high and the APB lead
task automatic race_arm(input logic [31:0] ctrl, output longint unsigned quiet_from,
                        output longint unsigned lead);
  longint unsigned called;
  wait_parked(param_idle * 4 + 5000);
  wait_cycles(8);
  called = cycle;
  apb_write(END_A, REG_CTRL, ctrl | (32'h1 << CTRL_WAKE_BIT));
  lead = race_access_at - called;
  race_wait_after(race_ack_fall_at, called, 4 * param_wake + 400, "acknowledge drop after the wake");
  quiet_from = race_ack_fall_at - 1;
endtask

// One register access placed on end A at cycle `at`, as seen by the monitor
task automatic race_access(input race_kind_e race_kind, input logic [31:0] ctrl,
                           input longint unsigned at, input longint unsigned lead);
  logic [31:0] value;
  if (cycle + lead > at) begin
    fail($sformatf("end A: access for cycle %0d cannot be placed from cycle %0d", at, cycle));
    return;
  end
  while (cycle + lead < at) @(posedge clk);
  case (race_kind)
    RACE_WAKE, RACE_WAKE_MESSAGE: apb_write(END_A, REG_CTRL, ctrl | (32'h1 << CTRL_WAKE_BIT));
    RACE_WRITE_ZERO:              apb_write(END_A, REG_CTRL, ctrl);
    default: begin
      apb_read(END_A, REG_CTRL, value);
      if (value != ctrl) fail($sformatf("end A: CTRL reads %08h, expected %08h", value, ctrl));
    end
  endcase
  if (race_access_at != at) begin
    fail($sformatf("end A: access seen at cycle %0d, placed for cycle %0d", race_access_at, at));
  end
endtask

task automatic test_standby_wake_race();
  logic [31:0]     value;
  logic [31:0]     ctrl_x8;
  int unsigned     idle;
  longint unsigned quiet_from;
  longint unsigned lead;
  longint unsigned entry[2];
  longint unsigned window;
  longint unsigned request;
  longint unsigned at;
  longint unsigned latency;
  longint unsigned worst_wake;
  longint unsigned worst_release;
  longint unsigned flits_before;
  longint unsigned cancelled;
  longint unsigned completed;
  int              first;
  int              last;
  u_watchdog.set_limit(2000000);
  bring_up(8, 1'b1);
  if (param_idle != DEF_IDLE_COUNT) begin
    apb_write(END_A, REG_IDLE_COUNT, param_idle);
    apb_write(END_B, REG_IDLE_COUNT, param_idle);
  end
  apb_read(END_A, REG_IDLE_COUNT, value);
  idle    = (value[15:0] == 0) ? 1 : int'(value[15:0]);
  ctrl_x8 = 32'(WIDTH_X8) | (32'h1 << CTRL_STANDBY_BIT);
  start_traffic(50, 50);
  wait_drained(20000);
  standby_on = 1'b1;

  // Undisturbed entry after a wake, twice, to find the request cycle
  for (int c = 0; c < 2; c++) begin
    race_arm(ctrl_x8, quiet_from, lead);
    race_wait_after(race_req_rise_at, quiet_from, idle + 200, "electrical-idle request");
    entry[c] = race_req_rise_at - quiet_from;
  end
  $display("INFO idle count %0d, APB lead %0d, request %0d and %0d cycles after the acknowledge dropped",
           idle, lead, entry[0], entry[1]);
  if (entry[0] != entry[1]) fail("end A: standby entry time differs between two identical wakes");
  if (entry[0] < idle) fail($sformatf("end A: electrical idle requested %0d cycles into an idle count of %0d",
                                      entry[0], idle));
  if (entry[0] > idle + 32) fail($sformatf("end A: electrical idle requested %0d cycles after the idle condition",
                                           entry[0]));
  window = (entry[0] > idle) ? entry[0] - idle : 0;
  measure("standby_race_window", real'(window), "target report, <=32");
  if (failure != "") return;

  // Every offset from before the expiry to after the request
  first         = -int'(RACE_BEFORE);
  last          = int'(window) + int'(RACE_AFTER);
  worst_wake    = 0;
  worst_release = 0;
  cancelled     = 0;
  completed     = 0;
  for (int offset = first; offset <= last; offset++) begin
    for (int k = 0; k < RACE_KINDS; k++) begin
      race_kind_e      race_kind;
      bit              requested;
      string           outcome;
      longint unsigned first_request;
      race_kind = race_kind_e'(k);
      race_arm(ctrl_x8, quiet_from, lead);
      request      = quiet_from + entry[0];
      at           = longint'(quiet_from) + longint'(idle) + longint'(offset);
      flits_before = u_chan.flits[AB];
      race_access(race_kind, ctrl_x8, at, lead);

      // First message after the wake, then traffic both ways
      if (race_kind == RACE_WAKE_MESSAGE) begin
        measure_wake(AB, RACE_MESSAGE_LEN, latency);
        if (latency > worst_wake) worst_wake = latency;
        if (latency > 64 + param_wake) begin
          fail($sformatf("first message after a WAKE write at offset %0d took %0d cycles",
                         offset, latency));
        end
        start_traffic(RACE_TRAFFIC, RACE_TRAFFIC);
        wait_drained(20000);
        $display("INFO offset %0d, %s at cycle %0d: delivered %0d cycles after the send", offset,
                 race_kind_name(race_kind), at, latency);
        continue;
      end

      // A request seen in the cycle after the access may go either way
      wait_cycles(4);
      requested     = race_req_rise_at > quiet_from && race_req_rise_at <= at + 1;
      first_request = requested ? race_req_rise_at : 0;
      if (race_kind != RACE_WAKE) begin
        // Neither the write of 0 nor the read delays the entry or wakes the end
        race_wait_after(race_req_rise_at, quiet_from, idle + 200, "electrical-idle request");
        if (race_req_rise_at > request) begin
          fail($sformatf("end A: %s at offset %0d delayed the request from cycle %0d to %0d",
                         race_kind_name(race_kind), offset, request, race_req_rise_at));
        end
        race_wait_after(race_ack_rise_at, race_req_rise_at - 1, 200, "acknowledge");
        wait_cycles(2 * idle);
        outcome = "entry kept";
        if (race_req_fall_at > race_req_rise_at) begin
          fail($sformatf("end A: %s at offset %0d woke the end at cycle %0d",
                         race_kind_name(race_kind), offset, race_req_fall_at));
        end
      end else if (requested) begin
        // Request already out: kept until the acknowledge, then woken at once
        completed++;
        outcome = "completed and woken";
        race_wait_after(race_req_fall_at, race_req_rise_at, 200, "release after the acknowledge");
        if (race_ack_rise_at < race_req_rise_at || race_ack_rise_at >= race_req_fall_at) begin
          fail($sformatf("end A: WAKE write at offset %0d, request at %0d released at %0d before the acknowledge",
                         offset, race_req_rise_at, race_req_fall_at));
        end else begin
          if (race_req_fall_at - race_ack_rise_at > worst_release) begin
            worst_release = race_req_fall_at - race_ack_rise_at;
          end
          if (race_req_fall_at - race_ack_rise_at > RACE_RELEASE_MAX) begin
            fail($sformatf("end A: WAKE write at offset %0d released %0d cycles after the acknowledge",
                           offset, race_req_fall_at - race_ack_rise_at));
          end
        end
        race_wait_after(race_ack_fall_at, race_req_fall_at, 4 * param_wake + 400,
                        "acknowledge drop after the wake");
        race_wait_after(race_req_rise_at, race_ack_fall_at, idle + 200, "second electrical-idle request");
        if (race_req_rise_at - (race_ack_fall_at - 1) > idle + 32) begin
          fail($sformatf("end A: after the wake at offset %0d, request %0d cycles after the acknowledge dropped",
                         offset, race_req_rise_at - (race_ack_fall_at - 1)));
        end
      end else begin
        // Entry cancelled: the count restarts from the write
        race_wait_after(race_req_rise_at, quiet_from, idle + 200, "electrical-idle request after the cancel");
        if (race_req_rise_at < at + idle) begin
          race_wait_after(race_ack_rise_at, race_req_rise_at - 1, 200, "acknowledge");
          for (int c = 0; c < 2 * idle && race_req_fall_at <= race_ack_rise_at; c++) begin
            @(posedge clk);
          end
          if (race_req_fall_at > race_ack_rise_at) begin
            outcome = $sformatf("not cancelled, released %0d cycles after the acknowledge",
                                race_req_fall_at - race_ack_rise_at);
          end else begin
            outcome = $sformatf("not cancelled, end still parked %0d cycles after the acknowledge",
                                2 * idle);
          end
          fail($sformatf("end A: WAKE write at offset %0d (cycle %0d), request at %0d before the idle count ran again (%s)",
                         offset, at, race_req_rise_at, outcome));
        end else begin
          cancelled++;
          outcome = "cancelled";
          if (race_req_rise_at > at + idle + 32) begin
            fail($sformatf("end A: WAKE write at offset %0d (cycle %0d), request at %0d, more than the idle count plus 32 later",
                           offset, at, race_req_rise_at));
          end
        end
      end
      if (race_rx_at > quiet_from) begin
        fail($sformatf("end A: a flit arrived during the %s at offset %0d", race_kind_name(race_kind),
                       offset));
      end
      if (u_chan.flits[AB] != flits_before) begin
        fail($sformatf("end A: %0d flits sent after the %s at offset %0d with nothing to send",
                       u_chan.flits[AB] - flits_before, race_kind_name(race_kind), offset));
      end
      $display("INFO offset %0d, %s at cycle %0d: request at %0d (undisturbed %0d), %s", offset,
               race_kind_name(race_kind), at, first_request != 0 ? first_request : race_req_rise_at,
               request, outcome);
    end
  end
  wait_parked(param_idle * 4 + 5000);
  standby_on = 1'b0;

  $display("INFO offsets %0d to %0d: %0d WAKE writes cancelled the entry, %0d woke the end after it",
           first, last, cancelled, completed);
  measure("standby_race_release_after_ack", real'(worst_release),
          $sformatf("target <=%0d", RACE_RELEASE_MAX));
  measure("standby_race_first_message", real'(worst_wake), $sformatf("target <=%0d", 64 + param_wake));
  for (int e = 0; e < 2; e++) begin
    if (race_withdrawn[e] != 0) begin
      fail($sformatf("end %s: %0d electrical-idle requests withdrawn before the acknowledge",
                     end_name(e), race_withdrawn[e]));
    end
    measure($sformatf("standby_race_entry_end_%s", e == END_A ? "a" : "b"),
            real'(standby_delay_max[e]), $sformatf("target <=%0d", idle + 32));
    if (standby_delay_max[e] > idle + 32) begin
      fail($sformatf("end %s: standby requested %0d cycles after the idle condition", end_name(e),
                     standby_delay_max[e]));
    end
  end
endtask
