// =============================================================================
// pyl_tl_cpl_emit.sv : Completer completion queues and output
// =============================================================================

module pyl_tl_cpl_emit
  import pyl_tl_pkg::*;
#(
    parameter int unsigned RD_DEPTH = 2,
    parameter int unsigned WR_DEPTH = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      session_end_i,
    input  logic                      wr_valid_i,
    input  slot_t                     wr_hdr_i,
    output logic                      wr_room_o,
    input  logic                      rd_valid_i,
    input  slot_t     [CHUNK_SLOTS:0] rd_chunk_i,
    output logic                      rd_room_o,
    output logic                      cpl_valid_o,
    input  logic                      cpl_ready_i,
    output msg_beat_t                 cpl_beat_o,
    output logic                      empty_o
);

  `include "pyl_assert.svh"

  localparam int unsigned RD_PTR_W = $clog2(RD_DEPTH);
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);

  typedef slot_t [CHUNK_SLOTS:0] chunk_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  chunk_t rd_mem_q[RD_DEPTH];
  slot_t  wr_mem_q[WR_DEPTH];
  logic [RD_PTR_W-1:0] rd_wptr_d, rd_wptr_q;
  logic [RD_PTR_W-1:0] rd_rptr_d, rd_rptr_q;
  logic [RD_PTR_W:0] rd_count_d, rd_count_q;
  logic [WR_PTR_W-1:0] wr_wptr_d, wr_wptr_q;
  logic [WR_PTR_W-1:0] wr_rptr_d, wr_rptr_q;
  logic [WR_PTR_W:0] wr_count_d, wr_count_q;

  // Second beat of a read completion is next
  logic part_d, part_q;
  logic prefer_wr_d, prefer_wr_q;
  logic out_valid_d, out_valid_q;
  msg_beat_t out_d, out_q;

  // ===========================================================================
  // Queue heads, falling through when empty
  // ===========================================================================
  logic   rd_head_valid;
  chunk_t rd_head;
  logic   wr_head_valid;
  slot_t  wr_head;

  assign rd_head_valid = rd_count_q != '0 || rd_valid_i;
  assign rd_head       = (rd_count_q != '0) ? rd_mem_q[rd_rptr_q] : rd_chunk_i;
  assign wr_head_valid = wr_count_q != '0 || wr_valid_i;
  assign wr_head       = (wr_count_q != '0) ? wr_mem_q[wr_rptr_q] : wr_hdr_i;

  // Beat of the head read completion: the header beside data slots 0 to 3,
  // then data slots 4 to 7
  hdr_common_t rd_hdr;
  msg_beat_t rd_beat;
  logic rd_beat_last;

  assign rd_hdr = hdr_common_t'(rd_head[0][$bits(hdr_common_t)-1:0]);

  always_comb begin
    rd_beat = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      rd_beat.slots[s] = part_q ? rd_head[1+BEAT_SLOTS+s] : rd_head[1+s];
    end
    if (!part_q) begin
      rd_beat.hdr = rd_head[0];
    end
    rd_beat_last = part_q || rd_hdr.len <= 4'(BEAT_SLOTS);
    rd_beat.count = part_q ? SLOT_CNT_W'(rd_hdr.len - 4'(BEAT_SLOTS))
                  : rd_beat_last ? SLOT_CNT_W'(rd_hdr.len) : SLOT_CNT_W'(BEAT_SLOTS);
    rd_beat.sop = !part_q;
    rd_beat.eop = rd_beat_last;
  end

  // ===========================================================================
  // Output choice
  // ===========================================================================
  // No new message starts in the cycle of a session end. A message already
  // started runs to its end, because its first beat may be on the port.
  logic out_free;
  logic send_rd;
  logic send_wr;
  logic rd_pop;
  logic wr_pop;

  assign out_free = !out_valid_q || cpl_ready_i;

  always_comb begin
    send_rd = 1'b0;
    send_wr = 1'b0;
    if (out_free) begin
      if (part_q) begin
        send_rd = 1'b1;
      end else if (!session_end_i) begin
        if (rd_head_valid && (!wr_head_valid || !prefer_wr_q)) begin
          send_rd = 1'b1;
        end else if (wr_head_valid) begin
          send_wr = 1'b1;
        end
      end
    end
  end

  assign rd_pop = send_rd && rd_beat_last;
  assign wr_pop = send_wr;

  // ===========================================================================
  // Next state
  // ===========================================================================
  logic rd_push;
  logic wr_push;

  assign rd_push = rd_valid_i;
  assign wr_push = wr_valid_i;

  always_comb begin
    rd_wptr_d   = rd_wptr_q + RD_PTR_W'(rd_push);
    rd_rptr_d   = rd_rptr_q + RD_PTR_W'(rd_pop);
    rd_count_d  = rd_count_q + (RD_PTR_W + 1)'(rd_push) - (RD_PTR_W + 1)'(rd_pop);
    wr_wptr_d   = wr_wptr_q + WR_PTR_W'(wr_push);
    wr_rptr_d   = wr_rptr_q + WR_PTR_W'(wr_pop);
    wr_count_d  = wr_count_q + (WR_PTR_W + 1)'(wr_push) - (WR_PTR_W + 1)'(wr_pop);

    part_d      = part_q;
    prefer_wr_d = prefer_wr_q;
    out_valid_d = out_valid_q && !cpl_ready_i;
    out_d       = out_q;

    if (send_rd) begin
      out_valid_d = 1'b1;
      out_d       = rd_beat;
      part_d      = !rd_beat_last;
      prefer_wr_d = rd_beat_last ? 1'b1 : prefer_wr_q;
    end else if (send_wr) begin
      out_valid_d = 1'b1;
      out_d       = '0;
      out_d.hdr   = wr_head;
      out_d.sop   = 1'b1;
      out_d.eop   = 1'b1;
      prefer_wr_d = 1'b0;
    end

    // Queued completions of an ended session are dropped
    if (session_end_i) begin
      wr_count_d = '0;
      wr_wptr_d  = wr_rptr_d;
      rd_count_d = (RD_PTR_W + 1)'(part_d);
      rd_wptr_d  = rd_rptr_d + RD_PTR_W'(part_d);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wptr_q   <= '0;
      rd_rptr_q   <= '0;
      rd_count_q  <= '0;
      wr_wptr_q   <= '0;
      wr_rptr_q   <= '0;
      wr_count_q  <= '0;
      part_q      <= 1'b0;
      prefer_wr_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      rd_wptr_q   <= rd_wptr_d;
      rd_rptr_q   <= rd_rptr_d;
      rd_count_q  <= rd_count_d;
      wr_wptr_q   <= wr_wptr_d;
      wr_rptr_q   <= wr_rptr_d;
      wr_count_q  <= wr_count_d;
      part_q      <= part_d;
      prefer_wr_q <= prefer_wr_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Entries and output beat, qualified by the counts and out_valid_q
  always_ff @(posedge clk_i) begin
    out_q <= out_d;
    if (rd_push) begin
      rd_mem_q[rd_wptr_q] <= rd_chunk_i;
    end
    if (wr_push) begin
      wr_mem_q[wr_wptr_q] <= wr_hdr_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rd_room_o   = rd_count_q != (RD_PTR_W + 1)'(RD_DEPTH);
  assign wr_room_o   = wr_count_q != (WR_PTR_W + 1)'(WR_DEPTH);
  assign cpl_valid_o = out_valid_q;
  assign cpl_beat_o  = out_q;
  assign empty_o     = !out_valid_q && rd_count_q == '0 && wr_count_q == '0 && !part_q;

  logic unused_fields;
  assign unused_fields = ^{rd_hdr.qos, rd_hdr.relaxed, rd_hdr.strb, rd_hdr.last, rd_hdr.nbeats,
                           rd_hdr.beat, rd_hdr.id, rd_hdr.tag, rd_hdr.mtype};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_beat_o)
  `PYL_ASSERT(a_rd_room, rd_push |-> rd_room_o)
  `PYL_ASSERT(a_wr_room, wr_push |-> wr_room_o)
  `PYL_ASSERT(a_mid_has_head, part_q |-> rd_count_q != '0)
  `PYL_ASSERT(a_rd_length, rd_head_valid |-> rd_hdr.len >= 4'd1 && rd_hdr.len <= 4'(CHUNK_SLOTS))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {cpl_valid_o, rd_room_o, wr_room_o, empty_o})
  `PYL_COVER(c_both_waiting, rd_head_valid && wr_head_valid && !part_q)

endmodule
