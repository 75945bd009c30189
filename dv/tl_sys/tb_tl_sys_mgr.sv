// =============================================================================
// tb_tl_sys_mgr.sv : AXI4 manager with reference memory of the far die
// =============================================================================

module tb_tl_sys_mgr
  import tb_tl_sys_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter string       NAME = "manager",
  parameter int unsigned SIDE = 0
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [63:0]          cycle_i,

  output logic [ID_W-1:0]      awid_o,
  output logic [ADDR_W-1:0]    awaddr_o,
  output logic [7:0]           awlen_o,
  output logic [2:0]           awsize_o,
  output logic [1:0]           awburst_o,
  output logic                 awlock_o,
  output logic [3:0]           awcache_o,
  output logic [2:0]           awprot_o,
  output logic [3:0]           awqos_o,
  output logic                 awuser_o,
  output logic                 awvalid_o,
  input  logic                 awready_i,

  output logic [BUS_W-1:0]     wdata_o,
  output logic [BUS_BYTES-1:0] wstrb_o,
  output logic                 wlast_o,
  output logic                 wvalid_o,
  input  logic                 wready_i,

  input  logic [ID_W-1:0]      bid_i,
  input  logic [1:0]           bresp_i,
  input  logic                 bvalid_i,
  output logic                 bready_o,

  output logic [ID_W-1:0]      arid_o,
  output logic [ADDR_W-1:0]    araddr_o,
  output logic [7:0]           arlen_o,
  output logic [2:0]           arsize_o,
  output logic [1:0]           arburst_o,
  output logic                 arlock_o,
  output logic [3:0]           arcache_o,
  output logic [2:0]           arprot_o,
  output logic [3:0]           arqos_o,
  output logic                 aruser_o,
  output logic                 arvalid_o,
  input  logic                 arready_i,

  input  logic [ID_W-1:0]      rid_i,
  input  logic [BUS_W-1:0]     rdata_i,
  input  logic [1:0]           rresp_i,
  input  logic                 rlast_i,
  input  logic                 rvalid_i,
  output logic                 rready_o
);

  // The far memory sits on the other die
  localparam int unsigned FAR_SIDE = 1 - SIDE;
  localparam int unsigned QUEUE_AHEAD = 4;

  typedef struct {
    line_t data;
    mask_t strb;
    bit    last;
  } w_beat_t;

  typedef struct {
    ax_t             ax;
    longint unsigned low;
    longint unsigned high;
    longint unsigned issued;
  } write_t;

  typedef struct {
    ax_t             ax;
    longint unsigned low;
    longint unsigned high;
    int unsigned     beat;
    bit              failed;
    longint unsigned issued;
    longint unsigned accepted;
  } read_t;

  // ===========================================================================
  // Settings and statistics
  // ===========================================================================
  int unsigned     b_ready_percent;
  int unsigned     r_ready_percent;
  bit              errors_allowed;
  bit              release_next;
  logic [1:0]      last_rresp[IDS];
  logic [63:0]     rng;

  longint unsigned writes_done;
  longint unsigned reads_done;
  longint unsigned error_responses;
  longint unsigned r_beats;
  longint unsigned aw_stalls;
  longint unsigned read_time_sum;
  longint unsigned read_time_max;
  longint unsigned read_time_count;
  longint unsigned w_stalls;
  longint unsigned ar_stalls;
  longint unsigned r_bytes;
  longint unsigned last_response;
  longint unsigned ar_handshake;
  longint unsigned aw_handshake;
  longint unsigned w_last_handshake;
  longint unsigned w_handshake;
  longint unsigned r_first_valid;
  longint unsigned b_first_valid;

  // ===========================================================================
  // Reference memory and in-flight state
  // ===========================================================================
  line_t           ref_line[longint unsigned];
  mask_t           ref_known[longint unsigned];
  int unsigned     line_writes[longint unsigned];
  int unsigned     line_writer[longint unsigned];
  int unsigned     line_reads[longint unsigned];

  ax_t             aw_queue[$];
  w_beat_t         w_queue[$];
  ax_t             ar_queue[$];
  write_t          write_out[IDS][$];
  read_t           read_out[IDS][$];

  logic            bvalid_q;
  logic            rvalid_q;

  initial begin
    b_ready_percent  = 100;
    r_ready_percent  = 100;
    errors_allowed   = 1'b0;
    release_next     = 1'b0;
    foreach (last_rresp[i]) last_rresp[i] = RESP_OKAY;
    writes_done      = 0;
    reads_done       = 0;
    error_responses  = 0;
    r_beats          = 0;
    aw_stalls        = 0;
    read_time_sum    = 0;
    read_time_max    = 0;
    read_time_count  = 0;
    w_stalls         = 0;
    ar_stalls        = 0;
    r_bytes          = 0;
    last_response    = 0;
    ar_handshake     = 0;
    aw_handshake     = 0;
    w_last_handshake = 0;
    w_handshake      = 0;
    r_first_valid    = 0;
    b_first_valid    = 0;
    bvalid_q         = 1'b0;
    rvalid_q         = 1'b0;
    awvalid_o        = 1'b0;
    wvalid_o         = 1'b0;
    arvalid_o        = 1'b0;
    bready_o         = 1'b0;
    rready_o         = 1'b0;
    aw_current       = '{burst: BURST_INCR, default: 0};
    ar_current       = '{burst: BURST_INCR, default: 0};
    wdata_o          = '0;
    wstrb_o          = '0;
    wlast_o          = 1'b0;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic seed(input longint unsigned value);
    rng = 64'h2545f4914f6cdd1d ^ (value * 64'h9e3779b97f4a7c15) ^ (64'(SIDE + 7) << 40);
    if (rng == 0) rng = 64'h1;
  endtask

  function automatic int unsigned random(int unsigned range);
    logic [63:0] value;
    value = xorshift(rng);
    return (range == 0) ? 0 : int'(value[47:16] % range);
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < BUS_BYTES / 8; w++) value[64*w+:64] = xorshift(rng);
    return value;
  endfunction

  function automatic line_t ref_get(longint unsigned line);
    if (!ref_line.exists(line)) begin
      ref_line[line]  = initial_line(FAR_SIDE, line);
      ref_known[line] = '1;
    end
    return ref_line[line];
  endfunction

  function automatic int unsigned count_of(ref int unsigned counts[longint unsigned],
                                           input longint unsigned key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  function automatic void add_count(ref int unsigned counts[longint unsigned],
                                    input longint unsigned key, input int delta);
    int value;
    value = int'(count_of(counts, key)) + delta;
    if (value <= 0) counts.delete(key);
    else counts[key] = value;
  endfunction

  // A read waits for writes in flight on its lines, and a write for reads and
  // for writes of another ID, so that every read has one expected value
  function automatic bit write_blocked(ax_t ax, longint unsigned low, longint unsigned high);
    for (longint unsigned line = low; line <= high; line++) begin
      if (count_of(line_reads, line) != 0) return 1'b1;
      if (count_of(line_writes, line) != 0 && line_writer[line] != ax.id) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit read_blocked(longint unsigned low, longint unsigned high);
    for (longint unsigned line = low; line <= high; line++) begin
      if (count_of(line_writes, line) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned total;
    total = aw_queue.size() + ar_queue.size() + w_queue.size();
    for (int i = 0; i < IDS; i++) total += write_out[i].size() + read_out[i].size();
    return total;
  endfunction

  // Bytes of the lines become unknown, for writes whose outcome is unknown
  function automatic void forget_lines(longint unsigned low, longint unsigned high);
    for (longint unsigned line = low; line <= high; line++) begin
      void'(ref_get(line));
      ref_known[line] = '0;
    end
  endfunction

  // A transaction answered with an error may never have left this die
  function automatic void forgive(ax_t ax, bit read);
    ax_t parts[$];
    split_burst(ax, parts);
    foreach (parts[i]) far_forgive(FAR_SIDE, far_key(parts[i], read));
  endfunction

  function automatic void forget_all();
    foreach (ref_known[line]) ref_known[line] = '0;
  endfunction

  // ===========================================================================
  // Issue
  // ===========================================================================
  task automatic write_burst(input ax_t ax, input bit full_strobes);
    longint unsigned low;
    longint unsigned high;
    ax_t             parts[$];
    w_beat_t         beat;
    mask_t           lanes;
    line_t           value;
    line_t           noise;
    longint unsigned line;

    burst_lines(ax, low, high);
    while (write_blocked(ax, low, high) || aw_queue.size() >= QUEUE_AHEAD ||
           w_queue.size() >= QUEUE_AHEAD * 16 || !rst_ni) begin
      @(posedge clk_i);
    end

    for (int unsigned n = 0; n <= ax.len; n++) begin
      lanes     = beat_lanes(ax, n);
      beat.data = random_line();
      beat.strb = lanes;
      if (!full_strobes) begin
        noise = random_line();
        case (random(4))
          0: beat.strb = lanes & noise[BUS_BYTES-1:0];
          1: beat.strb = lanes & ~(mask_t'(1) << random(BUS_BYTES));
          default: ;
        endcase
      end
      beat.last = (n == ax.len);
      line      = beat_line(ax, n);
      value     = ref_get(line);
      for (int b = 0; b < BUS_BYTES; b++) begin
        if (beat.strb[b]) begin
          value[8*b+:8]      = beat.data[8*b+:8];
          ref_known[line][b] = 1'b1;
        end
      end
      ref_line[line] = value;
      w_queue.push_back(beat);
    end

    for (longint unsigned l = low; l <= high; l++) begin
      add_count(line_writes, l, 1);
      line_writer[l] = ax.id;
    end
    split_burst(ax, parts);
    foreach (parts[i]) far_expect(FAR_SIDE, far_key(parts[i], 1'b0));
    write_out[ax.id].push_back('{ax: ax, low: low, high: high, issued: cycle_i});
    aw_queue.push_back(ax);
  endtask

  // Queues a read while the port is in reset, to be presented in the first
  // cycle after the release that follows the next clock edge
  function automatic void read_at_release(input ax_t ax);
    longint unsigned low;
    longint unsigned high;
    burst_lines(ax, low, high);
    for (longint unsigned l = low; l <= high; l++) begin
      void'(ref_get(l));
      add_count(line_reads, l, 1);
    end
    far_expect(FAR_SIDE, far_key(ax, 1'b1));
    read_out[ax.id].push_back('{ax: ax, low: low, high: high, beat: 0, failed: 1'b0,
                               issued: cycle_i, accepted: 0});
    ar_queue.push_front(ax);
    release_next = 1'b1;
  endfunction

  task automatic read_burst(input ax_t ax);
    longint unsigned low;
    longint unsigned high;
    ax_t             parts[$];

    burst_lines(ax, low, high);
    while (read_blocked(low, high) || ar_queue.size() >= QUEUE_AHEAD || !rst_ni) begin
      @(posedge clk_i);
    end

    for (longint unsigned l = low; l <= high; l++) begin
      void'(ref_get(l));
      add_count(line_reads, l, 1);
    end
    split_burst(ax, parts);
    foreach (parts[i]) far_expect(FAR_SIDE, far_key(parts[i], 1'b1));
    read_out[ax.id].push_back('{ax: ax, low: low, high: high, beat: 0, failed: 1'b0,
                               issued: cycle_i, accepted: 0});
    ar_queue.push_back(ax);
  endtask

  task automatic wait_done(input longint unsigned limit, output bit done);
    longint unsigned start;
    start = cycle_i;
    done  = 1'b1;
    while (outstanding() != 0) begin
      @(posedge clk_i);
      if (cycle_i - start > limit) begin
        done = 1'b0;
        return;
      end
    end
  endtask

  // Transactions still waiting for their response, for a failure report
  function automatic void dump(int unsigned limit);
    int unsigned shown;
    shown = 0;
    $display("INFO %s: %0d AW, %0d W beats and %0d AR not yet taken, last AW taken at %0d, last W at %0d, last AR at %0d",
             NAME, aw_queue.size(), w_queue.size(), ar_queue.size(), aw_handshake, w_handshake,
             ar_handshake);
    for (int i = 0; i < IDS; i++) begin
      foreach (write_out[i][k]) begin
        if (shown++ < limit) begin
          $display("INFO %s: write ID %0d addr %0h len %0d size %0d burst %0d cache %0h queued at %0d outstanding",
                   NAME, i, write_out[i][k].ax.addr, write_out[i][k].ax.len, write_out[i][k].ax.size,
                   write_out[i][k].ax.burst, write_out[i][k].ax.cache, write_out[i][k].issued);
        end
      end
      foreach (read_out[i][k]) begin
        if (shown++ < limit) begin
          $display("INFO %s: read ID %0d addr %0h len %0d size %0d burst %0d accepted at %0d, %0d beats returned",
                   NAME, i, read_out[i][k].ax.addr, read_out[i][k].ax.len, read_out[i][k].ax.size,
                   read_out[i][k].ax.burst, read_out[i][k].accepted, read_out[i][k].beat);
        end
      end
    end
  endfunction

  // Reset of this die: every transaction of the port is gone
  function automatic void drop_all();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    for (int i = 0; i < IDS; i++) begin
      foreach (write_out[i][k]) begin
        forget_lines(write_out[i][k].low, write_out[i][k].high);
        forgive(write_out[i][k].ax, 1'b0);
      end
      foreach (read_out[i][k]) forgive(read_out[i][k].ax, 1'b1);
      write_out[i].delete();
      read_out[i].delete();
    end
    line_writes.delete();
    line_writer.delete();
    line_reads.delete();
  endfunction

  // ===========================================================================
  // Channel drivers
  // ===========================================================================
  ax_t aw_current;
  ax_t ar_current;

  assign awid_o    = ID_W'(aw_current.id);
  assign awaddr_o  = ADDR_W'(aw_current.addr);
  assign awlen_o   = 8'(aw_current.len);
  assign awsize_o  = 3'(aw_current.size);
  assign awburst_o = aw_current.burst;
  assign awlock_o  = aw_current.lock;
  assign awcache_o = aw_current.cache;
  assign awprot_o  = aw_current.prot;
  assign awqos_o   = aw_current.qos;
  assign awuser_o  = aw_current.user;

  assign arid_o    = ID_W'(ar_current.id);
  assign araddr_o  = ADDR_W'(ar_current.addr);
  assign arlen_o   = 8'(ar_current.len);
  assign arsize_o  = 3'(ar_current.size);
  assign arburst_o = ar_current.burst;
  assign arlock_o  = ar_current.lock;
  assign arcache_o = ar_current.cache;
  assign arprot_o  = ar_current.prot;
  assign arqos_o   = ar_current.qos;
  assign aruser_o  = ar_current.user;

  function automatic void mark_accepted(int unsigned id);
    foreach (read_out[id][k]) begin
      if (read_out[id][k].accepted == 0) begin
        read_out[id][k].accepted = cycle_i;
        return;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      arvalid_o <= 1'b0;

      // A read queued for the first cycle after the release
      if (release_next && ar_queue.size() != 0) begin
        ar_current <= ar_queue[0];
        arvalid_o  <= 1'b1;
      end
      release_next = 1'b0;
      bready_o  <= 1'b0;
      rready_o  <= 1'b0;
    end else begin
      if (awvalid_o && !awready_i) aw_stalls++;
      if (wvalid_o && !wready_i) w_stalls++;
      if (arvalid_o && !arready_i) ar_stalls++;

      // AW
      if (awvalid_o && awready_i) begin
        void'(aw_queue.pop_front());
        aw_handshake = cycle_i;
      end
      if (aw_queue.size() != 0) begin
        aw_current <= aw_queue[0];
        awvalid_o  <= 1'b1;
      end else awvalid_o <= 1'b0;

      // W
      if (wvalid_o && wready_i) begin
        if (wlast_o) w_last_handshake = cycle_i;
        w_handshake = cycle_i;
        void'(w_queue.pop_front());
      end
      if (w_queue.size() != 0) begin
        wdata_o  <= w_queue[0].data;
        wstrb_o  <= w_queue[0].strb;
        wlast_o  <= w_queue[0].last;
        wvalid_o <= 1'b1;
      end else wvalid_o <= 1'b0;

      // AR
      if (arvalid_o && arready_i) begin
        mark_accepted(ar_queue.pop_front().id);
        ar_handshake = cycle_i;
      end
      if (ar_queue.size() != 0) begin
        ar_current <= ar_queue[0];
        arvalid_o  <= 1'b1;
      end else arvalid_o <= 1'b0;

      bready_o <= random(100) < b_ready_percent;
      rready_o <= random(100) < r_ready_percent;
    end
  end

  // ===========================================================================
  // Response checks
  // ===========================================================================
  function automatic void take_b();
    write_t entry;
    int unsigned id;
    id = int'(bid_i);
    last_response = cycle_i;
    if (id >= IDS || write_out[id].size() == 0) begin
      sb_error($sformatf("%s: B with ID %0d and no write outstanding", NAME, id));
      return;
    end
    entry = write_out[id].pop_front();
    if (bresp_i != RESP_OKAY) begin
      error_responses++;
      if (!(errors_allowed && bresp_i == RESP_SLVERR)) begin
        sb_error($sformatf("%s: write ID %0d addr %0h answered %0d", NAME, id, entry.ax.addr,
                           bresp_i));
      end
      forget_lines(entry.low, entry.high);
      forgive(entry.ax, 1'b0);
    end
    for (longint unsigned l = entry.low; l <= entry.high; l++) add_count(line_writes, l, -1);
    writes_done++;
  endfunction

  function automatic void take_r();
    int unsigned     id;
    longint unsigned line;
    mask_t           lanes;
    mask_t           known;
    line_t           expected;
    int unsigned     wrong;
    id = int'(rid_i);
    last_response = cycle_i;
    if (id >= IDS || read_out[id].size() == 0) begin
      sb_error($sformatf("%s: R with ID %0d and no read outstanding", NAME, id));
      return;
    end
    lanes = beat_lanes(read_out[id][0].ax, read_out[id][0].beat);
    line  = beat_line(read_out[id][0].ax, read_out[id][0].beat);
    r_beats++;
    r_bytes += 1 << read_out[id][0].ax.size;

    // Data, or zeros on an error beat
    if (rresp_i != RESP_OKAY) begin
      error_responses++;
      expected = '0;
      known    = lanes;
      if (!read_out[id][0].failed) forgive(read_out[id][0].ax, 1'b1);
      read_out[id][0].failed = 1'b1;
      if (!(errors_allowed && rresp_i == RESP_SLVERR)) begin
        sb_error($sformatf("%s: read ID %0d addr %0h beat %0d answered %0d", NAME, id,
                           read_out[id][0].ax.addr, read_out[id][0].beat, rresp_i));
      end
    end else begin
      expected = ref_get(line);
      known    = lanes & ref_known[line];
    end
    wrong = 0;
    for (int b = 0; b < BUS_BYTES; b++) begin
      if (known[b] && rdata_i[8*b+:8] !== expected[8*b+:8]) wrong++;
    end
    if (wrong != 0) begin
      sb_error($sformatf("%s: read ID %0d addr %0h beat %0d resp %0d: %0d bytes differ (line %0h)",
                         NAME, id, read_out[id][0].ax.addr, read_out[id][0].beat, rresp_i, wrong,
                         line));
    end

    if (rlast_i != (read_out[id][0].beat == read_out[id][0].ax.len)) begin
      sb_error($sformatf("%s: read ID %0d addr %0h RLAST %0b on beat %0d of %0d", NAME, id,
                         read_out[id][0].ax.addr, rlast_i, read_out[id][0].beat,
                         read_out[id][0].ax.len + 1));
    end
    if (read_out[id][0].beat == read_out[id][0].ax.len || rlast_i) begin
      last_rresp[id] = rresp_i;
      if (read_out[id][0].accepted != 0) begin
        read_time_sum += cycle_i - read_out[id][0].accepted;
        read_time_count++;
        if (cycle_i - read_out[id][0].accepted > read_time_max) begin
          read_time_max = cycle_i - read_out[id][0].accepted;
        end
      end
      for (longint unsigned l = read_out[id][0].low; l <= read_out[id][0].high; l++) begin
        add_count(line_reads, l, -1);
      end
      void'(read_out[id].pop_front());
      reads_done++;
    end else read_out[id][0].beat++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (bvalid_i && !bvalid_q) b_first_valid = cycle_i;
      if (rvalid_i && !rvalid_q) r_first_valid = cycle_i;
      if (bvalid_i && bready_o) take_b();
      if (rvalid_i && rready_o) take_r();
      bvalid_q = bvalid_i && !bready_o;
      rvalid_q = rvalid_i && !rready_o;
    end else begin
      bvalid_q = 1'b0;
      rvalid_q = 1'b0;
      if (bvalid_i) sb_error($sformatf("%s: BVALID in reset", NAME));
      if (rvalid_i) sb_error($sformatf("%s: RVALID in reset", NAME));
    end
  end

endmodule
