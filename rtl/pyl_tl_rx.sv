// =============================================================================
// pyl_tl_rx.sv : Transaction layer receiver
// =============================================================================

module pyl_tl_rx
  import pyl_tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot stream from the link
    input  logic [        DATA_W-1:0] rx_axis_tdata_i,
    input  logic [   AXIS_KEEP_W-1:0] rx_axis_tkeep_i,
    input  logic [AXIS_RX_USER_W-1:0] rx_axis_tuser_i,
    input  logic                      rx_axis_tlast_i,
    input  logic                      rx_axis_tvalid_i,
    output logic                      rx_axis_tready_o,

    input logic link_up_i,
    input logic enable_i,

    // Read and write completions to the requester
    output logic      rd_cpl_valid_o,
    input  logic      rd_cpl_ready_i,
    output msg_beat_t rd_cpl_beat_o,
    output logic      wr_cpl_valid_o,
    input  logic      wr_cpl_ready_i,
    output msg_beat_t wr_cpl_beat_o,

    // Requests to the completer
    output logic      p_valid_o,
    input  logic      p_ready_i,
    output msg_beat_t p_beat_o,
    output logic      np_valid_o,
    input  logic      np_ready_i,
    output msg_beat_t np_beat_o,
    input  logic      mgr_idle_i,

    // Session
    output logic        session_up_o,
    output logic        session_end_o,
    output logic        init_send_o,
    output logic        init_reply_o,
    output credit_cap_t init_cap_o,
    input  logic        init_sent_i,

    // Credits
    output logic        peer_cap_valid_o,
    output credit_cap_t peer_cap_o,
    output logic        peer_freed_valid_o,
    output credit_cnt_t peer_freed_o,
    output logic        own_freed_valid_o,
    output credit_cnt_t own_freed_o,

    // P header credits that the peer's init withheld
    output logic [CAP_HDR_W-1:0] peer_held_o,

    // Status and events
    output logic       init_sent_flag_o,
    output logic       init_received_o,
    output logic       draining_o,
    output rx_events_t events_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned LEN_W = 5;

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic        [SLOT_CNT_W-1:0]      p_wr_count;
  logic        [SLOT_CNT_W-1:0]      p_tail_count;
  logic        [BEAT_SLOTS-1:0][1:0] p_wr_source;
  logic                              p_tail_end;
  logic                              p_tail_drop;
  logic                              p_txn_drop;
  logic                              p_head_push;
  logic                              p_head_end;
  logic                              p_head_txn_end;
  logic                              p_head_room;
  logic        [  CREDIT_W-1:0]      p_freed_hdr;
  logic        [  CREDIT_W-1:0]      p_freed_data;
  logic        [ CAP_HDR_W-1:0]      p_free_hdr;
  logic        [CAP_DATA_W-1:0]      p_free_data;
  logic                              p_empty;
  logic                              p_busy;
  logic                              p_drop_hdr;
  logic        [     LEN_W-1:0]      p_drop_data;

  logic        [SLOT_CNT_W-1:0]      np_wr_count;
  logic        [SLOT_CNT_W-1:0]      np_tail_count;
  logic        [BEAT_SLOTS-1:0][1:0] np_wr_source;
  logic                              np_tail_end;
  logic                              np_tail_drop;
  logic                              np_txn_drop;
  logic                              np_head_push;
  logic                              np_head_end;
  logic                              np_head_txn_end;
  logic                              np_head_room;
  logic        [  CREDIT_W-1:0]      np_freed_hdr;
  logic        [  CREDIT_W-1:0]      np_freed_data;
  logic        [ CAP_HDR_W-1:0]      np_free_hdr;
  logic        [CAP_DATA_W-1:0]      np_free_data;
  logic                              np_empty;
  logic                              np_busy;
  logic                              np_drop_hdr;
  logic        [     LEN_W-1:0]      np_drop_data;

  slot_t       [BEAT_SLOTS-1:0]      rx_slots;
  slot_t                             head_hdr;
  logic        [           3:0]      head_len_m1;
  logic        [SLOT_CNT_W-1:0]      head_count;
  logic        [   STAMP_W-1:0]      head_stamp;
  logic                              init_valid;
  init_hdr_t                         init_hdr;
  logic                              credit_valid;
  credit_hdr_t                       credit_hdr;
  logic                              session_up;
  logic                              receive_up;
  logic                              session_end;
  logic                              session_start;
  logic                              parser_busy;
  logic                              session_busy;

  // ===========================================================================
  // Parser
  // ===========================================================================
  pyl_tl_rx_parser u_parser (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rx_axis_tdata_i  (rx_axis_tdata_i),
      .rx_axis_tkeep_i  (rx_axis_tkeep_i),
      .rx_axis_tuser_i  (rx_axis_tuser_i),
      .rx_axis_tlast_i  (rx_axis_tlast_i),
      .rx_axis_tvalid_i (rx_axis_tvalid_i),
      .rx_axis_tready_o (rx_axis_tready_o),
      .session_up_i     (receive_up),
      .session_end_i    (session_end),
      .p_wr_count_o     (p_wr_count),
      .p_tail_count_o   (p_tail_count),
      .p_wr_source_o    (p_wr_source),
      .p_tail_end_o     (p_tail_end),
      .p_tail_drop_o    (p_tail_drop),
      .p_txn_drop_o     (p_txn_drop),
      .p_head_push_o    (p_head_push),
      .p_head_end_o     (p_head_end),
      .p_head_txn_end_o (p_head_txn_end),
      .p_head_room_i    (p_head_room),
      .np_wr_count_o    (np_wr_count),
      .np_tail_count_o  (np_tail_count),
      .np_wr_source_o   (np_wr_source),
      .np_tail_end_o    (np_tail_end),
      .np_tail_drop_o   (np_tail_drop),
      .np_txn_drop_o    (np_txn_drop),
      .np_head_push_o   (np_head_push),
      .np_head_end_o    (np_head_end),
      .np_head_txn_end_o(np_head_txn_end),
      .np_head_room_i   (np_head_room),
      .p_drop_hdr_o     (p_drop_hdr),
      .p_drop_data_o    (p_drop_data),
      .np_drop_hdr_o    (np_drop_hdr),
      .np_drop_data_o   (np_drop_data),
      .rx_slots_o       (rx_slots),
      .head_hdr_o       (head_hdr),
      .head_len_m1_o    (head_len_m1),
      .head_count_o     (head_count),
      .head_stamp_o     (head_stamp),
      .rd_cpl_valid_o   (rd_cpl_valid_o),
      .rd_cpl_ready_i   (rd_cpl_ready_i),
      .rd_cpl_beat_o    (rd_cpl_beat_o),
      .wr_cpl_valid_o   (wr_cpl_valid_o),
      .wr_cpl_ready_i   (wr_cpl_ready_i),
      .wr_cpl_beat_o    (wr_cpl_beat_o),
      .init_valid_o     (init_valid),
      .init_hdr_o       (init_hdr),
      .credit_valid_o   (credit_valid),
      .credit_hdr_o     (credit_hdr),
      .p_received_o     (events_o.p_received),
      .np_received_o    (events_o.np_received),
      .cpl_received_o   (events_o.cpl_received),
      .no_session_o     (events_o.no_session),
      .aborted_o        (events_o.aborted),
      .malformed_o      (events_o.malformed),
      .overdraw_o       (events_o.overdraw),
      .busy_o           (parser_busy)
  );

  // ===========================================================================
  // Receive queues
  // ===========================================================================
  pyl_tl_rx_queue #(
      .HDR_CAP  (RX_P_HDR),
      .DATA_CAP (RX_P_DATA),
      .FLUSH_END(1'b0)
  ) u_p_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_count_i    (p_wr_count),
      .tail_count_i  (p_tail_count),
      .wr_source_i   (p_wr_source),
      .rx_slots_i    (rx_slots),
      .tail_end_i    (p_tail_end),
      .tail_drop_i   (p_tail_drop),
      .txn_drop_i    (p_txn_drop),
      .head_push_i   (p_head_push),
      .head_hdr_i    (head_hdr),
      .head_end_i    (p_head_end),
      .head_len_m1_i (head_len_m1),
      .head_count_i  (head_count),
      .head_txn_end_i(p_head_txn_end),
      .head_stamp_i  (head_stamp),
      .head_room_o   (p_head_room),
      .session_end_i (session_end),
      .drop_hdr_i    (p_drop_hdr),
      .drop_data_i   (p_drop_data),
      .valid_o       (p_valid_o),
      .ready_i       (p_ready_i),
      .beat_o        (p_beat_o),
      .freed_hdr_o   (p_freed_hdr),
      .freed_data_o  (p_freed_data),
      .free_hdr_o    (p_free_hdr),
      .free_data_o   (p_free_data),
      .empty_o       (p_empty),
      .busy_o        (p_busy)
  );

  // Non-posted requests of an ended session are flushed
  pyl_tl_rx_queue #(
      .HDR_CAP  (RX_NP_HDR),
      .DATA_CAP (RX_NP_DATA),
      .FLUSH_END(1'b1)
  ) u_np_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_count_i    (np_wr_count),
      .tail_count_i  (np_tail_count),
      .wr_source_i   (np_wr_source),
      .rx_slots_i    (rx_slots),
      .tail_end_i    (np_tail_end),
      .tail_drop_i   (np_tail_drop),
      .txn_drop_i    (np_txn_drop),
      .head_push_i   (np_head_push),
      .head_hdr_i    (head_hdr),
      .head_end_i    (np_head_end),
      .head_len_m1_i (head_len_m1),
      .head_count_i  (head_count),
      .head_txn_end_i(np_head_txn_end),
      .head_stamp_i  (head_stamp),
      .head_room_o   (np_head_room),
      .session_end_i (session_end),
      .drop_hdr_i    (np_drop_hdr),
      .drop_data_i   (np_drop_data),
      .valid_o       (np_valid_o),
      .ready_i       (np_ready_i),
      .beat_o        (np_beat_o),
      .freed_hdr_o   (np_freed_hdr),
      .freed_data_o  (np_freed_data),
      .free_hdr_o    (np_free_hdr),
      .free_data_o   (np_free_data),
      .empty_o       (np_empty),
      .busy_o        (np_busy)
  );

  // Frees of dropped requests pass a cycle between the parser and the queues
  logic drop_busy;

  assign drop_busy = p_drop_hdr || p_drop_data != '0 || np_drop_hdr || np_drop_data != '0;

  // ===========================================================================
  // Session
  // ===========================================================================
  pyl_tl_rx_session u_session (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up_i),
      .enable_i          (enable_i),
      .init_valid_i      (init_valid),
      .init_hdr_i        (init_hdr),
      .credit_valid_i    (credit_valid),
      .credit_hdr_i      (credit_hdr),
      .queues_empty_i    (p_empty && np_empty),
      .mgr_idle_i        (mgr_idle_i),
      .p_free_hdr_i      (p_free_hdr),
      .p_free_data_i     (p_free_data),
      .np_free_hdr_i     (np_free_hdr),
      .np_free_data_i    (np_free_data),
      .p_freed_hdr_i     (p_freed_hdr),
      .p_freed_data_i    (p_freed_data),
      .np_freed_hdr_i    (np_freed_hdr),
      .np_freed_data_i   (np_freed_data),
      .session_up_o      (session_up),
      .receive_up_o      (receive_up),
      .session_end_o     (session_end),
      .session_start_o   (session_start),
      .init_send_o       (init_send_o),
      .init_reply_o      (init_reply_o),
      .init_cap_o        (init_cap_o),
      .init_sent_i       (init_sent_i),
      .peer_cap_valid_o  (peer_cap_valid_o),
      .peer_cap_o        (peer_cap_o),
      .peer_held_o       (peer_held_o),
      .peer_freed_valid_o(peer_freed_valid_o),
      .peer_freed_o      (peer_freed_o),
      .own_freed_valid_o (own_freed_valid_o),
      .own_freed_o       (own_freed_o),
      .init_sent_flag_o  (init_sent_flag_o),
      .init_received_o   (init_received_o),
      .draining_o        (draining_o),
      .busy_o            (session_busy)
  );

  assign session_up_o           = session_up;
  assign session_end_o          = session_end;
  assign events_o.session_start = session_start;
  assign events_o.session_end   = session_end;

  assign busy_o                 = parser_busy || p_busy || np_busy || session_busy || drop_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_no_request_outside_session, p_head_push || np_head_push |-> receive_up)
  `PYL_ASSERT(a_ready_low_in_reset_exit, $rose(rst_ni) |-> !rx_axis_tready_o)
  `PYL_ASSERT_KNOWN(a_known, {busy_o, events_o})

endmodule
