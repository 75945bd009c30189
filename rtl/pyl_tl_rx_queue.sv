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
    input  logic  [SLOT_CNT_W-1:0]      wr_count_i,
    input  logic  [SLOT_CNT_W-1:0]      tail_count_i,
    input  logic  [BEAT_SLOTS-1:0][1:0] wr_source_i,
    input  slot_t [BEAT_SLOTS-1:0]      rx_slots_i,
    input  logic                        tail_end_i,
    input  logic                        tail_drop_i,
    input  logic                        txn_drop_i,
    input  logic                        head_push_i,
    input  slot_t                       head_hdr_i,
    input  logic                        head_end_i,
    input  logic  [           3:0]      head_len_m1_i,
    input  logic  [SLOT_CNT_W-1:0]      head_count_i,
    input  logic                        head_txn_end_i,
    input  logic  [   STAMP_W-1:0]      head_stamp_i,
    output logic                        head_room_o,
    input  logic                        session_end_i,

    // Credits of dropped messages that the queue does not hold
    input logic             drop_hdr_i,
    input logic [LEN_W-1:0] drop_data_i,

    // Messages to the completer
    output logic      valid_o,
    input  logic      ready_i,
    output msg_beat_t beat_o,

    output logic [  CREDIT_W-1:0] freed_hdr_o,
    output logic [  CREDIT_W-1:0] freed_data_o,
    output logic [ CAP_HDR_W-1:0] free_hdr_o,
    output logic [CAP_DATA_W-1:0] free_data_o,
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
  ring_ptr_t flush_ring_q, flush_ring_d;
  meta_ptr_t flush_meta_q, flush_meta_d;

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

  logic [CREDIT_W-1:0] freed_hdr_q, freed_hdr_d;
  logic [CREDIT_W-1:0] freed_data_q, freed_data_d;

  // ===========================================================================
  // Write side
  // ===========================================================================
  // Each pointer that a write can start from is advanced by 0 to 4 slots, and
  // its room found, from registers alone. The parser's counts and drops come
  // late in the cycle, so they only steer muxes.
  localparam int unsigned STARTS = 3;
  localparam int unsigned START_WR = 0;
  localparam int unsigned START_BASE = 1;
  localparam int unsigned START_TXN = 2;
  localparam int unsigned ROOM_W = 5;

  ring_ptr_t              start_ring  [STARTS];
  meta_ptr_t              start_meta  [STARTS];
  ring_ptr_t              start_sum   [STARTS] [BEAT_SLOTS+1];
  logic      [ROOM_W-1:0] start_room  [STARTS];
  logic                   start_hdr_ok[STARTS];

  assign start_ring[START_WR]   = session_end_i ? ring_txn_q : ring_wr_q;
  assign start_ring[START_BASE] = session_end_i ? ring_txn_q : ring_base_q;
  assign start_ring[START_TXN]  = ring_txn_q;
  assign start_meta[START_WR]   = session_end_i ? meta_txn_q : meta_wr_q;
  assign start_meta[START_BASE] = session_end_i ? meta_txn_q : meta_base_q;
  assign start_meta[START_TXN]  = meta_txn_q;

  for (genvar start = 0; start < STARTS; start++) begin : g_start
    logic [USED_W-1:0] used;
    logic [USED_W-1:0] room;

    for (genvar step = 0; step <= BEAT_SLOTS; step++) begin : g_step
      assign start_sum[start][step] = ring_add(start_ring[start], LEN_W'(step));
    end

    assign used = ring_used(start_ring[start], ring_free_q);
    assign room = USED_W'(DATA_CAP) - used;
    assign start_room[start] = (room > USED_W'({ROOM_W{1'b1}})) ? '1 : ROOM_W'(room);
    assign start_hdr_ok[start] = start_meta[start] - meta_free_q < (META_W + 1)'(HDR_CAP);
  end

  // A new request that ends an incomplete write restarts from the last
  // transaction, and a dropped tail from the last message
  logic      [           1:0] start_sel;
  logic                       txn_moves;
  logic                       ends_tail;
  ring_ptr_t                  ring_head;
  ring_ptr_t                  ring_end;
  meta_ptr_t                  meta_head;
  meta_ptr_t                  meta_end;
  logic      [SLOT_CNT_W-1:0] head_sum;
  logic      [           1:0] write_rot;

  assign txn_moves = tail_end_i && open_txn_end_q;
  assign ends_tail = tail_end_i || tail_drop_i || txn_drop_i;
  assign start_sel = (txn_drop_i && !txn_moves) ? 2'(START_TXN)
                   : tail_drop_i ? 2'(START_BASE) : 2'(START_WR);

  assign ring_head = start_sum[start_sel][tail_count_i];
  assign head_sum = tail_count_i + head_count_i;
  assign ring_end = head_push_i ? start_sum[start_sel][head_sum] : ring_head;
  assign meta_head = start_meta[start_sel];
  assign meta_end = start_meta[start_sel] + (META_W + 1)'(head_push_i);
  assign write_rot = start_ring[start_sel].idx[1:0];

  always_comb begin
    ring_wr_d      = ring_end;
    meta_wr_d      = meta_end;
    ring_base_d    = ends_tail ? ring_head : start_ring[START_BASE];
    meta_base_d    = ends_tail ? meta_head : start_meta[START_BASE];
    ring_txn_d     = txn_moves ? ring_head : ring_txn_q;
    meta_txn_d     = txn_moves ? meta_head : meta_txn_q;
    open_txn_end_d = open_txn_end_q;

    if (head_push_i) begin
      open_txn_end_d = head_txn_end_i;
      if (head_end_i) begin
        ring_base_d = ring_end;
        meta_base_d = meta_end;
        if (head_txn_end_i) begin
          ring_txn_d = ring_end;
          meta_txn_d = meta_end;
        end
      end
    end
  end

  // Room for the new message, against the slots the completer has taken
  logic [ROOM_W-1:0] need;

  assign need = ROOM_W'(tail_count_i) + ROOM_W'(head_len_m1_i);
  assign head_room_o = start_hdr_ok[start_sel] && need <= start_room[start_sel];

  // A restart frees what the ended transaction or the cut message had
  // written. The amounts come from registers, so the drop flags pick one.
  logic      [  USED_W-1:0] base_written;
  logic      [  USED_W-1:0] txn_written;
  meta_ptr_t                base_headers;
  meta_ptr_t                txn_headers;
  logic      [CREDIT_W-1:0] restart_data [STARTS];
  logic      [CREDIT_W-1:0] restart_hdr  [STARTS];

  assign base_written             = ring_used(ring_wr_q, ring_base_q);
  assign txn_written              = ring_used(ring_wr_q, ring_txn_q);
  assign restart_data[START_WR]   = '0;
  assign restart_data[START_BASE] = CREDIT_W'(base_written);
  assign restart_data[START_TXN]  = CREDIT_W'(txn_written);
  assign restart_hdr[START_WR]    = '0;
  assign base_headers             = meta_wr_q - meta_base_q;
  assign txn_headers              = meta_wr_q - meta_txn_q;
  assign restart_hdr[START_BASE]  = CREDIT_W'(base_headers);
  assign restart_hdr[START_TXN]   = CREDIT_W'(txn_headers);

  always_ff @(posedge clk_i) begin
    if (head_push_i) begin
      meta_q[meta_head[META_W-1:0]] <= '{
          len_m1: head_len_m1_i,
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

    logic [ROW_W-1:0] start_row[STARTS];

    for (genvar start = 0; start < STARTS; start++) begin : g_start_row
      assign start_row[start] = bank_row(start_ring[start].idx, 2'(bank));
    end

    assign index = 2'(bank) - write_rot;
    assign bank_we[bank] = head_push_i ? SLOT_CNT_W'(index) < head_sum : SLOT_CNT_W'(index) < tail_count_i;
    assign bank_waddr[bank] = start_row[start_sel];
    assign bank_wdata[bank] = rx_slots_i[wr_source_i[index]];
    assign bank_raddr[bank] = bank_row(ring_rd_q.idx, 2'(bank));

    pyl_ram_1r1w #(
        .DEPTH      (ROWS),
        .WIDTH      (SLOT_W),
        .BUFFER_BITS(RING * SLOT_W)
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
    flush_ring_d  = flush_ring_q;
    flush_meta_d  = flush_meta_q;
    freed_hdr_d   = '0;
    freed_data_d  = '0;

    // The flush stops at the last whole transaction of the ended session,
    // because requests of the next session can arrive while it waits
    if (FLUSH_END && session_end_i) begin
      flush_ring_d = ring_txn_q;
      flush_meta_d = meta_txn_q;
    end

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
      ring_free_d  = ring_add(ring_free_q, LEN_W'(out_count_q));
      freed_data_d = CREDIT_W'(out_count_q);
      if (out_eop_q) begin
        meta_free_d = meta_free_q + 1'b1;
        freed_hdr_d = CREDIT_W'(1);
      end
    end

    // Flush of the queue after a session end, once no transaction is open.
    // The dropped messages count as freed, since the init of the next
    // session may already have gone without their credits.
    if (flush_jump) begin
      flush_d      = 1'b0;
      ring_rd_d    = flush_ring_q;
      ring_free_d  = flush_ring_q;
      meta_rd_d    = flush_meta_q;
      meta_free_d  = flush_meta_q;
      freed_data_d = CREDIT_W'(ring_used(flush_ring_q, ring_free_q));
      freed_hdr_d  = CREDIT_W'(meta_ptr_t'(flush_meta_q - meta_free_q));
    end
  end

  // Frees of dropped messages, summed ahead for each start
  logic [CREDIT_W-1:0] freed_data_start[STARTS];
  logic [CREDIT_W-1:0] freed_hdr_start [STARTS];

  for (genvar start = 0; start < STARTS; start++) begin : g_freed
    assign freed_data_start[start] = freed_data_d + CREDIT_W'(drop_data_i) + restart_data[start];
    assign freed_hdr_start[start]  = freed_hdr_d + CREDIT_W'(drop_hdr_i) + restart_hdr[start];
  end

  // Free entries, offered as the grant of an init
  logic [USED_W-1:0] data_held;
  logic [  META_W:0] hdrs_held;

  assign data_held   = ring_used(ring_wr_q, ring_free_q);
  assign hdrs_held   = meta_wr_q - meta_free_q;
  assign free_data_o = CAP_DATA_W'(DATA_CAP) - CAP_DATA_W'(data_held);
  assign free_hdr_o  = CAP_HDR_W'(HDR_CAP) - CAP_HDR_W'(hdrs_held);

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
      flush_ring_q   <= '0;
      flush_meta_q   <= '0;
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
      freed_hdr_q    <= '0;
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
      flush_ring_q   <= flush_ring_d;
      flush_meta_q   <= flush_meta_d;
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
      freed_hdr_q  <= freed_hdr_start[start_sel];
      freed_data_q <= freed_data_start[start_sel];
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
  assign busy_o       = out_valid_q || rd_open_q || visible || flush_q || freed_hdr_q != '0
                     || freed_data_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, beat_o)
  `PYL_ASSERT(a_drop_writes_nothing, (tail_drop_i || txn_drop_i) |-> tail_count_i == '0)
  `PYL_ASSERT(a_count_legal, wr_count_i <= SLOT_CNT_W'(BEAT_SLOTS) && tail_count_i <= wr_count_i)
  `PYL_ASSERT(a_head_has_room, head_push_i |-> head_room_o)
  `PYL_ASSERT(a_head_count, head_push_i |-> head_sum == wr_count_i)
  `PYL_ASSERT(a_ring_bound, ring_used(ring_wr_q, ring_free_q) <= USED_W'(RING))
  `PYL_ASSERT(a_meta_bound, meta_wr_q - meta_free_q <= (META_W + 1)'(HDR_CAP))
  `PYL_ASSERT(a_flush_behind_write, flush_q |-> ring_used(ring_wr_q, flush_ring_q) <= USED_W'(RING))
  `PYL_ASSERT(a_read_committed, issue && !rd_open_q |-> visible)
  `PYL_ASSERT(a_out_count, valid_o && !beat_o.sop |-> beat_o.count != '0)
  `PYL_ASSERT(a_out_count_max, valid_o |-> beat_o.count <= SLOT_CNT_W'(BEAT_SLOTS))
  `PYL_ASSERT(a_drop_in_session, tail_drop_i || txn_drop_i |-> !session_end_i)
  `PYL_ASSERT(a_cut_one_header, tail_drop_i |-> base_headers == meta_ptr_t'(1))
  `PYL_ASSERT(a_cut_within_message, tail_drop_i |-> base_written < USED_W'(MSG_MAX))
  `PYL_ASSERT(a_freed_data_held,
              freed_data_start[start_sel] <= CREDIT_W'(data_held) + CREDIT_W'(drop_data_i))
  `PYL_ASSERT(a_freed_hdr_held,
              freed_hdr_start[start_sel] <= CREDIT_W'(hdrs_held) + CREDIT_W'(drop_hdr_i))
  `PYL_ASSERT_KNOWN(a_known, {valid_o, empty_o, busy_o, head_room_o})

endmodule
