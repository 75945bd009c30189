// =============================================================================
// pyl_tl_req_wr_ids.sv : Requester non-posted write bursts per ID
// =============================================================================

module pyl_tl_req_wr_ids
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic session_up_i,

    // Burst taken at AW
    input  logic                aw_take_i,
    input  logic [ID_MAX_W-1:0] aw_id_i,
    input  logic                aw_bufferable_i,
    output logic                aw_posted_o,
    output logic                ready_o,

    // Non-posted answer taken at the B channel
    input logic                npb_done_i,
    input logic [ID_MAX_W-1:0] npb_id_i,

    output logic busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned NP_CNT_W = 8;

  // ===========================================================================
  // ID table
  // ===========================================================================
  logic table_ready_d, table_ready_q;
  logic [NP_IDS-1:0] id_valid_d, id_valid_q;
  logic [ID_MAX_W-1:0] id_value_d[NP_IDS];
  logic [ID_MAX_W-1:0] id_value_q[NP_IDS];
  logic [NP_CNT_W-1:0] id_count_d[NP_IDS];
  logic [NP_CNT_W-1:0] id_count_q[NP_IDS];
  logic [  NP_IDS-1:0] aw_match;
  logic [  NP_IDS-1:0] b_match;

  always_comb begin
    for (int e = 0; e < NP_IDS; e++) begin
      aw_match[e] = id_valid_q[e] && id_value_q[e] == aw_id_i;
      b_match[e]  = id_valid_q[e] && id_value_q[e] == npb_id_i;
    end
  end

  // A bufferable burst is posted unless a non-posted one of its ID is open
  assign aw_posted_o = aw_bufferable_i && !(|aw_match) && session_up_i;

  always_comb begin
    logic placed;
    logic [NP_IDS-1:0] free_after;
    id_valid_d = id_valid_q;
    id_value_d = id_value_q;
    id_count_d = id_count_q;
    placed     = 1'b0;

    // Answer returned
    for (int e = 0; e < NP_IDS; e++) begin
      if (npb_done_i && b_match[e]) begin
        id_count_d[e] = id_count_q[e] - NP_CNT_W'(1);
      end
    end

    // Burst counted as non-posted
    if (aw_take_i && !aw_posted_o) begin
      for (int e = 0; e < NP_IDS; e++) begin
        if (aw_match[e]) begin
          id_count_d[e] = id_count_d[e] + NP_CNT_W'(1);
          placed        = 1'b1;
        end
      end
      for (int e = 0; e < NP_IDS; e++) begin
        if (!placed && !id_valid_q[e]) begin
          id_value_d[e] = aw_id_i;
          id_count_d[e] = NP_CNT_W'(1);
          placed        = 1'b1;
        end
      end
    end

    for (int e = 0; e < NP_IDS; e++) begin
      id_valid_d[e] = id_count_d[e] != '0;
    end

    free_after    = ~id_valid_d;
    table_ready_d = |free_after;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ready_q <= 1'b0;
      id_valid_q    <= '0;
      for (int e = 0; e < NP_IDS; e++) begin
        id_value_q[e] <= '0;
        id_count_q[e] <= '0;
      end
    end else begin
      table_ready_q <= table_ready_d;
      id_valid_q    <= id_valid_d;
      id_value_q    <= id_value_d;
      id_count_q    <= id_count_d;
    end
  end

  assign ready_o = table_ready_q;
  assign busy_o  = |id_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_npb_known_id, npb_done_i |-> |b_match)
  `PYL_ASSERT(a_take_ready, aw_take_i |-> table_ready_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ready_o, busy_o})

endmodule
