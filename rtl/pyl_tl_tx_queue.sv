// =============================================================================
// pyl_tl_tx_queue.sv : Transmit message queue with banked data ring
// =============================================================================

module pyl_tl_tx_queue
  import pyl_tl_pkg::*;
#(
    parameter  int unsigned       HDR_DEPTH  = 16,
    parameter  int unsigned       DATA_DEPTH = 128,
    parameter  bit                DROP_ALL   = 1'b0,
    parameter  bit                DROP_DATA  = 1'b0,
    parameter  logic        [3:0] DATA_TYPE  = 4'h0,
    // Entries wait for the P messages queued before them
    parameter  bit                ORDERED    = 1'b1,
    localparam int unsigned       LEN_W      = $clog2(MSG_MAX + 1),
    localparam int unsigned       ADV_W      = $clog2(BEAT_SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic                    valid_i,
    output logic                    ready_o,
    input  msg_beat_t               beat_i,
    input  logic      [STAMP_W-1:0] stamp_i,
    output logic                    pushed_o,

    // P messages started or dropped, for the stamps
    input logic [STAMP_W-1:0] released_i,
    input logic               release_i,

    input logic session_end_i,

    // Read side
    output slot_t [BEAT_SLOTS-1:0] window_o,
    output logic                   head_valid_o,
    output logic  [     LEN_W-1:0] head_len_o,
    input  logic                   hold_i,
    input  logic                   load_i,
    input  logic  [     ADV_W-1:0] taken_i,
    input  logic  [     ADV_W-1:0] placed_i,
    input  logic                   start_i,
    output logic                   dropped_o,

    output logic pending_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  localparam int unsigned BANKS = BEAT_SLOTS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = DATA_DEPTH / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned IDX_W = $clog2(DATA_DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned HDR_IDX_W = $clog2(HDR_DEPTH);
  localparam int unsigned HDR_CNT_W = HDR_IDX_W + 1;

  // Header fields that steer the queue
  typedef struct packed {
    logic relaxed;
    logic data;
    logic last;
  } control_t;

  // Header entry, one per message, beside the header slot array
  typedef struct packed {
    logic [LEN_W-1:0]   len;
    logic [STAMP_W-1:0] stamp;
    control_t           control;
  } entry_t;

  // ===========================================================================
  // State
  // ===========================================================================
  logic [PTR_W-1:0] wr_ptr_d, wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic ready_d, ready_q;

  logic open_d, open_q;
  logic [LEN_W-1:0] open_len_d, open_len_q;
  logic [LEN_W-1:0] tail_d, tail_q;
  entry_t head_d, head_q;
  logic met_d, met_q;

  entry_t entry_q[HDR_DEPTH];
  slot_t header_q[HDR_DEPTH];
  logic [HDR_IDX_W-1:0] hdr_wr_q;
  logic [HDR_IDX_W-1:0] hdr_rd_q;
  logic [HDR_CNT_W-1:0] hdr_count_d, hdr_count_q;

  logic [HDR_CNT_W-1:0] drop_count_d, drop_count_q;
  logic drop_data_d, drop_data_q;
  logic offered_d, offered_q;

  logic                    accept;
  logic                    push;
  logic                    pop;
  logic                    drop;
  slot_t                   head_slot;
  entry_t                  push_entry;
  logic        [LEN_W-1:0] arrived_len;
  control_t                beat_control;
  hdr_common_t             beat_hdr;

  // Read outcomes
  logic        [ADV_W-1:0] advance_held;
  logic        [ADV_W-1:0] advance_started;
  logic        [PTR_W-1:0] rd_held;
  logic        [PTR_W-1:0] rd_started;
  logic        [PTR_W-1:0] rd_drop;
  logic        [LEN_W-1:0] tail_held;
  logic        [LEN_W-1:0] tail_started;
  logic                    read_drop;
  logic                    read_started;
  logic                    read_held;

  // ===========================================================================
  // Write side
  // ===========================================================================
  // A message takes its entry with its sop beat, so the arbiter can start it
  // before its last beat is in. The read point stays behind the write point
  // because later beats arrive on consecutive cycles with four slots each but
  // the last, and the first beat out spends a lane on the header.
  assign accept = valid_i && ready_q;
  assign push = accept && beat_i.sop;
  assign arrived_len = (beat_i.sop ? LEN_W'(1) : open_len_q) + LEN_W'(beat_i.count);

  assign beat_hdr = hdr_common_t'(beat_i.hdr[$bits(hdr_common_t)-1:0]);
  assign beat_control = '{
          relaxed: beat_hdr.relaxed,
          data: beat_hdr.mtype == DATA_TYPE,
          last: beat_hdr.last
      };

  always_comb begin
    open_d     = open_q;
    open_len_d = open_len_q;
    if (accept) begin
      open_d     = !beat_i.eop;
      open_len_d = arrived_len;
    end
  end

  assign push_entry = '{
          len: LEN_W'(beat_hdr.len) + LEN_W'(1),
          stamp: stamp_i,
          control: beat_control
      };

  assign wr_ptr_d = wr_ptr_q + PTR_W'(accept ? beat_i.count : '0);

  // ===========================================================================
  // Data ring banks
  // ===========================================================================
  // Slot n sits in bank n mod 4, so the four slots of a beat and the four of
  // a read window each fall in different banks. A write to the row being read
  // in the same cycle is forwarded, because the bank returns the old row.
  logic  [BANKS-1:0]            bank_we;
  logic  [BANKS-1:0][ROW_W-1:0] bank_waddr;
  slot_t [BANKS-1:0]            bank_wdata;
  logic  [BANKS-1:0][ROW_W-1:0] bank_raddr;
  slot_t [BANKS-1:0]            bank_rdata;
  logic  [BANKS-1:0]            forward_d;
  logic  [BANKS-1:0]            forward_q;
  slot_t [BANKS-1:0]            forward_data_q;
  slot_t [BANKS-1:0]            bank_out;

  // Banks below the pointer's own bank hold the slots of the next row
  logic  [BANKS-1:0]            write_wrap;

  assign write_wrap = (BANKS'(1) << wr_ptr_q[BANK_W-1:0]) - BANKS'(1);

  // Row of a bank's first slot at or after a ring position
  function automatic logic [ROW_W-1:0] bank_row(logic [IDX_W-1:0] position, int unsigned bank);
    bank_row = ROW_W'((position + IDX_W'(BANKS - 1 - bank)) >> BANK_W);
  endfunction

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_W-1:0] write_lane;
    logic [ ROW_W-1:0] row_idle;
    logic [ ROW_W-1:0] row_held;
    logic [ ROW_W-1:0] row_started;
    logic [ ROW_W-1:0] row_drop;

    assign write_lane = BANK_W'(bank) - wr_ptr_q[BANK_W-1:0];

    assign bank_we[bank]    = accept && ({1'b0, write_lane} < beat_i.count);
    assign bank_waddr[bank] = wr_ptr_q[IDX_W-1:BANK_W] + ROW_W'(write_wrap[bank]);
    assign bank_wdata[bank] = beat_i.slots[write_lane];

    // Rows and forwarding for every outcome of the arbiter, picked late
    assign row_idle    = bank_row(rd_ptr_q[IDX_W-1:0], bank);
    assign row_held    = bank_row(rd_held[IDX_W-1:0], bank);
    assign row_started = bank_row(rd_started[IDX_W-1:0], bank);
    assign row_drop    = bank_row(rd_drop[IDX_W-1:0], bank);

    always_comb begin
      unique case (1'b1)
        read_drop:    bank_raddr[bank] = row_drop;
        read_started: bank_raddr[bank] = row_started;
        read_held:    bank_raddr[bank] = row_held;
        default:      bank_raddr[bank] = row_idle;
      endcase
    end

    always_comb begin
      unique case (1'b1)
        read_drop:    forward_d[bank] = bank_we[bank] && bank_waddr[bank] == row_drop;
        read_started: forward_d[bank] = bank_we[bank] && bank_waddr[bank] == row_started;
        read_held:    forward_d[bank] = bank_we[bank] && bank_waddr[bank] == row_held;
        default:      forward_d[bank] = bank_we[bank] && bank_waddr[bank] == row_idle;
      endcase
    end

    pyl_ram_1r1w #(
        .DEPTH      (ROWS),
        .WIDTH      (SLOT_W),
        .BUFFER_BITS(DATA_DEPTH * SLOT_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (1'b1),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank])
    );

    always_ff @(posedge clk_i) begin
      forward_data_q[bank] <= bank_wdata[bank];
    end

    assign bank_out[bank] = forward_q[bank] ? forward_data_q[bank] : bank_rdata[bank];
  end

  // Window of four message slots from the read point. The data ring holds no
  // headers, so the head header is placed after the tail of the message in
  // progress and the ring slots after it move up one lane.
  slot_t [BEAT_SLOTS-1:0] ring_slots;

  for (genvar lane = 0; lane < BEAT_SLOTS; lane++) begin : g_window
    logic [BANK_W-1:0] bank_sel;
    assign bank_sel         = rd_ptr_q[BANK_W-1:0] + BANK_W'(lane);
    assign ring_slots[lane] = bank_out[bank_sel];
  end

  for (genvar lane = 0; lane < BEAT_SLOTS; lane++) begin : g_lane
    if (lane == 0) begin : g_first
      assign window_o[lane] = (tail_q == '0) ? head_slot : ring_slots[lane];
    end else begin : g_later
      always_comb begin
        if (LEN_W'(lane) < tail_q) begin
          window_o[lane] = ring_slots[lane];
        end else if (LEN_W'(lane) == tail_q) begin
          window_o[lane] = head_slot;
        end else begin
          window_o[lane] = ring_slots[lane-1];
        end
      end
    end
  end

  // ===========================================================================
  // Header FIFO
  // ===========================================================================
  assign head_slot = header_q[hdr_rd_q];

  always_ff @(posedge clk_i) begin
    if (push) begin
      header_q[hdr_wr_q] <= beat_i.hdr;
      entry_q[hdr_wr_q]  <= push_entry;
    end
  end

  logic stored;
  logic head_open;
  logic whole;
  logic visible;
  logic head_met;

  // Only the newest entry can be open. A head still arriving may start only
  // while ready_q promises its next beat, because the read point would pass
  // the write point after a missed beat.
  assign stored    = hdr_count_q != '0;
  assign head_open = open_q && hdr_count_q == HDR_CNT_W'(1);
  assign whole     = stored && !head_open;
  assign visible   = stored && (!head_open || ready_q);

  // The head entry is registered, with the next entry or the one being
  // pushed picked by a late pop, so that the arbiter starts from flops.
  logic   [HDR_IDX_W-1:0] next_index;
  entry_t                 stay_entry;
  entry_t                 next_entry;

  assign next_index = hdr_rd_q + HDR_IDX_W'(1);
  assign stay_entry = (push && hdr_wr_q == hdr_rd_q) ? push_entry : entry_q[hdr_rd_q];
  assign next_entry = (push && hdr_wr_q == next_index) ? push_entry : entry_q[next_index];
  assign head_d     = pop ? next_entry : stay_entry;

  // An NP or CPL entry leaves once every P message queued before it has
  // started, or at once when relaxed. The result is registered, so this
  // cycle's release counts. The count of released P messages only grows,
  // and a head once met stays met however long it waits.
  function automatic logic stamp_met(logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] gap;
    gap       = released_i - stamp;
    stamp_met = !gap[STAMP_W-1] || (release_i && gap == '1);
  endfunction

  if (ORDERED) begin : g_ordered
    logic stay_met;
    logic next_met;

    assign stay_met = (stored && met_q) || stamp_met(stay_entry.stamp);
    assign next_met = stamp_met(next_entry.stamp);
    assign met_d    = pop ? next_met : stay_met;
  end else begin : g_unordered
    assign met_d = 1'b1;
  end

  assign head_met = head_q.control.relaxed || met_q;

  // ===========================================================================
  // Session end drops
  // ===========================================================================
  // Messages accepted before the end and not started are counted out of the
  // head, each once it is whole, including one whose last beat is still to
  // come. After them, data chunks are dropped up to the chunk that ends their
  // transaction, because the chunk that opened it has left or was dropped.
  logic drop_ready;

  assign drop_ready = whole && !hold_i;
  assign drop       = drop_ready && (drop_count_q != '0 || (drop_data_q && head_q.control.data));
  assign pop        = start_i || drop;

  // A message offered but not taken at the end belongs to the ended session
  // however late it is taken, even after the next session is up, so it joins
  // the messages counted out when its first beat is taken.
  logic late_drop;

  always_comb begin
    offered_d = offered_q && !accept;
    if (session_end_i) begin
      offered_d = DROP_ALL && valid_i && beat_i.sop && !ready_q;
    end
  end

  assign late_drop = offered_q && accept;

  always_comb begin
    drop_count_d = drop_count_q + HDR_CNT_W'(late_drop);
    drop_data_d  = drop_data_q;
    if (drop && drop_count_q != '0) begin
      drop_count_d = drop_count_q + HDR_CNT_W'(late_drop) - HDR_CNT_W'(1);
    end else if (drop_ready && drop_data_q && (!head_q.control.data || head_q.control.last)) begin
      drop_data_d = 1'b0;
    end
    if (session_end_i) begin
      drop_count_d = DROP_ALL ? hdr_count_d : '0;
      drop_data_d  = DROP_DATA;
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================
  // Every outcome is computed from flops and picked by the arbiter's late
  // load and start. A drop never meets a load that moves this queue.

  assign advance_held    = taken_i;
  assign advance_started = taken_i + placed_i - ADV_W'(1);

  assign rd_held         = rd_ptr_q + PTR_W'(advance_held);
  assign rd_started      = rd_ptr_q + PTR_W'(advance_started);
  assign rd_drop         = rd_ptr_q + PTR_W'(head_q.len) - PTR_W'(1);

  assign tail_held       = tail_q - LEN_W'(taken_i);
  assign tail_started    = tail_q + head_q.len - LEN_W'(taken_i) - LEN_W'(placed_i);

  assign read_drop       = drop;
  assign read_started    = !drop && load_i && start_i;
  assign read_held       = !drop && load_i && !start_i;

  always_comb begin
    unique case (1'b1)
      read_drop:    rd_ptr_d = rd_drop;
      read_started: rd_ptr_d = rd_started;
      read_held:    rd_ptr_d = rd_held;
      default:      rd_ptr_d = rd_ptr_q;
    endcase
  end

  always_comb begin
    unique case (1'b1)
      read_started: tail_d = tail_started;
      read_held:    tail_d = tail_held;
      default:      tail_d = tail_q;
    endcase
  end

  assign hdr_count_d = hdr_count_q + HDR_CNT_W'(push) - HDR_CNT_W'(pop);

  // Room for a whole beat after this cycle, and for a header entry when the
  // next beat opens a message
  localparam logic [PTR_W-1:0] USED_MAX = PTR_W'(DATA_DEPTH - BEAT_SLOTS);

  logic [HDR_CNT_W-1:0] hdr_kept;
  logic                 fits_idle;
  logic                 fits_held;
  logic                 fits_started;
  logic                 fits_drop;
  logic                 data_fits;
  logic                 header_fits;

  assign fits_idle    = PTR_W'(wr_ptr_d - rd_ptr_q) <= USED_MAX;
  assign fits_held    = PTR_W'(wr_ptr_d - rd_held) <= USED_MAX;
  assign fits_started = PTR_W'(wr_ptr_d - rd_started) <= USED_MAX;
  assign fits_drop    = PTR_W'(wr_ptr_d - rd_drop) <= USED_MAX;

  always_comb begin
    unique case (1'b1)
      read_drop:    data_fits = fits_drop;
      read_started: data_fits = fits_started;
      read_held:    data_fits = fits_held;
      default:      data_fits = fits_idle;
    endcase
  end

  assign hdr_kept    = hdr_count_q + HDR_CNT_W'(push);
  assign header_fits = pop ? hdr_kept <= HDR_CNT_W'(HDR_DEPTH) : hdr_kept < HDR_CNT_W'(HDR_DEPTH);
  assign ready_d     = data_fits && (open_d || header_fits);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ready_q      <= 1'b0;
      open_q       <= 1'b0;
      open_len_q   <= '0;
      tail_q       <= '0;
      head_q       <= '0;
      met_q        <= 1'b0;
      hdr_wr_q     <= '0;
      hdr_rd_q     <= '0;
      hdr_count_q  <= '0;
      drop_count_q <= '0;
      drop_data_q  <= 1'b0;
      offered_q    <= 1'b0;
      forward_q    <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      ready_q      <= ready_d;
      open_q       <= open_d;
      open_len_q   <= open_len_d;
      tail_q       <= tail_d;
      head_q       <= head_d;
      met_q        <= met_d;
      hdr_wr_q     <= hdr_wr_q + HDR_IDX_W'(push);
      hdr_rd_q     <= hdr_rd_q + HDR_IDX_W'(pop);
      hdr_count_q  <= hdr_count_d;
      drop_count_q <= drop_count_d;
      drop_data_q  <= drop_data_d;
      offered_q    <= offered_d;
      forward_q    <= forward_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign ready_o = ready_q;
  assign pushed_o = push;
  assign head_valid_o = visible && drop_count_q == '0 && !drop_data_q && head_met;
  assign head_len_o = head_q.len;
  assign dropped_o = drop;

  assign pending_o = hdr_count_d != '0;
  assign busy_o = hdr_count_d != '0 && (drop_count_d != '0 || drop_data_d);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  localparam int unsigned HDR_W = $bits(hdr_common_t);

  slot_t                   open_slot;
  hdr_common_t             open_hdr;
  hdr_common_t             head_hdr;
  logic        [ADV_W-1:0] advance;
  control_t                head_control;
  logic                    unused_fields;

  assign open_slot = beat_i.sop ? beat_i.hdr : header_q[hdr_wr_q-HDR_IDX_W'(1)];
  assign open_hdr = hdr_common_t'(open_slot[HDR_W-1:0]);
  assign head_hdr = hdr_common_t'(head_slot[HDR_W-1:0]);
  assign advance = !load_i ? '0 : taken_i + (start_i ? placed_i : '0);
  assign head_control = '{
          relaxed: head_hdr.relaxed,
          data: head_hdr.mtype == DATA_TYPE,
          last: head_hdr.last
      };

  assign unused_fields = ^{beat_hdr.qos, beat_hdr.strb, beat_hdr.nbeats, beat_hdr.beat, beat_hdr.id,
                           beat_hdr.tag, open_slot[SLOT_W-1:HDR_W],
                           open_hdr[HDR_W-1:4], head_hdr};

  `PYL_ASSERT_HANDSHAKE(a_in, valid_i, ready_o, beat_i)
  `PYL_ASSERT(a_sop_order, accept |-> (beat_i.sop == !open_q))
  `PYL_ASSERT(
      a_count_range,
      accept |-> (beat_i.count <= SLOT_CNT_W'(BEAT_SLOTS) && (beat_i.sop || beat_i.count != '0)))
  `PYL_ASSERT(a_len_field,
              (accept && beat_i.eop) |-> (arrived_len == LEN_W'(open_hdr.len) + LEN_W'(1)))
  `PYL_ASSERT(a_len_max, accept |-> arrived_len <= LEN_W'(MSG_MAX))
  `PYL_ASSERT(a_beat_full, (accept && !beat_i.eop) |-> beat_i.count == SLOT_CNT_W'(BEAT_SLOTS))
  `PYL_ASSERT(a_open_offered, open_q |-> valid_i)
  `PYL_ASSERT(a_started_fed, (open_q && hdr_count_q == '0) |-> ready_q)
  `PYL_ASSERT(a_start_head, start_i |-> head_valid_o)
  `PYL_ASSERT(a_advance_held, PTR_W'(advance - ADV_W'(start_i)) <= wr_ptr_q - rd_ptr_q)
  `PYL_ASSERT(a_advance_start, advance != '0 |-> (start_i || tail_q != '0))
  `PYL_ASSERT(a_advance_tail, LEN_W'(advance) <= tail_q + (start_i ? head_q.len : '0))
  `PYL_ASSERT(a_start_after_tail, start_i |-> LEN_W'(advance) > tail_q)
  `PYL_ASSERT(a_start_loaded, start_i |-> load_i && placed_i != '0)
  `PYL_ASSERT(a_taken_tail, LEN_W'(taken_i) <= tail_q)
  `PYL_ASSERT(a_drop_still, drop |-> !(load_i && (start_i || taken_i != '0)))
  `PYL_ASSERT(a_head_entry, stored |-> head_q == entry_q[hdr_rd_q])
  `PYL_ASSERT(a_head_header, stored |-> head_q.control == head_control)
  `PYL_ASSERT(a_tail_hold, (tail_q != '0) == hold_i)
  `PYL_ASSERT(a_used_range, (wr_ptr_q - rd_ptr_q) <= PTR_W'(DATA_DEPTH))
  `PYL_ASSERT(a_hdr_range, hdr_count_q <= HDR_CNT_W'(HDR_DEPTH))
  `PYL_ASSERT(a_no_drop_on_start, !(start_i && drop))
  `PYL_ASSERT(a_offered_held, offered_q |-> valid_i && beat_i.sop)
  `PYL_ASSERT(a_drop_count_range, drop_count_q <= hdr_count_q)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {ready_o, head_valid_o, dropped_o})
  `PYL_COVER(c_forward, |forward_q)
  `PYL_COVER(c_drop, drop)
  `PYL_COVER(c_late_drop, late_drop)
  `PYL_COVER(c_offered_taken_late, late_drop && drop_count_q == '0)
  `PYL_COVER(c_header_after_tail, start_i && tail_q != '0)
  `PYL_COVER(c_start_open, start_i && head_open)
  `PYL_COVER(c_start_open_after_tail, start_i && head_open && tail_q != '0)
  `PYL_COVER(c_five_slot_push, accept && beat_i.sop && beat_i.count == SLOT_CNT_W'(BEAT_SLOTS))

endmodule
