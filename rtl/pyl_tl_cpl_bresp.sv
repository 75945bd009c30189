// =============================================================================
// pyl_tl_cpl_bresp.sv : Completer issued-write FIFO and B mapping
// =============================================================================

module pyl_tl_cpl_bresp
  import pyl_tl_pkg::*;
#(
    parameter  int unsigned WRITES  = 64,
    localparam int unsigned ENTRY_W = $clog2(WRITES)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     push_i,
    input  logic                     push_posted_i,
    input  logic   [TAG_FIELD_W-1:0] push_tag_i,
    input  logic   [   ID_MAX_W-1:0] push_id_i,
    input  logic                     push_relaxed_i,
    input  logic                     push_stale_i,
    output logic                     room_o,
    input  logic                     session_end_i,
    input  logic                     b_valid_i,
    input  axi_b_t                   b_i,
    output logic                     b_pop_o,
    output logic                     cpl_valid_o,
    output slot_t                    cpl_hdr_o,
    input  logic                     cpl_room_i,
    output logic   [    STAMP_W-1:0] p_done_o,
    output logic                     p_failed_o,
    output logic   [      ENTRY_W:0] count_o
);

  `include "pyl_assert.svh"

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [WRITES-1:0] entry_mask_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  entry_mask_t                   stale_q;
  logic                          posted_q [WRITES];
  logic        [TAG_FIELD_W-1:0] tag_q    [WRITES];
  logic        [   ID_MAX_W-1:0] id_q     [WRITES];
  logic                          relaxed_q[WRITES];

  entry_t wr_ptr_d, wr_ptr_q;
  entry_t rd_ptr_d, rd_ptr_q;
  logic [ENTRY_W:0] count_d, count_q;
  logic [STAMP_W-1:0] p_done_d, p_done_q;
  logic p_failed_d, p_failed_q;

  // ===========================================================================
  // B against the oldest issued write
  // ===========================================================================
  logic head_valid;
  logic head_stale;
  logic need_cpl;
  logic pop;

  assign head_valid = count_q != '0;
  assign head_stale = stale_q[rd_ptr_q] || session_end_i;
  assign need_cpl   = !posted_q[rd_ptr_q] && !head_stale;
  assign pop        = b_valid_i && head_valid && (!need_cpl || cpl_room_i);

  // Write completion header
  cpl_hdr_t hdr;

  always_comb begin
    hdr                = '0;
    hdr.common.mtype   = MSG_CPL_WR;
    hdr.common.tag     = tag_q[rd_ptr_q];
    hdr.common.id      = id_q[rd_ptr_q];
    hdr.common.relaxed = relaxed_q[rd_ptr_q];
    hdr.common.last    = 1'b1;
    hdr.resp           = 32'(b_i.resp);
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  // Stale posted writes still count, because the receiver's stamps count every
  // posted transaction that arrived.
  always_comb begin
    wr_ptr_d   = wr_ptr_q + ENTRY_W'(push_i);
    rd_ptr_d   = rd_ptr_q + ENTRY_W'(pop);
    count_d    = count_q + (ENTRY_W + 1)'(push_i) - (ENTRY_W + 1)'(pop);
    p_done_d   = p_done_q;
    p_failed_d = 1'b0;
    if (pop && posted_q[rd_ptr_q]) begin
      p_done_d   = p_done_q + STAMP_W'(1);
      p_failed_d = b_i.resp[1];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      p_done_q   <= '0;
      p_failed_q <= 1'b0;
      stale_q    <= '0;
    end else begin
      wr_ptr_q   <= wr_ptr_d;
      rd_ptr_q   <= rd_ptr_d;
      count_q    <= count_d;
      p_done_q   <= p_done_d;
      p_failed_q <= p_failed_d;
      if (session_end_i) begin
        stale_q <= '1;
      end
      if (push_i) begin
        stale_q[wr_ptr_q] <= push_stale_i;
      end
    end
  end

  // Entries, qualified by count_q
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      posted_q[wr_ptr_q]  <= push_posted_i;
      tag_q[wr_ptr_q]     <= push_tag_i;
      id_q[wr_ptr_q]      <= push_id_i;
      relaxed_q[wr_ptr_q] <= push_relaxed_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign room_o      = count_q != (ENTRY_W + 1)'(WRITES);
  assign b_pop_o     = pop || (b_valid_i && !head_valid);
  assign cpl_valid_o = pop && need_cpl;
  assign cpl_hdr_o   = slot_t'(hdr);
  assign p_done_o    = p_done_q;
  assign p_failed_o  = p_failed_q;
  assign count_o     = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_no_overflow, push_i |-> room_o)
  `PYL_ASSERT(a_b_expected, b_valid_i |-> head_valid)
  `PYL_ASSERT(a_awid_zero, b_valid_i |-> b_i.id == '0)
  `PYL_ASSERT(a_count, count_q <= (ENTRY_W + 1)'(WRITES))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {room_o, b_pop_o, cpl_valid_o, p_done_o, p_failed_o, count_o})
  `PYL_COVER(c_full, !room_o)
  `PYL_COVER(c_posted_failed, p_failed_o)

endmodule
