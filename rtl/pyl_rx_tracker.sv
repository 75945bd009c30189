// =============================================================================
// pyl_rx_tracker.sv : Receive sequence tracker and flit buffer
// =============================================================================

`include "pyl_assert.svh"

module pyl_rx_tracker
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic restart_i,

    // Decoder verdicts
    input logic     flit_valid_i,
    input logic     flit_good_i,
    input rx_flit_t flit_i,

    // Link control
    input  logic    last_seq_valid_i,
    input  seq_t    last_seq_i,
    input  logic    nak_sent_i,
    input  seq_t    nak_sent_seq_i,
    input  logic    nak_timeout_i,
    output logic    nak_timer_run_o,
    output logic    nak_timer_restart_o,
    output seq_t    ack_seq_o,
    output logic    nak_valid_o,
    output seq_t    nak_seq_o,
    output credit_t credit_o,
    output logic    dup_o,
    output logic    lc_update_o,

    // Unpacker hand-off
    output logic     up_valid_o,
    input  logic     up_ready_i,
    output up_flit_t up_flit_o,
    output logic     bypass_open_o,
    output seq_t     bypass_seq_o,
    input  logic     bypass_taken_i,
    input  logic     up_done_i,

    output logic empty_o,
    output logic dup_event_o,
    output logic proto_drop_o,
    output logic busy_o
);

  // ===========================================================================
  // Buffer geometry
  // ===========================================================================
  localparam int unsigned ROWS = 4;
  localparam int unsigned ROW_IDX_W = 2;
  localparam int unsigned ROW_W = BEAT_W;
  localparam int unsigned ENTRY_W = ROWS * ROW_W;
  localparam int unsigned RAM_DEPTH = WINDOW * ROWS;
  localparam int unsigned RAM_ADDR_W = WIN_IDX_W + ROW_IDX_W;
  localparam int unsigned UP_W = $bits(up_flit_t);
  localparam int unsigned PAD_W = ENTRY_W - UP_W - SEQ_W;
  localparam int unsigned COUNT_W = WIN_IDX_W + 1;

  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS - 1);
  localparam seq_t SEQ_RESET = seq_t'(SEQ_MOD - 1);

  typedef logic [WINDOW-1:0] win_mask_t;
  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [COUNT_W-1:0] win_count_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  localparam win_count_t FULL_RUN = win_count_t'(WINDOW);

  // One buffer entry, row r in bits 512r+511:512r
  typedef struct packed {
    logic [PAD_W-1:0] pad;
    seq_t             seq;
    up_flit_t         flit;
  } rx_entry_t;

  // Lowest set bit, as a balanced tree of pairwise merges
  function automatic logic [WIN_IDX_W:0] find_first(win_mask_t bits);
    win_mask_t              any;
    win_idx_t  [WINDOW-1:0] index;
    any   = bits;
    index = '0;
    for (int level = 0; level < WIN_IDX_W; level++) begin
      for (int node = 0; node < (WINDOW >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] : (index[2*node+1] | win_idx_t'(1 << level));
        any[node]   = any[2*node] | any[2*node+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // One bit per index, decoded with compares rather than a shifter
  function automatic win_mask_t onehot(win_idx_t index);
    win_mask_t bits;
    for (int bit_index = 0; bit_index < WINDOW; bit_index++) begin
      bits[bit_index] = index == win_idx_t'(bit_index);
    end
    return bits;
  endfunction

  // Bits 0 to last set
  function automatic win_mask_t upto(win_idx_t last);
    return {WINDOW{1'b1}} >> ~last;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Window state, bit i of an offset mask is sequence base_q + i
  seq_t       ack_q;
  seq_t       ack_d;
  seq_t       base_q;
  seq_t       base_d;
  win_mask_t  rcvd_q;
  win_mask_t  rcvd_d;
  win_mask_t  seen_q;
  win_mask_t  seen_d;
  win_mask_t  naked_q;
  win_mask_t  naked_d;
  win_mask_t  held_q;
  win_mask_t  held_d;
  logic       run_valid_q;
  logic       run_valid_d;
  win_count_t run_len_q;
  win_count_t run_len_d;
  logic       dirty_q;
  logic       dirty_d;

  // Last sequence of a control flit
  logic       last_valid_q;
  logic       last_valid_d;
  seq_t       last_seq_q;
  seq_t       last_seq_d;

  // Presented NAK
  logic       nak_valid_q;
  logic       nak_valid_d;
  seq_t       nak_seq_q;
  seq_t       nak_seq_d;
  win_idx_t   nak_offset_q;
  win_idx_t   nak_offset_d;
  logic       nak_restart_q;
  logic       nak_restart_d;
  logic       nak_keep_q;
  logic       nak_keep_d;
  win_idx_t   keep_offset_q;
  win_idx_t   keep_offset_d;
  logic       late_mark_q;
  logic       late_mark_d;
  seq_t       late_seq_q;
  seq_t       late_seq_d;
  logic       lc_update_q;
  logic       lc_update_d;
  logic       nak_prev_q;
  seq_t       nak_prev_seq_q;
  logic       nak_moved;

  // Registered verdict
  logic       store_q;
  logic       store_d;
  win_idx_t   store_offset_q;
  win_idx_t   store_offset_d;
  win_idx_t   store_index_q;
  win_idx_t   store_index_d;
  logic       dup_q;
  logic       dup_d;
  logic       drop_q;
  logic       drop_d;

  // Buffer write
  logic       write_active_q;
  logic       write_active_d;
  row_idx_t   write_row_q;
  row_idx_t   write_row_d;
  win_idx_t   write_index_q;
  win_idx_t   write_index_d;

  // Buffer read and hand-off
  seq_t       fetch_q;
  seq_t       fetch_d;
  seq_t       free_q;
  seq_t       free_d;
  logic       read_active_q;
  logic       read_active_d;
  row_idx_t   read_row_q;
  row_idx_t   read_row_d;
  win_idx_t   read_index_q;
  win_idx_t   read_index_d;
  logic       capture_q;
  logic       capture_d;
  row_idx_t   capture_row_q;
  row_idx_t   capture_row_d;
  logic       stage_valid_q;
  logic       stage_valid_d;
  logic       bypass_open_q;
  logic       bypass_open_d;
  credit_t    credit_q;
  credit_t    credit_d;

  // ===========================================================================
  // Verdict classification
  // ===========================================================================
  hdr_t       hdr;
  win_idx_t   index;
  seq_t       offset;
  logic       payload_type;
  logic       reserved_type;
  logic       payload;
  logic       in_window;
  logic       behind;
  logic       held_hit;
  logic       store;

  assign hdr           = flit_i.hdr;
  assign index         = hdr.seq[WIN_IDX_W-1:0];
  assign offset        = hdr.seq - base_q;
  assign in_window     = offset[SEQ_W-1:WIN_IDX_W] == '0;
  assign behind        = &offset[SEQ_W-1:WIN_IDX_W];
  assign held_hit      = held_q[index];
  assign payload_type  = flit_valid_i & flit_good_i & ~restart_i & (hdr.ftype == FLIT_PAYLOAD);
  assign reserved_type = flit_valid_i & flit_good_i & ~restart_i & (hdr.ftype == FLIT_RSVD);
  assign payload       = payload_type & link_up_i;
  assign store         = payload & in_window & ~held_hit;

  always_comb begin
    store_d        = store;
    store_offset_d = offset[WIN_IDX_W-1:0];
    store_index_d  = index;
    dup_d          = payload & (behind | (in_window & held_hit));
    drop_d         = (payload & ~in_window & ~behind) | reserved_type;
  end

  // ===========================================================================
  // Window update
  // ===========================================================================
  win_count_t               shift;
  win_mask_t                store_bit;
  win_mask_t                store_seen;
  seq_t                     last_offset;
  logic                     last_apply;
  logic                     last_in_window;
  win_mask_t                last_seen;
  win_mask_t                nak_bit;
  logic                     nak_now;
  seq_t                     late_offset;
  logic                     late_hit;
  win_mask_t                late_bit;
  win_mask_t                keep_bit;
  seq_t                     sent_offset;
  logic                     sent_hit;
  logic                     sent_repeat;
  win_mask_t                rcvd_next;
  win_mask_t                naked_next;
  win_mask_t                eligible;
  logic       [WIN_IDX_W:0] run_find;
  logic       [WIN_IDX_W:0] nak_find;

  // ACK step, by the in-order run found last cycle or by an in-order store
  always_comb begin
    shift = '0;
    if (run_valid_q && (run_len_q != '0)) begin
      shift = run_len_q;
    end else if (store_q && (store_offset_q == '0)) begin
      shift = win_count_t'(1);
    end
  end

  assign store_bit      = store_q ? onehot(store_offset_q) : '0;
  assign store_seen     = store_q ? upto(store_offset_q) : '0;

  // Sequence of a control flit, held over an ACK step to keep it off the shifter
  assign last_apply     = last_valid_q & (shift == '0);
  assign last_offset    = last_seq_q - base_q;
  assign last_in_window = last_offset[SEQ_W-1:WIN_IDX_W] == '0;
  assign last_seen      = (last_apply && last_in_window) ? upto(last_offset[WIN_IDX_W-1:0]) : '0;

  // A sent NAK is marked at once when it is still the one presented. Otherwise the
  // presented NAK moved while the header was in flight, and the sent sequence is
  // marked a cycle later if that flit is still missing.
  assign nak_now        = nak_sent_i & nak_valid_q & (nak_sent_seq_i == nak_seq_q);
  assign nak_bit        = nak_now ? onehot(nak_offset_q) : '0;
  assign late_offset    = late_seq_q - base_q;
  assign late_hit       = late_mark_q & (late_offset[SEQ_W-1:WIN_IDX_W] == '0);
  assign late_bit       = late_hit ? (onehot(late_offset[WIN_IDX_W-1:0]) & seen_q & ~rcvd_q) : '0;
  assign rcvd_next      = rcvd_q | store_bit;

  // The restart of a NAK reaches the timer a cycle after its mark is set, so a timeout in
  // that cycle was decided without it. The timeout keeps that one mark.
  assign keep_bit       = nak_keep_q ? onehot(keep_offset_q) : '0;
  assign naked_next     = ((nak_timeout_i ? keep_bit : naked_q) | nak_bit | late_bit) & ~store_bit;

  // Oldest missing flit not yet NAKed
  assign eligible       = seen_q & ~rcvd_next & ~naked_next;
  assign nak_find       = find_first(eligible);

  // A NAK marked late is still unmarked in its report cycle, so it is held back from the
  // presented NAK until its mark lands
  assign sent_offset    = nak_sent_seq_i - base_q;
  assign sent_hit       = nak_sent_i & (sent_offset[SEQ_W-1:WIN_IDX_W] == '0);
  assign sent_repeat    = sent_hit & (sent_offset[WIN_IDX_W-1:0] == nak_find[WIN_IDX_W-1:0]);

  // In-order run length for the next ACK step
  assign run_find       = find_first(~rcvd_q);

  always_comb begin
    ack_d         = ack_q + seq_t'(shift);
    base_d        = base_q + seq_t'(shift);
    rcvd_d        = rcvd_next >> shift;
    naked_d       = naked_next >> shift;
    seen_d        = ((seen_q | store_seen) >> shift) | last_seen;

    run_valid_d   = shift == '0;
    run_len_d     = run_find[WIN_IDX_W] ? win_count_t'(run_find[WIN_IDX_W-1:0]) : FULL_RUN;
    dirty_d       = store_q | (shift != '0) | last_apply;
    last_valid_d  = (last_valid_q & ~last_apply) | (last_seq_valid_i & link_up_i);
    last_seq_d    = (last_seq_valid_i && link_up_i) ? last_seq_i : last_seq_q;

    nak_valid_d   = nak_find[WIN_IDX_W] & ~sent_repeat;
    nak_seq_d     = base_q + seq_t'(nak_find[WIN_IDX_W-1:0]);
    nak_offset_d  = nak_find[WIN_IDX_W-1:0] - win_idx_t'(shift);
    nak_restart_d = nak_sent_i;
    nak_keep_d    = nak_now & ~(store_q & (store_offset_q == nak_offset_q));
    keep_offset_d = nak_offset_q - win_idx_t'(shift);
    late_mark_d   = nak_sent_i & ~nak_now;
    late_seq_d    = nak_sent_i ? nak_sent_seq_i : late_seq_q;

    // A bypassed flit can be done in the cycle its store lands, so the free wins
    held_d        = held_q;
    if (store_q) begin
      held_d[store_index_q] = 1'b1;
    end
    if (up_done_i) begin
      held_d[free_q[WIN_IDX_W-1:0]] = 1'b0;
    end
  end

  // ===========================================================================
  // Buffer
  // ===========================================================================
  rx_entry_t                  write_entry;
  row_idx_t                   write_row;
  logic                       ram_we;
  logic      [RAM_ADDR_W-1:0] ram_waddr;
  logic      [     ROW_W-1:0] ram_wdata;
  logic                       ram_re;
  logic      [RAM_ADDR_W-1:0] ram_raddr;
  logic      [     ROW_W-1:0] ram_rdata;
  rx_entry_t                  read_entry;

  always_comb begin
    write_entry      = '0;
    write_entry.seq  = hdr.seq;
    write_entry.flit = '{slots: hdr.slots, first: hdr.first, payload: flit_i.payload};
  end

  // Row 0 in the verdict cycle, rows 1 to 3 while the decoder still holds the flit
  assign write_row = write_active_q ? write_row_q : '0;
  assign ram_we    = store | write_active_q;
  assign ram_waddr = write_active_q ? {write_index_q, write_row_q} : {index, row_idx_t'(0)};
  assign ram_wdata = write_entry[write_row*ROW_W+:ROW_W];

  pyl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    write_active_d = write_active_q;
    write_row_d    = write_row_q;
    write_index_d  = write_index_q;
    if (store) begin
      write_active_d = 1'b1;
      write_row_d    = row_idx_t'(1);
      write_index_d  = index;
    end else if (write_active_q) begin
      write_row_d = write_row_q + row_idx_t'(1);
      if (write_row_q == LAST_ROW) begin
        write_active_d = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Hand-off
  // ===========================================================================
  logic                       read_pending;
  logic                       read_start;
  logic                       stage_take;
  logic [ROWS-2:0][ROW_W-1:0] stage_q;

  // The last row is presented from the RAM output, which holds it until the next read
  assign stage_take = stage_valid_q & up_ready_i;
  assign read_pending = (fetch_q != base_q) & ~restart_i;
  assign read_start = read_pending & ~read_active_q & (~stage_valid_q | up_ready_i);
  assign ram_re = read_start | read_active_q;
  assign ram_raddr = read_start ? {fetch_q[WIN_IDX_W-1:0], row_idx_t'(0)} : {read_index_q, read_row_q};

  always_comb begin
    fetch_d       = fetch_q;
    read_active_d = read_active_q;
    read_row_d    = read_row_q;
    read_index_d  = read_index_q;
    stage_valid_d = stage_valid_q & ~stage_take;
    capture_d     = ram_re & (ram_raddr[ROW_IDX_W-1:0] != LAST_ROW);
    capture_row_d = ram_raddr[ROW_IDX_W-1:0];

    if (bypass_taken_i) begin
      fetch_d = fetch_q + seq_t'(1);
    end
    if (read_start) begin
      fetch_d       = fetch_q + seq_t'(1);
      read_active_d = 1'b1;
      read_row_d    = row_idx_t'(1);
      read_index_d  = fetch_q[WIN_IDX_W-1:0];
    end else if (read_active_q) begin
      read_row_d = read_row_q + row_idx_t'(1);
      if (read_row_q == LAST_ROW) begin
        read_active_d = 1'b0;
        stage_valid_d = 1'b1;
      end
    end

    free_d   = free_q + seq_t'(up_done_i);
    credit_d = credit_q + credit_t'(up_done_i);
  end

  // With nothing older waiting, the unpacker takes the next in-order flit straight from the
  // decoder in its verdict cycle and reports it a cycle later. That flit is stored as well.
  assign bypass_open_d = (fetch_d == base_d) & ~stage_valid_d & ~read_active_d
                       & ~held_d[base_d[WIN_IDX_W-1:0]];

  // Link control samples the ACK, NAK and credit a cycle after they move. A NAK change is
  // found against the NAK of the previous edge, which keeps the compare off the input paths.
  assign lc_update_d = (shift != '0) | up_done_i;
  assign nak_moved = (nak_valid_q != nak_prev_q) | (nak_valid_q & (nak_seq_q != nak_prev_seq_q));

  assign read_entry = rx_entry_t'({ram_rdata, stage_q});
  assign up_flit_o = read_entry.flit;
  assign up_valid_o = stage_valid_q;

  // Header fields for link control and the entry padding are not used here
  logic unused_fields;
  assign unused_fields = ^{hdr.pmsg, hdr.credit, hdr.nak, hdr.ack, read_entry.pad};

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q          <= SEQ_RESET;
      base_q         <= '0;
      rcvd_q         <= '0;
      seen_q         <= '0;
      naked_q        <= '0;
      held_q         <= '0;
      run_valid_q    <= 1'b1;
      run_len_q      <= '0;
      dirty_q        <= 1'b0;
      last_valid_q   <= 1'b0;
      last_seq_q     <= '0;
      nak_valid_q    <= 1'b0;
      nak_seq_q      <= '0;
      nak_offset_q   <= '0;
      nak_restart_q  <= 1'b0;
      nak_keep_q     <= 1'b0;
      keep_offset_q  <= '0;
      late_mark_q    <= 1'b0;
      late_seq_q     <= '0;
      lc_update_q    <= 1'b0;
      nak_prev_q     <= 1'b0;
      nak_prev_seq_q <= '0;
      store_q        <= 1'b0;
      store_offset_q <= '0;
      store_index_q  <= '0;
      dup_q          <= 1'b0;
      drop_q         <= 1'b0;
      write_active_q <= 1'b0;
      write_row_q    <= '0;
      write_index_q  <= '0;
      fetch_q        <= '0;
      free_q         <= '0;
      read_active_q  <= 1'b0;
      read_row_q     <= '0;
      read_index_q   <= '0;
      capture_q      <= 1'b0;
      capture_row_q  <= '0;
      stage_valid_q  <= 1'b0;
      bypass_open_q  <= 1'b1;
      credit_q       <= '0;
    end else if (restart_i) begin
      ack_q          <= SEQ_RESET;
      base_q         <= '0;
      rcvd_q         <= '0;
      seen_q         <= '0;
      naked_q        <= '0;
      held_q         <= '0;
      run_valid_q    <= 1'b1;
      run_len_q      <= '0;
      dirty_q        <= 1'b0;
      last_valid_q   <= 1'b0;
      nak_valid_q    <= 1'b0;
      nak_restart_q  <= 1'b0;
      nak_keep_q     <= 1'b0;
      late_mark_q    <= 1'b0;
      lc_update_q    <= 1'b1;
      nak_prev_q     <= 1'b0;
      store_q        <= 1'b0;
      dup_q          <= 1'b0;
      drop_q         <= 1'b0;
      write_active_q <= 1'b0;
      fetch_q        <= '0;
      free_q         <= '0;
      read_active_q  <= 1'b0;
      capture_q      <= 1'b0;
      stage_valid_q  <= 1'b0;
      bypass_open_q  <= 1'b1;
      credit_q       <= '0;
    end else begin
      ack_q          <= ack_d;
      base_q         <= base_d;
      rcvd_q         <= rcvd_d;
      seen_q         <= seen_d;
      naked_q        <= naked_d;
      held_q         <= held_d;
      run_valid_q    <= run_valid_d;
      run_len_q      <= run_len_d;
      dirty_q        <= dirty_d;
      last_valid_q   <= last_valid_d;
      last_seq_q     <= last_seq_d;
      nak_valid_q    <= nak_valid_d;
      nak_seq_q      <= nak_seq_d;
      nak_offset_q   <= nak_offset_d;
      nak_restart_q  <= nak_restart_d;
      nak_keep_q     <= nak_keep_d;
      keep_offset_q  <= keep_offset_d;
      late_mark_q    <= late_mark_d;
      late_seq_q     <= late_seq_d;
      lc_update_q    <= lc_update_d;
      nak_prev_q     <= nak_valid_q;
      nak_prev_seq_q <= nak_seq_q;
      store_q        <= store_d;
      store_offset_q <= store_offset_d;
      store_index_q  <= store_index_d;
      dup_q          <= dup_d;
      drop_q         <= drop_d;
      write_active_q <= write_active_d;
      write_row_q    <= write_row_d;
      write_index_q  <= write_index_d;
      fetch_q        <= fetch_d;
      free_q         <= free_d;
      read_active_q  <= read_active_d;
      read_row_q     <= read_row_d;
      read_index_q   <= read_index_d;
      capture_q      <= capture_d;
      capture_row_q  <= capture_row_d;
      stage_valid_q  <= stage_valid_d;
      bypass_open_q  <= bypass_open_d;
      credit_q       <= credit_d;
    end
  end

  // Staging rows, only read while stage_valid_q is set
  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      stage_q[capture_row_q] <= ram_rdata;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign ack_seq_o = ack_q;
  assign nak_valid_o = nak_valid_q;
  assign nak_seq_o = nak_seq_q;
  assign nak_timer_run_o = |naked_q;
  assign nak_timer_restart_o = nak_restart_q;
  assign credit_o = credit_q;
  assign dup_o = dup_q;
  assign lc_update_o = lc_update_q | dup_q | nak_moved;
  assign bypass_open_o = bypass_open_q;
  assign bypass_seq_o = base_q;
  assign dup_event_o = dup_q;
  assign proto_drop_o = drop_q;

  assign empty_o = ~|held_q & ~store_q & ~write_active_q & ~read_active_q & ~stage_valid_q;

  // Work in flight, or a pulse or an ACK step still to come
  assign busy_o = store_q | write_active_q | read_active_q | capture_q | stage_valid_q
                | dirty_q | last_valid_q | (run_valid_q & (run_len_q != '0))
                | dup_q | drop_q | nak_restart_q | late_mark_q | lc_update_q | nak_moved;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  seq_t     hand_q;
  logic     offer_q;
  logic     bypass_take;
  logic     bypass_take_q;
  logic     up_take;
  seq_t     up_seq;
  logic     up_behind;
  win_idx_t write_target;
  win_idx_t read_target;
  logic     nak_in_gap;
  logic     kept_q;
  seq_t     kept_seq_q;
  seq_t     kept_offset;
  win_idx_t kept_index;
  logic     kept_missing;

  // Sequence of the flit handed over, and the count handed over. A bypassed flit is
  // counted in its verdict cycle, where the unpacker takes it.
  assign bypass_take  = payload & (hdr.seq == base_q) & bypass_open_q & up_ready_i;
  assign up_take      = (up_valid_o & up_ready_i) | bypass_take;
  assign up_seq       = stage_valid_q ? read_entry.seq : hdr.seq;
  assign up_behind    = seq_t'(up_seq - base_q) >= seq_t'(SEQ_MOD - WINDOW);
  assign write_target = ram_waddr[RAM_ADDR_W-1:ROW_IDX_W];
  assign read_target  = ram_raddr[RAM_ADDR_W-1:ROW_IDX_W];
  assign nak_in_gap   = seen_q[nak_offset_q] & ~rcvd_q[nak_offset_q];
  assign kept_offset  = kept_seq_q - base_q;
  assign kept_index   = kept_offset[WIN_IDX_W-1:0];
  assign kept_missing = kept_q & (kept_offset < seq_t'(WINDOW)) & ~rcvd_next[kept_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_q        <= '0;
      offer_q       <= 1'b0;
      bypass_take_q <= 1'b0;
      kept_q        <= 1'b0;
      kept_seq_q    <= '0;
    end else begin
      offer_q       <= up_valid_o & ~up_ready_i & ~restart_i;
      bypass_take_q <= bypass_take;
      kept_q        <= nak_now & ~restart_i;
      kept_seq_q    <= nak_seq_q;
      if (restart_i) begin
        hand_q <= '0;
      end else if (up_take) begin
        hand_q <= hand_q + seq_t'(1);
      end
    end
  end

  // A restart withdraws the flit on offer. The flag is reset with the unit because the
  // gated clock may not tick while rst_ni is low.
  `PYL_ASSERT(up_hold, offer_q |-> up_valid_o)
  `PYL_ASSERT(up_stable, offer_q |-> $stable(up_flit_o))
  `PYL_ASSERT(up_order, up_take |-> (up_seq == hand_q))
  `PYL_ASSERT(up_in_order, up_take |-> (up_behind || (bypass_take && (up_seq == base_q))))
  `PYL_ASSERT(up_exclusive, !(up_valid_o && bypass_open_q))
  `PYL_ASSERT(
      bypass_open_now,
      bypass_open_q == ((fetch_q == base_q) & ~stage_valid_q & ~read_active_q & ~held_q[base_q[WIN_IDX_W-1:0]]))

  // The unpacker reports exactly the bypass that the open window allowed, and that flit
  // is stored as the next in order
  `PYL_ASSERT(bypass_report, bypass_taken_i == bypass_take_q)
  `PYL_ASSERT(bypass_stored, bypass_taken_i |-> (store_q && (store_offset_q == '0)))
  `PYL_ASSERT(store_free, store |-> !held_q[index])
  `PYL_ASSERT(write_own, (ram_we && held_q[write_target]) |-> (write_index_q == write_target))
  `PYL_ASSERT(read_held, ram_re |-> held_q[read_target])
  `PYL_ASSERT(credit_bound, up_done_i |-> (hand_q != free_q))
  `PYL_ASSERT(late_mark_missing, (late_bit & ~(seen_q & ~rcvd_q)) == '0)
  `PYL_ASSERT(nak_missing, nak_valid_q |-> nak_in_gap)
  `PYL_ASSERT(nak_seq, nak_valid_q |-> (nak_seq_q == seq_t'(base_q + seq_t'(nak_offset_q))))

  // Every sent NAK restarts the timer, and the one timeout that was decided before that
  // restart arrived leaves the mark standing. No mark is then cleared within the NAK
  // timeout of the NAK that set it.
  `PYL_ASSERT(nak_restart_sent, (nak_sent_i && !restart_i) |=> nak_timer_restart_o)
  `PYL_ASSERT(nak_mark_kept, (kept_missing && !restart_i) |-> naked_next[kept_index])
  `PYL_ASSERT(nak_keep_marked, (keep_bit & ~naked_q) == '0)
  `PYL_ASSERT(nak_late_held, (nak_valid_q && late_mark_q) |-> (nak_seq_q != late_seq_q))

  // Verdicts are at least four cycles apart, so the ACK never steps under a classification
  `PYL_ASSERT(verdict_aligned, flit_valid_i |-> (shift == '0))
  `PYL_ASSERT(nak_shift, nak_valid_d |-> (win_count_t'(nak_find[WIN_IDX_W-1:0]) >= shift))
  `PYL_ASSERT(ack_base, base_q == seq_t'(ack_q + seq_t'(1)))
  `PYL_ASSERT(rcvd_seen, (rcvd_q & ~seen_q) == '0)
  `PYL_ASSERT(naked_missing, (naked_q & (rcvd_q | ~seen_q)) == '0)
  `PYL_ASSERT(fetch_range, seq_t'(base_q - fetch_q) <= seq_t'(WINDOW))
  `PYL_ASSERT_KNOWN(up_valid_known, up_valid_o)
  `PYL_ASSERT_KNOWN(nak_known, {nak_valid_o, nak_seq_o, ack_seq_o, credit_o})
  `PYL_ASSERT_KNOWN(event_known, {dup_o, proto_drop_o, empty_o, busy_o})
  `PYL_COVER(bypass_taken, bypass_taken_i)
  `PYL_COVER(nak_marked_late, late_bit != '0)
  `PYL_COVER(nak_kept_on_timeout, nak_timeout_i && (keep_bit != '0))
  `PYL_COVER(stage_taken, stage_take)
  `PYL_COVER(long_run, shift > win_count_t'(1))
  // An in-order store steps the ACK by one, so the longest run step is the 63 held behind it
  `PYL_COVER(longest_run, shift == win_count_t'(WINDOW - 1))
`endif

endmodule
