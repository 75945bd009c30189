// =============================================================================
// pyl_sva_tl_req_fifo.sv : Bound order and level checker of the FIFO
// =============================================================================

`include "pyl_assert.svh"

module pyl_sva_tl_req_fifo #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned DATA_W = 1,
    parameter int unsigned PTR_W  = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              valid_i,
    input logic              ready_o,
    input logic [DATA_W-1:0] data_i,
    input logic              valid_o,
    input logic              ready_i,
    input logic [DATA_W-1:0] data_o,
    input logic [   PTR_W:0] count_o
);

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [PTR_W:0] count_t;

  // ===========================================================================
  // Reference queue
  // ===========================================================================
  logic               push;
  logic               pop;
  logic               settled_q;
  count_t             size_q;
  data_t  [DEPTH-1:0] entry_q;

  assign push = valid_i & ready_o;
  assign pop  = valid_o & ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      size_q    <= '0;
      entry_q   <= '0;
    end else begin
      settled_q <= 1'b1;
      for (int index = 0; index < DEPTH; index++) begin
        if (pop) begin
          entry_q[index] <= (index + 1 < DEPTH) ? entry_q[(index+1)%DEPTH] : '0;
        end
      end
      if (push) begin
        entry_q[PTR_W'(size_q - count_t'(pop))] <= data_i;
      end
      size_q <= size_q + count_t'(push) - count_t'(pop);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  `PYL_ASSERT(ap_no_overflow, ready_o |-> (size_q < count_t'(DEPTH)))
  `PYL_ASSERT(ap_ready_room, (settled_q && (size_q < count_t'(DEPTH))) |-> ready_o)
  `PYL_ASSERT(ap_valid_held, valid_o == (size_q != '0))
  `PYL_ASSERT(ap_count, count_o == size_q)
  `PYL_ASSERT(ap_head, valid_o |-> (data_o == entry_q[0]))
  `PYL_ASSERT_HANDSHAKE(ap_hold, valid_o, ready_i, data_o)

  `PYL_COVER(cp_full, size_q == count_t'(DEPTH))
  `PYL_COVER(cp_full_push_pop, (size_q == count_t'(DEPTH)) && pop && valid_i)

endmodule

bind pyl_tl_req_fifo pyl_sva_tl_req_fifo #(
    .DEPTH (DEPTH),
    .DATA_W($bits(data_t)),
    .PTR_W (PTR_W)
) u_sva_tl_req_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .ready_o(ready_o),
    .data_i (data_i),
    .valid_o(valid_o),
    .ready_i(ready_i),
    .data_o (data_o),
    .count_o(count_o)
);
