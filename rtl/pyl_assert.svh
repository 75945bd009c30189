// =============================================================================
// pyl_assert.svh : Poissy-LL assertion macros
// =============================================================================

`ifndef PYL_ASSERT_SVH
`define PYL_ASSERT_SVH

`ifndef SYNTHESIS
  `define PYL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: assertion %s failed", `"name`");

  `define PYL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: assumption %s failed", `"name`");

  `define PYL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
    name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

  // Valid held with stable data until ready
  `define PYL_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
    name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((valid) && !(ready)) |=> (valid)) \
      else $error("%m: valid of %s dropped before ready", `"name`"); \
    name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
      ((valid) && !(ready)) |=> $stable(data)) \
      else $error("%m: data of %s changed before ready", `"name`");

  `define PYL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
      else $error("%m: %s is unknown", `"name`");
`else
  `define PYL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
  `define PYL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
  `define PYL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
  `define PYL_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
  `define PYL_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
