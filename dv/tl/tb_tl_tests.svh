// =============================================================================
// tb_tl_tests.svh : Tests of the transaction layer bench
// =============================================================================

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic apb_write(int unsigned side, logic [11:0] addr, logic [31:0] data);
    if (side == SIDE_A) u_apb_a.write(addr, data);
    else u_apb_b.write(addr, data);
  endtask

  task automatic apb_read(int unsigned side, logic [11:0] addr, output logic [31:0] data);
    if (side == SIDE_A) u_apb_a.read(addr, data);
    else u_apb_b.read(addr, data);
  endtask

  task automatic counter(int unsigned side, int unsigned k, output logic [31:0] value);
    apb_read(side, REG_COUNTERS + 12'(4 * k), value);
  endtask

  task automatic expect_counter(int unsigned side, int unsigned k, longint unsigned expected, string name);
    logic [31:0] value;
    counter(side, k, value);
    if (value != 32'(expected)) tl_error($sformatf("side %0d counter %s = %0d, expected %0d", side, name, value, expected));
  endtask

  // ===========================================================================
  // Transactions
  // ===========================================================================
  function automatic void submit(int idx);
    if (txns[idx].side == SIDE_A) u_mgr_a.submit(idx);
    else u_mgr_b.submit(idx);
  endfunction

  function automatic longint unsigned region_base(region_e region);
    case (region)
      REGION_SLVERR: return SLVERR_BASE;
      REGION_DECERR: return DECERR_BASE;
      REGION_DEVICE: return DEVICE_BASE;
      REGION_HANG:   return HANG_BASE;
      REGION_SLOW:   return SLOW_BASE;
      default:       return MEM_BASE;
    endcase
  endfunction

  function automatic int unsigned region_pages(region_e region);
    return region == REGION_MEM ? RANDOM_PAGES : SMALL_PAGES;
  endfunction

  function automatic int unsigned pick_len();
    int unsigned r = $urandom_range(99);
    if (r < 55) return $urandom_range(3);
    if (r < 85) return $urandom_range(15, 4);
    return $urandom_range(255, 16);
  endfunction

  function automatic int unsigned pick_cache(bit write);
    int unsigned buffered[4] = '{4'b0011, 4'b0111, 4'b1111, 4'b0001};
    int unsigned plain[2]    = '{4'b0000, 4'b0010};
    if (!write) return $urandom_range(15);
    if ($urandom_range(99) < gen_buf_pct) return buffered[$urandom_range(3)];
    return plain[$urandom_range(1)];
  endfunction

  // Addresses of a burst inside one page; -1 draws a field at random
  function automatic longint unsigned place(longint unsigned page, int unsigned burst, int unsigned size,
                                            inout int unsigned len, input bit unaligned);
    longint unsigned bytes = longint'(1) << size;
    longint unsigned total;
    longint unsigned offset;
    case (burst)
      BURST_FIXED: begin
        if (len > 15) len = len % 16;
        offset = unaligned ? $urandom_range(PAGE_BYTES - 1) : bytes * $urandom_range(PAGE_BYTES / bytes - 1);
      end
      BURST_WRAP: begin
        len    = (len >= 15) ? 15 : (len >= 7) ? 7 : (len >= 3) ? 3 : 1;
        offset = bytes * $urandom_range(PAGE_BYTES / bytes - 1);
      end
      default: begin
        total = longint'(len + 1) * bytes;
        if (total > PAGE_BYTES) begin
          len   = PAGE_BYTES / bytes - 1;
          total = PAGE_BYTES;
        end
        offset = bytes * $urandom_range((PAGE_BYTES - total) / bytes);
        if (unaligned && size != 0) offset += $urandom_range(bytes - 1);
      end
    endcase
    return page + offset;
  endfunction

  function automatic int make(int unsigned side, bit write, region_e region, int burst = -1, int size = -1,
                              int len = -1, int cache = -1, int relaxed = -1, int id = -1,
                              int unaligned = -1, bit full = 1'b0);
    longint unsigned page;
    longint unsigned addr;
    int unsigned     b;
    int unsigned     s;
    int unsigned     l;
    int              idx;
    int unsigned     bursts[$];
    bit              lock;

    page = alloc_page(1 - side, region_base(region), region_pages(region), write);
    if (page == '1) return -1;
    for (int k = 0; k < 3; k++) if (gen_burst_mask[k]) bursts.push_back(k);
    b    = (burst >= 0) ? burst : bursts[$urandom_range(bursts.size() - 1)];
    s    = (size >= 0) ? size : $urandom_range(6);
    l    = (len >= 0) ? len : pick_len();
    if (l > gen_max_len) l = gen_max_len;
    addr = place(page, b, s, l, (unaligned >= 0) ? unaligned[0] : $urandom_range(99) < gen_unaligned_pct);
    lock = (cache < 0 && $urandom_range(99) < 3);
    idx  = new_txn(side, write, (id >= 0) ? id : $urandom_range(gen_ids - 1), addr, l, s, b,
                   (cache >= 0) ? cache : pick_cache(write),
                   (relaxed >= 0) ? relaxed[0] : $urandom_range(99) < gen_relaxed_pct, lock,
                   $urandom_range(7), $urandom_range(15));
    txns[idx].locked = 1'b1;
    if (write) fill_write(idx, full ? 0 : gen_sparse_pct, full);
    return idx;
  endfunction

  // A transaction at a given address, outside the page locks
  function automatic int make_at(int unsigned side, bit write, longint unsigned addr, int unsigned burst,
                                 int unsigned size, int unsigned len, int unsigned cache, int unsigned id,
                                 bit relaxed = 1'b0);
    int idx = new_txn(side, write, id, addr, len, size, burst, cache, relaxed);
    if (write) fill_write(idx, 0, 1'b1);
    return idx;
  endfunction

  // ===========================================================================
  // Waiting
  // ===========================================================================
  // Posted writes kept at a session end are answered already but must still land
  function automatic bit quiet();
    return open_count(SIDE_A) == 0 && open_count(SIDE_B) == 0 && u_mgr_a.queued() == 0 && u_mgr_b.queued() == 0 &&
           posted_to_land(SIDE_A) == 0 && posted_to_land(SIDE_B) == 0;
  endfunction

  task automatic wait_quiet(longint unsigned limit);
    longint unsigned start = now();
    while (!quiet() && now() - start < limit) @(posedge clk);
    if (!quiet()) tl_error($sformatf("traffic not finished within %0d cycles: %0d and %0d open, %0d and %0d queued, %0d and %0d posted writes to land",
                                     limit, open_count(SIDE_A), open_count(SIDE_B), u_mgr_a.queued(), u_mgr_b.queued(),
                                     posted_to_land(SIDE_A), posted_to_land(SIDE_B)));
  endtask

  task automatic wait_done(int idx, longint unsigned limit);
    longint unsigned start = now();
    while (!txns[idx].responded && now() - start < limit) @(posedge clk);
    if (!txns[idx].responded) tl_error($sformatf("no response within %0d cycles, %s", limit, txn_text(idx)));
  endtask

  task automatic wait_session(longint unsigned limit);
    logic [31:0]     status_a;
    logic [31:0]     status_b;
    longint unsigned start = now();
    do begin
      apb_read(SIDE_A, REG_STATUS, status_a);
      apb_read(SIDE_B, REG_STATUS, status_b);
    end while (!(status_a[ST_SESSION_UP] && status_b[ST_SESSION_UP]) && now() - start < limit);
    if (!(status_a[ST_SESSION_UP] && status_b[ST_SESSION_UP]))
      tl_error($sformatf("no session within %0d cycles: STATUS %08h and %08h", limit, status_a, status_b));
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================
  // A side on hold gets no new random requests
  bit hold[SIDES];

  task automatic traffic(int unsigned count, int unsigned max_open, bit use_a, bit use_b, int unsigned err_pct,
                         int unsigned write_pct);
    int unsigned issued = 0;
    int          idx;
    region_e     region;
    while (issued < count) begin
      for (int unsigned side = 0; side < SIDES; side++) begin
        if ((side == SIDE_A && !use_a) || (side == SIDE_B && !use_b) || hold[side]) continue;
        if (open_count(side) >= max_open || issued >= count) continue;
        region = REGION_MEM;
        if ($urandom_range(99) < err_pct) region = $urandom_range(1) ? REGION_SLVERR : REGION_DECERR;
        idx = make(side, $urandom_range(99) < write_pct, region);
        if (idx >= 0) begin
          submit(idx);
          issued++;
        end
      end
      @(posedge clk);
    end
  endtask

  // Backpressure and latency everywhere
  function automatic void rough(int unsigned delay);
    for (int s = 0; s < SIDES; s++) begin
      mgr_rready_pct[s]       = 70;
      mgr_bready_pct[s]       = 70;
      mgr_valid_pct[s]        = 80;
      mem_ready_pct[s]        = 70;
      mem_lat_min[s]          = 1;
      mem_lat_max[s]          = 40;
      mem_interleave_pct[s]   = 30;
      mem_rvalid_pct[s]       = 85;
      stream_delay[s]         = delay;
      stream_in_ready_pct[s]  = 80;
      stream_out_valid_pct[s] = 80;
      stream_repack[s]        = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Sessions and resets
  // ===========================================================================
  task automatic drop_link(int unsigned cycles);
    for (int s = 0; s < SIDES; s++) begin
      mode_now[s] = MODE_EITHER;
      session_uncertain(s);
    end
    @(posedge clk);
    link_up <= 1'b0;
    repeat (40) @(posedge clk);
    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_DOWN;
    repeat (cycles) @(posedge clk);
    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_EITHER;
    link_up <= 1'b1;
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
  endtask

  // Reset one end alone; an AR and an APB read start in the first cycle after it

  task automatic reset_end(int unsigned side, int unsigned cycles, bit uncertain = 1'b1);
    int          probe;
    longint      released;
    logic [31:0] value;
    int unsigned valid_pct = mgr_valid_pct[side];
    hold[side] = 1'b1;
    if (uncertain) begin
      session_uncertain(side);
      session_uncertain(1 - side);
    end
    mode_now[1 - side] = MODE_EITHER;
    @(posedge clk);
    rst_n[side] <= 1'b0;
    repeat (cycles) @(posedge clk);
    mode_now[side] = MODE_DOWN;
    probe = make(side, 1'b0, REGION_MEM, BURST_INCR, 6, 0);
    mgr_valid_pct[side] = 100;
    submit(probe);
    @(posedge clk);
    rst_n[side] <= 1'b1;
    released = now();
    if (side == SIDE_A) u_apb_a.read(REG_ID, value);
    else u_apb_b.read(REG_ID, value);
    if (value != ID_VALUE) tl_error($sformatf("side %0d: ID read in the first cycle after reset = %08h", side, value));
    if ((side == SIDE_A ? u_apb_a.last_waits : u_apb_b.last_waits) != 0)
      tl_error($sformatf("side %0d: APB transfer set up in the first cycle after reset took wait states", side));
    wait_done(probe, 2000);
    hold[side]          = 1'b0;
    mode_now[side]      = MODE_EITHER;
    mgr_valid_pct[side] = valid_pct;
    // Valid rises at the first edge after release; the transfer is taken in the
    // second cycle at the latest
    if (txns[probe].t_req > released + 3)
      tl_error($sformatf("side %0d: AR raised in the first cycle after reset accepted %0d cycles after release, expected 3 at most",
                         side, txns[probe].t_req - released));
    if (txns[probe].got_resp != RESP_SLVERR)
      tl_error($sformatf("side %0d: read in the first cycle after reset answered %0d, expected SLVERR", side, txns[probe].got_resp));
    $display("MEASURE reset_%s_first_ar_accept %0d cycles after release", side == SIDE_A ? "a" : "b",
             txns[probe].t_req - released);
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      if (uncertain) session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
  endtask

  // CTRL.ENABLE cleared on one end; the peer's session ends at the init that
  // follows the new enable. With quiet_down, requests of that end taken
  // before the end of the quiet time count as taken while down.
  task automatic disable_end(int unsigned side, int unsigned cycles, bit quiet_down = 1'b0);
    logic [31:0]     counted_before;
    logic [31:0]     counted_after;
    longint          disabled;
    longint          enabled;
    longint          up;
    longint unsigned fewest = 0;
    longint unsigned most   = 0;
    counter(side, CNT_NO_SESSION, counted_before);
    for (int s = 0; s < SIDES; s++) begin
      mode_now[s] = MODE_EITHER;
      session_uncertain(s);
    end
    ctrl_enable[side] = 1'b0;
    apb_write(side, REG_CTRL, 0);
    disabled = now();
    repeat (20) @(posedge clk);
    mode_now[side] = MODE_DOWN;
    repeat (cycles) @(posedge clk);
    if (!quiet_down) mode_now[side] = MODE_EITHER;
    ctrl_enable[side] = 1'b1;
    enabled = now();
    apb_write(side, REG_CTRL, 1);
    if (quiet_down) begin
      while (now() < enabled + QUIET_CYCLES - 16) @(posedge clk);
      mode_now[side] = MODE_EITHER;
    end
    wait_session(20000);
    up = now();
    repeat (4) @(posedge clk);

    // Requests and completions that arrive while disabled are counted once per cycle
    foreach (rx_req_at[side][t]) begin
      if (t > disabled + 20 && t < enabled && rx_first_at[side].exists(t)) fewest++;
      if (t >= disabled - 10 && t <= up) most += rx_req_at[side][t];
    end
    counter(side, CNT_NO_SESSION, counted_after);
    $display("MEASURE no_session_side_%0d %0d counted, %0d to %0d expected", side, counted_after - counted_before, fewest, most);
    if (counted_after - counted_before < fewest || counted_after - counted_before > most)
      tl_error($sformatf("side %0d: NO_SESSION grew by %0d while disabled, expected %0d to %0d", side, counted_after - counted_before,
                         fewest, most));
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
  endtask

  // ===========================================================================
  // Start and end
  // ===========================================================================
  task automatic start(longint unsigned watchdog);
    defaults();
    u_watchdog.set_limit(watchdog);
    repeat (5) @(posedge clk);
    rst_n[SIDE_A] <= 1'b1;
    rst_n[SIDE_B] <= 1'b1;
    repeat (3) @(posedge clk);
    link_up <= 1'b1;
    wait_session(5000);
  endtask

  task automatic finish_test(bit strict_errors = 1'b1);
    logic [31:0] value;
    final_checks();
    for (int s = 0; s < SIDES; s++) begin
      expect_counter(s, CNT_OVERDRAW, 0, "OVERDRAW");
      if (strict_errors) begin
        expect_counter(s, CNT_MALFORMED, 0, "MALFORMED");
        expect_counter(s, CNT_UNEXPECTED, 0, "UNEXPECTED");
      end
    end
    verdict_given = 1'b1;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask

  // ===========================================================================
  // Every burst type, size and alignment in both directions
  // ===========================================================================
  task automatic test_burst_types();
    int idx;
    int lens[4] = '{0, 1, 7, 15};
    start(400000);
    for (int side = 0; side < SIDES; side++) begin
      for (int burst = 0; burst < 3; burst++) begin
        for (int size = 0; size < 7; size++) begin
          for (int v = 0; v < 8; v++) begin
            while (open_count(side) >= 12) @(posedge clk);
            idx = make(side, v[0], REGION_MEM, burst, size, (burst == BURST_INCR && v >= 6) ? 16 + $urandom_range(239) : lens[v / 2],
                       -1, -1, -1, v[1]);
            if (idx >= 0) submit(idx);
          end
        end
      end
    end
    wait_quiet(200000);

    // Exclusive accesses are plain ones answered OKAY
    for (int side = 0; side < SIDES; side++) begin
      for (int k = 0; k < 4; k++) begin
        idx = make(side, k[0], REGION_MEM, BURST_INCR, 3, 1, 4'b0010);
        txns[idx].lock = 1'b1;
        submit(idx);
      end
    end
    wait_quiet(20000);
    traffic(600, 16, 1, 1, 0, 50);
    wait_quiet(200000);
    finish_test();
  endtask

  // ===========================================================================
  // Long mixed traffic in both directions
  // ===========================================================================
  task automatic test_mixed_random(int unsigned count, int unsigned delay, int unsigned drops);
    start(800000);
    rough(delay);
    gen_relaxed_pct = 20;
    gen_ids         = 16;
    if (drops == 0) begin
      traffic(count, 24, 1, 1, 5, 50);
    end else begin
      fork
        traffic(count, 24, 1, 1, 5, 50);
        begin
          for (int d = 0; d < drops; d++) begin
            repeat (3000 + $urandom_range(2000)) @(posedge clk);
            if (d % 3 == 0) drop_link(100 + $urandom_range(300));
            else reset_end(d % 3 == 1 ? SIDE_A : SIDE_B, 10 + $urandom_range(20));
          end
        end
      join
    end
    wait_quiet(400000);
    $display("MEASURE mixed_transactions %0d", txn_count);
    finish_test(drops == 0);
  endtask

  // ===========================================================================
  // Credits exhausted by a stalled far memory
  // ===========================================================================
  task automatic test_credits_exhausted();
    int              idx;
    longint unsigned p_before;
    longint unsigned np_before;
    longint unsigned p_stall;
    longint unsigned np_stall;
    start(400000);
    mem_stall[SIDE_B] = 1'b1;
    p_before  = tx_type_msgs[SIDE_A][MSG_P_WR] + tx_type_msgs[SIDE_A][MSG_P_DATA];
    np_before = tx_type_msgs[SIDE_A][MSG_NP_RD];
    for (int k = 0; k < 120; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 1, 4'b0011, 0, -1, 0, 1'b1);
      if (idx >= 0) submit(idx);
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 0, $urandom_range(7), 0);
      if (idx >= 0 && k < 90) submit(idx);
    end
    repeat (3000) @(posedge clk);
    p_stall  = tx_type_msgs[SIDE_A][MSG_P_WR] + tx_type_msgs[SIDE_A][MSG_P_DATA] - p_before;
    np_stall = tx_type_msgs[SIDE_A][MSG_NP_RD] - np_before;
    $display("MEASURE credits_p_messages_during_stall %0d (P queue %0d headers %0d slots)", p_stall, RX_P_HDR, RX_P_DATA);
    $display("MEASURE credits_np_messages_during_stall %0d (NP queue %0d headers)", np_stall, RX_NP_HDR);
    if (p_stall >= 120) tl_error("the stall did not exhaust the posted credits");
    mem_stall[SIDE_B] = 1'b0;
    wait_quiet(100000);
    traffic(300, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Completion buffer full behind a stalled R channel
  // ===========================================================================
  task automatic test_cbuf_full();
    int              idx;
    longint unsigned np_before;
    longint unsigned np_block;
    start(400000);
    mgr_rready_pct[SIDE_A] = 0;
    np_before = tx_type_msgs[SIDE_A][MSG_NP_RD];
    for (int k = 0; k < 40; k++) begin
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 15, 4'b0010, $urandom_range(3), 0);
      if (idx >= 0) submit(idx);
    end
    repeat (3000) @(posedge clk);
    np_block = tx_type_msgs[SIDE_A][MSG_NP_RD] - np_before;
    $display("MEASURE cbuf_reads_sent_while_blocked %0d (room for %0d)", np_block, CBUF_SLOTS / 64);
    if (np_block > CBUF_SLOTS / 64)
      tl_error($sformatf("%0d reads of 64 slots sent with a completion buffer of %0d slots and R stalled", np_block, CBUF_SLOTS));
    if (np_block == 0) tl_error("no read sent while R was stalled");

    // Traffic the other way keeps flowing meanwhile
    traffic(100, 16, 0, 1, 0, 50);
    mgr_rready_pct[SIDE_A] = 100;
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Every tag in use behind a slow far memory
  // ===========================================================================
  task automatic test_tags_exhausted();
    int          idx;
    logic [31:0] status;
    int unsigned most = 0;
    start(400000);
    mem_lat_min[SIDE_B] = 1500;
    mem_lat_max[SIDE_B] = 1500;
    for (int k = 0; k < 100; k++) begin
      idx = make_at(SIDE_A, 1'b0, MEM_BASE + 64'(PAGE_BYTES) * (RANDOM_PAGES + k % 32) + 64'(64 * (k / 32)),
                    BURST_INCR, 2, 0, 4'b0010, k % 16);
      submit(idx);
    end
    repeat (600) @(posedge clk);
    for (int k = 0; k < 20; k++) begin
      apb_read(SIDE_A, REG_STATUS, status);
      if (status[15:8] > most) most = status[15:8];
    end
    $display("MEASURE tags_used_most %0d of %0d", most, TAGS);
    if (most != TAGS) tl_error($sformatf("STATUS.TAGS_USED reached %0d with 100 reads waiting, expected %0d", most, TAGS));
    if (tx_type_msgs[SIDE_A][MSG_NP_RD] > TAGS) tl_error($sformatf("%0d reads sent with %0d tags", tx_type_msgs[SIDE_A][MSG_NP_RD], TAGS));
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Session end in mid-traffic, and requests while it is down
  // ===========================================================================
  task automatic test_session_drop();
    int          idx;
    int          down[$];
    longint      slowest = 0;
    logic [31:0] ends_a;
    logic [31:0] ends_b;
    start(600000);
    rough(33);
    fork
      traffic(1500, 24, 1, 1, 0, 50);
      begin
        repeat (2500) @(posedge clk);
        for (int s = 0; s < SIDES; s++) begin
          mode_now[s] = MODE_EITHER;
          session_uncertain(s);
        end
        @(posedge clk);
        link_up <= 1'b0;
        repeat (40) @(posedge clk);
        for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_DOWN;

        // Answered at once with SLVERR, nothing sent
        for (int k = 0; k < 6; k++) begin
          idx = make(k % 2, k < 3, REGION_MEM, BURST_INCR, 6, 3, -1, -1, 150 + k);
          submit(idx);
          down.push_back(idx);
        end
        foreach (down[i]) wait_done(down[i], 4000);
        repeat (200) @(posedge clk);
        for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_EITHER;
        link_up <= 1'b1;
        wait_session(20000);
        repeat (4) @(posedge clk);
        for (int s = 0; s < SIDES; s++) begin
          session_uncertain(s);
          mode_now[s] = MODE_UP;
        end
      end
    join
    wait_quiet(400000);
    // The specification asks for an answer at once without a bound, so the delay is reported
    foreach (down[i]) begin
      automatic longint from = txns[down[i]].t_req > txns[down[i]].t_wlast ? txns[down[i]].t_req : txns[down[i]].t_wlast;
      if (txns[down[i]].t_first_resp - from > slowest) slowest = txns[down[i]].t_first_resp - from;
    end
    $display("MEASURE session_down_answer_max %0d cycles after request and data", slowest);
    counter(SIDE_A, CNT_SESSION_END, ends_a);
    counter(SIDE_B, CNT_SESSION_END, ends_b);
    if (ends_a != 1 || ends_b != 1) tl_error($sformatf("SESSION_END counters %0d and %0d, expected 1", ends_a, ends_b));
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Reset of one end alone in mid-traffic
  // ===========================================================================
  task automatic test_reset_end(int unsigned side);
    start(600000);
    rough(33);
    fork
      traffic(1500, 24, 1, 1, 0, 50);
      begin
        repeat (2500) @(posedge clk);
        reset_end(side, 20);
      end
    join
    wait_quiet(400000);
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Completion timer
  // ===========================================================================
  task automatic check_timeouts(int list[$], int unsigned timeout, int unsigned bounded);
    longint took;
    foreach (list[i]) begin
      took = txns[list[i]].t_first_resp - txns[list[i]].t_req;
      if (txns[list[i]].got_resp != RESP_SLVERR || (!txns[list[i]].write && rresp_got[longint'(list[i]) * 256] != RESP_SLVERR))
        tl_error($sformatf("timed-out request answered %0d, %s", txns[list[i]].got_resp, txn_text(list[i])));
      if (took < timeout) tl_error($sformatf("answered %0d cycles after its request, before the timeout of %0d, %s", took, timeout, txn_text(list[i])));
      if (i < bounded && took > 2 * timeout + 16 + LATENCY_LIMIT)
        tl_error($sformatf("answered %0d cycles after its request, past 2 x %0d + 16 + %0d, %s", took, timeout, LATENCY_LIMIT, txn_text(list[i])));
    end
  endtask

  task automatic test_timeout();
    int          idx;
    int          list[$];
    logic [31:0] value;
    start(200000);
    apb_write(SIDE_A, REG_CPL_TIMEOUT, 300);
    apb_write(SIDE_A, REG_IRQ_ENABLE, 32'h1 << IRQ_TIMEOUT);
    late_ok_now[SIDE_A] = 1'b1;
    for (int k = 0; k < 8; k++) begin
      idx = make(SIDE_A, 1'b0, REGION_HANG, BURST_INCR, 4, k % 4, 4'b0010, 0, 200 + k);
      submit(idx);
      list.push_back(idx);
    end
    foreach (list[i]) wait_done(list[i], 5000);
    late_ok_now[SIDE_A] = 1'b0;
    check_timeouts(list, 300, 8);
    expect_counter(SIDE_A, CNT_TIMEOUT, 8, "TIMEOUT");
    apb_read(SIDE_A, REG_IRQ_STATUS, value);
    if (!value[IRQ_TIMEOUT] || !irq[SIDE_A]) tl_error($sformatf("TIMEOUT interrupt not raised: IRQ_STATUS %08h irq_o %0d", value, irq[SIDE_A]));
    apb_write(SIDE_A, REG_IRQ_STATUS, 32'h1 << IRQ_TIMEOUT);
    @(posedge clk);
    if (irq[SIDE_A]) tl_error("irq_o still high after the TIMEOUT bit was cleared");

    // Normal reads still work, short enough for the 300-cycle timer
    gen_max_len = 15;
    traffic(100, 8, 1, 1, 0, 0);
    wait_quiet(50000);
    final_checks();
    verdict_given = 1'b1;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask

  task automatic test_late_completion();
    int list[$];
    int idx;
    start(200000);
    apb_write(SIDE_A, REG_CPL_TIMEOUT, 300);
    mem_slow_lat[SIDE_B] = 900;
    late_ok_now[SIDE_A]  = 1'b1;
    for (int k = 0; k < 8; k++) begin
      idx = make(SIDE_A, k >= 6, REGION_SLOW, BURST_INCR, 6, k % 2, 4'b0010, 0, 200 + k);
      submit(idx);
      list.push_back(idx);
    end
    foreach (list[i]) wait_done(list[i], 5000);
    late_ok_now[SIDE_A] = 1'b0;
    check_timeouts(list, 300, 8);

    // The late completions arrive and are dropped
    repeat (1500) @(posedge clk);
    expect_counter(SIDE_A, CNT_TIMEOUT, 8, "TIMEOUT");
    expect_counter(SIDE_A, CNT_UNEXPECTED, 0, "UNEXPECTED");
    gen_max_len = 15;
    traffic(200, 8, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Completions nobody asked for, and an unknown message type
  // ===========================================================================
  task automatic test_unexpected_cpl();
    logic [127:0] h;
    logic [31:0]  value;
    start(200000);
    apb_write(SIDE_A, REG_IRQ_ENABLE, 32'h1 << IRQ_PROTO_ERR);
    h         = '0;
    h[3:0]    = 4'd1;
    h[7:4]    = MSG_CPL_RD;
    h[15:8]   = 8'd40;
    h[31:16]  = 16'h3;
    h[40:36]  = 5'd1;
    h[41]     = 1'b1;
    stream_inject[SIDE_B].push_back(h);
    stream_inject[SIDE_B].push_back({4{32'hDEADBEEF}});
    repeat (100) @(posedge clk);
    expect_counter(SIDE_A, CNT_UNEXPECTED, 1, "UNEXPECTED");
    apb_read(SIDE_A, REG_IRQ_STATUS, value);
    if (!value[IRQ_PROTO_ERR] || !irq[SIDE_A]) tl_error($sformatf("PROTO_ERR interrupt not raised: IRQ_STATUS %08h", value));
    h         = '0;
    h[7:4]    = MSG_CPL_WR;
    h[15:8]   = 8'd41;
    h[41]     = 1'b1;
    stream_inject[SIDE_B].push_back(h);
    repeat (100) @(posedge clk);
    expect_counter(SIDE_A, CNT_UNEXPECTED, 2, "UNEXPECTED");

    // Unknown type 0x3
    h       = '0;
    h[7:4]  = 4'h3;
    stream_inject[SIDE_B].push_back(h);
    repeat (100) @(posedge clk);
    expect_counter(SIDE_A, CNT_MALFORMED, 1, "MALFORMED");
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    final_checks();
    expect_counter(SIDE_A, CNT_UNEXPECTED, 2, "UNEXPECTED");
    expect_counter(SIDE_B, CNT_UNEXPECTED, 0, "UNEXPECTED");
    verdict_given = 1'b1;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask

  // ===========================================================================
  // Far-side errors carried back, and failed posted writes
  // ===========================================================================
  task automatic test_far_errors();
    int          idx;
    longint unsigned slverr[SIDES];
    longint unsigned decerr[SIDES];
    start(200000);
    for (int k = 0; k < 80; k++) begin
      idx = make(k % 2, (k / 2) % 2, (k / 4) % 2 ? REGION_SLVERR : REGION_DECERR, -1, -1, -1,
                 ((k / 2) % 2) ? 4'b0010 : -1);
      if (idx >= 0) submit(idx);
      while (open_count(SIDE_A) > 12 || open_count(SIDE_B) > 12) @(posedge clk);
    end
    wait_quiet(100000);
    // Counted once per cycle with such a beat, so a B and an R beat together count once
    for (int s = 0; s < SIDES; s++) begin
      slverr[s] = slverr_cycles[s].num();
      decerr[s] = decerr_cycles[s].num();
      expect_counter(s, CNT_SLVERR, slverr[s], "SLVERR");
      expect_counter(s, CNT_DECERR, decerr[s], "DECERR");
    end
    finish_test();
  endtask

  task automatic test_p_failed();
    int          idx;
    logic [31:0] value;
    start(200000);
    apb_write(SIDE_B, REG_IRQ_ENABLE, 32'h1 << IRQ_P_FAILED);
    for (int k = 0; k < 12; k++) begin
      idx = make(SIDE_A, 1'b1, k % 2 ? REGION_SLVERR : REGION_DECERR, -1, -1, -1, 4'b0011);
      submit(idx);
    end
    wait_quiet(50000);
    repeat (50) @(posedge clk);
    $display("MEASURE p_failed_expected %0d", exp_p_failed[SIDE_B]);
    expect_counter(SIDE_B, CNT_P_FAILED, exp_p_failed[SIDE_B], "P_FAILED");
    expect_counter(SIDE_A, CNT_P_FAILED, 0, "P_FAILED");
    apb_read(SIDE_B, REG_IRQ_STATUS, value);
    if (!value[IRQ_P_FAILED] || !irq[SIDE_B]) tl_error($sformatf("P_FAILED interrupt not raised: IRQ_STATUS %08h irq_o %0d", value, irq[SIDE_B]));
    traffic(100, 16, 1, 1, 0, 50);
    wait_quiet(50000);
    finish_test();
  endtask

  // ===========================================================================
  // Abort beats
  // ===========================================================================
  task automatic test_abort();
    int idx;
    start(200000);

    // A posted write cut after its header is lost and counted once
    stream_cut_type[SIDE_A] = MSG_P_WR;
    idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 1, 4'b0011, 0, 0, 0, 1'b1);
    submit(idx);
    wait_done(idx, 2000);
    repeat (200) @(posedge clk);
    if (stream_cuts[SIDE_A] != 1) tl_error("the stream model cut no message");
    revert_write(idx);
    expect_counter(SIDE_B, CNT_ABORTED, 1, "ABORTED");

    // An abort between messages is ignored
    stream_between_aborts[SIDE_B] = 1;
    repeat (200) @(posedge clk);
    expect_counter(SIDE_A, CNT_ABORTED, 0, "ABORTED");
    $display("MEASURE abort_beats_sent %0d and %0d", stream_aborts_sent[SIDE_A], stream_aborts_sent[SIDE_B]);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Idle: no message and the units gated
  // ===========================================================================
  task automatic test_idle();
    longint unsigned msgs[SIDES];
    longint          gate[SIDES];
    start(200000);
    rough(33);
    traffic(300, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    repeat (400) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      msgs[s] = tx_msgs[s];
      gate[s] = gated_at[s];
      $display("MEASURE idle_gate_side_%s %0d cycles after the last port transfer", s == 0 ? "a" : "b",
               gated_at[s] - last_port[s]);
      if (gated_at[s] < 0) tl_error($sformatf("side %0d: units still enabled %0d cycles after the last transfer", s, now() - last_port[s]));
      else if (gated_at[s] - last_port[s] > GATE_LIMIT)
        tl_error($sformatf("side %0d: units gated %0d cycles after the last transfer, limit %0d", s, gated_at[s] - last_port[s], GATE_LIMIT));
    end
    repeat (3000) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      if (tx_msgs[s] != msgs[s]) tl_error($sformatf("side %0d sent %0d messages while idle", s, tx_msgs[s] - msgs[s]));
      if (gated_at[s] != gate[s]) tl_error($sformatf("side %0d: a unit was enabled while idle", s));
    end
    finish_test();
  endtask

  // ===========================================================================
  // Latency of the four paths
  // ===========================================================================
  task automatic test_latency();
    int     idx;
    longint worst[8];
    longint path[8];
    string  names[8] = '{"rd_req_to_tx", "rd_rx_to_arvalid", "rd_r_to_tx", "rd_rx_to_rvalid",
                         "wr_req_to_tx", "wr_rx_to_awvalid", "wr_b_to_tx", "wr_rx_to_bvalid"};
    start(200000);
    foreach (worst[i]) worst[i] = 0;
    for (int k = 0; k < 16; k++) begin
      repeat (100) @(posedge clk);
      if (k % 2 == 0) begin
        idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, k % 4 == 0 ? 6 : 2, 0, 4'b0010, 1);
        submit(idx);
        wait_done(idx, 2000);
        path[0] = tx_start_at[SIDE_A][MSG_NP_RD] - u_mgr_a.last_ar_hs;
        path[1] = u_mem_b.arvalid_rise - rx_end_at[SIDE_B][MSG_NP_RD];
        path[2] = tx_start_at[SIDE_B][MSG_CPL_RD] - u_mem_b.last_r_hs;
        path[3] = u_mgr_a.rvalid_rise - rx_end_at[SIDE_A][MSG_CPL_RD];
        for (int p = 0; p < 4; p++) if (path[p] > worst[p]) worst[p] = path[p];
      end else begin
        u_mgr_a.w_lead_pct = 100;
        idx = make(SIDE_A, 1'b1, REGION_DEVICE, BURST_INCR, 2, 0, 4'b0000, 1, 0, 0, 1'b1);
        submit(idx);
        wait_done(idx, 2000);
        path[4] = tx_start_at[SIDE_A][MSG_NP_WR] - (u_mgr_a.last_aw_hs > u_mgr_a.last_w_hs ? u_mgr_a.last_aw_hs : u_mgr_a.last_w_hs);
        if (path[4] > LATENCY_LIMIT)
          $display("INFO write %0d: AW at %0d, W at %0d, NP_WR at %0d", idx, u_mgr_a.last_aw_hs, u_mgr_a.last_w_hs,
                   tx_start_at[SIDE_A][MSG_NP_WR]);
        path[5] = u_mem_b.awvalid_rise - rx_end_at[SIDE_B][MSG_NP_WR];
        path[6] = tx_start_at[SIDE_B][MSG_CPL_WR] - u_mem_b.last_b_hs;
        path[7] = u_mgr_a.bvalid_rise - rx_end_at[SIDE_A][MSG_CPL_WR];
        for (int p = 4; p < 8; p++) if (path[p] > worst[p]) worst[p] = path[p];
      end
    end
    for (int p = 0; p < 8; p++) begin
      $display("MEASURE latency_%s %0d cycles (limit %0d)", names[p], worst[p], LATENCY_LIMIT);
      if (worst[p] > LATENCY_LIMIT || worst[p] <= 0)
        tl_error($sformatf("latency %s of %0d cycles, limit %0d", names[p], worst[p], LATENCY_LIMIT));
    end
    wait_quiet(20000);
    finish_test();
  endtask

  // ===========================================================================
  // Throughput of 128-byte posted writes, then reads, one way
  // ===========================================================================
  task automatic test_throughput(bit reads);
    int              idx;
    int unsigned     count = 1200;
    longint          first;
    longint          last;
    longint unsigned bytes = 0;
    real             rate;
    start(400000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;
    for (int k = 0; k < count; k++) begin
      idx = make_at(SIDE_A, reads == 0, MEM_BASE + 64'(k) * 128, BURST_INCR, 6, 1, reads ? 4'b0010 : 4'b0011, k % 8);
      submit(idx);
    end
    first = -1;
    while (!quiet()) begin
      @(posedge clk);
      if (reads && s_rvalid[SIDE_A] && s_rready[SIDE_A]) begin
        if (first < 0) first = now();
        last = now();
        bytes += 64;
      end
      if (!reads && m_wvalid[SIDE_B] && m_wready[SIDE_B]) begin
        if (first < 0) first = now();
        last = now();
        bytes += 64;
      end
      if (now() > 200000) break;
    end
    rate = real'(bytes) / real'(last - first + 1);
    if (reads) $display("MEASURE throughput_read_128 %0.2f bytes per cycle over %0d cycles (%0d bytes, stream model ceiling 64)",
                        rate, last - first + 1, bytes);
    else $display("MEASURE throughput_posted_write_128 %0.2f bytes per cycle over %0d cycles (%0d bytes, stream model ceiling 64)",
                  rate, last - first + 1, bytes);
    if (bytes != longint'(count) * 128) tl_error($sformatf("%0d bytes moved, expected %0d", bytes, count * 128));
    if (rate > 64.0) tl_error("throughput above the stream model's ceiling");
    wait_quiet(50000);
    finish_test();
  endtask

  // ===========================================================================
  // Producer and consumer on both dies
  // ===========================================================================
  // Data then flag written by one die, read back in the other order by the other.
  task automatic test_producer_consumer();
    longint unsigned data_page;
    longint unsigned flag_page;
    int              data_txn;
    int              flag_txn;
    int              probe;
    logic [7:0]      value;
    int unsigned     seen;
    start(600000);
    rough(33);
    gen_relaxed_pct = 0;
    for (int s = 0; s < SIDES; s++) begin
      mem_lat_min[s] = 50;
      mem_lat_max[s] = 300;
    end
    fork
      traffic(600, 8, 1, 1, 0, 50);
    join_none

    for (int round = 1; round <= 24; round++) begin
      int unsigned producer = round % 2;
      int unsigned consumer = 1 - producer;
      value     = 8'(round);
      data_page = MEM_BASE + 64'(PAGE_BYTES) * (RANDOM_PAGES + 2 * (round % 8));
      flag_page = MEM_BASE + 64'(PAGE_BYTES) * (RANDOM_PAGES + 2 * (round % 8) + 1);

      // Same direction: data then flag, both posted, to the consumer's memory
      data_txn = new_txn(producer, 1'b1, 100, data_page, 7, 6, BURST_INCR, 4'b0011);
      fill_value(data_txn, value);
      flag_txn = new_txn(producer, 1'b1, 101, flag_page, 0, 2, BURST_INCR, 4'b0011);
      fill_value(flag_txn, value);
      submit(data_txn);
      submit(flag_txn);
      seen = 0;
      while (!(txns[flag_txn].responded && txns[flag_txn].parts_done == 1)) begin
        @(posedge clk);
        if (far_byte(consumer, flag_page) == value) seen = 1;
        if (seen && far_byte(consumer, data_page + 64'($urandom_range(511))) != value)
          tl_error($sformatf("order: flag %0d seen at side %0d before its data", round, consumer));
      end

      // Across dies: data posted to the consumer's memory, flag set in the producer's
      // own memory, the consumer reads the flag over the link and then its data locally
      data_txn = new_txn(producer, 1'b1, 102, data_page + 2048, 15, 6, BURST_INCR, 4'b0011);
      fill_value(data_txn, value ^ 8'hFF);
      submit(data_txn);
      wait_done(data_txn, 20000);
      far_mem[mem_key(producer, flag_page + 1024)] = value ^ 8'hFF;
      exp_mem[mem_key(producer, flag_page + 1024)] = value ^ 8'hFF;
      do begin
        probe = new_txn(consumer, 1'b0, 103, flag_page + 1024, 0, 0, BURST_INCR, 4'b0010);
        txns[probe].raw = 1'b1;
        submit(probe);
        while (!txns[probe].responded) @(posedge clk);
        if (rdata_got[longint'(probe) * 256][8*((flag_page + 1024) % 64)+:8] == (value ^ 8'hFF)) begin
          for (int b = 0; b < 1024; b++) begin
            if (far_byte(consumer, data_page + 2048 + b) != (value ^ 8'hFF)) begin
              tl_error($sformatf("order: round %0d, side %0d read the flag before the posted data reached its memory",
                                 round, consumer));
              break;
            end
          end
          break;
        end
      end while (1);
    end
    wait fork;
    wait_quiet(400000);
    final_checks();
    verdict_given = 1'b1;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask

  // ===========================================================================
  // Registers: ID, timeout, and CTRL.ENABLE
  // ===========================================================================
  task automatic test_apb_ctrl();
    logic [31:0] value;
    int          idx;
    start(200000);
    apb_read(SIDE_A, REG_ID, value);
    if (value != ID_VALUE) tl_error($sformatf("ID = %08h", value));
    apb_read(SIDE_A, REG_CPL_TIMEOUT, value);
    if (value != 32'h0010_0000) tl_error($sformatf("CPL_TIMEOUT reset value %08h", value));
    apb_write(SIDE_A, REG_CPL_TIMEOUT, 32'hFF12_3456);
    apb_read(SIDE_A, REG_CPL_TIMEOUT, value);
    if (value != 32'h0012_3456) tl_error($sformatf("CPL_TIMEOUT reads %08h after writing FF123456", value));
    traffic(100, 16, 1, 1, 0, 50);
    wait_quiet(50000);

    // Disabled: requests answered at once, the peer sees a new init on enable
    mode_now[SIDE_A]    = MODE_EITHER;
    ctrl_enable[SIDE_A] = 1'b0;
    apb_write(SIDE_A, REG_CTRL, 0);
    repeat (20) @(posedge clk);
    apb_read(SIDE_A, REG_STATUS, value);
    if (value[ST_SESSION_UP]) tl_error("session still up with CTRL.ENABLE clear");
    mode_now[SIDE_A] = MODE_DOWN;
    for (int k = 0; k < 4; k++) begin
      idx = make(SIDE_A, k[0], REGION_MEM);
      submit(idx);
    end
    wait_quiet(2000);
    mode_now[SIDE_A]    = MODE_EITHER;
    mode_now[SIDE_B]    = MODE_EITHER;
    ctrl_enable[SIDE_A] = 1'b1;
    apb_write(SIDE_A, REG_CTRL, 1);
    wait_session(5000);
    repeat (4) @(posedge clk);
    mode_now[SIDE_A] = MODE_UP;
    mode_now[SIDE_B] = MODE_UP;
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(50000);
    expect_counter(SIDE_A, CNT_SESSION_START, 2, "SESSION_START");
    finish_test();
  endtask

  // ===========================================================================
  // T1: reset of one end with reads at a slow target and posted writes queued
  // ===========================================================================
  task automatic test_t1_reset_tags();
    int          idx;
    int          posted[$];
    longint unsigned sent_before;
    start(400000);
    mem_slow_lat[SIDE_B] = 1500;

    // Old reads hold tags at a slow target
    for (int k = 0; k < 16; k++) begin
      idx = make(SIDE_A, 1'b0, REGION_SLOW, BURST_INCR, 6, 1, 4'b0010, k % 4, 0);
      submit(idx);
    end
    repeat (100) @(posedge clk);

    // Posted writes queued in the far receive queue behind a stalled memory
    mem_stall[SIDE_B] = 1'b1;
    sent_before = tx_type_msgs[SIDE_A][MSG_P_WR];
    for (int k = 0; k < 24; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 1, 4'b0011, k % 4, 0, 0, 1'b1);
      submit(idx);
      posted.push_back(idx);
    end
    foreach (posted[i]) wait_done(posted[i], 5000);
    repeat (200) @(posedge clk);
    if (tx_type_msgs[SIDE_A][MSG_P_WR] - sent_before != 24) tl_error("posted writes not all sent before the reset");

    // Reset A alone; the queued posted writes must still be issued at B
    mode_now[SIDE_B] = MODE_EITHER;
    @(posedge clk);
    rst_n[SIDE_A] <= 1'b0;
    repeat (20) @(posedge clk);
    mode_now[SIDE_A] = MODE_DOWN;
    @(posedge clk);
    rst_n[SIDE_A] <= 1'b1;
    repeat (50) @(posedge clk);
    mem_stall[SIDE_B] = 1'b0;
    wait_session(20000);
    repeat (4) @(posedge clk);
    mode_now[SIDE_A] = MODE_UP;
    mode_now[SIDE_B] = MODE_UP;

    // New reads at once, on the tags the old reads held
    for (int k = 0; k < 16; k++) begin
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 1, 4'b0010, k % 4, 0);
      submit(idx);
    end
    foreach (posted[i]) begin
      while (txns[posted[i]].parts_done != 1 && now() < 300000) @(posedge clk);
    end
    wait_quiet(50000);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(50000);
    finish_test();
  endtask

  // ===========================================================================
  // T2: more probes than tags at a target slower than the timeout
  // ===========================================================================
  task automatic test_t2_timeout_tags();
    int list[$];
    int idx;
    start(400000);
    apb_write(SIDE_A, REG_CPL_TIMEOUT, 400);
    mem_slow_lat[SIDE_B] = 2500;
    late_ok_now[SIDE_A]  = 1'b1;
    for (int k = 0; k < 80; k++) begin
      idx = make_at(SIDE_A, 1'b0, SLOW_BASE + 64'(k) * 64, BURST_INCR, 2, 0, 4'b0010, 200 + k % 8);
      submit(idx);
      list.push_back(idx);
    end
    foreach (list[i]) wait_done(list[i], 40000);
    late_ok_now[SIDE_A] = 1'b0;
    check_timeouts(list, 400, 32);
    expect_counter(SIDE_A, CNT_TIMEOUT, 80, "TIMEOUT");
    $display("MEASURE t2_last_probe_answered %0d cycles after the first request",
             txns[list[79]].t_resp - txns[list[0]].t_req);

    // Normal reads succeed once the late completions free their tags. They are
    // short and few at a time, so the far R channel answers within the timer.
    for (int k = 0; k < 60; k++) begin
      while (open_count(SIDE_A) >= 8) @(posedge clk);
      idx = make(SIDE_A, 1'b0, REGION_MEM, -1, -1, $urandom_range(3));
      if (idx >= 0) submit(idx);
    end
    wait_quiet(60000);
    repeat (3000) @(posedge clk);
    finish_test();
  endtask

  // ===========================================================================
  // T3: device bursts cross whole
  // ===========================================================================
  task automatic test_t3_device_bursts();
    int          idx;
    int          list[$];
    int unsigned reqs_before;
    int unsigned lens[4] = '{0, 3, 7, 15};
    start(200000);
    reqs_before = far_reqs[SIDE_B];
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size < 7; size++) begin
        for (int v = 0; v < 8; v++) begin
          while (open_count(SIDE_A) >= 8) @(posedge clk);
          idx = make(SIDE_A, v[0], REGION_DEVICE, burst, size, lens[v / 2], v[0] ? 4'b0000 : 4'b0000 | 4'(v[1] << 1),
                     0, -1, v[1] && burst != BURST_WRAP);
          if (idx >= 0) begin
            submit(idx);
            list.push_back(idx);
          end
        end
      end
    end
    wait_quiet(100000);
    if (far_reqs[SIDE_B] - reqs_before != list.size())
      tl_error($sformatf("%0d device bursts gave %0d requests at the far memory", list.size(), far_reqs[SIDE_B] - reqs_before));
    foreach (list[i]) begin
      if (txns[list[i]].parts_issued != 1)
        tl_error($sformatf("device burst issued %0d times at the far port, %s", txns[list[i]].parts_issued, txn_text(list[i])));
    end
    $display("MEASURE t3_device_bursts %0d, far requests %0d", list.size(), far_reqs[SIDE_B] - reqs_before);
    finish_test();
  endtask

  // ===========================================================================
  // T4: bufferable then device write of one ID behind a far write buffer
  // ===========================================================================
  task automatic test_t4_write_buffer_order();
    int order[$];
    int idx;
    start(200000);
    mem_wbuf[SIDE_B]       = 1'b1;
    mem_wbuf_delay[SIDE_B] = 300;
    for (int k = 0; k < 24; k++) begin
      idx = make_at(SIDE_A, 1'b1, DEVICE_BASE + 64'(PAGE_BYTES) * (k % 8) + 64'(256 * (k / 8)), BURST_INCR, 6, 1, 4'b0011, k % 3);
      submit(idx);
      order.push_back(idx);
      idx = make_at(SIDE_A, 1'b1, DEVICE_BASE + 64'(PAGE_BYTES) * (k % 8) + 64'(256 * (k / 8)) + 128, BURST_INCR, 2, 0,
                    k % 2 ? 4'b0000 : 4'b0010, k % 3);
      submit(idx);
      order.push_back(idx);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    wait_quiet(100000);
    repeat (400) @(posedge clk);
    if (device_log[SIDE_B].size() != order.size())
      tl_error($sformatf("%0d writes reached the device, expected %0d", device_log[SIDE_B].size(), order.size()));

    // Writes of one ID reach the device in their issue order
    for (int id = 0; id < 3; id++) begin
      int issued[$];
      int arrived[$];
      foreach (order[i]) if (txns[order[i]].id == id) issued.push_back(order[i]);
      foreach (device_log[SIDE_B][i]) if (txns[device_log[SIDE_B][i]].id == id) arrived.push_back(device_log[SIDE_B][i]);
      foreach (issued[i]) begin
        if (i < arrived.size() && arrived[i] != issued[i]) begin
          tl_error($sformatf("order: ID %0d write %0d reached the device in place %0d, expected %s", id, arrived[i], i,
                             txn_text(issued[i])));
          break;
        end
      end
    end
    finish_test();
  endtask

  // ===========================================================================
  // T5: 256-beat reads amid other reads
  // ===========================================================================
  task automatic test_t5_read_256();
    int idx;
    int big[$];
    start(400000);
    for (int round = 0; round < 3; round++) begin
      for (int size = 0; size <= 4; size++) begin
        idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, size, 255, 4'b0010, size, -1, 0);
        submit(idx);
        big.push_back(idx);
      end

      // The widest legal burst of 64-byte beats inside 4 KB has 64 beats
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 63, 4'b0010, 6, -1, 0);
      submit(idx);
      big.push_back(idx);
      for (int k = 0; k < 40; k++) begin
        idx = make(SIDE_A, 1'b0, REGION_MEM, -1, -1, $urandom_range(15));
        if (idx >= 0) submit(idx);
      end
    end
    wait_quiet(200000);
    foreach (big[i]) begin
      if (txns[big[i]].got_resp != RESP_OKAY || txns[big[i]].beats_got != txns[big[i]].len + 1)
        tl_error($sformatf("long read returned %0d beats, last response %0d, %s", txns[big[i]].beats_got, txns[big[i]].got_resp, txn_text(big[i])));
    end
    finish_test();
  endtask

  // ===========================================================================
  // Non-posted writes of two IDs completing back to back
  // ===========================================================================
  task automatic test_np_write_pair();
    int first;
    int second;
    start(100000);
    for (int k = 0; k < 20; k++) begin
      first  = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 1, 0, 0, 1'b1);
      second = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 2, 0, 0, 1'b1);
      submit(first);
      submit(second);
      wait_done(first, 500);
      wait_done(second, 500);
      repeat ($urandom_range(20)) @(posedge clk);
    end
    wait_quiet(5000);
    finish_test();
  endtask

  // ===========================================================================
  // Long non-posted bursts cut by a session end
  // ===========================================================================
  localparam int unsigned CUT_LINK      = 0;
  localparam int unsigned CUT_ENABLE    = 1;
  localparam int unsigned CUT_FAR_RESET = 2;

  task automatic test_np_cut(int unsigned how, int unsigned beats);
    int          idx;
    int          bursts[$];
    int unsigned size   = (beats == 256) ? 4 : 6;
    int unsigned rounds = 4;
    int unsigned side;
    int unsigned cut_before;
    int unsigned cuts   = 0;
    longint      cut_cycle;
    longint      limit;
    start(2000000);
    gen_ids = 16;
    for (int s = 0; s < SIDES; s++) begin
      mem_lat_min[s]  = 4;
      mem_lat_max[s]  = 80;
      stream_delay[s] = 33;
    end

    for (int round = 0; round < rounds; round++) begin
      bursts.delete();
      cut_before = cut_bursts[SIDE_A] + cut_bursts[SIDE_B];

      // Long reads and non-bufferable writes from both ends, with short ones between
      for (int k = 0; k < 8; k++) begin
        for (int s = 0; s < SIDES; s++) begin
          idx = make(s, k[0], REGION_MEM, BURST_INCR, size, beats - 1, k[1] ? 2 : 0, 0, k % 4, 0);
          if (idx >= 0) begin
            submit(idx);
            bursts.push_back(idx);
          end
          idx = make(s, $urandom_range(1), REGION_MEM, -1, -1, $urandom_range(15), -1, 0, 4 + $urandom_range(3));
          if (idx >= 0) submit(idx);
        end
      end

      // The cut falls anywhere from the first parts to the last
      repeat ($urandom_range(1500, 20)) @(posedge clk);
      cut_cycle = now();
      side      = round % 2;
      case (how)
        CUT_LINK:   drop_link(100 + $urandom_range(300));
        CUT_ENABLE: disable_end(side, 100 + $urandom_range(600));
        default:    reset_end(side, 10 + $urandom_range(20));
      endcase

      // Exactly one answer per burst, with every R beat
      limit = now() + 100000;
      foreach (bursts[i]) begin
        if (txns[bursts[i]].abandoned) continue;
        while (!txns[bursts[i]].responded && now() < limit) @(posedge clk);
        if (!txns[bursts[i]].responded) begin
          tl_error($sformatf("no answer within 100000 cycles of the cut at %0d, %s", cut_cycle, txn_text(bursts[i])));
          continue;
        end
        if (!txns[bursts[i]].write && txns[bursts[i]].beats_got != txns[bursts[i]].len + 1)
          tl_error($sformatf("read cut at cycle %0d returned %0d beats, %s", cut_cycle, txns[bursts[i]].beats_got,
                             txn_text(bursts[i])));
      end
      $display("MEASURE np_cut_round_%0d cut at %0d, %0d bursts cut with parts unsent", round, cut_cycle,
               cut_bursts[SIDE_A] + cut_bursts[SIDE_B] - cut_before);
      cuts += cut_bursts[SIDE_A] + cut_bursts[SIDE_B] - cut_before;

      // The new session answers normally
      gen_max_len = 15;
      traffic(120, 16, 1, 1, 0, 50);
      wait_quiet(200000);
      gen_max_len = 255;
    end

    $display("MEASURE np_cut_parts_never_sent %0d and %0d", cut_parts[SIDE_A], cut_parts[SIDE_B]);
    if (cuts == 0) tl_error("no burst was cut with parts unsent, so the run checks nothing of the rule");
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // T1 family: reads and non-posted writes of many IDs at slow targets, and a
  // reset of one end; the far end's stale transactions outlast the quiet time
  // ===========================================================================
  task automatic test_t1_reset_mix(int unsigned victim);
    int          idx;
    int          fresh[$];
    int unsigned other = 1 - victim;
    int unsigned stale;
    logic [31:0] status;
    start(800000);
    gen_ids = 16;
    for (int s = 0; s < SIDES; s++) begin
      mem_slow_lat[s] = 2000 + $urandom_range(1500);
      stream_delay[s] = 33;
    end

    // Old session: both ends wait on the other's slow target
    for (int k = 0; k < 24; k++) begin
      for (int s = 0; s < SIDES; s++) begin
        idx = make(s, k % 3 == 2, REGION_SLOW, BURST_INCR, $urandom_range(6, 2), $urandom_range(3),
                   4'b0010, 0, k % 16, 0);
        if (idx >= 0) submit(idx);
      end
    end
    repeat (300) @(posedge clk);
    reset_end(victim, 20);

    // The stale transactions of the reset end are still at the other end's target
    stale = 0;
    foreach (txns[i]) begin
      if (txns[i].side == victim && txns[i].t_far_issue >= 0 && txns[i].parts_done < txns[i].parts) stale++;
    end
    apb_read(other, REG_STATUS, status);
    $display("MEASURE t1_mix_stale %0d, STATUS %08h at side %0d", stale, status, other);
    if (stale != 0 && !status[ST_DRAINING])
      tl_error($sformatf("side %0d: STATUS.DRAINING clear with %0d stale transactions at its manager port", other, stale));

    // New session at once: the same IDs, both ends, slow and plain targets
    for (int k = 0; k < 32; k++) begin
      for (int s = 0; s < SIDES; s++) begin
        idx = make(s, k % 2, k % 4 == 0 ? REGION_SLOW : REGION_MEM, BURST_INCR, $urandom_range(6), $urandom_range(7),
                   (k % 2) ? 2 : -1, 0, k % 16, 0);
        if (idx >= 0) begin
          submit(idx);
          fresh.push_back(idx);
        end
      end
    end
    wait_quiet(60000);
    foreach (fresh[i]) begin
      if (txns[fresh[i]].responded && txns[fresh[i]].got_resp != RESP_OKAY)
        tl_error($sformatf("new-session request answered %0d, %s", txns[fresh[i]].got_resp, txn_text(fresh[i])));
    end
    repeat (4000) @(posedge clk);
    apb_read(other, REG_STATUS, status);
    if (status[ST_DRAINING]) tl_error($sformatf("side %0d: STATUS.DRAINING still set with nothing stale, STATUS %08h", other, status));
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(60000);
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Malformed messages of every kind, each dropped and counted once
  // ===========================================================================
  function automatic logic [127:0] header(int unsigned mtype, int unsigned len);
    logic [127:0] h = '0;
    h[3:0] = 4'(len);
    h[7:4] = 4'(mtype);
    return h;
  endfunction

  // A plain one-beat request into the receiving end's memory
  function automatic logic [127:0] request(int unsigned mtype, int unsigned len, int unsigned size, int unsigned burst);
    logic [127:0] h = header(mtype, len);
    h[15:8]   = 8'd50;
    h[31:16]  = 16'h77;
    h[40:36]  = (mtype == MSG_NP_RD) ? 5'd0 : 5'd1;
    h[41]     = (mtype != MSG_NP_RD);
    h[51:48]  = 4'd0;
    h[54:52]  = 3'(size);
    h[56:55]  = 2'(burst);
    h[127:64] = MEM_BASE + 64'(PAGE_BYTES) * (RANDOM_PAGES + 20);
    return h;
  endfunction

  task automatic inject_malformed(logic [127:0] slots[$], string what, inout int unsigned count);
    foreach (slots[i]) stream_inject[SIDE_B].push_back(slots[i]);
    count++;
    repeat (200) @(posedge clk);
    expect_counter(SIDE_A, CNT_MALFORMED, count, {"MALFORMED after ", what});
  endtask

  task automatic test_malformed();
    logic [127:0] h;
    logic [127:0] data = {4{32'h5A5A_5A5A}};
    logic [31:0]  value;
    int unsigned  count = 0;
    start(300000);
    apb_write(SIDE_A, REG_IRQ_ENABLE, 32'h1 << IRQ_PROTO_ERR);
    traffic(100, 16, 1, 1, 0, 50);
    wait_quiet(50000);
    repeat (100) @(posedge clk);

    // One-slot types with a second slot
    inject_malformed('{request(MSG_NP_RD, 1, 2, BURST_INCR), data}, "NP_RD of two slots", count);
    h = header(MSG_CPL_WR, 1);
    h[15:8] = 8'd3;
    h[41]   = 1'b1;
    inject_malformed('{h, data}, "CPL_WR of two slots", count);
    inject_malformed('{header(MSG_CREDIT, 1), data}, "CREDIT of two slots", count);
    h = header(MSG_INIT, 1);
    h[23:16] = 8'd1;
    h[39:24] = 16'd1;
    h[47:40] = 8'd1;
    h[63:48] = 16'd1;
    inject_malformed('{h, data}, "INIT of two slots", count);

    // Data types of one slot
    inject_malformed('{request(MSG_P_WR, 0, 2, BURST_INCR)}, "P_WR without data", count);
    inject_malformed('{request(MSG_NP_WR, 0, 2, BURST_INCR)}, "NP_WR without data", count);
    h = header(MSG_CPL_RD, 0);
    h[15:8]  = 8'd4;
    h[40:36] = 5'd1;
    h[41]    = 1'b1;
    inject_malformed('{h}, "CPL_RD without data", count);

    // Requests with SIZE 7 or BURST 3
    inject_malformed('{request(MSG_NP_RD, 0, 7, BURST_INCR)}, "NP_RD of SIZE 7", count);
    inject_malformed('{request(MSG_NP_RD, 0, 2, 3)}, "NP_RD of BURST 3", count);
    inject_malformed('{request(MSG_P_WR, 1, 7, BURST_INCR), data}, "P_WR of SIZE 7", count);
    inject_malformed('{request(MSG_NP_WR, 1, 2, 3), data}, "NP_WR of BURST 3", count);

    // Data chunks that continue no write
    h = header(MSG_P_DATA, 1);
    h[35:32] = 4'd1;
    h[40:36] = 5'd1;
    h[41]    = 1'b1;
    inject_malformed('{h, data}, "P_DATA with no write in progress", count);
    h = header(MSG_NP_DATA, 1);
    h[15:8]  = 8'd9;
    h[35:32] = 4'd1;
    h[40:36] = 5'd1;
    h[41]    = 1'b1;
    inject_malformed('{h, data}, "NP_DATA with no write in progress", count);

    apb_read(SIDE_A, REG_IRQ_STATUS, value);
    if (!value[IRQ_PROTO_ERR] || !irq[SIDE_A]) tl_error($sformatf("PROTO_ERR interrupt not raised: IRQ_STATUS %08h", value));
    expect_counter(SIDE_A, CNT_SESSION_END, 0, "SESSION_END");
    expect_counter(SIDE_A, CNT_UNEXPECTED, 0, "UNEXPECTED");
    expect_counter(SIDE_A, CNT_OVERDRAW, 0, "OVERDRAW");

    // The session carries on
    traffic(300, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    final_checks();
    expect_counter(SIDE_A, CNT_MALFORMED, count, "MALFORMED");
    expect_counter(SIDE_B, CNT_MALFORMED, 0, "MALFORMED");
    expect_counter(SIDE_A, CNT_SESSION_END, 0, "SESSION_END");
    expect_counter(SIDE_B, CNT_SESSION_END, 0, "SESSION_END");
    for (int side = 0; side < SIDES; side++) expect_counter(side, CNT_UNEXPECTED, 0, "UNEXPECTED");
    verdict_given = 1'b1;
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask

  // ===========================================================================
  // Posted writes queued at a session end are sent in the next one
  // ===========================================================================
  task automatic test_p_kept(int unsigned how);
    int          idx;
    int unsigned lost_seen;
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    logic [31:0] value;
    start(800000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;
    apb_write(SIDE_A, REG_IRQ_ENABLE, 32'h1 << IRQ_P_LOST);
    for (int round = 0; round < 3; round++) begin

      // Posted credits run out behind a stalled far memory, so later writes wait in the transmit queue
      mem_stall[SIDE_B] = 1'b1;
      for (int k = 0; k < 96; k++) begin
        idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, $urandom_range(3, 1), 4'b0011, 0, k % 8, 0, k[0]);
        if (idx >= 0) submit(idx);
        if (k % 8 == 0) begin
          idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 0, 9, 0);
          if (idx >= 0) submit(idx);
        end
      end
      repeat ($urandom_range(2500, 1500)) @(posedge clk);
      counter(SIDE_A, CNT_P_LOST, lost_before);
      apb_write(SIDE_A, REG_IRQ_STATUS, 32'h1 << IRQ_P_LOST);

      case (how)
        CUT_LINK:   drop_link(100 + $urandom_range(300));
        CUT_ENABLE: disable_end(SIDE_A, 100 + $urandom_range(300));
        default:    reset_end(SIDE_B, 10 + $urandom_range(20));
      endcase
      lost_seen = u_mon_a.p_unconfirmed;
      mem_stall[SIDE_B] = 1'b0;

      // P_LOST adds the posted messages whose header credits had not come back
      counter(SIDE_A, CNT_P_LOST, lost_after);
      apb_read(SIDE_A, REG_IRQ_STATUS, value);
      $display("MEASURE p_kept_round_%0d P_LOST added %0d, unconfirmed at the end %0d, parts kept so far %0d", round,
               lost_after - lost_before, lost_seen, kept_parts[SIDE_A]);
      if (lost_after - lost_before != lost_seen)
        tl_error($sformatf("P_LOST grew by %0d at the session end, expected %0d posted messages without returned credit",
                           lost_after - lost_before, lost_seen));
      if (lost_seen != 0 && !value[IRQ_P_LOST]) tl_error($sformatf("P_LOST interrupt not raised: IRQ_STATUS %08h", value));
      wait_quiet(200000);
      traffic(100, 16, 1, 1, 0, 50);
      wait_quiet(100000);
    end
    if (kept_parts[SIDE_A] == 0) tl_error("no posted write was waiting to be sent at a session end, so the run checks nothing of the rule");
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Non-posted writes accepted in a session while the data of writes accepted
  // during the preceding session-down time still arrives
  // ===========================================================================
  task automatic test_np_write_after_down();
    int early[$];
    int later[$];
    int idx;
    start(200000);
    for (int s = 0; s < SIDES; s++) begin
      mode_now[s] = MODE_EITHER;
      session_uncertain(s);
    end
    @(posedge clk);
    link_up <= 1'b0;
    repeat (40) @(posedge clk);
    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_DOWN;

    // Answered locally once their last W beats are taken, which the slow manager delays
    mgr_valid_pct[SIDE_A] = 10;
    for (int k = 0; k < 8; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, k % 2 ? BURST_FIXED : BURST_INCR, 4, 15, k % 3 ? 4'b0001 : 4'b0000, 0, k, 0,
                 1'b1);
      submit(idx);
      early.push_back(idx);
    end
    while (!txns[early[early.size() - 1]].handshaken) @(posedge clk);

    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_EITHER;
    link_up <= 1'b1;
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
    if (txns[early[early.size() - 1]].responded)
      tl_error("the writes accepted while the session was down are answered already, so the run checks nothing");

    // Same IDs and new ones, all non-posted
    for (int k = 0; k < 8; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 0, k % 2 ? 4'b0010 : 4'b0000, 0, (k % 2) ? k : 8 + k, 0, 1'b1);
      submit(idx);
      later.push_back(idx);
    end
    foreach (later[i]) wait_done(later[i], 20000);
    mgr_valid_pct[SIDE_A] = 100;
    wait_quiet(20000);
    foreach (later[i]) begin
      if (txns[later[i]].got_resp != RESP_OKAY || txns[later[i]].parts_issued != 1)
        tl_error($sformatf("write accepted in the session answered %0d and issued %0d times, expected OKAY once, %s",
                           txns[later[i]].got_resp, txns[later[i]].parts_issued, txn_text(later[i])));
    end
    finish_test();
  endtask

  // ===========================================================================
  // Link drops at every cycle offset from the far issue of a read, so one
  // drop meets the completion that the far completer is closing
  // ===========================================================================
  task automatic test_stale_cpl_drop();
    int     idx;
    longint issued;
    start(600000);
    mem_interleave_pct[SIDE_B] = 50;
    for (int offset = 0; offset < 64; offset++) begin
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 0, 15, 4'b0010, 0, 8, 0);
      submit(idx);
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 0, 15, 4'b0010, 0, 9, 0);
      submit(idx);
      while (txns[idx].t_far_issue < 0 && !txns[idx].responded) @(posedge clk);
      issued = now();
      while (now() < issued + offset) @(posedge clk);
      drop_link(60);

      // New reads take the tags that the old session used
      for (int k = 0; k < 8; k++) begin
        idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 0, 15, 4'b0010, 0, k, 0);
        if (idx >= 0) submit(idx);
      end
      wait_quiet(20000);
    end
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Link drops during the data of a posted burst longer than the transmit P
  // queue, and a write follows while the session is down
  // ===========================================================================
  task automatic test_p_burst_down();
    int long_write;
    int down_write;
    start(200000);
    mgr_valid_pct[SIDE_A] = 25;
    long_write = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 0, 255, 4'b0011, 0, 3, 0, 1'b1);
    submit(long_write);
    while (!txns[long_write].handshaken) @(posedge clk);
    repeat (20) @(posedge clk);

    for (int s = 0; s < SIDES; s++) begin
      mode_now[s] = MODE_EITHER;
      session_uncertain(s);
    end
    @(posedge clk);
    link_up <= 1'b0;
    repeat (40) @(posedge clk);
    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_DOWN;
    mgr_valid_pct[SIDE_A] = 100;
    down_write = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 0, 4'b0000, 0, 4, 0, 1'b1);
    submit(down_write);

    // Answered at once, so long before the link returns
    wait_done(down_write, 4000);
    if (txns[down_write].responded && txns[down_write].got_resp != RESP_SLVERR)
      tl_error($sformatf("write while the session is down answered %0d, %s", txns[down_write].got_resp,
                         txn_text(down_write)));
    $display("MEASURE p_burst_down_write_answer %0d cycles after submission",
             txns[down_write].responded ? txns[down_write].t_resp - txns[down_write].t_submit : -1);
    repeat (4000) @(posedge clk);

    for (int s = 0; s < SIDES; s++) mode_now[s] = MODE_EITHER;
    link_up <= 1'b1;
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
    wait_quiet(40000);
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Every test task is called from one place only, because each call of a
  // task that waits is expanded in full by the simulator's compiler
  function automatic int unsigned cut_kind(string name);
    for (int i = 0; i + 4 <= name.len(); i++) begin
      if (name.substr(i, i + 3) == "link") return CUT_LINK;
      if (name.substr(i, i + 5) == "enable") return CUT_ENABLE;
    end
    return CUT_FAR_RESET;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_process(64);
    case (test_name)
      "burst_types":          test_burst_types();
      "mixed_random", "mixed_random_fast", "mixed_drops":
        test_mixed_random(test_name == "mixed_random" ? 4000 : 3000, test_name == "mixed_random_fast" ? 0 : 33,
                          test_name == "mixed_drops" ? 4 : 0);
      "credits_exhausted":    test_credits_exhausted();
      "cbuf_full":            test_cbuf_full();
      "tags_exhausted":       test_tags_exhausted();
      "session_drop":         test_session_drop();
      "reset_a", "reset_b":   test_reset_end(test_name == "reset_a" ? SIDE_A : SIDE_B);
      "timeout":              test_timeout();
      "late_completion":      test_late_completion();
      "unexpected_cpl":       test_unexpected_cpl();
      "far_errors":           test_far_errors();
      "p_failed":             test_p_failed();
      "abort":                test_abort();
      "idle":                 test_idle();
      "latency":              test_latency();
      "throughput_write", "throughput_read":
        test_throughput(test_name == "throughput_read");
      "producer_consumer":    test_producer_consumer();
      "apb_ctrl":             test_apb_ctrl();
      "t1_reset_tags":        test_t1_reset_tags();
      "t2_timeout_tags":      test_t2_timeout_tags();
      "t3_device_bursts":     test_t3_device_bursts();
      "t4_write_buffer_order": test_t4_write_buffer_order();
      "t5_read_256":          test_t5_read_256();
      "np_write_pair":        test_np_write_pair();
      "np_cut_link_256", "np_cut_link_64", "np_cut_enable_256", "np_cut_enable_64", "np_cut_reset_256",
      "np_cut_reset_64":
        test_np_cut(cut_kind(test_name), test_name.substr(test_name.len() - 3, test_name.len() - 1) == "256" ? 256 : 64);
      "t1_reset_mix_a", "t1_reset_mix_b":
        test_t1_reset_mix(test_name == "t1_reset_mix_a" ? SIDE_A : SIDE_B);
      "malformed":            test_malformed();
      "p_kept_link", "p_kept_enable", "p_kept_reset":
        test_p_kept(cut_kind(test_name));
      "np_write_after_down":  test_np_write_after_down();
      "stale_cpl_drop":       test_stale_cpl_drop();
      "p_burst_down":         test_p_burst_down();
      "rv_enable_toggle":     test_rv_enable_toggle();
      "rv_p_drop_stamp":      test_rv_p_drop_stamp();
      "rv_np_write_offered":  test_rv_np_write_offered();
      "rv_np_write_restart":  test_rv_np_write_restart();
      "rv_posted_cut_down":   test_rv_posted_cut_down();
      "latency_shapes_tx", "latency_shapes_rx":
        test_latency_shapes(test_name == "latency_shapes_rx");
      "np_split_malformed":   test_np_split_malformed();
      "credit_drop_np_rd", "credit_drop_np_wr", "credit_drop_np_size7", "credit_drop_np_abort":
        test_credit_drop_np(drop_kind(test_name));
      "credit_drop_p_wr", "credit_drop_p_size7":
        test_credit_drop_p(drop_kind(test_name));
      "credit_drop_random":   test_credit_drop_random();
      "latency_cpl_shapes", "latency_cpl_starts":
        test_latency_cpl_shapes(test_name == "latency_cpl_starts");
      "cpl_share_report", "cpl_share_starts", "cpl_share_ends", "cpl_share_channel":
        test_cpl_share(test_name);
      "cpl_share_random":     test_cpl_share_random(1500);
      "b_order_down_posted", "b_order_down_np", "b_order_down_queued":
        test_b_order_down(test_name == "b_order_down_posted" ? LATE_POSTED :
                          test_name == "b_order_down_np" ? LATE_NP : LATE_QUEUED);
      "b_order_down_random_enable", "b_order_down_random_link", "b_order_down_random_reset":
        test_b_order_down_random(cut_kind(test_name));
      "rxlat_shapes":         test_rxlat_shapes();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
  end

  // ===========================================================================
  // Session-end corner cases
  // ===========================================================================
  // Every request of these tests must be answered within this many cycles of
  // its submission, far above a round trip through the 33 to 60-cycle streams
  localparam longint unsigned ANSWER_LIMIT = 4000;

  // Write bursts and their last W beats at each manager port
  longint unsigned mgr_aw_count[SIDES];
  longint unsigned mgr_wlast_count[SIDES];

  initial begin
    for (int s = 0; s < SIDES; s++) begin
      mgr_aw_count[s]    = 0;
      mgr_wlast_count[s] = 0;
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (m_awvalid[s] && m_awready[s]) mgr_aw_count[s]++;
      if (m_wvalid[s] && m_wready[s] && m_wlast[s]) mgr_wlast_count[s]++;
    end
  end

  // Every write burst issued at a manager port has had its last W beat
  task automatic expect_w_complete(int unsigned side, longint unsigned limit);
    longint unsigned deadline = now() + limit;
    while (mgr_wlast_count[side] != mgr_aw_count[side] && now() < deadline) @(posedge clk);
    if (mgr_wlast_count[side] != mgr_aw_count[side])
      tl_error($sformatf("side %0d m_axi: %0d write bursts issued, only %0d with their last W beat after %0d cycles", side,
                         mgr_aw_count[side], mgr_wlast_count[side], limit));
  endtask

  // Each transaction answered within the limit from its creation
  task automatic wait_answered(int list[$], longint unsigned limit);
    foreach (list[i]) begin
      while (!txns[list[i]].responded && now() < txns[list[i]].t_submit + longint'(limit)) @(posedge clk);
      if (!txns[list[i]].responded)
        tl_error($sformatf("no response within %0d cycles of its submission, %s", limit, txn_text(list[i])));
    end
  endtask

  // ===========================================================================
  // CTRL.ENABLE toggled within a round trip of the opening init
  // ===========================================================================
  task automatic test_rv_enable_toggle();
    int              read_x;
    int              read_y;
    int              idx;
    bit              stolen;
    longint          opened;
    longint unsigned sent_before;
    longint unsigned limit;
    longint unsigned key;
    defaults();
    u_watchdog.set_limit(300000);
    for (int s = 0; s < SIDES; s++) begin
      stream_delay[s] = 60;
      mode_now[s]     = MODE_EITHER;
    end
    repeat (5) @(posedge clk);
    rst_n[SIDE_A] <= 1'b1;
    rst_n[SIDE_B] <= 1'b1;
    repeat (3) @(posedge clk);
    link_up <= 1'b1;

    // Both opening inits leave at the end of the quiet time
    limit = now() + QUIET_CYCLES + 500;
    while (tx_type_msgs[SIDE_A][MSG_INIT] == 0 && now() < limit) @(posedge clk);
    if (tx_type_msgs[SIDE_A][MSG_INIT] == 0) tl_error("side 0 sent no opening init");
    opened = now();

    // A is disabled and enabled again before the peer's init reaches it
    repeat (5) @(posedge clk);
    ctrl_enable[SIDE_A] = 1'b0;
    apb_write(SIDE_A, REG_CTRL, 0);
    repeat (20) @(posedge clk);
    ctrl_enable[SIDE_A] = 1'b1;
    apb_write(SIDE_A, REG_CTRL, 1);
    $display("MEASURE rv_enable_toggle_enabled %0d cycles after the opening init, one-way delay %0d", now() - opened,
             stream_delay[SIDE_A]);

    // Read X as soon as B answers A's first init, read Y of the same ID once B answers again
    limit = now() + 3000;
    while (tx_type_msgs[SIDE_B][MSG_INIT] < 2 && now() < limit) @(posedge clk);
    read_x = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 6, 0, 4'b0010, 0, 3, 0);
    submit(read_x);
    while (tx_type_msgs[SIDE_B][MSG_INIT] < 3 && now() < limit) @(posedge clk);
    $display("MEASURE rv_enable_toggle_inits %0d from side 0, %0d from side 1", tx_type_msgs[SIDE_A][MSG_INIT],
             tx_type_msgs[SIDE_B][MSG_INIT]);
    read_y = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 6, 0, 4'b0010, 0, 3, 0);
    submit(read_y);
    wait_answered('{read_x, read_y}, ANSWER_LIMIT);

    // Y never carries the data of X
    if (txns[read_y].responded && txns[read_y].got_resp == RESP_OKAY) begin
      stolen = 1'b1;
      for (int l = 0; l < 64; l++) begin
        key = txns[read_x].addr + l;
        if (rdata_got[longint'(read_y) * 256][8*l+:8] !== exp_byte(SIDE_A, key)) stolen = 1'b0;
      end
      if (stolen) tl_error($sformatf("read Y returned the data of the earlier read X of the same ID, X: %s; Y: %s",
                                     txn_text(read_x), txn_text(read_y)));
    end
    $display("MEASURE rv_enable_toggle_answers X %0d, Y %0d", txns[read_x].got_resp, txns[read_y].got_resp);
    wait_session(20000);
    repeat (200) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end

    // Both credit views agree: B fills A's NP queue behind a stalled memory
    mem_stall[SIDE_A] = 1'b1;
    sent_before = tx_type_msgs[SIDE_B][MSG_NP_RD] + tx_type_msgs[SIDE_B][MSG_NP_WR] + tx_type_msgs[SIDE_B][MSG_NP_DATA];
    for (int k = 0; k < 14; k++) begin
      idx = make(SIDE_B, 1'b1, REGION_MEM, BURST_INCR, 2, 8, 4'b0010, 0, k % 8, 0, 1'b1);
      if (idx >= 0) submit(idx);
    end
    for (int k = 0; k < 50; k++) begin
      idx = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 0, 8 + k % 8, 0);
      if (idx >= 0) submit(idx);
    end
    repeat (3000) @(posedge clk);
    $display("MEASURE rv_enable_toggle_np_messages_during_stall %0d (NP queue %0d headers)",
             tx_type_msgs[SIDE_B][MSG_NP_RD] + tx_type_msgs[SIDE_B][MSG_NP_WR] + tx_type_msgs[SIDE_B][MSG_NP_DATA] -
             sent_before, RX_NP_HDR);
    mem_stall[SIDE_A] = 1'b0;
    wait_quiet(50000);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // Posted chunks dropped at a session end, then only reads
  // ===========================================================================
  task automatic test_rv_p_drop_stamp();
    int              big;
    int              idx;
    int              reads[$];
    longint          started;
    longint unsigned limit;
    start(200000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;

    // A 16-beat posted write, held at tx_axis as soon as its first chunk starts
    started = tx_start_at[SIDE_A][MSG_P_WR];
    u_mgr_a.w_lead_pct = 100;
    big = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 15, 4'b0011, 0, 1, 0, 1'b1);
    submit(big);
    limit = now() + 2000;
    while (tx_start_at[SIDE_A][MSG_P_WR] == started && now() < limit) @(posedge clk);
    stream_in_ready_pct[SIDE_A] = 0;
    if (tx_start_at[SIDE_A][MSG_P_WR] == started) tl_error("the posted write never started at tx_axis");
    wait_done(big, 500);
    repeat (20) @(posedge clk);

    // Link down with the rest of the transaction still queued; tx_axis is
    // released once the link is down, so the queue can drain into nothing
    fork
      begin
        wait (link_up == 1'b0);
        repeat (10) @(posedge clk);
        stream_in_ready_pct[SIDE_A] = 100;
      end
      drop_link(200);
    join

    // No more posted writes: reads both ways must be answered
    for (int k = 0; k < 8; k++) begin
      for (int s = 0; s < SIDES; s++) begin
        idx = make(s, 1'b0, REGION_MEM, BURST_INCR, 6, 1, 4'b0010, 0, 2 + k % 4, 0);
        if (idx >= 0) begin
          submit(idx);
          reads.push_back(idx);
        end
      end
    end
    wait_answered(reads, ANSWER_LIMIT);
    wait_quiet(20000);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // A whole NP write offered to the far completer at a session end
  // ===========================================================================
  task automatic test_rv_np_write_offered();
    int              posted[$];
    int              np;
    int              idx;
    longint unsigned np_before;
    longint unsigned limit;
    logic [31:0]     status;
    start(300000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;
    mem_slow_lat[SIDE_B] = 3000;

    // Posted writes that the far memory takes but answers late
    for (int k = 0; k < 4; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_SLOW, BURST_INCR, 6, 1, 4'b0011, 0, 1, 0, 1'b1);
      submit(idx);
      posted.push_back(idx);
    end
    limit = now() + ANSWER_LIMIT;
    foreach (posted[i]) while (txns[posted[i]].t_far_issue < 0 && now() < limit) @(posedge clk);
    repeat (20) @(posedge clk);

    // A 16-beat NP write, whole in B's receive queue, waits behind them
    np_before = rx_type_msgs[SIDE_B][MSG_NP_WR] + rx_type_msgs[SIDE_B][MSG_NP_DATA];
    np = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 15, 4'b0010, 0, 2, 0, 1'b1);
    submit(np);
    while (rx_type_msgs[SIDE_B][MSG_NP_WR] + rx_type_msgs[SIDE_B][MSG_NP_DATA] - np_before < 8 && now() < limit)
      @(posedge clk);
    repeat (30) @(posedge clk);
    if (rx_type_msgs[SIDE_B][MSG_NP_WR] + rx_type_msgs[SIDE_B][MSG_NP_DATA] - np_before < 8)
      tl_error("the NP write did not reach side 1 whole");
    if (txns[np].t_far_issue >= 0 || txns[posted[0]].t_far_done >= 0)
      tl_error("the NP write was not held by the posted-write wait at the session end, so the run checks nothing");
    drop_link(200);

    // The held write, if issued, completes its burst once the posted B arrive
    limit = now() + 2 * mem_slow_lat[SIDE_B];
    foreach (posted[i]) while (txns[posted[i]].parts_done == 0 && now() < limit) @(posedge clk);
    expect_w_complete(SIDE_B, ANSWER_LIMIT);
    wait_done(np, ANSWER_LIMIT);
    $display("MEASURE rv_np_write_offered_far_issue %0s, BRESP %0d, side 1 m_axi bursts %0d and last beats %0d",
             txns[np].t_far_issue >= 0 ? "issued" : "not issued", txns[np].got_resp, mgr_aw_count[SIDE_B],
             mgr_wlast_count[SIDE_B]);

    // The next session carries writes at the same manager port
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    expect_w_complete(SIDE_B, 100);
    repeat (200) @(posedge clk);
    apb_read(SIDE_B, REG_STATUS, status);
    if (status[ST_DRAINING]) tl_error($sformatf("side 1: STATUS.DRAINING still set with nothing left, STATUS %08h", status));
    finish_test();
  endtask

  // ===========================================================================
  // The peer restarts in the middle of an NP write's data
  // ===========================================================================
  task automatic test_rv_np_write_restart();
    int              idx;
    int              list[$];
    longint          disabled;
    longint          up;
    longint unsigned np_before;
    longint unsigned limit;
    start(400000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;

    for (int round = 0; round < 2; round++) begin

      // Device write of 16 beats whose data trickles in
      np_before             = tx_type_msgs[SIDE_A][MSG_NP_WR];
      mgr_valid_pct[SIDE_A] = 2;
      idx = make(SIDE_A, 1'b1, REGION_DEVICE, BURST_INCR, 6, 15, 4'b0000, 0, 5, 0, 1'b1);
      submit(idx);
      limit = now() + 20000;
      while (tx_type_msgs[SIDE_A][MSG_NP_WR] == np_before && now() < limit) @(posedge clk);
      if (tx_type_msgs[SIDE_A][MSG_NP_WR] == np_before) tl_error("the NP write never started at tx_axis");

      // B disabled and enabled at once: its init has REPLY 0 while A is up.
      // The data waits out B's quiet time so that its rest follows the restart
      mgr_valid_pct[SIDE_A] = 0;
      disabled = now();
      disable_end(SIDE_B, 20);
      up = now();
      mgr_valid_pct[SIDE_A] = 2;
      wait_done(idx, ANSWER_LIMIT + 20000);
      $display("MEASURE rv_np_write_restart_round_%0d last W beat %0d cycles after the session was up again, BRESP %0d",
               round, txns[idx].t_wlast - up, txns[idx].got_resp);
      $display("MEASURE rv_np_write_restart_round_%0d side 1 disabled at %0d, init at %0d, both up by %0d, side 0 init at %0d; side 1 took NP_WR at %0d, NP_DATA last at %0d",
               round, disabled, tx_start_at[SIDE_B][MSG_INIT], up, tx_start_at[SIDE_A][MSG_INIT],
               rx_end_at[SIDE_B][MSG_NP_WR], rx_end_at[SIDE_B][MSG_NP_DATA]);
      if (txns[idx].t_wlast <= up)
        tl_error("every W beat arrived before the session was up again, so the run checks nothing");
      if (txns[idx].responded && txns[idx].got_resp != RESP_SLVERR)
        tl_error($sformatf("NP write cut by the peer's restart answered %0d, expected SLVERR, %s", txns[idx].got_resp,
                           txn_text(idx)));
      mgr_valid_pct[SIDE_A] = 100;
      repeat (300) @(posedge clk);
      expect_counter(SIDE_B, CNT_MALFORMED, 0, "MALFORMED");
    end

    // NP credits are whole: device writes that need the full NP data queue
    for (int k = 0; k < 8; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_DEVICE, BURST_INCR, 6, 15, 4'b0000, 0, k, 0, 1'b1);
      if (idx >= 0) begin
        submit(idx);
        list.push_back(idx);
      end
      idx = make(SIDE_A, 1'b0, REGION_MEM, BURST_INCR, 6, 1, 4'b0010, 0, 8 + k, 0);
      if (idx >= 0) begin
        submit(idx);
        list.push_back(idx);
      end
    end
    wait_answered(list, ANSWER_LIMIT);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test();
  endtask

  // ===========================================================================
  // A posted burst cut by CTRL.ENABLE, the session staying down
  // ===========================================================================
  task automatic test_rv_posted_cut_down();
    int              big;
    int              idx;
    int              later[$];
    logic [31:0]     lost;
    longint unsigned p_before;
    longint unsigned limit;
    start(300000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;

    // 64 beats of 64 bytes, bufferable, with slow data
    p_before              = tx_type_msgs[SIDE_A][MSG_P_WR];
    mgr_valid_pct[SIDE_A] = 3;
    big = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 63, 4'b0011, 0, 1, 0, 1'b1);
    submit(big);
    limit = now() + 20000;
    while (tx_type_msgs[SIDE_A][MSG_P_WR] == p_before && now() < limit) @(posedge clk);
    if (tx_type_msgs[SIDE_A][MSG_P_WR] == p_before) tl_error("the posted burst never started at tx_axis");

    // A disabled after the first chunk, and kept disabled
    for (int s = 0; s < SIDES; s++) begin
      mode_now[s] = MODE_EITHER;
      session_uncertain(s);
    end
    ctrl_enable[SIDE_A] = 1'b0;
    apb_write(SIDE_A, REG_CTRL, 0);
    repeat (20) @(posedge clk);
    mode_now[SIDE_A] = MODE_DOWN;

    // Chunks of the burst may be discarded, so none of its beats is required
    repeat (20) @(posedge clk);
    drop_p_track(big);
    keep_unsent(big, txns[big].len + 1);

    // The rest of the data at full rate, then later writes of other IDs
    mgr_valid_pct[SIDE_A] = 100;
    for (int k = 0; k < 6; k++) begin
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 6, 1, k[0] ? 4'b0011 : 4'b0010, 0, 2 + k, 0, 1'b1);
      submit(idx);
      later.push_back(idx);
    end
    later.push_front(big);
    wait_answered(later, ANSWER_LIMIT);
    counter(SIDE_A, CNT_P_LOST, lost);
    $display("MEASURE rv_posted_cut_down burst answered %0s %0d, P_LOST %0d", txns[big].responded ? "with" : "without",
             txns[big].got_resp, lost);
    repeat (500) @(posedge clk);

    // Enabled again, the pair carries on
    mode_now[SIDE_A]    = MODE_EITHER;
    mode_now[SIDE_B]    = MODE_EITHER;
    ctrl_enable[SIDE_A] = 1'b1;
    apb_write(SIDE_A, REG_CTRL, 1);
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
    wait_quiet(50000);
    traffic(200, 16, 1, 1, 0, 50);
    wait_quiet(100000);
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Latency of every path over message shapes
  // ===========================================================================
  // Port events of one shape: A's subordinate port and B's manager port
  longint lat_aw[$];
  longint lat_w[$];
  longint lat_ar[$];
  longint lat_r[$];
  longint lat_b[$];
  longint far_aw[$];
  longint far_ar[$];
  longint far_r[$];
  longint far_b[$];
  bit     lat_b_held;
  bit     far_aw_held;
  bit     far_ar_held;

  // A new AW, AR or B is one whose valid was not held from the edge before.
  // RREADY is held high, so every R beat is taken at its first RVALID.
  always @(posedge clk) begin
    if (msg_log_on) begin
      if (s_awvalid[SIDE_A] && s_awready[SIDE_A]) lat_aw.push_back(now());
      if (s_wvalid[SIDE_A] && s_wready[SIDE_A]) lat_w.push_back(now());
      if (s_arvalid[SIDE_A] && s_arready[SIDE_A]) lat_ar.push_back(now());
      if (s_rvalid[SIDE_A] && s_rready[SIDE_A]) lat_r.push_back(now());
      if (s_bvalid[SIDE_A] && !lat_b_held) lat_b.push_back(now());
      if (m_awvalid[SIDE_B] && !far_aw_held) far_aw.push_back(now());
      if (m_arvalid[SIDE_B] && !far_ar_held) far_ar.push_back(now());
      if (m_rvalid[SIDE_B] && m_rready[SIDE_B]) far_r.push_back(now());
      if (m_bvalid[SIDE_B] && m_bready[SIDE_B]) far_b.push_back(now());
    end
    lat_b_held  = s_bvalid[SIDE_A] && !s_bready[SIDE_A];
    far_aw_held = m_awvalid[SIDE_B] && !m_awready[SIDE_B];
    far_ar_held = m_arvalid[SIDE_B] && !m_arready[SIDE_B];
  end

  typedef struct {
    bit          write;
    bit          posted;
    bit          sparse;
    bit          w_first;
    int unsigned size;
    int unsigned len;
    int unsigned far_rvalid_pct;
  } shape_t;

  function automatic string shape_text(shape_t shape);
    string kind    = "read";
    string strobes = shape.sparse ? "sparse" : "full";
    string order   = shape.w_first ? "before" : "with";
    if (!shape.write)
      return $sformatf("%s of %0d beats of size %0d, far R valid %0d%%", kind, shape.len + 1, shape.size,
                       shape.far_rvalid_pct);
    kind = shape.posted ? "posted write" : "non-posted write";
    return $sformatf("%s of %0d beats of size %0d, %s strobes, W %s AW", kind, shape.len + 1, shape.size, strobes,
                     order);
  endfunction

  function automatic bit is_request(logic [127:0] h);
    return h[7:4] inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD};
  endfunction

  function automatic int unsigned chunk_beats(int unsigned size);
    return size > 4 ? 8 >> (size - 4) : 8;
  endfunction

  function automatic void lat_clear();
    for (int s = 0; s < SIDES; s++) begin
      tx_log[s].delete();
      rx_log[s].delete();
    end
    lat_aw.delete();
    lat_w.delete();
    lat_ar.delete();
    lat_r.delete();
    lat_b.delete();
    far_aw.delete();
    far_ar.delete();
    far_r.delete();
    far_b.delete();
  endfunction

  // Every beat of the write has at least one container byte with its strobe clear
  function automatic void make_sparse(int idx);
    logic [63:0] lanes;
    logic [63:0] strb;
    for (int unsigned n = 0; n <= txns[idx].len; n++) begin
      lanes = txn_lanes(idx, n);
      strb  = lanes & {$urandom, $urandom};
      for (int l = 0; l < 64; l++) begin
        if (lanes[l]) begin
          strb[l] = 1'b0;
          break;
        end
      end
      wstrb_store[txns[idx].wbase + n] = strb;
    end
  endfunction

  // Paths ending at tx_axis have even numbers, paths starting at rx_axis odd ones
  localparam int unsigned PATHS = 8;

  string       lat_names[PATHS] = '{"rd_req_to_tx", "rd_rx_to_arvalid", "rd_r_to_tx", "rd_rx_to_rvalid",
                                    "wr_req_to_tx", "wr_rx_to_awvalid", "wr_b_to_tx", "wr_rx_to_bvalid"};
  longint      lat_worst[PATHS];
  int unsigned lat_measured[PATHS];
  int unsigned lat_skipped[PATHS];
  bit          lat_rx_paths;

  function automatic void lat_judge(int unsigned p, longint path, string what);
    if (path > lat_worst[p]) lat_worst[p] = path;
    lat_measured[p]++;
    if (path > LATENCY_LIMIT && p[0] == lat_rx_paths)
      tl_error($sformatf("latency %s of %0d cycles, limit %0d: %s", lat_names[p], path, LATENCY_LIMIT, what));
  endfunction

  task automatic test_latency_shapes(bit rx_paths);
    shape_t      shapes[$];
    shape_t      shape;
    int          idx;
    longint      path;
    longint      ref_at;
    longint      limit;
    int unsigned p;
    int unsigned k;
    int unsigned beat;
    int unsigned first_beats;
    msg_log_t    reqs[$];
    msg_log_t    cpls[$];
    longint      txn_end[$];
    longint      open_worst = 0;
    int unsigned open_count = 0;
    bit          waits_data;
    int unsigned read_shapes[19][3] = '{'{6, 0, 100}, '{6, 1, 100}, '{6, 3, 100}, '{6, 15, 100}, '{6, 15, 25},
                                        '{2, 0, 100}, '{2, 7, 100}, '{2, 15, 25}, '{5, 3, 100}, '{4, 7, 100},
                                        '{6, 31, 100}, '{4, 0, 100}, '{4, 1, 100}, '{4, 2, 100}, '{4, 3, 100},
                                        '{4, 4, 100}, '{4, 5, 100}, '{4, 6, 100}, '{5, 2, 100}};
    int unsigned write_shapes[11][3] = '{'{6, 0, 0}, '{6, 0, 1}, '{2, 0, 0}, '{6, 1, 1}, '{6, 3, 1}, '{6, 15, 1},
                                         '{2, 3, 1}, '{2, 7, 1}, '{5, 1, 1}, '{5, 3, 1}, '{6, 31, 1}};
    start(400000);
    lat_rx_paths       = rx_paths;
    u_mgr_a.w_lead_pct = 100;

    // Beats reach rx_axis as they left tx_axis
    for (int s = 0; s < SIDES; s++) stream_beats[s] = 1'b1;

    // Far responses 40 cycles after the request, past the 24 cycles within
    // which the credit update for the request starts
    mem_lat_min[SIDE_B] = 40;
    mem_lat_max[SIDE_B] = 40;

    foreach (read_shapes[i]) begin
      shape = '{write: 1'b0, posted: 1'b0, sparse: 1'b0, w_first: 1'b0, size: read_shapes[i][0],
                len: read_shapes[i][1], far_rvalid_pct: read_shapes[i][2]};
      shapes.push_back(shape);
    end
    for (int kind = 0; kind < 4; kind++) begin
      foreach (write_shapes[i]) begin
        shape = '{write: 1'b1, posted: kind[0], sparse: kind[1], w_first: write_shapes[i][2] != 0,
                  size: write_shapes[i][0], len: write_shapes[i][1], far_rvalid_pct: 100};
        shapes.push_back(shape);
      end
    end
    foreach (lat_worst[i]) begin
      lat_worst[i]    = 0;
      lat_measured[i] = 0;
      lat_skipped[i]  = 0;
    end

    foreach (shapes[s]) begin
      shape = shapes[s];

      // Idle pair: no message at either end for twice the 24 cycles within
      // which a credit update starts
      wait_quiet(20000);
      limit = now() + 2000;
      while ((now() - tx_last_msg_at[SIDE_A] < 48 || now() - tx_last_msg_at[SIDE_B] < 48) && now() < limit)
        @(posedge clk);

      lat_clear();
      msg_log_on             = 1'b1;
      mgr_w_first[SIDE_A]    = shape.w_first;
      mem_rvalid_pct[SIDE_B] = shape.far_rvalid_pct;
      idx = make(SIDE_A, shape.write, REGION_MEM, BURST_INCR, shape.size, shape.len,
                 shape.write ? (shape.posted ? 4'b0011 : 4'b0010) : 4'b0010, 0, 1, 0, 1'b1);
      if (shape.sparse) make_sparse(idx);
      submit(idx);
      wait_done(idx, 5000);
      wait_quiet(5000);
      repeat (60) @(posedge clk);
      msg_log_on = 1'b0;

      // Request to its first slot at A's tx_axis, from the AR handshake, from
      // the AW handshake when the first chunk's data is in, or from the W beat
      // of a one-beat write. Other writes wait for data, which no figure bounds.
      reqs.delete();
      foreach (tx_log[SIDE_A][i]) if (is_request(tx_log[SIDE_A][i].hdr)) reqs.push_back(tx_log[SIDE_A][i]);
      p           = shape.write ? 4 : 0;
      first_beats = shape.len + 1 < chunk_beats(shape.size) ? shape.len + 1 : chunk_beats(shape.size);
      if (reqs.size() == 0 || (shape.write ? lat_aw.size() == 0 || lat_w.size() < first_beats : lat_ar.size() == 0)) begin
        tl_error($sformatf("no request message or handshake logged for the %s", shape_text(shape)));
        continue;
      end
      ref_at     = shape.write ? (lat_aw[0] > lat_w[first_beats - 1] ? lat_aw[0] : lat_w[first_beats - 1]) : lat_ar[0];
      path       = reqs[0].start - ref_at;
      waits_data = shape.write && shape.len != 0 && lat_w[first_beats - 1] > lat_aw[0];
      if (waits_data) begin
        $display("INFO %s: last W beat of the first chunk taken %0d cycles after the AW, first slot %0d cycles after it",
                 shape_text(shape), lat_w[first_beats - 1] - lat_aw[0], path);
        if (path > open_worst) open_worst = path;
        open_count++;
      end else begin
        lat_judge(p, path, $sformatf("%s, first message of %0d slots", shape_text(shape), reqs[0].hdr[3:0] + 1));
      end

      // Last slot of each transaction's request at B's rx_axis to its AWVALID or ARVALID
      txn_end.delete();
      foreach (rx_log[SIDE_B][i]) begin
        if (!is_request(rx_log[SIDE_B][i].hdr)) continue;
        if (!shape.write || rx_log[SIDE_B][i].hdr[41]) txn_end.push_back(rx_log[SIDE_B][i].stop);
      end
      p = shape.write ? 5 : 1;
      if (txn_end.size() != (shape.write ? far_aw.size() : far_ar.size()))
        tl_error($sformatf("%0d transactions received at B and %0d issued, %s", txn_end.size(),
                           shape.write ? far_aw.size() : far_ar.size(), shape_text(shape)));
      foreach (txn_end[i]) begin
        if (i >= (shape.write ? far_aw.size() : far_ar.size())) break;
        lat_judge(p, (shape.write ? far_aw[i] : far_ar[i]) - txn_end[i],
                  $sformatf("%s, transaction %0d", shape_text(shape), i));
      end

      // Far response to the first slot of its completion at B's tx_axis, taken
      // only where the completion found tx_axis free of earlier messages
      p = shape.write ? 6 : 2;
      k = 0;
      cpls.delete();
      foreach (tx_log[SIDE_B][i]) begin
        if (!(tx_log[SIDE_B][i].hdr[7:4] inside {MSG_CPL_RD, MSG_CPL_WR})) continue;
        if (cpls.size() != 0 && (shape.write || tx_log[SIDE_B][i].hdr[35:32] == 0)) k++;
        cpls.push_back(tx_log[SIDE_B][i]);
        beat = shape.write ? k : TXN_BEATS * k + tx_log[SIDE_B][i].hdr[35:32] + tx_log[SIDE_B][i].hdr[40:36] - 1;
        if (beat >= (shape.write ? far_b.size() : far_r.size())) begin
          tl_error($sformatf("completion %0d at B without its far response, %s", cpls.size() - 1, shape_text(shape)));
          break;
        end
        ref_at = shape.write ? far_b[beat] : far_r[beat];
        if (i > 0 && tx_log[SIDE_B][i - 1].stop >= ref_at) begin
          lat_skipped[p]++;
          continue;
        end
        lat_judge(p, tx_log[SIDE_B][i].start - ref_at, $sformatf("%s, completion %0d of %0d slots", shape_text(shape),
                                                                 cpls.size() - 1, tx_log[SIDE_B][i].hdr[3:0] + 1));
      end
      if ((!shape.write || !shape.posted) && cpls.size() == 0)
        tl_error($sformatf("no completion sent by B, %s", shape_text(shape)));

      // Last slot of a completion at A's rx_axis to BVALID, or to its first
      // RVALID where R had returned every earlier beat
      p = shape.write ? 7 : 3;
      cpls.delete();
      foreach (rx_log[SIDE_A][i])
        if (rx_log[SIDE_A][i].hdr[7:4] inside {MSG_CPL_RD, MSG_CPL_WR}) cpls.push_back(rx_log[SIDE_A][i]);
      if (shape.write && cpls.size() != 0) begin
        if (lat_b.size() == 0) tl_error($sformatf("no BVALID at A, %s", shape_text(shape)));
        else lat_judge(p, lat_b[0] - cpls[cpls.size() - 1].stop, shape_text(shape));
      end
      k = 0;
      foreach (cpls[i]) begin
        if (shape.write) break;
        if (i > 0 && cpls[i].hdr[35:32] == 0) k++;
        beat = TXN_BEATS * k + cpls[i].hdr[35:32];
        if (beat >= lat_r.size()) begin
          tl_error($sformatf("completion %0d at A without its R beats, %s", i, shape_text(shape)));
          break;
        end
        if (beat > 0 && lat_r[beat - 1] > cpls[i].stop) begin
          lat_skipped[p]++;
          continue;
        end
        lat_judge(p, lat_r[beat] - cpls[i].stop, $sformatf("%s, completion from beat %0d ending at cycle %0d, R idle since %0d",
                                                            shape_text(shape), beat, cpls[i].stop,
                                                            beat > 0 ? lat_r[beat - 1] : -1));
      end
    end

    for (int i = 0; i < PATHS; i++) begin
      if (i % 2 != rx_paths) continue;
      $display("MEASURE latency_shapes_%s %0d cycles (limit %0d) over %0d paths, %0d behind earlier traffic",
               lat_names[i], lat_worst[i], LATENCY_LIMIT, lat_measured[i], lat_skipped[i]);
      if (lat_measured[i] == 0) tl_error($sformatf("no %s path measured", lat_names[i]));
    end
    if (!rx_paths)
      $display("MEASURE latency_shapes_wr_data_to_tx %0d cycles over %0d writes whose first chunk came after the AW",
               open_worst, open_count);
    mgr_w_first[SIDE_A]    = 1'b0;
    mem_rvalid_pct[SIDE_B] = 100;
    for (int s = 0; s < SIDES; s++) stream_beats[s] = 1'b0;
    wait_quiet(20000);
    finish_test();
  endtask

  // ===========================================================================
  // Latency from rx_axis over beat shapes and header slots
  // ===========================================================================
  // Placement of the header: as the source beats put it, or at slot 1 to 3
  // of its beat for a completion at A or a request at B
  localparam int unsigned PLACE_NONE = 0;
  localparam int unsigned PLACE_CPL  = 1;
  localparam int unsigned PLACE_REQ  = 2;

  typedef struct {
    bit          write;
    bit          posted;
    int unsigned size;
    int unsigned len;
  } beat_shape_t;

  string       rx_path_names[2] = '{"cpl_rx_to_rvalid_bvalid", "req_rx_to_arvalid_awvalid"};
  int unsigned rx_worst[2];
  int unsigned rx_measured[2];
  int unsigned rx_skipped[2];
  logic [3:0]  rx_slots_seen[2];

  function automatic string beat_shape_text(beat_shape_t shape, int unsigned place, int unsigned slot, bit starts);
    string kind  = shape.write ? (shape.posted ? "posted write" : "non-posted write") : "read";
    string where = "source beats kept";
    string ahead = starts ? "one-slot messages" : "the tail of one message";
    if (place == PLACE_CPL) where = $sformatf("completion header placed at slot %0d behind %s", slot, ahead);
    if (place == PLACE_REQ) where = $sformatf("request header placed at slot %0d behind %s", slot, ahead);
    return $sformatf("%s of %0d beats of %0d bytes, %s", kind, shape.len + 1, 1 << shape.size, where);
  endfunction

  // Path 0 ends at A's RVALID or BVALID, path 1 at B's ARVALID or AWVALID
  function automatic void rx_judge(int unsigned path, string text, msg_log_t msg, longint valid_at);
    longint latency = valid_at - msg.stop;
    rx_measured[path]++;
    rx_slots_seen[path][msg.slot] = 1'b1;
    if (latency > rx_worst[path]) rx_worst[path] = latency;
    if (latency > LATENCY_LIMIT || latency <= 0) begin
      tl_error($sformatf("latency %s of %0d cycles, limit %0d: %s, header at slot %0d in cycle %0d, last slot in cycle %0d, first valid in cycle %0d",
                         rx_path_names[path], latency, LATENCY_LIMIT, text, msg.slot, msg.start, msg.stop, valid_at));
      $display("EXCEEDED %s %0d cycles: %s, header slot %0d, last slot %0d, first valid %0d", rx_path_names[path], latency,
               text, msg.slot, msg.stop, valid_at);
    end
  endfunction

  // The first message of the chosen types at an rx_axis has its header at the
  // slot asked for, behind exactly the slots asked for
  function automatic void check_placed(int unsigned side, bit requests, int unsigned slot, bit starts, string text);
    int first = -1;
    foreach (rx_log[side][i]) begin
      if (requests ? is_request(rx_log[side][i].hdr) : rx_log[side][i].hdr[7:4] inside {MSG_CPL_RD, MSG_CPL_WR}) begin
        first = i;
        break;
      end
    end
    if (first < 0) return;
    if (rx_log[side][first].slot != slot || first < (starts ? slot : 1)) begin
      tl_error($sformatf("header at slot %0d, %s", rx_log[side][first].slot, text));
      return;
    end
    for (int i = starts ? first - slot : first - 1; i < first; i++) begin
      if (rx_log[side][i].stop != rx_log[side][first].start ||
          (rx_log[side][i].start == rx_log[side][first].start) != starts)
        tl_error($sformatf("slots ahead of the header not as placed, %s", text));
    end
  endfunction

  task automatic run_beat_shape(beat_shape_t shape, int unsigned place, int unsigned slot, bit starts);
    int          idx;
    int          helpers[$];
    int          target;
    int unsigned k;
    int unsigned beat;
    longint      limit;
    longint      count_before;
    msg_log_t    cpls[$];
    msg_log_t    reqs[$];
    string       text = beat_shape_text(shape, place, slot, starts);

    // Idle pair: no message at either end for twice the 24 cycles within
    // which a credit update starts
    wait_quiet(20000);
    limit = now() + 2000;
    while ((now() - tx_last_msg_at[SIDE_A] < 48 || now() - tx_last_msg_at[SIDE_B] < 48) && now() < limit)
      @(posedge clk);
    lat_clear();
    msg_log_on = 1'b1;
    if (place == PLACE_CPL) begin
      stream_align_types[SIDE_B] = 16'((1 << MSG_CPL_RD) | (1 << MSG_CPL_WR));
      stream_align[SIDE_B]       = slot;
    end

    // Three one-slot reads from B go ahead of the completion
    if (place == PLACE_CPL && starts) begin
      for (int i = 0; i < 3; i++) begin
        idx = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 2, 0, 4'b0010, 0, 2, 0, 1'b1);
        submit(idx);
        helpers.push_back(idx);
      end
    end

    // A five-slot completion to a read from B goes ahead of the request. It
    // leaves A after A's credit update for that read, so nothing comes
    // between it and the request.
    if (place == PLACE_REQ) begin
      stream_align_types[SIDE_A] = 16'((1 << MSG_P_WR) | (1 << MSG_NP_WR) | (1 << MSG_NP_RD));
      stream_align[SIDE_A]       = slot;
      count_before               = tx_type_msgs[SIDE_A][MSG_CPL_RD];
      idx = make(SIDE_B, 1'b0, REGION_MEM, BURST_INCR, 6, 0, 4'b0010, 0, 2, 0, 1'b1);
      submit(idx);
      helpers.push_back(idx);
      limit = now() + 2000;
      while (tx_type_msgs[SIDE_A][MSG_CPL_RD] == count_before && now() < limit) @(posedge clk);
    end

    count_before = tx_type_msgs[SIDE_B][MSG_CREDIT];
    target = make(SIDE_A, shape.write, REGION_MEM, BURST_INCR, shape.size, shape.len,
                  shape.write && shape.posted ? 4'b0011 : 4'b0010, 0, 1, 0, 1'b1);
    submit(target);

    // A five-slot non-posted write from B goes ahead of the completion. It is
    // issued after B's credit update for the request and leaves B long before
    // the far response.
    if (place == PLACE_CPL && !starts) begin
      limit = now() + 200;
      while (tx_type_msgs[SIDE_B][MSG_CREDIT] == count_before && now() < limit) @(posedge clk);
      idx = make(SIDE_B, 1'b1, REGION_MEM, BURST_INCR, 6, 0, 4'b0010, 0, 2, 0, 1'b1);
      submit(idx);
      helpers.push_back(idx);
    end

    wait_done(target, 5000);
    foreach (helpers[i]) wait_done(helpers[i], 5000);
    wait_quiet(5000);
    repeat (60) @(posedge clk);
    msg_log_on = 1'b0;
    for (int s = 0; s < SIDES; s++) begin
      if (stream_align[s] >= 0) tl_error($sformatf("stream %0d never placed its header, %s", s, text));
      stream_align[s] = -1;
    end
    if (place == PLACE_CPL) check_placed(SIDE_A, 1'b0, slot, starts, text);
    if (place == PLACE_REQ) check_placed(SIDE_B, 1'b1, slot, starts, text);

    // Last slot of each completion at A's rx_axis to its first RVALID, where R
    // had returned every earlier beat, or of the last completion to BVALID.
    // A pass that moves the request's header leaves completions unmeasured.
    cpls.delete();
    foreach (rx_log[SIDE_A][i]) if (rx_log[SIDE_A][i].hdr[7:4] inside {MSG_CPL_RD, MSG_CPL_WR}) cpls.push_back(rx_log[SIDE_A][i]);
    if (!(shape.write && shape.posted) && cpls.size() == 0) tl_error($sformatf("no completion at A, %s", text));
    if (place == PLACE_REQ) cpls.delete();
    if (shape.write && !shape.posted && cpls.size() != 0) begin
      if (lat_b.size() == 0) tl_error($sformatf("no BVALID at A, %s", text));
      else rx_judge(0, text, cpls[cpls.size()-1], lat_b[0]);
    end
    k = 0;
    foreach (cpls[i]) begin
      if (shape.write) break;
      if (i > 0 && cpls[i].hdr[35:32] == 0) k++;
      beat = TXN_BEATS * k + cpls[i].hdr[35:32];
      if (beat >= lat_r.size()) begin
        tl_error($sformatf("completion %0d at A without its R beats, %s", i, text));
        break;
      end
      if (beat > 0 && lat_r[beat-1] > cpls[i].stop) begin
        rx_skipped[0]++;
        continue;
      end
      rx_judge(0, $sformatf("%s, completion from beat %0d", text, beat), cpls[i], lat_r[beat]);
    end

    // Last slot of each transaction's request at B's rx_axis to its ARVALID or AWVALID
    reqs.delete();
    foreach (rx_log[SIDE_B][i]) if (is_request(rx_log[SIDE_B][i].hdr)) reqs.push_back(rx_log[SIDE_B][i]);
    k = 0;
    foreach (reqs[i]) begin
      if (shape.write && !reqs[i].hdr[41]) continue;
      if (k >= (shape.write ? far_aw.size() : far_ar.size())) break;
      if (place != PLACE_CPL)
        rx_judge(1, $sformatf("%s, transaction %0d", text, k), reqs[i], shape.write ? far_aw[k] : far_ar[k]);
      k++;
    end
    if (k != (shape.write ? far_aw.size() : far_ar.size()))
      tl_error($sformatf("%0d transactions received at B and %0d issued, %s", k, shape.write ? far_aw.size() : far_ar.size(), text));
  endtask

  // Without starts: every shape with its source beats, then with the header
  // behind the tail of another message. With starts: the completion's header
  // behind one to three one-slot messages in its beat. A write of several
  // transactions keeps its source beats at A, because credit updates from B
  // come between its completions.
  task automatic test_latency_cpl_shapes(bit starts);
    beat_shape_t shapes[$];
    beat_shape_t shape;
    int unsigned sizes[4] = '{4, 6, 5, 2};
    int unsigned lens[4]  = '{8, 4, 8, 8};
    int unsigned place;
    int unsigned slot;
    logic [3:0]  slots_expected[2];
    start(2000000);
    u_mgr_a.w_lead_pct = 100;
    for (int s = 0; s < SIDES; s++) stream_beats[s] = 1'b1;

    // Responses of both memories 60 cycles after the request, well past the
    // 24 cycles within which the credit update for the request starts
    for (int s = 0; s < SIDES; s++) begin
      mem_lat_min[s] = 60;
      mem_lat_max[s] = 60;
    end

    // Reads and writes of 1 to 8 beats of 16 bytes and 1 to 4 of 64 bytes,
    // reads of 1 to 8 beats of 32 and 4 bytes, and non-posted writes of 1 to
    // 4 transactions
    foreach (sizes[z]) begin
      for (int unsigned len = 0; len < lens[z]; len++) begin
        shapes.push_back('{write: 1'b0, posted: 1'b0, size: sizes[z], len: len});
        if (sizes[z] inside {4, 6}) begin
          shapes.push_back('{write: 1'b1, posted: 1'b0, size: sizes[z], len: len});
          shapes.push_back('{write: 1'b1, posted: 1'b1, size: sizes[z], len: len});
        end
      end
    end
    for (int unsigned n = 1; n <= 4; n++) shapes.push_back('{write: 1'b1, posted: 1'b0, size: 2, len: 16 * n - 1});
    foreach (rx_worst[p]) begin
      rx_worst[p]      = 0;
      rx_measured[p]   = 0;
      rx_skipped[p]    = 0;
      rx_slots_seen[p] = '0;
    end

    foreach (shapes[i]) begin
      for (int unsigned pass = 0; pass < 7; pass++) begin
        shape = shapes[i];
        place = pass == 0 ? PLACE_NONE : pass < 4 ? PLACE_CPL : PLACE_REQ;
        slot  = pass == 0 ? 0 : (pass - 1) % 3 + 1;
        if (starts && place != PLACE_CPL) continue;
        if (place == PLACE_CPL && shape.write && (shape.posted || shape.len >= TXN_BEATS)) continue;
        run_beat_shape(shape, place, slot, starts);
      end
    end

    slots_expected = starts ? '{4'b1110, 4'b0000} : '{4'b1111, 4'b1111};
    for (int p = 0; p < 2; p++) begin
      if (slots_expected[p] == '0) continue;
      $display("MEASURE latency_%s %0d cycles (limit %0d) over %0d paths, %0d behind earlier R beats, header slots %b",
               rx_path_names[p], rx_worst[p], LATENCY_LIMIT, rx_measured[p], rx_skipped[p], rx_slots_seen[p]);
      if ((rx_slots_seen[p] & slots_expected[p]) != slots_expected[p])
        tl_error($sformatf("header slots %b measured on %s, expected %b", rx_slots_seen[p], rx_path_names[p],
                           slots_expected[p]));
    end
    for (int s = 0; s < SIDES; s++) stream_beats[s] = 1'b0;
    wait_quiet(20000);
    finish_test();
  endtask

  // ===========================================================================
  // Split non-posted write with one transaction dropped by the far receiver
  // ===========================================================================
  // A malformed NP_RD lands between the first and second chunk of one
  // transaction of a 64-beat burst. The far end drops that transaction, so
  // only the completion timer answers it, and the burst's BRESP is SLVERR.
  task automatic test_np_split_malformed();
    int unsigned     timeout  = 1000;
    int unsigned     lands[3] = '{0, 2, 3};
    int unsigned     burst_id = 5;
    int unsigned     other_id = 6;
    logic [127:0]    data     = {4{32'h5A5A_5A5A}};
    int              burst;
    int              idx;
    int              later[$];
    int unsigned     seen;
    longint          part_start;
    longint          window_end;
    logic [31:0]     malformed_before;
    logic [31:0]     malformed_after;
    start(200000);
    apb_write(SIDE_A, REG_CPL_TIMEOUT, timeout);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;
    msg_log_on = 1'b1;

    foreach (lands[v]) begin
      counter(SIDE_B, CNT_MALFORMED, malformed_before);
      tx_log[SIDE_A].delete();
      later.delete();

      // 64 beats of 4 bytes, four transactions of two chunks each
      burst = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 63, 4'b0010, 0, burst_id, 0, 1'b1);
      txns[burst].drop_part = lands[v];
      stream_after_slots[SIDE_A].delete();
      stream_after_slots[SIDE_A].push_back(request(MSG_NP_RD, 1, 2, BURST_INCR));
      stream_after_slots[SIDE_A].push_back(data);
      stream_after_id[SIDE_A]   = burst_id;
      stream_after_skip[SIDE_A] = lands[v];
      stream_after_type[SIDE_A] = MSG_NP_WR;
      submit(burst);

      // Writes of another ID and of the same ID right behind the burst
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 7, 4'b0010, 0, other_id, 0, 1'b1);
      submit(idx);
      later.push_back(idx);
      idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, 7, 4'b0010, 0, burst_id, 0, 1'b1);
      submit(idx);
      later.push_back(idx);
      while (!txns[burst].handshaken) @(posedge clk);
      revert_part(burst);

      // The dropped transaction's request leaves A, and the malformed message follows it
      part_start = -1;
      while (part_start < 0 && now() < txns[burst].t_req + 2000) begin
        @(posedge clk);
        seen = 0;
        foreach (tx_log[SIDE_A][i]) begin
          if (tx_log[SIDE_A][i].hdr[7:4] != MSG_NP_WR || tx_log[SIDE_A][i].hdr[31:16] != burst_id) continue;
          if (seen == lands[v]) part_start = tx_log[SIDE_A][i].start;
          seen++;
        end
      end
      if (part_start < 0) begin
        tl_error($sformatf("transaction %0d of the burst never left A, %s", lands[v], txn_text(burst)));
        continue;
      end

      // The timer answers between CPL_TIMEOUT after the handshake and
      // 2 x CPL_TIMEOUT + 16 after the request is queued, plus 4 to reach BVALID
      wait_done(burst, 2 * timeout + 16 + LATENCY_LIMIT + (part_start - txns[burst].t_req));
      if (stream_after_type[SIDE_A] >= 0) tl_error("the malformed NP_RD was never slipped into the stream");
      $display("MEASURE np_split_malformed_part_%0d BRESP %0d, %0d cycles after the AW, %0d after the dropped part left A",
               lands[v], txns[burst].got_resp, txns[burst].t_resp - txns[burst].t_req, txns[burst].t_resp - part_start);
      if (txns[burst].responded && txns[burst].t_resp - txns[burst].t_req < timeout)
        tl_error($sformatf("burst answered %0d cycles after its AW, before the timeout of %0d, %s",
                           txns[burst].t_resp - txns[burst].t_req, timeout, txn_text(burst)));
      if (txns[burst].responded && txns[burst].t_resp > part_start + 2 * timeout + 16 + LATENCY_LIMIT)
        tl_error($sformatf("burst answered %0d cycles after its dropped transaction left A, past 2 x %0d + 16 + %0d, %s",
                           txns[burst].t_resp - part_start, timeout, LATENCY_LIMIT, txn_text(burst)));

      // Further writes of both IDs, one every 100 cycles, until the dropped
      // transaction's timer can no longer run
      window_end = part_start + 2 * timeout + 16 + 200;
      for (int k = 0; now() < window_end; k++) begin
        idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 2, k % 3 == 2 ? 31 : 3, 4'b0010, 0,
                   k % 2 ? burst_id : other_id + k % 3, 0, 1'b1);
        if (idx >= 0) begin
          submit(idx);
          later.push_back(idx);
        end
        repeat (100) @(posedge clk);
      end
      wait_answered(later, 3 * timeout);
      wait_quiet(20000);
      repeat (100) @(posedge clk);

      // The malformed NP_RD, the write it ended, which may count in the same
      // cycle, and the orphaned second chunk
      counter(SIDE_B, CNT_MALFORMED, malformed_after);
      $display("MEASURE np_split_malformed_part_%0d MALFORMED at B grew by %0d", lands[v], malformed_after - malformed_before);
      if (malformed_after - malformed_before < 2 || malformed_after - malformed_before > 3)
        tl_error($sformatf("MALFORMED at B grew by %0d for the dropped transaction %0d, expected 2 or 3",
                           malformed_after - malformed_before, lands[v]));
    end

    msg_log_on = 1'b0;
    expect_counter(SIDE_A, CNT_TIMEOUT, 3, "TIMEOUT");
    for (int s = 0; s < SIDES; s++) expect_counter(s, CNT_UNEXPECTED, 0, "UNEXPECTED");
    expect_counter(SIDE_A, CNT_MALFORMED, 0, "MALFORMED");
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // B order of one AWID across a session end
  // ===========================================================================
  localparam int unsigned ORDER_ID     = 0;
  localparam int unsigned ORDER_CUT    = 80;
  localparam int unsigned ORDER_DOWN   = 600;
  localparam int unsigned ORDER_IDS    = 3;
  localparam int unsigned ORDER_ROUNDS = 12;
  localparam int unsigned ORDER_SPARSE = 15;

  // The later write of the directed runs
  localparam int unsigned LATE_POSTED = 0;
  localparam int unsigned LATE_NP     = 1;
  localparam int unsigned LATE_QUEUED = 2;

  bit         order_log_on;
  logic [1:0] order_resp[$];
  longint     order_at[$];

  always @(posedge clk) begin
    if (order_log_on && s_bvalid[SIDE_A] && s_bready[SIDE_A] && s_bid[SIDE_A] == ID_W'(ORDER_ID)) begin
      order_resp.push_back(s_bresp[SIDE_A]);
      order_at.push_back(now());
    end
  end

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_SLVERR: return "SLVERR";
      RESP_DECERR: return "DECERR";
      default:     return "EXOKAY";
    endcase
  endfunction

  function automatic string order_text();
    string text = "";
    foreach (order_resp[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%s at %0d", resp_name(order_resp[i]), order_at[i])};
    return order_resp.size() == 0 ? "none" : text;
  endfunction

  // Each transaction of a posted burst lands at B when A sent it whole in the
  // ended session, or in the next one. One whose first chunk left before the
  // session end and whose last did not is dropped at both ends. Returns the
  // transactions sent in the next session.
  function automatic int unsigned check_landing(int idx, longint init_at);
    logic [127:0]    h;
    int              part = -1;
    longint          first_at[int];
    longint          last_at[int];
    int unsigned     kept = 0;
    int unsigned     bad;
    int unsigned     c;
    bit              lands;
    longint unsigned addr;
    logic [511:0]    data;
    logic [7:0]      want;

    foreach (tx_log[SIDE_A][i]) begin
      h = tx_log[SIDE_A][i].hdr;
      if (!(h[7:4] inside {MSG_P_WR, MSG_P_DATA})) continue;
      if (h[7:4] == MSG_P_WR) begin
        part = -1;
        for (int k = 0; k < int'(txns[idx].parts); k++) if (part_matches(idx, k, 1'b1, h)) part = k;
        if (part >= 0 && first_at.exists(part))
          tl_error($sformatf("transaction %0d of the posted burst sent twice, at %0d and %0d, %s", part, first_at[part],
                             tx_log[SIDE_A][i].start, txn_text(idx)));
        if (part >= 0) first_at[part] = tx_log[SIDE_A][i].start;
      end
      if (part >= 0 && h[41]) begin
        last_at[part] = tx_log[SIDE_A][i].start;
        part = -1;
      end
    end

    for (int k = 0; k < int'(txns[idx].parts); k++) begin
      if (!first_at.exists(k)) begin
        tl_error($sformatf("transaction %0d of the posted burst never sent, though its chunks were kept for the next session, %s",
                           k, txn_text(idx)));
        continue;
      end
      if (first_at[k] > init_at) kept++;
      if (first_at[k] > init_at && !last_at.exists(k))
        tl_error($sformatf("transaction %0d of the posted burst started in the next session without its last chunk, %s", k,
                           txn_text(idx)));
      lands = last_at.exists(k) && (first_at[k] > init_at || last_at[k] < init_at);
      bad   = 0;
      for (int unsigned n = 0; n < txns[idx].ccount; n++) begin
        c = txns[idx].cbase + n;
        if (part_of_beat(idx, chg_beat[c]) != k) continue;
        addr = chg_key[c] & 64'h0FFF_FFFF_FFFF_FFFF;
        data = wdata_store[txns[idx].wbase + chg_beat[c]];
        want = lands ? data[8*int'(addr % BUS_BYTES)+:8] : chg_old[c];
        if (far_byte(SIDE_B, addr) !== want) bad++;
      end
      if (bad != 0)
        tl_error($sformatf("transaction %0d of the posted burst (first chunk at %0d, init at %0d) %s at side 1: %0d bytes differ, %s",
                           k, first_at[k], init_at, lands ? "not written" : "written though dropped", bad, txn_text(idx)));
    end
    return kept;
  endfunction

  // One byte of the first beat of each of the last chunks of a write is left
  // unwritten, so each of those chunks carries a strobe slot
  function automatic void strobe_last_chunks(int idx, int unsigned chunks);
    int unsigned step  = chunk_beats(txns[idx].size);
    int unsigned total = (txns[idx].len + step) / step;
    logic [63:0] strb;
    for (int unsigned n = 0; n <= txns[idx].len; n += step) begin
      if (n / step + chunks < total) continue;
      strb = wstrb_store[txns[idx].wbase + n];
      for (int l = 63; l >= 0; l--) begin
        if (strb[l]) begin
          strb[l] = 1'b0;
          break;
        end
      end
      wstrb_store[txns[idx].wbase + n] = strb;
    end
  endfunction

  // A posted INCR burst of 200 beats of 2 bytes on ORDER_ID, cut by clearing
  // CTRL.ENABLE after its 80th W beat, and a later write of the same ID,
  // accepted while the session is down (bufferable or not) or queued behind
  // the burst before the end. Each round gives a strobe slot to more of the
  // burst's last chunks, so that in some rounds the rest of the burst fits in
  // the transmit P queue at the session end and in others it does not.
  task automatic test_b_order_down(int unsigned late);
    int          first;
    int          second;
    longint      disabled;
    longint      down_at;
    longint      init_at;
    longint      limit;
    int unsigned kept;
    int unsigned carried_rounds = 0;
    int unsigned sent;
    bit          carried;
    logic [31:0] status;
    start(400000);
    msg_log_on         = 1'b1;
    order_log_on       = 1'b1;
    u_mgr_a.w_lead_pct = 0;

    for (int unsigned sparse = 0; sparse <= ORDER_SPARSE; sparse++) begin
      tx_log[SIDE_A].delete();
      order_resp.delete();
      order_at.delete();
      first  = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 1, 199, 4'b0011, 0, ORDER_ID, 0, 1'b1);
      second = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, 3, 3, late == LATE_NP ? 4'b0010 : 4'b0011, 0, ORDER_ID, 0,
                    1'b1);
      strobe_last_chunks(first, sparse);
      submit(first);
      if (late == LATE_QUEUED) submit(second);
      limit = now() + 2000;
      while (!(u_mgr_a.w_cur == first && u_mgr_a.w_beat >= ORDER_CUT) && now() < limit) @(posedge clk);
      if (u_mgr_a.w_cur != first)
        tl_error($sformatf("the burst is not in its data %0d beats in, %s", ORDER_CUT, txn_text(first)));

      // A's session ends with the burst in mid-data
      mode_now[SIDE_A] = MODE_EITHER;
      session_uncertain(SIDE_A);
      ctrl_enable[SIDE_A] = 1'b0;
      apb_write(SIDE_A, REG_CTRL, 0);
      disabled = now();
      do apb_read(SIDE_A, REG_STATUS, status); while (status[ST_SESSION_UP] && now() < disabled + 100);
      if (status[ST_SESSION_UP]) tl_error("side 0: session still up 100 cycles after CTRL.ENABLE was cleared");
      mode_now[SIDE_A] = MODE_DOWN;
      down_at = now();
      if (late != LATE_QUEUED) submit(second);
      limit = now() + 1000;
      while (!txns[second].handshaken && now() < limit) @(posedge clk);
      if (late == LATE_QUEUED ? txns[second].t_req >= disabled : txns[second].t_req < down_at)
        tl_error($sformatf("the later write was accepted at %0d, %s the session end, so the run checks nothing of the rule",
                           txns[second].t_req, late == LATE_QUEUED ? "not before" : "before"));

      // Enabled again; the pair comes up after the quiet time
      while (now() < disabled + ORDER_DOWN) @(posedge clk);
      mode_now[SIDE_A]    = MODE_EITHER;
      ctrl_enable[SIDE_A] = 1'b1;
      apb_write(SIDE_A, REG_CTRL, 1);
      wait_session(20000);
      repeat (4) @(posedge clk);
      mode_now[SIDE_A] = MODE_UP;
      wait_done(first, 4000);
      wait_done(second, 4000);
      wait_quiet(40000);
      repeat (100) @(posedge clk);

      init_at = -1;
      foreach (tx_log[SIDE_A][i])
        if (init_at < 0 && tx_log[SIDE_A][i].start > disabled + ORDER_DOWN && tx_log[SIDE_A][i].hdr[7:4] == MSG_INIT)
          init_at = tx_log[SIDE_A][i].start;
      $display("MEASURE %s %0d chunks with strobes: B of ID %0h at side 0 %s; disabled at %0d, later AW at %0d, last W beats at %0d and %0d, init at %0d",
               test_name, sparse, ORDER_ID, order_text(), disabled, txns[second].t_req, txns[first].t_wlast,
               txns[second].t_wlast, init_at);

      // OKAY of the burst first, then the later write's answer, once each. A
      // write queued behind the burst reaches the head of the requester after
      // the burst's answer, so it is answered locally when that answer came
      // while the session was down, and may be carried when it came in the
      // next session.
      carried = late == LATE_QUEUED && init_at >= 0 && order_resp.size() == 2 && order_resp[1] == RESP_OKAY &&
                order_at[0] > init_at;
      if (order_resp.size() != 2 || order_resp[0] != RESP_OKAY || order_at[0] < txns[first].t_wlast) begin
        tl_error($sformatf("order: %0d chunks with strobes: B of ID %0h at side 0 %s, expected the posted burst's OKAY first",
                           sparse, ORDER_ID, order_text()));
      end else if (order_resp[1] != RESP_SLVERR && !carried) begin
        tl_error($sformatf("%0d chunks with strobes: B of ID %0h at side 0 %s, expected SLVERR for the later write, which reached the head of the requester with the session down",
                           sparse, ORDER_ID, order_text()));
      end
      if (carried) carried_rounds++;

      // Nothing of a write answered locally is sent, and a carried one is sent once in the next session
      sent = 0;
      foreach (tx_log[SIDE_A][i]) begin
        if (!(tx_log[SIDE_A][i].hdr[7:4] inside {MSG_P_WR, MSG_NP_WR}) || tx_log[SIDE_A][i].hdr[127:64] != txns[second].addr)
          continue;
        sent++;
        if (!carried || tx_log[SIDE_A][i].start < init_at)
          tl_error($sformatf("the later write was sent at %0d, %s", tx_log[SIDE_A][i].start,
                             carried ? "before the next session" : "though answered locally"));
      end
      if (carried && (sent != 1 || txns[second].far_hits != 1))
        tl_error($sformatf("the later write answered OKAY was sent %0d times and issued %0d times at the far port, %s", sent,
                           txns[second].far_hits, txn_text(second)));
      if (!carried && txns[second].far_hits != 0) tl_error($sformatf("the later write reached the far port, %s", txn_text(second)));

      // The burst's kept transactions land in the next session
      if (init_at < 0) tl_error("side 0 sent no init after CTRL.ENABLE was set");
      kept = check_landing(first, init_at < 0 ? disabled + ORDER_DOWN : init_at);
      if (kept == 0)
        tl_error($sformatf("%0d chunks with strobes: no transaction of the burst was left for the next session", sparse));
    end
    if (late == LATE_QUEUED)
      $display("MEASURE %s later write carried in %0d of %0d rounds", test_name, carried_rounds, ORDER_SPARSE + 1);
    finish_test();
  endtask

  // ===========================================================================
  // B order per AWID over session ends during long posted bursts
  // ===========================================================================
  bit          feed_on;
  int unsigned feed_long_pct;

  // Long bursts mostly bufferable, short writes of both kinds, few IDs. Half
  // the chunks of a long burst carry a strobe slot, so the chunks left at a
  // cut need about as many slots as the transmit P queue holds.
  function automatic int order_write(bit long_burst, int id = -1, int cache = -1);
    int          idx;
    int unsigned size = long_burst ? $urandom_range(3) : $urandom_range(6, 2);
    int unsigned len  = long_burst ? $urandom_range(255, 96) : $urandom_range(3);
    logic [63:0] strb;
    if (cache < 0) cache = $urandom_range(99) < (long_burst ? 85 : 60) ? 4'b0011 : 4'b0010;
    idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, size, len, cache, 0, id >= 0 ? id : $urandom_range(ORDER_IDS - 1),
               -1, long_burst);
    if (idx < 0 || !long_burst) return idx;
    for (int unsigned n = 0; n <= txns[idx].len; n += chunk_beats(size)) begin
      if ($urandom_range(1) == 0) continue;
      strb = wstrb_store[txns[idx].wbase + n];
      strb[$urandom_range(63)] = 1'b0;
      if (strb != txn_lanes(idx, n)) wstrb_store[txns[idx].wbase + n] = strb;
      else wstrb_store[txns[idx].wbase + n] = strb & ~(strb & -strb);
    end
    return idx;
  endfunction

  task automatic order_feed();
    int idx;
    while (feed_on) begin
      if (open_count(SIDE_A) < 16 && u_mgr_a.queued() < 6) begin
        idx = order_write($urandom_range(99) < feed_long_pct);
        if (idx >= 0) submit(idx);
      end
      repeat ($urandom_range(40, 4)) @(posedge clk);
    end
  endtask

  // The W beats of a long posted burst of A accepted in the session are
  // arriving, with at most the given number left
  function automatic bit posted_in_data(int unsigned left);
    int w = u_mgr_a.w_cur;
    if (w < 0) return 1'b0;
    if (!txns[w].handshaken || !txns[w].posted || txns[w].posted_either || txns[w].mode != MODE_UP || txns[w].len < 63)
      return 1'b0;
    return u_mgr_a.w_beat >= TXN_BEATS && txns[w].len + 1 - u_mgr_a.w_beat <= left;
  endfunction

  function automatic void order_cut_text();
    int w = u_mgr_a.w_cur;
    if (w < 0) $display("MEASURE %s cut at %0d with no W burst at side 0", test_name, now());
    else $display("MEASURE %s cut at %0d in beat %0d of %s, posted %0d%0d", test_name, now(), u_mgr_a.w_beat,
                  txn_text(w), txns[w].posted, txns[w].posted_either);
  endfunction

  // B reset alone. A stays in session until B's init reaches it, about
  // QUIET_CYCLES after the reset ends, and a long posted burst of A has 112
  // to 128 beats left then.
  task automatic order_peer_reset(output bit hit);
    int          idx;
    int unsigned id;
    longint      ended = cut_seen_at[SIDE_A];
    longint      released;
    longint      limit;
    while (u_mgr_a.queued() != 0) @(posedge clk);
    session_uncertain(SIDE_A);
    session_uncertain(SIDE_B);
    mode_now[SIDE_B] = MODE_EITHER;
    @(posedge clk);
    rst_n[SIDE_B] <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n[SIDE_B] <= 1'b1;
    released = now();

    // An ID with no non-posted write left open, which the reset leaves unanswered.
    // B's init reaches A some 40 cycles after the quiet time.
    repeat (QUIET_CYCLES + 40 - 256 + $urandom_range(128, 112)) @(posedge clk);
    id = ORDER_IDS;
    for (int unsigned i = 0; i < ORDER_IDS; i++) begin
      if ((!np_wr_open[SIDE_A].exists(i) || np_wr_open[SIDE_A][i] == 0) &&
          (!np_wr_maybe[SIDE_A].exists(i) || np_wr_maybe[SIDE_A][i] == 0)) id = i;
    end
    idx = make(SIDE_A, 1'b1, REGION_MEM, BURST_INCR, $urandom_range(3), 255, 4'b0011, 0, id);
    if (idx >= 0) submit(idx);
    idx = order_write(1'b0, id);
    if (idx >= 0) submit(idx);
    limit = now() + 4000;
    while (cut_seen_at[SIDE_A] == ended && now() < limit) @(posedge clk);
    if (cut_seen_at[SIDE_A] == ended) tl_error("side 0 saw no session end after the reset of side 1");
    hit = posted_in_data(255);
    $display("MEASURE %s side 0 session end %0d cycles after the reset of side 1 ended", test_name, now() - released);
    order_cut_text();

    // Writes of the burst's ID around A's own short session-down time
    mode_now[SIDE_A] = MODE_EITHER;
    session_uncertain(SIDE_A);
    repeat ($urandom_range(2, 1)) begin
      idx = order_write(1'b0, id);
      if (idx >= 0) submit(idx);
    end
    wait_session(20000);
    repeat (4) @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      session_uncertain(s);
      mode_now[s] = MODE_UP;
    end
  endtask

  // The cut falls with 112 to 128 beats of a long posted burst left, about as
  // many chunks as the transmit P queue holds, and writes of the burst's ID
  // follow it while the session is up and while it is down
  task automatic test_b_order_down_random(int unsigned how);
    int          idx;
    int unsigned id;
    int unsigned left;
    int unsigned hits = 0;
    bit          hit;
    longint      limit;
    start(600000);
    for (int s = 0; s < SIDES; s++) stream_delay[s] = 33;
    for (int round = 0; round < ORDER_ROUNDS; round++) begin
      feed_on       = 1'b1;
      feed_long_pct = 30;
      fork
        order_feed();
        begin
          if (how == CUT_FAR_RESET) begin
            repeat ($urandom_range(600, 200)) @(posedge clk);
            feed_on = 1'b0;
            order_peer_reset(hit);
          end else begin
            left  = $urandom_range(128, 112);
            limit = now() + 20000;
            while (!posted_in_data(left) && now() < limit) @(posedge clk);
            hit = posted_in_data(left);
            order_cut_text();
            id = hit ? txns[u_mgr_a.w_cur].id : 0;
            if (hit) begin
              repeat ($urandom_range(2, 1)) begin
                idx = order_write(1'b0, id);
                if (idx >= 0) submit(idx);
              end
            end
            fork
              if (how == CUT_ENABLE) disable_end(SIDE_A, $urandom_range(600, 300), 1'b1);
              else drop_link($urandom_range(600, 300));
              begin
                limit = now() + 200;
                while (mode_now[SIDE_A] != MODE_DOWN && now() < limit) @(posedge clk);
                repeat ($urandom_range(3, 1)) begin
                  idx = order_write(1'b0, id);
                  if (idx >= 0 && mode_now[SIDE_A] == MODE_DOWN) submit(idx);
                end
              end
            join
          end
          hits += hit;
          feed_on = 1'b0;
        end
      join
      wait_quiet(100000);
    end
    $display("MEASURE %s %0d of %0d session ends met a posted burst in its data", test_name, hits, ORDER_ROUNDS);
    if (hits == 0) tl_error("no session end met a posted burst in its data, so the run checks nothing of the rule");
    finish_test(1'b0);
  endtask

  // ===========================================================================
  // Receive latency over chunk lengths and beat alignments
  // ===========================================================================
  // Reads of 1 to 8 data slots a completion and one-chunk writes of 1 to 8
  // data slots, each alone on an idle pair. The first pass carries four slots
  // a beat with the far response after 40 cycles, the second draws the far
  // response time from 1 to 30 cycles, and the others also repack every beat
  // to 1 to 4 slots. Every path from the last slot at rx_axis to the first
  // RVALID, BVALID, AWVALID or ARVALID is held to the bound.
  task automatic test_rxlat_shapes();
    shape_t      shapes[$];
    shape_t      shape;
    int          idx;
    int unsigned p;
    int unsigned beat;
    msg_log_t    cpls[$];
    longint      txn_end[$];
    longint      limit;
    int unsigned read_shapes[22][2] = '{'{4, 0}, '{4, 1}, '{4, 2}, '{4, 3}, '{4, 4}, '{4, 5}, '{4, 6}, '{4, 7},
                                        '{2, 0}, '{2, 1}, '{2, 4}, '{2, 5}, '{2, 6}, '{2, 7}, '{0, 5}, '{3, 6},
                                        '{5, 0}, '{5, 1}, '{5, 2}, '{5, 3}, '{6, 0}, '{6, 1}};
    start(400000);
    lat_rx_paths = 1'b1;

    foreach (read_shapes[i])
      shapes.push_back('{write: 1'b0, posted: 1'b0, sparse: 1'b0, w_first: 1'b0, size: read_shapes[i][0],
                         len: read_shapes[i][1], far_rvalid_pct: 100});
    for (int posted = 0; posted < 2; posted++) begin
      for (int len = 0; len < 8; len++)
        shapes.push_back('{write: 1'b1, posted: posted[0], sparse: 1'b0, w_first: 1'b1, size: 4, len: len,
                           far_rvalid_pct: 100});
    end
    foreach (lat_worst[i]) begin
      lat_worst[i]    = 0;
      lat_measured[i] = 0;
      lat_skipped[i]  = 0;
    end

    for (int pass = 0; pass < 4; pass++) begin
      mem_lat_min[SIDE_B] = pass == 0 ? 40 : 1;
      mem_lat_max[SIDE_B] = pass == 0 ? 40 : 30;
      for (int s = 0; s < SIDES; s++) stream_repack[s] = pass >= 2;

      foreach (shapes[s]) begin
        shape = shapes[s];

        // Idle pair, no message at either end for 48 cycles
        wait_quiet(20000);
        limit = now() + 2000;
        while ((now() - tx_last_msg_at[SIDE_A] < 48 || now() - tx_last_msg_at[SIDE_B] < 48) && now() < limit)
          @(posedge clk);

        lat_clear();
        msg_log_on          = 1'b1;
        mgr_w_first[SIDE_A] = shape.w_first;
        idx = make(SIDE_A, shape.write, REGION_MEM, BURST_INCR, shape.size, shape.len,
                   shape.write ? (shape.posted ? 4'b0011 : 4'b0010) : 4'b0010, 0, 1, 0, 1'b1);
        submit(idx);
        wait_done(idx, 5000);
        wait_quiet(5000);
        repeat (60) @(posedge clk);
        msg_log_on = 1'b0;

        // Request at B's rx_axis to its AWVALID or ARVALID
        txn_end.delete();
        foreach (rx_log[SIDE_B][i]) begin
          if (!is_request(rx_log[SIDE_B][i].hdr)) continue;
          if (!shape.write || rx_log[SIDE_B][i].hdr[41]) txn_end.push_back(rx_log[SIDE_B][i].stop);
        end
        p = shape.write ? 5 : 1;
        if (txn_end.size() != 1 || (shape.write ? far_aw.size() : far_ar.size()) != 1)
          tl_error($sformatf("%0d transactions received at B and %0d issued, pass %0d, %s", txn_end.size(),
                             shape.write ? far_aw.size() : far_ar.size(), pass, shape_text(shape)));
        else
          lat_judge(p, (shape.write ? far_aw[0] : far_ar[0]) - txn_end[0],
                    $sformatf("pass %0d, %s", pass, shape_text(shape)));

        // Completion at A's rx_axis to BVALID, or to its first RVALID where R
        // had returned every earlier beat
        p = shape.write ? 7 : 3;
        cpls.delete();
        foreach (rx_log[SIDE_A][i])
          if (rx_log[SIDE_A][i].hdr[7:4] inside {MSG_CPL_RD, MSG_CPL_WR}) cpls.push_back(rx_log[SIDE_A][i]);
        if ((!shape.write || !shape.posted) && cpls.size() == 0)
          tl_error($sformatf("no completion received at A, pass %0d, %s", pass, shape_text(shape)));
        if (shape.write && cpls.size() != 0) begin
          if (lat_b.size() == 0) tl_error($sformatf("no BVALID at A, pass %0d, %s", pass, shape_text(shape)));
          else lat_judge(p, lat_b[0] - cpls[cpls.size() - 1].stop, $sformatf("pass %0d, %s", pass, shape_text(shape)));
        end
        foreach (cpls[i]) begin
          if (shape.write) break;
          beat = cpls[i].hdr[35:32];
          if (beat >= lat_r.size()) begin
            tl_error($sformatf("completion %0d at A without its R beats, pass %0d, %s", i, pass, shape_text(shape)));
            break;
          end
          if (beat > 0 && lat_r[beat - 1] > cpls[i].stop) begin
            lat_skipped[p]++;
            continue;
          end
          lat_judge(p, lat_r[beat] - cpls[i].stop, $sformatf("pass %0d, %s, completion of %0d slots from beat %0d",
                                                             pass, shape_text(shape), cpls[i].hdr[3:0] + 1, beat));
        end
      end
    end

    for (int i = 1; i < PATHS; i += 2) begin
      $display("MEASURE rxlat_shapes_%s %0d cycles (limit %0d) over %0d paths, %0d behind earlier traffic",
               lat_names[i], lat_worst[i], LATENCY_LIMIT, lat_measured[i], lat_skipped[i]);
      if (lat_measured[i] == 0) tl_error($sformatf("no %s path measured", lat_names[i]));
    end
    mgr_w_first[SIDE_A] = 1'b0;
    for (int s = 0; s < SIDES; s++) stream_repack[s] = 1'b0;
    wait_quiet(20000);
    finish_test();
  endtask
