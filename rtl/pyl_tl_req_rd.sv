// =============================================================================
// pyl_tl_req_rd.sv : Requester read intake and split
// =============================================================================

module pyl_tl_req_rd
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  axi_ax_t ar_i,

    input logic session_up_i,
    input logic session_end_i,

    // Transactions to the NP arbiter
    output logic    txn_valid_o,
    input  logic    txn_ready_i,
    output rd_txn_t txn_o,

    // Room the transaction on offer needs
    output logic [TXN_SLOTS_W-1:0] txn_slots_o,

    // Rest of a burst answered locally
    output logic   local_valid_o,
    input  logic   local_ready_i,
    output local_t local_o,

    output logic busy_o
);

  `include "pyl_assert.svh"

  typedef struct packed {
    axi_ax_t                ax;
    logic                   local_answer;
    logic [TXN_SLOTS_W-1:0] full_slots;
    logic [TXN_SLOTS_W-1:0] last_slots;
  } ar_entry_t;

  // Room of a whole 16-beat transaction and of the last one, worked out at
  // the handshake so that the room check does not multiply
  logic      [TXN_SLOTS_W-1:0] ar_beat_slots;
  ar_entry_t                   ar_entry;

  assign ar_beat_slots = TXN_SLOTS_W'(beat_slots(ar_i.size));
  assign ar_entry = '{
          ax: ar_i,
          local_answer: !session_up_i,
          full_slots: ar_beat_slots << 4,
          last_slots: (TXN_SLOTS_W'(ar_i.len[3:0]) + TXN_SLOTS_W'(1)) * ar_beat_slots
      };

  // ===========================================================================
  // AR entries
  // ===========================================================================
  logic            head_valid;
  logic            head_pop;
  ar_entry_t       head;
  logic      [2:0] ar_count;

  pyl_tl_req_fifo #(
      .data_t(ar_entry_t),
      .DEPTH (AR_ENTRIES)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ar_valid_i),
      .ready_o(ar_ready_o),
      .data_i (ar_entry),
      .valid_o(head_valid),
      .ready_i(head_pop),
      .data_o (head),
      .count_o(ar_count)
  );

  // ===========================================================================
  // Split
  // ===========================================================================
  logic [3:0] txn_d, txn_q;
  logic cut_d, cut_q;
  logic [           7:0] left;
  logic                  last_txn;
  logic                  go_local;
  logic [ADDR_MAX_W-1:0] aligned;
  logic [ADDR_MAX_W-1:0] txn_addr;

  assign left = head.ax.len - {txn_q, 4'b0000};
  assign last_txn = txn_q == head.ax.len[7:4];
  assign aligned = head.ax.addr & ~((ADDR_MAX_W'(1) << head.ax.size) - ADDR_MAX_W'(1));
  assign txn_addr = (txn_q == '0) ? head.ax.addr
                                  : aligned + (ADDR_MAX_W'(txn_q) << (4'(head.ax.size) + 4'd4));
  assign go_local = head.local_answer || cut_q || !session_up_i;

  assign txn_valid_o = head_valid && !go_local;
  assign txn_o = '{
          id: head.ax.id,
          addr: txn_addr,
          axlen: last_txn ? head.ax.len[3:0] : 4'd15,
          size: head.ax.size,
          burst: head.ax.burst,
          cache: head.ax.cache,
          prot: head.ax.prot,
          qos: head.ax.qos,
          relaxed: head.ax.relaxed,
          burst_last: last_txn
      };

  assign txn_slots_o = last_txn ? head.last_slots : head.full_slots;

  assign local_valid_o = head_valid && go_local;
  assign local_o = '{id: head.ax.id, beats_m1: left};

  assign head_pop = (txn_valid_o && txn_ready_i && last_txn) || (local_valid_o && local_ready_i);

  // A burst cut by a session end after some of its transactions left is
  // answered locally for the rest, even if the next session is already up.
  always_comb begin
    txn_d = txn_q;
    cut_d = cut_q;
    if (head_pop) begin
      txn_d = '0;
      cut_d = 1'b0;
    end else if (txn_valid_o && txn_ready_i) begin
      txn_d = txn_q + 4'd1;
    end
    if (session_end_i && head_valid && txn_d != '0) begin
      cut_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_q <= '0;
      cut_q <= 1'b0;
    end else begin
      txn_q <= txn_d;
      cut_q <= cut_d;
    end
  end

  assign busy_o = head_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_entry_bound, ar_count <= 3'(AR_ENTRIES))
  `PYL_ASSERT(a_split_bound, head_valid |-> {txn_q, 4'b0000} <= 8'(head.ax.len))
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ar_ready_o, txn_valid_o, local_valid_o})
  `PYL_ASSERT(a_cut_started, cut_q |-> head_valid && txn_q != '0)
  `PYL_COVER(c_split, txn_valid_o && txn_ready_i && !last_txn)
  `PYL_COVER(c_cut, local_valid_o && local_ready_i && cut_q && session_up_i)

endmodule
