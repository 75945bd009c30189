// =============================================================================
// pyl_tl_req_fifo.sv : Register FIFO with registered ready
// =============================================================================

module pyl_tl_req_fifo #(
    parameter  type         data_t = logic,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,

    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o,

    output logic [PTR_W:0] count_o
);

  `include "pyl_assert.svh"

data_t mem_q[DEPTH];
  logic [PTR_W-1:0] head_d, head_q;
  logic [PTR_W-1:0] tail_d, tail_q;
  logic [PTR_W:0] count_d, count_q;
  logic ready_d, ready_q;
  logic push;
  logic pop;

  assign push = valid_i && ready_q;
  assign pop  = valid_o && ready_i;

  // ===========================================================================
  // Pointers
  // ===========================================================================
  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    if (push) begin
      tail_d = (tail_q == PTR_W'(DEPTH - 1)) ? '0 : tail_q + PTR_W'(1);
    end
    if (pop) begin
      head_d = (head_q == PTR_W'(DEPTH - 1)) ? '0 : head_q + PTR_W'(1);
    end
    count_d = count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
  end

  assign ready_d = count_d < (PTR_W + 1)'(DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      ready_q <= ready_d;
    end
  end

  // Storage, qualified by the count
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[tail_q] <= data_i;
    end
  end

  assign ready_o = ready_q;
  assign valid_o = count_q != '0;
  assign data_o  = mem_q[head_q];
  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_no_overflow, push |-> count_q < (PTR_W + 1)'(DEPTH))
  `PYL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, data_o)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ready_o, valid_o})

endmodule
