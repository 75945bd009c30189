// =============================================================================
// pyl_tl.sv : Poissy-LL transaction layer top level
// =============================================================================

module pyl_tl
  import pyl_tl_pkg::*;
#(
  parameter int unsigned ADDR_W = 48,
  parameter int unsigned ID_W   = 8
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // AXI4 subordinate, write address
  input  logic [ID_W-1:0]           s_axi_awid_i,
  input  logic [ADDR_W-1:0]         s_axi_awaddr_i,
  input  logic [7:0]                s_axi_awlen_i,
  input  logic [2:0]                s_axi_awsize_i,
  input  logic [1:0]                s_axi_awburst_i,
  input  logic                      s_axi_awlock_i,
  input  logic [3:0]                s_axi_awcache_i,
  input  logic [2:0]                s_axi_awprot_i,
  input  logic [3:0]                s_axi_awqos_i,
  input  logic                      s_axi_awuser_i,
  input  logic                      s_axi_awvalid_i,
  output logic                      s_axi_awready_o,

  // AXI4 subordinate, write data
  input  logic [DATA_W-1:0]         s_axi_wdata_i,
  input  logic [STRB_W-1:0]         s_axi_wstrb_i,
  input  logic                      s_axi_wlast_i,
  input  logic                      s_axi_wvalid_i,
  output logic                      s_axi_wready_o,

  // AXI4 subordinate, write response
  output logic [ID_W-1:0]           s_axi_bid_o,
  output logic [1:0]                s_axi_bresp_o,
  output logic                      s_axi_bvalid_o,
  input  logic                      s_axi_bready_i,

  // AXI4 subordinate, read address
  input  logic [ID_W-1:0]           s_axi_arid_i,
  input  logic [ADDR_W-1:0]         s_axi_araddr_i,
  input  logic [7:0]                s_axi_arlen_i,
  input  logic [2:0]                s_axi_arsize_i,
  input  logic [1:0]                s_axi_arburst_i,
  input  logic                      s_axi_arlock_i,
  input  logic [3:0]                s_axi_arcache_i,
  input  logic [2:0]                s_axi_arprot_i,
  input  logic [3:0]                s_axi_arqos_i,
  input  logic                      s_axi_aruser_i,
  input  logic                      s_axi_arvalid_i,
  output logic                      s_axi_arready_o,

  // AXI4 subordinate, read data
  output logic [ID_W-1:0]           s_axi_rid_o,
  output logic [DATA_W-1:0]         s_axi_rdata_o,
  output logic [1:0]                s_axi_rresp_o,
  output logic                      s_axi_rlast_o,
  output logic                      s_axi_rvalid_o,
  input  logic                      s_axi_rready_i,

  // AXI4 manager, write address
  output logic [ID_W-1:0]           m_axi_awid_o,
  output logic [ADDR_W-1:0]         m_axi_awaddr_o,
  output logic [7:0]                m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awlock_o,
  output logic [3:0]                m_axi_awcache_o,
  output logic [2:0]                m_axi_awprot_o,
  output logic [3:0]                m_axi_awqos_o,
  output logic                      m_axi_awuser_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,

  // AXI4 manager, write data
  output logic [DATA_W-1:0]         m_axi_wdata_o,
  output logic [STRB_W-1:0]         m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,

  // AXI4 manager, write response
  input  logic [ID_W-1:0]           m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,

  // AXI4 manager, read address
  output logic [ID_W-1:0]           m_axi_arid_o,
  output logic [ADDR_W-1:0]         m_axi_araddr_o,
  output logic [7:0]                m_axi_arlen_o,
  output logic [2:0]                m_axi_arsize_o,
  output logic [1:0]                m_axi_arburst_o,
  output logic                      m_axi_arlock_o,
  output logic [3:0]                m_axi_arcache_o,
  output logic [2:0]                m_axi_arprot_o,
  output logic [3:0]                m_axi_arqos_o,
  output logic                      m_axi_aruser_o,
  output logic                      m_axi_arvalid_o,
  input  logic                      m_axi_arready_i,

  // AXI4 manager, read data
  input  logic [ID_W-1:0]           m_axi_rid_i,
  input  logic [DATA_W-1:0]         m_axi_rdata_i,
  input  logic [1:0]                m_axi_rresp_i,
  input  logic                      m_axi_rlast_i,
  input  logic                      m_axi_rvalid_i,
  output logic                      m_axi_rready_o,

  // Transmit slot stream, to the link's s_axis
  output logic [DATA_W-1:0]         tx_axis_tdata_o,
  output logic [AXIS_KEEP_W-1:0]    tx_axis_tkeep_o,
  output logic [AXIS_TX_USER_W-1:0] tx_axis_tuser_o,
  output logic                      tx_axis_tlast_o,
  output logic                      tx_axis_tvalid_o,
  input  logic                      tx_axis_tready_i,

  // Receive slot stream, from the link's m_axis
  input  logic [DATA_W-1:0]         rx_axis_tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    rx_axis_tkeep_i,
  input  logic [AXIS_RX_USER_W-1:0] rx_axis_tuser_i,
  input  logic                      rx_axis_tlast_i,
  input  logic                      rx_axis_tvalid_i,
  output logic                      rx_axis_tready_o,

  input  logic                      link_up_i,

  // APB4
  input  logic [APB_ADDR_W-1:0]     paddr_i,
  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [APB_DATA_W-1:0]     pwdata_i,
  input  logic [APB_STRB_W-1:0]     pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic [APB_DATA_W-1:0]     prdata_o,
  output logic                      pready_o,
  output logic                      pslverr_o,

  output logic                      irq_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Clock gating
  // ===========================================================================
  logic [UNITS-1:0] unit_en;
  logic [UNITS-1:0] unit_busy;
  logic [UNITS-1:0] unit_wake;
  logic [UNITS-1:0] unit_clk;

  // Every unit is clocked in reset, so its reset values load even when the
  // simulator sees no reset edge
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_clk_gate
    pyl_clk_gate u_clk_gate (
      .clk_i     (clk_i),
      .en_i      (unit_en[unit] | ~rst_ni),
      .test_en_i (1'b0),
      .gclk_o    (unit_clk[unit])
    );
  end

  assign unit_en = unit_busy | unit_wake;

  // ===========================================================================
  // Nets between units
  // ===========================================================================
  tl_cfg_t     cfg;
  tl_status_t  status;
  tl_events_t  events;
  req_events_t req_events;
  tx_events_t  tx_events;
  rx_events_t  rx_events;
  cpl_events_t cpl_events;

  // Port channels at the header field widths
  axi_ax_t   s_aw;
  axi_w_t    s_w;
  axi_b_t    s_b;
  axi_ax_t   s_ar;
  axi_r_t    s_r;
  axi_ax_t   m_aw;
  axi_w_t    m_w;
  axi_b_t    m_b;
  axi_ax_t   m_ar;
  axi_r_t    m_r;

  // Requester to transmitter
  logic      req_p_valid;
  logic      req_p_ready;
  msg_beat_t req_p_beat;
  logic      req_np_valid;
  logic      req_np_ready;
  msg_beat_t req_np_beat;

  // Receiver to requester
  logic      rx_rd_cpl_valid;
  logic      rx_rd_cpl_ready;
  msg_beat_t rx_rd_cpl_beat;
  logic      rx_wr_cpl_valid;
  logic      rx_wr_cpl_ready;
  msg_beat_t rx_wr_cpl_beat;

  // Receiver to completer
  logic      rx_p_valid;
  logic      rx_p_ready;
  msg_beat_t rx_p_beat;
  logic      rx_np_valid;
  logic      rx_np_ready;
  msg_beat_t rx_np_beat;

  // Completer to transmitter and requester
  logic               cpl_valid;
  logic               cpl_ready;
  msg_beat_t          cpl_beat;
  logic [STAMP_W-1:0] p_done;
  logic               mgr_idle;
  logic [7:0]         mgr_outstanding;

  // Session and credits, from the receiver
  logic        session_up;
  logic        session_end;
  logic        init_send;
  logic        init_reply;
  credit_cap_t init_cap;
  logic        init_sent;
  logic        peer_cap_valid;
  credit_cap_t peer_cap;
  logic [CAP_HDR_W-1:0] peer_held;
  logic        peer_freed_valid;
  credit_cnt_t peer_freed;
  logic        own_freed_valid;
  credit_cnt_t own_freed;
  logic        rx_init_sent;
  logic        rx_init_received;
  logic        rx_draining;
  logic [7:0]  tags_used;

  // ===========================================================================
  // Port mapping
  // ===========================================================================
  assign s_aw = '{
    id      : ID_MAX_W'(s_axi_awid_i),
    addr    : ADDR_MAX_W'(s_axi_awaddr_i),
    len     : s_axi_awlen_i,
    size    : s_axi_awsize_i,
    burst   : s_axi_awburst_i,
    lock    : s_axi_awlock_i,
    cache   : s_axi_awcache_i,
    prot    : s_axi_awprot_i,
    qos     : s_axi_awqos_i,
    relaxed : s_axi_awuser_i
  };

  assign s_ar = '{
    id      : ID_MAX_W'(s_axi_arid_i),
    addr    : ADDR_MAX_W'(s_axi_araddr_i),
    len     : s_axi_arlen_i,
    size    : s_axi_arsize_i,
    burst   : s_axi_arburst_i,
    lock    : s_axi_arlock_i,
    cache   : s_axi_arcache_i,
    prot    : s_axi_arprot_i,
    qos     : s_axi_arqos_i,
    relaxed : s_axi_aruser_i
  };

  assign s_w = '{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i};

  assign s_axi_bid_o   = s_b.id[ID_W-1:0];
  assign s_axi_bresp_o = s_b.resp;

  assign s_axi_rid_o   = s_r.id[ID_W-1:0];
  assign s_axi_rdata_o = s_r.data;
  assign s_axi_rresp_o = s_r.resp;
  assign s_axi_rlast_o = s_r.last;

  assign m_axi_awid_o    = m_aw.id[ID_W-1:0];
  assign m_axi_awaddr_o  = m_aw.addr[ADDR_W-1:0];
  assign m_axi_awlen_o   = m_aw.len;
  assign m_axi_awsize_o  = m_aw.size;
  assign m_axi_awburst_o = m_aw.burst;
  assign m_axi_awlock_o  = m_aw.lock;
  assign m_axi_awcache_o = m_aw.cache;
  assign m_axi_awprot_o  = m_aw.prot;
  assign m_axi_awqos_o   = m_aw.qos;
  assign m_axi_awuser_o  = m_aw.relaxed;

  assign m_axi_wdata_o = m_w.data;
  assign m_axi_wstrb_o = m_w.strb;
  assign m_axi_wlast_o = m_w.last;

  assign m_b = '{id: ID_MAX_W'(m_axi_bid_i), resp: m_axi_bresp_i};

  assign m_axi_arid_o    = m_ar.id[ID_W-1:0];
  assign m_axi_araddr_o  = m_ar.addr[ADDR_W-1:0];
  assign m_axi_arlen_o   = m_ar.len;
  assign m_axi_arsize_o  = m_ar.size;
  assign m_axi_arburst_o = m_ar.burst;
  assign m_axi_arlock_o  = m_ar.lock;
  assign m_axi_arcache_o = m_ar.cache;
  assign m_axi_arprot_o  = m_ar.prot;
  assign m_axi_arqos_o   = m_ar.qos;
  assign m_axi_aruser_o  = m_ar.relaxed;

  assign m_r = '{
    id   : ID_MAX_W'(m_axi_rid_i),
    data : m_axi_rdata_i,
    resp : m_axi_rresp_i,
    last : m_axi_rlast_i
  };

  // ===========================================================================
  // Requester
  // ===========================================================================
  pyl_tl_req u_req (
    .clk_i           (unit_clk[UNIT_REQ]),
    .rst_ni          (rst_ni),
    .aw_valid_i      (s_axi_awvalid_i),
    .aw_ready_o      (s_axi_awready_o),
    .aw_i            (s_aw),
    .w_valid_i       (s_axi_wvalid_i),
    .w_ready_o       (s_axi_wready_o),
    .w_i             (s_w),
    .b_valid_o       (s_axi_bvalid_o),
    .b_ready_i       (s_axi_bready_i),
    .b_o             (s_b),
    .ar_valid_i      (s_axi_arvalid_i),
    .ar_ready_o      (s_axi_arready_o),
    .ar_i            (s_ar),
    .r_valid_o       (s_axi_rvalid_o),
    .r_ready_i       (s_axi_rready_i),
    .r_o             (s_r),
    .p_valid_o       (req_p_valid),
    .p_ready_i       (req_p_ready),
    .p_beat_o        (req_p_beat),
    .np_valid_o      (req_np_valid),
    .np_ready_i      (req_np_ready),
    .np_beat_o       (req_np_beat),
    .rd_cpl_valid_i  (rx_rd_cpl_valid),
    .rd_cpl_ready_o  (rx_rd_cpl_ready),
    .rd_cpl_beat_i   (rx_rd_cpl_beat),
    .wr_cpl_valid_i  (rx_wr_cpl_valid),
    .wr_cpl_ready_o  (rx_wr_cpl_ready),
    .wr_cpl_beat_i   (rx_wr_cpl_beat),
    .p_done_i        (p_done),
    .session_up_i    (session_up),
    .session_end_i   (session_end),
    .cpl_timeout_i   (cfg.cpl_timeout),
    .tags_used_o     (tags_used),
    .events_o        (req_events),
    .busy_o          (unit_busy[UNIT_REQ])
  );

  // ===========================================================================
  // Transmitter
  // ===========================================================================
  pyl_tl_tx u_tx (
    .clk_i              (unit_clk[UNIT_TX]),
    .rst_ni             (rst_ni),
    .p_valid_i          (req_p_valid),
    .p_ready_o          (req_p_ready),
    .p_beat_i           (req_p_beat),
    .np_valid_i         (req_np_valid),
    .np_ready_o         (req_np_ready),
    .np_beat_i          (req_np_beat),
    .cpl_valid_i        (cpl_valid),
    .cpl_ready_o        (cpl_ready),
    .cpl_beat_i         (cpl_beat),
    .session_up_i       (session_up),
    .session_end_i      (session_end),
    .init_send_i        (init_send),
    .init_reply_i       (init_reply),
    .init_cap_i         (init_cap),
    .init_sent_o        (init_sent),
    .peer_cap_valid_i   (peer_cap_valid),
    .peer_cap_i         (peer_cap),
    .peer_held_i        (peer_held),
    .peer_freed_valid_i (peer_freed_valid),
    .peer_freed_i       (peer_freed),
    .own_freed_valid_i  (own_freed_valid),
    .own_freed_i        (own_freed),
    .tx_axis_tdata_o    (tx_axis_tdata_o),
    .tx_axis_tkeep_o    (tx_axis_tkeep_o),
    .tx_axis_tuser_o    (tx_axis_tuser_o),
    .tx_axis_tlast_o    (tx_axis_tlast_o),
    .tx_axis_tvalid_o   (tx_axis_tvalid_o),
    .tx_axis_tready_i   (tx_axis_tready_i),
    .events_o           (tx_events),
    .busy_o             (unit_busy[UNIT_TX])
  );

  // ===========================================================================
  // Receiver
  // ===========================================================================
  pyl_tl_rx u_rx (
    .clk_i              (unit_clk[UNIT_RX]),
    .rst_ni             (rst_ni),
    .rx_axis_tdata_i    (rx_axis_tdata_i),
    .rx_axis_tkeep_i    (rx_axis_tkeep_i),
    .rx_axis_tuser_i    (rx_axis_tuser_i),
    .rx_axis_tlast_i    (rx_axis_tlast_i),
    .rx_axis_tvalid_i   (rx_axis_tvalid_i),
    .rx_axis_tready_o   (rx_axis_tready_o),
    .link_up_i          (link_up_i),
    .enable_i           (cfg.enable),
    .rd_cpl_valid_o     (rx_rd_cpl_valid),
    .rd_cpl_ready_i     (rx_rd_cpl_ready),
    .rd_cpl_beat_o      (rx_rd_cpl_beat),
    .wr_cpl_valid_o     (rx_wr_cpl_valid),
    .wr_cpl_ready_i     (rx_wr_cpl_ready),
    .wr_cpl_beat_o      (rx_wr_cpl_beat),
    .p_valid_o          (rx_p_valid),
    .p_ready_i          (rx_p_ready),
    .p_beat_o           (rx_p_beat),
    .np_valid_o         (rx_np_valid),
    .np_ready_i         (rx_np_ready),
    .np_beat_o          (rx_np_beat),
    .mgr_idle_i         (mgr_idle),
    .session_up_o       (session_up),
    .session_end_o      (session_end),
    .init_send_o        (init_send),
    .init_reply_o       (init_reply),
    .init_cap_o         (init_cap),
    .init_sent_i        (init_sent),
    .peer_cap_valid_o   (peer_cap_valid),
    .peer_cap_o         (peer_cap),
    .peer_held_o        (peer_held),
    .peer_freed_valid_o (peer_freed_valid),
    .peer_freed_o       (peer_freed),
    .own_freed_valid_o  (own_freed_valid),
    .own_freed_o        (own_freed),
    .init_sent_flag_o   (rx_init_sent),
    .init_received_o    (rx_init_received),
    .draining_o         (rx_draining),
    .events_o           (rx_events),
    .busy_o             (unit_busy[UNIT_RX])
  );

  // ===========================================================================
  // Completer
  // ===========================================================================
  pyl_tl_cpl u_cpl (
    .clk_i           (unit_clk[UNIT_CPL]),
    .rst_ni          (rst_ni),
    .aw_valid_o      (m_axi_awvalid_o),
    .aw_ready_i      (m_axi_awready_i),
    .aw_o            (m_aw),
    .w_valid_o       (m_axi_wvalid_o),
    .w_ready_i       (m_axi_wready_i),
    .w_o             (m_w),
    .b_valid_i       (m_axi_bvalid_i),
    .b_ready_o       (m_axi_bready_o),
    .b_i             (m_b),
    .ar_valid_o      (m_axi_arvalid_o),
    .ar_ready_i      (m_axi_arready_i),
    .ar_o            (m_ar),
    .r_valid_i       (m_axi_rvalid_i),
    .r_ready_o       (m_axi_rready_o),
    .r_i             (m_r),
    .p_valid_i       (rx_p_valid),
    .p_ready_o       (rx_p_ready),
    .p_beat_i        (rx_p_beat),
    .np_valid_i      (rx_np_valid),
    .np_ready_o      (rx_np_ready),
    .np_beat_i       (rx_np_beat),
    .cpl_valid_o     (cpl_valid),
    .cpl_ready_i     (cpl_ready),
    .cpl_beat_o      (cpl_beat),
    .p_done_o        (p_done),
    .session_end_i   (session_end),
    .idle_o          (mgr_idle),
    .outstanding_o   (mgr_outstanding),
    .events_o        (cpl_events),
    .busy_o          (unit_busy[UNIT_CPL])
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign status = '{
    link_up         : link_up_i,
    session_up      : session_up,
    init_sent       : rx_init_sent,
    init_received   : rx_init_received,
    draining        : rx_draining,
    tags_used       : tags_used,
    mgr_outstanding : mgr_outstanding
  };

  assign events = '{
    p_sent        : tx_events.p_sent,
    np_sent       : tx_events.np_sent,
    cpl_sent      : tx_events.cpl_sent,
    p_received    : rx_events.p_received,
    np_received   : rx_events.np_received,
    cpl_received  : rx_events.cpl_received,
    txn_done      : req_events.txn_done,
    slverr        : req_events.slverr,
    decerr        : req_events.decerr,
    timeout       : req_events.timeout,
    unexpected    : req_events.unexpected,
    no_session    : rx_events.no_session,
    aborted       : rx_events.aborted,
    malformed     : rx_events.malformed,
    p_failed      : cpl_events.p_failed,
    p_lost        : tx_events.p_lost,
    p_lost_count  : tx_events.p_lost_count,
    overdraw      : rx_events.overdraw,
    session_start : rx_events.session_start,
    session_end   : rx_events.session_end
  };

  pyl_tl_regs u_regs (
    .clk_i       (unit_clk[UNIT_REGS]),
    .rst_ni      (rst_ni),
    .paddr_i     (paddr_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .status_i    (status),
    .events_i    (events),
    .cfg_o       (cfg),
    .irq_o       (irq_o),
    .busy_o      (unit_busy[UNIT_REGS])
  );

  // ===========================================================================
  // Wake terms
  // ===========================================================================
  // A unit is clocked one cycle ahead of the work that reaches it. Every term
  // is a port valid, a registered output of another unit, or a change of the
  // receiver's session inputs, which it cannot see while its clock is stopped.
  logic link_up_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
      enable_q  <= 1'b0;
    end else begin
      link_up_q <= link_up_i;
      enable_q  <= cfg.enable;
    end
  end

  assign unit_wake[UNIT_REQ] = s_axi_awvalid_i | s_axi_wvalid_i | s_axi_arvalid_i
                             | rx_rd_cpl_valid | rx_wr_cpl_valid | session_end;

  assign unit_wake[UNIT_TX] = req_p_valid | req_np_valid | cpl_valid | init_send
                            | peer_cap_valid | peer_freed_valid | own_freed_valid
                            | session_end;

  assign unit_wake[UNIT_RX] = rx_axis_tvalid_i | init_sent
                            | (link_up_i ^ link_up_q) | (cfg.enable ^ enable_q);

  assign unit_wake[UNIT_CPL] = rx_p_valid | rx_np_valid | m_axi_bvalid_i | m_axi_rvalid_i
                             | session_end;

  assign unit_wake[UNIT_REGS] = psel_i | (|events);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_cfg_known, !$isunknown(cfg))
  `PYL_ASSERT_KNOWN(a_busy_known, unit_busy)

endmodule
