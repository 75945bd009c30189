// =============================================================================
// pyl_skid.sv : Two-entry skid buffer with a registered ready
// =============================================================================

module pyl_skid #(
    parameter type data_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,

    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  `include "pyl_assert.svh"

  logic main_valid_d, main_valid_q;
  logic spare_valid_d, spare_valid_q;
  logic ready_d, ready_q;
  data_t main_d, main_q;
  data_t spare_d, spare_q;

  logic accept;
  logic drain;

  assign accept = valid_i && ready_q;
  assign drain  = !main_valid_q || ready_i;

  // ===========================================================================
  // Main and spare entries
  // ===========================================================================
  // The spare entry catches the beat accepted in a cycle whose main entry
  // stalls, so the ready can be taken from the spare's state alone.
  always_comb begin
    main_valid_d  = main_valid_q;
    main_d        = main_q;
    spare_valid_d = spare_valid_q;
    spare_d       = spare_q;

    if (drain && spare_valid_q) begin
      main_valid_d  = 1'b1;
      main_d        = spare_q;
      spare_valid_d = 1'b0;
    end else if (drain) begin
      main_valid_d = accept;
      main_d       = data_i;
    end else if (accept) begin
      spare_valid_d = 1'b1;
      spare_d       = data_i;
    end
  end

  assign ready_d = !spare_valid_d;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      main_valid_q  <= main_valid_d;
      spare_valid_q <= spare_valid_d;
      ready_q       <= ready_d;
    end
  end

  // Data path, qualified by the valids above
  always_ff @(posedge clk_i) begin
    main_q  <= main_d;
    spare_q <= spare_d;
  end

  assign ready_o = ready_q;
  assign valid_o = main_valid_q;
  assign data_o  = main_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_no_overrun, accept |-> !spare_valid_q)
  `PYL_ASSERT(a_spare_behind_main, spare_valid_q |-> main_valid_q)
  `PYL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, data_o)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ready_o, valid_o})

endmodule
