// =============================================================================
// tb_tl_sys_mem.sv : AXI4 memory on a far manager port
// =============================================================================

module tb_tl_sys_mem
  import tb_tl_sys_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter string       NAME = "memory",
  parameter int unsigned SIDE = 0
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [63:0]          cycle_i,

  input  logic [ID_W-1:0]      awid_i,
  input  logic [ADDR_W-1:0]    awaddr_i,
  input  logic [7:0]           awlen_i,
  input  logic [2:0]           awsize_i,
  input  logic [1:0]           awburst_i,
  input  logic                 awlock_i,
  input  logic [3:0]           awcache_i,
  input  logic [2:0]           awprot_i,
  input  logic [3:0]           awqos_i,
  input  logic                 awuser_i,
  input  logic                 awvalid_i,
  output logic                 awready_o,

  input  logic [BUS_W-1:0]     wdata_i,
  input  logic [BUS_BYTES-1:0] wstrb_i,
  input  logic                 wlast_i,
  input  logic                 wvalid_i,
  output logic                 wready_o,

  output logic [ID_W-1:0]      bid_o,
  output logic [1:0]           bresp_o,
  output logic                 bvalid_o,
  input  logic                 bready_i,

  input  logic [ID_W-1:0]      arid_i,
  input  logic [ADDR_W-1:0]    araddr_i,
  input  logic [7:0]           arlen_i,
  input  logic [2:0]           arsize_i,
  input  logic [1:0]           arburst_i,
  input  logic                 arlock_i,
  input  logic [3:0]           arcache_i,
  input  logic [2:0]           arprot_i,
  input  logic [3:0]           arqos_i,
  input  logic                 aruser_i,
  input  logic                 arvalid_i,
  output logic                 arready_o,

  output logic [ID_W-1:0]      rid_o,
  output logic [BUS_W-1:0]     rdata_o,
  output logic [1:0]           rresp_o,
  output logic                 rlast_o,
  output logic                 rvalid_o,
  input  logic                 rready_i
);

  typedef struct {
    ax_t             ax;
    int unsigned     beat;
    longint unsigned due;
  } burst_t;

  typedef struct {
    int unsigned     id;
    longint unsigned due;
  } b_entry_t;

  // ===========================================================================
  // Settings and statistics
  // ===========================================================================
  int unsigned     aw_ready_percent;
  int unsigned     w_ready_percent;
  int unsigned     ar_ready_percent;
  int unsigned     read_latency;
  int unsigned     read_jitter;
  int unsigned     write_latency;
  bit              interleave;
  logic [63:0]     rng;

  longint unsigned w_beats;
  longint unsigned w_bytes;
  longint unsigned aw_count;
  longint unsigned ar_count;
  longint unsigned last_response;
  longint unsigned r_last_handshake;
  longint unsigned b_handshake;
  longint unsigned arvalid_first;
  longint unsigned awvalid_first;
  logic            arvalid_q;
  logic            awvalid_q;

  // ===========================================================================
  // State
  // ===========================================================================
  line_t           mem_line[longint unsigned];
  burst_t          write_queue[$];
  b_entry_t        b_queue[$];
  burst_t          read_queue[$];
  int              read_current;

  initial begin
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    ar_ready_percent = 100;
    read_latency     = 4;
    read_jitter      = 0;
    write_latency    = 2;
    interleave       = 1'b0;
    w_beats          = 0;
    w_bytes          = 0;
    aw_count         = 0;
    ar_count         = 0;
    last_response    = 0;
    r_last_handshake = 0;
    b_handshake      = 0;
    arvalid_first    = 0;
    awvalid_first    = 0;
    arvalid_q        = 1'b0;
    awvalid_q        = 1'b0;
    read_current     = -1;
    awready_o        = 1'b0;
    wready_o         = 1'b0;
    arready_o        = 1'b0;
    bvalid_o         = 1'b0;
    rvalid_o         = 1'b0;
    bid_o            = '0;
    bresp_o          = RESP_OKAY;
    rid_o            = '0;
    rdata_o          = '0;
    rresp_o          = RESP_OKAY;
    rlast_o          = 1'b0;
  end

  task automatic seed(input longint unsigned value);
    rng = 64'h6a09e667f3bcc909 ^ (value * 64'hbb67ae8584caa73b) ^ (64'(SIDE + 3) << 44);
    if (rng == 0) rng = 64'h1;
  endtask

  function automatic int unsigned random(int unsigned range);
    logic [63:0] value;
    value = xorshift(rng);
    return (range == 0) ? 0 : int'(value[47:16] % range);
  endfunction

  function automatic line_t get_line(longint unsigned line);
    return mem_line.exists(line) ? mem_line[line] : initial_line(SIDE, line);
  endfunction

  function automatic int unsigned pending();
    return write_queue.size() + b_queue.size() + read_queue.size();
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  function automatic ax_t capture_aw();
    ax_t ax;
    ax.id    = int'(awid_i);
    ax.addr  = longint'(awaddr_i);
    ax.len   = int'(awlen_i);
    ax.size  = int'(awsize_i);
    ax.burst = awburst_i;
    ax.lock  = awlock_i;
    ax.cache = awcache_i;
    ax.prot  = awprot_i;
    ax.qos   = awqos_i;
    ax.user  = awuser_i;
    return ax;
  endfunction

  function automatic ax_t capture_ar();
    ax_t ax;
    ax.id    = int'(arid_i);
    ax.addr  = longint'(araddr_i);
    ax.len   = int'(arlen_i);
    ax.size  = int'(arsize_i);
    ax.burst = arburst_i;
    ax.lock  = arlock_i;
    ax.cache = arcache_i;
    ax.prot  = arprot_i;
    ax.qos   = arqos_i;
    ax.user  = aruser_i;
    return ax;
  endfunction

  // Every field arrives as issued, except AWID and AxLOCK
  function automatic void check_request(ax_t ax, bit read);
    if (!read && ax.id != 0) sb_error($sformatf("%s: AWID %0d, expected 0", NAME, ax.id));
    if (ax.lock) sb_error($sformatf("%s: %s with AxLOCK set", NAME, read ? "AR" : "AW"));
    if (ax.len >= SPLIT_BEATS) sb_error($sformatf("%s: burst of %0d beats", NAME, ax.len + 1));
    far_arrival(SIDE, far_key(ax, read));
  endfunction

  // Write beat at its address, with strobes only inside its lanes
  function automatic void write_beat(input burst_t burst);
    longint unsigned line;
    line_t           value;
    mask_t           lanes;
    lanes = beat_lanes(burst.ax, burst.beat);
    line  = beat_line(burst.ax, burst.beat);
    if ((wstrb_i & ~lanes) != '0) begin
      sb_error($sformatf("%s: write addr %0h beat %0d strobes %0h outside lanes %0h", NAME,
                         burst.ax.addr, burst.beat, wstrb_i, lanes));
    end
    if (wlast_i != (burst.beat == burst.ax.len)) begin
      sb_error($sformatf("%s: write addr %0h WLAST %0b on beat %0d of %0d", NAME, burst.ax.addr,
                         wlast_i, burst.beat, burst.ax.len + 1));
    end
    value = get_line(line);
    for (int b = 0; b < BUS_BYTES; b++) begin
      if (wstrb_i[b] && lanes[b]) value[8*b+:8] = wdata_i[8*b+:8];
    end
    mem_line[line] = value;
    w_beats++;
    w_bytes += 1 << burst.ax.size;
  endfunction

  // Oldest ready read of each ID, and the one that sends next
  function automatic int pick_read();
    bit   seen[int unsigned];
    int   ready[$];
    if (read_current >= 0 && !interleave) return read_current;
    for (int i = 0; i < read_queue.size(); i++) begin
      if (!seen.exists(read_queue[i].ax.id)) begin
        seen[read_queue[i].ax.id] = 1'b1;
        if (read_queue[i].due <= cycle_i) ready.push_back(i);
      end
    end
    if (ready.size() == 0) return -1;
    return interleave ? ready[random(ready.size())] : ready[0];
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  always @(posedge clk_i) begin
    int   pick;
    ax_t  ax;
    if (!rst_ni) begin
      write_queue.delete();
      b_queue.delete();
      read_queue.delete();
      read_current = -1;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      arvalid_q = 1'b0;
      awvalid_q = 1'b0;
    end else begin
      if (arvalid_i && !arvalid_q) arvalid_first = cycle_i;
      if (awvalid_i && !awvalid_q) awvalid_first = cycle_i;

      // AW
      if (awvalid_i && awready_o) begin
        ax = capture_aw();
        check_request(ax, 1'b0);
        write_queue.push_back('{ax: ax, beat: 0, due: 0});
        aw_count++;
      end

      // W, taken only after its AW
      if (wvalid_i && wready_o) begin
        write_beat(write_queue[0]);
        if (write_queue[0].beat == write_queue[0].ax.len) begin
          b_queue.push_back('{id: write_queue[0].ax.id, due: cycle_i + write_latency});
          void'(write_queue.pop_front());
        end else write_queue[0].beat++;
      end

      // B
      if (bvalid_o && bready_i) begin
        void'(b_queue.pop_front());
        last_response = cycle_i;
        b_handshake   = cycle_i;
      end

      // AR
      if (arvalid_i && arready_o) begin
        ax = capture_ar();
        check_request(ax, 1'b1);
        read_queue.push_back('{ax: ax, beat: 0,
                               due: cycle_i + read_latency + random(read_jitter + 1)});
        ar_count++;
      end

      // R
      if (rvalid_o && rready_i) begin
        last_response = cycle_i;
        if (rlast_o) begin
          r_last_handshake = cycle_i;
          read_queue.delete(read_current);
          read_current = -1;
        end else begin
          read_queue[read_current].beat++;
        end
      end
      if (!rvalid_o || rready_i) begin
        pick = pick_read();
        if (pick >= 0) begin
          read_current = pick;
          rid_o    <= ID_W'(read_queue[pick].ax.id);
          rdata_o  <= get_line(beat_line(read_queue[pick].ax, read_queue[pick].beat));
          rresp_o  <= RESP_OKAY;
          rlast_o  <= read_queue[pick].beat == read_queue[pick].ax.len;
          rvalid_o <= 1'b1;
        end else rvalid_o <= 1'b0;
      end

      awready_o <= random(100) < aw_ready_percent;
      wready_o  <= write_queue.size() != 0 && random(100) < w_ready_percent;
      arready_o <= random(100) < ar_ready_percent;
      if (!bvalid_o || bready_i) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle_i) begin
          bid_o    <= ID_W'(b_queue[0].id);
          bresp_o  <= RESP_OKAY;
          bvalid_o <= 1'b1;
        end else bvalid_o <= 1'b0;
      end
      arvalid_q = arvalid_i && !arready_o;
      awvalid_q = awvalid_i && !awready_o;
    end
  end

endmodule
