// =============================================================================
// pyl_tl_tx.sv : Transaction layer transmitter
// =============================================================================

module pyl_tl_tx
  import pyl_tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Message queues
    input  logic      p_valid_i,
    output logic      p_ready_o,
    input  msg_beat_t p_beat_i,
    input  logic      np_valid_i,
    output logic      np_ready_o,
    input  msg_beat_t np_beat_i,
    input  logic      cpl_valid_i,
    output logic      cpl_ready_o,
    input  msg_beat_t cpl_beat_i,

    // Session and credits
    input  logic        session_up_i,
    input  logic        session_end_i,
    input  logic        init_send_i,
    input  logic        init_reply_i,
    input  credit_cap_t init_cap_i,
    output logic        init_sent_o,
    input  logic        peer_cap_valid_i,
    input  credit_cap_t peer_cap_i,
    input  logic        peer_freed_valid_i,
    input  credit_cnt_t peer_freed_i,
    input  logic        own_freed_valid_i,
    input  credit_cnt_t own_freed_i,

    // P header credits that the peer's init withheld
    input logic [CAP_HDR_W-1:0] peer_held_i,

    // Slot stream
    output logic [        DATA_W-1:0] tx_axis_tdata_o,
    output logic [   AXIS_KEEP_W-1:0] tx_axis_tkeep_o,
    output logic [AXIS_TX_USER_W-1:0] tx_axis_tuser_o,
    output logic                      tx_axis_tlast_o,
    output logic                      tx_axis_tvalid_o,
    input  logic                      tx_axis_tready_i,

    output tx_events_t events_o,
    output logic       busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned CLASSES = 3;
  localparam int unsigned LEN_W = $clog2(MSG_MAX + 1);
  localparam int unsigned ADV_W = $clog2(BEAT_SLOTS + 1);

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic        [CLASSES-1:0]                 queue_valid;
  logic        [CLASSES-1:0]                 queue_ready;
  msg_beat_t   [CLASSES-1:0]                 queue_beat;
  slot_t       [CLASSES-1:0][BEAT_SLOTS-1:0] window;
  logic        [CLASSES-1:0]                 head_valid;
  logic        [CLASSES-1:0][     LEN_W-1:0] head_len;
  logic        [CLASSES-1:0]                 hold;
  logic                                      load;
  logic        [CLASSES-1:0][     ADV_W-1:0] taken;
  logic        [CLASSES-1:0][     ADV_W-1:0] placed;
  logic        [CLASSES-1:0]                 start;
  logic                                      release_p;
  logic        [CLASSES-1:0]                 pushed;
  logic        [CLASSES-1:0]                 dropped;
  logic        [CLASSES-1:0]                 pending;
  logic        [CLASSES-1:0]                 queue_busy;
  logic        [STAMP_W-1:0]                 stamp;
  logic        [STAMP_W-1:0]                 p_stamp;
  logic        [STAMP_W-1:0]                 released;

  credit_cap_t                               avail;
  logic                                      consume_p;
  logic                                      consume_np;
  logic        [  LEN_W-1:0]                 consume_data;
  logic                                      ctrl_valid;
  logic                                      ctrl_init;
  slot_t                                     ctrl_slot;
  logic                                      ctrl_taken;
  logic                                      init_accepted;
  logic                                      credit_busy;
  logic                                      format_busy;

  assign queue_valid[CLASS_P]   = p_valid_i;
  assign queue_valid[CLASS_NP]  = np_valid_i;
  assign queue_valid[CLASS_CPL] = cpl_valid_i;
  assign queue_beat[CLASS_P]    = p_beat_i;
  assign queue_beat[CLASS_NP]   = np_beat_i;
  assign queue_beat[CLASS_CPL]  = cpl_beat_i;
  assign p_ready_o              = queue_ready[CLASS_P];
  assign np_ready_o             = queue_ready[CLASS_NP];
  assign cpl_ready_o            = queue_ready[CLASS_CPL];

  // ===========================================================================
  // Queues
  // ===========================================================================
  // P keeps its entries at a session end but drops the rest of a transaction
  // that has started. NP drops everything, CPL every whole message, and both
  // also drop the message offered to them at the end, however late it is
  // taken. CPL keeps what it takes after that, because the peer's requests are
  // served from its init on, before the session is up.
  localparam bit [CLASSES-1:0] DROP_ALL = 3'b110;
  localparam bit [CLASSES-1:0] DROP_DATA = 3'b011;
  localparam logic [CLASSES-1:0][3:0] DATA_TYPE = {MSG_CPL_RD, MSG_NP_DATA, MSG_P_DATA};
  localparam int unsigned HDR_DEPTH[CLASSES] = '{TX_P_HDR, TX_NP_HDR, TX_CPL_HDR};
  localparam int unsigned DATA_DEPTH[CLASSES] = '{TX_P_DATA, TX_NP_DATA, TX_CPL_DATA};
  localparam bit [CLASSES-1:0] ORDERED = 3'b110;

  assign release_p = start[CLASS_P] || dropped[CLASS_P];

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_queue
    pyl_tl_tx_queue #(
        .HDR_DEPTH (HDR_DEPTH[cls]),
        .DATA_DEPTH(DATA_DEPTH[cls]),
        .DROP_ALL  (DROP_ALL[cls]),
        .DROP_DATA (DROP_DATA[cls]),
        .DATA_TYPE (DATA_TYPE[cls]),
        .ORDERED   (ORDERED[cls])
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (queue_valid[cls]),
        .ready_o      (queue_ready[cls]),
        .beat_i       (queue_beat[cls]),
        .stamp_i      (cls == CLASS_P ? p_stamp : stamp),
        .pushed_o     (pushed[cls]),
        .released_i   (released),
        .release_i    (release_p),
        .session_end_i(session_end_i),
        .window_o     (window[cls]),
        .head_valid_o (head_valid[cls]),
        .head_len_o   (head_len[cls]),
        .hold_i       (hold[cls]),
        .load_i       (load),
        .taken_i      (taken[cls]),
        .placed_i     (placed[cls]),
        .start_i      (start[cls]),
        .dropped_o    (dropped[cls]),
        .pending_o    (pending[cls]),
        .busy_o       (queue_busy[cls])
    );
  end

  // ===========================================================================
  // Credits and control messages
  // ===========================================================================
  pyl_tl_tx_credit u_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .session_up_i      (session_up_i),
      .session_end_i     (session_end_i),
      .init_send_i       (init_send_i),
      .init_reply_i      (init_reply_i),
      .init_cap_i        (init_cap_i),
      .init_sent_o       (init_sent_o),
      .peer_cap_valid_i  (peer_cap_valid_i),
      .peer_cap_i        (peer_cap_i),
      .peer_held_i       (peer_held_i),
      .peer_freed_valid_i(peer_freed_valid_i),
      .peer_freed_i      (peer_freed_i),
      .own_freed_valid_i (own_freed_valid_i),
      .own_freed_i       (own_freed_i),
      .consume_p_i       (consume_p),
      .consume_np_i      (consume_np),
      .consume_data_i    (consume_data),
      .avail_o           (avail),
      .ctrl_valid_o      (ctrl_valid),
      .ctrl_init_o       (ctrl_init),
      .ctrl_slot_o       (ctrl_slot),
      .ctrl_taken_i      (ctrl_taken),
      .init_accepted_i   (init_accepted),
      .p_lost_o          (events_o.p_lost),
      .p_lost_count_o    (events_o.p_lost_count),
      .queued_i          (|pending),
      .busy_o            (credit_busy)
  );

  // ===========================================================================
  // Arbiter and formatter
  // ===========================================================================
  pyl_tl_tx_format u_format (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .window_i        (window),
      .head_valid_i    (head_valid),
      .head_len_i      (head_len),
      .hold_o          (hold),
      .load_o          (load),
      .taken_o         (taken),
      .placed_o        (placed),
      .start_o         (start),
      .p_pushed_i      (pushed[CLASS_P]),
      .p_dropped_i     (dropped[CLASS_P]),
      .stamp_o         (stamp),
      .p_stamp_o       (p_stamp),
      .released_o      (released),
      .session_up_i    (session_up_i),
      .session_end_i   (session_end_i),
      .avail_i         (avail),
      .consume_p_o     (consume_p),
      .consume_np_o    (consume_np),
      .consume_data_o  (consume_data),
      .ctrl_valid_i    (ctrl_valid),
      .ctrl_init_i     (ctrl_init),
      .ctrl_slot_i     (ctrl_slot),
      .ctrl_taken_o    (ctrl_taken),
      .init_accepted_o (init_accepted),
      .tx_axis_tdata_o (tx_axis_tdata_o),
      .tx_axis_tkeep_o (tx_axis_tkeep_o),
      .tx_axis_tuser_o (tx_axis_tuser_o),
      .tx_axis_tlast_o (tx_axis_tlast_o),
      .tx_axis_tvalid_o(tx_axis_tvalid_o),
      .tx_axis_tready_i(tx_axis_tready_i),
      .p_sent_o        (events_o.p_sent),
      .np_sent_o       (events_o.np_sent),
      .cpl_sent_o      (events_o.cpl_sent),
      .busy_o          (format_busy)
  );

  // ===========================================================================
  // Busy
  // ===========================================================================
  // Registered from next-state terms, and set in reset so that the first
  // edge after reset raises the queue readies.
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= format_busy || credit_busy || (|queue_busy);
    end
  end

  assign busy_o = busy_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_no_send_out_of_session, |start |-> session_up_i)
  `PYL_COVER(c_np_dropped, dropped[CLASS_NP])
  `PYL_COVER(c_cpl_dropped, dropped[CLASS_CPL])
  `PYL_COVER(c_three_pushes, &pushed)
  `PYL_ASSERT_KNOWN(a_known_ready, {p_ready_o, np_ready_o, cpl_ready_o, busy_o})

endmodule
