// =============================================================================
// tb_tl_cpl.sv : Completer unit testbench
// =============================================================================

module tb_tl_cpl;
  import pyl_tl_pkg::*;

  localparam int unsigned MAX_OUT = 64;
  localparam int unsigned PAGE_SLVERR = 4'hE;
  localparam int unsigned PAGE_DECERR = 4'hF;

  // ===========================================================================
  // Transactions
  // ===========================================================================
  class txn_c;
    int        idx;
    bit        is_read;
    bit        posted;
    bit        stale;
    bit        done;
    int        tag;
    int        id;
    bit        relaxed;
    int        stamp;
    longint    addr;
    int        len;
    int        size;
    int        burst;
    int        cache;
    int        prot;
    int        qos;
    byte       data        [16] [64];
    bit        strb        [16] [64];
    byte       exp_data    [16] [64];
    int        exp_resp    [16];
    bit        got         [16];
    longint    r_cycle     [16];
    int        r_order     [16];
    int        next_cpl;
    int        bresp;
    bit        bdone;
    longint    offer_cycle;
    msg_beat_t beats       [ $];
  endclass

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = '0;
  always_ff @(posedge clk) cycle <= cycle + 64'd1;

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  // ===========================================================================
  // Unit under test on its gated clock
  // ===========================================================================
  logic                      aw_valid;
  logic                      aw_ready;
  axi_ax_t                   aw;
  logic                      w_valid;
  logic                      w_ready;
  axi_w_t                    w;
  logic                      b_valid;
  logic                      b_ready;
  axi_b_t                    b;
  logic                      ar_valid;
  logic                      ar_ready;
  axi_ax_t                   ar;
  logic                      r_valid;
  logic                      r_ready;
  axi_r_t                    r;
  logic                      p_valid;
  logic                      p_ready;
  msg_beat_t                 p_beat;
  logic                      np_valid;
  logic                      np_ready;
  msg_beat_t                 np_beat;
  logic                      cpl_valid;
  logic                      cpl_ready;
  msg_beat_t                 cpl_beat;
  logic        [STAMP_W-1:0] p_done;
  logic                      session_end;
  logic                      idle;
  logic        [        7:0] outstanding;
  cpl_events_t               events;
  logic                      busy;
  logic                      unit_clk;

  pyl_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (busy | p_valid | np_valid | b_valid | r_valid | session_end | ~rst_n),
      .test_en_i(1'b0),
      .gclk_o   (unit_clk)
  );

  pyl_tl_cpl u_dut (
      .clk_i        (unit_clk),
      .rst_ni       (rst_n),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (aw_ready),
      .aw_o         (aw),
      .w_valid_o    (w_valid),
      .w_ready_i    (w_ready),
      .w_o          (w),
      .b_valid_i    (b_valid),
      .b_ready_o    (b_ready),
      .b_i          (b),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready),
      .ar_o         (ar),
      .r_valid_i    (r_valid),
      .r_ready_o    (r_ready),
      .r_i          (r),
      .p_valid_i    (p_valid),
      .p_ready_o    (p_ready),
      .p_beat_i     (p_beat),
      .np_valid_i   (np_valid),
      .np_ready_o   (np_ready),
      .np_beat_i    (np_beat),
      .cpl_valid_o  (cpl_valid),
      .cpl_ready_i  (cpl_ready),
      .cpl_beat_o   (cpl_beat),
      .p_done_o     (p_done),
      .session_end_i(session_end),
      .idle_o       (idle),
      .outstanding_o(outstanding),
      .events_o     (events),
      .busy_o       (busy)
  );

  // ===========================================================================
  // Test configuration
  // ===========================================================================
  string test_name;
  string mode;
  int    seed;
  int    n_txn;
  int    pct_read;
  int    pct_posted;
  int    pct_relaxed;
  int    pct_sparse;
  int    pct_err;
  int    pct_gap;
  int    pct_aw_ready;
  int    pct_w_ready;
  int    pct_ar_ready;
  int    pct_cpl_ready;
  int    b_lat_max;
  int    r_lat_max;
  int    pct_r_switch;
  int    n_ids;
  int    max_size;
  bit    one_at_a_time;
  bit    shape_128;
  int    session_end_at;
  int    quick_ends;
  int    reset_at;
  int    errors;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, msg);
    if (errors > 10) $finish;
  endtask

  // ===========================================================================
  // AXI4 address rules
  // ===========================================================================
  function automatic longint beat_addr(input txn_c t, input int n);
    longint bytes;
    longint aligned;
    longint wrap_bytes;
    longint lower;
    bytes   = 64'd1 << t.size;
    aligned = t.addr & ~(bytes - 1);
    if (t.burst == BURST_FIXED) return t.addr;
    if (t.burst == BURST_INCR) return (n == 0) ? t.addr : aligned + n * bytes;
    wrap_bytes = bytes * (t.len + 1);
    lower      = t.addr & ~(wrap_bytes - 1);
    return lower + ((t.addr - lower + n * bytes) % wrap_bytes);
  endfunction

  function automatic int page_resp(input longint a);
    int page;
    page = int'((a >> 12) & 15);
    if (page == PAGE_SLVERR) return RESP_SLVERR;
    if (page == PAGE_DECERR) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // ===========================================================================
  // Memories: the fabric's and the reference
  // ===========================================================================
  byte mem    [longint];
  byte ref_mem[longint];

  function automatic byte mem_rd(input longint a);
    return mem.exists(a) ? mem[a] : byte'(a * 7 + 3);
  endfunction

  function automatic byte ref_rd(input longint a);
    return ref_mem.exists(a) ? ref_mem[a] : byte'(a * 7 + 3);
  endfunction

  // Reference: the write as the requesting manager meant it
  task automatic ref_apply(input txn_c t);
    longint base;
    if (page_resp(t.addr) != RESP_OKAY) return;
    for (int n = 0; n <= t.len; n++) begin
      base = beat_addr(t, n) & ~((64'd1 << t.size) - 1);
      for (int i = 0; i < (1 << t.size); i++) begin
        if (t.strb[n][i]) ref_mem[base+i] = t.data[n][i];
      end
    end
  endtask

  // ===========================================================================
  // Generator, in the receiver's role
  // ===========================================================================
  txn_c all_txn        [ $];
  txn_c p_pend         [ $];
  txn_c np_pend        [ $];
  txn_c tag_owner      [64];
  int   posted_arrived;
  int   generated;

  function automatic int chunk_beats_of(input int size);
    return (size <= 4) ? 8 : (size == 5) ? 4 : 2;
  endfunction

  function automatic int slots_per_beat(input int size);
    return (size <= 4) ? 1 : (1 << (size - 4));
  endfunction

  function automatic slot_t make_hdr(input txn_c t, input msg_type_e mtype, input int slots,
                                     input int first, input int nb, input bit last, input bit sb);
    req_hdr_t h;
    h                = '0;
    h.common.len     = 4'(slots - 1);
    h.common.mtype   = mtype;
    h.common.tag     = 8'(t.tag);
    h.common.id      = 16'(t.id);
    h.common.beat    = 4'(first);
    h.common.nbeats  = 5'(nb);
    h.common.last    = last;
    h.common.strb    = sb;
    h.common.relaxed = t.relaxed;
    h.common.qos     = 4'(t.qos);
    if (mtype == MSG_P_WR || mtype == MSG_NP_WR || mtype == MSG_NP_RD) begin
      h.axlen = 4'(t.len);
      h.size  = 3'(t.size);
      h.burst = 2'(t.burst);
      h.cache = 4'(t.cache);
      h.prot  = 3'(t.prot);
      h.addr  = 64'(t.addr);
    end
    if (mtype == MSG_NP_RD) begin
      h.common.beat   = '0;
      h.common.nbeats = '0;
      h.common.last   = 1'b0;
    end
    return slot_t'(h);
  endfunction

  // Messages of a transaction: the header beside up to four slots, then up to
  // four slots a beat
  task automatic build_msgs(input txn_c t);
    slot_t              slots     [$];
    msg_beat_t          mb;
    int                 bpc;
    int                 spb;
    int                 first;
    int                 nb;
    logic      [ 127:0] mask;
    logic      [1023:0] bytes;
    bit                 need_strb;
    msg_type_e          mtype;
    t.beats.delete();
    if (t.is_read) begin
      mb       = '0;
      mb.hdr   = make_hdr(t, MSG_NP_RD, 1, 0, 0, 0, 0);
      mb.count = 3'd0;
      mb.sop   = 1'b1;
      mb.eop   = 1'b1;
      mb.stamp = 16'(t.stamp);
      t.beats.push_back(mb);
      return;
    end
    bpc = chunk_beats_of(t.size);
    spb = slots_per_beat(t.size);
    for (first = 0; first <= t.len; first += bpc) begin
      nb        = (t.len + 1 - first < bpc) ? t.len + 1 - first : bpc;
      mask      = '0;
      bytes     = '0;
      need_strb = 1'b0;
      for (int j = 0; j < nb; j++) begin
        for (int i = 0; i < (1 << t.size); i++) begin
          bytes[(j*spb*16+i)*8+:8] = t.data[first+j][i];
          mask[j*spb*16+i]         = t.strb[first+j][i];
          if (!t.strb[first+j][i]) need_strb = 1'b1;
        end
      end
      if (first == 0) mtype = t.posted ? MSG_P_WR : MSG_NP_WR;
      else mtype = t.posted ? MSG_P_DATA : MSG_NP_DATA;
      slots.delete();
      slots.push_back(
          make_hdr(
          t, mtype, 1 + int'(need_strb) + nb * spb, first, nb, first + nb > t.len, need_strb));
      if (need_strb) slots.push_back(slot_t'(mask));
      for (int s = 0; s < nb * spb; s++) slots.push_back(bytes[s*128+:128]);
      for (int s = 1; s < slots.size(); s += 4) begin
        mb = '0;
        if (s == 1) mb.hdr = slots[0];
        for (int k = 0; k < 4 && s + k < slots.size(); k++) begin
          mb.slots[k] = slots[s+k];
          mb.count    = 3'(k + 1);
        end
        mb.sop   = (s == 1);
        mb.eop   = (s + 4 >= slots.size());
        mb.stamp = t.posted ? '0 : 16'(t.stamp);
        t.beats.push_back(mb);
      end
    end
  endtask

  function automatic int free_tag();
    for (int k = 0; k < 64; k++) begin
      if (tag_owner[k] == null) return k;
    end
    return -1;
  endfunction

  // A random transaction of any burst type, size and length up to 16
  task automatic gen_txn();
    txn_c   t;
    int     tag;
    longint bytes;
    longint page;
    longint span;
    int     lens  [4];
    t = new();
    t.is_read = ($urandom_range(99) < pct_read);
    t.posted = !t.is_read && ($urandom_range(99) < pct_posted);
    if (!t.posted) begin
      tag = free_tag();
      if (tag < 0) return;
      t.tag = tag;
      tag_owner[tag] = t;
    end else begin
      t.tag = 0;
    end
    t.idx     = generated++;
    t.id      = $urandom_range(n_ids - 1);
    t.relaxed = ($urandom_range(99) < pct_relaxed);
    t.stamp   = posted_arrived;
    t.size    = $urandom_range(max_size);
    t.burst   = $urandom_range(2);
    lens      = '{1, 3, 7, 15};
    t.len     = (t.burst == BURST_WRAP) ? lens[$urandom_range(3)] : $urandom_range(15);
    if (shape_128) begin
      t.size  = 6;
      t.burst = BURST_INCR;
      t.len   = 1;
    end
    t.cache = t.posted ? ($urandom_range(7) * 2 + 1) : ($urandom_range(7) * 2);
    t.prot  = $urandom_range(7);
    t.qos   = $urandom_range(15);
    bytes   = 64'd1 << t.size;
    if ($urandom_range(99) < pct_err) page = $urandom_range(1) ? PAGE_SLVERR : PAGE_DECERR;
    else page = $urandom_range(3);
    page   = page + 64'h1234_0000_0 * longint'($urandom_range(1));
    span   = (t.burst == BURST_FIXED) ? bytes : bytes * (t.len + 1);
    t.addr = (page << 12) + $urandom_range(4095);
    t.addr = t.addr & ~(bytes - 1);
    if (t.burst == BURST_INCR && $urandom_range(3) == 0) t.addr += $urandom_range(int'(bytes) - 1);
    if (shape_128) t.addr = t.addr & ~64'd127;
    if ((t.addr & 4095) + span > 4096) t.addr = (page << 12) + 4096 - span;
    if (t.burst == BURST_INCR && ((t.addr & ~(bytes - 1)) & 4095) + span > 4096) begin
      t.addr = (page << 12) + 4096 - span;
    end
    for (int n = 0; n <= t.len; n++) begin
      for (int i = 0; i < 64; i++) begin
        t.data[n][i] = byte'($urandom);
        t.strb[n][i] = (i < int'(bytes));
        if (t.burst == BURST_INCR && n == 0 && i < int'(t.addr & (bytes - 1))) t.strb[n][i] = 0;
        if ($urandom_range(99) < pct_sparse && $urandom_range(3) == 0) t.strb[n][i] = 0;
        if (!t.strb[n][i] || i >= int'(bytes)) t.data[n][i] = 0;
      end
      t.got[n] = 0;
    end
    if (t.posted) posted_arrived++;
    build_msgs(t);
    all_txn.push_back(t);
    if (t.posted) p_pend.push_back(t);
    else np_pend.push_back(t);
  endtask

  // ===========================================================================
  // Offers on p and np, and the reset
  // ===========================================================================
  txn_c p_cur;
  int   p_pos;
  txn_c np_cur;
  int   np_pos;
  bit   np_stop;
  int   hold_reset;
  bit   gen_on;
  int   offered_p;
  int   offered_np;
  int   first_offers;
  int   late_offers;

  initial begin
    rst_n          = 1'b0;
    p_valid        = 1'b0;
    np_valid       = 1'b0;
    p_beat         = '0;
    np_beat        = '0;
    hold_reset     = 4;
    np_stop        = 0;
    gen_on         = 1;
    generated      = 0;
    posted_arrived = 0;
    errors         = 0;
    cpl_seen       = 0;
    r_count        = 0;
    first_offers   = 0;
    late_offers    = 0;
    offered_p      = 0;
    offered_np     = 0;
  end

  // A transaction goes out whole once started, with random gaps
  always @(posedge clk) begin
    bit rst_next;
    bit force_offer;
    bit late_offer;
    int old_pend;
    rst_next    = (hold_reset == 0);
    force_offer = !rst_n && rst_next;
    if (force_offer) release_cycle = cycle + 1;
    if (hold_reset > 0) hold_reset--;
    rst_n <= rst_next;
    if (!rst_next) begin
      p_valid  <= 1'b0;
      np_valid <= 1'b0;
      p_cur  = null;
      np_cur = null;
      p_pend.delete();
      np_pend.delete();
      for (int k = 0; k < 64; k++) tag_owner[k] = null;
      posted_arrived = 0;
    end else begin
      old_pend = np_pend.size();
      if (gen_on && generated < n_txn && p_pend.size() + np_pend.size() < 6) gen_txn();

      if (p_valid && p_ready) begin
        if (p_pos == 0) p_issue.push_back(p_cur);
        p_pos++;
      end
      if (p_cur != null && p_pos == p_cur.beats.size()) p_cur = null;
      if (!p_valid || p_ready) begin
        p_valid <= 1'b0;
        if (p_cur == null && p_pend.size() > 0 && (!one_at_a_time || quiet())) begin
          p_cur = p_pend.pop_front();
          p_pos = 0;
          p_cur.offer_cycle = -1;
          offered_p++;
        end
        if (p_cur != null && ($urandom_range(
                99
            ) >= pct_gap || p_pos > 0 && one_at_a_time || force_offer)) begin
          if (force_offer) first_offers++;
          p_valid <= 1'b1;
          p_beat  <= p_cur.beats[p_pos];
          if (p_cur.offer_cycle < 0) p_cur.offer_cycle = cycle + 1;
        end
      end

      if (np_valid && np_ready) begin
        if (np_pos == 0) begin
          np_order.push_back(np_cur);
          if (np_cur.is_read) npr_issue.push_back(np_cur);
          else npw_issue.push_back(np_cur);
        end
        np_pos++;
      end
      if (np_cur != null && np_pos == np_cur.beats.size()) np_cur = null;

      // The receiver flushes a request not yet offered at a session end,
      // unless it loaded it into its output register in that cycle
      late_offer = 0;
      if (session_end && !(np_valid && !np_ready) && (np_cur == null || np_pos == 0)) begin
        if (np_cur == null && old_pend > 0) begin
          np_cur = np_pend.pop_front();
          np_pos = 0;
          np_cur.offer_cycle = -1;
        end
        if (np_cur != null && $urandom_range(3) == 0) begin
          np_cur = null;
        end else if (np_cur != null) begin
          late_offer = 1;
          late_offers++;
        end
      end

      if (!np_valid || np_ready) begin
        np_valid <= 1'b0;
        if (np_cur == null && np_pend.size() > 0 && !np_stop
            && (!one_at_a_time || quiet() && p_cur == null)) begin
          np_cur = np_pend.pop_front();
          np_pos = 0;
          np_cur.offer_cycle = -1;
          offered_np++;
        end
        if (np_cur != null && ($urandom_range(
                99
            ) >= pct_gap || np_pos > 0 && one_at_a_time || force_offer || late_offer)) begin
          if (force_offer) first_offers++;
          np_valid <= 1'b1;
          np_beat  <= np_cur.beats[np_pos];
          if (np_cur.offer_cycle < 0) np_cur.offer_cycle = cycle + 1;
        end
      end
    end
  end

  // ===========================================================================
  // AXI4 memory model
  // ===========================================================================
  typedef struct {
    txn_c   t;
    int     beat;
    longint due;
  } rd_state_t;

  txn_c      p_issue       [$];
  txn_c      npw_issue     [$];
  txn_c      npr_issue     [$];
  txn_c      np_order      [$];
  txn_c      aw_list       [$];
  int        aw_wbeat;
  axi_w_t    w_buf         [$];
  txn_c      b_list        [$];
  longint    b_due         [$];
  rd_state_t rd_list       [$];
  int        rd_out;
  int        wr_out;
  int        posted_b;
  int        p_failed_exp;
  int        p_failed_seen;
  int        r_count;
  txn_c      r_log         [$];
  int        last_rid;
  bit        aw_seen;
  bit        ar_seen;
  int        lat_ax_max;
  int        lat_cpl_max;
  int        lat_cpl_all;
  int        lat_ax_reset;
  longint    release_cycle;
  int        w_beats;
  longint    w_first;
  longint    w_last;
  int        r_beats;
  longint    r_first;
  longint    r_last;

  // Fields of a request as it must reach the port
  function automatic bit ax_match(input axi_ax_t ax, input txn_c t, input bit is_aw);
    return ax.addr == 64'(t.addr) && ax.len == 8'(t.len) && ax.size == 3'(t.size)
        && ax.burst == 2'(t.burst) && ax.lock == 1'b0 && ax.cache == 4'(t.cache)
        && ax.prot == 3'(t.prot) && ax.qos == 4'(t.qos) && ax.relaxed == t.relaxed
        && ax.id == (is_aw ? 16'd0 : 16'(t.id));
  endfunction

  function automatic bit ax_legal(input axi_ax_t ax);
    longint bytes;
    longint aligned;
    bytes   = 64'd1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    if (ax.burst == 2'd3 || ax.size > 3'd6 || ax.len > 8'd15) return 0;
    if (ax.burst == BURST_WRAP) begin
      if (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || ax.addr != aligned) return 0;
    end
    if (ax.burst == BURST_INCR && (aligned & 4095) + bytes * (ax.len + 1) > 4096) return 0;
    return 1;
  endfunction

  function automatic bit quiet();
    return !aw_valid && !ar_valid && !cpl_valid && !p_valid && !np_valid && rd_list.size() == 0
        && b_list.size() == 0 && aw_list.size() == 0 && idle;
  endfunction

  // An NP request may go only after the posted writes before it have their B
  task automatic check_np_issue(input txn_c t);
    if (np_order.size() == 0 || np_order[0] != t) begin
      fail($sformatf("NP transaction %0d issued out of NP order", t.idx));
    end else begin
      void'(np_order.pop_front());
    end
    if (!t.relaxed && posted_b < t.stamp) begin
      fail($sformatf(
           "NP transaction %0d issued with %0d of %0d earlier posted B", t.idx, posted_b, t.stamp));
    end
    note_ax_latency(t);
  endtask

  // The skid readies rise at the first edge after reset, so an offer in the
  // first cycle after reset is measured apart.
  task automatic note_ax_latency(input txn_c t);
    int lat;
    lat = int'(longint'(cycle) - t.offer_cycle);
    if (!one_at_a_time) return;
    if (t.offer_cycle == release_cycle) begin
      if (lat > lat_ax_reset) lat_ax_reset = lat;
    end else if (lat > lat_ax_max) begin
      lat_ax_max = lat;
    end
  endtask

  axi_ax_t   aw_hold;
  axi_ax_t   ar_hold;
  axi_w_t    w_hold;
  bit        aw_wait;
  bit        ar_wait;
  bit        w_wait;
  bit        b_wait;
  bit        r_wait;
  axi_b_t    b_hold;
  axi_r_t    r_hold;
  bit        cpl_wait;
  msg_beat_t cpl_hold;

  always @(posedge clk) begin
    txn_c t;
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      ar_ready <= 1'b0;
      b_valid  <= 1'b0;
      r_valid  <= 1'b0;
      aw_seen = 0;
      ar_seen = 0;
      aw_wait = 0;
      ar_wait = 0;
      w_wait  = 0;
      b_wait  = 0;
      r_wait  = 0;
      aw_list.delete();
      w_buf.delete();
      b_list.delete();
      b_due.delete();
      rd_list.delete();
      p_issue.delete();
      npw_issue.delete();
      npr_issue.delete();
      np_order.delete();
      aw_wbeat = 0;
      r_log.delete();
      p_failed_seen = 0;
      p_failed_exp = 0;
      ref_mem = mem;
      rd_out = 0;
      wr_out = 0;
      posted_b = 0;
    end else begin
      // Handshake stability on the unit's outputs
      if (aw_wait && (!aw_valid || aw != aw_hold)) fail("AW changed before AWREADY");
      if (ar_wait && (!ar_valid || ar != ar_hold)) fail("AR changed before ARREADY");
      if (w_wait && (!w_valid || w != w_hold)) fail("W changed before WREADY");
      aw_wait = aw_valid && !aw_ready;
      ar_wait = ar_valid && !ar_ready;
      w_wait  = w_valid && !w_ready;
      aw_hold = aw;
      ar_hold = ar;
      w_hold  = w;

      // New write request, mapped to the next posted or non-posted write
      if (aw_valid && !aw_seen) begin
        aw_seen = 1;
        if (!ax_legal(aw)) fail("illegal AW burst");
        if (aw.cache[0] && p_issue.size() > 0) begin
          t = p_issue.pop_front();
        end else if (!aw.cache[0] && npw_issue.size() > 0) begin
          t = npw_issue.pop_front();
          check_np_issue(t);
        end else begin
          t = null;
          fail("AW without a matching request");
        end
        if (t != null) begin
          if (!ax_match(aw, t, 1)) fail($sformatf("AW fields of transaction %0d differ", t.idx));
          if ($test$plusargs("trace"))
            $display(
                "%0d AW txn %0d posted %0d lat %0d",
                cycle,
                t.idx,
                t.posted,
                longint'(cycle) - t.offer_cycle
            );
          if (t.posted) note_ax_latency(t);
          ref_apply(t);
          aw_list.push_back(t);
          wr_out++;
          if (wr_out > MAX_OUT) fail("more than 64 writes outstanding");
        end
      end
      if (aw_valid && aw_ready) aw_seen = 0;

      // New read request
      if (ar_valid && !ar_seen) begin
        ar_seen = 1;
        if (!ax_legal(ar)) fail("illegal AR burst");
        if (npr_issue.size() == 0) begin
          fail("AR without a matching request");
        end else begin
          t = npr_issue.pop_front();
          if ($test$plusargs("trace"))
            $display(
                "%0d AR txn %0d tag %0d id %0d len %0d lat %0d",
                cycle,
                t.idx,
                t.tag,
                t.id,
                t.len,
                longint'(cycle) - t.offer_cycle
            );
          check_np_issue(t);
          if (!ax_match(ar, t, 0)) fail($sformatf("AR fields of transaction %0d differ", t.idx));
          rd_list.push_back('{t: t, beat: 0, due: cycle + 2 + $urandom_range(r_lat_max)});
          rd_out++;
          if (rd_out > MAX_OUT) fail("more than 64 reads outstanding");
        end
      end
      if (ar_valid && ar_ready) ar_seen = 0;

      // Rates over the span from the first to the last beat
      if (w_valid && w_ready) begin
        if (w_beats == 0) w_first = cycle;
        w_last = cycle;
        w_beats++;
      end
      if (r_valid && r_ready) begin
        if (r_beats == 0) r_first = cycle;
        r_last = cycle;
        r_beats++;
      end

      // Write data, placed on the lanes of each beat's address
      if (w_valid && w_ready) w_buf.push_back(w);
      while (w_buf.size() > 0 && aw_list.size() > 0) begin
        axi_w_t wb;
        longint ba;
        longint base;
        longint lo;
        logic [63:0] allowed;
        wb = w_buf.pop_front();
        t = aw_list[0];
        ba = beat_addr(t, aw_wbeat);
        base = ba & ~((64'd1 << t.size) - 1);
        lo = ba & 63;
        allowed = '0;
        for (int l = 0; l < 64; l++) begin
          if (l >= int'(base & 63) && l < int'(base & 63) + (1 << t.size) && l >= int'(lo))
            allowed[l] = 1;
        end
        if ((wb.strb & ~allowed) != '0)
          fail($sformatf("WSTRB outside the lanes of beat %0d", aw_wbeat));
        if (wb.last != (aw_wbeat == t.len)) fail("WLAST wrong");
        if (page_resp(t.addr) == RESP_OKAY) begin
          for (int l = 0; l < 64; l++) begin
            if (wb.strb[l]) mem[(ba&~64'd63)+l] = wb.data[l*8+:8];
          end
        end
        aw_wbeat++;
        if (aw_wbeat > t.len) begin
          void'(aw_list.pop_front());
          aw_wbeat = 0;
          b_list.push_back(t);
          b_due.push_back(cycle + 1 + $urandom_range(b_lat_max));
        end
      end

      // Write responses, in order because every AWID is 0
      if (b_valid && b_ready) begin
        t = b_list.pop_front();
        void'(b_due.pop_front());
        t.bdone = 1;
        wr_out--;
        if (t.posted) begin
          posted_b++;
          if (t.bresp != RESP_OKAY) p_failed_exp++;
        end
      end
      if (!b_valid || b_ready) begin
        b_valid <= 1'b0;
        if (b_list.size() > 0 && (b_valid && b_ready ? b_list.size() > 0 : 1)) begin
          if (longint'(cycle) >= b_due[0]) begin
            b_list[0].bresp = page_resp(b_list[0].addr);
            b_valid <= 1'b1;
            b       <= '{id: '0, resp: 2'(b_list[0].bresp)};
          end
        end
      end

      // Read data, reordered and interleaved across IDs
      if (r_valid && r_ready) begin
        int k;
        k = -1;
        foreach (rd_list[i]) if (k < 0 && rd_list[i].t == r_log[r_log.size()-1]) k = i;
        t = rd_list[k].t;
        if ($test$plusargs("trace"))
          $display(
              "%0d R txn %0d tag %0d id %0d beat %0d", cycle, t.idx, t.tag, t.id, rd_list[k].beat
          );
        t.got[rd_list[k].beat] = 1;
        t.r_cycle[rd_list[k].beat] = cycle;
        t.r_order[rd_list[k].beat] = r_log.size() - 1;
        rd_list[k].beat++;
        r_count++;
        if (rd_list[k].beat > t.len) begin
          rd_list.delete(k);
          rd_out--;
        end
      end
      if (!r_valid || r_ready) begin
        int pick;
        int cands[$];
        r_valid <= 1'b0;
        pick = -1;
        cands.delete();
        // Only the oldest read of each ID may send
        foreach (rd_list[i]) begin
          bit older;
          older = 0;
          for (int j = 0; j < i; j++) if (rd_list[j].t.id == rd_list[i].t.id) older = 1;
          if (!older && longint'(cycle) >= rd_list[i].due) cands.push_back(i);
        end
        foreach (cands[i]) begin
          if (rd_list[cands[i]].t.id == last_rid && rd_list[cands[i]].beat > 0 && $urandom_range(
                  99
              ) >= pct_r_switch)
            pick = cands[i];
        end
        if (pick < 0 && cands.size() > 0) pick = cands[$urandom_range(cands.size()-1)];
        if (pick >= 0 && $urandom_range(99) >= pct_gap / 2) begin
          axi_r_t rb;
          longint ba;
          longint base;
          t    = rd_list[pick].t;
          ba   = beat_addr(t, rd_list[pick].beat);
          base = ba & ~((64'd1 << t.size) - 1);
          for (int l = 0; l < 16; l++) rb.data[l*32+:32] = $urandom;
          for (int i = 0; i < (1 << t.size); i++) begin
            rb.data[(int'(base&63)+i)*8+:8]   = mem_rd(base + i);
            t.exp_data[rd_list[pick].beat][i] = mem_rd(base + i);
          end
          rb.id = 16'(t.id);
          rb.resp = 2'(page_resp(ba));
          rb.last = rd_list[pick].beat == t.len;
          t.exp_resp[rd_list[pick].beat] = page_resp(ba);
          r_valid <= 1'b1;
          r       <= rb;
          r_log.push_back(t);
          last_rid = t.id;
        end
      end

      aw_ready <= ($urandom_range(99) < pct_aw_ready);
      w_ready  <= ($urandom_range(99) < pct_w_ready);
      ar_ready <= ($urandom_range(99) < pct_ar_ready);
    end
  end

  // ===========================================================================
  // Completion checker, in the transmitter's role
  // ===========================================================================
  slot_t  msg_slots [$];
  int     msg_beats;
  bit     in_msg;
  int     cpl_seen;
  longint sop_cycle;
  bit     sop_new;
  bit     allow_msg;
  bit     after_end;

  // Oldest incomplete read of an ID, by issue order
  function automatic txn_c oldest_read(input int id);
    foreach (all_txn[i]) begin
      if (all_txn[i].is_read && !all_txn[i].done && !all_txn[i].stale && all_txn[i].id == id
          && all_txn[i].offer_cycle != 0)
        return all_txn[i];
    end
    return null;
  endfunction

  task automatic check_cpl(input slot_t slots[$]);
    cpl_hdr_t h;
    txn_c     t;
    int       spb;
    int       nb;
    int       first;
    h = cpl_hdr_t'(slots[0]);
    if ($test$plusargs("trace"))
      $display(
          "%0d CPL type %0d tag %0d id %0d beat %0d nbeats %0d last %0d",
          cycle,
          h.common.mtype,
          h.common.tag,
          h.common.id,
          h.common.beat,
          h.common.nbeats,
          h.common.last
      );
    if (int'(h.common.len) + 1 != slots.size()) fail("completion LEN differs from its slots");
    if (h.common.tag >= 64 || tag_owner[h.common.tag] == null) begin
      fail($sformatf("completion for tag %0d, which is not outstanding", h.common.tag));
      return;
    end
    t = tag_owner[h.common.tag];
    if (h.common.id != 16'(t.id) || h.common.relaxed != t.relaxed || h.common.strb) begin
      fail($sformatf("completion header fields of transaction %0d", t.idx));
    end
    if (h.common.mtype == MSG_CPL_WR) begin
      if (t.is_read || !t.bdone) fail($sformatf("CPL_WR for transaction %0d unexpected", t.idx));
      if (h.resp != 32'(t.bresp)) fail($sformatf("CPL_WR resp of transaction %0d", t.idx));
      if (h.common.beat != 0 || h.common.nbeats != 0 || !h.common.last || slots.size() != 1) begin
        fail("CPL_WR fields");
      end
      t.done = 1;
      tag_owner[t.tag] = null;
      return;
    end
    if (h.common.mtype != MSG_CPL_RD || !t.is_read) begin
      fail($sformatf("completion type %0d for transaction %0d", h.common.mtype, t.idx));
      return;
    end
    if (oldest_read(t.id) != t)
      fail($sformatf("read %0d completed before an older one of its ID", t.idx));
    spb   = slots_per_beat(t.size);
    nb    = int'(h.common.nbeats);
    first = int'(h.common.beat);
    if (first != t.next_cpl)
      fail($sformatf("read %0d chunk starts at beat %0d, not %0d", t.idx, first, t.next_cpl));
    if (nb < 1 || nb * spb > 8 || first + nb - 1 > t.len) begin
      fail($sformatf("read %0d chunk of %0d beats", t.idx, nb));
      return;
    end
    if (slots.size() != 1 + nb * spb) fail("CPL_RD length");
    if (h.common.last != (first + nb - 1 == t.len)) fail("CPL_RD LAST");
    for (int j = 0; j < nb; j++) begin
      int n;
      n = first + j;
      if (!t.got[n]) begin
        fail($sformatf(
             "read %0d beat %0d completed before its R beat (chunk %0d+%0d, len %0d, size %0d, burst %0d, id %0d)",
             t.idx,
             n,
             first,
             nb,
             t.len,
             t.size,
             t.burst,
             t.id
             ));
      end
      if (h.resp[2*j+:2] != 2'(t.exp_resp[n])) fail($sformatf("read %0d beat %0d resp", t.idx, n));
      for (int i = 0; i < spb * 16; i++) begin
        byte want;
        byte got;
        want = (i < (1 << t.size)) ? t.exp_data[n][i] : 8'h00;
        got  = slots[1+j*spb+i/16][(i%16)*8+:8];
        if (want != got) begin
          fail($sformatf("read %0d beat %0d byte %0d: %02x, want %02x", t.idx, n, i, got, want));
          break;
        end
      end
    end
    if ((h.resp >> (2 * nb)) != '0) fail("CPL_RD resp bits past the chunk");

    // Closed early only when the next R beat was of another transaction
    if (!h.common.last && nb * spb < 8) begin
      int o;
      o = t.r_order[first+nb-1];
      if (o + 1 >= r_log.size() || r_log[o+1] == t) begin
        fail($sformatf("read %0d chunk closed at %0d slots without cause", t.idx, nb * spb));
      end
    end
    if (one_at_a_time && first == 0 && sop_cycle - t.r_cycle[first+nb-1] > lat_cpl_max) begin
      lat_cpl_max = int'(sop_cycle - t.r_cycle[first+nb-1]);
    end
    if (one_at_a_time && sop_cycle - t.r_cycle[first+nb-1] > lat_cpl_all) begin
      lat_cpl_all = int'(sop_cycle - t.r_cycle[first+nb-1]);
    end
    t.next_cpl = first + nb;
    if (h.common.last) begin
      t.done = 1;
      tag_owner[t.tag] = null;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
      in_msg   = 0;
      cpl_wait = 0;
      sop_new  = 1;
      msg_slots.delete();
    end else begin
      if (cpl_wait && (!cpl_valid || cpl_beat != cpl_hold))
        fail("completion beat changed before ready");
      cpl_wait = cpl_valid && !cpl_ready;
      cpl_hold = cpl_beat;

      // A message already presented at the session end runs to its end
      if (session_end) begin
        after_end = 1;
        if (cpl_valid || in_msg) allow_msg = 1;
      end

      if (cpl_valid && cpl_beat.sop && sop_new) begin
        sop_cycle = cycle;
        sop_new   = 0;
        if (after_end && !allow_msg) fail("completion started after the session end");
      end

      if (cpl_valid && cpl_ready) begin
        if (cpl_beat.sop == in_msg)
          fail("completion beat without its start, or start inside a message");
        if (cpl_beat.count > 4 || (cpl_beat.count == 0 && !cpl_beat.sop)) begin
          fail("completion beat count");
        end
        if (cpl_beat.sop) msg_beats = 0;
        msg_beats++;
        if (cpl_beat.sop) msg_slots.push_back(cpl_beat.hdr);
        for (int s = 0; s < int'(cpl_beat.count); s++) msg_slots.push_back(cpl_beat.slots[s]);
        in_msg = !cpl_beat.eop;
        if (cpl_beat.eop) begin
          // A message of up to 5 slots is one beat, and of 6 to 9 slots two
          if (msg_beats != (msg_slots.size() + 2) / 4 + int'(msg_slots.size() == 1)) begin
            fail($sformatf("completion of %0d slots in %0d beats", msg_slots.size(), msg_beats));
          end
          if (!(allow_msg && after_end)) check_cpl(msg_slots);
          allow_msg = 0;
          msg_slots.delete();
          sop_new = 1;
          cpl_seen++;
        end
      end
      cpl_ready <= ($urandom_range(99) < pct_cpl_ready);
    end
  end

  // ===========================================================================
  // Port rules and counters
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      if (events.p_failed) p_failed_seen++;
      if (idle && (rd_out != 0 || wr_out != 0 || aw_valid || ar_valid || w_valid)) begin
        fail("idle_o high with transactions outstanding");
      end
      if (int'(outstanding) > 2 * MAX_OUT) fail("outstanding_o above 128");
      if (p_done != 16'(posted_b) && p_done != 16'(posted_b - 1) && p_done != 16'(posted_b - 2)
          && p_done != 16'(posted_b - 3)) begin
        fail($sformatf("p_done %0d against %0d posted B", p_done, posted_b));
      end
    end
  end

  // ===========================================================================
  // Session end and reset
  // ===========================================================================
  // Every NP transaction not yet answered becomes stale, those not yet offered
  // are dropped, and a transaction being offered is offered to its end.
  task automatic end_session();
    @(posedge clk);
    session_end <= 1'b1;
    np_stop = 1;
    @(posedge clk);
    session_end <= 1'b0;
    @(posedge clk);
    for (int k = 0; k < 64; k++) begin
      if (tag_owner[k] != null) begin
        tag_owner[k].stale = 1;
        tag_owner[k] = null;
      end
    end
    foreach (np_pend[i]) np_pend[i].stale = 1;
    np_pend.delete();
    wait (np_cur == null && !np_valid);
    while (!(idle && p_pend.size() == 0 && p_cur == null && !p_valid && rd_out == 0 && wr_out == 0)) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (!idle) fail("idle_o low after the drain");
    after_end = 0;
    np_stop   = 0;
    np_order.delete();
  endtask

  // Session end without a drain: requests of the next session follow at once,
  // behind the stale reads still outstanding.
  task automatic end_session_quick();
    // End, when one comes soon, in a cycle whose NP offer is taken, so that the
    // next request of the ended session can follow in the cycle after the end
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      if (np_valid && np_ready) break;
    end
    session_end <= 1'b1;
    np_stop = 1;
    @(negedge clk);
    session_end <= 1'b0;
    @(posedge clk);
    for (int k = 0; k < 64; k++) begin
      if (tag_owner[k] != null) begin
        tag_owner[k].stale = 1;
        tag_owner[k] = null;
      end
    end
    foreach (np_pend[i]) np_pend[i].stale = 1;
    np_pend.delete();
    @(posedge clk);
    wait (!allow_msg);
    after_end = 0;
    np_stop   = 0;
  endtask

  task automatic reset_now();
    @(posedge clk);
    hold_reset = 3 + $urandom_range(5);
    wait (!rst_n);
    foreach (all_txn[i]) if (!all_txn[i].done) all_txn[i].stale = 1;
    wait (rst_n);
  endtask

  // ===========================================================================
  // Test flow
  // ===========================================================================
  function automatic bit all_done();
    if (generated < n_txn || p_pend.size() > 0 || np_pend.size() > 0 || p_cur != null
        || np_cur != null)
      return 0;
    foreach (all_txn[i]) begin
      if (all_txn[i].stale) continue;
      if (all_txn[i].posted && !all_txn[i].bdone) return 0;
      if (!all_txn[i].posted && !all_txn[i].done) return 0;
    end
    return rd_out == 0 && wr_out == 0 && idle && !cpl_valid;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = test_name;
    if (mode.len() > 2 && mode.substr(mode.len() - 2, mode.len() - 1) == "_2") begin
      mode = mode.substr(0, mode.len() - 3);
    end
    void'($urandom(seed));
    n_txn = 600;
    pct_read = 50;
    pct_posted = 60;
    pct_relaxed = 20;
    pct_sparse = 30;
    pct_err = 5;
    pct_gap = 20;
    pct_aw_ready = 80;
    pct_w_ready = 85;
    pct_ar_ready = 80;
    pct_cpl_ready = 85;
    b_lat_max = 20;
    r_lat_max = 30;
    pct_r_switch = 30;
    n_ids = 6;
    max_size = 6;
    one_at_a_time = 0;
    shape_128 = 0;
    w_beats = 0;
    r_beats = 0;
    session_end_at = 0;
    quick_ends = 0;
    reset_at = 0;
    session_end = 1'b0;
    after_end = 0;
    allow_msg = 0;
    last_rid = -1;
    lat_ax_max = 0;
    lat_cpl_max = 0;
    lat_cpl_all = 0;
    lat_ax_reset = 0;
    release_cycle = -1;

    case (mode)
      "writes_random": begin
        pct_read = 0;
        n_txn    = 800;
      end
      "reads_random": begin
        pct_read = 100;
        n_txn    = 800;
      end
      "mixed": n_txn = 1200;
      "interleave": begin
        pct_read     = 90;
        n_ids        = 12;
        pct_r_switch = 80;
        r_lat_max    = 8;
        pct_gap      = 0;
        n_txn        = 1000;
      end
      "errors": begin
        pct_err = 40;
        n_txn   = 800;
      end
      "posted_wait": begin
        pct_read    = 40;
        pct_posted  = 80;
        pct_relaxed = 30;
        b_lat_max   = 80;
        n_txn       = 800;
      end
      "backpressure": begin
        pct_aw_ready  = 25;
        pct_w_ready   = 30;
        pct_ar_ready  = 25;
        pct_cpl_ready = 20;
        pct_gap       = 40;
        b_lat_max     = 60;
        r_lat_max     = 60;
        n_txn         = 600;
      end
      "throughput": begin
        pct_aw_ready  = 100;
        pct_w_ready   = 100;
        pct_ar_ready  = 100;
        pct_cpl_ready = 100;
        pct_gap       = 0;
        b_lat_max     = 4;
        r_lat_max     = 4;
        n_txn         = 600;
      end
      "rate_posted_writes", "rate_reads": begin
        shape_128     = 1;
        pct_read      = (mode == "rate_reads") ? 100 : 0;
        pct_posted    = 100;
        pct_sparse    = 0;
        pct_err       = 0;
        pct_gap       = 0;
        pct_aw_ready  = 100;
        pct_w_ready   = 100;
        pct_ar_ready  = 100;
        pct_cpl_ready = 100;
        b_lat_max     = 4;
        r_lat_max     = 4;
        pct_r_switch  = 0;
        n_txn         = 500;
      end
      "session_end_midtraffic": begin
        n_txn          = 900;
        session_end_at = 300;
      end
      "stale_reads": begin
        pct_read       = 80;
        pct_posted     = 50;
        n_txn          = 900;
        session_end_at = 150;
        quick_ends     = 4;
      end
      "reset_midtraffic": begin
        n_txn    = 900;
        reset_at = 300;
      end
      "latency": begin
        one_at_a_time = 1;
        pct_gap       = 0;
        pct_aw_ready  = 100;
        pct_w_ready   = 100;
        pct_ar_ready  = 100;
        pct_cpl_ready = 100;
        b_lat_max     = 0;
        r_lat_max     = 0;
        pct_r_switch  = 100;
        pct_relaxed   = 100;
        n_txn         = 200;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $finish;
      end
    endcase
    void'($value$plusargs("n=%d", n_txn));
    u_watchdog.set_limit(400000);

    // The registered readies must rise after reset without any offer, since
    // RREADY and BREADY may be low only while the completion queue is full
    if (mode == "latency") begin
      @(posedge clk);
      gen_on = 0;
      wait (rst_n);
      repeat (8) @(posedge clk);
      if (!(p_ready && np_ready && b_ready && r_ready)) fail("a ready low while idle after reset");
      gen_on = 1;
    end

    wait (rst_n);
    if (quick_ends > 0) begin
      // Slow reads of few IDs before each end, fast reads of more IDs after
      for (int k = 0; k < quick_ends; k++) begin
        wait (generated >= session_end_at + 200 * k - 60);
        r_lat_max = 400;
        n_ids     = 3;
        wait (generated >= session_end_at + 200 * k && rd_out >= 8);
        end_session_quick();
        r_lat_max = 12;
        n_ids     = 8;
      end
    end else if (session_end_at > 0) begin
      wait (generated >= session_end_at);
      repeat ($urandom_range(20)) @(posedge clk);
      end_session();
      wait (generated >= session_end_at + 100);
      end_session();
    end
    if (reset_at > 0) begin
      wait (generated >= reset_at);
      reset_now();
      wait (generated >= reset_at + 250);
      repeat ($urandom_range(10)) @(posedge clk);
      reset_now();
    end

    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Final checks
    foreach (ref_mem[a])
    if (mem_rd(a) != ref_mem[a]) begin
      fail($sformatf("memory at %0h is %02x, want %02x", a, mem_rd(a), ref_mem[a]));
      break;
    end
    foreach (mem[a])
    if (ref_rd(a) != mem[a]) begin
      fail($sformatf("memory at %0h is %02x, want %02x", a, mem[a], ref_rd(a)));
      break;
    end
    if (p_done != 16'(posted_b)) fail($sformatf("p_done %0d, want %0d", p_done, posted_b));
    if (p_failed_seen != p_failed_exp) begin
      fail($sformatf("%0d P_FAILED events, want %0d", p_failed_seen, p_failed_exp));
    end
    if (outstanding != 0 || !idle) fail("not idle at the end");
    if (busy) fail("busy_o high at rest");
    if (reset_at > 0 && first_offers < 2) fail("no offer in the first cycle after a reset");
    if (mode == "latency") begin
      $display("MEASURE %s sop offered to AWVALID or ARVALID: %0d cycles (target 2)", test_name,
               lat_ax_max);
      $display("MEASURE %s offer in the first cycle after reset to AWVALID or ARVALID: %0d cycles",
               test_name, lat_ax_reset);
      $display(
          "MEASURE %s last R beat of a first chunk to its completion valid: %0d cycles (target 2)",
          test_name, lat_cpl_max);
      $display(
          "MEASURE %s last R beat of any chunk to its completion valid, queueing included: %0d cycles",
          test_name, lat_cpl_all);
      if (lat_ax_max > 2 || lat_cpl_max > 2 || lat_ax_max == 0 || lat_cpl_max == 0)
        fail("latency target missed");
    end
    if (mode == "rate_posted_writes" || mode == "rate_reads") begin
      real   rate;
      string what;
      if (mode == "rate_reads") begin
        rate = real'(r_beats) / real'(r_last - r_first + 1);
        what = "R beats taken a cycle, 128-byte reads";
      end else begin
        rate = real'(w_beats) / real'(w_last - w_first + 1);
        what = "W beats a cycle, 128-byte posted writes";
      end
      $display("MEASURE %s %s: %0.3f (target 0.95)", test_name, what, rate);
      if (rate < 0.95) fail("rate target missed");
    end
    begin
      int stale_count;
      stale_count = 0;
      foreach (all_txn[i]) if (all_txn[i].stale) stale_count++;
      $display("%s: %0d stale transactions, %0d offered in the cycle after a session end",
               test_name, stale_count, late_offers);
    end
    $display("%s: %0d transactions, %0d completions, %0d posted B, %0d R beats, %0d cycles",
             test_name, generated, cpl_seen, posted_b, r_count, cycle);
    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
