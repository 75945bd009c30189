// =============================================================================
// tb_tl_req.sv : Requester unit testbench
// =============================================================================

module tb_tl_req;
  import pyl_tl_pkg::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ===========================================================================
  // Settings
  // ===========================================================================
  string test_name;
  int    seed;
  int    n_writes;
  int    n_reads;
  int    p_ready_pct;
  int    np_ready_pct;
  int    r_ready_pct;
  int    b_ready_pct;
  int    w_gap_pct;
  int    cpl_delay_max;
  int    stamp_ahead;
  int    done_pct;
  int    sparse_pct;
  int    max_size;
  int    timeout_cycles;
  int    withhold_count;
  int    bogus_count;
  int    session_drops;
  int    reset_at;
  int    long_reads;
  int    latency_mode;
  int    stream_writes;
  int    cut_mode;
  int    cut_write;
  int    cut_len;
  int    cut_txn;
  int    cut_hold;
  int    cut_late_cpl;
  int    cut_take_down;
  int    reorder;
  int    lose_count;
  int    chunk_gap;
  int    one_chunk;
  int    cpl_pct;
  int    no_posted;
  int    meet_beats;
  int    meet_wr_at;
  int    meet_r_stall;
  int    meet_rounds;
  int    rserve_mode;
  int    order_check;
  int    chunk_max;
  int    errors;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("writes=%d", n_writes)) n_writes = 300;
    if (!$value$plusargs("reads=%d", n_reads)) n_reads = 300;
    if (!$value$plusargs("p_ready=%d", p_ready_pct)) p_ready_pct = 70;
    if (!$value$plusargs("np_ready=%d", np_ready_pct)) np_ready_pct = 70;
    if (!$value$plusargs("r_ready=%d", r_ready_pct)) r_ready_pct = 80;
    if (!$value$plusargs("b_ready=%d", b_ready_pct)) b_ready_pct = 80;
    if (!$value$plusargs("w_gap=%d", w_gap_pct)) w_gap_pct = 10;
    if (!$value$plusargs("cpl_delay=%d", cpl_delay_max)) cpl_delay_max = 60;
    if (!$value$plusargs("stamp_ahead=%d", stamp_ahead)) stamp_ahead = 0;
    if (!$value$plusargs("done_pct=%d", done_pct)) done_pct = 50;
    if (!$value$plusargs("sparse=%d", sparse_pct)) sparse_pct = 20;
    if (!$value$plusargs("max_size=%d", max_size)) max_size = 6;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 0;
    if (!$value$plusargs("withhold=%d", withhold_count)) withhold_count = 0;
    if (!$value$plusargs("bogus=%d", bogus_count)) bogus_count = 0;
    if (!$value$plusargs("drops=%d", session_drops)) session_drops = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("long_reads=%d", long_reads)) long_reads = 0;
    if (!$value$plusargs("latency=%d", latency_mode)) latency_mode = 0;
    if (!$value$plusargs("stream=%d", stream_writes)) stream_writes = 0;
    if (!$value$plusargs("cut=%d", cut_mode)) cut_mode = 0;
    if (!$value$plusargs("cut_write=%d", cut_write)) cut_write = 0;
    if (!$value$plusargs("cut_len=%d", cut_len)) cut_len = 255;
    if (!$value$plusargs("cut_txn=%d", cut_txn)) cut_txn = 0;
    if (!$value$plusargs("cut_hold=%d", cut_hold)) cut_hold = 0;
    if (!$value$plusargs("cut_late_cpl=%d", cut_late_cpl)) cut_late_cpl = 0;
    if (!$value$plusargs("cut_take_down=%d", cut_take_down)) cut_take_down = 0;
    if (!$value$plusargs("reorder=%d", reorder)) reorder = 0;
    if (!$value$plusargs("lose=%d", lose_count)) lose_count = 0;
    if (!$value$plusargs("chunk_gap=%d", chunk_gap)) chunk_gap = 0;
    if (!$value$plusargs("one_chunk=%d", one_chunk)) one_chunk = 0;
    if (!$value$plusargs("cpl_pct=%d", cpl_pct)) cpl_pct = 70;
    if (!$value$plusargs("no_posted=%d", no_posted)) no_posted = 0;
    if (!$value$plusargs("meet_beats=%d", meet_beats)) meet_beats = 0;
    if (!$value$plusargs("meet_wr_at=%d", meet_wr_at)) meet_wr_at = 0;
    if (!$value$plusargs("meet_r_stall=%d", meet_r_stall)) meet_r_stall = 0;
    if (!$value$plusargs("meet_rounds=%d", meet_rounds)) meet_rounds = 4;
    if (!$value$plusargs("rserve=%d", rserve_mode)) rserve_mode = 0;
    if (!$value$plusargs("order_check=%d", order_check)) order_check = 0;
    if (!$value$plusargs("chunk_max=%d", chunk_max)) chunk_max = 0;
    void'($urandom(seed));
    errors = 0;
  end

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, what);
    if (errors > 20) $finish;
  endtask

  // ===========================================================================
  // Unit under test, on its own gated clock
  // ===========================================================================
  logic                        aw_valid;
  logic                        aw_ready;
  axi_ax_t                     aw;
  logic                        w_valid;
  logic                        w_ready;
  axi_w_t                      w;
  logic                        b_valid;
  logic                        b_ready;
  axi_b_t                      b;
  logic                        ar_valid;
  logic                        ar_ready;
  axi_ax_t                     ar;
  logic                        r_valid;
  logic                        r_ready;
  axi_r_t                      r;
  logic                        p_valid;
  logic                        p_ready;
  msg_beat_t                   p_beat;
  logic                        np_valid;
  logic                        np_ready;
  msg_beat_t                   np_beat;
  logic                        rd_cpl_valid;
  logic                        rd_cpl_ready;
  msg_beat_t                   rd_cpl_beat;
  logic                        wr_cpl_valid;
  logic                        wr_cpl_ready;
  msg_beat_t                   wr_cpl_beat;
  logic        [  STAMP_W-1:0] p_done;
  logic                        session_up;
  logic                        session_end;
  logic        [TIMEOUT_W-1:0] cpl_timeout;
  logic        [          7:0] tags_used;
  req_events_t                 events;
  logic                        busy;
  logic                        unit_clk;

  pyl_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (busy | aw_valid | w_valid | ar_valid | rd_cpl_valid | wr_cpl_valid | session_end
                 | ~rst_n),
      .test_en_i(1'b0),
      .gclk_o   (unit_clk)
  );

  pyl_tl_req u_dut (
      .clk_i        (unit_clk),
      .rst_ni       (rst_n),
      .aw_valid_i   (aw_valid),
      .aw_ready_o   (aw_ready),
      .aw_i         (aw),
      .w_valid_i    (w_valid),
      .w_ready_o    (w_ready),
      .w_i          (w),
      .b_valid_o    (b_valid),
      .b_ready_i    (b_ready),
      .b_o          (b),
      .ar_valid_i   (ar_valid),
      .ar_ready_o   (ar_ready),
      .ar_i         (ar),
      .r_valid_o    (r_valid),
      .r_ready_i    (r_ready),
      .r_o          (r),
      .p_valid_o    (p_valid),
      .p_ready_i    (p_ready),
      .p_beat_o     (p_beat),
      .np_valid_o   (np_valid),
      .np_ready_i   (np_ready),
      .np_beat_o    (np_beat),
      .rd_cpl_valid_i(rd_cpl_valid),
      .rd_cpl_ready_o(rd_cpl_ready),
      .rd_cpl_beat_i (rd_cpl_beat),
      .wr_cpl_valid_i(wr_cpl_valid),
      .wr_cpl_ready_o(wr_cpl_ready),
      .wr_cpl_beat_i (wr_cpl_beat),
      .p_done_i     (p_done),
      .session_up_i (session_up),
      .session_end_i(session_end),
      .cpl_timeout_i(cpl_timeout),
      .tags_used_o  (tags_used),
      .events_o     (events),
      .busy_o       (busy)
  );

  // ===========================================================================
  // Reference model: bursts, beat addresses, messages
  // ===========================================================================
  typedef logic [127:0] slot_v;

  typedef struct {
    bit           is_write;
    int           id;
    longint       addr;
    int           len;
    int           size;
    int           burst;
    int           cache;
    int           prot;
    int           qos;
    bit           relaxed;
    bit           posted;
    bit           local_ans;
    bit           lenient;
    bit           slow;
    bit           open_at_end;
    bit           last_chunk_in;
    int           first_txn;
    int           ntxn;
    int           beats_out;
    int           bresp;
    bit           done;
    logic [511:0] data[$];
    logic [63:0]  strb[$];
  } burst_s;

  typedef struct {
    int     burst;
    longint addr;
    int     axlen;
    int     tag;
    bit     sent;
    bit     answered;
    int     resp[16];
    int     stamp[16];
    bit     beat_sent[16];
    bit     withheld;
    bit     lose;
    int     force_resp;
    longint sent_at;
  } txn_s;

  typedef struct {
    slot_v slots[$];
    int    txn;
    bit    first;
    bit    last;
  } msg_s;

  burst_s bursts          [$];
  txn_s   txns            [$];
  msg_s   exp_p           [$];
  msg_s   exp_npw         [$];
  int     exp_rd          [$];
  int     np_open         [int];
  int     rd_order        [int] [$];
  int     wr_order        [int] [$];
  int     aw_todo         [$];
  int     w_todo          [$];
  int     ar_todo         [$];
  int     answered_bursts;
  int     unexpected_sent;
  int     unexpected_seen;
  int     timeouts_seen;
  int     slverr_seen;
  int     decerr_seen;
  int     slverr_cycles;
  int     decerr_cycles;

  function automatic byte mem_byte(longint a);
    return byte'((a * 131) ^ (a >> 7) ^ 8'h5a);
  endfunction

  function automatic longint beat_addr(longint addr, int size, int len, int burst, int n);
    longint bytes = longint'(1) << size;
    longint aligned = addr & ~(bytes - 1);
    longint wsize;
    longint lower;
    if (burst == 0) return addr;
    if (burst == 1) return (n == 0) ? addr : aligned + n * bytes;
    wsize = (len + 1) * bytes;
    lower = addr & ~(wsize - 1);
    return lower + ((addr - lower + n * bytes) % wsize);
  endfunction

  function automatic int slots_per_beat(int size);
    return (size > 4) ? (1 << (size - 4)) : 1;
  endfunction

  function automatic int beats_per_chunk(int size);
    return 8 / slots_per_beat(size);
  endfunction

  function automatic slot_v make_header(int len, int mtype, int tag, int id, int beat, int nbeats,
                                        bit last, bit strb, bit relaxed, int qos);
    slot_v h = '0;
    h[3:0]   = 4'(len);
    h[7:4]   = 4'(mtype);
    h[15:8]  = 8'(tag);
    h[31:16] = 16'(id);
    h[35:32] = 4'(beat);
    h[40:36] = 5'(nbeats);
    h[41]    = last;
    h[42]    = strb;
    h[43]    = relaxed;
    h[47:44] = 4'(qos);
    return h;
  endfunction

  function automatic slot_v add_request(slot_v h, int axlen, int size, int burst, int cache,
                                        int prot, longint addr);
    h[51:48]  = 4'(axlen);
    h[54:52]  = 3'(size);
    h[56:55]  = 2'(burst);
    h[60:57]  = 4'(cache);
    h[63:61]  = 3'(prot);
    h[127:64] = 64'(addr);
    return h;
  endfunction

  // Split a burst into transactions, section 3.1
  task automatic split_burst(int bi);
    int beats = bursts[bi].len + 1;
    longint bytes = longint'(1) << bursts[bi].size;
    longint aligned = bursts[bi].addr & ~(bytes - 1);
    int k = 0;
    bursts[bi].first_txn = txns.size();
    while (beats > 0) begin
      txn_s t;
      t.burst = bi;
      t.addr = (k == 0) ? bursts[bi].addr : aligned + 16 * k * bytes;
      t.axlen = ((beats > 16) ? 16 : beats) - 1;
      t.tag = -1;
      t.sent = 0;
      t.answered = 0;
      t.withheld = 0;
      t.lose = 0;
      t.force_resp = -1;
      for (int n = 0; n < 16; n++) begin
        t.resp[n] = 0;
        t.stamp[n] = 0;
        t.beat_sent[n] = 0;
      end
      txns.push_back(t);
      beats -= 16;
      k++;
    end
    bursts[bi].ntxn = k;
  endtask

  // Expected write messages of one burst, section 3.2 and 4.3
  task automatic expect_write(int bi);
    burst_s bu = bursts[bi];
    int spb = slots_per_beat(bu.size);
    int bpc = beats_per_chunk(bu.size);
    for (int k = 0; k < bu.ntxn; k++) begin
      automatic int ti = bu.first_txn + k;
      automatic int nb = txns[ti].axlen + 1;
      for (int c0 = 0; c0 < nb; c0 += bpc) begin
        msg_s m;
        slot_v data[$];
        automatic logic [127:0] mask = '0;
        automatic bit full = 1;
        automatic int cnt = (nb - c0 > bpc) ? bpc : nb - c0;
        int mtype;
        slot_v h;
        for (int j = 0; j < cnt; j++) begin
          automatic int n = c0 + j;
          automatic int g = 16 * k + n;
          automatic longint ba = beat_addr(txns[ti].addr, bu.size, txns[ti].axlen, bu.burst, n);
          automatic int lane = int'(ba & 63) & ~((1 << bu.size) - 1);
          automatic int cbytes = 1 << bu.size;
          for (int s = 0; s < spb; s++) begin
            automatic slot_v sl = '0;
            for (int by = 0; by < 16; by++) begin
              automatic int off = s * 16 + by;
              if (off < cbytes) begin
                sl[by*8+:8] = bu.data[g][(lane+off)*8+:8];
                mask[(j*spb+s)*16+by] = bu.strb[g][lane+off];
                if (!bu.strb[g][lane+off]) full = 0;
              end
            end
            data.push_back(sl);
          end
        end
        if (bu.posted) mtype = (c0 == 0) ? 4'h0 : 4'h1;
        else mtype = (c0 == 0) ? 4'h4 : 4'h5;
        h = make_header(
            data.size() + (full ? 0 : 1),
            mtype,
            0,
            bu.id,
            c0,
            cnt,
            c0 + cnt == nb,
            !full,
            bu.relaxed,
            bu.qos
        );
        if (c0 == 0)
          h = add_request(h, txns[ti].axlen, bu.size, bu.burst, bu.cache, bu.prot, txns[ti].addr);
        m.slots.push_back(h);
        if (!full) m.slots.push_back(mask);
        foreach (data[i]) m.slots.push_back(data[i]);
        m.txn   = ti;
        m.first = c0 == 0;
        m.last  = c0 + cnt == nb;
        if (bu.posted) exp_p.push_back(m);
        else exp_npw.push_back(m);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus generation
  // ===========================================================================
  int next_id_pool;

  task automatic make_burst(bit is_write, bit long_read);
    burst_s bu;
    int bytes;
    int span;
    longint page;
    bu.is_write = is_write;
    bu.id = $urandom % 12;
    bu.size = $urandom % (max_size + 1);
    bu.burst = ($urandom % 4 == 0) ? 0 : (($urandom % 4 == 0) ? 2 : 1);
    if (long_read) begin
      bu.burst = 1;
      bu.len   = 255;
      bu.size  = (bu.size > 4) ? 4 : bu.size;
    end else if (bu.burst == 2) begin
      bu.len = (2 << ($urandom % 4)) - 1;
    end else if (bu.burst == 0) begin
      bu.len = $urandom % 16;
    end else begin
      case ($urandom % 4)
        0: bu.len = $urandom % 256;
        1: bu.len = $urandom % 2;
        default: bu.len = $urandom % 20;
      endcase
    end
    // One transaction per burst, and for reads one completion chunk
    if (one_chunk != 0) begin
      bu.len = is_write ? bu.len % 16 : bu.len % beats_per_chunk(bu.size);
    end
    bytes = 1 << bu.size;
    span  = (bu.burst == 0) ? bytes : (bu.len + 1) * bytes;
    while (span > 4096) begin
      bu.size--;
      bytes = 1 << bu.size;
      span  = (bu.len + 1) * bytes;
    end
    page = longint'($urandom % 4096) << 12;
    if (bu.burst == 2) begin
      bu.addr = page + (($urandom % (4096 / span)) * span) + ($urandom % (span / bytes)) * bytes;
    end else begin
      bu.addr = page + (($urandom % (4096 - span + 1)) & ~(bytes - 1));
      if (bu.burst == 1) bu.addr += $urandom % bytes;
    end
    bu.cache = $urandom % 16;
    if (no_posted != 0) bu.cache[0] = 1'b0;
    bu.prot = $urandom % 8;
    bu.qos = $urandom % 16;
    bu.relaxed = chance(20);
    bu.posted = 0;
    bu.local_ans = 0;
    bu.lenient = 0;
    bu.slow = 0;
    bu.open_at_end = 0;
    bu.last_chunk_in = 0;
    bu.beats_out = 0;
    bu.done = 0;
    bu.ntxn = 0;
    bu.first_txn = 0;
    if (is_write) begin
      automatic bit sparse = chance(sparse_pct);
      for (int n = 0; n <= bu.len; n++) begin
        logic [511:0] d;
        automatic logic [63:0] s = '0;
        automatic longint ba = beat_addr(bu.addr, bu.size, bu.len, bu.burst, n);
        automatic int lane = int'(ba & 63) & ~(bytes - 1);
        for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
        for (int i = 0; i < bytes; i++) begin
          // The first beat of an unaligned INCR burst has no strobe below its address
          automatic bit below = (n == 0) && (bu.burst == 1) && (lane + i < int'(bu.addr & 63));
          s[lane+i] = !below && (!sparse || chance(70));
        end
        bu.data.push_back(d);
        bu.strb.push_back(s);
      end
    end
    bursts.push_back(bu);
    split_burst(bursts.size() - 1);
    if (is_write) begin
      aw_todo.push_back(bursts.size() - 1);
      w_todo.push_back(bursts.size() - 1);
    end else begin
      ar_todo.push_back(bursts.size() - 1);
    end
  endtask

  // ===========================================================================
  // AXI4 manager drivers
  // ===========================================================================
  int     w_beat;
  bit     releasing;
  longint aw_taken_at;
  longint ar_taken_at;
  longint w_taken_at;

  always @(posedge clk) begin
    if (!rst_n && !releasing) begin
      aw_valid <= 1'b0;
      w_valid  <= 1'b0;
      ar_valid <= 1'b0;
      w_beat = 0;
    end else begin
      // Address and data handshakes
      if (aw_valid && aw_ready && rst_n) begin
        automatic int bi = aw_todo.pop_front();
        automatic bit np_busy = np_open.exists(bursts[bi].id) && np_open[bursts[bi].id] > 0;
        aw_taken_at = longint'(cycle);
        bursts[bi].local_ans = !session_up;
        bursts[bi].posted = session_up && bursts[bi].cache[0] && !np_busy;
        if (!bursts[bi].posted) begin
          if (!np_open.exists(bursts[bi].id)) np_open[bursts[bi].id] = 0;
          np_open[bursts[bi].id]++;
        end
        if (!bursts[bi].local_ans) expect_write(bi);
        wr_order[bursts[bi].id].push_back(bi);
      end
      if (w_valid && w_ready && rst_n) begin
        w_taken_at = longint'(cycle);
        w_beat++;
        if (w_beat > bursts[w_todo[0]].len) begin
          void'(w_todo.pop_front());
          w_beat = 0;
        end
      end
      if (ar_valid && ar_ready && rst_n) begin
        automatic int bi = ar_todo.pop_front();
        ar_taken_at = longint'(cycle);
        bursts[bi].local_ans = !session_up;
        rd_order[bursts[bi].id].push_back(bi);
        if (!bursts[bi].local_ans) begin
          for (int k = 0; k < bursts[bi].ntxn; k++) exp_rd.push_back(bursts[bi].first_txn + k);
        end
      end

      // Next values
      if (!aw_valid || aw_ready) begin
        aw_valid <= 1'b0;
        if (aw_todo.size() > 0 && !(aw_valid && aw_ready && aw_todo.size() == 0) && (chance(
                60
            ) || latency_mode != 0)) begin
          automatic burst_s bu = bursts[aw_todo[0]];
          aw_valid <= 1'b1;
          aw <= '{
              id: 16'(bu.id),
              addr: 64'(bu.addr),
              len: 8'(bu.len),
              size: 3'(bu.size),
              burst: 2'(bu.burst),
              lock: 1'b0,
              cache: 4'(bu.cache),
              prot: 3'(bu.prot),
              qos: 4'(bu.qos),
              relaxed: bu.relaxed
          };
        end
      end
      if (!w_valid || w_ready) begin
        w_valid <= 1'b0;
        if (w_todo.size() > 0 && (!chance(w_gap_pct) || latency_mode != 0)) begin
          automatic burst_s bu = bursts[w_todo[0]];
          w_valid <= 1'b1;
          w <= '{data: bu.data[w_beat], strb: bu.strb[w_beat], last: w_beat == bu.len};
        end
      end
      if (!ar_valid || ar_ready) begin
        ar_valid <= 1'b0;
        if (ar_todo.size() > 0 && (chance(60) || latency_mode != 0)) begin
          automatic burst_s bu = bursts[ar_todo[0]];
          ar_valid <= 1'b1;
          ar <= '{
              id: 16'(bu.id),
              addr: 64'(bu.addr),
              len: 8'(bu.len),
              size: 3'(bu.size),
              burst: 2'(bu.burst),
              lock: 1'b0,
              cache: 4'(bu.cache),
              prot: 3'(bu.prot),
              qos: 4'(bu.qos),
              relaxed: bu.relaxed
          };
        end
      end
    end
  end

  // ===========================================================================
  // Transmitter side: message checks
  // ===========================================================================
  slot_v p_acc[$];
  slot_v np_acc[$];
  int    np_wr_txn;
  bit    tag_busy[64];

  function automatic string hex(slot_v s);
    return $sformatf("%032h", s);
  endfunction

  task automatic check_msg(string port, slot_v got[$], msg_s m, bit mask_tag);
    if (got.size() != m.slots.size()) begin
      fail($sformatf(
           "%s message of %0d slots, expected %0d (header %s, expected %s)",
           port,
           got.size(),
           m.slots.size(),
           hex(
               got[0]
           ),
           hex(
               m.slots[0]
           )
           ));
      return;
    end
    foreach (got[i]) begin
      automatic slot_v g = got[i];
      automatic slot_v e = m.slots[i];
      if (i == 0 && mask_tag) begin
        g[15:8] = '0;
      end
      if (g !== e) fail($sformatf("%s slot %0d is %s, expected %s", port, i, hex(g), hex(e)));
    end
  endtask

  function automatic slot_v read_header(int ti);
    slot_v  e;
    burst_s bu = bursts[txns[ti].burst];
    e = make_header(0, 4'h6, 0, bu.id, 0, 0, 0, 0, bu.relaxed, bu.qos);
    return add_request(e, txns[ti].axlen, bu.size, bu.burst, bu.cache, bu.prot, txns[ti].addr);
  endfunction

  function automatic bit same_msg(slot_v got[$], msg_s m);
    if (got.size() != m.slots.size()) return 0;
    foreach (got[i]) begin
      automatic slot_v g = got[i];
      if (i == 0) g[15:8] = '0;
      if (g !== m.slots[i]) return 0;
    end
    return 1;
  endfunction

  // After a session end the bench does not know which requests were cut, so it
  // skips expected requests up to the one that arrived
  task automatic resync(slot_v got[$]);
    slot_v g = got[0];
    g[15:8] = '0;
    if (got[0][7:4] == 4'h6) begin
      automatic int at = -1;
      foreach (exp_rd[i]) if (at < 0 && read_header(exp_rd[i]) === g) at = i;
      for (int i = 0; i < at; i++) void'(exp_rd.pop_front());
    end else begin
      automatic int at = -1;
      foreach (exp_npw[i]) if (at < 0 && same_msg(got, exp_npw[i])) at = i;
      for (int i = 0; i < at; i++) void'(exp_npw.pop_front());
    end
  endtask

  // Slot count of one beat, section 14.1
  task automatic check_count(string port, msg_beat_t mb);
    if (mb.count > 3'd4) fail($sformatf("%s beat of %0d slots", port, mb.count));
    if (!mb.sop && mb.count == '0) fail($sformatf("%s beat without sop carries no slot", port));
  endtask

  task automatic take_np_message(slot_v got[$]);
    int mtype = got[0][7:4];
    int tag = got[0][15:8];
    if (drops_done > 0) resync(got);
    if (mtype == 4'h6) begin
      int ti;
      slot_v e;
      if (exp_rd.size() == 0) begin
        fail("unexpected read request");
        return;
      end
      ti = exp_rd.pop_front();
      e  = read_header(ti);
      begin
        msg_s m;
        m.slots.push_back(e);
        check_msg("NP_RD", got, m, 1);
      end
      if (tag >= 64) fail("tag out of range");
      else if (tag_busy[tag]) fail($sformatf("tag %0d reused while outstanding", tag));
      else begin
        tag_busy[tag] = 1;
        txns[ti].tag  = tag;
        txns[ti].sent = 1;
        far_add(ti, 0);
      end
    end else begin
      msg_s m;
      if (exp_npw.size() == 0) begin
        fail("unexpected NP write message");
        return;
      end
      m = exp_npw.pop_front();
      check_msg("NP_WR", got, m, 1);
      if (m.first) begin
        if (np_wr_txn >= 0) fail("NP write message of another transaction between chunks");
        if (tag >= 64 || tag_busy[tag]) fail($sformatf("bad write tag %0d", tag));
        else begin
          tag_busy[tag]   = 1;
          txns[m.txn].tag = tag;
        end
        np_wr_txn = m.txn;
      end else if (tag != txns[m.txn].tag) begin
        fail("NP_DATA tag differs from its request");
      end
      if (m.last) begin
        txns[m.txn].sent = 1;
        np_wr_txn = -1;
        far_add(m.txn, 1);
      end
    end
  endtask

  bit     np_free_down;
  bit     np_offered_at_end;
  bit     np_void;
  int     np_ends;
  int     void_tag;
  longint np_first_at;
  longint np_eop_at;
  longint p_first_at;
  int     drops_done;
  int     p_slots;
  int     p_msgs;
  int     p_stop;
  int     np_msgs;
  int     np_stop;
  longint p_last_at;
  int     np_epoch;
  longint watch_lo;
  longint watch_hi;
  int     watch_before;
  int     watch_after;
  int     watch_id;
  int     watch_txns;
  int     watch_late;
  int     watch_stop;
  bit     watch_msg;
  bit     watch_final;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_acc.delete();
      np_acc.delete();
      np_wr_txn = -1;
      np_free_down = 0;
      np_offered_at_end = 0;
    end else begin
      if (np_valid && np_beat.sop && np_acc.size() == 0 && np_free_down) begin
        fail("NP request loaded while the session is down");
      end
      if (session_end) begin
        np_ends++;
        np_offered_at_end = np_valid && np_beat.sop && !np_ready;
      end
      np_free_down = !session_up && (!np_valid || (np_ready && np_beat.eop));
      if (np_valid && np_first_at < 0) np_first_at = longint'(cycle);
      if (np_valid && np_ready && np_beat.eop && np_eop_at < 0) np_eop_at = longint'(cycle);
      if (p_valid && p_first_at < 0) p_first_at = longint'(cycle);
      if (p_valid && p_ready) begin
        p_slots += int'(p_beat.count) + int'(p_beat.sop);
        p_last_at = longint'(cycle);
      end
      if (p_valid && p_ready) begin
        if (p_beat.sop != (p_acc.size() == 0)) fail("P sop out of place");
        check_count("P", p_beat);
        if (p_beat.sop) p_acc.push_back(p_beat.hdr);
        for (int s = 0; s < int'(p_beat.count); s++) p_acc.push_back(p_beat.slots[s]);
        if (p_beat.eop) begin
          msg_s m;
          // The port stops after the message the test names
          p_msgs++;
          if (p_msgs == p_stop) p_ready_pct = 0;
          if (exp_p.size() == 0) fail("unexpected P message");
          else begin
            m = exp_p.pop_front();
            check_msg("P", p_acc, m, 0);
            if (m.last && txns[m.txn].burst >= 0) begin
              automatic int bi = txns[m.txn].burst;
              if (m.txn == bursts[bi].first_txn + bursts[bi].ntxn - 1) bursts[bi].last_chunk_in = 1;
            end
          end
          p_acc.delete();
        end
      end
      if (np_valid && np_ready) begin
        if (np_beat.sop != (np_acc.size() == 0)) fail("NP sop out of place");
        // The transmitter drops the NP messages it took by the session end,
        // the one offered to it at the end, and any it takes while down
        if (np_beat.sop) begin
          np_epoch = np_ends;
          np_void = np_offered_at_end || !session_up;
          np_offered_at_end = 0;
          if (np_void) void_tag = int'(np_beat.hdr[15:8]);
        end
        if (np_beat.sop) begin
          watch_msg   = int'(np_beat.hdr[31:16]) == watch_id;
          watch_final = np_beat.hdr[7:4] == 4'h6 || np_beat.hdr[41];
          if (watch_msg && drops_done > 0) watch_late++;
        end
        // Transactions of the watched burst whose last message has left; the
        // port stops right after the one the test cuts at
        if (np_beat.eop && watch_msg && watch_final && drops_done == 0) begin
          watch_txns++;
          if (watch_txns == watch_stop) np_ready_pct = 0;
        end
        if (np_beat.sop && np_beat.hdr[7:4] == 4'h6 && longint'(np_beat.hdr[127:64]) >= watch_lo
            && longint'(np_beat.hdr[127:64]) < watch_hi) begin
          if (drops_done == 0) watch_before++;
          else watch_after++;
        end
        check_count("NP", np_beat);
        if (np_beat.sop) np_acc.push_back(np_beat.hdr);
        for (int s = 0; s < int'(np_beat.count); s++) np_acc.push_back(np_beat.slots[s]);
        if (np_beat.eop) begin
          np_msgs++;
          if (np_msgs == np_stop) np_ready_pct = 0;
          if (np_wr_txn >= 0 && np_acc[0][7:4] == 4'h6) fail("read between chunks of a write");
          if (np_epoch == np_ends && !np_void) take_np_message(np_acc);
          np_acc.delete();
        end
      end
      p_ready  <= chance(p_ready_pct);
      np_ready <= chance(np_ready_pct);
    end
  end

  // ===========================================================================
  // Far side: completions
  // ===========================================================================
  typedef struct {
    int     txn;
    bit     is_write;
    bit     lost;
    longint ready_at;
  } far_s;

  far_s  far_q[$];
  // A completion taken from the far side, with the cycle of its last beat
  typedef struct {
    int     txn;
    int     first;
    bit     timed;
    longint at;
  } cpl_log_s;

  // Read completions go out on one stream and write completions on the other
  slot_v    rd_msg[$];
  int       rd_pos;
  longint   rd_eop_at;
  longint   rd_eops[$];
  bit       rd_abort;
  cpl_log_s rd_meta;
  cpl_log_s rd_log[$];
  cpl_log_s wr_meta;
  cpl_log_s wr_log[$];
  int     rd_stamp;
  slot_v  wr_msg[$];
  longint wr_eop_at;
  longint wr_eops[$];
  int     wr_stamp;
  int    withheld_left;
  int    last_stamp;
  int    bogus_left;
  int    lose_left;
  int    lost_sent;
  int    far_pick[$];
  bit    hold_cpl;
  msg_s  inject_q[$];

  task automatic far_add(int ti, bit is_write);
    far_s f;
    f.txn = ti;
    f.is_write = is_write;
    txns[ti].sent_at = longint'(cycle);
    f.ready_at = cycle + 4 + $urandom % (cpl_delay_max + 1);
    f.lost = 0;
    if (withheld_left > 0) begin
      withheld_left--;
      txns[ti].withheld = 1;
      f.ready_at = cycle + 4 * timeout_cycles + 200;
    end
    // A lost completion blocks nothing behind it. It is sent once its tag
    // has been retired, only so that the tag is released.
    if (lose_left > 0) begin
      if (chance(5)) begin
        lose_left--;
        txns[ti].lose = 1;
      end
    end
    if (txns[ti].lose) begin
      lost_sent++;
      txns[ti].withheld = 1;
      f.lost = 1;
      f.ready_at = cycle + 4 * timeout_cycles + 200;
    end
    far_q.push_back(f);
  endtask

  function automatic int pick_resp();
    int x = $urandom % 100;
    return (x < 85) ? 0 : ((x < 93) ? 2 : 3);
  endfunction

  // Build the next chunk of the chosen transaction, section 4.3
  task automatic build_completion(int fi);
    int ti = far_q[fi].txn;
    burst_s bu = bursts[txns[ti].burst];
    int tag = txns[ti].tag;
    int stamp = next_stamp();
    bit late = txns[ti].withheld;
    slot_v h;
    // Near the timeout the outcome is either, so the bench accepts both
    if (timeout_cycles > 0 && longint'(cycle) - txns[ti].sent_at > longint'(timeout_cycles) - 40) begin
      bursts[txns[ti].burst].lenient = 1;
      bursts[txns[ti].burst].slow = 1;
    end
    if (timeout_cycles > 0 && longint'(cycle) - txns[ti].sent_at > longint'(timeout_cycles) * 2 + 40) begin
      late = 1;
    end
    if (far_q[fi].is_write) begin
      automatic int resp = (txns[ti].force_resp >= 0) ? txns[ti].force_resp : pick_resp();
      h = make_header(0, 4'h8, tag, bu.id, 0, 0, 1, 0, bu.relaxed, bu.qos);
      h[65:64] = 2'(resp);
      wr_msg.delete();
      wr_msg.push_back(h);
      wr_stamp = stamp;
      wr_meta  = '{txn: ti, first: 0, timed: !late, at: 0};
      if (!late) begin
        txns[ti].resp[0] = resp;
        txns[ti].stamp[0] = stamp;
        txns[ti].beat_sent[0] = 1;
      end
      far_q.delete(fi);
      tag_busy[tag] = 0;
    end else begin
      automatic int spb = slots_per_beat(bu.size);
      automatic int bpc = beats_per_chunk(bu.size);
      automatic int first = 0;
      int left;
      int cnt;
      rd_msg.delete();
      while (first < 16 && txns[ti].beat_sent[first]) first++;
      if (late) first = txns[ti].resp[15];
      left = txns[ti].axlen + 1 - first;
      cnt  = 1 + $urandom % ((left < bpc) ? left : bpc);
      if (chance(50) || chunk_gap > 0) cnt = (left < bpc) ? left : bpc;
      if (chunk_max > 0 && cnt > chunk_max) cnt = chunk_max;
      h = make_header(
          cnt * spb,
          4'h9,
          tag,
          bu.id,
          first,
          cnt,
          first + cnt == txns[ti].axlen + 1,
          0,
          bu.relaxed,
          bu.qos
      );
      for (int j = 0; j < cnt; j++) begin
        automatic int n = first + j;
        automatic int resp = (txns[ti].force_resp >= 0) ? txns[ti].force_resp : pick_resp();
        automatic longint ba = beat_addr(txns[ti].addr, bu.size, txns[ti].axlen, bu.burst, n);
        automatic longint base = ba & ~((longint'(1) << bu.size) - 1);
        h[64+2*j+:2] = 2'(resp);
        for (int s = 0; s < spb; s++) begin
          automatic slot_v sl = '0;
          for (int by = 0; by < 16 && s * 16 + by < (1 << bu.size); by++) begin
            sl[by*8+:8] = mem_byte(base + s * 16 + by);
          end
          rd_msg.push_back(sl);
        end
        if (!late) begin
          txns[ti].resp[n] = resp;
          txns[ti].stamp[n] = stamp;
          txns[ti].beat_sent[n] = 1;
        end
      end
      rd_msg.push_front(h);
      rd_stamp = stamp;
      rd_abort = 0;
      rd_meta  = '{txn: ti, first: first, timed: !late, at: 0};
      if (late) txns[ti].resp[15] = first + cnt;
      if (first + cnt == txns[ti].axlen + 1) begin
        far_q.delete(fi);
        tag_busy[tag] = 0;
      end else begin
        far_q[fi].ready_at = cycle + ((chunk_gap > 0) ? chunk_gap : $urandom % 8);
      end
    end
  endtask

  // The receiver stamps in arrival order, so stamps never go back
  function automatic int next_stamp();
    int fresh = (int'(p_done) + ($urandom % (stamp_ahead + 1))) & 16'hffff;
    logic [15:0] diff = 16'(fresh - last_stamp);
    if (diff[15]) fresh = last_stamp;
    last_stamp = fresh;
    return fresh;
  endfunction

  // Completion for a tag that is neither outstanding nor retired
  task automatic build_bogus();
    int tag = 0;
    for (int t = 0; t < 64; t++) begin
      if (!tag_busy[t] && tags_idle(t)) tag = t;
    end
    rd_msg.delete();
    rd_msg.push_back(make_header(1, 4'h9, tag, 7, 0, 1, 1, 0, 0, 0));
    rd_msg.push_back('0);
    rd_stamp = int'(p_done);
    rd_abort = 0;
    rd_meta  = '{txn: -1, first: 0, timed: 0, at: 0};
    unexpected_sent++;
  endtask

  function automatic bit tags_idle(int t);
    foreach (txns[i]) if (txns[i].tag == t && txns[i].sent && !txns[i].answered) return 0;
    return 1;
  endfunction

  // Far transactions whose completion may go next on the stream of their
  // direction. Writes share one AWID at the far port, and reads keep theirs,
  // unless the test reorders completions.
  function automatic void far_eligible(bit is_write, ref int eligible[$]);
    eligible.delete();
    foreach (far_q[i]) begin
      automatic bit oldest = 1;
      if (far_q[i].is_write != is_write) continue;
      for (int j = 0; j < i; j++) begin
        if (reorder != 0 || far_q[j].lost || far_q[i].lost) continue;
        if (far_q[j].is_write && far_q[i].is_write) oldest = 0;
        if (!far_q[j].is_write && !far_q[i].is_write
            && bursts[txns[far_q[j].txn].burst].id == bursts[txns[far_q[i].txn].burst].id)
          oldest = 0;
      end
      if (oldest && far_q[i].ready_at <= longint'(cycle)) eligible.push_back(i);
    end
    // A directed order names the transaction to complete next
    if (far_pick.size() > 0) begin
      eligible.delete();
      foreach (far_q[i]) begin
        if (far_q[i].txn == far_pick[0] && far_q[i].is_write == is_write
            && far_q[i].ready_at <= longint'(cycle))
          eligible.push_back(i);
      end
    end
  endfunction

  function automatic void far_picked();
    if (far_pick.size() > 0) begin
      automatic bit open = 0;
      foreach (far_q[i]) if (far_q[i].txn == far_pick[0]) open = 1;
      if (!open) void'(far_pick.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cpl_valid <= 1'b0;
      wr_cpl_valid <= 1'b0;
      rd_msg.delete();
      wr_msg.delete();
      rd_pos = 0;
      far_q.delete();
    end else begin
      automatic int eligible[$];
      if (rd_cpl_valid && rd_cpl_ready) begin
        if (rd_cpl_beat.eop) begin
          rd_eop_at = longint'(cycle);
          rd_eops.push_back(rd_eop_at);
          rd_meta.at = rd_eop_at;
          rd_log.push_back(rd_meta);
          rd_msg.delete();
          rd_pos = 0;
        end else begin
          rd_pos += int'(rd_cpl_beat.count) + int'(rd_cpl_beat.sop);
        end
      end
      if (wr_cpl_valid && wr_cpl_ready) begin
        wr_eop_at = longint'(cycle);
        wr_eops.push_back(wr_eop_at);
        wr_meta.at = wr_eop_at;
        wr_log.push_back(wr_meta);
        wr_msg.delete();
      end

      // Read stream: injected messages in order, then the far side
      if (rd_msg.size() == 0 && !(rd_cpl_valid && !rd_cpl_ready)) begin
        if (inject_q.size() > 0) begin
          if (inject_q[0].slots[0][7:4] != 4'h8) begin
            automatic msg_s m = inject_q.pop_front();
            rd_msg   = m.slots;
            rd_stamp = int'(p_done);
            rd_abort = 0;
            rd_meta  = '{txn: -1, first: 0, timed: 0, at: 0};
          end
        end else if (session_up && !hold_cpl) begin
          far_eligible(0, eligible);
          if (bogus_left > 0 && chance(2)) begin
            bogus_left--;
            build_bogus();
          end else if (eligible.size() > 0 && chance(cpl_pct)) begin
            build_completion(eligible[$urandom%eligible.size()]);
            far_picked();
          end
        end
      end

      // Write stream
      if (wr_msg.size() == 0 && !(wr_cpl_valid && !wr_cpl_ready)) begin
        if (inject_q.size() > 0) begin
          if (inject_q[0].slots[0][7:4] == 4'h8) begin
            automatic msg_s m = inject_q.pop_front();
            wr_msg   = m.slots;
            wr_stamp = int'(p_done);
            wr_meta  = '{txn: -1, first: 0, timed: 0, at: 0};
          end
        end else if (session_up && !hold_cpl) begin
          far_eligible(1, eligible);
          if (eligible.size() > 0 && chance(cpl_pct)) begin
            build_completion(eligible[$urandom%eligible.size()]);
            far_picked();
          end
        end
      end

      if (rd_msg.size() > 0 && rd_pos < rd_msg.size()) begin
        // The sop beat carries the header beside up to four slots
        automatic msg_beat_t mb = '0;
        automatic int first = (rd_pos == 0) ? 1 : rd_pos;
        automatic int rest = rd_msg.size() - first;
        if (rd_pos == 0) mb.hdr = rd_msg[0];
        mb.count = 3'((rest > 4) ? 4 : rest);

        // The receiver can end the sop beat of 5 to 7 data slots early, once
        // the rest fits in one beat
        if (rd_pos == 0 && rest inside {[5 : 7]} && chance(50)) begin
          mb.count = 3'(rest - 4 + int'($urandom % (8 - rest)));
        end
        for (int s = 0; s < 4; s++) begin
          if (first + s < rd_msg.size()) mb.slots[s] = rd_msg[first+s];
        end
        mb.sop   = rd_pos == 0;
        mb.eop   = rest <= 4;
        mb.abort = mb.eop && rd_abort;
        mb.stamp = 16'(rd_stamp);
        rd_cpl_valid <= 1'b1;
        rd_cpl_beat  <= mb;
      end else begin
        rd_cpl_valid <= 1'b0;
      end

      // A write completion is one beat of its header alone
      if (wr_msg.size() > 0) begin
        automatic msg_beat_t mb = '0;
        mb.hdr   = wr_msg[0];
        mb.sop   = 1'b1;
        mb.eop   = 1'b1;
        mb.stamp = 16'(wr_stamp);
        wr_cpl_valid <= 1'b1;
        wr_cpl_beat  <= mb;
      end else begin
        wr_cpl_valid <= 1'b0;
      end
    end
  end

  // Posted writes done at the far manager port
  always @(posedge clk) begin
    if (!rst_n) p_done <= '0;
    else if (chance(done_pct)) p_done <= p_done + 16'd1;
  end

  // ===========================================================================
  // AXI4 responses: checks
  // ===========================================================================
  function automatic bit stamp_ok(int s);
    logic [15:0] diff = p_done - 16'(s);
    return !diff[15];
  endfunction

  // Answers taken at an edge count as outstanding for an AW at the same edge
  int     np_closed  [$];
  longint r_valid_at;
  longint b_valid_at;
  longint r_taken[$];
  longint b_taken[$];

  // Every R beat and B taken, with its burst and the beat's place in it
  typedef struct {
    int     burst;
    int     beat;
    longint at;
  } take_log_s;

  take_log_s r_log[$];
  take_log_s b_log[$];

  always @(negedge clk) begin
    while (np_closed.size() > 0) np_open[np_closed.pop_front()]--;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
      b_ready <= 1'b0;
    end else begin
      if (r_valid && r_ready) begin
        automatic int id = int'(r.id);
        if (!rd_order.exists(id) || rd_order[id].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read outstanding", id));
        end else begin
          automatic int bi = rd_order[id][0];
          automatic int g = bursts[bi].beats_out;
          automatic int ti = bursts[bi].first_txn + g / 16;
          automatic int n = g % 16;
          automatic burst_s bu = bursts[bi];
          automatic longint ba = beat_addr(txns[ti].addr, bu.size, txns[ti].axlen, bu.burst, n);
          automatic int lane = int'(ba & 63) & ~((1 << bu.size) - 1);
          automatic bit data_ok = 1;
          automatic bit zero_ok = 1;
          for (int i = 0; i < (1 << bu.size); i++) begin
            automatic longint base = ba & ~((longint'(1) << bu.size) - 1);
            if (r.data[(lane+i)*8+:8] !== mem_byte(base + i)) data_ok = 0;
            if (r.data[(lane+i)*8+:8] !== 8'h00) zero_ok = 0;
          end
          if (r.last != (g == bu.len))
            fail($sformatf("RLAST %0d on beat %0d of %0d", r.last, g, bu.len));
          if (!bu.local_ans && txns[ti].beat_sent[n] && !bu.lenient) begin
            if (int'(r.resp) != txns[ti].resp[n])
              fail($sformatf("RRESP %0d, expected %0d", r.resp, txns[ti].resp[n]));
            if (!data_ok) fail($sformatf("R data wrong on beat %0d of burst %0d", g, bi));
            if (!bu.relaxed && !stamp_ok(txns[ti].stamp[n])) fail("R beat ahead of its stamp");
          end else if (!bu.local_ans && txns[ti].beat_sent[n] && r.resp != 2'd2) begin
            if (int'(r.resp) != txns[ti].resp[n] || !data_ok)
              fail("R beat neither data nor SLVERR");
          end else if (!(bu.local_ans || txns[ti].beat_sent[n]) || r.resp == 2'd2) begin
            if (r.resp != 2'd2 || !zero_ok) begin
              if (!(txns[ti].beat_sent[n] && data_ok))
                fail($sformatf("R beat %0d of burst %0d without data is not SLVERR/0", g, bi));
            end
          end
          r_log.push_back('{burst: bi, beat: g, at: longint'(cycle)});
          bursts[bi].beats_out++;
          if (r.last) begin
            void'(rd_order[id].pop_front());
            bursts[bi].done = 1;
            answered_bursts++;
            for (int k = 0; k < bu.ntxn; k++) txns[bu.first_txn+k].answered = 1;
          end
        end
      end

      if (b_valid && b_ready) begin
        automatic int id = int'(b.id);
        if (!wr_order.exists(id) || wr_order[id].size() == 0) begin
          fail($sformatf("B for ID %0d with no write outstanding", id));
        end else begin
          automatic int bi = wr_order[id].pop_front();
          automatic burst_s bu = bursts[bi];
          automatic int worst = 0;
          automatic bit all_sent = 1;
          for (int k = 0; k < bu.ntxn; k++) begin
            automatic txn_s t = txns[bu.first_txn+k];
            if (t.beat_sent[0]) worst = (t.resp[0] > worst) ? t.resp[0] : worst;
            else all_sent = 0;
            if (t.beat_sent[0] && !bu.relaxed && !stamp_ok(t.stamp[0]))
              fail("B ahead of its stamp");
            txns[bu.first_txn+k].answered = 1;
          end
          if (bu.local_ans) begin
            if (b.resp != 2'd2) fail("local write answer is not SLVERR");
          end else if (bu.posted) begin
            if (b.resp != 2'd0) fail("posted BRESP is not OKAY");
            if (!bu.last_chunk_in) fail("posted B before its last chunk was queued");
          end else if (all_sent && !bu.lenient) begin
            if (int'(b.resp) != worst)
              fail($sformatf("BRESP %0d, expected worst %0d", b.resp, worst));
          end else begin
            if (!(int'(b.resp) == worst && all_sent) && b.resp < 2'd2)
              fail("BRESP of an unanswered write is not an error");
          end
          b_log.push_back('{burst: bi, beat: 0, at: longint'(cycle)});
          if (!bu.posted) np_closed.push_back(bu.id);
          bursts[bi].bresp = int'(b.resp);
          bursts[bi].done = 1;
          answered_bursts++;
        end
      end
      if (r_valid && r_ready) r_taken.push_back(longint'(cycle));
      if (b_valid && b_ready) b_taken.push_back(longint'(cycle));
      if (r_valid && r_valid_at < 0) r_valid_at = longint'(cycle);
      if (b_valid && b_valid_at < 0) b_valid_at = longint'(cycle);
      r_ready <= chance(r_ready_pct);
      b_ready <= chance(b_ready_pct);
      if (events.unexpected) unexpected_seen++;
      if (events.timeout) timeouts_seen++;

      // Error events, one per cycle with an error answer at R or B
      if (events.slverr) slverr_seen++;
      if (events.decerr) decerr_seen++;
      if ((r_valid && r_ready && r.resp == 2'd2) || (b_valid && b_ready && b.resp == 2'd2))
        slverr_cycles++;
      if ((r_valid && r_ready && r.resp == 2'd3) || (b_valid && b_ready && b.resp == 2'd3))
        decerr_cycles++;
    end
  end

  // ===========================================================================
  // Session control
  // ===========================================================================
  task automatic end_session();
    @(posedge clk);
    session_end <= 1'b1;
    session_up  <= 1'b0;
    @(posedge clk);
    session_end <= 1'b0;
    forget_session();
  endtask

  task automatic forget_session();
    foreach (bursts[i]) if (!bursts[i].done) bursts[i].lenient = 1;
    foreach (rd_order[id]) foreach (rd_order[id][k]) bursts[rd_order[id][k]].open_at_end = 1;
    foreach (wr_order[id]) foreach (wr_order[id][k]) bursts[wr_order[id][k]].open_at_end = 1;
    foreach (tag_busy[t]) tag_busy[t] = 0;
    if (rd_msg.size() > 0) rd_abort = 1;
    far_q.delete();
    np_wr_txn = -1;
    drops_done++;
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic wait_drained(int limit);
    int waited = 0;
    while (waited < limit && (answered_bursts < bursts.size() || busy)) begin
      @(posedge clk);
      waited++;
    end
    if (answered_bursts < bursts.size()) begin
      fail($sformatf("%0d of %0d bursts answered", answered_bursts, bursts.size()));
      $display("INFO todo aw %0d w %0d ar %0d, expected p %0d npw %0d rd %0d, far %0d, tags %0d",
               aw_todo.size(), w_todo.size(), ar_todo.size(), exp_p.size(), exp_npw.size(),
               exp_rd.size(), far_q.size(), tags_used);
      foreach (rd_order[i])
      if (rd_order[i].size() > 0)
        $display(
            "INFO rd id %0d pending %0d first %0d beats_out %0d",
            i,
            rd_order[i].size(),
            rd_order[i][0],
            bursts[rd_order[i][0]].beats_out
        );
      foreach (wr_order[i])
      if (wr_order[i].size() > 0)
        $display(
            "INFO wr id %0d pending %0d first %0d posted %0d",
            i,
            wr_order[i].size(),
            wr_order[i][0],
            bursts[wr_order[i][0]].posted
        );
      foreach (far_q[i])
      $display(
          "INFO far txn %0d write %0d tag %0d ready %0d",
          far_q[i].txn,
          far_q[i].is_write,
          txns[far_q[i].txn].tag,
          far_q[i].ready_at
      );
    end
  endtask

  task automatic make_simple(bit is_write, longint addr, int size, int cache, logic [63:0] strb);
    burst_s bu;
    bu.is_write = is_write;
    bu.id = 3;
    bu.addr = addr;
    bu.len = 0;
    bu.size = size;
    bu.burst = 1;
    bu.cache = cache;
    bu.prot = 0;
    bu.qos = 0;
    bu.relaxed = 0;
    bu.posted = 0;
    bu.local_ans = 0;
    bu.lenient = 0;
    bu.slow = 0;
    bu.open_at_end = 0;
    bu.last_chunk_in = 0;
    bu.beats_out = 0;
    bu.done = 0;
    if (is_write) begin
      logic [511:0] d;
      for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
      bu.data.push_back(d);
      bu.strb.push_back(strb);
    end
    bursts.push_back(bu);
    split_burst(bursts.size() - 1);
    if (is_write) begin
      aw_todo.push_back(bursts.size() - 1);
      w_todo.push_back(bursts.size() - 1);
    end else begin
      ar_todo.push_back(bursts.size() - 1);
    end
  endtask

  task automatic measure_latency();
    int lat_rd;
    int lat_wr;
    int lat_r;
    int lat_b;
    int lat_npw;
    np_ready_pct = 100;
    p_ready_pct  = 100;
    repeat (20) @(posedge clk);
    np_first_at = -1;
    r_valid_at  = -1;
    make_simple(0, 64'h1000, 6, 0, '0);
    while (np_first_at < 0) @(posedge clk);
    lat_rd = int'(np_first_at - ar_taken_at);
    $display("MEASURE %s ar_to_np_slot_cycles %0d", test_name, lat_rd);
    while (r_valid_at < 0) @(posedge clk);
    lat_r = int'(r_valid_at - rd_eop_at);
    $display("MEASURE %s cpl_to_rvalid_cycles %0d", test_name, lat_r);
    repeat (200) @(posedge clk);
    p_first_at = -1;
    make_simple(1, 64'h2004, 2, 3, 64'hf0);
    while (p_first_at < 0) @(posedge clk);
    lat_wr = int'(p_first_at - w_taken_at);
    $display("MEASURE %s w_to_p_slot_cycles %0d", test_name, lat_wr);
    repeat (200) @(posedge clk);
    b_valid_at = -1;
    np_eop_at  = -1;
    make_simple(1, 64'h3000, 6, 0, '1);
    while (np_eop_at < 0) @(posedge clk);
    lat_npw = int'(np_eop_at - aw_taken_at);
    $display("MEASURE %s aw_to_np_wr_eop_cycles %0d", test_name, lat_npw);
    while (b_valid_at < 0) @(posedge clk);
    lat_b = int'(b_valid_at - wr_eop_at);
    $display("MEASURE %s cpl_to_bvalid_cycles %0d", test_name, lat_b);
    if (lat_rd > 2) fail($sformatf("AR to NP slot took %0d cycles", lat_rd));
    if (lat_wr > 2) fail($sformatf("W to P slot took %0d cycles", lat_wr));
    if (lat_npw > 2) fail($sformatf("AW to NP_WR last beat took %0d cycles", lat_npw));
    // The receiver takes one of the four cycles allowed from rx_axis to RVALID
    if (lat_r > 3) fail($sformatf("completion to RVALID took %0d cycles", lat_r));
    if (lat_b > 3) fail($sformatf("completion to BVALID took %0d cycles", lat_b));
  endtask

  // ===========================================================================
  // Directed: latency of two-beat chunks and of later read chunks
  // ===========================================================================
  // A write whose two W beats were taken before its AW. The transmitter takes
  // two of the four cycles allowed from the AW to tx_axis.
  task automatic pair_write_latency(int size, int cache, bit sparse);
    int     bi;
    longint first_at;
    make_simple(1, 64'h5000, size, cache, sparse ? 64'h00ff_ffff_0fff_fff0 : '1);
    bi = bursts.size() - 1;
    bursts[bi].len = 1;
    bursts[bi].data.push_back(bursts[bi].data[0] ^ {16{32'h3c3c_a5a5}});
    bursts[bi].strb.push_back('1);
    txns.delete(txns.size() - 1);
    split_burst(bi);
    void'(aw_todo.pop_back());
    while (w_todo.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    p_first_at  = -1;
    np_first_at = -1;
    aw_todo.push_back(bi);
    while (p_first_at < 0 && np_first_at < 0) @(posedge clk);
    first_at = (p_first_at >= 0) ? p_first_at : np_first_at;
    $display("MEASURE %s pair_aw_to_slot_cycles %0d size %0d cache %0d sparse %0d", test_name,
             first_at - aw_taken_at, size, cache, sparse);
    if (first_at - aw_taken_at > 2)
      fail($sformatf("AW to first slot of a present two-beat chunk took %0d cycles, size %0d",
                     first_at - aw_taken_at, size));
    wait_drained(5000);
  endtask

  // A 16-beat read answered in full chunks far apart, so R has returned every
  // earlier beat when each chunk arrives. The receiver takes one of the four
  // cycles allowed from rx_axis to RVALID.
  task automatic chunk_read_latency(int size);
    int bpc = beats_per_chunk(size);
    rd_eops.delete();
    r_taken.delete();
    make_read(5, 64'h9000, 15, size);
    wait_drained(5000);
    if (rd_eops.size() != (16 + bpc - 1) / bpc || r_taken.size() != 16) begin
      fail($sformatf("%0d chunks and %0d R beats seen for a 16-beat read of size %0d",
     rd_eops.size(),
     r_taken.size(),
     size
     ));
      return;
    end
    foreach (rd_eops[k]) begin
      automatic longint lat = r_taken[k*bpc] - rd_eops[k];
      $display("MEASURE %s chunk_to_rvalid_cycles %0d size %0d chunk %0d", test_name, lat, size,
               k);
      if (lat > 3)
        fail($sformatf("chunk %0d of a read of size %0d to its first RVALID took %0d cycles", k,
                       size, lat));
    end
  endtask

  task automatic measure_chunk_latency();
    np_ready_pct = 100;
    p_ready_pct  = 100;
    r_ready_pct  = 100;
    b_ready_pct  = 100;
    repeat (20) @(posedge clk);
    pair_write_latency(6, 3, 0);
    pair_write_latency(6, 2, 0);
    pair_write_latency(6, 3, 1);
    pair_write_latency(5, 3, 0);
    pair_write_latency(5, 2, 1);
    chunk_read_latency(6);
    chunk_read_latency(2);
    chunk_read_latency(5);
  endtask

  // ===========================================================================
  // Directed: split read cut by a session end
  // ===========================================================================
  task automatic make_read(int id, longint addr, int len, int size);
    make_simple(0, addr, size, 0, '0);
    bursts[$].id  = id;
    bursts[$].len = len;
    txns.delete(txns.size() - 1);
    split_burst(bursts.size() - 1);
  endtask

  // A 126-beat read splits into 8 transactions. Four leave, the fifth waits
  // in the output register, and the session is down for three cycles.
  task automatic split_read_cut();
    int bi;
    watch_lo = 64'h10091d43;
    watch_hi = watch_lo + 126;
    hold_cpl = 1;
    np_ready_pct = 100;
    repeat (10) @(posedge clk);
    make_read(7, watch_lo, 125, 0);
    bi = bursts.size() - 1;
    while (watch_before < 4) @(posedge clk);
    np_ready_pct = 0;
    repeat (10) @(posedge clk);
    end_session();
    repeat (2) @(posedge clk);
    session_up <= 1'b1;
    repeat (10) @(posedge clk);
    np_ready_pct = 100;
    hold_cpl = 0;
    repeat (400) @(posedge clk);
    if (watch_after > 1)
      fail($sformatf("%0d reads of the cut burst sent after the session end", watch_after));
    if (!bursts[bi].done) fail("cut burst not answered");
    if (bursts[bi].beats_out != 126) fail($sformatf("cut burst got %0d beats", bursts[bi].beats_out));
    for (int i = exp_rd.size() - 1; i >= 0; i--) if (txns[exp_rd[i]].burst == bi) exp_rd.delete(i);
    // A later read of the same ID is carried in the new session
    make_read(7, 64'h20000, 3, 4);
    wait_drained(20000);
  endtask

  // ===========================================================================
  // Directed: non-posted burst cut by a session end
  // ===========================================================================
  // An INCR burst of len + 1 beats of 16 bytes, every strobe set
  task automatic make_long(bit is_write, int id, longint addr, int len);
    make_simple(is_write, addr, 4, 0, '1);
    bursts[$].id  = id;
    bursts[$].len = len;
    for (int n = 1; n <= len && is_write; n++) begin
      logic [511:0] d;
      for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
      bursts[$].data.push_back(d);
      bursts[$].strb.push_back('1);
    end
    txns.delete(txns.size() - 1);
    split_burst(bursts.size() - 1);
  endtask

  // Transactions 0 to cut_txn - 1 of the burst leave, transaction cut_txn
  // waits at the NP port, and the session ends. The waiting transaction counts
  // as not sent, so neither it nor any later transaction of the burst reaches
  // the far side, every beat or the B carries SLVERR, and requests made in the
  // first cycle of the next session are carried. With cut_hold the port stays
  // stopped for that many cycles of the next session, and those requests use
  // the ID of the cut burst. With cut_take_down the port takes the waiting
  // transaction while the session is still down. With cut_late_cpl a
  // completion carrying its tag arrives once all is answered, and is counted.
  task automatic burst_cut();
    int bi;
    int ntxn;
    int rd_next;
    int wr_next;
    int next_id;
    watch_id   = 9;
    watch_stop = cut_txn;
    hold_cpl   = 1;
    np_ready_pct = (cut_txn == 0) ? 0 : 100;
    repeat (10) @(posedge clk);
    make_long(cut_write != 0, 9, 64'h40000, cut_len);
    bi   = bursts.size() - 1;
    ntxn = bursts[bi].ntxn;
    while (watch_txns < cut_txn) @(posedge clk);
    repeat (40) @(posedge clk);
    if (watch_txns != cut_txn)
      fail($sformatf("%0d transactions left before the end, expected %0d", watch_txns, cut_txn));
    end_session();
    if (cut_take_down != 0) begin
      np_ready_pct = 100;
      repeat (20) @(posedge clk);
      if (np_valid) fail("message waiting at the end not taken while the session is down");
    end
    repeat (3) @(posedge clk);

    // Both requests are valid in the first cycle of the new session
    next_id = (cut_hold > 0) ? watch_id : 10;
    latency_mode = 1;
    @(negedge clk);
    make_read(next_id, 64'h50000, 3, 4);
    rd_next = bursts.size() - 1;
    make_simple(1, 64'h60000, 6, 0, '1);
    bursts[$].id = next_id;
    wr_next = bursts.size() - 1;
    @(posedge clk);
    session_up <= 1'b1;
    repeat (cut_hold) @(posedge clk);
    np_ready_pct = 100;
    @(posedge clk);
    hold_cpl = 0;
    wait_drained(50000);

    // Only the message waiting at the end may leave the port afterwards, and
    // the transmitter drops it. Requests of the next session under the same ID
    // count here too.
    if (watch_late > ((next_id == watch_id) ? 3 : 1))
      fail($sformatf("%0d messages of the cut burst left the port after the session end",
                     watch_late));
    if (!bursts[bi].done) fail("cut burst not answered");
    if (cut_write != 0 && bursts[bi].bresp != 2)
      fail($sformatf("cut write answered %0d, expected SLVERR", bursts[bi].bresp));
    if (cut_write == 0 && bursts[bi].beats_out != cut_len + 1)
      fail($sformatf("cut read returned %0d beats of %0d", bursts[bi].beats_out, cut_len + 1));
    for (int k = 0; k < ntxn; k++) begin
      if (k < cut_txn && !txns[bursts[bi].first_txn+k].sent)
        fail($sformatf("transaction %0d of the cut burst was not sent", k));
      if (k >= cut_txn && txns[bursts[bi].first_txn+k].sent)
        fail($sformatf("transaction %0d of the cut burst was sent", k));
    end
    for (int i = exp_npw.size() - 1; i >= 0; i--)
      if (txns[exp_npw[i].txn].burst == bi) exp_npw.delete(i);
    for (int i = exp_rd.size() - 1; i >= 0; i--) if (txns[exp_rd[i]].burst == bi) exp_rd.delete(i);
    if (bursts[rd_next].local_ans || bursts[wr_next].local_ans)
      fail("request of the first cycle of the session answered locally");
    if (!txns[bursts[rd_next].first_txn].sent || !txns[bursts[wr_next].first_txn].sent)
      fail("request of the first cycle of the session not sent");
    if (tags_used != 0) fail($sformatf("%0d tags held after the cut", tags_used));

    if (cut_late_cpl != 0) begin
      if (void_tag < 0) fail("no message was dropped at the session end");
      else if (cut_write != 0) inject(make_header(0, 4'h8, void_tag, watch_id, 0, 0, 1, 0, 0, 0), 0, 1);
      else inject(make_header(1, 4'h9, void_tag, watch_id, 0, 1, 1, 0, 0, 0), 1, 1);
      if (tags_used != 0) fail($sformatf("%0d tags held after the late completion", tags_used));
    end
  endtask

  // ===========================================================================
  // Directed: split bursts with a lost transaction
  // ===========================================================================
  // A non-posted INCR burst of len + 1 beats of 2^size bytes, every strobe set
  task automatic make_np(bit is_write, int id, longint addr, int len, int size);
    make_simple(is_write, addr, size, 0, '1);
    bursts[$].id  = id;
    bursts[$].len = len;
    for (int n = 1; n <= len && is_write; n++) begin
      logic [511:0] d;
      for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
      bursts[$].data.push_back(d);
      bursts[$].strb.push_back('1);
    end
    txns.delete(txns.size() - 1);
    split_burst(bursts.size() - 1);
  endtask

  function automatic int txn_of(int bi, int k);
    return bursts[bi].first_txn + k;
  endfunction

  // Holds the far side until every listed transaction has been sent, then
  // completes them in the listed order
  task automatic complete_in_order(int order[$]);
    int waited = 0;
    bit all_sent = 0;
    while (!all_sent && waited < 5000) begin
      @(posedge clk);
      waited++;
      all_sent = 1;
      foreach (order[i]) if (!txns[order[i]].sent) all_sent = 0;
    end
    if (!all_sent) fail("transactions of the directed order were not sent");
    far_pick = order;
    hold_cpl = 0;
  endtask

  // Transaction 2 of a 64-beat write of ID 1 is lost. The far side completes
  // transaction 3, a write of ID 2, transaction 1, a later write of ID 1 and
  // transaction 0, in that order. A second split write of ID 5 has transaction
  // 0 answered DECERR and transaction 1 lost. After both timeouts a write of ID
  // 3 is made. Section 3.3 and 9 give the answers and section 5.2 their order.
  task automatic split_write_lost();
    int split_bi;
    int other_bi;
    int same_bi;
    int worst_bi;
    int late_bi;
    int order[$];
    longint limit;
    hold_cpl = 1;
    np_ready_pct = 100;
    repeat (10) @(posedge clk);
    make_np(1, 1, 64'h70000, 63, 2);
    split_bi = bursts.size() - 1;
    make_np(1, 2, 64'h71000, 0, 6);
    other_bi = bursts.size() - 1;
    make_np(1, 1, 64'h72000, 0, 6);
    same_bi = bursts.size() - 1;
    make_np(1, 5, 64'h73000, 63, 2);
    worst_bi = bursts.size() - 1;
    txns[txn_of(split_bi, 2)].lose = 1;
    txns[txn_of(worst_bi, 1)].lose = 1;
    for (int k = 0; k < 4; k++) begin
      txns[txn_of(split_bi, k)].force_resp = 0;
      txns[txn_of(worst_bi, k)].force_resp = (k == 0) ? 3 : 0;
    end
    txns[txn_of(other_bi, 0)].force_resp = 0;
    txns[txn_of(same_bi, 0)].force_resp = 0;
    order = '{
        txn_of(split_bi, 3),
        txn_of(other_bi, 0),
        txn_of(split_bi, 1),
        txn_of(same_bi, 0),
        txn_of(split_bi, 0),
        txn_of(worst_bi, 0),
        txn_of(worst_bi, 2),
        txn_of(worst_bi, 3)
    };
    complete_in_order(order);

    limit = longint'(cycle) + 2 * timeout_cycles + 200;
    while (timeouts_seen < 2 && longint'(cycle) < limit) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!bursts[other_bi].done) fail("write of another ID not answered");
    else if (bursts[other_bi].bresp != 0)
      fail($sformatf("write of another ID answered %0d, expected OKAY", bursts[other_bi].bresp));
    if (!bursts[split_bi].done) fail("split write with a lost transaction not answered");
    else if (bursts[split_bi].bresp != 2)
      fail($sformatf("split write answered %0d, expected SLVERR", bursts[split_bi].bresp));
    if (!bursts[worst_bi].done) fail("second split write not answered");
    else if (bursts[worst_bi].bresp != 3)
      fail($sformatf("second split write answered %0d, expected DECERR", bursts[worst_bi].bresp));
    if (timeouts_seen != 2) fail($sformatf("%0d timeouts, expected 2", timeouts_seen));

    // Nothing of the lost transactions may reach a later burst
    make_np(1, 3, 64'h74000, 0, 6);
    late_bi = bursts.size() - 1;
    txns[txn_of(late_bi, 0)].force_resp = 0;
    wait_drained(20000);
    if (!bursts[same_bi].done || bursts[same_bi].bresp != 0)
      fail("later write of ID 1 not answered OKAY");
    if (!bursts[late_bi].done || bursts[late_bi].bresp != 0)
      fail("write made after the timeouts not answered OKAY");
  endtask

  // Transaction 1 of a 64-beat read of ID 4 is lost. The far side completes
  // transaction 2, a read of ID 6, transaction 0, a later read of ID 4 and
  // transaction 3, in that order. The R beats of ID 4 must keep burst order
  // (section 5.2) with the lost beats answered SLVERR (section 9).
  task automatic split_read_lost();
    int split_bi;
    int other_bi;
    int same_bi;
    int order[$];
    hold_cpl = 1;
    np_ready_pct = 100;
    repeat (10) @(posedge clk);
    make_np(0, 4, 64'h80000, 63, 4);
    split_bi = bursts.size() - 1;
    make_np(0, 6, 64'h81000, 7, 6);
    other_bi = bursts.size() - 1;
    make_np(0, 4, 64'h82000, 3, 4);
    same_bi = bursts.size() - 1;
    txns[txn_of(split_bi, 1)].lose = 1;
    order = '{
        txn_of(split_bi, 2),
        txn_of(other_bi, 0),
        txn_of(split_bi, 0),
        txn_of(same_bi, 0),
        txn_of(split_bi, 3)
    };
    complete_in_order(order);
    wait_drained(20000);
    if (!bursts[split_bi].done || bursts[split_bi].beats_out != 64)
      fail("split read with a lost transaction not answered in full");
    if (timeouts_seen != 1) fail($sformatf("%0d timeouts, expected 1", timeouts_seen));
  endtask

  // ===========================================================================
  // Directed: session end as a burst's last message is granted
  // ===========================================================================
  // A write of two messages has its last message granted in the cycle of the
  // session end, so the burst closes as the session ends. The first
  // non-posted write of the next session must still be carried.
  task automatic end_at_last_grant();
    int bi;
    int wr_next;
    int waited;
    np_ready_pct = 100;
    repeat (10) @(posedge clk);
    make_long(1, 9, 64'h40000, 15);
    bi = bursts.size() - 1;

    // End driven between edges, once the grant is seen
    waited = 0;
    @(negedge clk);
    while (!(u_dut.u_np.wr_grant_o && u_dut.u_np.burst_open_q
             && u_dut.u_np.wr_offer_msg_i.last_msg && u_dut.u_np.wr_offer_msg_i.burst_last)
           && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 2000) fail("last message of the write never granted");
    session_end = 1'b1;
    session_up  = 1'b0;
    @(posedge clk);
    session_end <= 1'b0;
    forget_session();
    repeat (20) @(posedge clk);
    session_up <= 1'b1;
    repeat (20) @(posedge clk);

    make_simple(1, 64'h60000, 6, 0, '1);
    bursts[$].id = 10;
    wr_next = bursts.size() - 1;
    txns[bursts[wr_next].first_txn].force_resp = 0;
    wait_drained(20000);

    if (!bursts[bi].done) fail("write cut at its last grant not answered");
    else if (bursts[bi].bresp != 2)
      fail($sformatf("cut write answered %0d, expected SLVERR", bursts[bi].bresp));
    for (int i = exp_npw.size() - 1; i >= 0; i--)
      if (txns[exp_npw[i].txn].burst == bi) exp_npw.delete(i);
    if (!txns[bursts[wr_next].first_txn].sent) fail("write of the next session not sent");
    if (!bursts[wr_next].done) fail("write of the next session not answered");
    else if (bursts[wr_next].bresp != 0)
      fail($sformatf("next write answered %0d, expected OKAY", bursts[wr_next].bresp));
    if (tags_used != 0) fail($sformatf("%0d tags held after the cut", tags_used));
  endtask

  // ===========================================================================
  // Directed: unexpected completions of each kind
  // ===========================================================================
  task automatic inject(slot_v h, int data_slots, bit counted);
    msg_s m;
    m.slots.push_back(h);
    for (int i = 0; i < data_slots; i++) m.slots.push_back('0);
    inject_q.push_back(m);
    if (counted) unexpected_sent++;
    while (inject_q.size() > 0 || rd_msg.size() > 0 || wr_msg.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (unexpected_seen != unexpected_sent)
      fail($sformatf("%0d unexpected completions counted, %0d expected after header %s",
                     unexpected_seen, unexpected_sent, hex(h)));
  endtask

  task automatic unexpected_kinds();
    int rd_bi;
    int wr_bi;
    int rd_tag;
    int wr_tag;
    hold_cpl = 1;
    np_ready_pct = 100;

    // Unused tags, first thing after reset with the unit clock gated
    repeat (30) @(posedge clk);
    inject(make_header(1, 4'h9, 40, 3, 0, 1, 1, 0, 0, 0), 1, 1);
    inject(make_header(0, 4'h8, 41, 3, 0, 0, 1, 0, 0, 0), 0, 1);

    // One read and one non-posted write retired by the timer
    make_read(3, 64'h3000, 3, 4);
    rd_bi = bursts.size() - 1;
    make_simple(1, 64'h4000, 6, 0, '1);
    wr_bi = bursts.size() - 1;
    while (!bursts[rd_bi].done || !bursts[wr_bi].done) @(posedge clk);
    rd_tag = txns[bursts[rd_bi].first_txn].tag;
    wr_tag = txns[bursts[wr_bi].first_txn].tag;
    far_q.delete();

    // Retired tags: beats outside the transaction, wrong type
    inject(make_header(1, 4'h9, rd_tag, 3, 4, 1, 1, 0, 0, 0), 1, 1);
    inject(make_header(2, 4'h9, rd_tag, 3, 2, 2, 0, 0, 0, 0), 2, 1);
    inject(make_header(0, 4'h8, rd_tag, 3, 0, 0, 1, 0, 0, 0), 0, 1);
    inject(make_header(0, 4'h8, wr_tag, 3, 0, 0, 0, 0, 0, 0), 0, 1);
    inject(make_header(1, 4'h9, wr_tag, 3, 0, 1, 1, 0, 0, 0), 1, 1);

    // The late completions themselves are dropped without a count
    inject(make_header(4, 4'h9, rd_tag, 3, 0, 4, 1, 0, 0, 0), 4, 0);
    inject(make_header(0, 4'h8, wr_tag, 3, 0, 0, 1, 0, 0, 0), 0, 0);
    repeat (20) @(posedge clk);
    if (tags_used != 0) fail($sformatf("%0d tags held after the late completions", tags_used));
    tag_busy[rd_tag] = 0;
    tag_busy[wr_tag] = 0;

    // Outstanding tags: wrong type and a beat outside, then the real answers
    cpl_timeout = DEF_CPL_TIMEOUT;
    make_read(3, 64'h5000, 3, 4);
    rd_bi = bursts.size() - 1;
    make_simple(1, 64'h6000, 6, 0, '1);
    wr_bi = bursts.size() - 1;
    while (far_q.size() < 2) @(posedge clk);
    rd_tag = txns[bursts[rd_bi].first_txn].tag;
    wr_tag = txns[bursts[wr_bi].first_txn].tag;
    inject(make_header(0, 4'h8, rd_tag, 3, 0, 0, 1, 0, 0, 0), 0, 1);
    inject(make_header(1, 4'h9, wr_tag, 3, 0, 1, 1, 0, 0, 0), 1, 1);
    inject(make_header(1, 4'h9, rd_tag, 3, 5, 1, 0, 0, 0, 0), 1, 1);
    hold_cpl = 0;
    wait_drained(20000);
  endtask

  // ===========================================================================
  // Directed: writes answered locally behind earlier writes of their ID
  // ===========================================================================
  // A posted 16-beat write of ID 6 sends its first chunk, and then the P port
  // stops, as a transmit P queue full of chunks kept for the next session
  // does, so the last chunk waits in the requester. The session ends, and a
  // bufferable write and a device write of ID 6 and a write of ID 7 are made
  // while it is down. The session comes back with the P port still stopped,
  // and only later does the port go on. B of ID 6 must keep AW order (section
  // 5.2): OKAY for the posted write once its last chunk is queued (section
  // 3.3), then SLVERR for each write made while down (section 8.3).
  task automatic posted_held_down();
    int posted_bi;
    int buffered_bi;
    int device_bi;
    int other_bi;
    p_ready_pct  = 100;
    np_ready_pct = 100;
    b_ready_pct  = 100;
    repeat (10) @(posedge clk);
    make_np(1, 6, 64'h90000, 15, 4);
    bursts[$].cache = 3;
    posted_bi = bursts.size() - 1;
    p_stop = p_msgs + 1;
    while (w_todo.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!bursts[posted_bi].posted) fail("bufferable write of ID 6 not posted");
    if (bursts[posted_bi].last_chunk_in) fail("last chunk queued with the P port stopped");
    end_session();
    repeat (5) @(posedge clk);

    make_np(1, 6, 64'h91000, 3, 3);
    bursts[$].cache = 3;
    buffered_bi = bursts.size() - 1;
    make_np(1, 6, 64'h92000, 0, 2);
    device_bi = bursts.size() - 1;
    make_np(1, 7, 64'h93000, 1, 4);
    other_bi = bursts.size() - 1;
    repeat (300) @(posedge clk);
    session_up <= 1'b1;
    repeat (100) @(posedge clk);
    foreach (bursts[i]) begin
      if (bursts[i].id == 6 && bursts[i].done)
        fail($sformatf("B of ID 6 for burst %0d while the posted write's last chunk waits", i));
    end

    p_ready_pct = 100;
    wait_drained(5000);
    if (!bursts[buffered_bi].local_ans || !bursts[device_bi].local_ans
        || !bursts[other_bi].local_ans)
      fail("write made while the session is down was taken while it was up");
    if (bursts[posted_bi].bresp != 0)
      fail($sformatf("posted write answered %0d, expected OKAY", bursts[posted_bi].bresp));
    if (bursts[buffered_bi].bresp != 2 || bursts[device_bi].bresp != 2
        || bursts[other_bi].bresp != 2)
      fail("write made while the session is down not answered SLVERR");
  endtask

  // A 32-beat non-posted write of ID 9 splits into two transactions of two
  // messages each. The NP port stops with the first message of the second
  // transaction on it, so that transaction holds a tag, and the session ends.
  // A one-beat write of ID 9 is made while the session is down, its beat
  // right behind the cut transaction's last one. The port goes on, the rest of
  // the cut transaction passes the requester without being sent, and the
  // one-beat write is answered locally. Both are answered SLVERR, the cut one
  // first (sections 5.2 and 8.2).
  task automatic cut_tag_then_local();
    int cut_bi;
    int late_bi;
    hold_cpl     = 1;
    np_ready_pct = 100;
    b_ready_pct  = 100;
    repeat (10) @(posedge clk);
    np_stop = np_msgs + 2;
    make_long(1, 9, 64'h40000, 31);
    cut_bi = bursts.size() - 1;
    while (!(np_valid && np_msgs == np_stop)) @(posedge clk);
    repeat (10) @(posedge clk);
    end_session();
    repeat (5) @(posedge clk);

    make_np(1, 9, 64'h41000, 0, 2);
    late_bi = bursts.size() - 1;
    repeat (20) @(posedge clk);
    if (!bursts[late_bi].local_ans) fail("one-beat write not taken while the session is down");
    np_ready_pct = 100;
    wait_drained(5000);
    for (int i = exp_npw.size() - 1; i >= 0; i--)
      if (txns[exp_npw[i].txn].burst == cut_bi) exp_npw.delete(i);
    if (bursts[cut_bi].bresp != 2)
      fail($sformatf("cut write answered %0d, expected SLVERR", bursts[cut_bi].bresp));
    if (bursts[late_bi].bresp != 2)
      fail($sformatf("one-beat write answered %0d, expected SLVERR", bursts[late_bi].bresp));
    if (tags_used != 0) fail($sformatf("%0d tags held after the cut", tags_used));
  endtask

  // ===========================================================================
  // Directed: a read and a write completion close together
  // ===========================================================================
  // A read of meet_beats 16-byte beats of ID 2 and a one-beat 4-byte device
  // write of ID 1 are sent, and their completions are put on the two streams
  // meet_wr_at cycles apart (the write first when negative). R and B have no
  // order between them and each channel is idle and ready, so each first
  // RVALID or BVALID must follow the beat of its own completion within the
  // bound of section 7.5, of which the receiver takes one cycle. With
  // meet_r_stall the R channel is stopped, and only the B is timed.
  task automatic far_index(int ti, output int fi);
    fi = -1;
    foreach (far_q[i]) if (far_q[i].txn == ti) fi = i;
    if (fi < 0) fail($sformatf("transaction %0d is not outstanding at the far side", ti));
  endtask

  task automatic meet_round(int round);
    int     rd_bi;
    int     wr_bi;
    int     rd_ti;
    int     wr_ti;
    int     fi;
    int     lat_r;
    int     lat_b;
    longint rd_at;
    longint wr_at;
    make_np(0, 2, 64'h1_0000 + 64'h100 * round, meet_beats - 1, 4);
    rd_bi = bursts.size() - 1;
    make_simple(1, 64'h2_0000 + 64'h100 * round, 2, 0, 64'h0f);
    bursts[$].id = 1;
    wr_bi = bursts.size() - 1;
    rd_ti = bursts[rd_bi].first_txn;
    wr_ti = bursts[wr_bi].first_txn;
    while (!txns[rd_ti].sent || !txns[wr_ti].sent) @(posedge clk);
    repeat (10) @(posedge clk);
    txns[rd_ti].force_resp = 0;
    txns[wr_ti].force_resp = 0;
    r_ready_pct = (meet_r_stall != 0) ? 0 : 100;
    repeat (2) @(posedge clk);

    // Completions are built between edges, so each goes out in the next cycle
    r_valid_at = -1;
    b_valid_at = -1;
    rd_eops.delete();
    wr_eops.delete();
    @(negedge clk);
    if (meet_wr_at < 0) begin
      far_index(wr_ti, fi);
      if (fi >= 0) build_completion(fi);
      repeat (-meet_wr_at) @(negedge clk);
    end
    far_index(rd_ti, fi);
    if (fi >= 0) build_completion(fi);
    if (meet_wr_at >= 0) begin
      repeat (meet_wr_at) @(negedge clk);
      far_index(wr_ti, fi);
      if (fi >= 0) build_completion(fi);
    end
    while (rd_eops.size() == 0 || wr_eops.size() == 0) @(posedge clk);
    rd_at = rd_eops[0];
    wr_at = wr_eops[0];
    if (rd_eops.size() != 1) fail("read completion took more than one beat");
    if (wr_at - rd_at != longint'(meet_wr_at))
      fail($sformatf(
           "write completion %0d cycles after the read, expected %0d", wr_at - rd_at, meet_wr_at));
    repeat (12) @(posedge clk);
    lat_b = int'(b_valid_at - wr_at);
    $display("MEASURE %s round %0d cpl_to_bvalid_cycles %0d", test_name, round, lat_b);
    if (b_valid_at < 0) fail("no BVALID within 12 cycles of the write completion");
    else if (lat_b > 3) fail($sformatf("completion to BVALID took %0d cycles", lat_b));
    if (meet_r_stall == 0) begin
      lat_r = int'(r_valid_at - rd_at);
      $display("MEASURE %s round %0d cpl_to_rvalid_cycles %0d", test_name, round, lat_r);
      if (r_valid_at < 0) fail("no RVALID within 12 cycles of the read completion");
      else if (lat_r > 3) fail($sformatf("completion to RVALID took %0d cycles", lat_r));
    end else if (r_valid_at >= 0 && bursts[rd_bi].beats_out != 0) begin
      fail("R beat taken while R is stopped");
    end
    r_ready_pct = 100;
    wait_drained(2000);
    if (bursts[rd_bi].beats_out != meet_beats || !bursts[wr_bi].done)
      fail("read or write of the round not answered");
  endtask

  task automatic cpl_meet();
    hold_cpl     = 1;
    np_ready_pct = 100;
    p_ready_pct  = 100;
    b_ready_pct  = 100;
    r_ready_pct  = 100;
    repeat (20) @(posedge clk);
    for (int round = 0; round < meet_rounds; round++) meet_round(round);
  endtask

  // ===========================================================================
  // Directed: R served per completion
  // ===========================================================================
  // Reads are completed chunk by chunk in a chosen order on an idle, ready R
  // channel. Section 5.2 gives the R order from the completion order and the
  // per-ID hold, section 7.5 the bound of three cycles after the receiver's.
  typedef struct {
    int burst;
    int beat;
  } beat_ref_s;

  task automatic send_chunk(int ti, output longint eop_at);
    int fi;
    int seen;
    eop_at = -1;
    @(negedge clk);
    while (rd_msg.size() != 0) @(negedge clk);
    seen = rd_eops.size();
    far_index(ti, fi);
    if (fi < 0) return;
    build_completion(fi);
    while (rd_eops.size() == seen) @(posedge clk);
    eop_at = rd_eops[seen];
  endtask

  task automatic add_read(int id, longint addr, int len, output int bi, output int ti);
    make_np(0, id, addr, len, 4);
    bi = bursts.size() - 1;
    ti = bursts[bi].first_txn;
  endtask

  task automatic wait_reads_sent(int tis[$]);
    int waited = 0;
    bit all_sent = 0;
    while (!all_sent && waited < 5000) begin
      @(posedge clk);
      waited++;
      all_sent = 1;
      foreach (tis[i]) if (!txns[tis[i]].sent) all_sent = 0;
    end
    if (!all_sent) fail("reads of the directed order were not sent");
    repeat (10) @(posedge clk);
  endtask

  function automatic int r_index(int bi, int g);
    foreach (r_log[j]) if (r_log[j].burst == bi && r_log[j].beat == g) return j;
    return -1;
  endfunction

  // First RVALID of a read, with R always ready, against its completion
  task automatic check_first_r(string what, int bi, int g, longint eop_at, int bound);
    automatic int k = r_index(bi, g);
    automatic int lat;
    if (k < 0) begin
      fail($sformatf("no R beat for %s", what));
      return;
    end
    lat = int'(r_log[k].at - eop_at);
    $display("MEASURE %s %s_cpl_to_rvalid_cycles %0d", test_name, what, lat);
    if (lat > bound) fail($sformatf("%s completion to its first RVALID took %0d cycles", what, lat));
  endtask

  function automatic void expect_beats(ref beat_ref_s seq[$], input int bi, input int from,
                                       input int upto);
    for (int g = from; g <= upto; g++) seq.push_back('{burst: bi, beat: g});
  endfunction

  task automatic check_r_sequence(beat_ref_s seq[$]);
    if (r_log.size() != seq.size()) begin
      fail($sformatf("%0d R beats, expected %0d", r_log.size(), seq.size()));
    end
    foreach (seq[i]) begin
      if (i >= r_log.size()) break;
      if (r_log[i].burst != seq[i].burst || r_log[i].beat != seq[i].beat) begin
        fail($sformatf("R beat %0d is beat %0d of burst %0d, expected beat %0d of burst %0d", i,
                       r_log[i].beat, r_log[i].burst, seq[i].beat, seq[i].burst));
        break;
      end
    end
  endtask

  // Mode 1: a one-chunk read of ID 14 completes between the two chunks of a
  // read of ID 8, after the first chunk has been returned. Mode 2: the same,
  // with the read of ID 14 arriving while the first chunk is being returned.
  task automatic rserve_between();
    beat_ref_s seq[$];
    int        a_bi;
    int        a_ti;
    int        c_bi;
    int        c_ti;
    longint    a1_at;
    longint    a2_at;
    longint    c_at;
    int        k7;
    int        kc;
    add_read(8, 64'h1_0000, 15, a_bi, a_ti);
    add_read(14, 64'h2_0000, 0, c_bi, c_ti);
    wait_reads_sent('{a_ti, c_ti});
    send_chunk(a_ti, a1_at);
    if (rserve_mode == 1) repeat (30) @(posedge clk);
    send_chunk(c_ti, c_at);
    repeat (15) @(posedge clk);
    send_chunk(a_ti, a2_at);
    wait_drained(2000);
    expect_beats(seq, a_bi, 0, 7);
    expect_beats(seq, c_bi, 0, 0);
    expect_beats(seq, a_bi, 8, 15);
    check_r_sequence(seq);
    if (rserve_mode == 1) begin
      check_first_r("id14", c_bi, 0, c_at, 3);
    end else begin
      // Only the beats of the chunk in service go ahead
      k7 = r_index(a_bi, 7);
      kc = r_index(c_bi, 0);
      if (k7 < 0 || kc < 0) begin
        fail("R beats of the directed reads missing");
      end else begin
        $display("MEASURE %s id14_after_chunk_end_cycles %0d cpl_to_rvalid_cycles %0d", test_name,
                 r_log[kc].at - r_log[k7].at, r_log[kc].at - c_at);
        if (r_log[k7].at < c_at) fail("first chunk was returned before the read of ID 14 arrived");
        if (r_log[kc].at - r_log[k7].at > 2)
          fail($sformatf("read of ID 14 took %0d cycles after the chunk in service ended",
                         r_log[kc].at - r_log[k7].at));
      end
    end
  endtask

  // Mode 3: reads A and B of ID 8, C and D of ID 14 and E of ID 3. The far
  // side completes A's first chunk, C, B, E, A's second chunk and D. B waits
  // for the end of A, the rest are returned as they arrive.
  task automatic rserve_same_id();
    beat_ref_s seq[$];
    int        bi   [5];
    int        ti   [5];
    longint    at   [6];
    add_read(8, 64'h1_0000, 15, bi[0], ti[0]);
    add_read(8, 64'h3_0000, 3, bi[1], ti[1]);
    add_read(14, 64'h2_0000, 0, bi[2], ti[2]);
    add_read(14, 64'h4_0000, 1, bi[3], ti[3]);
    add_read(3, 64'h5_0000, 1, bi[4], ti[4]);
    wait_reads_sent('{ti[0], ti[1], ti[2], ti[3], ti[4]});
    send_chunk(ti[0], at[0]);
    repeat (30) @(posedge clk);
    send_chunk(ti[2], at[1]);
    repeat (10) @(posedge clk);
    send_chunk(ti[1], at[2]);
    repeat (10) @(posedge clk);
    send_chunk(ti[4], at[3]);
    repeat (10) @(posedge clk);
    send_chunk(ti[0], at[4]);
    repeat (10) @(posedge clk);
    send_chunk(ti[3], at[5]);
    wait_drained(2000);
    expect_beats(seq, bi[0], 0, 7);
    expect_beats(seq, bi[2], 0, 0);
    expect_beats(seq, bi[4], 0, 1);
    expect_beats(seq, bi[0], 8, 15);
    expect_beats(seq, bi[1], 0, 3);
    expect_beats(seq, bi[3], 0, 1);
    check_r_sequence(seq);
    check_first_r("id14", bi[2], 0, at[1], 3);
    check_first_r("id3", bi[4], 0, at[3], 3);
    check_first_r("id8_second_chunk", bi[0], 8, at[4], 3);
    check_first_r("id14_second_read", bi[3], 0, at[5], 3);
  endtask

  // Mode 4: read A of ID 8 gets its first chunk and times out. Read C of ID
  // 14 and read F of ID 5 complete while A waits, read B of ID 8 completes
  // before A's timeout and waits for it. A's remaining beats are SLVERR.
  task automatic rserve_timeout();
    beat_ref_s seq[$];
    int        bi      [4];
    int        ti      [4];
    longint    at      [4];
    longint    late_at;
    int        waited;
    add_read(8, 64'h1_0000, 15, bi[0], ti[0]);
    add_read(8, 64'h3_0000, 1, bi[1], ti[1]);
    add_read(14, 64'h2_0000, 0, bi[2], ti[2]);
    add_read(5, 64'h4_0000, 2, bi[3], ti[3]);
    wait_reads_sent('{ti[0], ti[1], ti[2], ti[3]});
    send_chunk(ti[0], at[0]);
    repeat (30) @(posedge clk);
    send_chunk(ti[2], at[1]);
    repeat (10) @(posedge clk);
    send_chunk(ti[1], at[2]);
    repeat (10) @(posedge clk);
    send_chunk(ti[3], at[3]);
    waited = 0;
    while (!bursts[bi[1]].done && waited < 4 * timeout_cycles + 1000) begin
      @(posedge clk);
      waited++;
    end
    expect_beats(seq, bi[0], 0, 7);
    expect_beats(seq, bi[2], 0, 0);
    expect_beats(seq, bi[3], 0, 2);
    expect_beats(seq, bi[0], 8, 15);
    expect_beats(seq, bi[1], 0, 1);
    check_r_sequence(seq);
    check_first_r("id14", bi[2], 0, at[1], 3);
    check_first_r("id5", bi[3], 0, at[3], 3);
    if (timeouts_seen != 1) fail($sformatf("%0d timeouts, expected 1", timeouts_seen));

    // The rest of A arrives late and releases its tag
    while (longint'(cycle) - txns[ti[0]].sent_at <= longint'(timeout_cycles) * 2 + 60)
      @(posedge clk);
    send_chunk(ti[0], late_at);
    send_chunk(ti[0], late_at);
    wait_drained(2000);
  endtask

  task automatic rserve_directed();
    hold_cpl     = 1;
    np_ready_pct = 100;
    p_ready_pct  = 100;
    b_ready_pct  = 100;
    r_ready_pct  = 100;
    repeat (20) @(posedge clk);
    case (rserve_mode)
      1, 2: rserve_between();
      3: rserve_same_id();
      4: rserve_timeout();
      default: fail($sformatf("unknown rserve mode %0d", rserve_mode));
    endcase
  endtask

  // ===========================================================================
  // Random mix: R order by completion arrival
  // ===========================================================================
  // A read's completion is held when the read issued before it on its ID has
  // not received its last chunk, and is returned after that read. Every
  // other completion is returned whole, after each completion that arrived
  // before it. Reads of a burst that was slow, lost a chunk, was open at a
  // session end or follows such a read on its ID are not checked. A held
  // read counts as released a margin after its release, so a read that
  // arrives close behind one is not checked either.
  localparam int RELEASE_MARGIN = 32;

  task automatic check_r_arrival_order();
    longint rel        [int];
    bit     known      [int];
    int     prev       [int];
    int     last_of_id [int];
    longint last_at    [int];
    bit     clean      [int];
    int     r_at_index [longint];
    int     checked = 0;
    int     held = 0;
    int     prev_end = -1;
    longint prev_cpl_at = -1;
    foreach (r_log[j]) r_at_index[longint'(r_log[j].burst)*4096+r_log[j].beat] = j;

    // Reads whose completions all arrived in time, and their last arrival
    foreach (rd_log[i]) begin
      automatic int t = rd_log[i].txn;
      if (t < 0) continue;
      if (!clean.exists(t)) clean[t] = 1;
      if (!rd_log[i].timed) clean[t] = 0;
      last_at[t] = rd_log[i].at;
    end

    // Release of each read's last entry, in issue order per ID
    foreach (txns[t]) begin
      automatic burst_s bu = bursts[txns[t].burst];
      automatic int p;
      automatic bit ok;
      if (bu.is_write || bu.local_ans) continue;
      p = last_of_id.exists(bu.id) ? last_of_id[bu.id] : -1;
      prev[t] = p;
      last_of_id[bu.id] = t;
      ok = clean.exists(t) && clean[t] && !(bu.slow || bu.lenient || bu.open_at_end)
         && !txns[t].lose && !txns[t].withheld;
      known[t] = ok && (p < 0 || known[p]);
      if (known[t]) begin
        rel[t] = last_at[t];
        if (p >= 0 && rel[p] >= last_at[t]) rel[t] = rel[p] + RELEASE_MARGIN;
      end
    end

    // Completions free of any hold, in arrival order
    foreach (rd_log[i]) begin
      automatic cpl_log_s c = rd_log[i];
      automatic int t = c.txn;
      automatic int p;
      automatic int bi;
      automatic int count;
      automatic int g;
      automatic int k_first;
      automatic int k_last;
      if (t < 0 || !known.exists(t) || !known[t]) continue;
      p = prev[t];
      if (p >= 0 && rel[p] >= c.at) begin
        held++;
        continue;
      end
      bi = txns[t].burst;
      count = txns[t].axlen + 1 - c.first;
      for (int j = i + 1; j < rd_log.size(); j++) begin
        if (rd_log[j].txn == t) begin
          count = rd_log[j].first - c.first;
          break;
        end
      end
      g = 16 * (t - bursts[bi].first_txn) + c.first;
      if (!r_at_index.exists(longint'(bi) * 4096 + g)
          || !r_at_index.exists(longint'(bi) * 4096 + g + count - 1)) begin
        fail($sformatf("R beats of the read completion of cycle %0d missing", c.at));
        continue;
      end
      k_first = r_at_index[longint'(bi)*4096+g];
      k_last  = r_at_index[longint'(bi)*4096+g+count-1];
      checked++;
      if (k_last - k_first != count - 1)
        fail($sformatf("read completion of cycle %0d not returned in one piece", c.at));
      if (k_first < prev_end)
        fail($sformatf("read completion of cycle %0d returned before that of cycle %0d", c.at,
                       prev_cpl_at));
      prev_end = k_last;
      prev_cpl_at = c.at;
    end
    $display("MEASURE %s completions_order_checked %0d held %0d", test_name, checked, held);
    if (checked < 100) fail("too few read completions checked for order");
  endtask

  // ===========================================================================
  // Random mix: latency of each completion that finds its channel idle
  // ===========================================================================
  // R and B are always ready and no stamp waits. A completion is timed when
  // the handshake before its own first R beat or its B on that channel came
  // before the completion's last beat, so that nothing of its channel went
  // ahead of it. It must then reach RVALID or BVALID within the bound,
  // whatever happens on the other channel. Bursts that were open at a session
  // end or came near their timeout, late completions, and writes split into
  // more than one transaction are not timed.
  function automatic bit near(longint at, longint others[$]);
    foreach (others[i]) if (others[i] >= at - 3 && others[i] <= at + 3) return 1;
    return 0;
  endfunction

  task automatic check_mix_latency();
    int checked_r = 0;
    int checked_b = 0;
    int met_r = 0;
    int met_b = 0;
    int worst_r = 0;
    int worst_b = 0;
    foreach (rd_log[i]) begin
      automatic cpl_log_s c = rd_log[i];
      automatic int bi;
      automatic int g;
      automatic int k = -1;
      if (!c.timed) continue;
      bi = txns[c.txn].burst;
      if (bursts[bi].slow || bursts[bi].open_at_end || bursts[bi].local_ans) continue;
      g = 16 * (c.txn - bursts[bi].first_txn) + c.first;
      foreach (r_log[j]) if (k < 0 && r_log[j].burst == bi && r_log[j].beat == g) k = j;
      if (k < 0) begin
        fail($sformatf("no R beat for the read completion of cycle %0d", c.at));
        continue;
      end
      if (k == 0 || r_log[k-1].at < c.at) begin
        automatic int lat = int'(r_log[k].at - c.at);
        checked_r++;
        met_r += int'(near(c.at, wr_eops));
        if (lat > worst_r) worst_r = lat;
        if (lat > 3)
          fail($sformatf(
               "read completion of cycle %0d to its first RVALID took %0d cycles", c.at, lat));
      end
    end
    foreach (wr_log[i]) begin
      automatic cpl_log_s c = wr_log[i];
      automatic int bi;
      automatic int k = -1;
      if (!c.timed) continue;
      bi = txns[c.txn].burst;
      if (bursts[bi].slow || bursts[bi].open_at_end || bursts[bi].local_ans || bursts[bi].ntxn != 1)
        continue;
      foreach (b_log[j]) if (k < 0 && b_log[j].burst == bi) k = j;
      if (k < 0) begin
        fail($sformatf("no B for the write completion of cycle %0d", c.at));
        continue;
      end
      if (k == 0 || b_log[k-1].at < c.at) begin
        automatic int lat = int'(b_log[k].at - c.at);
        checked_b++;
        met_b += int'(near(c.at, rd_eops));
        if (lat > worst_b) worst_b = lat;
        if (lat > 3)
          fail($sformatf("write completion of cycle %0d to its BVALID took %0d cycles", c.at, lat));
      end
    end

    // Timed completions with one of the other direction within three cycles
    $display("MEASURE %s idle_reads_timed %0d near_write %0d worst_cpl_to_rvalid_cycles %0d",
             test_name, checked_r, met_r, worst_r);
    $display("MEASURE %s idle_writes_timed %0d near_read %0d worst_cpl_to_bvalid_cycles %0d",
             test_name, checked_b, met_b, worst_b);
    if (checked_r < 20 || checked_b < 20 || met_r < 10 || met_b < 10)
      fail("too few completions found their channel idle beside one of the other direction");
  endtask

  initial begin
    rst_n = 1'b0;
    hold_cpl = 0;
    watch_lo = 0;
    watch_hi = 0;
    watch_before = 0;
    watch_after = 0;
    watch_id = -1;
    watch_txns = 0;
    watch_late = 0;
    watch_stop = -1;
    watch_msg = 0;
    watch_final = 0;
    session_up = 1'b1;
    session_end = 1'b0;
    aw_valid = 1'b0;
    w_valid = 1'b0;
    ar_valid = 1'b0;
    rd_cpl_valid = 1'b0;
    wr_cpl_valid = 1'b0;
    p_ready = 1'b0;
    np_ready = 1'b0;
    answered_bursts = 0;
    releasing = 0;
    drops_done = 0;
    np_ends = 0;
    np_void = 0;
    void_tag = -1;
    np_first_at = 0;
    np_eop_at = 0;
    p_first_at = 0;
    r_valid_at = 0;
    b_valid_at = 0;
    rd_eop_at = 0;
    wr_eop_at = 0;
    unexpected_sent = 0;
    last_stamp = 0;
    unexpected_seen = 0;
    slverr_seen     = 0;
    decerr_seen     = 0;
    slverr_cycles   = 0;
    decerr_cycles   = 0;
    timeouts_seen = 0;
    p_msgs = 0;
    p_stop = -1;
    np_msgs = 0;
    np_stop = -1;
    #1;
    cpl_timeout = (timeout_cycles > 0) ? TIMEOUT_W'(timeout_cycles) : DEF_CPL_TIMEOUT;
    withheld_left = withhold_count;
    lose_left = lose_count;
    lost_sent = 0;
    bogus_left = bogus_count;
    u_watchdog.set_limit(2000000);
    if (test_name == "session_down") session_up = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (stream_writes > 0) begin
      // 128-byte posted writes back to back, every port ready
      latency_mode = 1;
      p_ready_pct  = 100;
      r_ready_pct  = 100;
      b_ready_pct  = 100;
      repeat (10) @(posedge clk);
      p_slots = 0;
      p_first_at = -1;
      for (int i = 0; i < stream_writes; i++) begin
        make_simple(1, 64'h10000 + 128 * i, 6, 3, '1);
        bursts[$].len = 1;
        bursts[$].data.push_back(bursts[$].data[0] ^ {16{32'h5a5a_0f0f}});
        bursts[$].strb.push_back('1);
        txns.delete(txns.size() - 1);
        split_burst(bursts.size() - 1);
      end
      wait_drained(50000);
      $display("MEASURE %s posted_128B_slots_per_cycle %0.2f", test_name,
               real'(p_slots) / real'(p_last_at - p_first_at + 1));
      if (real'(p_slots) / real'(p_last_at - p_first_at + 1) < 4.0)
        fail("posted write stream below 4 slots a cycle");
    end else if (latency_mode == 2) begin
      measure_chunk_latency();
      wait_drained(20000);
    end else if (latency_mode != 0) begin
      measure_latency();
      wait_drained(20000);
    end else if (test_name == "split_read_cut") begin
      split_read_cut();
    end else if (test_name == "end_at_last_grant") begin
      end_at_last_grant();
    end else if (test_name == "split_write_lost") begin
      split_write_lost();
    end else if (test_name == "split_read_lost") begin
      split_read_lost();
    end else if (cut_mode != 0) begin
      burst_cut();
    end else if (test_name == "unexpected_kinds") begin
      unexpected_kinds();
    end else if (test_name == "posted_held_down") begin
      posted_held_down();
    end else if (test_name == "cut_tag_then_local") begin
      cut_tag_then_local();
    end else if (meet_beats > 0) begin
      cpl_meet();
    end else if (rserve_mode > 0) begin
      rserve_directed();
    end else begin
      for (int i = 0; i < long_reads; i++) make_burst(0, 1);
      for (int i = 0; i < n_writes || i < n_reads; i++) begin
        if (i < n_writes) make_burst(1, 0);
        if (i < n_reads) make_burst(0, 0);
      end
      if (reset_at > 0) begin
        repeat (reset_at) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        bursts.delete();
        txns.delete();
        exp_p.delete();
        exp_npw.delete();
        exp_rd.delete();
        np_open.delete();
        rd_order.delete();
        wr_order.delete();
        aw_todo.delete();
        w_todo.delete();
        ar_todo.delete();
        foreach (tag_busy[t]) tag_busy[t] = 0;
        answered_bursts = 0;
        for (int i = 0; i < n_writes / 4; i++) begin
          make_burst(1, 0);
          make_burst(0, 0);
        end
        // Valid in the first cycle after reset
        @(negedge clk);
        releasing = 1;
        @(posedge clk);
        rst_n <= 1'b1;
        @(negedge clk);
        releasing = 0;
      end
      for (int d = 0; d < session_drops; d++) begin
        repeat (300 + $urandom % 800) @(posedge clk);
        end_session();
        repeat (20 + $urandom % 100) @(posedge clk);
        session_up <= 1'b1;
      end
      wait_drained(200000);
      if (test_name inside {"cpl_mix_latency", "cpl_mix_latency_end"}) check_mix_latency();
      if (order_check != 0) check_r_arrival_order();
      if (test_name == "session_down") begin
        foreach (bursts[i])
        if (!bursts[i].local_ans) fail("burst carried while the session is down");
      end
    end

    repeat (50) @(posedge clk);
    if (exp_p.size() != 0) fail($sformatf("%0d P messages never sent", exp_p.size()));
    if (exp_npw.size() != 0 || exp_rd.size() != 0) begin
      fail($sformatf("%0d NP write and %0d read messages never sent", exp_npw.size(), exp_rd.size()
           ));
      foreach (exp_rd[i])
      $display(
          "INFO read never sent: txn %0d burst %0d local %0d done %0d",
          exp_rd[i],
          txns[exp_rd[i]].burst,
          bursts[txns[exp_rd[i]].burst].local_ans,
          bursts[txns[exp_rd[i]].burst].done
      );
      foreach (exp_npw[i])
      $display(
          "INFO write never sent: txn %0d burst %0d local %0d done %0d",
          exp_npw[i].txn,
          txns[exp_npw[i].txn].burst,
          bursts[txns[exp_npw[i].txn].burst].local_ans,
          bursts[txns[exp_npw[i].txn].burst].done
      );
    end
    if (unexpected_seen != unexpected_sent) begin
      fail($sformatf(
           "%0d unexpected completions counted, %0d sent", unexpected_seen, unexpected_sent));
    end
    if (withhold_count > 0 && timeouts_seen < withhold_count) begin
      fail($sformatf("%0d timeouts for %0d withheld completions", timeouts_seen, withhold_count));
    end
    // A session end answers lost completions before the timer does
    if (drops_done == 0 && timeouts_seen < lost_sent) begin
      fail($sformatf("%0d timeouts for %0d lost completions", timeouts_seen, lost_sent));
    end
    if (slverr_seen != slverr_cycles || decerr_seen != decerr_cycles) begin
      fail($sformatf("%0d SLVERR and %0d DECERR events for %0d and %0d error answers",
                     slverr_seen, decerr_seen, slverr_cycles, decerr_cycles));
    end
    if (tags_used != 0) fail($sformatf("%0d tags still used at the end", tags_used));
    if (busy) fail("unit still busy at the end");
    $display("INFO %s: %0d bursts, %0d cycles, %0d timeouts, %0d unexpected", test_name,
             bursts.size(), cycle, timeouts_seen, unexpected_seen);
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
