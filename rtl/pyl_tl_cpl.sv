// =============================================================================
// pyl_tl_cpl.sv : Transaction layer completer, the AXI4 manager
// =============================================================================

module pyl_tl_cpl
  import pyl_tl_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    output logic                      aw_valid_o,
    input  logic                      aw_ready_i,
    output axi_ax_t                   aw_o,
    output logic                      w_valid_o,
    input  logic                      w_ready_i,
    output axi_w_t                    w_o,
    input  logic                      b_valid_i,
    output logic                      b_ready_o,
    input  axi_b_t                    b_i,
    output logic                      ar_valid_o,
    input  logic                      ar_ready_i,
    output axi_ax_t                   ar_o,
    input  logic                      r_valid_i,
    output logic                      r_ready_o,
    input  axi_r_t                    r_i,
    input  logic                      p_valid_i,
    output logic                      p_ready_o,
    input  msg_beat_t                 p_beat_i,
    input  logic                      np_valid_i,
    output logic                      np_ready_o,
    input  msg_beat_t                 np_beat_i,
    output logic                      cpl_valid_o,
    input  logic                      cpl_ready_i,
    output msg_beat_t                 cpl_beat_o,
    output logic        [STAMP_W-1:0] p_done_o,
    input  logic                      session_end_i,
    output logic                      idle_o,
    output logic        [        7:0] outstanding_o,
    output cpl_events_t               events_o,
    output logic                      busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned READS = 64;
  localparam int unsigned WRITES = 64;
  localparam int unsigned READ_W = $clog2(READS) + 1;
  localparam int unsigned WRITE_W = $clog2(WRITES) + 1;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic p_next_valid;
  logic p_pop;
  msg_beat_t p_next;
  logic np_next_valid;
  logic np_pop;
  msg_beat_t np_next;
  logic np_next_go;
  logic b_head_valid;
  logic b_pop;
  axi_b_t b_head;
  logic r_held;

  logic wr_np_pop;
  logic rd_np_pop;
  logic wr_active;
  logic push;
  logic push_posted;
  logic [TAG_FIELD_W-1:0] push_tag;
  logic [ID_MAX_W-1:0] push_id;
  logic push_relaxed;
  logic push_stale;
  logic fifo_room;

  logic cplwr_valid;
  slot_t cplwr_hdr;
  logic cplwr_room;
  logic chunk_valid;
  slot_t [CHUNK_SLOTS:0] chunk;
  logic chunk_room;
  logic emit_empty;

  logic [WRITE_W-1:0] write_count;
  logic [READ_W-1:0] read_count;
  logic asm_open;
  logic p_failed;

  logic [1:0] held_starts_d, held_starts_q;
  logic [1:0] stale_left_d, stale_left_q;
  logic idle_d, idle_q;
  logic [7:0] outstanding_d, outstanding_q;

  // ===========================================================================
  // Input registers
  // ===========================================================================
  // A request beat offered while its skid is empty is the head in the same
  // cycle, and enters the skid only when it is not taken, so a request can
  // issue in the cycle it arrives. The readies stay registered.
  logic p_head_valid;
  msg_beat_t p_head;
  logic p_bypass;
  logic p_skid_push;

  assign p_bypass     = !p_head_valid && p_valid_i && p_ready_o;
  assign p_next_valid = p_head_valid || p_bypass;
  assign p_next       = p_head_valid ? p_head : p_beat_i;
  assign p_skid_push  = p_valid_i && !(p_bypass && p_pop);

  pyl_skid #(
      .data_t(msg_beat_t)
  ) u_p_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(p_skid_push),
      .ready_o(p_ready_o),
      .data_i (p_beat_i),
      .valid_o(p_head_valid),
      .ready_i(p_pop),
      .data_o (p_head)
  );

  // The posted-write wait of an NP beat is checked as the beat enters, so a
  // waiting head is compared from registers. The check is conservative,
  // because p_done only advances.
  typedef logic [$bits(msg_beat_t):0] np_entry_t;

  logic [STAMP_W-1:0] entry_gap;
  np_entry_t np_entry_in;
  np_entry_t np_head_entry;
  logic np_head_valid;
  logic np_bypass;
  logic np_skid_push;

  assign entry_gap             = p_done_o - np_beat_i.stamp;
  assign np_entry_in           = {!entry_gap[STAMP_W-1], np_beat_i};

  assign np_bypass             = !np_head_valid && np_valid_i && np_ready_o;
  assign np_next_valid         = np_head_valid || np_bypass;
  assign {np_next_go, np_next} = np_head_valid ? np_head_entry : np_entry_in;
  assign np_skid_push          = np_valid_i && !(np_bypass && np_pop);

  pyl_skid #(
      .data_t(np_entry_t)
  ) u_np_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(np_skid_push),
      .ready_o(np_ready_o),
      .data_i (np_entry_in),
      .valid_o(np_head_valid),
      .ready_i(np_pop),
      .data_o (np_head_entry)
  );

  pyl_skid #(
      .data_t(axi_b_t)
  ) u_b_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(b_valid_i),
      .ready_o(b_ready_o),
      .data_i (b_i),
      .valid_o(b_head_valid),
      .ready_i(b_pop),
      .data_o (b_head)
  );

  // ===========================================================================
  // Posted-write wait of the NP head
  // ===========================================================================
  // A head that waits is checked again each cycle from registers, and the
  // result applies one cycle later while the same head stays.
  hdr_common_t np_hdr;
  logic [STAMP_W-1:0] stamp_gap;
  logic go_late_d, go_late_q;
  logic same_head_d, same_head_q;
  logic np_go;
  logic stale;

  assign np_hdr      = hdr_common_t'(np_next.hdr[$bits(hdr_common_t)-1:0]);
  assign stamp_gap   = p_done_o - np_next.stamp;
  assign go_late_d   = !stamp_gap[STAMP_W-1];
  assign same_head_d = np_next_valid && !np_pop;
  assign np_go       = np_hdr.relaxed || np_next_go || (same_head_q && go_late_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_late_q   <= 1'b0;
      same_head_q <= 1'b0;
    end else begin
      go_late_q   <= go_late_d;
      same_head_q <= same_head_d;
    end
  end

  assign np_pop = wr_np_pop || rd_np_pop;

  // ===========================================================================
  // Stale marking after a session end
  // ===========================================================================
  // The NP starts in the input skid at a session end, and the one offered in
  // that cycle, belong to the ended session. They are counted then and marked
  // stale as they issue, so what follows them is issued fresh. The receiver
  // can load one more start of the ended session into its output register in
  // the session-end cycle, so a new start offered in the next cycle is counted
  // too. A start taken straight from the input is marked as it issues.
  hdr_common_t np_in_hdr;
  logic np_start_in;
  logic np_start_pop;
  logic late_start;
  logic end_q;
  logic end_offer_q;

  assign np_in_hdr = hdr_common_t'(np_beat_i.hdr[$bits(hdr_common_t)-1:0]);
  assign np_start_in = np_valid_i && np_beat_i.sop
                       && (np_in_hdr.mtype == MSG_NP_WR || np_in_hdr.mtype == MSG_NP_RD);
  assign np_start_pop = np_pop && np_next.sop
                        && (np_hdr.mtype == MSG_NP_WR || np_hdr.mtype == MSG_NP_RD);
  assign late_start = end_q && np_start_in && !end_offer_q;

  always_comb begin
    held_starts_d = held_starts_q + 2'(np_start_in && np_ready_o && np_skid_push)
                  - 2'(np_start_pop && np_head_valid);
    stale_left_d = stale_left_q - 2'(np_start_pop && stale_left_q != '0)
                 + 2'(late_start && !(np_bypass && np_pop));
    if (session_end_i) begin
      stale_left_d = held_starts_d + 2'(np_start_in && !np_ready_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_starts_q <= '0;
      stale_left_q  <= '0;
      end_q         <= 1'b0;
      end_offer_q   <= 1'b0;
    end else begin
      held_starts_q <= held_starts_d;
      stale_left_q  <= stale_left_d;
      end_q         <= session_end_i;
      end_offer_q   <= session_end_i && np_start_in && !np_ready_o;
    end
  end

  assign stale = session_end_i || stale_left_q != '0 || late_start;

  // ===========================================================================
  // Write issue
  // ===========================================================================
  pyl_tl_cpl_wr u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .p_valid_i     (p_next_valid),
      .p_beat_i      (p_next),
      .p_pop_o       (p_pop),
      .np_valid_i    (np_next_valid),
      .np_beat_i     (np_next),
      .np_go_i       (np_go),
      .np_pop_o      (wr_np_pop),
      .stale_i       (stale),
      .fifo_room_i   (fifo_room),
      .push_o        (push),
      .push_posted_o (push_posted),
      .push_tag_o    (push_tag),
      .push_id_o     (push_id),
      .push_relaxed_o(push_relaxed),
      .push_stale_o  (push_stale),
      .aw_valid_o    (aw_valid_o),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw_o),
      .w_valid_o     (w_valid_o),
      .w_ready_i     (w_ready_i),
      .w_o           (w_o),
      .active_o      (wr_active)
  );

  // ===========================================================================
  // Write responses
  // ===========================================================================
  pyl_tl_cpl_bresp #(
      .WRITES(WRITES)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_posted_i (push_posted),
      .push_tag_i    (push_tag),
      .push_id_i     (push_id),
      .push_relaxed_i(push_relaxed),
      .push_stale_i  (push_stale),
      .room_o        (fifo_room),
      .session_end_i (session_end_i),
      .b_valid_i     (b_head_valid),
      .b_i           (b_head),
      .b_pop_o       (b_pop),
      .cpl_valid_o   (cplwr_valid),
      .cpl_hdr_o     (cplwr_hdr),
      .cpl_room_i    (cplwr_room),
      .p_done_o      (p_done_o),
      .p_failed_o    (p_failed),
      .count_o       (write_count)
  );

  // ===========================================================================
  // Read issue and read data
  // ===========================================================================
  pyl_tl_cpl_rd #(
      .READS(READS)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .np_valid_i   (np_next_valid),
      .np_beat_i    (np_next),
      .np_go_i      (np_go),
      .np_pop_o     (rd_np_pop),
      .stale_i      (stale),
      .session_end_i(session_end_i),
      .ar_valid_o   (ar_valid_o),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar_o),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready_o),
      .r_i          (r_i),
      .r_held_o     (r_held),
      .chunk_valid_o(chunk_valid),
      .chunk_o      (chunk),
      .chunk_room_i (chunk_room),
      .count_o      (read_count),
      .open_o       (asm_open)
  );

  // ===========================================================================
  // Completion output
  // ===========================================================================
  pyl_tl_cpl_emit u_emit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .session_end_i(session_end_i),
      .wr_valid_i   (cplwr_valid),
      .wr_hdr_i     (cplwr_hdr),
      .wr_room_o    (cplwr_room),
      .rd_valid_i   (chunk_valid),
      .rd_chunk_i   (chunk),
      .rd_room_o    (chunk_room),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_ready_i  (cpl_ready_i),
      .cpl_beat_o   (cpl_beat_o),
      .empty_o      (emit_empty)
  );

  // ===========================================================================
  // Idle and outstanding count
  // ===========================================================================
  logic state_empty;
  logic [8:0] total;

  assign state_empty = write_count == '0 && read_count == '0 && !wr_active && !aw_valid_o
                       && !w_valid_o && !ar_valid_o && !asm_open && emit_empty
                       && !p_head_valid && !np_head_valid && !b_head_valid && !r_held;

  // Idle is taken only from a cycle with no offer, so no transfer can make the
  // registered flag wrong in the next cycle.
  assign idle_d = state_empty && !p_valid_i && !np_valid_i && !b_valid_i && !r_valid_i;

  assign total = 9'(write_count) + 9'(read_count);
  assign outstanding_d = total[8] ? 8'd255 : total[7:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q        <= 1'b1;
      outstanding_q <= '0;
    end else begin
      idle_q        <= idle_d;
      outstanding_q <= outstanding_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // Busy covers held valids, skid readies still to rise after reset, a
  // pending event pulse, and the flags and counts still to settle.
  assign busy_o = !p_ready_o || !np_ready_o || !b_ready_o || !r_ready_o
                  || p_head_valid || np_head_valid || b_head_valid || r_held
                  || wr_active || aw_valid_o || w_valid_o || ar_valid_o || !emit_empty
                  || p_failed || same_head_q || (state_empty && !idle_q) || stale_left_q != '0 || end_q
                  || outstanding_q != outstanding_d;

  assign idle_o = idle_q;
  assign outstanding_o = outstanding_q;
  assign events_o = '{p_failed: p_failed};

  logic unused_fields;
  assign unused_fields = ^{np_hdr.qos, np_hdr.strb, np_hdr.last, np_hdr.nbeats, np_hdr.beat,
                           np_hdr.id, np_hdr.tag, np_hdr.len, np_in_hdr.qos, np_in_hdr.relaxed,
                           np_in_hdr.strb, np_in_hdr.last, np_in_hdr.nbeats, np_in_hdr.beat,
                           np_in_hdr.id, np_in_hdr.tag, np_in_hdr.len};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_p, p_valid_i, p_ready_o, p_beat_i)
  `PYL_ASSERT_HANDSHAKE(a_np, np_valid_i, np_ready_o, np_beat_i)
  `PYL_ASSERT_HANDSHAKE(a_b, b_valid_i, b_ready_o, b_i)
  `PYL_ASSERT(a_one_np_taker, !(wr_np_pop && rd_np_pop))
  `PYL_ASSERT(a_idle_means_empty, idle_o |-> (write_count == '0 && read_count == '0 && !wr_active))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {aw_valid_o, w_valid_o, b_ready_o, ar_valid_o, r_ready_o,
                                   p_ready_o, np_ready_o, cpl_valid_o, idle_o, busy_o})
  `PYL_ASSERT(a_held_starts, held_starts_q <= 2'd2)
  `PYL_ASSERT(a_stale_left_held, stale_left_q <= held_starts_q + 2'(np_start_in))
  `PYL_COVER(c_late_start, late_start)
  `PYL_COVER(c_stale_issue, push && push_stale)
  `PYL_COVER(c_fresh_behind_stale, np_start_pop && stale_left_q == 2'd1)
  `PYL_COVER(c_np_waits, np_next_valid && np_next.sop && !np_go)

endmodule
