// =============================================================================
// pyl_pwr_mgr_timer.sv : Restartable cycle timer with expiry pulse
// =============================================================================

module pyl_pwr_mgr_timer
  import pyl_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   run_i,
    input  logic   restart_i,
    input  timer_t limit_i,
    output logic   expire_o
);

  `include "pyl_assert.svh"

  timer_t count_q;
  timer_t count_d;
  logic   expire_q;
  logic   expire_d;
  logic   last;

  // A limit of 0 expires like a limit of 1
  assign last = ({1'b0, count_q} + 17'd1) >= {1'b0, limit_i};

  // ===========================================================================
  // Count, expire, start again
  // ===========================================================================
  always_comb begin
    count_d  = count_q + 1'b1;
    expire_d = 1'b0;
    if (!run_i || restart_i) begin
      count_d = '0;
    end else if (last) begin
      count_d  = '0;
      expire_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      expire_q <= 1'b0;
    end else begin
      count_q  <= count_d;
      expire_q <= expire_d;
    end
  end

  assign expire_o = expire_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_expire_run, expire_q |-> $past(run_i && !restart_i))
  `PYL_ASSERT(a_idle_clear, !run_i |=> count_q == '0)

endmodule
