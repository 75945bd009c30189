// =============================================================================
// pyl_retry_pick.sv : Oldest-first retransmission picker
// =============================================================================

module pyl_retry_pick
  import pyl_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [   WINDOW-1:0] request_i,
    input  logic [WIN_IDX_W-1:0] base_i,
    output logic                 valid_o,
    output logic [WIN_IDX_W-1:0] entry_o
);

  `include "pyl_assert.svh"

  typedef logic [WIN_IDX_W-1:0] entry_t;
  typedef logic [WINDOW-1:0] entry_mask_t;

  entry_mask_t upper;
  logic        upper_found;
  entry_t      upper_entry;
  logic        any_found;
  entry_t      any_entry;
  logic        valid_q;
  entry_t      entry_q;

  // Lowest set bit as a balanced tree, so depth grows with log2 of the width
  function automatic logic [WIN_IDX_W:0] lowest_set(entry_mask_t mask);
    entry_mask_t                             found;
    logic        [WINDOW-1:0][WIN_IDX_W-1:0] index;
    found = mask;
    index = '0;
    for (int level = 0; level < WIN_IDX_W; level++) begin
      for (int node = 0; node < (WINDOW >> (level + 1)); node++) begin
        if (found[2*node]) begin
          index[node] = index[2*node];
        end else begin
          index[node]        = index[2*node+1];
          index[node][level] = 1'b1;
        end
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // ===========================================================================
  // Rotated priority, entries at or above the base first
  // ===========================================================================
  always_comb begin
    for (int entry = 0; entry < WINDOW; entry++) begin
      upper[entry] = request_i[entry] && (entry_t'(entry) >= base_i);
    end
  end

  assign {upper_found, upper_entry} = lowest_set(upper);
  assign {any_found, any_entry}     = lowest_set(request_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      entry_q <= '0;
    end else begin
      valid_q <= any_found;
      entry_q <= upper_found ? upper_entry : any_entry;
    end
  end

  assign valid_o = valid_q;
  assign entry_o = entry_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_pick_requested, valid_o |-> |($past(request_i) & (WINDOW'(1) << entry_o)))
  `PYL_ASSERT_KNOWN(a_pick_known, {valid_o, entry_o})

endmodule
