// =============================================================================
// pyl_tl_rx_queue.sv : Receive queue of whole messages
// =============================================================================

module pyl_tl_rx_queue
  import pyl_tl_pkg::*;
#(
    parameter  int unsigned HDR_CAP   = 64,
    parameter  int unsigned DATA_CAP  = 512,
    parameter  bit          FLUSH_END = 1'b0,
    localparam int unsigned LEN_W     = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Data slots from the parser, tail of the open message first
    input  logic  [SLOT_CNT_W-1:0] wr_count_i,
    input  logic  [SLOT_CNT_W-1:0] tail_count_i,
    input  slot_t [BEAT_SLOTS-1:0] wr_slots_i,
    input  logic                   tail_end_i,
    input  logic                   tail_drop_i,
    input  logic                   txn_drop_i,
    input  logic                   head_push_i,
    input  slot_t                  head_hdr_i,
    input  logic                   head_end_i,
    input  logic  [     LEN_W-1:0] head_len_i,
    input  logic                   head_txn_end_i,
    input  logic  [   STAMP_W-1:0] head_stamp_i,
    output logic                   head_room_o,
    input  logic                   session_end_i,

    // Messages to the completer
    output logic      valid_o,
    input  logic      ready_i,
    output msg_beat_t beat_o,

    output logic                  freed_hdr_o,
    output logic [SLOT_CNT_W-1:0] freed_data_o,
    output logic                  empty_o,
    output logic                  busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Header slots sit in their own RAM beside the meta entries, so the data
  // ring holds exactly the data credits and a sop beat reads five slots
  localparam int unsigned RING = DATA_CAP;
  localparam int unsigned ROWS = RING / BEAT_SLOTS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned IDX_W = $clog2(RING);
  localparam int unsigned META_W = $clog2(HDR_CAP);
  localparam int unsigned USED_W = IDX_W + 1;

  typedef struct packed {
    logic             wrap;
    logic [IDX_W-1:0] idx;
  } ring_ptr_t;

  typedef logic [META_W:0] meta_ptr_t;

  typedef struct packed {
    logic [3:0]         len_m1;
    logic               txn_end;
    logic [STAMP_W-1:0] stamp;
  } meta_t;

  function automatic ring_ptr_t ring_add(ring_ptr_t ptr, logic [LEN_W-1:0] slots);
    logic [IDX_W:0] sum;
    sum = {1'b0, ptr.idx} + (IDX_W + 1)'(slots);
    if (sum >= (IDX_W + 1)'(RING)) begin
      ring_add = '{wrap: ~ptr.wrap, idx: IDX_W'(sum - (IDX_W + 1)'(RING))};
    end else begin
      ring_add = '{wrap: ptr.wrap, idx: sum[IDX_W-1:0]};
    end
  endfunction

  function automatic logic [USED_W-1:0] ring_used(ring_ptr_t head, ring_ptr_t tail);
    if (head.wrap == tail.wrap) begin
      ring_used = USED_W'(head.idx) - USED_W'(tail.idx);
    end else begin
      ring_used = USED_W'(head.idx) + USED_W'(RING) - USED_W'(tail.idx);
    end
  endfunction

  // Row of bank b for a run of slots starting at ptr
  function automatic logic [ROW_W-1:0] bank_row(logic [IDX_W-1:0] idx, logic [1:0] bank);
    logic [ROW_W:0] row;
    row = (ROW_W + 1)'(idx[IDX_W-1:2]);
    if (bank < idx[1:0]) row = row + 1'b1;
    if (row == (ROW_W + 1)'(ROWS)) row = '0;
    bank_row = row[ROW_W-1:0];
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  ring_ptr_t ring_wr_q, ring_wr_d;
  ring_ptr_t ring_base_q, ring_base_d;
  ring_ptr_t ring_txn_q, ring_txn_d;
  ring_ptr_t ring_rd_q, ring_rd_d;
  ring_ptr_t ring_free_q, ring_free_d;
  meta_ptr_t meta_wr_q, meta_wr_d;
  meta_ptr_t meta_base_q, meta_base_d;
  meta_ptr_t meta_txn_q, meta_txn_d;
  meta_ptr_t meta_rd_q, meta_rd_d;
  meta_ptr_t meta_free_q, meta_free_d;
  logic open_txn_end_q, open_txn_end_d;
  logic flush_q, flush_d;

  meta_t meta_q[HDR_CAP];

  logic rd_open_q, rd_open_d;
  logic [LEN_W-1:0] rd_left_q, rd_left_d;
  logic rd_txn_end_q, rd_txn_end_d;
  logic rd_txn_open_q, rd_txn_open_d;

  logic out_valid_q, out_valid_d;
  logic [SLOT_CNT_W-1:0] out_count_q;
  logic out_sop_q;
  logic out_eop_q;
  logic [STAMP_W-1:0] out_stamp_q;
  logic [1:0] out_rot_q;

  logic freed_hdr_q;
  logic [SLOT_CNT_W-1:0] freed_data_q;

  // ===========================================================================
  // Write side
  // ===========================================================================
  ring_ptr_t ring_head;
  meta_ptr_t meta_head;
  logic [IDX_W-1:0] list_base;
  logic [META_W:0] hdrs_used;
  logic [USED_W-1:0] data_used;

  always_comb begin
    ring_wr_d      = ring_wr_q;
    ring_base_d    = ring_base_q;
    ring_txn_d     = ring_txn_q;
    meta_wr_d      = meta_wr_q;
    meta_base_d    = meta_base_q;
    meta_txn_d     = meta_txn_q;
    open_txn_end_d = open_txn_end_q;

    // Session end, the partial transaction at the tail goes
    if (session_end_i) begin
      ring_wr_d   = ring_txn_q;
      ring_base_d = ring_txn_q;
      meta_wr_d   = meta_txn_q;
      meta_base_d = meta_txn_q;
    end

    // Tail of the open message
    if (tail_drop_i) begin
      ring_wr_d = ring_base_d;
      meta_wr_d = meta_base_d;
    end else begin
      ring_wr_d = ring_add(ring_wr_d, LEN_W'(tail_count_i));
      if (tail_end_i) begin
        ring_base_d = ring_wr_d;
        meta_base_d = meta_wr_d;
        if (open_txn_end_q) begin
          ring_txn_d = ring_wr_d;
          meta_txn_d = meta_wr_d;
        end
      end
    end

    // Incomplete write ended by a new request
    if (txn_drop_i) begin
      ring_wr_d   = ring_txn_d;
      ring_base_d = ring_txn_d;
      meta_wr_d   = meta_txn_d;
      meta_base_d = meta_txn_d;
    end

    ring_head = ring_wr_d;
    meta_head = meta_wr_d;

    // New message
    if (head_push_i) begin
      meta_wr_d      = meta_wr_d + 1'b1;
      ring_wr_d      = ring_add(ring_wr_d, LEN_W'(wr_count_i - tail_count_i));
      open_txn_end_d = head_txn_end_i;
      if (head_end_i) begin
        ring_base_d = ring_wr_d;
        meta_base_d = meta_wr_d;
        if (head_txn_end_i) begin
          ring_txn_d = ring_wr_d;
          meta_txn_d = meta_wr_d;
        end
      end
    end
  end

  // A message dropped in this cycle writes nothing, so the run starts at the
  // pointer left by the drop
  assign list_base = (tail_drop_i || txn_drop_i) ? ring_head.idx : ring_wr_q.idx;

  // Room for the new message, against the slots the completer has taken
  assign data_used = ring_used(ring_head, ring_free_q);
  assign hdrs_used = meta_head - meta_free_q;
  assign head_room_o = hdrs_used < (META_W + 1)'(HDR_CAP)
      && data_used + USED_W'(head_len_i) <= USED_W'(DATA_CAP) + 1'b1;

  always_ff @(posedge clk_i) begin
    if (head_push_i) begin
      meta_q[meta_head[META_W-1:0]] <= '{
          len_m1: 4'(head_len_i - 1'b1),
          txn_end: head_txn_end_i,
          stamp: head_stamp_i
      };
    end
  end

  // ===========================================================================
  // Slot banks
  // ===========================================================================
  logic  [BEAT_SLOTS-1:0] bank_we;
  logic  [     ROW_W-1:0] bank_waddr [BEAT_SLOTS];
  slot_t [BEAT_SLOTS-1:0] bank_wdata;
  logic                   bank_re;
  logic  [     ROW_W-1:0] bank_raddr [BEAT_SLOTS];
  slot_t [BEAT_SLOTS-1:0] bank_rdata;

  for (genvar bank = 0; bank < BEAT_SLOTS; bank++) begin : g_bank
    logic [1:0] index;

    assign index = 2'(bank) - list_base[1:0];
    assign bank_we[bank] = SLOT_CNT_W'(index) < wr_count_i;
    assign bank_waddr[bank] = bank_row(list_base, 2'(bank));
    assign bank_wdata[bank] = wr_slots_i[index];
    assign bank_raddr[bank] = bank_row(ring_rd_q.idx, 2'(bank));

    pyl_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(SLOT_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (bank_re),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Header slots
  // ===========================================================================
  logic  hdr_re;
  slot_t hdr_rdata;

  pyl_ram_1r1w #(
      .DEPTH(HDR_CAP),
      .WIDTH(SLOT_W)
  ) u_hdr_ram (
      .clk_i  (clk_i),
      .we_i   (head_push_i),
      .waddr_i(meta_head[META_W-1:0]),
      .wdata_i(head_hdr_i),
      .re_i   (hdr_re),
      .raddr_i(meta_rd_q[META_W-1:0]),
      .rdata_o(hdr_rdata)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================
  meta_t meta_cur;
  logic visible;
  logic start_msg;
  logic issue;
  logic take;
  logic flush_jump;
  logic [LEN_W-1:0] msg_left;
  logic [SLOT_CNT_W-1:0] issue_count;
  logic issue_eop;
  logic cur_txn_end;

  assign meta_cur = meta_q[meta_rd_q[META_W-1:0]];
  assign visible = meta_rd_q != meta_txn_q;
  assign take = out_valid_q && ready_i;

  // During a flush only the rest of a transaction already offered goes out
  assign start_msg = !rd_open_q && visible && (!flush_q || rd_txn_open_q);
  assign issue = (!out_valid_q || ready_i) && (rd_open_q || start_msg);
  assign msg_left = rd_open_q ? rd_left_q : LEN_W'(meta_cur.len_m1);
  assign issue_count = (msg_left > LEN_W'(BEAT_SLOTS)) ? SLOT_CNT_W'(BEAT_SLOTS) : SLOT_CNT_W'(msg_left);
  assign issue_eop = msg_left <= LEN_W'(BEAT_SLOTS);
  assign cur_txn_end = rd_open_q ? rd_txn_end_q : meta_cur.txn_end;
  assign flush_jump = flush_q && !rd_open_q && !rd_txn_open_q && !out_valid_q;
  assign bank_re = issue;
  assign hdr_re = issue && !rd_open_q;

  always_comb begin
    ring_rd_d     = ring_rd_q;
    meta_rd_d     = meta_rd_q;
    ring_free_d   = ring_free_q;
    meta_free_d   = meta_free_q;
    rd_open_d     = rd_open_q;
    rd_left_d     = rd_left_q;
    rd_txn_end_d  = rd_txn_end_q;
    rd_txn_open_d = rd_txn_open_q;
    out_valid_d   = out_valid_q && !ready_i;
    flush_d       = flush_q || (FLUSH_END && session_end_i);

    if (issue) begin
      out_valid_d  = 1'b1;
      ring_rd_d    = ring_add(ring_rd_q, LEN_W'(issue_count));
      rd_txn_end_d = cur_txn_end;
      if (issue_eop) begin
        rd_open_d     = 1'b0;
        meta_rd_d     = meta_rd_q + 1'b1;
        rd_txn_open_d = !cur_txn_end;
      end else begin
        rd_open_d     = 1'b1;
        rd_left_d     = msg_left - LEN_W'(issue_count);
        rd_txn_open_d = 1'b1;
      end
    end

    if (take) begin
      ring_free_d = ring_add(ring_free_q, LEN_W'(out_count_q));
      if (out_eop_q) meta_free_d = meta_free_q + 1'b1;
    end

    // Flush of the queue after a session end, once no transaction is open
    if (flush_jump) begin
      flush_d     = 1'b0;
      ring_rd_d   = ring_wr_q;
      ring_free_d = ring_wr_q;
      meta_rd_d   = meta_wr_q;
      meta_free_d = meta_wr_q;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q      <= '0;
      ring_base_q    <= '0;
      ring_txn_q     <= '0;
      ring_rd_q      <= '0;
      ring_free_q    <= '0;
      meta_wr_q      <= '0;
      meta_base_q    <= '0;
      meta_txn_q     <= '0;
      meta_rd_q      <= '0;
      meta_free_q    <= '0;
      open_txn_end_q <= 1'b0;
      flush_q        <= 1'b0;
      rd_open_q      <= 1'b0;
      rd_left_q      <= '0;
      rd_txn_end_q   <= 1'b0;
      rd_txn_open_q  <= 1'b0;
      out_valid_q    <= 1'b0;
      out_count_q    <= '0;
      out_sop_q      <= 1'b0;
      out_eop_q      <= 1'b0;
      out_stamp_q    <= '0;
      out_rot_q      <= '0;
      freed_hdr_q    <= 1'b0;
      freed_data_q   <= '0;
    end else begin
      ring_wr_q      <= ring_wr_d;
      ring_base_q    <= ring_base_d;
      ring_txn_q     <= ring_txn_d;
      ring_rd_q      <= ring_rd_d;
      ring_free_q    <= ring_free_d;
      meta_wr_q      <= meta_wr_d;
      meta_base_q    <= meta_base_d;
      meta_txn_q     <= meta_txn_d;
      meta_rd_q      <= meta_rd_d;
      meta_free_q    <= meta_free_d;
      open_txn_end_q <= open_txn_end_d;
      flush_q        <= flush_d;
      rd_open_q      <= rd_open_d;
      rd_left_q      <= rd_left_d;
      rd_txn_end_q   <= rd_txn_end_d;
      rd_txn_open_q  <= rd_txn_open_d;
      out_valid_q    <= out_valid_d;
      if (issue) begin
        out_count_q <= issue_count;
        out_sop_q   <= !rd_open_q;
        out_eop_q   <= issue_eop;
        out_stamp_q <= rd_open_q ? out_stamp_q : meta_cur.stamp;
        out_rot_q   <= ring_rd_q.idx[1:0];
      end
      freed_hdr_q  <= take && out_eop_q;
      freed_data_q <= take ? out_count_q : '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    beat_o       = '0;
    beat_o.hdr   = out_sop_q ? hdr_rdata : '0;
    beat_o.count = out_count_q;
    beat_o.sop   = out_sop_q;
    beat_o.eop   = out_eop_q;
    beat_o.stamp = out_stamp_q;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      beat_o.slots[slot] = bank_rdata[2'(slot)+out_rot_q];
    end
  end

  assign valid_o = out_valid_q;
  assign freed_hdr_o = freed_hdr_q;
  assign freed_data_o = freed_data_q;
  assign empty_o = meta_free_q == meta_wr_q && !flush_q;
  assign busy_o       = out_valid_q || rd_open_q || visible || flush_q || freed_hdr_q
                     || freed_data_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, beat_o)
  `PYL_ASSERT(a_drop_writes_nothing, (tail_drop_i || txn_drop_i) |-> tail_count_i == '0)
  `PYL_ASSERT(a_count_legal, wr_count_i <= SLOT_CNT_W'(BEAT_SLOTS) && tail_count_i <= wr_count_i)
  `PYL_ASSERT(a_head_has_room, head_push_i |-> head_room_o)
  `PYL_ASSERT(a_ring_bound, ring_used(ring_wr_q, ring_free_q) <= USED_W'(RING))
  `PYL_ASSERT(a_meta_bound, meta_wr_q - meta_free_q <= (META_W + 1)'(HDR_CAP))
  `PYL_ASSERT(a_read_committed, issue && !rd_open_q |-> visible)
  `PYL_ASSERT(a_out_count, valid_o && !beat_o.sop |-> beat_o.count != '0)
  `PYL_ASSERT(a_out_count_max, valid_o |-> beat_o.count <= SLOT_CNT_W'(BEAT_SLOTS))
  `PYL_ASSERT_KNOWN(a_known, {valid_o, empty_o, busy_o, head_room_o})

endmodule
