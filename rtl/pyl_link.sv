// =============================================================================
// pyl_link.sv : Poissy-LL link layer top level
// =============================================================================

module pyl_link
  import pyl_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Transmit AXI4-Stream
  input  logic [AXIS_DATA_W-1:0]               s_axis_tdata_i,
  input  logic [AXIS_KEEP_W-1:0]               s_axis_tkeep_i,
  input  logic [AXIS_TX_USER_W-1:0]            s_axis_tuser_i,
  input  logic                                 s_axis_tlast_i,
  input  logic                                 s_axis_tvalid_i,
  output logic                                 s_axis_tready_o,

  // Receive AXI4-Stream
  output logic [AXIS_DATA_W-1:0]               m_axis_tdata_o,
  output logic [AXIS_KEEP_W-1:0]               m_axis_tkeep_o,
  output logic [AXIS_RX_USER_W-1:0]            m_axis_tuser_o,
  output logic                                 m_axis_tlast_o,
  output logic                                 m_axis_tvalid_o,
  input  logic                                 m_axis_tready_i,

  // APB4
  input  logic [APB_ADDR_W-1:0]                paddr_i,
  input  logic                                 psel_i,
  input  logic                                 penable_i,
  input  logic                                 pwrite_i,
  input  logic [APB_DATA_W-1:0]                pwdata_i,
  input  logic [APB_STRB_W-1:0]                pstrb_i,
  input  logic [2:0]                           pprot_i,
  output logic [APB_DATA_W-1:0]                prdata_o,
  output logic                                 pready_o,
  output logic                                 pslverr_o,

  output logic                                 irq_o,
  output logic                                 link_up_o,

  // PHY transmit
  output logic [LANES-1:0][LANE_W-1:0]         phy_tx_data_o,
  output logic [LANES-1:0]                     phy_tx_valid_o,

  // PHY receive
  input  logic [LANES-1:0][LANE_W-1:0]         phy_rx_data_i,
  input  logic [LANES-1:0]                     phy_rx_valid_i,

  // PHY control
  output logic [LANES-1:0]                     phy_lane_en_o,
  input  logic [LANES-1:0]                     phy_lane_ready_i,
  output logic                                 phy_eidle_req_o,
  input  logic                                 phy_eidle_ack_i
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Clock gating
  // ===========================================================================
  unit_vec_t unit_en;
  unit_vec_t unit_busy;
  unit_vec_t unit_wake;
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

  // ===========================================================================
  // Nets between units
  // ===========================================================================
  cfg_t       cfg;
  status_t    status;
  events_t    events;

  // Manager controls
  logic       link_up;
  logic       restart;
  logic       retrain_replay;
  logic       tx_hold;
  width_e     tx_width_target;
  width_e     tx_width_cur;
  width_e     rx_width_cur;
  logic       lane_tx_idle;
  logic       init_req;
  logic [PMSG_W-1:0] init_pmsg;
  logic       pmsg_valid;
  logic [PMSG_W-1:0] pmsg;
  logic       pmsg_sent;
  logic       report_force;
  logic [1:0] hold_recent;

  // Timers kept in the manager
  logic       replay_timer_run;
  logic       replay_timer_restart;
  logic       replay_timeout;
  logic       report_pending;
  logic       ack_bound;
  logic       nak_timer_run;
  logic       nak_timer_restart;
  logic       nak_timeout;
  logic       credit_stall;
  logic       credit_update;
  logic       retrain_req;

  // Packer to retry controller
  logic       pk_flit_valid;
  logic       pk_flit_ready;
  tx_flit_t   pk_flit;
  logic [1:0] pk_hold_wait;
  logic       pk_empty;

  // Retry controller to encoder
  logic       rt_beat_valid;
  logic       rt_beat_ready;
  tx_beat_t   rt_beat;
  logic       rt_empty;

  // Encoder to transmit lanes
  logic       enc_beat_valid;
  logic       enc_beat_ready;
  tx_beat_t   enc_beat;
  logic       enc_sent_valid;
  hdr_t       enc_sent_hdr;

  // Link-control fields and received events
  lc_fields_t lc_fields;
  logic       ctrl_req;
  logic       lc_ack_valid;
  seq_t       lc_ack_seq;
  logic       lc_nak_valid;
  seq_t       lc_nak_seq;
  logic       lc_credit_valid;
  credit_t    lc_credit_count;
  logic       lc_pmsg_rx_valid;
  logic [PMSG_W-1:0] lc_pmsg_rx;
  logic       lc_last_seq_valid;
  seq_t       lc_last_seq;
  logic       lc_nak_sent;
  seq_t       lc_nak_sent_seq;
  logic       lc_idle;

  // Receive lanes to decoder
  logic       lr_beat_valid;
  tx_beat_t   lr_beat;
  logic       lr_abort;

  // Decoder verdicts
  logic       dec_flit_valid;
  logic       dec_flit_good;
  rx_flit_t   dec_flit;

  // Tracker state and unpacker hand-off
  seq_t       tk_ack_seq;
  logic       tk_nak_valid;
  seq_t       tk_nak_seq;
  credit_t    tk_credit;
  logic       tk_dup;
  logic       tk_lc_update;
  logic       tk_empty;
  logic       tk_up_valid;
  logic       tk_up_ready;
  up_flit_t   tk_up_flit;
  logic       tk_bypass_open;
  seq_t       tk_bypass_seq;
  logic       up_bypass_taken;
  logic       up_flit_done;
  logic       up_empty;

  // ===========================================================================
  // Transmit path
  // ===========================================================================
  pyl_tx_packer u_tx_packer (
    .clk_i           (unit_clk[UNIT_PACK]),
    .rst_ni          (rst_ni),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .hold_recent_i   (hold_recent),
    .flit_valid_o    (pk_flit_valid),
    .flit_ready_i    (pk_flit_ready),
    .flit_o          (pk_flit),
    .hold_wait_o     (pk_hold_wait),
    .empty_o         (pk_empty),
    .malformed_o     (events.malformed),
    .busy_o          (unit_busy[UNIT_PACK])
  );

  pyl_retry u_retry (
    .clk_i                  (unit_clk[UNIT_RETRY]),
    .rst_ni                 (rst_ni),
    .link_up_i              (link_up),
    .restart_i              (restart),
    .retrain_replay_i       (retrain_replay),
    .tx_hold_i              (tx_hold),
    .flit_valid_i           (pk_flit_valid),
    .flit_ready_o           (pk_flit_ready),
    .flit_i                 (pk_flit),
    .ctrl_req_i             (ctrl_req),
    .init_req_i             (init_req),
    .init_pmsg_i            (init_pmsg),
    .ack_valid_i            (lc_ack_valid),
    .ack_seq_i              (lc_ack_seq),
    .nak_valid_i            (lc_nak_valid),
    .nak_seq_i              (lc_nak_seq),
    .credit_valid_i         (lc_credit_valid),
    .credit_count_i         (lc_credit_count),
    .replay_timeout_i       (replay_timeout),
    .beat_valid_o           (rt_beat_valid),
    .beat_ready_i           (rt_beat_ready),
    .beat_o                 (rt_beat),
    .replay_timer_run_o     (replay_timer_run),
    .replay_timer_restart_o (replay_timer_restart),
    .credit_stall_o         (credit_stall),
    .credit_update_o        (credit_update),
    .retrain_req_o          (retrain_req),
    .empty_o                (rt_empty),
    .replay_o               (events.tx_replay),
    .ack_bad_o              (events.ack_bad),
    .busy_o                 (unit_busy[UNIT_RETRY])
  );

  pyl_link_ctrl u_link_ctrl (
    .clk_i            (unit_clk[UNIT_LCTRL]),
    .rst_ni           (rst_ni),
    .link_up_i        (link_up),
    .restart_i        (restart),
    .ack_flits_i      (cfg.ack_flits),
    .rx_valid_i       (dec_flit_valid),
    .rx_good_i        (dec_flit_good),
    .rx_hdr_i         (dec_flit.hdr),
    .trk_ack_seq_i    (tk_ack_seq),
    .trk_nak_valid_i  (tk_nak_valid),
    .trk_nak_seq_i    (tk_nak_seq),
    .trk_credit_i     (tk_credit),
    .trk_dup_i        (tk_dup),
    .pmsg_valid_i     (pmsg_valid),
    .pmsg_i           (pmsg),
    .pmsg_sent_o      (pmsg_sent),
    .report_force_i   (report_force),
    .ack_bound_i      (ack_bound),
    .report_pending_o (report_pending),
    .sent_valid_i     (enc_sent_valid),
    .sent_hdr_i       (enc_sent_hdr),
    .lc_o             (lc_fields),
    .nak_sent_o       (lc_nak_sent),
    .nak_sent_seq_o   (lc_nak_sent_seq),
    .ctrl_req_o       (ctrl_req),
    .ack_valid_o      (lc_ack_valid),
    .ack_seq_o        (lc_ack_seq),
    .nak_valid_o      (lc_nak_valid),
    .nak_seq_o        (lc_nak_seq),
    .credit_valid_o   (lc_credit_valid),
    .credit_count_o   (lc_credit_count),
    .pmsg_rx_valid_o  (lc_pmsg_rx_valid),
    .pmsg_rx_o        (lc_pmsg_rx),
    .last_seq_valid_o (lc_last_seq_valid),
    .last_seq_o       (lc_last_seq),
    .idle_o           (lc_idle),
    .busy_o           (unit_busy[UNIT_LCTRL])
  );

  pyl_tx_encoder u_tx_encoder (
    .clk_i        (unit_clk[UNIT_ENC]),
    .rst_ni       (rst_ni),
    .beat_valid_i (rt_beat_valid),
    .beat_ready_o (rt_beat_ready),
    .beat_i       (rt_beat),
    .lc_i         (lc_fields),
    .sent_valid_o (enc_sent_valid),
    .sent_hdr_o   (enc_sent_hdr),
    .beat_valid_o (enc_beat_valid),
    .beat_ready_i (enc_beat_ready),
    .beat_o       (enc_beat),
    .busy_o       (unit_busy[UNIT_ENC])
  );

  pyl_lane_tx u_lane_tx (
    .clk_i          (unit_clk[UNIT_LTX]),
    .rst_ni         (rst_ni),
    .width_i        (tx_width_target),
    .lane_en_i      (phy_lane_en_o),
    .lane_ready_i   (phy_lane_ready_i),
    .beat_valid_i   (enc_beat_valid),
    .beat_ready_o   (enc_beat_ready),
    .beat_i         (enc_beat),
    .phy_tx_data_o  (phy_tx_data_o),
    .phy_tx_valid_o (phy_tx_valid_o),
    .width_o        (tx_width_cur),
    .idle_o         (lane_tx_idle),
    .busy_o         (unit_busy[UNIT_LTX])
  );

  // ===========================================================================
  // Receive path
  // ===========================================================================
  pyl_lane_rx u_lane_rx (
    .clk_i          (unit_clk[UNIT_LRX]),
    .rst_ni         (rst_ni),
    .phy_rx_data_i  (phy_rx_data_i),
    .phy_rx_valid_i (phy_rx_valid_i),
    .beat_valid_o   (lr_beat_valid),
    .beat_o         (lr_beat),
    .abort_o        (lr_abort),
    .width_o        (rx_width_cur),
    .frame_err_o    (events.frame_err),
    .busy_o         (unit_busy[UNIT_LRX])
  );

  pyl_rx_decoder u_rx_decoder (
    .clk_i        (unit_clk[UNIT_DEC]),
    .rst_ni       (rst_ni),
    .beat_valid_i (lr_beat_valid),
    .beat_i       (lr_beat),
    .abort_i      (lr_abort),
    .flit_valid_o (dec_flit_valid),
    .flit_good_o  (dec_flit_good),
    .flit_o       (dec_flit),
    .corr_o       (events.fec_corr),
    .uncorr_o     (events.fec_uncorr),
    .crc_fail_o   (events.crc_fail),
    .busy_o       (unit_busy[UNIT_DEC])
  );

  pyl_rx_tracker u_rx_tracker (
    .clk_i               (unit_clk[UNIT_TRK]),
    .rst_ni              (rst_ni),
    .link_up_i           (link_up),
    .restart_i           (restart),
    .flit_valid_i        (dec_flit_valid),
    .flit_good_i         (dec_flit_good),
    .flit_i              (dec_flit),
    .last_seq_valid_i    (lc_last_seq_valid),
    .last_seq_i          (lc_last_seq),
    .nak_sent_i          (lc_nak_sent),
    .nak_sent_seq_i      (lc_nak_sent_seq),
    .nak_timeout_i       (nak_timeout),
    .nak_timer_run_o     (nak_timer_run),
    .nak_timer_restart_o (nak_timer_restart),
    .ack_seq_o           (tk_ack_seq),
    .nak_valid_o         (tk_nak_valid),
    .nak_seq_o           (tk_nak_seq),
    .credit_o            (tk_credit),
    .dup_o               (tk_dup),
    .lc_update_o         (tk_lc_update),
    .up_valid_o          (tk_up_valid),
    .up_ready_i          (tk_up_ready),
    .up_flit_o           (tk_up_flit),
    .bypass_open_o       (tk_bypass_open),
    .bypass_seq_o        (tk_bypass_seq),
    .bypass_taken_i      (up_bypass_taken),
    .up_done_i           (up_flit_done),
    .empty_o             (tk_empty),
    .dup_event_o         (events.dup),
    .proto_drop_o        (events.proto_drop),
    .busy_o              (unit_busy[UNIT_TRK])
  );

  pyl_rx_unpacker u_rx_unpacker (
    .clk_i            (unit_clk[UNIT_UNPK]),
    .rst_ni           (rst_ni),
    .link_up_i        (link_up),
    .restart_i        (restart),
    .flit_valid_i     (tk_up_valid),
    .flit_ready_o     (tk_up_ready),
    .flit_i           (tk_up_flit),
    .flit_done_o      (up_flit_done),
    .verdict_valid_i  (dec_flit_valid),
    .verdict_good_i   (dec_flit_good),
    .verdict_flit_i   (dec_flit),
    .bypass_open_i    (tk_bypass_open),
    .bypass_seq_i     (tk_bypass_seq),
    .bypass_taken_o   (up_bypass_taken),
    .m_axis_tdata_o   (m_axis_tdata_o),
    .m_axis_tkeep_o   (m_axis_tkeep_o),
    .m_axis_tuser_o   (m_axis_tuser_o),
    .m_axis_tlast_o   (m_axis_tlast_o),
    .m_axis_tvalid_o  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .first_mismatch_o (events.first_mismatch),
    .empty_o          (up_empty),
    .busy_o           (unit_busy[UNIT_UNPK])
  );

  // ===========================================================================
  // Power and width manager, registers
  // ===========================================================================
  pyl_pwr_mgr u_pwr_mgr (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg),
    .rx_valid_i             (dec_flit_valid),
    .rx_good_i              (dec_flit_good),
    .rx_hdr_i               (dec_flit.hdr),
    .init_req_o             (init_req),
    .init_pmsg_o            (init_pmsg),
    .sent_valid_i           (enc_sent_valid),
    .sent_hdr_i             (enc_sent_hdr),
    .pmsg_rx_valid_i        (lc_pmsg_rx_valid),
    .pmsg_rx_i              (lc_pmsg_rx),
    .pmsg_valid_o           (pmsg_valid),
    .pmsg_o                 (pmsg),
    .pmsg_sent_i            (pmsg_sent),
    .report_force_o         (report_force),
    .link_up_o              (link_up),
    .restart_o              (restart),
    .retrain_replay_o       (retrain_replay),
    .tx_hold_o              (tx_hold),
    .tx_width_o             (tx_width_target),
    .tx_width_i             (tx_width_cur),
    .rx_width_i             (rx_width_cur),
    .lane_tx_idle_i         (lane_tx_idle),
    .enc_en_i               (unit_en[UNIT_ENC]),
    .lane_tx_valid_i        (enc_beat_valid),
    .phy_lane_en_o          (phy_lane_en_o),
    .phy_lane_ready_i       (phy_lane_ready_i),
    .phy_eidle_req_o        (phy_eidle_req_o),
    .phy_eidle_ack_i        (phy_eidle_ack_i),
    .replay_timer_run_i     (replay_timer_run),
    .replay_timer_restart_i (replay_timer_restart),
    .replay_timeout_o       (replay_timeout),
    .report_pending_i       (report_pending),
    .ack_bound_o            (ack_bound),
    .nak_timer_run_i        (nak_timer_run),
    .nak_timer_restart_i    (nak_timer_restart),
    .nak_timeout_o          (nak_timeout),
    .credit_stall_i         (credit_stall),
    .credit_update_i        (credit_update),
    .retrain_req_i          (retrain_req),
    .flit_taken_i           (pk_flit_valid & pk_flit_ready),
    .hold_recent_o          (hold_recent),
    .packer_empty_i         (pk_empty),
    .replay_empty_i         (rt_empty),
    .rxbuf_empty_i          (tk_empty),
    .unpacker_empty_i       (up_empty),
    .lctrl_idle_i           (lc_idle),
    .axis_tvalid_i          (s_axis_tvalid_i),
    .rx_activity_i          (|phy_rx_valid_i),
    .status_o               (status),
    .retrain_o              (events.retrain),
    .peer_reset_o           (events.peer_reset),
    .width_change_o         (events.width_change),
    .replay_timeout_event_o (events.replay_timeout),
    .credit_req_o           (events.credit_req),
    .link_up_event_o        (events.link_up)
  );

  pyl_regs u_regs (
    .clk_i     (unit_clk[UNIT_REGS]),
    .rst_ni    (rst_ni),
    .paddr_i   (paddr_i),
    .psel_i    (psel_i),
    .penable_i (penable_i),
    .pwrite_i  (pwrite_i),
    .pwdata_i  (pwdata_i),
    .pstrb_i   (pstrb_i),
    .pprot_i   (pprot_i),
    .prdata_o  (prdata_o),
    .pready_o  (pready_o),
    .pslverr_o (pslverr_o),
    .cfg_o     (cfg),
    .status_i  (status),
    .events_i  (events),
    .irq_o     (irq_o),
    .busy_o    (unit_busy[UNIT_REGS])
  );

  // ===========================================================================
  // Link status
  // ===========================================================================
  assign link_up_o = link_up;

  // ===========================================================================
  // Flit counter events
  // ===========================================================================
  assign events.tx_payload = enc_sent_valid & (enc_sent_hdr.ftype == FLIT_PAYLOAD);
  assign events.tx_control = enc_sent_valid & (enc_sent_hdr.ftype == FLIT_CONTROL);
  assign events.tx_init    = enc_sent_valid & (enc_sent_hdr.ftype == FLIT_INIT);
  assign events.rx_payload = dec_flit_valid & dec_flit_good & (dec_flit.hdr.ftype == FLIT_PAYLOAD);
  assign events.rx_control = dec_flit_valid & dec_flit_good & (dec_flit.hdr.ftype == FLIT_CONTROL);
  assign events.rx_init    = dec_flit_valid & dec_flit_good & (dec_flit.hdr.ftype == FLIT_INIT);

  // ===========================================================================
  // Clock enables, wake sources one cycle ahead of the work they bring
  // ===========================================================================
  assign unit_en = unit_busy | unit_wake;

  assign unit_wake[UNIT_PACK]  = s_axis_tvalid_i | (|(pk_hold_wait & ~hold_recent));
  assign unit_wake[UNIT_RETRY] = pk_flit_valid | ctrl_req | init_req | lc_ack_valid | lc_nak_valid
                               | lc_credit_valid | replay_timeout | restart | retrain_replay;
  assign unit_wake[UNIT_LCTRL] = dec_flit_valid | enc_sent_valid | pmsg_valid | report_force
                               | ack_bound | restart | tk_lc_update;
  assign unit_wake[UNIT_ENC]   = rt_beat_valid;
  assign unit_wake[UNIT_LTX]   = enc_beat_valid;
  assign unit_wake[UNIT_LRX]   = |phy_rx_valid_i;
  assign unit_wake[UNIT_DEC]   = lr_beat_valid | lr_abort;
  assign unit_wake[UNIT_TRK]   = dec_flit_valid | up_flit_done | lc_last_seq_valid | lc_nak_sent
                               | nak_timeout | restart | up_bypass_taken;
  assign unit_wake[UNIT_UNPK]  = tk_up_valid | restart | (dec_flit_valid & tk_bypass_open);
  assign unit_wake[UNIT_REGS]  = psel_i | (|events);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A sender holding a valid must be clocked, or it would miss the ready and
  // offer the same transfer twice
  `PYL_ASSERT(a_packer_clocked, pk_flit_valid |-> unit_en[UNIT_PACK])
  `PYL_ASSERT(a_retry_clocked, rt_beat_valid |-> unit_en[UNIT_RETRY])
  `PYL_ASSERT(a_encoder_clocked, enc_beat_valid |-> unit_en[UNIT_ENC])
  `PYL_ASSERT(a_tracker_clocked, tk_up_valid |-> unit_en[UNIT_TRK])
  `PYL_ASSERT(a_unpacker_clocked, m_axis_tvalid_o |-> unit_en[UNIT_UNPK])

  // A pulse must be clocked in the cycle it is high, or its register would
  // hold it and the receiver would see it again
  `PYL_ASSERT(a_lctrl_pulse_clocked,
              lc_ack_valid | lc_nak_valid | lc_credit_valid | lc_pmsg_rx_valid | lc_last_seq_valid
              | lc_nak_sent |-> unit_en[UNIT_LCTRL])
  `PYL_ASSERT(a_encoder_pulse_clocked, enc_sent_valid |-> unit_en[UNIT_ENC])
  `PYL_ASSERT(a_lane_tx_clocked, |phy_tx_valid_o |-> unit_en[UNIT_LTX])
  `PYL_ASSERT(a_lane_rx_clocked, lr_beat_valid | lr_abort |-> unit_en[UNIT_LRX])
  `PYL_ASSERT(a_decoder_clocked, dec_flit_valid |-> unit_en[UNIT_DEC])
  `PYL_ASSERT(a_tracker_pulse_clocked, tk_lc_update |-> unit_en[UNIT_TRK])
  `PYL_ASSERT(a_unpacker_pulse_clocked, up_flit_done | up_bypass_taken |-> unit_en[UNIT_UNPK])
  `PYL_ASSERT(a_regs_pulse_clocked, cfg.wake | cfg.target_width_wr |-> unit_en[UNIT_REGS])

  // Nothing leaves while electrical idle is requested or acknowledged
  `PYL_ASSERT(a_quiet_in_eidle, phy_eidle_req_o || phy_eidle_ack_i |-> phy_tx_valid_o == '0)

endmodule
