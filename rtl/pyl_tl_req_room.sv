// =============================================================================
// pyl_tl_req_room.sv : Requester completion buffer room and reservations
// =============================================================================

module pyl_tl_req_room
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Room for the read being sent
    input  logic       [TXN_SLOTS_W-1:0] room_slots_i,
    output logic                         room_ok_o,
    input  logic                         alloc_i,
    output cbuf_addr_t                   base_o,
    output res_t                         res_next_o,

    // Reservation whose R beats have all left
    input logic res_done_i,
    input res_t res_done_idx_i,

    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Ring
  // ===========================================================================
  logic [ROOM_W-1:0] alloc_ptr_d, alloc_ptr_q;
  logic [ROOM_W-1:0] room_free_d, room_free_q;
  logic [TXN_SLOTS_W-1:0] res_size_q[RES_ENTRIES];
  logic [RES_ENTRIES-1:0] res_done_d, res_done_q;
  res_t res_head_d, res_head_q;
  res_t res_tail_d, res_tail_q;
  logic [RES_W:0] res_count_d, res_count_q;
  logic res_full_d, res_full_q;
  logic res_release;

  // Free room and a full reservation list are kept in registers, so the room
  // check is one compare against the transaction's slots.
  assign room_ok_o   = room_free_q >= ROOM_W'(room_slots_i) && !res_full_q;
  assign res_release = res_count_q != '0 && res_done_q[res_head_q];

  always_comb begin
    alloc_ptr_d = alloc_ptr_q;
    room_free_d = room_free_q;
    res_done_d  = res_done_q;
    res_head_d  = res_head_q;
    res_tail_d  = res_tail_q;
    res_count_d = res_count_q;

    if (res_done_i) begin
      res_done_d[res_done_idx_i] = 1'b1;
    end
    if (res_release) begin
      room_free_d = room_free_d + ROOM_W'(res_size_q[res_head_q]);
      res_head_d  = res_head_q + res_t'(1);
      res_count_d = res_count_d - (RES_W + 1)'(1);
    end
    if (alloc_i) begin
      alloc_ptr_d            = alloc_ptr_q + ROOM_W'(room_slots_i);
      room_free_d            = room_free_d - ROOM_W'(room_slots_i);
      res_done_d[res_tail_q] = 1'b0;
      res_tail_d             = res_tail_q + res_t'(1);
      res_count_d            = res_count_d + (RES_W + 1)'(1);
    end
    res_full_d = res_count_d == (RES_W + 1)'(RES_ENTRIES);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      room_free_q <= ROOM_W'(CBUF_SLOTS);
      res_full_q  <= 1'b0;
      res_done_q  <= '0;
      res_head_q  <= '0;
      res_tail_q  <= '0;
      res_count_q <= '0;
    end else begin
      alloc_ptr_q <= alloc_ptr_d;
      room_free_q <= room_free_d;
      res_full_q  <= res_full_d;
      res_done_q  <= res_done_d;
      res_head_q  <= res_head_d;
      res_tail_q  <= res_tail_d;
      res_count_q <= res_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      res_size_q[res_tail_q] <= room_slots_i;
    end
  end

  assign base_o     = alloc_ptr_q[CBUF_ADDR_W-1:0];
  assign res_next_o = res_tail_q;
  assign busy_o     = res_count_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_room_bound, room_free_q <= ROOM_W'(CBUF_SLOTS))
  `PYL_ASSERT(a_alloc_room, alloc_i |-> room_ok_o)
  `PYL_ASSERT(a_res_bound, res_count_q <= (RES_W + 1)'(RES_ENTRIES))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {room_ok_o, busy_o})
  `PYL_COVER(c_room_short, !room_ok_o && res_count_q != '0)

endmodule
