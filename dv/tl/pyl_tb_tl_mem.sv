// =============================================================================
// pyl_tb_tl_mem.sv : AXI4 memory model on the manager port
// =============================================================================

module pyl_tb_tl_mem
  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;
#(
  parameter int unsigned SIDE   = 0,
  parameter int unsigned ID_W   = 8,
  parameter int unsigned ADDR_W = 48
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic [ID_W-1:0]   awid_i,
  input  logic [ADDR_W-1:0] awaddr_i,
  input  logic [7:0]        awlen_i,
  input  logic [2:0]        awsize_i,
  input  logic [1:0]        awburst_i,
  input  logic              awlock_i,
  input  logic [3:0]        awcache_i,
  input  logic [2:0]        awprot_i,
  input  logic [3:0]        awqos_i,
  input  logic              awuser_i,
  input  logic              awvalid_i,
  output logic              awready_o,

  input  logic [DATA_W-1:0] wdata_i,
  input  logic [STRB_W-1:0] wstrb_i,
  input  logic              wlast_i,
  input  logic              wvalid_i,
  output logic              wready_o,

  output logic [ID_W-1:0]   bid_o,
  output logic [1:0]        bresp_o,
  output logic              bvalid_o,
  input  logic              bready_i,

  input  logic [ID_W-1:0]   arid_i,
  input  logic [ADDR_W-1:0] araddr_i,
  input  logic [7:0]        arlen_i,
  input  logic [2:0]        arsize_i,
  input  logic [1:0]        arburst_i,
  input  logic              arlock_i,
  input  logic [3:0]        arcache_i,
  input  logic [2:0]        arprot_i,
  input  logic [3:0]        arqos_i,
  input  logic              aruser_i,
  input  logic              arvalid_i,
  output logic              arready_o,

  output logic [ID_W-1:0]   rid_o,
  output logic [DATA_W-1:0] rdata_o,
  output logic [1:0]        rresp_o,
  output logic              rlast_o,
  output logic              rvalid_o,
  input  logic              rready_i
);

  localparam int unsigned MAX_OUTSTANDING = 64;

  typedef struct {
    int              idx;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    int unsigned     cache;
    region_e         region;
    int unsigned     beat;
    int unsigned     part;
    bit              data_done;
    bit              applied;
    longint          ready_at;
    longint          apply_at;
    longint          serial;
  } access_t;

  // ===========================================================================
  // State
  // ===========================================================================
  bit              seeded;
  access_t         writes[$];
  logic [576:0]    w_early[$];
  access_t         reads[$];
  longint unsigned wkey[longint][$];
  logic [7:0]      wval[longint][$];
  longint          serial;
  longint          last_apply[int unsigned];
  int              r_cur;
  int              b_cur;
  bit              aw_seen;
  bit              ar_seen;
  int              aw_idx;
  int              ar_idx;
  longint          awvalid_rise;
  longint          arvalid_rise;
  longint          last_r_hs;
  longint          last_b_hs;
  longint          aw_count;
  longint          ar_count;
  logic            arvalid_q;
  logic            awvalid_q;
  logic            wvalid_q;
  logic            aw_hold;
  logic            w_hold;
  logic            ar_hold;
  logic [127:0]    aw_prev;
  logic [127:0]    ar_prev;
  logic [576:0]    w_prev;

  initial begin
    serial   = 0;
    r_cur    = -1;
    b_cur    = -1;
    aw_seen  = 1'b0;
    ar_seen  = 1'b0;
    aw_count = 0;
    ar_count = 0;
  end

  function automatic string where(bit write);
    return $sformatf("side %0d m_axi %s", SIDE, write ? "AW" : "AR");
  endfunction

  // ===========================================================================
  // AMBA AXI4 burst rules
  // ===========================================================================
  function automatic void check_burst(bit write, longint unsigned addr, int unsigned len,
                                      int unsigned size, int unsigned burst);
    longint unsigned bytes = longint'(1) << size;
    longint unsigned last;
    if (size > 6) tl_error($sformatf("%s size %0d above the bus width", where(write), size));
    case (burst)
      BURST_FIXED: if (len > 15) tl_error($sformatf("%s FIXED burst of %0d beats", where(write), len + 1));
      BURST_WRAP: begin
        if (!(len inside {1, 3, 7, 15})) tl_error($sformatf("%s WRAP burst of %0d beats", where(write), len + 1));
        if ((addr & (bytes - 1)) != 0) tl_error($sformatf("%s WRAP address %0h not aligned", where(write), addr));
      end
      BURST_INCR: begin
        last = (addr & ~(bytes - 1)) + longint'(len + 1) * bytes - 1;
        if ((last >> 12) != (addr >> 12))
          tl_error($sformatf("%s INCR burst at %0h of %0d beats of %0d bytes crosses 4 KB", where(write),
                             addr, len + 1, bytes));
      end
      default: tl_error($sformatf("%s burst type 3", where(write)));
    endcase
  endfunction

  function automatic longint pick_latency(region_e region);
    if (region == REGION_SLOW) return now() + mem_slow_lat[SIDE];
    return now() + $urandom_range(mem_lat_max[SIDE], mem_lat_min[SIDE]);
  endfunction

  // ===========================================================================
  // Write data
  // ===========================================================================
  function automatic void take_w(int unsigned w, logic [511:0] data, logic [63:0] strb, logic last);
    access_t         a     = writes[w];
    longint unsigned ba    = beat_addr(a.addr, a.size, a.len, a.burst, a.beat);
    longint unsigned base  = ba & ~longint'(BUS_BYTES - 1);
    logic [63:0]     lanes = beat_lanes(a.addr, a.size, a.len, a.burst, a.beat);
    logic [511:0]    sdata;
    logic [63:0]     sstrb;
    int unsigned     sb;

    if (last != (a.beat == a.len))
      tl_error($sformatf("side %0d m_axi WLAST %0d on beat %0d of %0d at %0h", SIDE, last, a.beat, a.len + 1, a.addr));
    if ((strb & ~lanes) != '0)
      tl_error($sformatf("side %0d m_axi WSTRB %016h outside the lanes %016h of beat %0d at %0h", SIDE, strb,
                         lanes, a.beat, a.addr));

    // Against the source beat, which may belong to an earlier part
    if (a.idx >= 0) begin
      sb = a.beat + TXN_BEATS * a.part;
      if (sb <= txns[a.idx].len) begin
        sdata = wdata_store[txns[a.idx].wbase + sb];
        sstrb = wstrb_store[txns[a.idx].wbase + sb];
        if (strb != sstrb)
          tl_error($sformatf("side %0d m_axi WSTRB %016h on beat %0d, source beat %0d had %016h, %s", SIDE,
                             strb, a.beat, sb, sstrb, txn_text(a.idx)));
        for (int l = 0; l < 64; l++) begin
          if (strb[l] && sstrb[l] && data[8*l+:8] !== sdata[8*l+:8]) begin
            tl_error($sformatf("side %0d m_axi WDATA lane %0d = %02h on beat %0d, source %02h, %s", SIDE, l,
                               data[8*l+:8], a.beat, sdata[8*l+:8], txn_text(a.idx)));
            break;
          end
        end
      end
    end

    if (region_stores(a.region)) begin
      for (int l = 0; l < 64; l++) begin
        if (strb[l]) begin
          wkey[writes[w].serial].push_back(mem_key(SIDE, base + l));
          wval[writes[w].serial].push_back(data[8*l+:8]);
        end
      end
    end

    writes[w].beat++;
    if (last || writes[w].beat > a.len) begin
      writes[w].data_done = 1'b1;
      if (mem_wbuf[SIDE] && a.cache[0]) begin
        writes[w].apply_at = now() + mem_wbuf_delay[SIDE];
        writes[w].ready_at = pick_latency(a.region);
      end else begin
        writes[w].apply_at = pick_latency(a.region);
        writes[w].ready_at = writes[w].apply_at;
      end

      // A write never overtakes an earlier buffered write of the same ID
      if (last_apply.exists(a.id) && writes[w].apply_at <= last_apply[a.id]) begin
        writes[w].apply_at = last_apply[a.id] + 1;
        if (!(mem_wbuf[SIDE] && a.cache[0])) writes[w].ready_at = writes[w].apply_at;
      end
      last_apply[a.id] = writes[w].apply_at;
    end
  endfunction

  function automatic void apply(int unsigned w);
    longint s = writes[w].serial;
    if (writes[w].applied) return;
    writes[w].applied = 1'b1;
    if (wkey.exists(s)) begin
      foreach (wkey[s][i]) far_mem[wkey[s][i]] = wval[s][i];
      wkey.delete(s);
      wval.delete(s);
    end
    if (writes[w].region == REGION_DEVICE) device_log[SIDE].push_back(writes[w].idx);
  endfunction

  // ===========================================================================
  // Read data
  // ===========================================================================
  function automatic logic [511:0] read_beat(int unsigned r);
    access_t         a    = reads[r];
    longint unsigned ba   = beat_addr(a.addr, a.size, a.len, a.burst, a.beat);
    longint unsigned base = ba & ~longint'(BUS_BYTES - 1);
    logic [63:0]     cont = container_lanes(ba, a.size);
    logic [511:0]    data;
    for (int l = 0; l < 64; l++) data[8*l+:8] = cont[l] ? far_byte(SIDE, base + l) : 8'($urandom);
    return data;
  endfunction

  // A read may send when its data is due and it is the oldest of its ID
  function automatic bit read_eligible(int unsigned r);
    if (reads[r].ready_at > now()) return 1'b0;
    for (int unsigned i = 0; i < r; i++) if (reads[i].id == reads[r].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit write_eligible(int unsigned w);
    if (!writes[w].data_done || writes[w].ready_at > now() || writes[w].region == REGION_HANG) return 1'b0;
    for (int unsigned i = 0; i < w; i++) if (writes[i].id == writes[w].id) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    access_t     a;
    int          pick;
    int          choices[$];
    int unsigned open_w;
    if (!seeded) begin
      seed_process(16 + SIDE);
      seeded = 1'b1;
    end
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      foreach (writes[i]) if (writes[i].data_done) apply(i);
      writes.delete();
      w_early.delete();
      reads.delete();
      wkey.delete();
      wval.delete();
      last_apply.delete();
      r_cur    = -1;
      b_cur    = -1;
      aw_seen  = 1'b0;
      ar_seen  = 1'b0;
      aw_hold  = 1'b0;
      w_hold   = 1'b0;
      ar_hold  = 1'b0;
      arvalid_q = 1'b0;
      awvalid_q = 1'b0;
    end else begin

      // Valid and payload held until ready
      if (aw_hold && (!awvalid_i || aw_prev != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i,
                                                 awcache_i, awprot_i, awqos_i, awuser_i}))
        tl_error($sformatf("side %0d m_axi AW dropped or changed before AWREADY", SIDE));
      if (ar_hold && (!arvalid_i || ar_prev != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i,
                                                 arcache_i, arprot_i, arqos_i, aruser_i}))
        tl_error($sformatf("side %0d m_axi AR dropped or changed before ARREADY", SIDE));
      if (w_hold && (!wvalid_i || w_prev != {wdata_i, wstrb_i, wlast_i}))
        tl_error($sformatf("side %0d m_axi W dropped or changed before WREADY", SIDE));
      aw_hold = awvalid_i && !awready_o;
      ar_hold = arvalid_i && !arready_o;
      w_hold  = wvalid_i && !wready_o;
      aw_prev = 128'({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i, awqos_i, awuser_i});
      ar_prev = 128'({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i, arqos_i, aruser_i});
      w_prev  = {wdata_i, wstrb_i, wlast_i};

      // Requests are matched when their valid rises, ahead of this edge's responses
      if (awvalid_i && !aw_seen) begin
        aw_seen      = 1'b1;
        awvalid_rise = now();
        check_burst(1'b1, awaddr_i, awlen_i, awsize_i, awburst_i);
        aw_idx = far_request(SIDE, 1'b1, awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i,
                             awcache_i, awprot_i, awqos_i, awuser_i);
        if ($test$plusargs("trace")) $display("TRACE %0d side %0d m_axi AW addr %0h len %0d for %0d", now(), SIDE, awaddr_i, awlen_i, aw_idx);
      end
      if (arvalid_i && !ar_seen) begin
        ar_seen      = 1'b1;
        arvalid_rise = now();
        check_burst(1'b0, araddr_i, arlen_i, arsize_i, arburst_i);
        ar_idx = far_request(SIDE, 1'b0, arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i,
                             arcache_i, arprot_i, arqos_i, aruser_i);
        if ($test$plusargs("trace")) $display("TRACE %0d side %0d m_axi AR ID %0h addr %0h len %0d for %0d", now(), SIDE, arid_i, araddr_i, arlen_i, ar_idx);
      end

      // Write response
      if (bvalid_o && bready_i) begin
        last_b_hs = now();
        if ($test$plusargs("trace")) $display("TRACE %0d side %0d m_axi B for %0d", now(), SIDE, writes[b_cur].idx);
        far_done(writes[b_cur].idx, region_resp(writes[b_cur].region));
        apply(b_cur);
        writes.delete(b_cur);
        b_cur = -1;
      end

      // Read data
      if (rvalid_o && rready_i) begin
        last_r_hs = now();
        if (reads[r_cur].beat == reads[r_cur].len) begin
          if ($test$plusargs("trace")) $display("TRACE %0d side %0d m_axi RLAST for %0d", now(), SIDE, reads[r_cur].idx);
          far_done(reads[r_cur].idx, region_resp(reads[r_cur].region));
          reads.delete(r_cur);
          r_cur = -1;
        end else begin
          reads[r_cur].beat++;
          if ($urandom_range(99) < mem_interleave_pct[SIDE]) r_cur = -1;
        end
      end

      // Write address
      if (awvalid_i && awready_o) begin
        a.beat      = 0;
        a.part      = 0;
        a.cache     = 0;
        a.data_done = 1'b0;
        a.applied   = 1'b0;
        a.serial    = 0;
        a.ready_at  = -1;
        a.apply_at  = -1;
        a.idx      = aw_idx;
        a.id       = awid_i;
        a.addr     = awaddr_i;
        a.len      = awlen_i;
        a.size     = awsize_i;
        a.burst    = awburst_i;
        a.cache    = awcache_i;
        a.region   = region_of(awaddr_i);
        a.serial   = serial;
        a.part     = (aw_idx >= 0) ? txns[aw_idx].parts_issued - 1 : 0;
        a.ready_at = -1;
        a.apply_at = -1;
        serial++;
        writes.push_back(a);
        aw_seen = 1'b0;
        aw_count++;

        // Data that came ahead of its address
        while (w_early.size() != 0 && !writes[writes.size() - 1].data_done) begin
          take_w(writes.size() - 1, w_early[0][576:65], w_early[0][64:1], w_early[0][0]);
          void'(w_early.pop_front());
        end
      end

      // Write data, in address order
      if (wvalid_i && wready_o) begin
        open_w = writes.size();
        for (int unsigned i = 0; i < writes.size(); i++) begin
          if (!writes[i].data_done) begin
            open_w = i;
            break;
          end
        end
        if (open_w == writes.size() || w_early.size() != 0) w_early.push_back({wdata_i, wstrb_i, wlast_i});
        else take_w(open_w, wdata_i, wstrb_i, wlast_i);
      end

      // Read address
      if (arvalid_i && arready_o) begin
        a.beat      = 0;
        a.part      = 0;
        a.cache     = 0;
        a.data_done = 1'b0;
        a.applied   = 1'b0;
        a.serial    = 0;
        a.ready_at  = -1;
        a.apply_at  = -1;
        a.idx      = ar_idx;
        a.id       = arid_i;
        a.addr     = araddr_i;
        a.len      = arlen_i;
        a.size     = arsize_i;
        a.burst    = arburst_i;
        a.region   = region_of(araddr_i);
        a.ready_at = (a.region == REGION_HANG) ? 64'h7FFF_FFFF_FFFF_FFFF : pick_latency(a.region);
        reads.push_back(a);
        ar_seen = 1'b0;
        ar_count++;
      end

      // Buffered data reaches memory
      foreach (writes[i]) if (writes[i].data_done && !writes[i].applied && writes[i].apply_at <= now() &&
                              writes[i].region != REGION_HANG) apply(i);

      // Outstanding limits of the completer
      open_w = writes.size();
      if (open_w > MAX_OUTSTANDING) tl_error($sformatf("side %0d m_axi %0d writes outstanding", SIDE, open_w));
      if (reads.size() > MAX_OUTSTANDING) tl_error($sformatf("side %0d m_axi %0d reads outstanding", SIDE, reads.size()));

      // Pick the next write response
      if (b_cur < 0) begin
        choices.delete();
        foreach (writes[i]) if (write_eligible(i)) choices.push_back(i);
        if (choices.size() != 0) begin
          b_cur    = choices[$urandom_range(choices.size() - 1)];
          bid_o    <= ID_W'(writes[b_cur].id);
          bresp_o  <= region_resp(writes[b_cur].region);
          bvalid_o <= 1'b1;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // Pick the next read beat, switching ID at random when interleaving
      if (!rvalid_o || rready_i) begin
        if (r_cur < 0) begin
          choices.delete();
          foreach (reads[i]) if (read_eligible(i)) choices.push_back(i);
          if (choices.size() != 0) r_cur = choices[$urandom_range(choices.size() - 1)];
        end
        if (r_cur >= 0 && $urandom_range(99) < mem_rvalid_pct[SIDE]) begin
          rid_o    <= ID_W'(reads[r_cur].id);
          rdata_o  <= read_beat(r_cur);
          rresp_o  <= region_resp(reads[r_cur].region);
          rlast_o  <= (reads[r_cur].beat == reads[r_cur].len);
          rvalid_o <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // Address and data backpressure
      awready_o <= !mem_stall[SIDE] && $urandom_range(99) < mem_ready_pct[SIDE];
      wready_o  <= !mem_stall[SIDE] && $urandom_range(99) < mem_ready_pct[SIDE];
      arready_o <= !mem_stall[SIDE] && $urandom_range(99) < mem_ready_pct[SIDE];
    end
  end

endmodule
