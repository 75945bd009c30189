// =============================================================================
// pyl_tl_req.sv : Transaction layer requester, AXI4 subordinate
// =============================================================================

module pyl_tl_req
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 subordinate
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  axi_ax_t aw_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    input  axi_w_t  w_i,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output axi_b_t  b_o,
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  axi_ax_t ar_i,
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output axi_r_t  r_o,

    // Messages to the transmitter
    output logic      p_valid_o,
    input  logic      p_ready_i,
    output msg_beat_t p_beat_o,
    output logic      np_valid_o,
    input  logic      np_ready_i,
    output msg_beat_t np_beat_o,

    // Read and write completions from the receiver
    input  logic      rd_cpl_valid_i,
    output logic      rd_cpl_ready_o,
    input  msg_beat_t rd_cpl_beat_i,
    input  logic      wr_cpl_valid_i,
    output logic      wr_cpl_ready_o,
    input  msg_beat_t wr_cpl_beat_i,

    input logic [  STAMP_W-1:0] p_done_i,
    input logic                 session_up_i,
    input logic                 session_end_i,
    input logic [TIMEOUT_W-1:0] cpl_timeout_i,

    output logic        [7:0] tags_used_o,
    output req_events_t       events_o,
    output logic              busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                           wr_np_offer;
  wr_msg_t                        wr_np_offer_msg;
  logic                           wr_np_grant;
  logic                           wr_np_valid;
  logic                           wr_np_ready;
  wr_np_t                         wr_np;
  logic                           pb_valid;
  logic                           pb_ready;
  b_entry_t                       pb;
  logic                           wr_local_valid;
  logic                           wr_local_ready;
  local_t                         wr_local;
  logic                           np_local_valid;
  logic                           np_local_ready;
  local_t                         np_local;
  logic                           npb_done;
  logic       [     ID_MAX_W-1:0] npb_id;

  logic                           rd_txn_valid;
  logic                           rd_txn_ready;
  rd_txn_t                        rd_txn;
  logic       [  TXN_SLOTS_W-1:0] rd_txn_slots;
  logic                           rd_local_valid;
  logic                           rd_local_ready;
  local_t                         rd_local;

  logic                           tag_avail;
  tag_t                           tag_next;
  logic                           room_ok;
  logic       [  TXN_SLOTS_W-1:0] room_slots;
  logic                           alloc_valid;
  logic                           alloc_read;
  tag_info_t                      alloc_info;
  logic                           append_valid;
  tag_t                           append_tag;
  logic                           np_idle;

  tag_t                           rd_lk_tag;
  logic       [              1:0] rd_lk_state;
  logic                           rd_lk_rx_done;
  tag_info_t                      rd_lk_info;
  logic       [              4:0] rd_lk_received;
  cbuf_addr_t                     rd_lk_base;
  logic                           rd_ik_active;
  tag_t                           rd_ik_tag;
  logic                           rd_up_valid;
  tag_t                           rd_up_tag;
  logic       [              3:0] rd_up_beat;
  logic       [              4:0] rd_up_nbeats;
  logic                           rd_up_last;
  logic       [      STAMP_W-1:0] rd_up_stamp;
  logic       [2*CHUNK_SLOTS-1:0] rd_up_resp;
  logic                           rd_late_last;
  tag_t                           rd_late_tag;

  tag_t                           wr_lk_tag;
  logic       [              1:0] wr_lk_state;
  logic                           wr_lk_rx_done;
  tag_info_t                      wr_lk_info;
  logic                           wr_ik_active;
  tag_t                           wr_ik_tag;
  logic                           wr_up_valid;
  tag_t                           wr_up_tag;
  logic       [      STAMP_W-1:0] wr_up_stamp;
  logic       [              1:0] wr_up_resp;
  logic                           wr_late_last;
  tag_t                           wr_late_tag;

  tag_t                           rs_tag;
  tag_info_t                      rs_info;
  logic       [             31:0] rs_resp;
  cbuf_addr_t                     rs_base;
  res_t                           rs_res;
  logic                           rs_done;
  tag_t                           rs_done_tag;
  logic                           res_done;
  res_t                           res_done_idx;

  tag_t                           bs_tag;
  tag_info_t                      bs_info;
  logic       [              4:0] bs_received;
  logic                           bs_answered;
  logic       [      STAMP_W-1:0] bs_stamp;
  logic       [              1:0] bs_resp;
  logic                           bs_done;
  tag_t                           bs_done_tag;

  logic                           rd_arr_valid;
  logic                           rd_arr_ready;
  rd_arrive_t                     rd_arr;
  cbuf_addr_t                     rd_arr_base;
  logic                           rd_arr_empty;
  logic                           rd_new_valid;
  rd_arrive_t                     rd_new;
  logic                           rd_new_take;
  logic                           wr_arr_valid;
  logic                           wr_arr_ready;
  arrive_t                        wr_arr;
  logic                           wr_arr_empty;
  logic                           wr_new_valid;
  arrive_t                        wr_new;
  logic                           wr_new_take;
  logic       [       DATA_W-1:0] lead;

  logic       [   CBUF_BANKS-1:0] cbuf_wr_en;
  logic       [   CBUF_ROW_W-1:0] cbuf_wr_row     [CBUF_BANKS];
  slot_t                          cbuf_wr_data    [CBUF_BANKS];
  logic       [   CBUF_BANKS-1:0] cbuf_rd_en;
  logic       [   CBUF_ROW_W-1:0] cbuf_rd_row     [CBUF_BANKS];
  slot_t                          cbuf_rd_data    [CBUF_BANKS];

  logic                           timeout;
  logic                           rd_unexpected;
  logic                           wr_unexpected;
  logic                           r_txn_done;
  logic                           r_slverr;
  logic                           r_decerr;
  logic                           b_txn_done;
  logic                           b_slverr;
  logic                           b_decerr;
  logic                           wr_busy;
  logic                           rd_busy;
  logic                           np_busy;
  logic                           tags_busy;
  logic                           rd_cpl_busy;
  logic                           wr_cpl_busy;
  logic                           r_busy;
  logic                           b_busy;

  // ===========================================================================
  // Write intake and chunker
  // ===========================================================================
  pyl_tl_req_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_valid_i    (aw_valid_i),
      .aw_ready_o    (aw_ready_o),
      .aw_i          (aw_i),
      .w_valid_i     (w_valid_i),
      .w_ready_o     (w_ready_o),
      .w_i           (w_i),
      .session_up_i  (session_up_i),
      .p_valid_o     (p_valid_o),
      .p_ready_i     (p_ready_i),
      .p_beat_o      (p_beat_o),
      .np_offer_o    (wr_np_offer),
      .np_offer_msg_o(wr_np_offer_msg),
      .np_grant_i    (wr_np_grant),
      .np_valid_o    (wr_np_valid),
      .np_ready_i    (wr_np_ready),
      .np_o          (wr_np),
      .pb_valid_o    (pb_valid),
      .pb_ready_i    (pb_ready),
      .pb_o          (pb),
      .local_valid_o (wr_local_valid),
      .local_ready_i (wr_local_ready),
      .local_o       (wr_local),
      .npb_done_i    (npb_done),
      .npb_id_i      (npb_id),
      .busy_o        (wr_busy)
  );

  // ===========================================================================
  // Read intake
  // ===========================================================================
  pyl_tl_req_rd u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ar_valid_i   (ar_valid_i),
      .ar_ready_o   (ar_ready_o),
      .ar_i         (ar_i),
      .session_up_i (session_up_i),
      .session_end_i(session_end_i),
      .txn_valid_o  (rd_txn_valid),
      .txn_ready_i  (rd_txn_ready),
      .txn_o        (rd_txn),
      .txn_slots_o  (rd_txn_slots),
      .local_valid_o(rd_local_valid),
      .local_ready_i(rd_local_ready),
      .local_o      (rd_local),
      .busy_o       (rd_busy)
  );

  // ===========================================================================
  // NP port
  // ===========================================================================
  pyl_tl_req_np u_np (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .session_up_i  (session_up_i),
      .session_end_i (session_end_i),
      .rd_valid_i    (rd_txn_valid),
      .rd_ready_o    (rd_txn_ready),
      .rd_i          (rd_txn),
      .rd_slots_i    (rd_txn_slots),
      .wr_offer_i    (wr_np_offer),
      .wr_offer_msg_i(wr_np_offer_msg),
      .wr_grant_o    (wr_np_grant),
      .wr_valid_i    (wr_np_valid),
      .wr_ready_o    (wr_np_ready),
      .wr_i          (wr_np),
      .np_valid_o    (np_valid_o),
      .np_ready_i    (np_ready_i),
      .np_beat_o     (np_beat_o),
      .tag_avail_i   (tag_avail),
      .tag_next_i    (tag_next),
      .room_ok_i     (room_ok),
      .room_slots_o  (room_slots),
      .alloc_valid_o (alloc_valid),
      .alloc_read_o  (alloc_read),
      .alloc_info_o  (alloc_info),
      .append_valid_o(append_valid),
      .append_tag_o  (append_tag),
      .local_valid_o (np_local_valid),
      .local_ready_i (np_local_ready),
      .local_o       (np_local),
      .idle_o        (np_idle),
      .busy_o        (np_busy)
  );

  // Local write answers come from whole bursts taken while down, or from the
  // last transaction of a burst cut by a session end
  assign wr_local_ready = np_local_valid ? 1'b0 : np_local_ready;

  // ===========================================================================
  // Tags, room and timer
  // ===========================================================================
  pyl_tl_req_tags u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .session_up_i    (session_up_i),
      .session_end_i   (session_end_i),
      .cpl_timeout_i   (cpl_timeout_i),
      .tag_avail_o     (tag_avail),
      .tag_next_o      (tag_next),
      .room_slots_i    (room_slots),
      .room_ok_o       (room_ok),
      .alloc_valid_i   (alloc_valid),
      .alloc_read_i    (alloc_read),
      .alloc_info_i    (alloc_info),
      .append_valid_i  (append_valid),
      .append_tag_i    (append_tag),
      .np_idle_i       (np_idle),
      .rd_lk_tag_i     (rd_lk_tag),
      .rd_lk_state_o   (rd_lk_state),
      .rd_lk_rx_done_o (rd_lk_rx_done),
      .rd_lk_info_o    (rd_lk_info),
      .rd_lk_received_o(rd_lk_received),
      .rd_lk_base_o    (rd_lk_base),
      .rd_ik_active_i  (rd_ik_active),
      .rd_ik_tag_i     (rd_ik_tag),
      .rd_up_valid_i   (rd_up_valid),
      .rd_up_tag_i     (rd_up_tag),
      .rd_up_beat_i    (rd_up_beat),
      .rd_up_nbeats_i  (rd_up_nbeats),
      .rd_up_last_i    (rd_up_last),
      .rd_up_stamp_i   (rd_up_stamp),
      .rd_up_resp_i    (rd_up_resp),
      .rd_late_last_i  (rd_late_last),
      .rd_late_tag_i   (rd_late_tag),
      .wr_lk_tag_i     (wr_lk_tag),
      .wr_lk_state_o   (wr_lk_state),
      .wr_lk_rx_done_o (wr_lk_rx_done),
      .wr_lk_info_o    (wr_lk_info),
      .wr_ik_active_i  (wr_ik_active),
      .wr_ik_tag_i     (wr_ik_tag),
      .wr_up_valid_i   (wr_up_valid),
      .wr_up_tag_i     (wr_up_tag),
      .wr_up_stamp_i   (wr_up_stamp),
      .wr_up_resp_i    (wr_up_resp),
      .wr_late_last_i  (wr_late_last),
      .wr_late_tag_i   (wr_late_tag),
      .rs_tag_i        (rs_tag),
      .rs_info_o       (rs_info),
      .rs_resp_o       (rs_resp),
      .rs_base_o       (rs_base),
      .rs_res_o        (rs_res),
      .rs_done_i       (rs_done),
      .rs_done_tag_i   (rs_done_tag),
      .res_done_i      (res_done),
      .res_done_idx_i  (res_done_idx),
      .bs_tag_i        (bs_tag),
      .bs_info_o       (bs_info),
      .bs_received_o   (bs_received),
      .bs_answered_o   (bs_answered),
      .bs_stamp_o      (bs_stamp),
      .bs_resp_o       (bs_resp),
      .bs_done_i       (bs_done),
      .bs_done_tag_i   (bs_done_tag),
      .rd_arr_valid_o  (rd_arr_valid),
      .rd_arr_ready_i  (rd_arr_ready),
      .rd_arr_o        (rd_arr),
      .rd_arr_base_o   (rd_arr_base),
      .rd_arr_empty_o  (rd_arr_empty),
      .rd_new_valid_o  (rd_new_valid),
      .rd_new_o        (rd_new),
      .rd_new_take_i   (rd_new_take),
      .wr_arr_valid_o  (wr_arr_valid),
      .wr_arr_ready_i  (wr_arr_ready),
      .wr_arr_o        (wr_arr),
      .wr_arr_empty_o  (wr_arr_empty),
      .wr_new_valid_o  (wr_new_valid),
      .wr_new_o        (wr_new),
      .wr_new_take_i   (wr_new_take),
      .local_wr_valid_i(np_local_valid || wr_local_valid),
      .local_wr_ready_o(np_local_ready),
      .local_wr_i      (np_local_valid ? np_local : wr_local),
      .local_rd_valid_i(rd_local_valid),
      .local_rd_ready_o(rd_local_ready),
      .local_rd_i      (rd_local),
      .timeout_o       (timeout),
      .tags_used_o     (tags_used_o),
      .busy_o          (tags_busy)
  );

  // ===========================================================================
  // Read completion intake and buffer
  // ===========================================================================
  pyl_tl_req_cpl u_rd_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .session_up_i (session_up_i),
      .cpl_valid_i  (rd_cpl_valid_i),
      .cpl_ready_o  (rd_cpl_ready_o),
      .cpl_beat_i   (rd_cpl_beat_i),
      .lk_tag_o     (rd_lk_tag),
      .lk_state_i   (rd_lk_state),
      .lk_rx_done_i (rd_lk_rx_done),
      .lk_info_i    (rd_lk_info),
      .lk_received_i(rd_lk_received),
      .lk_base_i    (rd_lk_base),
      .ik_active_o  (rd_ik_active),
      .ik_tag_o     (rd_ik_tag),
      .up_valid_o   (rd_up_valid),
      .up_tag_o     (rd_up_tag),
      .up_beat_o    (rd_up_beat),
      .up_nbeats_o  (rd_up_nbeats),
      .up_last_o    (rd_up_last),
      .up_stamp_o   (rd_up_stamp),
      .up_resp_o    (rd_up_resp),
      .late_last_o  (rd_late_last),
      .late_tag_o   (rd_late_tag),
      .lead_o       (lead),
      .wr_en_o      (cbuf_wr_en),
      .wr_row_o     (cbuf_wr_row),
      .wr_data_o    (cbuf_wr_data),
      .unexpected_o (rd_unexpected),
      .busy_o       (rd_cpl_busy)
  );

  pyl_tl_req_cbuf u_cbuf (
      .clk_i    (clk_i),
      .wr_en_i  (cbuf_wr_en),
      .wr_row_i (cbuf_wr_row),
      .wr_data_i(cbuf_wr_data),
      .rd_en_i  (cbuf_rd_en),
      .rd_row_i (cbuf_rd_row),
      .rd_data_o(cbuf_rd_data)
  );

  // ===========================================================================
  // Write completion intake
  // ===========================================================================
  pyl_tl_req_cpl_wr u_wr_cpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .session_up_i(session_up_i),
      .cpl_valid_i (wr_cpl_valid_i),
      .cpl_ready_o (wr_cpl_ready_o),
      .cpl_beat_i  (wr_cpl_beat_i),
      .lk_tag_o    (wr_lk_tag),
      .lk_state_i  (wr_lk_state),
      .lk_rx_done_i(wr_lk_rx_done),
      .lk_info_i   (wr_lk_info),
      .ik_active_o (wr_ik_active),
      .ik_tag_o    (wr_ik_tag),
      .up_valid_o  (wr_up_valid),
      .up_tag_o    (wr_up_tag),
      .up_stamp_o  (wr_up_stamp),
      .up_resp_o   (wr_up_resp),
      .late_last_o (wr_late_last),
      .late_tag_o  (wr_late_tag),
      .unexpected_o(wr_unexpected),
      .busy_o      (wr_cpl_busy)
  );

  // ===========================================================================
  // R return
  // ===========================================================================
  pyl_tl_req_resp u_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arr_valid_i   (rd_arr_valid),
      .arr_ready_o   (rd_arr_ready),
      .arr_i         (rd_arr),
      .arr_empty_i   (rd_arr_empty),
      .new_valid_i   (rd_new_valid),
      .new_i         (rd_new),
      .new_take_o    (rd_new_take),
      .up_lead_resp_i(rd_up_resp[1:0]),
      .lead_i        (lead),
      .rs_tag_o      (rs_tag),
      .rs_info_i     (rs_info),
      .rs_resp_i     (rs_resp),
      .rs_base_i     (rs_base),
      .arr_base_i    (rd_arr_base),
      .rs_res_i      (rs_res),
      .rs_done_o     (rs_done),
      .rs_done_tag_o (rs_done_tag),
      .res_done_o    (res_done),
      .res_done_idx_o(res_done_idx),
      .rd_en_o       (cbuf_rd_en),
      .rd_row_o      (cbuf_rd_row),
      .rd_data_i     (cbuf_rd_data),
      .p_done_i      (p_done_i),
      .r_valid_o     (r_valid_o),
      .r_ready_i     (r_ready_i),
      .r_o           (r_o),
      .txn_done_o    (r_txn_done),
      .slverr_o      (r_slverr),
      .decerr_o      (r_decerr),
      .busy_o        (r_busy)
  );

  // ===========================================================================
  // B return
  // ===========================================================================
  pyl_tl_req_resp_b u_resp_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arr_valid_i  (wr_arr_valid),
      .arr_ready_o  (wr_arr_ready),
      .arr_i        (wr_arr),
      .arr_empty_i  (wr_arr_empty),
      .new_valid_i  (wr_new_valid),
      .new_i        (wr_new),
      .new_take_o   (wr_new_take),
      .up_stamp_i   (wr_up_stamp),
      .up_resp_i    (wr_up_resp),
      .rs_tag_o     (bs_tag),
      .rs_info_i    (bs_info),
      .rs_received_i(bs_received),
      .rs_answered_i(bs_answered),
      .rs_stamp_i   (bs_stamp),
      .rs_resp_i    (bs_resp),
      .rs_done_o    (bs_done),
      .rs_done_tag_o(bs_done_tag),
      .p_done_i     (p_done_i),
      .b_valid_o    (b_valid_o),
      .b_ready_i    (b_ready_i),
      .b_o          (b_o),
      .pb_valid_i   (pb_valid),
      .pb_ready_o   (pb_ready),
      .pb_i         (pb),
      .npb_done_o   (npb_done),
      .npb_id_o     (npb_id),
      .txn_done_o   (b_txn_done),
      .slverr_o     (b_slverr),
      .decerr_o     (b_decerr),
      .busy_o       (b_busy)
  );

  // ===========================================================================
  // Events and busy
  // ===========================================================================
  // Counters count cycles, so events of the two channels in one cycle count once
  assign events_o = '{
          txn_done: r_txn_done || b_txn_done,
          slverr: r_slverr || b_slverr,
          decerr: r_decerr || b_decerr,
          timeout: timeout,
          unexpected: rd_unexpected || wr_unexpected
      };

  assign busy_o = wr_busy || rd_busy || np_busy || tags_busy || rd_cpl_busy || wr_cpl_busy
                  || r_busy || b_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_p, p_valid_o, p_ready_i, p_beat_o)
  `PYL_ASSERT_HANDSHAKE(a_np, np_valid_o, np_ready_i, np_beat_o)
  `PYL_ASSERT_HANDSHAKE(a_b, b_valid_o, b_ready_i, b_o)
  `PYL_ASSERT_HANDSHAKE(a_r, r_valid_o, r_ready_i, r_o)
  `PYL_ASSERT(a_p_sop_header,
              (p_valid_o && p_beat_o.sop) |-> p_beat_o.hdr[7:4] inside {MSG_P_WR, MSG_P_DATA})
  `PYL_ASSERT(
      a_np_sop_header,
      (np_valid_o && np_beat_o.sop) |-> np_beat_o.hdr[7:4] inside {MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD})
  `PYL_ASSERT(a_local_in_order, (np_local_valid && wr_local_valid) |-> !wr_local_ready)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {aw_ready_o, w_ready_o, ar_ready_o, b_valid_o, r_valid_o,
                                   p_valid_o, np_valid_o, rd_cpl_ready_o, wr_cpl_ready_o, busy_o})
  `PYL_ASSERT_KNOWN(a_known_events, events_o)

endmodule
