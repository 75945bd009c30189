// =============================================================================
// tb_tl.sv : Two transaction layers back to back
// =============================================================================

module tb_tl;

  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned ID_W   = 8;
  localparam int unsigned ADDR_W = 48;

  // Register map
  localparam logic [11:0] REG_ID          = 12'h000;
  localparam logic [11:0] REG_CTRL        = 12'h004;
  localparam logic [11:0] REG_STATUS      = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS  = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE  = 12'h010;
  localparam logic [11:0] REG_CPL_TIMEOUT = 12'h014;
  localparam logic [11:0] REG_COUNTERS    = 12'h100;
  localparam logic [31:0] ID_VALUE        = 32'h504C5401;

  // Counters
  localparam int unsigned CNT_P_SENT        = 0;
  localparam int unsigned CNT_NP_SENT       = 1;
  localparam int unsigned CNT_CPL_SENT      = 2;
  localparam int unsigned CNT_P_RECEIVED    = 3;
  localparam int unsigned CNT_NP_RECEIVED   = 4;
  localparam int unsigned CNT_CPL_RECEIVED  = 5;
  localparam int unsigned CNT_TXN_DONE      = 6;
  localparam int unsigned CNT_SLVERR        = 7;
  localparam int unsigned CNT_DECERR        = 8;
  localparam int unsigned CNT_TIMEOUT       = 9;
  localparam int unsigned CNT_UNEXPECTED    = 10;
  localparam int unsigned CNT_NO_SESSION    = 11;
  localparam int unsigned CNT_ABORTED       = 12;
  localparam int unsigned CNT_MALFORMED     = 13;
  localparam int unsigned CNT_P_FAILED      = 14;
  localparam int unsigned CNT_P_LOST        = 15;
  localparam int unsigned CNT_OVERDRAW      = 16;
  localparam int unsigned CNT_SESSION_START = 17;
  localparam int unsigned CNT_SESSION_END   = 18;

  // STATUS fields and interrupt sources
  localparam int unsigned ST_SESSION_UP = 1;
  localparam int unsigned ST_DRAINING   = 4;
  localparam int unsigned IRQ_TIMEOUT   = 2;
  localparam int unsigned IRQ_P_FAILED  = 3;
  localparam int unsigned IRQ_PROTO_ERR = 4;
  localparam int unsigned IRQ_P_LOST    = 5;

  // Pages of the normal region kept for directed patterns
  localparam int unsigned RANDOM_PAGES  = 480;
  localparam int unsigned LATENCY_LIMIT = 4;
  localparam int unsigned GATE_LIMIT    = 16;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_n[SIDES];
  logic        link_up;
  logic [63:0] cycle;
  string       test_name;
  int unsigned seed;

  initial begin
    clk      = 1'b0;
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    link_up  = 1'b0;
    cycle    = '0;
    #1;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
  end

  always #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The model's cycle count moves between edges, so every process sees one value
  always @(negedge clk) cycle_now <= longint'(cycle);

  // ===========================================================================
  // Nets of both ends
  // ===========================================================================
  logic [ID_W-1:0]           s_awid[SIDES],    m_awid[SIDES],    s_arid[SIDES],    m_arid[SIDES];
  logic [ADDR_W-1:0]         s_awaddr[SIDES],  m_awaddr[SIDES],  s_araddr[SIDES],  m_araddr[SIDES];
  logic [7:0]                s_awlen[SIDES],   m_awlen[SIDES],   s_arlen[SIDES],   m_arlen[SIDES];
  logic [2:0]                s_awsize[SIDES],  m_awsize[SIDES],  s_arsize[SIDES],  m_arsize[SIDES];
  logic [1:0]                s_awburst[SIDES], m_awburst[SIDES], s_arburst[SIDES], m_arburst[SIDES];
  logic                      s_awlock[SIDES],  m_awlock[SIDES],  s_arlock[SIDES],  m_arlock[SIDES];
  logic [3:0]                s_awcache[SIDES], m_awcache[SIDES], s_arcache[SIDES], m_arcache[SIDES];
  logic [2:0]                s_awprot[SIDES],  m_awprot[SIDES],  s_arprot[SIDES],  m_arprot[SIDES];
  logic [3:0]                s_awqos[SIDES],   m_awqos[SIDES],   s_arqos[SIDES],   m_arqos[SIDES];
  logic                      s_awuser[SIDES],  m_awuser[SIDES],  s_aruser[SIDES],  m_aruser[SIDES];
  logic                      s_awvalid[SIDES], m_awvalid[SIDES], s_arvalid[SIDES], m_arvalid[SIDES];
  logic                      s_awready[SIDES], m_awready[SIDES], s_arready[SIDES], m_arready[SIDES];
  logic [DATA_W-1:0]         s_wdata[SIDES],   m_wdata[SIDES];
  logic [STRB_W-1:0]         s_wstrb[SIDES],   m_wstrb[SIDES];
  logic                      s_wlast[SIDES],   m_wlast[SIDES];
  logic                      s_wvalid[SIDES],  m_wvalid[SIDES];
  logic                      s_wready[SIDES],  m_wready[SIDES];
  logic [ID_W-1:0]           s_bid[SIDES],     m_bid[SIDES];
  logic [1:0]                s_bresp[SIDES],   m_bresp[SIDES];
  logic                      s_bvalid[SIDES],  m_bvalid[SIDES];
  logic                      s_bready[SIDES],  m_bready[SIDES];
  logic [ID_W-1:0]           s_rid[SIDES],     m_rid[SIDES];
  logic [DATA_W-1:0]         s_rdata[SIDES],   m_rdata[SIDES];
  logic [1:0]                s_rresp[SIDES],   m_rresp[SIDES];
  logic                      s_rlast[SIDES],   m_rlast[SIDES];
  logic                      s_rvalid[SIDES],  m_rvalid[SIDES];
  logic                      s_rready[SIDES],  m_rready[SIDES];
  logic [DATA_W-1:0]         tx_tdata[SIDES],  rx_tdata[SIDES];
  logic [AXIS_KEEP_W-1:0]    tx_tkeep[SIDES],  rx_tkeep[SIDES];
  logic [AXIS_TX_USER_W-1:0] tx_tuser[SIDES];
  logic [AXIS_RX_USER_W-1:0] rx_tuser[SIDES];
  logic                      tx_tlast[SIDES],  rx_tlast[SIDES];
  logic                      tx_tvalid[SIDES], rx_tvalid[SIDES];
  logic                      tx_tready[SIDES], rx_tready[SIDES];
  logic [APB_ADDR_W-1:0]     paddr[SIDES];
  logic                      psel[SIDES];
  logic                      penable[SIDES];
  logic                      pwrite[SIDES];
  logic [APB_DATA_W-1:0]     pwdata[SIDES];
  logic [APB_STRB_W-1:0]     pstrb[SIDES];
  logic [2:0]                pprot[SIDES];
  logic [APB_DATA_W-1:0]     prdata[SIDES];
  logic                      pready[SIDES];
  logic                      pslverr[SIDES];
  logic                      irq[SIDES];

  // ===========================================================================
  // Layers
  // ===========================================================================
  pyl_tl u_a (
    .clk_i            (clk),
    .rst_ni           (rst_n[0]),
    .s_axi_awid_i     (s_awid[0]),
    .s_axi_awaddr_i   (s_awaddr[0]),
    .s_axi_awlen_i    (s_awlen[0]),
    .s_axi_awsize_i   (s_awsize[0]),
    .s_axi_awburst_i  (s_awburst[0]),
    .s_axi_awlock_i   (s_awlock[0]),
    .s_axi_awcache_i  (s_awcache[0]),
    .s_axi_awprot_i   (s_awprot[0]),
    .s_axi_awqos_i    (s_awqos[0]),
    .s_axi_awuser_i   (s_awuser[0]),
    .s_axi_awvalid_i  (s_awvalid[0]),
    .s_axi_awready_o  (s_awready[0]),
    .s_axi_arid_i     (s_arid[0]),
    .s_axi_araddr_i   (s_araddr[0]),
    .s_axi_arlen_i    (s_arlen[0]),
    .s_axi_arsize_i   (s_arsize[0]),
    .s_axi_arburst_i  (s_arburst[0]),
    .s_axi_arlock_i   (s_arlock[0]),
    .s_axi_arcache_i  (s_arcache[0]),
    .s_axi_arprot_i   (s_arprot[0]),
    .s_axi_arqos_i    (s_arqos[0]),
    .s_axi_aruser_i   (s_aruser[0]),
    .s_axi_arvalid_i  (s_arvalid[0]),
    .s_axi_arready_o  (s_arready[0]),
    .s_axi_wdata_i    (s_wdata[0]),
    .s_axi_wstrb_i    (s_wstrb[0]),
    .s_axi_wlast_i    (s_wlast[0]),
    .s_axi_wvalid_i   (s_wvalid[0]),
    .s_axi_wready_o   (s_wready[0]),
    .s_axi_bid_o      (s_bid[0]),
    .s_axi_bresp_o    (s_bresp[0]),
    .s_axi_bvalid_o   (s_bvalid[0]),
    .s_axi_bready_i   (s_bready[0]),
    .s_axi_rid_o      (s_rid[0]),
    .s_axi_rdata_o    (s_rdata[0]),
    .s_axi_rresp_o    (s_rresp[0]),
    .s_axi_rlast_o    (s_rlast[0]),
    .s_axi_rvalid_o   (s_rvalid[0]),
    .s_axi_rready_i   (s_rready[0]),
    .m_axi_awid_o     (m_awid[0]),
    .m_axi_awaddr_o   (m_awaddr[0]),
    .m_axi_awlen_o    (m_awlen[0]),
    .m_axi_awsize_o   (m_awsize[0]),
    .m_axi_awburst_o  (m_awburst[0]),
    .m_axi_awlock_o   (m_awlock[0]),
    .m_axi_awcache_o  (m_awcache[0]),
    .m_axi_awprot_o   (m_awprot[0]),
    .m_axi_awqos_o    (m_awqos[0]),
    .m_axi_awuser_o   (m_awuser[0]),
    .m_axi_awvalid_o  (m_awvalid[0]),
    .m_axi_awready_i  (m_awready[0]),
    .m_axi_arid_o     (m_arid[0]),
    .m_axi_araddr_o   (m_araddr[0]),
    .m_axi_arlen_o    (m_arlen[0]),
    .m_axi_arsize_o   (m_arsize[0]),
    .m_axi_arburst_o  (m_arburst[0]),
    .m_axi_arlock_o   (m_arlock[0]),
    .m_axi_arcache_o  (m_arcache[0]),
    .m_axi_arprot_o   (m_arprot[0]),
    .m_axi_arqos_o    (m_arqos[0]),
    .m_axi_aruser_o   (m_aruser[0]),
    .m_axi_arvalid_o  (m_arvalid[0]),
    .m_axi_arready_i  (m_arready[0]),
    .m_axi_wdata_o    (m_wdata[0]),
    .m_axi_wstrb_o    (m_wstrb[0]),
    .m_axi_wlast_o    (m_wlast[0]),
    .m_axi_wvalid_o   (m_wvalid[0]),
    .m_axi_wready_i   (m_wready[0]),
    .m_axi_bid_i      (m_bid[0]),
    .m_axi_bresp_i    (m_bresp[0]),
    .m_axi_bvalid_i   (m_bvalid[0]),
    .m_axi_bready_o   (m_bready[0]),
    .m_axi_rid_i      (m_rid[0]),
    .m_axi_rdata_i    (m_rdata[0]),
    .m_axi_rresp_i    (m_rresp[0]),
    .m_axi_rlast_i    (m_rlast[0]),
    .m_axi_rvalid_i   (m_rvalid[0]),
    .m_axi_rready_o   (m_rready[0]),
    .tx_axis_tdata_o  (tx_tdata[0]),
    .tx_axis_tkeep_o  (tx_tkeep[0]),
    .tx_axis_tuser_o  (tx_tuser[0]),
    .tx_axis_tlast_o  (tx_tlast[0]),
    .tx_axis_tvalid_o (tx_tvalid[0]),
    .tx_axis_tready_i (tx_tready[0]),
    .rx_axis_tdata_i  (rx_tdata[0]),
    .rx_axis_tkeep_i  (rx_tkeep[0]),
    .rx_axis_tuser_i  (rx_tuser[0]),
    .rx_axis_tlast_i  (rx_tlast[0]),
    .rx_axis_tvalid_i (rx_tvalid[0]),
    .rx_axis_tready_o (rx_tready[0]),
    .link_up_i        (link_up),
    .paddr_i          (paddr[0]),
    .psel_i           (psel[0]),
    .penable_i        (penable[0]),
    .pwrite_i         (pwrite[0]),
    .pwdata_i         (pwdata[0]),
    .pstrb_i          (pstrb[0]),
    .pprot_i          (pprot[0]),
    .prdata_o         (prdata[0]),
    .pready_o         (pready[0]),
    .pslverr_o        (pslverr[0]),
    .irq_o            (irq[0])
  );

  pyl_tl u_b (
    .clk_i            (clk),
    .rst_ni           (rst_n[1]),
    .s_axi_awid_i     (s_awid[1]),
    .s_axi_awaddr_i   (s_awaddr[1]),
    .s_axi_awlen_i    (s_awlen[1]),
    .s_axi_awsize_i   (s_awsize[1]),
    .s_axi_awburst_i  (s_awburst[1]),
    .s_axi_awlock_i   (s_awlock[1]),
    .s_axi_awcache_i  (s_awcache[1]),
    .s_axi_awprot_i   (s_awprot[1]),
    .s_axi_awqos_i    (s_awqos[1]),
    .s_axi_awuser_i   (s_awuser[1]),
    .s_axi_awvalid_i  (s_awvalid[1]),
    .s_axi_awready_o  (s_awready[1]),
    .s_axi_arid_i     (s_arid[1]),
    .s_axi_araddr_i   (s_araddr[1]),
    .s_axi_arlen_i    (s_arlen[1]),
    .s_axi_arsize_i   (s_arsize[1]),
    .s_axi_arburst_i  (s_arburst[1]),
    .s_axi_arlock_i   (s_arlock[1]),
    .s_axi_arcache_i  (s_arcache[1]),
    .s_axi_arprot_i   (s_arprot[1]),
    .s_axi_arqos_i    (s_arqos[1]),
    .s_axi_aruser_i   (s_aruser[1]),
    .s_axi_arvalid_i  (s_arvalid[1]),
    .s_axi_arready_o  (s_arready[1]),
    .s_axi_wdata_i    (s_wdata[1]),
    .s_axi_wstrb_i    (s_wstrb[1]),
    .s_axi_wlast_i    (s_wlast[1]),
    .s_axi_wvalid_i   (s_wvalid[1]),
    .s_axi_wready_o   (s_wready[1]),
    .s_axi_bid_o      (s_bid[1]),
    .s_axi_bresp_o    (s_bresp[1]),
    .s_axi_bvalid_o   (s_bvalid[1]),
    .s_axi_bready_i   (s_bready[1]),
    .s_axi_rid_o      (s_rid[1]),
    .s_axi_rdata_o    (s_rdata[1]),
    .s_axi_rresp_o    (s_rresp[1]),
    .s_axi_rlast_o    (s_rlast[1]),
    .s_axi_rvalid_o   (s_rvalid[1]),
    .s_axi_rready_i   (s_rready[1]),
    .m_axi_awid_o     (m_awid[1]),
    .m_axi_awaddr_o   (m_awaddr[1]),
    .m_axi_awlen_o    (m_awlen[1]),
    .m_axi_awsize_o   (m_awsize[1]),
    .m_axi_awburst_o  (m_awburst[1]),
    .m_axi_awlock_o   (m_awlock[1]),
    .m_axi_awcache_o  (m_awcache[1]),
    .m_axi_awprot_o   (m_awprot[1]),
    .m_axi_awqos_o    (m_awqos[1]),
    .m_axi_awuser_o   (m_awuser[1]),
    .m_axi_awvalid_o  (m_awvalid[1]),
    .m_axi_awready_i  (m_awready[1]),
    .m_axi_arid_o     (m_arid[1]),
    .m_axi_araddr_o   (m_araddr[1]),
    .m_axi_arlen_o    (m_arlen[1]),
    .m_axi_arsize_o   (m_arsize[1]),
    .m_axi_arburst_o  (m_arburst[1]),
    .m_axi_arlock_o   (m_arlock[1]),
    .m_axi_arcache_o  (m_arcache[1]),
    .m_axi_arprot_o   (m_arprot[1]),
    .m_axi_arqos_o    (m_arqos[1]),
    .m_axi_aruser_o   (m_aruser[1]),
    .m_axi_arvalid_o  (m_arvalid[1]),
    .m_axi_arready_i  (m_arready[1]),
    .m_axi_wdata_o    (m_wdata[1]),
    .m_axi_wstrb_o    (m_wstrb[1]),
    .m_axi_wlast_o    (m_wlast[1]),
    .m_axi_wvalid_o   (m_wvalid[1]),
    .m_axi_wready_i   (m_wready[1]),
    .m_axi_bid_i      (m_bid[1]),
    .m_axi_bresp_i    (m_bresp[1]),
    .m_axi_bvalid_i   (m_bvalid[1]),
    .m_axi_bready_o   (m_bready[1]),
    .m_axi_rid_i      (m_rid[1]),
    .m_axi_rdata_i    (m_rdata[1]),
    .m_axi_rresp_i    (m_rresp[1]),
    .m_axi_rlast_i    (m_rlast[1]),
    .m_axi_rvalid_i   (m_rvalid[1]),
    .m_axi_rready_o   (m_rready[1]),
    .tx_axis_tdata_o  (tx_tdata[1]),
    .tx_axis_tkeep_o  (tx_tkeep[1]),
    .tx_axis_tuser_o  (tx_tuser[1]),
    .tx_axis_tlast_o  (tx_tlast[1]),
    .tx_axis_tvalid_o (tx_tvalid[1]),
    .tx_axis_tready_i (tx_tready[1]),
    .rx_axis_tdata_i  (rx_tdata[1]),
    .rx_axis_tkeep_i  (rx_tkeep[1]),
    .rx_axis_tuser_i  (rx_tuser[1]),
    .rx_axis_tlast_i  (rx_tlast[1]),
    .rx_axis_tvalid_i (rx_tvalid[1]),
    .rx_axis_tready_o (rx_tready[1]),
    .link_up_i        (link_up),
    .paddr_i          (paddr[1]),
    .psel_i           (psel[1]),
    .penable_i        (penable[1]),
    .pwrite_i         (pwrite[1]),
    .pwdata_i         (pwdata[1]),
    .pstrb_i          (pstrb[1]),
    .pprot_i          (pprot[1]),
    .prdata_o         (prdata[1]),
    .pready_o         (pready[1]),
    .pslverr_o        (pslverr[1]),
    .irq_o            (irq[1])
  );

  // ===========================================================================
  // Stream model, one per direction
  // ===========================================================================
  pyl_tb_tl_stream #(
    .DIR (0)
  ) u_stream_ab (
    .clk_i      (clk),
    .src_rst_ni (rst_n[0]),
    .dst_rst_ni (rst_n[1]),
    .link_up_i  (link_up),
    .s_tdata_i  (tx_tdata[0]),
    .s_tkeep_i  (tx_tkeep[0]),
    .s_tuser_i  (tx_tuser[0]),
    .s_tlast_i  (tx_tlast[0]),
    .s_tvalid_i (tx_tvalid[0]),
    .s_tready_o (tx_tready[0]),
    .m_tdata_o  (rx_tdata[1]),
    .m_tkeep_o  (rx_tkeep[1]),
    .m_tuser_o  (rx_tuser[1]),
    .m_tlast_o  (rx_tlast[1]),
    .m_tvalid_o (rx_tvalid[1]),
    .m_tready_i (rx_tready[1])
  );

  pyl_tb_tl_stream #(
    .DIR (1)
  ) u_stream_ba (
    .clk_i      (clk),
    .src_rst_ni (rst_n[1]),
    .dst_rst_ni (rst_n[0]),
    .link_up_i  (link_up),
    .s_tdata_i  (tx_tdata[1]),
    .s_tkeep_i  (tx_tkeep[1]),
    .s_tuser_i  (tx_tuser[1]),
    .s_tlast_i  (tx_tlast[1]),
    .s_tvalid_i (tx_tvalid[1]),
    .s_tready_o (tx_tready[1]),
    .m_tdata_o  (rx_tdata[0]),
    .m_tkeep_o  (rx_tkeep[0]),
    .m_tuser_o  (rx_tuser[0]),
    .m_tlast_o  (rx_tlast[0]),
    .m_tvalid_o (rx_tvalid[0]),
    .m_tready_i (rx_tready[0])
  );

  // ===========================================================================
  // Managers, memories, monitors and register drivers
  // ===========================================================================
  pyl_tb_tl_mgr #(
    .SIDE (0)
  ) u_mgr_a (
    .clk_i     (clk),
    .rst_ni    (rst_n[0]),
    .awid_o    (s_awid[0]),
    .awaddr_o  (s_awaddr[0]),
    .awlen_o   (s_awlen[0]),
    .awsize_o  (s_awsize[0]),
    .awburst_o (s_awburst[0]),
    .awlock_o  (s_awlock[0]),
    .awcache_o (s_awcache[0]),
    .awprot_o  (s_awprot[0]),
    .awqos_o   (s_awqos[0]),
    .awuser_o  (s_awuser[0]),
    .awvalid_o (s_awvalid[0]),
    .awready_i (s_awready[0]),
    .arid_o    (s_arid[0]),
    .araddr_o  (s_araddr[0]),
    .arlen_o   (s_arlen[0]),
    .arsize_o  (s_arsize[0]),
    .arburst_o (s_arburst[0]),
    .arlock_o  (s_arlock[0]),
    .arcache_o (s_arcache[0]),
    .arprot_o  (s_arprot[0]),
    .arqos_o   (s_arqos[0]),
    .aruser_o  (s_aruser[0]),
    .arvalid_o (s_arvalid[0]),
    .arready_i (s_arready[0]),
    .wdata_o   (s_wdata[0]),
    .wstrb_o   (s_wstrb[0]),
    .wlast_o   (s_wlast[0]),
    .wvalid_o  (s_wvalid[0]),
    .wready_i  (s_wready[0]),
    .bid_i     (s_bid[0]),
    .bresp_i   (s_bresp[0]),
    .bvalid_i  (s_bvalid[0]),
    .bready_o  (s_bready[0]),
    .rid_i     (s_rid[0]),
    .rdata_i   (s_rdata[0]),
    .rresp_i   (s_rresp[0]),
    .rlast_i   (s_rlast[0]),
    .rvalid_i  (s_rvalid[0]),
    .rready_o  (s_rready[0])
  );

  pyl_tb_tl_mem #(
    .SIDE (0)
  ) u_mem_a (
    .clk_i     (clk),
    .rst_ni    (rst_n[0]),
    .awid_i    (m_awid[0]),
    .awaddr_i  (m_awaddr[0]),
    .awlen_i   (m_awlen[0]),
    .awsize_i  (m_awsize[0]),
    .awburst_i (m_awburst[0]),
    .awlock_i  (m_awlock[0]),
    .awcache_i (m_awcache[0]),
    .awprot_i  (m_awprot[0]),
    .awqos_i   (m_awqos[0]),
    .awuser_i  (m_awuser[0]),
    .awvalid_i (m_awvalid[0]),
    .awready_o (m_awready[0]),
    .arid_i    (m_arid[0]),
    .araddr_i  (m_araddr[0]),
    .arlen_i   (m_arlen[0]),
    .arsize_i  (m_arsize[0]),
    .arburst_i (m_arburst[0]),
    .arlock_i  (m_arlock[0]),
    .arcache_i (m_arcache[0]),
    .arprot_i  (m_arprot[0]),
    .arqos_i   (m_arqos[0]),
    .aruser_i  (m_aruser[0]),
    .arvalid_i (m_arvalid[0]),
    .arready_o (m_arready[0]),
    .wdata_i   (m_wdata[0]),
    .wstrb_i   (m_wstrb[0]),
    .wlast_i   (m_wlast[0]),
    .wvalid_i  (m_wvalid[0]),
    .wready_o  (m_wready[0]),
    .bid_o     (m_bid[0]),
    .bresp_o   (m_bresp[0]),
    .bvalid_o  (m_bvalid[0]),
    .bready_i  (m_bready[0]),
    .rid_o     (m_rid[0]),
    .rdata_o   (m_rdata[0]),
    .rresp_o   (m_rresp[0]),
    .rlast_o   (m_rlast[0]),
    .rvalid_o  (m_rvalid[0]),
    .rready_i  (m_rready[0])
  );

  pyl_tb_tl_monitor #(
    .SIDE (0)
  ) u_mon_a (
    .clk_i       (clk),
    .rst_ni      (rst_n[0]),
    .link_up_i   (link_up),
    .tx_tdata_i  (tx_tdata[0]),
    .tx_tkeep_i  (tx_tkeep[0]),
    .tx_tuser_i  (tx_tuser[0]),
    .tx_tlast_i  (tx_tlast[0]),
    .tx_tvalid_i (tx_tvalid[0]),
    .tx_tready_i (tx_tready[0]),
    .rx_tdata_i  (rx_tdata[0]),
    .rx_tkeep_i  (rx_tkeep[0]),
    .rx_tuser_i  (rx_tuser[0]),
    .rx_tlast_i  (rx_tlast[0]),
    .rx_tvalid_i (rx_tvalid[0]),
    .rx_tready_i (rx_tready[0])
  );

  pyl_tb_tl_apb #(
    .SIDE (0)
  ) u_apb_a (
    .clk_i     (clk),
    .paddr_o   (paddr[0]),
    .psel_o    (psel[0]),
    .penable_o (penable[0]),
    .pwrite_o  (pwrite[0]),
    .pwdata_o  (pwdata[0]),
    .pstrb_o   (pstrb[0]),
    .pprot_o   (pprot[0]),
    .prdata_i  (prdata[0]),
    .pready_i  (pready[0]),
    .pslverr_i (pslverr[0])
  );

  pyl_tb_tl_mgr #(
    .SIDE (1)
  ) u_mgr_b (
    .clk_i     (clk),
    .rst_ni    (rst_n[1]),
    .awid_o    (s_awid[1]),
    .awaddr_o  (s_awaddr[1]),
    .awlen_o   (s_awlen[1]),
    .awsize_o  (s_awsize[1]),
    .awburst_o (s_awburst[1]),
    .awlock_o  (s_awlock[1]),
    .awcache_o (s_awcache[1]),
    .awprot_o  (s_awprot[1]),
    .awqos_o   (s_awqos[1]),
    .awuser_o  (s_awuser[1]),
    .awvalid_o (s_awvalid[1]),
    .awready_i (s_awready[1]),
    .arid_o    (s_arid[1]),
    .araddr_o  (s_araddr[1]),
    .arlen_o   (s_arlen[1]),
    .arsize_o  (s_arsize[1]),
    .arburst_o (s_arburst[1]),
    .arlock_o  (s_arlock[1]),
    .arcache_o (s_arcache[1]),
    .arprot_o  (s_arprot[1]),
    .arqos_o   (s_arqos[1]),
    .aruser_o  (s_aruser[1]),
    .arvalid_o (s_arvalid[1]),
    .arready_i (s_arready[1]),
    .wdata_o   (s_wdata[1]),
    .wstrb_o   (s_wstrb[1]),
    .wlast_o   (s_wlast[1]),
    .wvalid_o  (s_wvalid[1]),
    .wready_i  (s_wready[1]),
    .bid_i     (s_bid[1]),
    .bresp_i   (s_bresp[1]),
    .bvalid_i  (s_bvalid[1]),
    .bready_o  (s_bready[1]),
    .rid_i     (s_rid[1]),
    .rdata_i   (s_rdata[1]),
    .rresp_i   (s_rresp[1]),
    .rlast_i   (s_rlast[1]),
    .rvalid_i  (s_rvalid[1]),
    .rready_o  (s_rready[1])
  );

  pyl_tb_tl_mem #(
    .SIDE (1)
  ) u_mem_b (
    .clk_i     (clk),
    .rst_ni    (rst_n[1]),
    .awid_i    (m_awid[1]),
    .awaddr_i  (m_awaddr[1]),
    .awlen_i   (m_awlen[1]),
    .awsize_i  (m_awsize[1]),
    .awburst_i (m_awburst[1]),
    .awlock_i  (m_awlock[1]),
    .awcache_i (m_awcache[1]),
    .awprot_i  (m_awprot[1]),
    .awqos_i   (m_awqos[1]),
    .awuser_i  (m_awuser[1]),
    .awvalid_i (m_awvalid[1]),
    .awready_o (m_awready[1]),
    .arid_i    (m_arid[1]),
    .araddr_i  (m_araddr[1]),
    .arlen_i   (m_arlen[1]),
    .arsize_i  (m_arsize[1]),
    .arburst_i (m_arburst[1]),
    .arlock_i  (m_arlock[1]),
    .arcache_i (m_arcache[1]),
    .arprot_i  (m_arprot[1]),
    .arqos_i   (m_arqos[1]),
    .aruser_i  (m_aruser[1]),
    .arvalid_i (m_arvalid[1]),
    .arready_o (m_arready[1]),
    .wdata_i   (m_wdata[1]),
    .wstrb_i   (m_wstrb[1]),
    .wlast_i   (m_wlast[1]),
    .wvalid_i  (m_wvalid[1]),
    .wready_o  (m_wready[1]),
    .bid_o     (m_bid[1]),
    .bresp_o   (m_bresp[1]),
    .bvalid_o  (m_bvalid[1]),
    .bready_i  (m_bready[1]),
    .rid_o     (m_rid[1]),
    .rdata_o   (m_rdata[1]),
    .rresp_o   (m_rresp[1]),
    .rlast_o   (m_rlast[1]),
    .rvalid_o  (m_rvalid[1]),
    .rready_i  (m_rready[1])
  );

  pyl_tb_tl_monitor #(
    .SIDE (1)
  ) u_mon_b (
    .clk_i       (clk),
    .rst_ni      (rst_n[1]),
    .link_up_i   (link_up),
    .tx_tdata_i  (tx_tdata[1]),
    .tx_tkeep_i  (tx_tkeep[1]),
    .tx_tuser_i  (tx_tuser[1]),
    .tx_tlast_i  (tx_tlast[1]),
    .tx_tvalid_i (tx_tvalid[1]),
    .tx_tready_i (tx_tready[1]),
    .rx_tdata_i  (rx_tdata[1]),
    .rx_tkeep_i  (rx_tkeep[1]),
    .rx_tuser_i  (rx_tuser[1]),
    .rx_tlast_i  (rx_tlast[1]),
    .rx_tvalid_i (rx_tvalid[1]),
    .rx_tready_i (rx_tready[1])
  );

  pyl_tb_tl_apb #(
    .SIDE (1)
  ) u_apb_b (
    .clk_i     (clk),
    .paddr_o   (paddr[1]),
    .psel_o    (psel[1]),
    .penable_o (penable[1]),
    .pwrite_o  (pwrite[1]),
    .pwdata_o  (pwdata[1]),
    .pstrb_o   (pstrb[1]),
    .pprot_o   (pprot[1]),
    .prdata_i  (prdata[1]),
    .pready_i  (pready[1]),
    .pslverr_i (pslverr[1])
  );
  pyl_tb_watchdog u_watchdog (
    .clk_i   (clk),
    .cycle_i (cycle)
  );

  // ===========================================================================
  // Port rules
  // ===========================================================================
  logic [UNITS-1:0] unit_en[SIDES];
  assign unit_en[SIDE_A] = u_a.unit_en;
  assign unit_en[SIDE_B] = u_b.unit_en;

  int unsigned rx_stall[SIDES];
  longint      last_port[SIDES];
  longint      gated_at[SIDES];
  longint      busy_cycles[SIDES];

  initial begin
    for (int s = 0; s < SIDES; s++) begin
      rx_stall[s]    = 0;
      last_port[s]   = 0;
      gated_at[s]    = -1;
      busy_cycles[s] = 0;
    end
  end

  // Open transactions are listed when a run ends without its verdict
  bit verdict_given;

  final begin
    if (!verdict_given) begin
      dump_open();
    end
  end

  // Kinds in which an end's available credit exceeds its peer's free room
  function automatic int unsigned credit_held(int unsigned side);
    int unsigned avail[4];
    int unsigned room[4];
    int unsigned over = 0;
    if (side == SIDE_A ? !u_a.u_tx.u_credit.peer_valid_q : !u_b.u_tx.u_credit.peer_valid_q) return 0;
    if (side == SIDE_A) begin
      avail = '{u_a.u_tx.avail.p_hdr, u_a.u_tx.avail.p_data, u_a.u_tx.avail.np_hdr, u_a.u_tx.avail.np_data};
      room  = '{u_b.u_rx.p_free_hdr, u_b.u_rx.p_free_data, u_b.u_rx.np_free_hdr, u_b.u_rx.np_free_data};
    end else begin
      avail = '{u_b.u_tx.avail.p_hdr, u_b.u_tx.avail.p_data, u_b.u_tx.avail.np_hdr, u_b.u_tx.avail.np_data};
      room  = '{u_a.u_rx.p_free_hdr, u_a.u_rx.p_free_data, u_a.u_rx.np_free_hdr, u_a.u_rx.np_free_data};
    end
    // Room that injected messages hold was never the sender's credit
    for (int k = 0; k < 4; k++) if (avail[k] > room[k] + stream_inj_credit[side][k]) over++;
    return over;
  endfunction

  function automatic string credit_text(int unsigned side);
    credit_cap_t avail = side == SIDE_A ? u_a.u_tx.avail : u_b.u_tx.avail;
    if (side == SIDE_A)
      return $sformatf("available credit P %0d/%0d NP %0d/%0d above the peer's free room P %0d/%0d NP %0d/%0d",
                       avail.p_hdr, avail.p_data, avail.np_hdr, avail.np_data, u_b.u_rx.p_free_hdr,
                       u_b.u_rx.p_free_data, u_b.u_rx.np_free_hdr, u_b.u_rx.np_free_data);
    return $sformatf("available credit P %0d/%0d NP %0d/%0d above the peer's free room P %0d/%0d NP %0d/%0d",
                     avail.p_hdr, avail.p_data, avail.np_hdr, avail.np_data, u_a.u_rx.p_free_hdr,
                     u_a.u_rx.p_free_data, u_a.u_rx.np_free_hdr, u_a.u_rx.np_free_data);
  endfunction

  for (genvar side = 0; side < SIDES; side++) begin : g_rules

    // In reset every valid and ready output is low
    always @(posedge clk) begin
      if (!rst_n[side] && (s_awready[side] || s_wready[side] || s_arready[side] || s_bvalid[side] ||
                           s_rvalid[side] || m_awvalid[side] || m_wvalid[side] || m_arvalid[side] ||
                           m_bready[side] || m_rready[side] || tx_tvalid[side] || rx_tready[side] ||
                           pready[side] || irq[side]))
        tl_error($sformatf("side %0d: a valid or ready output is high in reset", side));
    end

    // The receive port stalls only to take several message starts of one beat
    always @(posedge clk) begin
      if (rst_n[side] && rx_tvalid[side] && !rx_tready[side]) rx_stall[side]++;
      else rx_stall[side] = 0;
      if (rx_stall[side] == 4) tl_error($sformatf("side %0d: rx_axis_tready_o low for 4 cycles", side));
    end

    // The credit an end holds never passes the free room of its peer's queues,
    // also when the peer's init withheld room for work of an ended session
    always @(posedge clk) begin
      if (rst_n[SIDE_A] && rst_n[SIDE_B] && credit_held(side) != 0)
        tl_error($sformatf("side %0d: %s", side, credit_text(side)));
    end

    // Last transfer at any port, and the cycle from which the units are gated
    always @(posedge clk) begin
      if ((s_awvalid[side] && s_awready[side]) || (s_wvalid[side] && s_wready[side]) ||
          (s_arvalid[side] && s_arready[side]) || (s_bvalid[side] && s_bready[side]) ||
          (s_rvalid[side] && s_rready[side]) || (m_awvalid[side] && m_awready[side]) ||
          (m_wvalid[side] && m_wready[side]) || (m_arvalid[side] && m_arready[side]) ||
          (m_bvalid[side] && m_bready[side]) || (m_rvalid[side] && m_rready[side]) ||
          (tx_tvalid[side] && tx_tready[side]) || (rx_tvalid[side] && rx_tready[side]))
        last_port[side] <= now();
      if (unit_en[side][UNIT_REGS-1:0] != '0) begin
        gated_at[side] <= -1;
        busy_cycles[side] <= busy_cycles[side] + 1;
      end else if (gated_at[side] < 0) begin
        gated_at[side] <= now();
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  `include "tb_tl_tests.svh"
  `include "tb_tl_tests_credit_drop.svh"
  `include "tb_tl_tests_cpl_share.svh"

endmodule
