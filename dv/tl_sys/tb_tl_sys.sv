// =============================================================================
// tb_tl_sys.sv : Two transaction layers over two links and the channel
// =============================================================================

module tb_tl_sys;

  import tb_tl_sys_pkg::*;
  import pyl_tb_scoreboard_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned END_A = 0;
  localparam int unsigned END_B = 1;
  localparam int unsigned LANES = pyl_pkg::LANES;
  localparam int unsigned LANE_W = pyl_pkg::LANE_W;
  localparam int unsigned TL_UNITS = pyl_tl_pkg::UNITS;
  localparam int unsigned GATED_UNITS = (1 << pyl_tl_pkg::UNIT_REQ) | (1 << pyl_tl_pkg::UNIT_TX) |
                                        (1 << pyl_tl_pkg::UNIT_RX) | (1 << pyl_tl_pkg::UNIT_CPL);

  // Link registers
  localparam logic [11:0] LINK_ID         = 12'h000;
  localparam logic [11:0] LINK_CTRL       = 12'h004;
  localparam logic [11:0] LINK_STATUS     = 12'h008;
  localparam logic [11:0] LINK_IDLE_COUNT = 12'h024;
  localparam logic [11:0] LINK_COUNTERS   = 12'h100;
  localparam logic [31:0] LINK_ID_VALUE   = 32'h504C4C01;
  localparam int unsigned LINK_STANDBY_BIT = 8;
  localparam logic [2:0]  STATE_UP        = 3'd2;
  localparam logic [2:0]  STATE_STANDBY   = 3'd4;
  localparam int unsigned LINK_MALFORMED  = 9;
  localparam int unsigned LINK_REPLAYS    = 14;
  localparam int unsigned LINK_RETRAINS   = 19;
  localparam int unsigned LINK_IDLE_DEFAULT = 256;
  localparam int unsigned LINK_STANDBY_SLACK = 32;
  localparam int unsigned LINK_LATENCY    = 24;

  // Transaction layer registers
  localparam logic [11:0] TL_ID           = 12'h000;
  localparam logic [11:0] TL_CTRL         = 12'h004;
  localparam logic [11:0] TL_STATUS       = 12'h008;
  localparam logic [11:0] TL_COUNTERS     = 12'h100;
  localparam logic [31:0] TL_ID_VALUE     = 32'h504C5401;
  localparam int unsigned TL_SESSION_UP   = 1;
  localparam int unsigned TL_TIMEOUT      = 9;
  localparam int unsigned TL_UNEXPECTED   = 10;
  localparam int unsigned TL_NO_SESSION   = 11;
  localparam int unsigned TL_ABORTED      = 12;
  localparam int unsigned TL_MALFORMED    = 13;
  localparam int unsigned TL_P_FAILED     = 14;
  localparam int unsigned TL_P_LOST       = 15;
  localparam int unsigned TL_OVERDRAW     = 16;
  localparam int unsigned TL_SESSION_START = 17;
  localparam int unsigned TL_SESSION_END  = 18;
  localparam int unsigned TL_LATENCY      = 4;
  localparam int unsigned CREDIT_SEND_BOUND = 24;
  localparam int unsigned IDLE_GATE_BOUND = 16;

  // Address windows of the far memories
  localparam longint unsigned RW_BASE     = 64'h0000_1000_0000;
  localparam longint unsigned RW_SIZE     = 64'h4000;
  localparam longint unsigned RO_BASE     = 64'h0000_8000_0000;
  localparam longint unsigned RO_SIZE     = 64'h4000;
  localparam longint unsigned PAGE        = 64'h1000;
  localparam longint unsigned FRESH_STEP  = 64'h0010_0000;

  localparam int unsigned KIND_COUNT = 8;
  localparam string KINDS[KIND_COUNT] = '{
    "tput_write", "tput_read", "latency", "mixed", "idle_standby", "peer_reset", "cross_order",
    "np_write_chunks"
  };

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n[2];
  logic [63:0] cycle;

  // A falling reset edge before the first clock, so the asynchronous reset
  // acts whatever the initial state
  initial begin
    clk      = 1'b0;
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    cycle    = '0;
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
  end

  always #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // PHY nets
  // ===========================================================================
  logic [LANES-1:0][LANE_W-1:0] phy_tx_data[2];
  pyl_pkg::lane_mask_t          phy_tx_valid[2];
  logic [LANES-1:0][LANE_W-1:0] phy_rx_data[2];
  pyl_pkg::lane_mask_t          phy_rx_valid[2];
  pyl_pkg::lane_mask_t          phy_lane_en[2];
  pyl_pkg::lane_mask_t          phy_lane_ready[2];
  logic                         phy_eidle_req[2];
  logic                         phy_eidle_ack[2];

  // ===========================================================================
  // Per-end view for the tests
  // ===========================================================================
  logic [TL_UNITS-1:0] unit_en[2];
  logic                link_up[2];
  logic                link_busy[2];
  int unsigned         mgr_pending[2];
  int unsigned         mem_pending[2];
  longint unsigned     mgr_last_response[2];
  longint unsigned     mem_last_response[2];
  longint unsigned     tx_last_start[2];
  longint unsigned     tx_starts[2][16];

  // Model settings, applied every cycle
  bit                  model_interleave[2];
  int unsigned         model_jitter[2];
  int unsigned         model_ready[2];
  bit                  recording;
  bit                  in_reset_ok[2];

  // Traffic requests served by each end's own process
  int unsigned         traffic_count[2];
  bit                  traffic_go[2];
  bit                  traffic_busy[2];
  bit                  traffic_halt[2];
  longint unsigned     traffic_issued[2];
  int unsigned         write_percent[2];
  longint unsigned     rw_base[2];

  // ===========================================================================
  // Ends: link, transaction layer and their models
  // ===========================================================================
  for (genvar e = 0; e < 2; e++) begin : g_end
    // Slot streams between the layer and the link
    logic [BUS_W-1:0]     tx_tdata;
    logic [BUS_BYTES-1:0] tx_tkeep;
    logic [3:0]           tx_tuser;
    logic                 tx_tlast;
    logic                 tx_tvalid;
    logic                 tx_tready;
    logic [BUS_W-1:0]     rx_tdata;
    logic [BUS_BYTES-1:0] rx_tkeep;
    logic [4:0]           rx_tuser;
    logic                 rx_tlast;
    logic                 rx_tvalid;
    logic                 rx_tready;
    logic                 link_up_o;

    // APB of both blocks
    logic [11:0]          link_paddr;
    logic                 link_psel;
    logic                 link_penable;
    logic                 link_pwrite;
    logic [31:0]          link_pwdata;
    logic [3:0]           link_pstrb;
    logic [2:0]           link_pprot;
    logic [31:0]          link_prdata;
    logic                 link_pready;
    logic                 link_pslverr;
    logic                 link_irq;
    logic [11:0]          tl_paddr;
    logic                 tl_psel;
    logic                 tl_penable;
    logic                 tl_pwrite;
    logic [31:0]          tl_pwdata;
    logic [3:0]           tl_pstrb;
    logic [2:0]           tl_pprot;
    logic [31:0]          tl_prdata;
    logic                 tl_pready;
    logic                 tl_pslverr;
    logic                 tl_irq;

    // Subordinate port, driven by the manager model
    logic [ID_W-1:0]      s_awid;
    logic [ADDR_W-1:0]    s_awaddr;
    logic [7:0]           s_awlen;
    logic [2:0]           s_awsize;
    logic [1:0]           s_awburst;
    logic                 s_awlock;
    logic [3:0]           s_awcache;
    logic [2:0]           s_awprot;
    logic [3:0]           s_awqos;
    logic                 s_awuser;
    logic                 s_awvalid;
    logic                 s_awready;
    logic [BUS_W-1:0]     s_wdata;
    logic [BUS_BYTES-1:0] s_wstrb;
    logic                 s_wlast;
    logic                 s_wvalid;
    logic                 s_wready;
    logic [ID_W-1:0]      s_bid;
    logic [1:0]           s_bresp;
    logic                 s_bvalid;
    logic                 s_bready;
    logic [ID_W-1:0]      s_arid;
    logic [ADDR_W-1:0]    s_araddr;
    logic [7:0]           s_arlen;
    logic [2:0]           s_arsize;
    logic [1:0]           s_arburst;
    logic                 s_arlock;
    logic [3:0]           s_arcache;
    logic [2:0]           s_arprot;
    logic [3:0]           s_arqos;
    logic                 s_aruser;
    logic                 s_arvalid;
    logic                 s_arready;
    logic [ID_W-1:0]      s_rid;
    logic [BUS_W-1:0]     s_rdata;
    logic [1:0]           s_rresp;
    logic                 s_rlast;
    logic                 s_rvalid;
    logic                 s_rready;

    // Manager port, answered by the memory model
    logic [ID_W-1:0]      m_awid;
    logic [ADDR_W-1:0]    m_awaddr;
    logic [7:0]           m_awlen;
    logic [2:0]           m_awsize;
    logic [1:0]           m_awburst;
    logic                 m_awlock;
    logic [3:0]           m_awcache;
    logic [2:0]           m_awprot;
    logic [3:0]           m_awqos;
    logic                 m_awuser;
    logic                 m_awvalid;
    logic                 m_awready;
    logic [BUS_W-1:0]     m_wdata;
    logic [BUS_BYTES-1:0] m_wstrb;
    logic                 m_wlast;
    logic                 m_wvalid;
    logic                 m_wready;
    logic [ID_W-1:0]      m_bid;
    logic [1:0]           m_bresp;
    logic                 m_bvalid;
    logic                 m_bready;
    logic [ID_W-1:0]      m_arid;
    logic [ADDR_W-1:0]    m_araddr;
    logic [7:0]           m_arlen;
    logic [2:0]           m_arsize;
    logic [1:0]           m_arburst;
    logic                 m_arlock;
    logic [3:0]           m_arcache;
    logic [2:0]           m_arprot;
    logic [3:0]           m_arqos;
    logic                 m_aruser;
    logic                 m_arvalid;
    logic                 m_arready;
    logic [ID_W-1:0]      m_rid;
    logic [BUS_W-1:0]     m_rdata;
    logic [1:0]           m_rresp;
    logic                 m_rlast;
    logic                 m_rvalid;
    logic                 m_rready;

    pyl_link u_link (
      .clk_i            (clk),
      .rst_ni           (rst_n[e]),
      .s_axis_tdata_i   (tx_tdata),
      .s_axis_tkeep_i   (tx_tkeep),
      .s_axis_tuser_i   (tx_tuser),
      .s_axis_tlast_i   (tx_tlast),
      .s_axis_tvalid_i  (tx_tvalid),
      .s_axis_tready_o  (tx_tready),
      .m_axis_tdata_o   (rx_tdata),
      .m_axis_tkeep_o   (rx_tkeep),
      .m_axis_tuser_o   (rx_tuser),
      .m_axis_tlast_o   (rx_tlast),
      .m_axis_tvalid_o  (rx_tvalid),
      .m_axis_tready_i  (rx_tready),
      .paddr_i          (link_paddr),
      .psel_i           (link_psel),
      .penable_i        (link_penable),
      .pwrite_i         (link_pwrite),
      .pwdata_i         (link_pwdata),
      .pstrb_i          (link_pstrb),
      .pprot_i          (link_pprot),
      .prdata_o         (link_prdata),
      .pready_o         (link_pready),
      .pslverr_o        (link_pslverr),
      .irq_o            (link_irq),
      .link_up_o        (link_up_o),
      .phy_tx_data_o    (phy_tx_data[e]),
      .phy_tx_valid_o   (phy_tx_valid[e]),
      .phy_rx_data_i    (phy_rx_data[e]),
      .phy_rx_valid_i   (phy_rx_valid[e]),
      .phy_lane_en_o    (phy_lane_en[e]),
      .phy_lane_ready_i (phy_lane_ready[e]),
      .phy_eidle_req_o  (phy_eidle_req[e]),
      .phy_eidle_ack_i  (phy_eidle_ack[e])
    );

    pyl_tl #(
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
    ) u_tl (
      .clk_i            (clk),
      .rst_ni           (rst_n[e]),
      .s_axi_awid_i     (s_awid),
      .s_axi_awaddr_i   (s_awaddr),
      .s_axi_awlen_i    (s_awlen),
      .s_axi_awsize_i   (s_awsize),
      .s_axi_awburst_i  (s_awburst),
      .s_axi_awlock_i   (s_awlock),
      .s_axi_awcache_i  (s_awcache),
      .s_axi_awprot_i   (s_awprot),
      .s_axi_awqos_i    (s_awqos),
      .s_axi_awuser_i   (s_awuser),
      .s_axi_awvalid_i  (s_awvalid),
      .s_axi_awready_o  (s_awready),
      .s_axi_wdata_i    (s_wdata),
      .s_axi_wstrb_i    (s_wstrb),
      .s_axi_wlast_i    (s_wlast),
      .s_axi_wvalid_i   (s_wvalid),
      .s_axi_wready_o   (s_wready),
      .s_axi_bid_o      (s_bid),
      .s_axi_bresp_o    (s_bresp),
      .s_axi_bvalid_o   (s_bvalid),
      .s_axi_bready_i   (s_bready),
      .s_axi_arid_i     (s_arid),
      .s_axi_araddr_i   (s_araddr),
      .s_axi_arlen_i    (s_arlen),
      .s_axi_arsize_i   (s_arsize),
      .s_axi_arburst_i  (s_arburst),
      .s_axi_arlock_i   (s_arlock),
      .s_axi_arcache_i  (s_arcache),
      .s_axi_arprot_i   (s_arprot),
      .s_axi_arqos_i    (s_arqos),
      .s_axi_aruser_i   (s_aruser),
      .s_axi_arvalid_i  (s_arvalid),
      .s_axi_arready_o  (s_arready),
      .s_axi_rid_o      (s_rid),
      .s_axi_rdata_o    (s_rdata),
      .s_axi_rresp_o    (s_rresp),
      .s_axi_rlast_o    (s_rlast),
      .s_axi_rvalid_o   (s_rvalid),
      .s_axi_rready_i   (s_rready),
      .m_axi_awid_o     (m_awid),
      .m_axi_awaddr_o   (m_awaddr),
      .m_axi_awlen_o    (m_awlen),
      .m_axi_awsize_o   (m_awsize),
      .m_axi_awburst_o  (m_awburst),
      .m_axi_awlock_o   (m_awlock),
      .m_axi_awcache_o  (m_awcache),
      .m_axi_awprot_o   (m_awprot),
      .m_axi_awqos_o    (m_awqos),
      .m_axi_awuser_o   (m_awuser),
      .m_axi_awvalid_o  (m_awvalid),
      .m_axi_awready_i  (m_awready),
      .m_axi_wdata_o    (m_wdata),
      .m_axi_wstrb_o    (m_wstrb),
      .m_axi_wlast_o    (m_wlast),
      .m_axi_wvalid_o   (m_wvalid),
      .m_axi_wready_i   (m_wready),
      .m_axi_bid_i      (m_bid),
      .m_axi_bresp_i    (m_bresp),
      .m_axi_bvalid_i   (m_bvalid),
      .m_axi_bready_o   (m_bready),
      .m_axi_arid_o     (m_arid),
      .m_axi_araddr_o   (m_araddr),
      .m_axi_arlen_o    (m_arlen),
      .m_axi_arsize_o   (m_arsize),
      .m_axi_arburst_o  (m_arburst),
      .m_axi_arlock_o   (m_arlock),
      .m_axi_arcache_o  (m_arcache),
      .m_axi_arprot_o   (m_arprot),
      .m_axi_arqos_o    (m_arqos),
      .m_axi_aruser_o   (m_aruser),
      .m_axi_arvalid_o  (m_arvalid),
      .m_axi_arready_i  (m_arready),
      .m_axi_rid_i      (m_rid),
      .m_axi_rdata_i    (m_rdata),
      .m_axi_rresp_i    (m_rresp),
      .m_axi_rlast_i    (m_rlast),
      .m_axi_rvalid_i   (m_rvalid),
      .m_axi_rready_o   (m_rready),
      .tx_axis_tdata_o  (tx_tdata),
      .tx_axis_tkeep_o  (tx_tkeep),
      .tx_axis_tuser_o  (tx_tuser),
      .tx_axis_tlast_o  (tx_tlast),
      .tx_axis_tvalid_o (tx_tvalid),
      .tx_axis_tready_i (tx_tready),
      .rx_axis_tdata_i  (rx_tdata),
      .rx_axis_tkeep_i  (rx_tkeep),
      .rx_axis_tuser_i  (rx_tuser),
      .rx_axis_tlast_i  (rx_tlast),
      .rx_axis_tvalid_i (rx_tvalid),
      .rx_axis_tready_o (rx_tready),
      .link_up_i        (link_up_o),
      .paddr_i          (tl_paddr),
      .psel_i           (tl_psel),
      .penable_i        (tl_penable),
      .pwrite_i         (tl_pwrite),
      .pwdata_i         (tl_pwdata),
      .pstrb_i          (tl_pstrb),
      .pprot_i          (tl_pprot),
      .prdata_o         (tl_prdata),
      .pready_o         (tl_pready),
      .pslverr_o        (tl_pslverr),
      .irq_o            (tl_irq)
    );

    tb_tl_sys_mgr #(
      .NAME(e == 0 ? "manager A" : "manager B"),
      .SIDE(e)
    ) u_mgr (
      .clk_i     (clk),
      .rst_ni    (rst_n[e]),
      .cycle_i   (cycle),
      .awid_o    (s_awid),
      .awaddr_o  (s_awaddr),
      .awlen_o   (s_awlen),
      .awsize_o  (s_awsize),
      .awburst_o (s_awburst),
      .awlock_o  (s_awlock),
      .awcache_o (s_awcache),
      .awprot_o  (s_awprot),
      .awqos_o   (s_awqos),
      .awuser_o  (s_awuser),
      .awvalid_o (s_awvalid),
      .awready_i (s_awready),
      .wdata_o   (s_wdata),
      .wstrb_o   (s_wstrb),
      .wlast_o   (s_wlast),
      .wvalid_o  (s_wvalid),
      .wready_i  (s_wready),
      .bid_i     (s_bid),
      .bresp_i   (s_bresp),
      .bvalid_i  (s_bvalid),
      .bready_o  (s_bready),
      .arid_o    (s_arid),
      .araddr_o  (s_araddr),
      .arlen_o   (s_arlen),
      .arsize_o  (s_arsize),
      .arburst_o (s_arburst),
      .arlock_o  (s_arlock),
      .arcache_o (s_arcache),
      .arprot_o  (s_arprot),
      .arqos_o   (s_arqos),
      .aruser_o  (s_aruser),
      .arvalid_o (s_arvalid),
      .arready_i (s_arready),
      .rid_i     (s_rid),
      .rdata_i   (s_rdata),
      .rresp_i   (s_rresp),
      .rlast_i   (s_rlast),
      .rvalid_i  (s_rvalid),
      .rready_o  (s_rready)
    );

    tb_tl_sys_mem #(
      .NAME(e == 0 ? "memory A" : "memory B"),
      .SIDE(e)
    ) u_mem (
      .clk_i     (clk),
      .rst_ni    (rst_n[e]),
      .cycle_i   (cycle),
      .awid_i    (m_awid),
      .awaddr_i  (m_awaddr),
      .awlen_i   (m_awlen),
      .awsize_i  (m_awsize),
      .awburst_i (m_awburst),
      .awlock_i  (m_awlock),
      .awcache_i (m_awcache),
      .awprot_i  (m_awprot),
      .awqos_i   (m_awqos),
      .awuser_i  (m_awuser),
      .awvalid_i (m_awvalid),
      .awready_o (m_awready),
      .wdata_i   (m_wdata),
      .wstrb_i   (m_wstrb),
      .wlast_i   (m_wlast),
      .wvalid_i  (m_wvalid),
      .wready_o  (m_wready),
      .bid_o     (m_bid),
      .bresp_o   (m_bresp),
      .bvalid_o  (m_bvalid),
      .bready_i  (m_bready),
      .arid_i    (m_arid),
      .araddr_i  (m_araddr),
      .arlen_i   (m_arlen),
      .arsize_i  (m_arsize),
      .arburst_i (m_arburst),
      .arlock_i  (m_arlock),
      .arcache_i (m_arcache),
      .arprot_i  (m_arprot),
      .arqos_i   (m_arqos),
      .aruser_i  (m_aruser),
      .arvalid_i (m_arvalid),
      .arready_o (m_arready),
      .rid_o     (m_rid),
      .rdata_o   (m_rdata),
      .rresp_o   (m_rresp),
      .rlast_o   (m_rlast),
      .rvalid_o  (m_rvalid),
      .rready_i  (m_rready)
    );

    tb_tl_sys_mon #(
      .NAME(e == 0 ? "tx_axis A" : "tx_axis B")
    ) u_tx_mon (
      .clk_i    (clk),
      .rst_ni   (rst_n[e]),
      .cycle_i  (cycle),
      .tdata_i  (tx_tdata),
      .tkeep_i  (tx_tkeep),
      .tuser_i  ({1'b0, tx_tuser}),
      .tlast_i  (tx_tlast),
      .tvalid_i (tx_tvalid),
      .tready_i (tx_tready)
    );

    tb_tl_sys_mon #(
      .NAME(e == 0 ? "rx_axis A" : "rx_axis B")
    ) u_rx_mon (
      .clk_i    (clk),
      .rst_ni   (rst_n[e]),
      .cycle_i  (cycle),
      .tdata_i  (rx_tdata),
      .tkeep_i  (rx_tkeep),
      .tuser_i  (rx_tuser),
      .tlast_i  (rx_tlast),
      .tvalid_i (rx_tvalid),
      .tready_i (rx_tready)
    );

    pyl_tb_apb #(
      .NAME(e == 0 ? "link apb A" : "link apb B")
    ) u_apb_link (
      .clk_i     (clk),
      .paddr_o   (link_paddr),
      .psel_o    (link_psel),
      .penable_o (link_penable),
      .pwrite_o  (link_pwrite),
      .pwdata_o  (link_pwdata),
      .pstrb_o   (link_pstrb),
      .pprot_o   (link_pprot),
      .prdata_i  (link_prdata),
      .pready_i  (link_pready),
      .pslverr_i (link_pslverr)
    );

    pyl_tb_apb #(
      .NAME(e == 0 ? "layer apb A" : "layer apb B")
    ) u_apb_tl (
      .clk_i     (clk),
      .paddr_o   (tl_paddr),
      .psel_o    (tl_psel),
      .penable_o (tl_penable),
      .pwrite_o  (tl_pwrite),
      .pwdata_o  (tl_pwdata),
      .pstrb_o   (tl_pstrb),
      .pprot_o   (tl_pprot),
      .prdata_i  (tl_prdata),
      .pready_i  (tl_pready),
      .pslverr_i (tl_pslverr)
    );

    // Values for the tests, which index ends by variable
    assign unit_en[e]   = u_tl.unit_en;
    assign link_up[e]   = link_up_o;
    assign link_busy[e] = phy_tx_valid[e] != '0 || phy_rx_valid[e] != '0 || tx_tvalid ||
                          rx_tvalid;

    always @(posedge clk) begin
      mgr_pending[e]       = u_mgr.outstanding();
      mem_pending[e]       = u_mem.pending();
      mgr_last_response[e] = u_mgr.last_response;
      mem_last_response[e] = u_mem.last_response;
      tx_last_start[e]     = u_tx_mon.last_start;
      rx_last_end[e]       = u_rx_mon.last_end;
      for (int k = 0; k < 16; k++) tx_starts[e][k] = u_tx_mon.starts[k];

      u_mem.interleave       = model_interleave[e];
      u_mem.read_jitter      = model_jitter[e];
      u_mem.aw_ready_percent = model_ready[e];
      u_mem.w_ready_percent  = model_ready[e];
      u_mem.ar_ready_percent = model_ready[e];
      u_mgr.b_ready_percent  = model_ready[e];
      u_mgr.r_ready_percent  = model_ready[e];
      u_tx_mon.recording     = recording;
      u_rx_mon.recording     = recording;
    end

    // Ports of the layer while it is in reset
    always @(posedge clk) begin
      if (!rst_n[e] && in_reset_ok[e]) begin
        if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || m_awvalid ||
            m_wvalid || m_arvalid || m_bready || m_rready || tx_tvalid || rx_tready ||
            tl_pready || tl_irq) begin
          sb_error($sformatf("end %0d: layer output valid or ready high in reset", e));
        end
        if (link_up_o) sb_error($sformatf("end %0d: link_up_o high in reset", e));
      end
    end

    // Random traffic of this end's manager. The first wait lets every
    // variable take its value from the initial blocks, which run in any order.
    initial begin
      @(posedge clk);
      forever begin
        wait (traffic_go[e]);
        traffic_busy[e] = 1'b1;
        traffic_go[e]   = 1'b0;
        for (int unsigned n = 0; n < traffic_count[e] && !traffic_halt[e]; n++) begin
          ax_t ax;
          bit  write;
          bit  full;
          random_request(e, ax, write, full);
          if (write) u_mgr.write_burst(ax, full);
          else u_mgr.read_burst(ax);
          traffic_issued[e]++;
        end
        traffic_busy[e] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Channel and watchdog
  // ===========================================================================
  pyl_tb_phy_channel u_chan (
    .clk_i          (clk),
    .cycle_i        (cycle),
    .a_rst_ni       (rst_n[END_A]),
    .a_tx_data_i    (phy_tx_data[END_A]),
    .a_tx_valid_i   (phy_tx_valid[END_A]),
    .a_rx_data_o    (phy_rx_data[END_A]),
    .a_rx_valid_o   (phy_rx_valid[END_A]),
    .a_lane_en_i    (phy_lane_en[END_A]),
    .a_lane_ready_o (phy_lane_ready[END_A]),
    .a_eidle_req_i  (phy_eidle_req[END_A]),
    .a_eidle_ack_o  (phy_eidle_ack[END_A]),
    .b_rst_ni       (rst_n[END_B]),
    .b_tx_data_i    (phy_tx_data[END_B]),
    .b_tx_valid_i   (phy_tx_valid[END_B]),
    .b_rx_data_o    (phy_rx_data[END_B]),
    .b_rx_valid_o   (phy_rx_valid[END_B]),
    .b_lane_en_i    (phy_lane_en[END_B]),
    .b_lane_ready_o (phy_lane_ready[END_B]),
    .b_eidle_req_i  (phy_eidle_req[END_B]),
    .b_eidle_ack_o  (phy_eidle_ack[END_B])
  );

  pyl_tb_watchdog u_watchdog (
    .clk_i   (clk),
    .cycle_i (cycle)
  );

  // ===========================================================================
  // Monitors
  // ===========================================================================
  bit              idle_watch;
  longint unsigned gated_since[2];
  longint unsigned unit_last_on[2][TL_UNITS];
  longint unsigned rx_last_end[2];
  longint unsigned link_last_activity[2];
  longint unsigned standby_at[2];
  longint unsigned link_down_at[2];
  longint unsigned link_rise_at[2];
  logic            link_up_q[2];
  logic            eidle_req_q[2];

  initial begin
    idle_watch = 1'b0;
    recording  = 1'b0;
    for (int e = 0; e < 2; e++) begin
      gated_since[e]        = 0;
      rx_last_end[e]        = 0;
      for (int u = 0; u < TL_UNITS; u++) unit_last_on[e][u] = 0;
      link_last_activity[e] = 0;
      standby_at[e]         = 0;
      link_down_at[e]       = 0;
      link_rise_at[e]       = 0;
      link_up_q[e]          = 1'b0;
      eidle_req_q[e]        = 1'b1;
      in_reset_ok[e]        = 1'b0;
      traffic_count[e]      = 0;
      traffic_go[e]         = 1'b0;
      traffic_busy[e]       = 1'b0;
      traffic_halt[e]       = 1'b0;
      traffic_issued[e]     = 0;
      write_percent[e]      = 50;
      rw_base[e]            = RW_BASE;
      model_interleave[e]   = 1'b0;
      model_jitter[e]       = 0;
      model_ready[e]        = 100;
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      // Start of the current stretch with every unit but the registers gated
      if ((unit_en[e] & TL_UNITS'(GATED_UNITS)) != '0 || !idle_watch) gated_since[e] = cycle + 1;
      for (int u = 0; u < TL_UNITS; u++) if (unit_en[e][u]) unit_last_on[e][u] = cycle;

      if (link_busy[e] || !rst_n[e]) link_last_activity[e] = cycle;
      if (rst_n[e] && phy_eidle_req[e] && !eidle_req_q[e]) standby_at[e] = cycle;
      if (link_up_q[e] && !link_up[e]) link_down_at[e] = cycle;
      if (!link_up_q[e] && link_up[e]) link_rise_at[e] = cycle;
      link_up_q[e]   = link_up[e];
      eidle_req_q[e] = phy_eidle_req[e];
    end
  end

  // ===========================================================================
  // Test state
  // ===========================================================================
  string           test_name;
  string           kind;
  longint unsigned seed;
  string           failure;
  int unsigned     param_txns;
  int unsigned     param_byte_ppm;
  int unsigned     param_flit_ppm;
  int unsigned     param_width_change;
  int unsigned     param_standby;
  int unsigned     param_latency;
  int unsigned     param_long;
  int unsigned     param_beats;
  int unsigned     param_posted;
  int unsigned     param_np_writes;
  string           param_end;
  logic [63:0]     rng;

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, reason);
  endfunction

  function automatic void measure(string name, real value, string target);
    $display("MEASURE %s %0.4f %s", name, value, target);
  endfunction

  function automatic int unsigned random(int unsigned range);
    logic [63:0] value;
    value = xorshift(rng);
    return (range == 0) ? 0 : int'(value[47:16] % range);
  endfunction

  function automatic string end_name(int unsigned e);
    return e == END_A ? "a" : "b";
  endfunction

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic link_read(input int unsigned e, input logic [11:0] addr,
                           output logic [31:0] data);
    if (e == END_A) g_end[0].u_apb_link.read(addr, data);
    else g_end[1].u_apb_link.read(addr, data);
  endtask

  task automatic link_write(input int unsigned e, input logic [11:0] addr,
                            input logic [31:0] data);
    if (e == END_A) g_end[0].u_apb_link.write(addr, data);
    else g_end[1].u_apb_link.write(addr, data);
  endtask

  task automatic tl_read(input int unsigned e, input logic [11:0] addr, output logic [31:0] data);
    if (e == END_A) g_end[0].u_apb_tl.read(addr, data);
    else g_end[1].u_apb_tl.read(addr, data);
  endtask

  task automatic tl_counter(input int unsigned e, input int unsigned k,
                            output logic [31:0] value);
    tl_read(e, TL_COUNTERS + 12'(4 * k), value);
  endtask

  task automatic link_counter(input int unsigned e, input int unsigned k,
                              output logic [31:0] value);
    link_read(e, LINK_COUNTERS + 12'(4 * k), value);
  endtask

  function automatic logic [1:0] width_code(int unsigned lanes);
    case (lanes)
      8:       return 2'd2;
      4:       return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  task automatic set_link_ctrl(input int unsigned e, input int unsigned lanes, input bit standby);
    logic [31:0] value;
    value                   = '0;
    value[1:0]              = width_code(lanes);
    value[LINK_STANDBY_BIT] = standby;
    link_write(e, LINK_CTRL, value);
  endtask

  // ===========================================================================
  // Reset and bring-up
  // ===========================================================================
  // Release with a register read of both blocks in the first cycle after it
  task automatic release_reset(input int unsigned e);
    logic [31:0] link_id;
    logic [31:0] tl_id;
    @(posedge clk);
    rst_n[e] <= 1'b1;
    fork
      link_read(e, LINK_ID, link_id);
      tl_read(e, TL_ID, tl_id);
    join
    if (link_id != LINK_ID_VALUE) fail($sformatf("end %s: link ID %08h after reset", end_name(e),
                                                 link_id));
    if (tl_id != TL_ID_VALUE) fail($sformatf("end %s: layer ID %08h after reset", end_name(e),
                                             tl_id));
  endtask

  task automatic wait_link_width(input int unsigned lanes, input int unsigned limit,
                                 input bit parked_ok = 1'b0);
    logic [31:0]     status[2];
    longint unsigned start;
    logic [1:0]      code;
    bit              ready;
    code  = width_code(lanes);
    start = cycle;
    do begin
      ready = 1'b1;
      for (int e = 0; e < 2; e++) begin
        link_read(e, LINK_STATUS, status[e]);
        if (!(status[e][2:0] == STATE_UP || (parked_ok && status[e][2:0] == STATE_STANDBY)) ||
            status[e][5:4] != code || status[e][7:6] != code || status[e][26]) begin
          ready = 1'b0;
        end
      end
      if (!ready && cycle - start > limit) begin
        fail($sformatf("links not at x%0d after %0d cycles (STATUS A %08h B %08h)", lanes, limit,
                       status[0], status[1]));
        return;
      end
    end while (!ready);
  endtask

  task automatic wait_sessions(input int unsigned limit);
    logic [31:0]     status[2];
    longint unsigned start;
    start = cycle;
    do begin
      tl_read(END_A, TL_STATUS, status[0]);
      tl_read(END_B, TL_STATUS, status[1]);
      if (cycle - start > limit) begin
        fail($sformatf("sessions not up after %0d cycles (STATUS A %08h B %08h)", limit,
                       status[0], status[1]));
        return;
      end
    end while (!status[0][TL_SESSION_UP] || !status[1][TL_SESSION_UP]);
  endtask

  task automatic bring_up(input bit standby);
    wait_cycles(20);
    in_reset_ok[END_A] = 1'b1;
    in_reset_ok[END_B] = 1'b1;
    wait_cycles(2);
    fork
      release_reset(END_A);
      release_reset(END_B);
    join
    if (!standby) begin
      set_link_ctrl(END_A, 8, 1'b0);
      set_link_ctrl(END_B, 8, 1'b0);
    end
    wait_link_width(8, 20000);
    wait_sessions(5000);
  endtask

  // ===========================================================================
  // Random requests
  // ===========================================================================
  function automatic void random_request(input int unsigned e, output ax_t ax, output bit write,
                                         output bit full);
    longint unsigned bytes;
    longint unsigned total;
    longint unsigned page;
    int unsigned     beats;
    bit              relaxed;

    write   = random(100) < write_percent[e];
    relaxed = !write && random(8) == 0;
    full    = random(2) == 0;

    ax.id    = random(4);
    ax.size  = random(7);
    ax.lock  = random(20) == 0;
    ax.prot  = 3'(random(8));
    ax.qos   = 4'(random(16));
    ax.user  = relaxed;
    case (random(4))
      0: ax.cache = 4'b0000;
      1: ax.cache = 4'b0010;
      default: ax.cache = 4'b0011 | 4'(random(4) << 2);
    endcase
    if (write && param_np_writes == 0) ax.cache[0] = 1'b1;
    bytes = 64'd1 << ax.size;

    case (random(5))
      0: begin
        ax.burst = BURST_WRAP;
        beats    = 2 << random(4);
      end
      1: begin
        ax.burst = BURST_FIXED;
        beats    = 1 + random(16);
      end
      default: begin
        ax.burst = BURST_INCR;
        case (random(10))
          0, 1:    beats = param_long != 0 ? 17 + random(32) : 9 + random(8);
          2, 3, 4: beats = 5 + random(12);
          default: beats = 1 + random(4);
        endcase
        while (bytes * beats > PAGE) beats = beats / 2;
      end
    endcase
    ax.len = beats - 1;
    total  = bytes * beats;

    // Exclusive accesses only in the shapes that AXI4 allows for them
    if (ax.burst != BURST_INCR || total > 128 || (total & (total - 1)) != 0) ax.lock = 1'b0;

    // Relaxed reads go to a window that is never written, so passing an
    // earlier posted write cannot change what they return
    page = (relaxed ? RO_BASE : rw_base[e]) + PAGE * random(int'(RW_SIZE / PAGE));
    case (ax.burst)
      BURST_WRAP:  ax.addr = page + total * random(int'(PAGE / total)) + bytes * random(beats);
      BURST_FIXED: ax.addr = page + random(int'(PAGE));
      default: begin
        ax.addr = page + bytes * random(int'((PAGE - total) / bytes) + 1);
        if (ax.lock) ax.addr = ax.addr & ~(total - 1);
        else if (random(3) == 0) ax.addr += random(int'(bytes));
      end
    endcase
  endfunction

  // 128-byte aligned bufferable INCR writes or reads of the throughput tests
  function automatic ax_t stream_request(input int unsigned e, input longint unsigned index,
                                         input bit write);
    ax_t ax;
    ax.id    = int'(index % 4);
    ax.addr  = rw_base[e] + (index * 128) % (RW_SIZE * 16);
    ax.len   = 1;
    ax.size  = 6;
    ax.burst = BURST_INCR;
    ax.lock  = 1'b0;
    ax.cache = write ? 4'b0011 : 4'b0010;
    ax.prot  = 3'b000;
    ax.qos   = 4'h0;
    ax.user  = 1'b0;
    return ax;
  endfunction

  task automatic start_traffic(input int unsigned e, input int unsigned count);
    traffic_count[e] = count;
    traffic_halt[e]  = 1'b0;
    traffic_busy[e]  = 1'b1;
    traffic_go[e]    = 1'b1;
  endtask

  // State of both ends when traffic does not drain
  task automatic report_stuck();
    logic [31:0] value;
    g_end[0].u_mgr.dump(8);
    g_end[1].u_mgr.dump(8);
    void'(far_missing(SIDE_A));
    void'(far_missing(SIDE_B));
    for (int k = 0; k < 16; k++) begin
      if (g_end[0].u_tx_mon.starts[k] + g_end[1].u_rx_mon.starts[k] +
          g_end[1].u_tx_mon.starts[k] + g_end[0].u_rx_mon.starts[k] != 0) begin
        $display("INFO type %0h: %0d sent at A, %0d delivered at B, %0d sent at B, %0d delivered at A",
                 k, g_end[0].u_tx_mon.starts[k], g_end[1].u_rx_mon.starts[k],
                 g_end[1].u_tx_mon.starts[k], g_end[0].u_rx_mon.starts[k]);
      end
    end
    for (int e = 0; e < 2; e++) begin
      tl_read(e, TL_STATUS, value);
      $display("INFO end %s: layer STATUS %08h, memory %0d pending", end_name(e), value,
               mem_pending[e]);
      for (int k = 0; k < 19; k++) begin
        tl_counter(e, k, value);
        if (value != 0) $display("INFO end %s: layer counter %0d is %0d", end_name(e), k, value);
      end
    end
  endtask

  task automatic wait_drained(input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    // Posted writes are answered before they reach the far port
    while (traffic_busy[0] || traffic_busy[1] || mgr_pending[0] != 0 || mgr_pending[1] != 0 ||
           mem_pending[0] != 0 || mem_pending[1] != 0 || far_outstanding() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("traffic not drained after %0d cycles (managers %0d and %0d, far ports %0d)",
                       limit, mgr_pending[0], mgr_pending[1], far_outstanding()));
        report_stuck();
        return;
      end
    end
  endtask

  // ===========================================================================
  // Final checks
  // ===========================================================================
  task automatic check_far_ports();
    if (far_missing(SIDE_A) != 0) fail("transactions lost on the way to far port A");
    if (far_missing(SIDE_B) != 0) fail("transactions lost on the way to far port B");
  endtask

  // Counters that stay at zero whenever the transport delivers every message
  task automatic check_counters(input bit session_lost);
    logic [31:0] value;
    int unsigned list[$];
    for (int e = 0; e < 2; e++) begin
      link_counter(e, LINK_MALFORMED, value);
      if (value != 0) fail($sformatf("end %s: link dropped %0d malformed messages", end_name(e),
                                     value));
      list = '{TL_UNEXPECTED, TL_MALFORMED, TL_OVERDRAW, TL_TIMEOUT, TL_P_FAILED};
      if (!session_lost) list = '{TL_UNEXPECTED, TL_MALFORMED, TL_OVERDRAW, TL_TIMEOUT,
                                  TL_P_FAILED, TL_NO_SESSION, TL_ABORTED, TL_P_LOST,
                                  TL_SESSION_END};
      foreach (list[i]) begin
        tl_counter(e, list[i], value);
        if (value != 0) fail($sformatf("end %s: layer counter %0d is %0d", end_name(e), list[i],
                                       value));
      end
    end
  endtask

  task automatic report_link(input string prefix);
    logic [31:0] value;
    for (int e = 0; e < 2; e++) begin
      link_counter(e, LINK_REPLAYS, value);
      measure($sformatf("%s_link_replays_%s", prefix, end_name(e)), real'(value), "target report");
      link_counter(e, LINK_RETRAINS, value);
      measure($sformatf("%s_link_retrains_%s", prefix, end_name(e)), real'(value), "target report");
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "tb_tl_sys_tests.svh"

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  bit setup_done;
  bit test_done;

  initial begin
    failure    = "";
    setup_done = 1'b0;
    test_done  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("txns=%d", param_txns)) param_txns = 400;
    if (!$value$plusargs("byte_ppm=%d", param_byte_ppm)) param_byte_ppm = 0;
    if (!$value$plusargs("flit_ppm=%d", param_flit_ppm)) param_flit_ppm = 0;
    if (!$value$plusargs("width_change=%d", param_width_change)) param_width_change = 0;
    if (!$value$plusargs("standby=%d", param_standby)) param_standby = 0;
    if (!$value$plusargs("latency=%d", param_latency)) param_latency = 4;
    if (!$value$plusargs("end=%s", param_end)) param_end = "b";
    if (!$value$plusargs("long=%d", param_long)) param_long = 1;
    if (!$value$plusargs("beats=%d", param_beats)) param_beats = 1;
    if (!$value$plusargs("posted=%d", param_posted)) param_posted = 1;
    if (!$value$plusargs("np_writes=%d", param_np_writes)) param_np_writes = 1;

    rng = 64'h9e3779b97f4a7c15 ^ (seed * 64'hd1b54a32d192ed03);
    if (rng == 0) rng = 64'h1;
    u_chan.seed(seed);
    g_end[0].u_mgr.seed(seed);
    g_end[1].u_mgr.seed(seed);
    g_end[0].u_mem.seed(seed);
    g_end[1].u_mem.seed(seed);

    kind = "";
    for (int i = 0; i < KIND_COUNT; i++) begin
      if (test_name.len() >= KINDS[i].len() && KINDS[i].len() > kind.len() &&
          test_name.substr(0, KINDS[i].len() - 1) == KINDS[i]) begin
        kind = KINDS[i];
      end
    end

    if (kind == "") fail($sformatf("unknown test %s", test_name));
    else begin
      setup_done = 1'b1;
      wait (test_done);
    end

    if (failure == "" && errors != 0) failure = first_error;
    if (failure == "") $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, failure);
    $finish;
  end

  // Tests are split over several processes, because each process becomes one
  // C++ function whose compile time grows steeply with its size
  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "tput_write": test_tput_write();
      "tput_read":  test_tput_read();
      "latency":    test_latency();
      "cross_order": test_cross_order();
      "np_write_chunks": test_cross_order();
      default:      mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "mixed":        test_mixed();
      "idle_standby": test_idle_standby();
      "peer_reset":   test_peer_reset();
      default:        mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

endmodule
