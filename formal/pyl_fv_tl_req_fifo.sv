// =============================================================================
// pyl_fv_tl_req_fifo.sv : Proof harness of the requester FIFO
// =============================================================================

module pyl_fv_tl_req_fifo #(
    parameter int unsigned DEPTH = 4
) (
    input logic            clk_i,
    input logic            valid_i,
    input logic      [3:0] data_i,
    input logic            ready_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned DATA_W = 4;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [PTR_W:0] count_t;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_nq = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  assign rst_ni = rst_nq;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic   ready;
  logic   valid;
  data_t  data;
  count_t count;

  pyl_tl_req_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .ready_o(ready),
      .data_i (data_i),
      .valid_o(valid),
      .ready_i(ready_i),
      .data_o (data),
      .count_o(count)
  );

  // ===========================================================================
  // Reference queue
  // ===========================================================================
  logic                push;
  logic                pop;
  logic                settled_q;
  logic                stall_q;
  data_t               held_q;
  count_t              size_q;
  data_t  [DEPTH-1:0]  entry_q;

  assign push = valid_i & ready;
  assign pop  = valid & ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      stall_q   <= 1'b0;
      held_q    <= '0;
      size_q    <= '0;
      entry_q   <= '0;
    end else begin
      settled_q <= 1'b1;
      stall_q   <= valid & ~ready_i;
      held_q    <= data;

      // Shift out at the head, append at the tail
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
  always_comb begin
    if (rst_ni) begin
      // Full and empty
      ap_no_overflow : assert (!ready || (size_q < count_t'(DEPTH)));
      ap_ready_room : assert (!settled_q || (size_q == count_t'(DEPTH)) || ready);
      ap_valid_held : assert (valid == (size_q != '0));
      ap_count : assert (count == size_q);

      // Order, nothing lost or repeated
      ap_head : assert (!valid || (data == entry_q[0]));
      ap_hold : assert (!stall_q || (valid && (data == held_q)));

      // Reached cases
      cp_full : cover (size_q == count_t'(DEPTH));
      cp_full_push_pop : cover ((size_q == count_t'(DEPTH)) && pop && valid_i);
      cp_empty_through : cover ((size_q == '0) && push && ready_i);
    end
  end

endmodule
