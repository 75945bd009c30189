// =============================================================================
// pyl_tb_tl_mgr.sv : AXI4 manager model on the subordinate port
// =============================================================================

module pyl_tb_tl_mgr
  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;
#(
  parameter int unsigned SIDE   = 0,
  parameter int unsigned ID_W   = 8,
  parameter int unsigned ADDR_W = 48
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  output logic [ID_W-1:0]   awid_o,
  output logic [ADDR_W-1:0] awaddr_o,
  output logic [7:0]        awlen_o,
  output logic [2:0]        awsize_o,
  output logic [1:0]        awburst_o,
  output logic              awlock_o,
  output logic [3:0]        awcache_o,
  output logic [2:0]        awprot_o,
  output logic [3:0]        awqos_o,
  output logic              awuser_o,
  output logic              awvalid_o,
  input  logic              awready_i,

  output logic [DATA_W-1:0] wdata_o,
  output logic [STRB_W-1:0] wstrb_o,
  output logic              wlast_o,
  output logic              wvalid_o,
  input  logic              wready_i,

  input  logic [ID_W-1:0]   bid_i,
  input  logic [1:0]        bresp_i,
  input  logic              bvalid_i,
  output logic              bready_o,

  output logic [ID_W-1:0]   arid_o,
  output logic [ADDR_W-1:0] araddr_o,
  output logic [7:0]        arlen_o,
  output logic [2:0]        arsize_o,
  output logic [1:0]        arburst_o,
  output logic              arlock_o,
  output logic [3:0]        arcache_o,
  output logic [2:0]        arprot_o,
  output logic [3:0]        arqos_o,
  output logic              aruser_o,
  output logic              arvalid_o,
  input  logic              arready_i,

  input  logic [ID_W-1:0]   rid_i,
  input  logic [DATA_W-1:0] rdata_i,
  input  logic [1:0]        rresp_i,
  input  logic              rlast_i,
  input  logic              rvalid_i,
  output logic              rready_o
);

  localparam int unsigned IDS = 1 << ID_W;

  // ===========================================================================
  // Queues
  // ===========================================================================
  int          aw_q[$];
  int          w_q[$];
  int          ar_q[$];
  int          wr_out[IDS][$];
  int          rd_out[IDS][$];
  bit          w_complete[int];
  int          aw_cur;
  int          w_cur;
  int unsigned w_beat;
  int          ar_cur;
  int unsigned w_lead_pct;
  int unsigned w_stall;
  bit          seeded;

  // Handshake cycles seen by the latency test
  longint      last_ar_hs;
  longint      last_aw_hs;
  longint      last_w_hs;
  longint      ar_hs_count;
  longint      aw_hs_count;
  longint      rvalid_rise;
  longint      bvalid_rise;
  logic        rvalid_seen;
  logic        bvalid_seen;

  initial begin
    aw_cur     = -1;
    w_cur      = -1;
    ar_cur     = -1;
    w_beat     = 0;
    w_stall    = 0;
    w_lead_pct = 50;
    ar_hs_count = 0;
    aw_hs_count = 0;
  end

  // ===========================================================================
  // Requests from the tests
  // ===========================================================================
  function automatic void submit(int idx);
    open_txns[SIDE].push_back(idx);
    if (txns[idx].write) begin
      aw_q.push_back(idx);
      w_q.push_back(idx);
    end else begin
      ar_q.push_back(idx);
    end
  endfunction

  function automatic int unsigned queued();
    return aw_q.size() + ar_q.size() + w_q.size() + (aw_cur >= 0) + (ar_cur >= 0) + (w_cur >= 0);
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count = 0;
    for (int i = 0; i < IDS; i++) count += wr_out[i].size() + rd_out[i].size();
    return count;
  endfunction

  function automatic void drop_all();
    abandon(SIDE);
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    for (int i = 0; i < IDS; i++) begin
      wr_out[i].delete();
      rd_out[i].delete();
    end
    w_complete.delete();
    aw_cur = -1;
    w_cur  = -1;
    ar_cur = -1;
    w_beat = 0;
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================
  // Requests queued during reset wait for it to end, so a test can start an
  // access in the first cycle after reset.
  always @(negedge rst_ni) drop_all();

  always @(posedge clk_i or negedge rst_ni) begin
    int          idx;
    int unsigned id;
    if (!seeded) begin
      seed_process(SIDE);
      seeded = 1'b1;
    end
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      arvalid_o <= 1'b0;
      bready_o  <= 1'b0;
      rready_o  <= 1'b0;
    end else begin
      np_wr_closed_now[SIDE].delete();

      // Write response, matched to the oldest write of its ID
      if (bvalid_i && bready_o) begin
        id = bid_i;
        if (wr_out[id].size() == 0) begin
          tl_error($sformatf("side %0d: B with ID %0h and no write outstanding", SIDE, id));
        end else begin
          idx = wr_out[id].pop_front();
          if ($test$plusargs("trace")) $display("TRACE %0d side %0d B ID %0h resp %0d for write %0d", now(), SIDE, id, bresp_i, idx);
          if (!w_complete.exists(idx))
            tl_error($sformatf("side %0d: B before the last W beat, %s", SIDE, txn_text(idx)));
          check_b(idx, bresp_i);
          w_complete.delete(idx);
        end
      end

      // Read data, one burst per ID at a time
      if (rvalid_i && rready_o) begin
        id = rid_i;
        if (rd_out[id].size() == 0) begin
          tl_error($sformatf("side %0d: R with ID %0h and no read outstanding", SIDE, id));
        end else begin
          idx = rd_out[id][0];
          if ($test$plusargs("trace") && rlast_i) $display("TRACE %0d side %0d RLAST ID %0h resp %0d for read %0d", now(), SIDE, id, rresp_i, idx);
          check_r(idx, rdata_i, rresp_i, rlast_i);
          if (txns[idx].responded) void'(rd_out[id].pop_front());
        end
      end

      // Write address
      if (awvalid_o && awready_i) begin
        on_request(aw_cur);
        if ($test$plusargs("trace")) $display("TRACE %0d side %0d AW %s posted %0d", now(), SIDE, txn_text(aw_cur), txns[aw_cur].posted);
        wr_out[txns[aw_cur].id].push_back(aw_cur);
        last_aw_hs = now();
        aw_hs_count++;
        aw_cur = -1;
      end
      // With W first, AW waits for its last W beat, or for a W held back
      // 16 cycles by a subordinate that takes no data ahead of its address
      if (wvalid_o && !wready_i) w_stall++;
      else w_stall = 0;
      if (aw_cur < 0 && aw_q.size() != 0 && $urandom_range(99) < mgr_valid_pct[SIDE] &&
          (!mgr_w_first[SIDE] || w_complete.exists(aw_q[0]) || w_stall >= 16)) begin
        aw_cur    = aw_q.pop_front();
        awid_o    <= ID_W'(txns[aw_cur].id);
        awaddr_o  <= ADDR_W'(txns[aw_cur].addr);
        awlen_o   <= 8'(txns[aw_cur].len);
        awsize_o  <= 3'(txns[aw_cur].size);
        awburst_o <= 2'(txns[aw_cur].burst);
        awlock_o  <= txns[aw_cur].lock;
        awcache_o <= 4'(txns[aw_cur].cache);
        awprot_o  <= 3'(txns[aw_cur].prot);
        awqos_o   <= 4'(txns[aw_cur].qos);
        awuser_o  <= txns[aw_cur].relaxed;
        awvalid_o <= 1'b1;
      end else if (aw_cur < 0) begin
        awvalid_o <= 1'b0;
      end

      // Write data, before, with or after its address
      if (wvalid_o && wready_i) begin
        last_w_hs = now();
        last_activity[SIDE] = now();
        if (w_beat == txns[w_cur].len) begin
          w_complete[w_cur] = 1'b1;
          txns[w_cur].t_wlast = now();
          w_cur  = -1;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (w_cur < 0 && w_q.size() != 0) begin
        idx = w_q[0];
        if (txns[idx].handshaken || aw_cur == idx || $urandom_range(99) < w_lead_pct) begin
          w_cur  = w_q.pop_front();
          w_beat = 0;
        end
      end
      if (w_cur >= 0 && (!wvalid_o || wready_i)) begin
        if ($urandom_range(99) < mgr_valid_pct[SIDE]) begin
          wdata_o  <= wdata_store[txns[w_cur].wbase + w_beat];
          wstrb_o  <= wstrb_store[txns[w_cur].wbase + w_beat];
          wlast_o  <= (w_beat == txns[w_cur].len);
          wvalid_o <= 1'b1;
        end else begin
          wvalid_o <= 1'b0;
        end
      end else if (w_cur < 0) begin
        wvalid_o <= 1'b0;
      end

      // Read address
      if (arvalid_o && arready_i) begin
        on_request(ar_cur);
        if ($test$plusargs("trace")) $display("TRACE %0d side %0d AR %s", now(), SIDE, txn_text(ar_cur));
        rd_out[txns[ar_cur].id].push_back(ar_cur);
        last_ar_hs = now();
        ar_hs_count++;
        ar_cur = -1;
      end
      if (ar_cur < 0 && ar_q.size() != 0 && $urandom_range(99) < mgr_valid_pct[SIDE]) begin
        ar_cur    = ar_q.pop_front();
        arid_o    <= ID_W'(txns[ar_cur].id);
        araddr_o  <= ADDR_W'(txns[ar_cur].addr);
        arlen_o   <= 8'(txns[ar_cur].len);
        arsize_o  <= 3'(txns[ar_cur].size);
        arburst_o <= 2'(txns[ar_cur].burst);
        arlock_o  <= txns[ar_cur].lock;
        arcache_o <= 4'(txns[ar_cur].cache);
        arprot_o  <= 3'(txns[ar_cur].prot);
        arqos_o   <= 4'(txns[ar_cur].qos);
        aruser_o  <= txns[ar_cur].relaxed;
        arvalid_o <= 1'b1;
      end else if (ar_cur < 0) begin
        arvalid_o <= 1'b0;
      end

      // Response backpressure
      bready_o <= $urandom_range(99) < mgr_bready_pct[SIDE];
      rready_o <= $urandom_range(99) < mgr_rready_pct[SIDE];
    end
  end

  // ===========================================================================
  // Response valid rises, for the latency test
  // ===========================================================================
  always @(posedge clk_i) begin
    if (rvalid_i && !rvalid_seen) rvalid_rise <= now();
    if (bvalid_i && !bvalid_seen) bvalid_rise <= now();
    rvalid_seen <= rvalid_i;
    bvalid_seen <= bvalid_i;
  end

endmodule
