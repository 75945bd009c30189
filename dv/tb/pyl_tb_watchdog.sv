// =============================================================================
// pyl_tb_watchdog.sv : Cycle limit of a test
// =============================================================================

module pyl_tb_watchdog (
  input logic        clk_i,
  input logic [63:0] cycle_i
);

  string           test_name;
  longint unsigned limit;
  bit              forced;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    forced = $value$plusargs("watchdog=%d", limit);
    if (!forced) limit = 200000;
  end

  // A limit given on the command line wins over the test's own
  task automatic set_limit(input longint unsigned cycles);
    if (!forced) limit = cycles;
  endtask

  always @(posedge clk_i) begin
    if (cycle_i >= limit) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycle_i);
      $finish;
    end
  end

endmodule
