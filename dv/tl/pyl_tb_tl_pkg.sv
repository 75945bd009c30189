// =============================================================================
// pyl_tb_tl_pkg.sv : Transaction layer reference model and checks
// =============================================================================

package pyl_tb_tl_pkg;

  import pyl_tl_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned SIDES        = 2;
  localparam int unsigned SIDE_A       = 0;
  localparam int unsigned SIDE_B       = 1;
  localparam int unsigned MAX_REPORTED = 40;
  localparam int unsigned PAGE_BYTES   = 4096;
  localparam int unsigned BUS_BYTES    = 64;

  // Address map of both memory models
  localparam longint unsigned MEM_BASE    = 64'h0000_1000_0000;
  localparam longint unsigned SLVERR_BASE = 64'h0000_2000_0000;
  localparam longint unsigned DECERR_BASE = 64'h0000_3000_0000;
  localparam longint unsigned DEVICE_BASE = 64'h0000_4000_0000;
  localparam longint unsigned HANG_BASE   = 64'h0000_5000_0000;
  localparam longint unsigned SLOW_BASE   = 64'h0000_6000_0000;
  localparam int unsigned     MEM_PAGES   = 512;
  localparam int unsigned     SMALL_PAGES = 64;

  typedef enum int {
    REGION_MEM,
    REGION_SLVERR,
    REGION_DECERR,
    REGION_DEVICE,
    REGION_HANG,
    REGION_SLOW,
    REGION_NONE
  } region_e;

  // Expected outcome class of a transaction, fixed at its request handshake
  typedef enum int {
    MODE_UP,
    MODE_DOWN,
    MODE_EITHER
  } mode_e;

  // ===========================================================================
  // Transaction record
  // ===========================================================================
  typedef struct {
    int unsigned     side;
    bit              write;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    int unsigned     cache;
    int unsigned     prot;
    int unsigned     qos;
    bit              relaxed;
    bit              lock;
    mode_e           mode;
    bit              late_ok;
    bit              raw;
    bit              posted;
    bit              posted_either;
    bit              handshaken;
    bit              responded;
    bit              abandoned;
    bit              excused;
    bit              poisoned;
    bit              locked;
    longint          t_submit;
    longint          t_req;
    longint          t_resp;
    longint          t_first_resp;
    longint          t_wlast;
    longint          t_far_issue;
    longint          t_far_done;
    int unsigned     parts;
    int unsigned     parts_issued;
    int unsigned     parts_done;
    int unsigned     beats_got;
    int unsigned     wbase;
    int unsigned     cbase;
    int unsigned     ccount;
    logic [1:0]      got_resp;
    logic [1:0]      far_worst;
    bit              tracked;
    int unsigned     parts_sent;
    longint          cut_at;
    longint          t_first_sent;
    int unsigned     far_hits;
    bit              kept;
    int              drop_part;
  } txn_t;

  // ===========================================================================
  // State
  // ===========================================================================
  longint          cycle_now;
  int unsigned     errors;
  string           first_error;

  txn_t            txns[int];
  int unsigned     txn_count;
  logic [511:0]    wdata_store[$];
  logic [63:0]     wstrb_store[$];
  longint unsigned chg_key[$];
  logic [7:0]      chg_old[$];
  int unsigned     chg_beat[$];
  logic [511:0]    rdata_got[longint];
  logic [1:0]      rresp_got[longint];

  // Memories, keyed by side and address
  logic [7:0]      far_mem[longint unsigned];
  logic [7:0]      exp_mem[longint unsigned];
  logic [7:0]      alt_mem[longint unsigned];
  bit              wild_mem[longint unsigned];

  // Page locks and pages that an unconfirmed write may still reach
  int unsigned     page_lock[longint unsigned];
  bit              page_poison[longint unsigned];

  // Open lists, indices in request order
  int              issue_pending[SIDES][$];
  int              posted_open[SIDES][$];
  int              open_txns[SIDES][$];

  // Non-posted transactions whose request messages are followed at tx_axis,
  // and those cut by a session end with parts unsent
  int              np_track[SIDES][$];
  int              cut_done[SIDES][$];
  int              p_track[SIDES][$];
  longint          cut_seen_at[SIDES];
  longint          settle_at[SIDES];
  int unsigned     kept_parts[SIDES];
  int unsigned     cut_bursts[SIDES];
  int unsigned     cut_parts[SIDES];

  // Posted writes taken as answered locally, by their SLVERR
  int              local_answers[SIDES][$];

  // Non-posted writes outstanding per side and ID
  int unsigned     np_wr_open[SIDES][int unsigned];
  bit              np_wr_closed_now[SIDES][int unsigned];
  int unsigned     np_wr_maybe[SIDES][int unsigned];

  // Outcome class for new requests, and flags set by the tests
  mode_e           mode_now[SIDES];
  bit              late_ok_now[SIDES];
  bit              raw_now[SIDES];
  int unsigned     exp_p_failed[SIDES];
  int unsigned     far_reqs[SIDES];
  longint unsigned last_activity[SIDES];
  bit              slverr_cycles[SIDES][longint];
  bit              decerr_cycles[SIDES][longint];

  // Knobs read by the models every cycle
  int unsigned     mgr_rready_pct[SIDES];
  int unsigned     mgr_bready_pct[SIDES];
  int unsigned     mgr_valid_pct[SIDES];
  bit              mgr_w_first[SIDES];
  int unsigned     mem_ready_pct[SIDES];
  int unsigned     mem_lat_min[SIDES];
  int unsigned     mem_lat_max[SIDES];
  int unsigned     mem_slow_lat[SIDES];
  bit              mem_stall[SIDES];
  bit              mem_wbuf[SIDES];
  int unsigned     mem_wbuf_delay[SIDES];
  int unsigned     mem_interleave_pct[SIDES];
  int unsigned     mem_rvalid_pct[SIDES];

  // Generator knobs
  int unsigned     gen_ids;
  int unsigned     gen_max_len;
  int unsigned     gen_buf_pct;
  int unsigned     gen_relaxed_pct;
  int unsigned     gen_sparse_pct;
  int unsigned     gen_burst_mask;
  int unsigned     gen_unaligned_pct;

  // Device arrival log of the write buffer test
  int              device_log[SIDES][$];

  // Stream model knobs and requests, per direction (0 is A to B)
  int unsigned     stream_delay[SIDES];
  int unsigned     stream_in_ready_pct[SIDES];
  int unsigned     stream_out_valid_pct[SIDES];
  bit              stream_repack[SIDES];
  int              stream_cut_type[SIDES];
  int unsigned     stream_cuts[SIDES];
  int unsigned     stream_between_aborts[SIDES];
  int unsigned     stream_aborts_sent[SIDES];
  logic [127:0]    stream_inject[SIDES][$];
  longint unsigned stream_slots_out[SIDES];

  // Source beats kept whole, and one message of the chosen types held until
  // it is whole, then placed with its header at slot stream_align
  bit              stream_beats[SIDES];
  int              stream_align[SIDES];
  logic [15:0]     stream_align_types[SIDES];

  // A message slipped in right after a chosen message, with its header type and ID
  int              stream_after_type[SIDES];
  int unsigned     stream_after_id[SIDES];
  int unsigned     stream_after_skip[SIDES];
  logic [127:0]    stream_after_slots[SIDES][$];

  // Credits of the P and NP messages injected per direction since the
  // receiving end's last init, and the counts passed on in its credit updates
  int unsigned     stream_inj_credit[SIDES][4];
  int unsigned     stream_credit_out[SIDES][4];

  // Write of each class in progress at the stream input, and the writes of
  // the source that an injected request or a cut ended
  bit              stream_wr_open[SIDES][2];
  logic [127:0]    stream_wr_hdr[SIDES][2];
  logic [127:0]    stream_ended[SIDES][$];

  // One group of whole messages, from the first of the chosen types on, held
  // until it is whole and then carried in beats of the planned slot counts
  int unsigned     stream_group_msgs[SIDES];
  logic [15:0]     stream_group_types[SIDES];
  int unsigned     stream_group_plan[SIDES][$];

  // Dense packing: each beat waits up to this many cycles for its drawn size
  int unsigned     stream_pack_wait[SIDES];

  // Message counts and times seen by the monitors, per instance
  longint unsigned tx_msgs[SIDES];
  longint unsigned tx_type_msgs[SIDES][16];
  longint unsigned rx_type_msgs[SIDES][16];
  longint          tx_start_at[SIDES][16];
  longint          rx_end_at[SIDES][16];
  longint          tx_last_msg_at[SIDES];
  int unsigned     rx_req_at[SIDES][longint];
  bit              rx_first_at[SIDES][longint];
  longint unsigned tx_p_data_slots[SIDES];
  longint unsigned tx_cpl_data_slots[SIDES];
  bit              ctrl_enable[SIDES];

  // Every message at both slot streams of an instance, kept while msg_log_on
  typedef struct {
    longint       start;
    longint       stop;
    int unsigned  slot;
    logic [127:0] hdr;
  } msg_log_t;

  bit              msg_log_on;
  msg_log_t        tx_log[SIDES][$];
  msg_log_t        rx_log[SIDES][$];

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void tl_error(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s", cycle_now, text);
    if (errors == MAX_REPORTED) $display("ERROR further errors not shown");
  endfunction

  function automatic longint now();
    return cycle_now;
  endfunction

  // Every random process of the bench draws from its own generator, seeded
  // from the run's seed, so that the seed changes the stimulus everywhere
  function automatic void seed_process(int unsigned salt);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 32'h9E37_79B1 + salt);
  endfunction

  function automatic void defaults();
    for (int s = 0; s < SIDES; s++) begin
      mode_now[s]           = MODE_UP;
      late_ok_now[s]        = 1'b0;
      raw_now[s]            = 1'b0;
      mgr_rready_pct[s]     = 100;
      mgr_bready_pct[s]     = 100;
      mgr_valid_pct[s]      = 100;
      mgr_w_first[s]        = 1'b0;
      mem_ready_pct[s]      = 100;
      mem_lat_min[s]        = 2;
      mem_lat_max[s]        = 2;
      mem_slow_lat[s]       = 2000;
      mem_stall[s]          = 1'b0;
      mem_wbuf[s]           = 1'b0;
      mem_wbuf_delay[s]     = 0;
      mem_interleave_pct[s] = 0;
      mem_rvalid_pct[s]     = 100;
    end
    for (int s = 0; s < SIDES; s++) begin
      ctrl_enable[s]           = 1'b1;
      stream_delay[s]          = 0;
      stream_in_ready_pct[s]   = 100;
      stream_out_valid_pct[s]  = 100;
      stream_repack[s]         = 1'b0;
      stream_beats[s]          = 1'b0;
      stream_align[s]          = -1;
      stream_align_types[s]    = '0;
      stream_cut_type[s]       = -1;
      stream_between_aborts[s] = 0;
      stream_after_type[s]     = -1;
      stream_after_skip[s]     = 0;
      stream_group_msgs[s]     = 0;
      stream_pack_wait[s]      = 0;
    end
    for (int s = 0; s < SIDES; s++) begin
      cut_seen_at[s] = -1;
      settle_at[s]   = -1;
    end
    gen_ids         = 8;
    if (!$value$plusargs("max_len=%d", gen_max_len)) gen_max_len = 255;
    gen_buf_pct     = 50;
    gen_relaxed_pct = 0;
    gen_sparse_pct  = 30;
    gen_burst_mask  = 3'b111;
    if (!$value$plusargs("unaligned_pct=%d", gen_unaligned_pct)) gen_unaligned_pct = 25;
  endfunction

  // ===========================================================================
  // Injected messages and their credits
  // ===========================================================================
  function automatic int msg_class(logic [127:0] h);
    if (h[7:4] inside {MSG_P_WR, MSG_P_DATA}) return 0;
    if (h[7:4] inside {MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD}) return 1;
    return -1;
  endfunction

  // Header of a message that the stream model injects in direction dir
  function automatic void note_injected(int unsigned dir, logic [127:0] h);
    int c = msg_class(h);
    if (c < 0) return;
    stream_inj_credit[dir][2*c]   = (stream_inj_credit[dir][2*c] + 1) % 4096;
    stream_inj_credit[dir][2*c+1] = (stream_inj_credit[dir][2*c+1] + h[3:0]) % 4096;
    if (h[7:4] inside {MSG_P_WR, MSG_NP_WR, MSG_NP_RD} && stream_wr_open[dir][c]) begin
      stream_ended[dir].push_back(stream_wr_hdr[dir][c]);
      stream_wr_open[dir][c] = 1'b0;
    end
  endfunction

  // Header of a message of the source, passed on whole or cut after its header
  function automatic void note_passed(int unsigned dir, logic [127:0] h, bit cut);
    int c     = msg_class(h);
    bit first = h[7:4] inside {MSG_P_WR, MSG_NP_WR};
    if (c < 0 || h[7:4] == MSG_NP_RD) return;
    if (cut) begin
      if (first) stream_ended[dir].push_back(h);
      else if (stream_wr_open[dir][c]) stream_ended[dir].push_back(stream_wr_hdr[dir][c]);
      stream_wr_open[dir][c] = 1'b0;
    end else if (first) begin
      stream_wr_open[dir][c] = !h[41];
      stream_wr_hdr[dir][c]  = h;
    end else if (h[41]) begin
      stream_wr_open[dir][c] = 1'b0;
    end
  endfunction

  // The bench acts as the sender of what it injects, so it keeps the credits
  // that the receiver frees for injected messages. The counts passed on never
  // fall, and they reach the sender's own consumption once every injected
  // message is freed.
  function automatic logic [11:0] credit_field(logic [127:0] h, int unsigned k);
    case (k)
      0:       return h[27:16];
      1:       return h[43:32];
      2:       return h[59:48];
      default: return h[75:64];
    endcase
  endfunction

  function automatic logic [127:0] credit_rewrite(int unsigned dir, logic [127:0] h);
    int unsigned want;
    int unsigned step;
    logic [11:0] out[4];
    if (h[7:4] == MSG_INIT) begin
      for (int k = 0; k < 4; k++) begin
        stream_credit_out[dir][k]   = 0;
        stream_inj_credit[1-dir][k] = 0;
      end
      return h;
    end
    if (h[7:4] != MSG_CREDIT) return h;
    for (int k = 0; k < 4; k++) begin
      want = (int'(credit_field(h, k)) + 4096 - stream_inj_credit[1-dir][k]) % 4096;
      step = (want + 4096 - stream_credit_out[dir][k]) % 4096;
      if (step < 2048) stream_credit_out[dir][k] = want;
      out[k] = 12'(stream_credit_out[dir][k]);
    end
    h[27:16] = out[0];
    h[43:32] = out[1];
    h[59:48] = out[2];
    h[75:64] = out[3];
    return h;
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================
  function automatic region_e region_of(longint unsigned addr);
    if (addr >= MEM_BASE && addr < MEM_BASE + MEM_PAGES * PAGE_BYTES) return REGION_MEM;
    if (addr >= SLVERR_BASE && addr < SLVERR_BASE + SMALL_PAGES * PAGE_BYTES) return REGION_SLVERR;
    if (addr >= DECERR_BASE && addr < DECERR_BASE + SMALL_PAGES * PAGE_BYTES) return REGION_DECERR;
    if (addr >= DEVICE_BASE && addr < DEVICE_BASE + SMALL_PAGES * PAGE_BYTES) return REGION_DEVICE;
    if (addr >= HANG_BASE && addr < HANG_BASE + SMALL_PAGES * PAGE_BYTES) return REGION_HANG;
    if (addr >= SLOW_BASE && addr < SLOW_BASE + SMALL_PAGES * PAGE_BYTES) return REGION_SLOW;
    return REGION_NONE;
  endfunction

  // Regions other than these answer DECERR, as an interconnect default target does
  function automatic logic [1:0] region_resp(region_e region);
    case (region)
      REGION_SLVERR: return RESP_SLVERR;
      REGION_DECERR: return RESP_DECERR;
      REGION_NONE:   return RESP_DECERR;
      default:       return RESP_OKAY;
    endcase
  endfunction

  function automatic bit region_stores(region_e region);
    return region inside {REGION_MEM, REGION_DEVICE, REGION_SLOW};
  endfunction

  function automatic longint unsigned mem_key(int unsigned side, longint unsigned addr);
    return (longint'(side) << 60) | addr;
  endfunction

  // Contents of a byte never written
  function automatic logic [7:0] init_byte(longint unsigned key);
    logic [63:0] h;
    h = key * 64'h9E37_79B9_7F4A_7C15;
    return h[39:32] ^ h[7:0];
  endfunction

  function automatic logic [7:0] far_byte(int unsigned side, longint unsigned addr);
    longint unsigned key = mem_key(side, addr);
    return far_mem.exists(key) ? far_mem[key] : init_byte(key);
  endfunction

  function automatic logic [7:0] exp_byte(int unsigned side, longint unsigned addr);
    longint unsigned key = mem_key(side, addr);
    return exp_mem.exists(key) ? exp_mem[key] : init_byte(key);
  endfunction

  function automatic bit exp_byte_ok(int unsigned side, longint unsigned addr, logic [7:0] value);
    longint unsigned key = mem_key(side, addr);
    if (wild_mem.exists(key)) return 1'b1;
    if (value === exp_byte(side, addr)) return 1'b1;
    return alt_mem.exists(key) && alt_mem[key] === value;
  endfunction

  // ===========================================================================
  // AXI4 beat addresses
  // ===========================================================================
  function automatic longint unsigned beat_addr(longint unsigned addr, int unsigned size,
                                                int unsigned len, int unsigned burst,
                                                int unsigned n);
    longint unsigned bytes   = longint'(1) << size;
    longint unsigned aligned = addr & ~(bytes - 1);
    longint unsigned wrap;
    longint unsigned lower;
    longint unsigned a;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        wrap  = longint'(len + 1) * bytes;
        lower = addr & ~(wrap - 1);
        a     = aligned + longint'(n) * bytes;
        if (a >= lower + wrap) a = a - wrap;
        return a;
      end
      default: return (n == 0) ? addr : aligned + longint'(n) * bytes;
    endcase
  endfunction

  function automatic longint unsigned txn_beat_addr(int idx, int unsigned n);
    return beat_addr(txns[idx].addr, txns[idx].size, txns[idx].len, txns[idx].burst, n);
  endfunction

  // Byte lanes that carry valid data in beat n
  function automatic logic [63:0] beat_lanes(longint unsigned addr, int unsigned size,
                                             int unsigned len, int unsigned burst,
                                             int unsigned n);
    longint unsigned a     = beat_addr(addr, size, len, burst, n);
    int unsigned     bytes = 1 << size;
    int unsigned     first = a % BUS_BYTES;
    int unsigned     last  = (a & ~longint'(bytes - 1)) % BUS_BYTES + bytes - 1;
    logic [63:0]     lanes = '0;
    for (int unsigned l = first; l <= last; l++) lanes[l] = 1'b1;
    return lanes;
  endfunction

  // Lanes of the whole container, the valid lanes plus those below an unaligned address
  function automatic logic [63:0] container_lanes(longint unsigned a, int unsigned size);
    int unsigned bytes = 1 << size;
    int unsigned first = (a & ~longint'(bytes - 1)) % BUS_BYTES;
    logic [63:0] lanes = '0;
    for (int unsigned l = first; l < first + bytes; l++) lanes[l] = 1'b1;
    return lanes;
  endfunction

  function automatic logic [63:0] txn_lanes(int idx, int unsigned n);
    return beat_lanes(txns[idx].addr, txns[idx].size, txns[idx].len, txns[idx].burst, n);
  endfunction

  // ===========================================================================
  // Transactions as the far port must issue them
  // ===========================================================================
  function automatic int unsigned part_count(int unsigned len, int unsigned burst);
    if (burst == BURST_INCR && len + 1 > TXN_BEATS) return (len + TXN_BEATS) / TXN_BEATS;
    return 1;
  endfunction

  function automatic void part_fields(int idx, int unsigned k, output longint unsigned addr,
                                      output int unsigned len);
    int unsigned     beats = txns[idx].len + 1;
    longint unsigned bytes = longint'(1) << txns[idx].size;
    if (txns[idx].parts == 1) begin
      addr = txns[idx].addr;
      len  = txns[idx].len;
      return;
    end
    len  = ((beats - TXN_BEATS * k) < TXN_BEATS ? (beats - TXN_BEATS * k) : TXN_BEATS) - 1;
    addr = (k == 0) ? txns[idx].addr
                    : (txns[idx].addr & ~(bytes - 1)) + longint'(TXN_BEATS * k) * bytes;
  endfunction

  // ===========================================================================
  // Creating transactions
  // ===========================================================================
  function automatic int new_txn(int unsigned side, bit write, int unsigned id,
                                 longint unsigned addr, int unsigned len, int unsigned size,
                                 int unsigned burst, int unsigned cache, bit relaxed = 1'b0,
                                 bit lock = 1'b0, int unsigned prot = 0, int unsigned qos = 0);
    txn_t t;
    int   idx = int'(txn_count);
    t.late_ok       = 1'b0;
    t.raw           = 1'b0;
    t.posted        = 1'b0;
    t.posted_either = 1'b0;
    t.handshaken    = 1'b0;
    t.responded     = 1'b0;
    t.abandoned     = 1'b0;
    t.excused       = 1'b0;
    t.poisoned      = 1'b0;
    t.locked        = 1'b0;
    t.t_req         = -1;
    t.t_resp        = -1;
    t.t_wlast       = -1;
    t.parts_issued  = 0;
    t.parts_done    = 0;
    t.beats_got     = 0;
    t.wbase         = 0;
    t.cbase         = 0;
    t.ccount        = 0;
    t.got_resp      = 2'b00;
    t.side          = side;
    t.write         = write;
    t.id            = id;
    t.addr          = addr;
    t.len           = len;
    t.size          = size;
    t.burst         = burst;
    t.cache         = cache;
    t.prot          = prot;
    t.qos           = qos;
    t.relaxed       = relaxed;
    t.lock          = lock;
    t.mode          = MODE_UP;
    t.parts         = part_count(len, burst);
    t.t_submit      = now();
    t.t_far_issue   = -1;
    t.t_far_done    = -1;
    t.t_first_resp  = -1;
    t.far_worst     = RESP_OKAY;
    t.tracked       = 1'b0;
    t.parts_sent    = 0;
    t.cut_at        = -1;
    t.t_first_sent  = -1;
    t.far_hits      = 0;
    t.kept          = 1'b0;
    t.drop_part     = -1;
    txns[idx]       = t;
    txn_count++;
    return idx;
  endfunction

  // Random data with strobes only on the valid lanes of each beat
  function automatic void fill_write(int idx, int unsigned sparse_pct, bit full = 1'b0);
    logic [511:0] data;
    logic [63:0]  strb;
    logic [63:0]  lanes;
    txns[idx].wbase = wdata_store.size();
    for (int unsigned n = 0; n <= txns[idx].len; n++) begin
      for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
      lanes = txn_lanes(idx, n);
      strb  = lanes;
      if (!full && $urandom_range(99) < sparse_pct) begin
        strb = lanes & {$urandom, $urandom};
        if ($urandom_range(9) == 0) strb = '0;
      end
      wdata_store.push_back(data);
      wstrb_store.push_back(strb);
    end
  endfunction

  // Fill with one byte value, for flag and data patterns
  function automatic void fill_value(int idx, logic [7:0] value);
    txns[idx].wbase = wdata_store.size();
    for (int unsigned n = 0; n <= txns[idx].len; n++) begin
      wdata_store.push_back({64{value}});
      wstrb_store.push_back(txn_lanes(idx, n));
    end
  endfunction

  // Expected memory after a write that the far memory stores
  function automatic void apply_write(int idx);
    int unsigned     target = 1 - txns[idx].side;
    longint unsigned a;
    longint unsigned base;
    longint unsigned key;
    logic [511:0]    data;
    logic [63:0]     strb;
    txns[idx].cbase  = chg_key.size();
    txns[idx].ccount = 0;
    if (!region_stores(region_of(txns[idx].addr))) return;
    for (int unsigned n = 0; n <= txns[idx].len; n++) begin
      a    = txn_beat_addr(idx, n);
      base = a & ~longint'(BUS_BYTES - 1);
      data = wdata_store[txns[idx].wbase + n];
      strb = wstrb_store[txns[idx].wbase + n];
      for (int l = 0; l < 64; l++) begin
        if (strb[l]) begin
          key = mem_key(target, base + l);
          chg_key.push_back(key);
          chg_old.push_back(exp_byte(target, base + l));
          chg_beat.push_back(n);
          exp_mem[key] = data[8*l+:8];
          if (!page_poison.exists(key >> 12)) begin
            alt_mem.delete(key);
            wild_mem.delete(key);
          end
          txns[idx].ccount++;
        end
      end
    end
  endfunction

  // The write may or may not have reached memory
  function automatic void make_uncertain(int idx);
    longint unsigned key;
    if (!txns[idx].write || !txns[idx].handshaken || txns[idx].poisoned) return;
    txns[idx].poisoned = 1'b1;
    for (int unsigned c = 0; c < txns[idx].ccount; c++) begin
      key = chg_key[txns[idx].cbase + c];
      if (alt_mem.exists(key) && alt_mem[key] !== chg_old[txns[idx].cbase + c]) wild_mem[key] = 1'b1;
      else alt_mem[key] = chg_old[txns[idx].cbase + c];
      page_poison[key >> 12] = 1'b1;
    end
  endfunction

  // The write was lost on the way, so memory keeps its old bytes
  function automatic void revert_write(int idx);
    int unsigned s = txns[idx].side;
    for (int c = int'(txns[idx].ccount) - 1; c >= 0; c--)
      exp_mem[chg_key[txns[idx].cbase + c]] = chg_old[txns[idx].cbase + c];
    txns[idx].excused = 1'b1;
    foreach (posted_open[s][i]) begin
      if (posted_open[s][i] == idx) begin
        posted_open[s].delete(i);
        break;
      end
    end
    foreach (issue_pending[s][i]) begin
      if (issue_pending[s][i] == idx) begin
        issue_pending[s].delete(i);
        break;
      end
    end
    retire(idx);
  endfunction

  // ===========================================================================
  // Page locks
  // ===========================================================================
  function automatic longint unsigned page_key(int unsigned target, longint unsigned addr);
    return mem_key(target, addr) >> 12;
  endfunction

  function automatic longint unsigned alloc_page(int unsigned target, longint unsigned base,
                                                 int unsigned pages, bit for_write);
    longint unsigned key;
    int unsigned     start = $urandom_range(pages - 1);
    for (int unsigned i = 0; i < pages; i++) begin
      key = page_key(target, base + longint'((start + i) % pages) * PAGE_BYTES);
      if (page_lock.exists(key) && page_lock[key] != 0) continue;
      if (for_write && page_poison.exists(key)) continue;
      page_lock[key] = 1;
      return base + longint'((start + i) % pages) * PAGE_BYTES;
    end
    return '1;
  endfunction

  function automatic void release_page(int idx);
    longint unsigned key;
    if (!txns[idx].locked) return;
    txns[idx].locked = 1'b0;
    key = page_key(1 - txns[idx].side, txns[idx].addr);
    if (page_lock.exists(key) && page_lock[key] != 0) page_lock[key]--;
  endfunction

  function automatic bit txn_finished(int idx);
    if (txns[idx].abandoned) return 1'b1;
    if (!txns[idx].responded) return 1'b0;
    if (txns[idx].excused || txns[idx].mode != MODE_UP) return 1'b1;
    if (txns[idx].write && (txns[idx].posted || txns[idx].posted_either))
      return txns[idx].parts_done == txns[idx].parts ||
             region_of(txns[idx].addr) == REGION_HANG;
    return 1'b1;
  endfunction

  function automatic void retire(int idx);
    if (!txn_finished(idx)) return;
    release_page(idx);
    foreach (open_txns[txns[idx].side][i]) begin
      if (open_txns[txns[idx].side][i] == idx) begin
        open_txns[txns[idx].side].delete(i);
        break;
      end
    end
  endfunction

  function automatic int unsigned open_count(int unsigned side);
    return open_txns[side].size();
  endfunction

  // ===========================================================================
  // Request handshake at the subordinate port
  // ===========================================================================
  function automatic void on_request(int idx);
    int unsigned s = txns[idx].side;
    txns[idx].t_req      = now();
    txns[idx].handshaken = 1'b1;
    txns[idx].mode       = mode_now[s];
    txns[idx].late_ok    = late_ok_now[s];
    txns[idx].raw        = txns[idx].raw | raw_now[s];
    last_activity[s]     = now();
    if (txns[idx].write) begin
      if (!np_wr_maybe[s].exists(txns[idx].id)) np_wr_maybe[s][txns[idx].id] = 0;

      // Whether a write answered for a session end counts as a non-posted write
      // outstanding is not stated, so later writes of its ID may go either way
      if (txns[idx].mode != MODE_UP) begin
        txns[idx].posted_either = 1'b1;
        np_wr_maybe[s][txns[idx].id]++;
      end else begin
        if (!np_wr_open[s].exists(txns[idx].id)) np_wr_open[s][txns[idx].id] = 0;
        txns[idx].posted = txns[idx].cache[0] && np_wr_open[s][txns[idx].id] == 0;
        // A write answered in the cycle of this handshake, or one whose own class
        // was open to doubt, leaves the class of this one open too
        if (txns[idx].posted && (np_wr_closed_now[s].exists(txns[idx].id) || np_wr_maybe[s][txns[idx].id] != 0)) begin
          txns[idx].posted_either = 1'b1;
          np_wr_maybe[s][txns[idx].id]++;
        end
        if (!txns[idx].posted) np_wr_open[s][txns[idx].id]++;
      end
      if (txns[idx].mode != MODE_DOWN) apply_write(idx);
      if (txns[idx].mode == MODE_EITHER) make_uncertain(idx);
    end
    if (txns[idx].mode == MODE_DOWN) begin
      txns[idx].parts = 0;
    end else begin
      issue_pending[s].push_back(idx);
      if (txns[idx].write && (txns[idx].posted || txns[idx].posted_either)) posted_open[s].push_back(idx);
      if (is_np(idx)) track(idx);
      if (txns[idx].write && txns[idx].posted && !txns[idx].posted_either) p_track[s].push_back(idx);
    end
  endfunction

  // ===========================================================================
  // Request messages of non-posted transactions at tx_axis
  // ===========================================================================
  // A request taken within a few cycles of a session end may be carried in
  // the ending session and cut with it
  localparam int unsigned CUT_LATE  = 2;
  localparam int unsigned CUT_GRACE = 16;

  function automatic void track(int idx);
    int unsigned s = txns[idx].side;
    txns[idx].tracked = 1'b1;
    if (cut_seen_at[s] >= 0 && now() <= cut_seen_at[s] + CUT_LATE) txns[idx].cut_at = cut_seen_at[s];
    np_track[s].push_back(idx);
  endfunction

  function automatic void untrack(int idx);
    int unsigned s = txns[idx].side;
    txns[idx].tracked = 1'b0;
    foreach (np_track[s][i]) begin
      if (np_track[s][i] == idx) begin
        np_track[s].delete(i);
        break;
      end
    end
  endfunction

  function automatic int unsigned part_of_beat(int idx, int unsigned n);
    return txns[idx].parts > 1 ? n / TXN_BEATS : 0;
  endfunction

  function automatic bit part_matches(int idx, int unsigned k, bit write, logic [127:0] h);
    longint unsigned part_addr;
    int unsigned     part_len;
    if (txns[idx].write != write || k >= txns[idx].parts) return 1'b0;
    part_fields(idx, k, part_addr, part_len);
    return txns[idx].id == h[31:16] && part_addr == h[127:64] && part_len == h[51:48] &&
           txns[idx].size == h[54:52] && txns[idx].burst == h[56:55];
  endfunction

  // Expected memory of the beats of a write that were never sent
  function automatic void revert_unsent(int idx);
    int unsigned     first = txns[idx].parts_sent * TXN_BEATS;
    longint unsigned key;
    if (!txns[idx].write) return;
    for (int c = int'(txns[idx].ccount) - 1; c >= 0; c--) begin
      if (chg_beat[txns[idx].cbase + c] < first) continue;
      key          = chg_key[txns[idx].cbase + c];
      exp_mem[key] = chg_old[txns[idx].cbase + c];
      alt_mem.delete(key);
      wild_mem.delete(key);
    end
  endfunction

  // Posted beats not yet sent are kept for the next session and must arrive.
  // Beats of parts already sent may have been lost on the way.
  function automatic void keep_unsent(int idx, int unsigned first);
    longint unsigned key;
    for (int c = int'(txns[idx].ccount) - 1; c >= 0; c--) begin
      key = chg_key[txns[idx].cbase + c];
      if (chg_beat[txns[idx].cbase + c] >= first) begin
        alt_mem.delete(key);
        wild_mem.delete(key);
      end else begin
        if (alt_mem.exists(key) && alt_mem[key] !== chg_old[txns[idx].cbase + c]) wild_mem[key] = 1'b1;
        else alt_mem[key] = chg_old[txns[idx].cbase + c];
      end
    end
  endfunction

  function automatic void drop_p_track(int idx);
    int unsigned s = txns[idx].side;
    foreach (p_track[s][i]) begin
      if (p_track[s][i] == idx) begin
        p_track[s].delete(i);
        break;
      end
    end
  endfunction

  // The parts sent by the end of the grace cycles are final. A burst with no
  // part sent may not have taken a tag at the end, and is then carried if the
  // next session is up when it reaches the head of the requester, so it may
  // still be sent whole or be answered locally.
  function automatic void settle_cuts(int unsigned side);
    int idx;
    int keep[$];
    if (settle_at[side] < 0 || now() <= settle_at[side]) return;
    settle_at[side] = -1;

    foreach (np_track[side][i]) begin
      idx = np_track[side][i];
      if (txns[idx].cut_at >= 0 && txns[idx].parts_sent == 0) txns[idx].cut_at = -1;
      if (txns[idx].cut_at < 0) begin
        keep.push_back(idx);
        continue;
      end
      if (txns[idx].t_first_sent > txns[idx].cut_at) begin
        txns[idx].cut_at = -1;
        keep.push_back(idx);
        continue;
      end
      if (txns[idx].parts_sent < txns[idx].parts) begin
        cut_done[side].push_back(idx);
        cut_parts[side] += txns[idx].parts - txns[idx].parts_sent;
        if (txns[idx].parts > 1) cut_bursts[side]++;
        revert_unsent(idx);
        if ($test$plusargs("trace"))
          $display("TRACE %0d side %0d cut %s after %0d of %0d parts", now(), side, txn_text(idx),
                   txns[idx].parts_sent, txns[idx].parts);
      end
    end
    np_track[side] = keep;

    keep.delete();
    foreach (p_track[side][i]) begin
      idx = p_track[side][i];
      if (txns[idx].abandoned || txns[idx].parts_done == txns[idx].parts) continue;
      keep_unsent(idx, txns[idx].parts_sent * TXN_BEATS);
      if (txns[idx].parts_sent == txns[idx].parts) continue;
      txns[idx].kept = 1'b1;
      kept_parts[side] += txns[idx].parts - txns[idx].parts_sent;
      keep.push_back(idx);
    end
    p_track[side] = keep;
  endfunction

  // A burst with no part sent at the session end may have held no tag then,
  // and such a burst is carried whole in the next session. The bench cannot
  // see the tags, so a first part sent after the end counts as that case.
  function automatic void carry_whole(int idx);
    int unsigned s = txns[idx].side;
    if ($test$plusargs("trace"))
      $display("TRACE %0d side %0d carried whole after the session end at %0d: %s", now(), s, txns[idx].cut_at,
               txn_text(idx));
    cut_parts[s] -= txns[idx].parts;
    if (txns[idx].parts > 1) cut_bursts[s]--;
    txns[idx].cut_at       = -1;
    txns[idx].parts_sent   = 1;
    txns[idx].t_first_sent = now();
    if (txns[idx].parts > 1) np_track[s].push_back(idx);

    // Its beats were taken out of the expected memory at the cut
    if (txns[idx].write && txns[idx].mode != MODE_DOWN) begin
      apply_write(idx);
      txns[idx].poisoned = 1'b0;
      make_uncertain(idx);
    end
  endfunction

  // Posted parts kept at a session end not yet written at the far port
  function automatic int unsigned posted_to_land(int unsigned side);
    int unsigned count = 0;
    foreach (p_track[side][i]) begin
      if (!txns[p_track[side][i]].kept) continue;
      if (txns[p_track[side][i]].parts_issued < txns[p_track[side][i]].parts ||
          txns[p_track[side][i]].parts_done < txns[p_track[side][i]].far_hits)
        count++;
    end
    return count;
  endfunction

  // Called by the monitor when it sees a session end of this side
  function automatic void session_cut(int unsigned side);
    cut_seen_at[side] = now();
    settle_at[side]   = now() + CUT_GRACE;
    foreach (np_track[side][i]) begin
      if (txns[np_track[side][i]].cut_at < 0) txns[np_track[side][i]].cut_at = now();
    end
  endfunction

  // Called by the monitor at the header slot of P_WR
  function automatic void note_p_tx(int unsigned side, logic [127:0] h);
    int idx;
    foreach (p_track[side][i]) begin
      idx = p_track[side][i];
      if (!part_matches(idx, txns[idx].parts_sent, 1'b1, h)) continue;
      txns[idx].parts_sent++;
      return;
    end
  endfunction

  // Called by the monitor at the header slot of NP_RD and NP_WR
  function automatic void note_np_tx(int unsigned side, logic [127:0] h);
    bit write = (h[7:4] == MSG_NP_WR);
    int idx;
    settle_cuts(side);
    foreach (np_track[side][i]) begin
      idx = np_track[side][i];
      if (!part_matches(idx, txns[idx].parts_sent, write, h)) continue;
      if (txns[idx].parts_sent == 0) txns[idx].t_first_sent = now();
      txns[idx].parts_sent++;
      if (txns[idx].parts_sent == txns[idx].parts) np_track[side].delete(i);
      return;
    end
    foreach (cut_done[side][i]) begin
      idx = cut_done[side][i];
      if (txns[idx].parts_sent == 0 && !txns[idx].responded && part_matches(idx, 0, write, h)) begin
        cut_done[side].delete(i);
        carry_whole(idx);
        return;
      end
      for (int unsigned k = txns[idx].parts_sent; k < txns[idx].parts; k++) begin
        if (part_matches(idx, k, write, h)) begin
          tl_error($sformatf("part %0d of %0d sent at side %0d tx_axis after the session end at cycle %0d that cut it after %0d parts, %s",
                             k, txns[idx].parts, side, txns[idx].cut_at, txns[idx].parts_sent, txn_text(idx)));
          return;
        end
      end
    end
  endfunction

  // Responses of parts not sent, checked at B and R
  function automatic void check_unsent_b(int idx, logic [1:0] resp);
    if (!txns[idx].tracked || txns[idx].parts_sent >= txns[idx].parts) return;
    if (resp == RESP_OKAY || (resp == RESP_DECERR && region_resp(region_of(txns[idx].addr)) != RESP_DECERR))
      tl_error($sformatf("BRESP %0d with %0d of %0d parts sent, expected SLVERR, %s", resp, txns[idx].parts_sent,
                         txns[idx].parts, txn_text(idx)));
    if (txns[idx].cut_at < 0) untrack(idx);
  endfunction

  function automatic void check_unsent_r(int idx, int unsigned n, logic [511:0] data, logic [1:0] resp, bit last);
    if (!txns[idx].tracked) return;
    if (part_of_beat(idx, n) >= txns[idx].parts_sent) begin
      if (resp == RESP_OKAY)
        tl_error($sformatf("RRESP OKAY on beat %0d of part %0d, which was never sent, %s", n, part_of_beat(idx, n), txn_text(idx)));
      else if (txns[idx].cut_at >= 0 && (resp != RESP_SLVERR || data != '0))
        tl_error($sformatf("beat %0d of part %0d unsent at a session end returned RRESP %0d, data %s, expected SLVERR and 0, %s",
                           n, part_of_beat(idx, n), resp, data == '0 ? "0" : "not 0", txn_text(idx)));
    end
    if ((last || n >= txns[idx].len) && txns[idx].parts_sent < txns[idx].parts && txns[idx].cut_at < 0) untrack(idx);
  endfunction

  // ===========================================================================
  // Ordering at the far manager port
  // ===========================================================================
  function automatic bit is_np(int idx);
    return !txns[idx].write || (!txns[idx].posted && !txns[idx].posted_either);
  endfunction

  // An NP request may not be issued ahead of a posted write answered at its requester
  // before the NP handshake
  function automatic void check_np_issue(int idx);
    int unsigned s = txns[idx].side;
    int          p;
    if (txns[idx].relaxed || !is_np(idx) || txns[idx].mode != MODE_UP) return;
    foreach (posted_open[s][i]) begin
      p = posted_open[s][i];
      if (txns[p].excused || txns[p].posted_either || !txns[p].responded) continue;
      if (txns[p].t_resp < txns[idx].t_req)
        tl_error($sformatf("order: %s %0d of side %0d (ID %0h addr %0h) issued at the far port before posted write %0d (addr %0h, BRESP at cycle %0d) has its BRESP there",
                           txns[idx].write ? "NP write" : "read", idx, s, txns[idx].id,
                           txns[idx].addr, p, txns[p].addr, txns[p].t_resp));
    end
  endfunction

  // A completion may not be returned ahead of a posted write that the far end
  // answered before it issued the request
  function automatic void check_cpl_return(int idx);
    int unsigned f = 1 - txns[idx].side;
    int          p;
    if (txns[idx].relaxed || txns[idx].mode != MODE_UP || txns[idx].t_far_issue < 0) return;
    foreach (posted_open[f][i]) begin
      p = posted_open[f][i];
      if (txns[p].excused || txns[p].posted_either || !txns[p].responded) continue;
      if (txns[p].t_resp < txns[idx].t_far_issue)
        tl_error($sformatf("order: completion of %s %0d of side %0d returned before posted write %0d of side %0d (addr %0h) has its BRESP at this side's manager port",
                           txns[idx].write ? "write" : "read", idx, txns[idx].side, p, f,
                           txns[p].addr));
    end
  endfunction

  // ===========================================================================
  // Far manager port, called by the memory model of side mem_side
  // ===========================================================================
  // A part that the far receiver dropped is never issued
  function automatic bit all_issued(int idx);
    if (txns[idx].parts_issued == txns[idx].parts) return 1'b1;
    return txns[idx].drop_part >= 0 && txns[idx].drop_part == int'(txns[idx].parts) - 1 &&
           txns[idx].parts_issued == txns[idx].parts - 1;
  endfunction

  // Bytes of a part that the far receiver dropped keep their old values.
  // Called after the request handshake, which entered the new ones.
  function automatic void revert_part(int idx);
    longint unsigned key;
    for (int c = int'(txns[idx].ccount) - 1; c >= 0; c--) begin
      if (part_of_beat(idx, chg_beat[txns[idx].cbase + c]) != txns[idx].drop_part) continue;
      key          = chg_key[txns[idx].cbase + c];
      exp_mem[key] = chg_old[txns[idx].cbase + c];
    end
  endfunction

  function automatic int far_request(int unsigned mem_side, bit write, int unsigned id,
                                     longint unsigned addr, int unsigned len, int unsigned size,
                                     int unsigned burst, int unsigned lock, int unsigned cache,
                                     int unsigned prot, int unsigned qos, int unsigned user);
    int unsigned     s = 1 - mem_side;
    int              idx;
    int              hit = -1;
    int              pos = -1;
    int unsigned     first;
    longint unsigned part_addr;
    int unsigned     part_len;
    far_reqs[mem_side]++;
    last_activity[mem_side] = now();
    if (lock != 0) tl_error($sformatf("far %s on side %0d with AxLOCK %0d", write ? "AW" : "AR", mem_side, lock));
    if (write && id != 0) tl_error($sformatf("far AW on side %0d with AWID %0h, expected 0", mem_side, id));

    // A session end may drop some parts of a request whose outcome is open
    foreach (issue_pending[s][i]) begin
      idx = issue_pending[s][i];
      if (txns[idx].write != write || txns[idx].parts_issued >= txns[idx].parts) continue;
      if (!write && txns[idx].id != id) continue;
      first = txns[idx].parts_issued;
      if (first == txns[idx].drop_part) first++;
      for (int unsigned k = first; k < txns[idx].parts; k++) begin
        if (k != first && txns[idx].mode == MODE_UP) break;
        if (txns[idx].tracked && k >= txns[idx].parts_sent) break;
        part_fields(idx, k, part_addr, part_len);
        if (part_addr != addr || part_len != len || txns[idx].size != size ||
            txns[idx].burst != burst || txns[idx].cache != cache || txns[idx].prot != prot ||
            txns[idx].qos != qos || txns[idx].relaxed != user[0]) continue;
        hit = idx;
        pos = i;
        txns[idx].parts_issued = k;
        break;
      end
      if (hit >= 0) break;
    end
    if (hit < 0) begin
      foreach (local_answers[s][i]) begin
        idx = local_answers[s][i];
        for (int unsigned k = 0; k < txns[idx].parts && write; k++) begin
          part_fields(idx, k, part_addr, part_len);
          if (part_addr == addr && part_len == len && txns[idx].size == size && txns[idx].burst == burst) hit = idx;
        end
      end
      if (hit >= 0) begin
        tl_error($sformatf("order: far AW on side %0d for a posted write taken as answered locally by the SLVERR at cycle %0d, which belonged to a later write of its ID, %s",
                           mem_side, txns[hit].t_resp, txn_text(hit)));
        return -1;
      end
      tl_error($sformatf("far %s on side %0d matches no request: ID %0h addr %0h len %0d size %0d burst %0d cache %0h prot %0h qos %0h user %0d",
                         write ? "AW" : "AR", mem_side, id, addr, len, size, burst, cache, prot, qos, user));
      return -1;
    end

    // Same-ID order and posted order among earlier requests
    for (int i = 0; i < pos; i++) begin
      idx = issue_pending[s][i];
      if (txns[idx].mode != MODE_UP || txns[idx].parts_issued >= txns[idx].parts) continue;
      if (txns[idx].write != write) continue;
      if (txns[idx].id == txns[hit].id && !txns[hit].relaxed)
        tl_error($sformatf("order: %s %0d (ID %0h addr %0h) issued at side %0d before the earlier %0d of the same ID",
                           write ? "write" : "read", hit, txns[hit].id, addr, mem_side, idx));
      else if (write && txns[hit].posted && !txns[hit].posted_either && txns[idx].posted && !txns[idx].posted_either)
        tl_error($sformatf("order: posted write issued at side %0d before an earlier posted write: %s; earlier %s",
                           mem_side, txn_text(hit), txn_text(idx)));
    end

    txns[hit].parts_issued++;
    txns[hit].far_hits++;
    if (txns[hit].t_far_issue < 0) begin
      txns[hit].t_far_issue = now();
      check_np_issue(hit);
    end
    if (all_issued(hit)) begin
      foreach (issue_pending[s][i]) begin
        if (issue_pending[s][i] == hit) begin
          issue_pending[s].delete(i);
          break;
        end
      end
    end
    return hit;
  endfunction

  function automatic void far_done(int idx, logic [1:0] resp);
    int unsigned s = txns[idx].side;
    if (idx < 0) return;
    txns[idx].parts_done++;
    if (resp > txns[idx].far_worst) txns[idx].far_worst = resp;
    if (txns[idx].write && txns[idx].posted && !txns[idx].posted_either && resp != RESP_OKAY)
      exp_p_failed[1 - s]++;
    if (txns[idx].parts_done == txns[idx].parts) begin
      txns[idx].t_far_done = now();
      if (txns[idx].write && txns[idx].posted && !txns[idx].posted_either) drop_p_track(idx);
      foreach (posted_open[s][i]) begin
        if (posted_open[s][i] == idx) begin
          posted_open[s].delete(i);
          break;
        end
      end
      retire(idx);
    end
  endfunction

  // ===========================================================================
  // Responses at the subordinate port
  // ===========================================================================
  function automatic string txn_text(int idx);
    return $sformatf("%s %0d side %0d ID %0h addr %0h len %0d size %0d burst %0d cache %0h relaxed %0d, request at %0d",
                     txns[idx].write ? "write" : "read", idx, txns[idx].side, txns[idx].id,
                     txns[idx].addr, txns[idx].len, txns[idx].size, txns[idx].burst,
                     txns[idx].cache, txns[idx].relaxed, txns[idx].t_req);
  endfunction

  function automatic logic [1:0] expected_resp(int idx);
    region_e region = region_of(txns[idx].addr);
    if (txns[idx].mode == MODE_DOWN) return RESP_SLVERR;
    if (region == REGION_HANG) return RESP_SLVERR;
    if (txns[idx].write && txns[idx].posted) return RESP_OKAY;
    if (txns[idx].drop_part >= 0 && region_resp(region) != RESP_DECERR) return RESP_SLVERR;
    return region_resp(region);
  endfunction

  function automatic void check_b(int idx, logic [1:0] resp);
    logic [1:0] expected = expected_resp(idx);
    bit         ok       = (resp == expected);
    if (txns[idx].posted_either && txns[idx].mode != MODE_DOWN &&
        (resp == RESP_OKAY || resp == region_resp(region_of(txns[idx].addr))))
      ok = 1'b1;
    if ((txns[idx].mode == MODE_EITHER || txns[idx].late_ok) && resp == RESP_SLVERR) ok = 1'b1;
    if (!ok && txns[idx].write && txns[idx].mode == MODE_DOWN && resp == RESP_OKAY)
      tl_error($sformatf("order: BRESP OKAY for a write accepted while the session was down, expected its local SLVERR, so the B of an earlier write of its ID came after this write's, %s",
                         txn_text(idx)));
    else if (!ok) tl_error($sformatf("BRESP %0d, expected %0d, %s", resp, expected, txn_text(idx)));
    if (ok) check_b_owner(idx, resp);
    txns[idx].got_resp  = resp;
    txns[idx].responded = 1'b1;
    txns[idx].t_resp    = now();
    if (resp == RESP_SLVERR) slverr_cycles[txns[idx].side][now()] = 1'b1;
    if (resp == RESP_DECERR) decerr_cycles[txns[idx].side][now()] = 1'b1;
    if (txns[idx].t_first_resp < 0) txns[idx].t_first_resp = now();
    last_activity[txns[idx].side] = now();
    if (resp == RESP_SLVERR && txns[idx].mode != MODE_DOWN && txns[idx].drop_part < 0) make_uncertain(idx);
    if (txns[idx].posted_either && np_wr_maybe[txns[idx].side].exists(txns[idx].id) &&
        np_wr_maybe[txns[idx].side][txns[idx].id] != 0) begin
      np_wr_maybe[txns[idx].side][txns[idx].id]--;
      np_wr_closed_now[txns[idx].side][txns[idx].id] = 1'b1;
    end
    if (!txns[idx].posted && !txns[idx].posted_either && txns[idx].mode != MODE_DOWN) begin
      if (np_wr_open[txns[idx].side].exists(txns[idx].id) && np_wr_open[txns[idx].side][txns[idx].id] > 0) begin
        np_wr_open[txns[idx].side][txns[idx].id]--;
        np_wr_closed_now[txns[idx].side][txns[idx].id] = 1'b1;
      end
    end
    if (resp == RESP_OKAY && !txns[idx].posted) check_cpl_return(idx);
    check_unsent_b(idx, resp);
    retire(idx);
  endfunction

  // The manager takes every B for the oldest open write of its ID, so a B that
  // left ahead of an earlier one of its ID shows as an answer that the write
  // it is taken for cannot have. A posted write is answered OKAY once queued,
  // or SLVERR when it is answered locally, and then nothing of it is sent. A
  // non-posted OKAY comes from the far port, after every part had its BRESP.
  function automatic void check_b_owner(int idx, logic [1:0] resp);
    if (!txns[idx].write || txns[idx].posted_either || txns[idx].mode == MODE_DOWN) return;
    if (txns[idx].posted && resp != RESP_OKAY) begin
      if (txns[idx].parts_sent != 0 || txns[idx].parts_issued != 0)
        tl_error($sformatf("order: BRESP %0d for a posted write with %0d parts sent and %0d issued at the far port, expected OKAY, %s",
                           resp, txns[idx].parts_sent, txns[idx].parts_issued, txn_text(idx)));
      else answered_locally(idx);
    end
    if (!txns[idx].posted && resp == RESP_OKAY && txns[idx].parts_done < txns[idx].parts)
      tl_error($sformatf("order: BRESP OKAY for a non-posted write with %0d of %0d parts answered at the far port, %s",
                         txns[idx].parts_done, txns[idx].parts, txn_text(idx)));
  endfunction

  // A posted write answered locally for a session end never reaches the far port
  function automatic void answered_locally(int idx);
    local_answers[txns[idx].side].push_back(idx);
    drop_p_track(idx);
    txns[idx].kept = 1'b0;
    revert_write(idx);
    if ($test$plusargs("trace")) $display("TRACE %0d side %0d answered locally: %s", now(), txns[idx].side, txn_text(idx));
  endfunction

  function automatic void check_r(int idx, logic [511:0] data, logic [1:0] resp, bit last);
    int unsigned     n        = txns[idx].beats_got;
    int unsigned     target   = 1 - txns[idx].side;
    logic [1:0]      expected = expected_resp(idx);
    longint unsigned a;
    longint unsigned base;
    logic [63:0]     lanes;
    bit              data_ok  = 1'b1;
    bit              resp_ok;
    int              bad_lane = -1;

    rdata_got[longint'(idx) * 256 + n] = data;
    if (resp == RESP_SLVERR) slverr_cycles[txns[idx].side][now()] = 1'b1;
    if (resp == RESP_DECERR) decerr_cycles[txns[idx].side][now()] = 1'b1;
    rresp_got[longint'(idx) * 256 + n] = resp;
    if (n == 0) begin
      txns[idx].t_first_resp = now();
      if (resp == RESP_OKAY) check_cpl_return(idx);
    end
    last_activity[txns[idx].side] = now();
    if (last != (n == txns[idx].len))
      tl_error($sformatf("RLAST %0d on beat %0d, %s", last, n, txn_text(idx)));

    resp_ok = (resp == expected);
    if ((txns[idx].mode == MODE_EITHER || txns[idx].late_ok) && resp == RESP_SLVERR) resp_ok = 1'b1;
    if (!resp_ok) tl_error($sformatf("RRESP %0d on beat %0d, expected %0d, %s", resp, n, expected, txn_text(idx)));

    // Data of a carried OKAY beat, or zero data of a beat answered for a session end
    if (resp == RESP_OKAY && !txns[idx].raw) begin
      a     = txn_beat_addr(idx, n);
      base  = a & ~longint'(BUS_BYTES - 1);
      lanes = txn_lanes(idx, n);
      for (int l = 0; l < 64; l++) begin
        if (lanes[l] && !exp_byte_ok(target, base + l, data[8*l+:8])) begin
          data_ok  = 1'b0;
          if (bad_lane < 0) bad_lane = l;
        end
      end
      if (!data_ok)
        tl_error($sformatf("RDATA beat %0d lane %0d = %02h, expected %02h, %s", n, bad_lane,
                           data[8*bad_lane+:8], exp_byte(target, base + bad_lane), txn_text(idx)));
    end else if (resp == RESP_SLVERR && txns[idx].mode != MODE_UP && !txns[idx].late_ok && data != '0 &&
                 region_resp(region_of(txns[idx].addr)) == RESP_OKAY) begin
      tl_error($sformatf("RDATA of a session-end SLVERR beat %0d not zero, %s", n, txn_text(idx)));
    end

    check_unsent_r(idx, n, data, resp, last);
    txns[idx].beats_got++;
    if (last || txns[idx].beats_got > txns[idx].len) begin
      txns[idx].got_resp  = resp;
      txns[idx].responded = 1'b1;
      txns[idx].t_resp    = now();
      retire(idx);
    end
  endfunction

  // ===========================================================================
  // Session events
  // ===========================================================================
  // Everything open may or may not complete. Posted writes still in flight are
  // excused from the ordering checks, because they may be lost.
  function automatic void session_uncertain(int unsigned side);
    int idx;
    int answered[$];
    // Requests not yet at the port take their class at their handshake
    foreach (open_txns[side][i]) begin
      idx = open_txns[side][i];
      if (!txns[idx].handshaken) continue;
      if (txns[idx].mode == MODE_UP) begin
        txns[idx].mode = MODE_EITHER;
        make_uncertain(idx);
      end
      txns[idx].excused = 1'b1;
      if (txns[idx].responded) answered.push_back(idx);
    end
    foreach (posted_open[side][i]) txns[posted_open[side][i]].excused = 1'b1;

    // A posted write already answered may never reach the far port now, so it
    // is retired here rather than at a far issue that may not come
    foreach (answered[i]) retire(answered[i]);
  endfunction

  // The manager of a reset end loses its outstanding transactions
  function automatic void abandon(int unsigned side);
    int idx;
    int keep[$];
    foreach (open_txns[side][i]) begin
      idx = open_txns[side][i];
      if (!txns[idx].responded) begin
        txns[idx].abandoned = 1'b1;
        if (txns[idx].handshaken) begin
          txns[idx].mode = MODE_EITHER;
          make_uncertain(idx);
        end
      end
    end
    foreach (p_track[side][i]) keep_unsent(p_track[side][i], txns[p_track[side][i]].parts * TXN_BEATS);
    p_track[side].delete();
    foreach (open_txns[side][i]) begin
      idx = open_txns[side][i];
      if (txn_finished(idx)) release_page(idx);
      else keep.push_back(idx);
    end
    open_txns[side] = keep;
    np_wr_open[side].delete();
    np_wr_maybe[side].delete();
  endfunction

  // Forget requests that can no longer reach the far port
  function automatic void clear_pending(int unsigned side);
    int keep[$];
    foreach (issue_pending[side][i]) begin
      if (txns[issue_pending[side][i]].mode == MODE_UP) keep.push_back(issue_pending[side][i]);
    end
    issue_pending[side] = keep;
    keep.delete();
    foreach (posted_open[side][i]) begin
      if (!txns[posted_open[side][i]].excused) keep.push_back(posted_open[side][i]);
    end
    posted_open[side] = keep;
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================
  function automatic void dump_open();
    int shown;
    for (int unsigned s = 0; s < SIDES; s++) begin
      shown = 0;
      $display("INFO side %0d: %0d open, %0d waiting for the far port, %0d posted open", s, open_txns[s].size(),
               issue_pending[s].size(), posted_open[s].size());
      foreach (open_txns[s][i]) begin
        if (shown++ >= 12) break;
        $display("INFO open %s: posted %0d%0d, handshake %0d at %0d, responded %0d, beats %0d, parts issued %0d done %0d of %0d",
                 txn_text(open_txns[s][i]), txns[open_txns[s][i]].posted, txns[open_txns[s][i]].posted_either,
                 txns[open_txns[s][i]].handshaken, txns[open_txns[s][i]].t_req,
                 txns[open_txns[s][i]].responded, txns[open_txns[s][i]].beats_got,
                 txns[open_txns[s][i]].parts_issued, txns[open_txns[s][i]].parts_done, txns[open_txns[s][i]].parts);
      end
    end
  endfunction

  function automatic void final_checks();
    int          idx;
    int unsigned unfinished = 0;
    longint unsigned key;
    for (int unsigned s = 0; s < SIDES; s++) begin
      foreach (open_txns[s][i]) begin
        idx = open_txns[s][i];
        if (!txn_finished(idx)) begin
          unfinished++;
          if (unfinished <= 5) tl_error($sformatf("unfinished at the end: %s, responded %0d, parts issued %0d done %0d of %0d",
                                                  txn_text(idx), txns[idx].responded,
                                                  txns[idx].parts_issued, txns[idx].parts_done,
                                                  txns[idx].parts));
        end
      end
    end
    if (unfinished > 5) tl_error($sformatf("%0d transactions unfinished", unfinished));

    // Every request carried in a session issued exactly once per part
    foreach (txns[i]) begin
      if (txns[i].mode == MODE_UP && txns[i].responded && !txns[i].excused &&
          !all_issued(i) && !(txns[i].late_ok && txns[i].got_resp == RESP_SLVERR) &&
          region_of(txns[i].addr) != REGION_HANG)
        tl_error($sformatf("%s issued %0d times at the far port, expected %0d", txn_text(i),
                           txns[i].parts_issued, txns[i].parts));
    end

    // Every byte of both memories
    foreach (far_mem[k]) begin
      key = k;
      if (!exp_byte_ok(key >> 60, key & 64'h0FFF_FFFF_FFFF_FFFF, far_mem[k])) begin
        tl_error($sformatf("memory of side %0d at %0h = %02h, expected %02h", key >> 60,
                           key & 64'h0FFF_FFFF_FFFF_FFFF, far_mem[k], exp_byte(key >> 60, key & 64'h0FFF_FFFF_FFFF_FFFF)));
        break;
      end
    end
    foreach (exp_mem[k]) begin
      key = k;
      if (!far_mem.exists(key) && !exp_byte_ok(key >> 60, key & 64'h0FFF_FFFF_FFFF_FFFF, init_byte(key))) begin
        tl_error($sformatf("memory of side %0d at %0h never written, expected %02h", key >> 60,
                           key & 64'h0FFF_FFFF_FFFF_FFFF, exp_mem[k]));
        break;
      end
    end
  endfunction

endpackage
