// =============================================================================
// pyl_tl_rx_parser.sv : Receive slot stream parser and message checks
// =============================================================================

module pyl_tl_rx_parser
  import pyl_tl_pkg::*;
#(
    localparam int unsigned LEN_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot stream from the link
    input  logic [        DATA_W-1:0] rx_axis_tdata_i,
    input  logic [   AXIS_KEEP_W-1:0] rx_axis_tkeep_i,
    input  logic [AXIS_RX_USER_W-1:0] rx_axis_tuser_i,
    input  logic                      rx_axis_tlast_i,
    input  logic                      rx_axis_tvalid_i,
    output logic                      rx_axis_tready_o,

    input logic session_up_i,
    input logic session_end_i,

    // P queue
    output logic [SLOT_CNT_W-1:0]      p_wr_count_o,
    output logic [SLOT_CNT_W-1:0]      p_tail_count_o,
    output logic [BEAT_SLOTS-1:0][1:0] p_wr_source_o,
    output logic                       p_tail_end_o,
    output logic                       p_tail_drop_o,
    output logic                       p_txn_drop_o,
    output logic                       p_head_push_o,
    output logic                       p_head_end_o,
    output logic                       p_head_txn_end_o,
    input  logic                       p_head_room_i,

    // NP queue
    output logic [SLOT_CNT_W-1:0]      np_wr_count_o,
    output logic [SLOT_CNT_W-1:0]      np_tail_count_o,
    output logic [BEAT_SLOTS-1:0][1:0] np_wr_source_o,
    output logic                       np_tail_end_o,
    output logic                       np_tail_drop_o,
    output logic                       np_txn_drop_o,
    output logic                       np_head_push_o,
    output logic                       np_head_end_o,
    output logic                       np_head_txn_end_o,
    input  logic                       np_head_room_i,

    // Credits of dropped requests that the queues do not hold
    output logic             p_drop_hdr_o,
    output logic [LEN_W-1:0] p_drop_data_o,
    output logic             np_drop_hdr_o,
    output logic [LEN_W-1:0] np_drop_data_o,

    // Slots of the beat, and shared fields of a new message
    output slot_t [BEAT_SLOTS-1:0] rx_slots_o,
    output slot_t                  head_hdr_o,
    output logic  [           3:0] head_len_m1_o,
    output logic  [SLOT_CNT_W-1:0] head_count_o,
    output logic  [   STAMP_W-1:0] head_stamp_o,

    // Completions to the requester
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output msg_beat_t cpl_beat_o,

    // Control messages
    output logic        init_valid_o,
    output init_hdr_t   init_hdr_o,
    output logic        credit_valid_o,
    output credit_hdr_t credit_hdr_o,

    output logic p_received_o,
    output logic np_received_o,
    output logic [1:0] cpl_received_o,
    output logic no_session_o,
    output logic aborted_o,
    output logic malformed_o,
    output logic overdraw_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [1:0] {
    OPEN_NONE,
    OPEN_P,
    OPEN_NP,
    OPEN_CPL
  } open_e;

  typedef logic [2:0] pos_t;

  // Write in progress of one class
  typedef struct packed {
    logic                   valid;
    logic [TAG_FIELD_W-1:0] tag;
    logic [4:0]             next_beat;
  } write_t;

  // Three beats can enter in one cycle: the tail's full beat and last beat of
  // a completion longer than nine slots, which the requester drops, and the
  // first beat of the next completion
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned CPL_PUSH_MAX = 3;
  localparam int unsigned CPL_PTR_W = $clog2(CPL_DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================
  logic tready_q, tready_d;
  logic hold_valid_q, hold_valid_d;
  slot_t [BEAT_SLOTS-1:0] hold_slots_q;
  logic [BEAT_SLOTS-1:0] hold_start_q;
  pos_t hold_kept_q;
  pos_t hold_pos_q, hold_pos_d;

  // Open message, the one whose slots continue in the next beat
  logic open_valid_q, open_valid_d;
  open_e open_class_q, open_class_d;
  logic open_drop_q, open_drop_d;
  logic [LEN_W-1:0] open_left_q, open_left_d;
  logic open_write_q, open_write_d;
  logic open_last_q, open_last_d;
  logic [TAG_FIELD_W-1:0] open_tag_q, open_tag_d;
  logic [4:0] open_next_q, open_next_d;

  write_t p_write_q, p_write_d;
  write_t np_write_q, np_write_d;
  logic [STAMP_W-1:0] p_count_q, p_count_d;

  // Completion beats, the open completion's partial beat apart
  msg_beat_t partial_q, partial_d;
  msg_beat_t cpl_fifo_q[CPL_DEPTH];
  logic [CPL_PTR_W-1:0] cpl_wr_q;
  logic [CPL_PTR_W-1:0] cpl_rd_q;
  logic [CPL_PTR_W:0] cpl_used_q, cpl_used_d;

  logic p_received_q, np_received_q, cpl_received_q;
  logic no_session_q, aborted_q, malformed_q, overdraw_q;

  // ===========================================================================
  // Current beat
  // ===========================================================================
  logic fresh;
  logic cur_valid;
  slot_t [BEAT_SLOTS-1:0] cur_slots;
  logic [BEAT_SLOTS-1:0] cur_start;
  logic [BEAT_SLOTS-1:0] port_kept;
  pos_t port_kept_count;
  pos_t cur_kept;
  pos_t cur_pos;
  logic cur_abort;

  assign fresh = rx_axis_tvalid_i && tready_q;

  always_comb begin
    port_kept_count = '0;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      port_kept[slot] = rx_axis_tkeep_i[slot*SLOT_BYTES];
      if (port_kept[slot]) port_kept_count = pos_t'(slot + 1);
    end
  end

  // The ready is low while a beat is held, so the registered ready alone
  // steers the beat muxes and the port valid only qualifies them. The hold
  // flag stays off these wide muxes because it also drives busy_o.
  assign cur_valid = fresh || hold_valid_q;
  assign cur_slots = tready_q ? rx_axis_tdata_i : hold_slots_q;
  assign cur_start = tready_q ? rx_axis_tuser_i[BEAT_SLOTS-1:0] & port_kept : hold_start_q;
  assign cur_kept  = tready_q ? port_kept_count : hold_kept_q;
  assign cur_pos   = tready_q ? '0 : hold_pos_q;
  assign cur_abort = fresh && rx_axis_tuser_i[AXIS_ABORT_BIT];

  // First start at or after the position, and the start after it
  logic [BEAT_SLOTS-1:0] starts_ahead;
  logic has_head;
  logic more;
  pos_t head_pos;
  pos_t next_pos;

  always_comb begin
    head_pos = cur_kept;
    next_pos = cur_kept;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      starts_ahead[slot] = cur_valid && cur_start[slot] && pos_t'(slot) >= cur_pos;
    end
    for (int slot = BEAT_SLOTS - 1; slot >= 0; slot--) begin
      if (starts_ahead[slot]) head_pos = pos_t'(slot);
    end
    for (int slot = BEAT_SLOTS - 1; slot >= 0; slot--) begin
      if (starts_ahead[slot] && pos_t'(slot) > head_pos) next_pos = pos_t'(slot);
    end
  end

  assign has_head = starts_ahead != '0;
  assign more     = has_head && next_pos < cur_kept;

  // ===========================================================================
  // Tail of the open message
  // ===========================================================================
  pos_t tail_slots;
  logic tail_fits;
  logic open_live;
  logic killed;
  logic tail_end;
  logic tail_cont;
  logic tail_cut;
  logic tail_abort;
  pos_t tail_take;

  assign tail_slots = (has_head ? head_pos : cur_kept) - cur_pos;
  assign tail_fits  = LEN_W'(tail_slots) >= open_left_q;

  // A session end drops the open request or completion
  assign killed     = open_valid_q && !open_drop_q && open_class_q != OPEN_NONE && !session_up_i;
  assign open_live  = open_valid_q && !open_drop_q && !killed;
  assign tail_abort = cur_valid && open_valid_q && cur_abort;
  assign tail_end   = cur_valid && open_valid_q && !cur_abort && tail_fits;
  assign tail_cut   = cur_valid && open_valid_q && !cur_abort && !tail_fits && has_head;
  assign tail_cont  = cur_valid && open_valid_q && !cur_abort && !tail_fits && !has_head;
  assign tail_take  = tail_end ? pos_t'(open_left_q) : tail_slots;

  // Write in progress after the tail's commit
  write_t p_write_tail;
  write_t np_write_tail;
  logic   tail_p_done;

  always_comb begin
    p_write_tail  = p_write_q;
    np_write_tail = np_write_q;
    if (session_end_i) begin
      p_write_tail  = '0;
      np_write_tail = '0;
    end
    if (open_live && tail_end && open_write_q) begin
      if (open_class_q == OPEN_P) begin
        p_write_tail = '{valid: !open_last_q, tag: open_tag_q, next_beat: open_next_q};
      end
      if (open_class_q == OPEN_NP) begin
        np_write_tail = '{valid: !open_last_q, tag: open_tag_q, next_beat: open_next_q};
      end
    end
  end

  assign tail_p_done = open_live && tail_end && open_class_q == OPEN_P && open_last_q;

  // ===========================================================================
  // Header checks of every slot
  // ===========================================================================
  // Each slot is checked as if it were the header, and the head position only
  // selects the result, to keep the decode off the end of the start search
  typedef struct packed {
    logic p_wr;
    logic p_data;
    logic np_wr;
    logic np_data;
    logic np_rd;
    logic cpl_wr;
    logic cpl_rd;
    logic init;
    logic credit;
    logic [3:0] len;
    logic bad;
    logic open_match;
    logic p_held_match;
    logic np_held_match;
  } slot_check_t;

  slot_check_t [BEAT_SLOTS-1:0] slot_check;
  slot_check_t                  check;
  logic        [BEAT_SLOTS-1:0] head_onehot;

  for (genvar slot = 0; slot < BEAT_SLOTS; slot++) begin : g_check
    hdr_common_t field;
    req_hdr_t    request;
    logic        any_type;
    logic        single;
    logic        multi;

    assign field = hdr_common_t'(cur_slots[slot][$bits(hdr_common_t)-1:0]);
    assign request = req_hdr_t'(cur_slots[slot]);

    assign slot_check[slot].p_wr = field.mtype == MSG_P_WR;
    assign slot_check[slot].p_data = field.mtype == MSG_P_DATA;
    assign slot_check[slot].np_wr = field.mtype == MSG_NP_WR;
    assign slot_check[slot].np_data = field.mtype == MSG_NP_DATA;
    assign slot_check[slot].np_rd = field.mtype == MSG_NP_RD;
    assign slot_check[slot].cpl_wr = field.mtype == MSG_CPL_WR;
    assign slot_check[slot].cpl_rd = field.mtype == MSG_CPL_RD;
    assign slot_check[slot].init = field.mtype == MSG_INIT;
    assign slot_check[slot].credit = field.mtype == MSG_CREDIT;
    assign slot_check[slot].len = field.len;

    assign any_type = field.mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD,
                                          MSG_CPL_WR, MSG_CPL_RD, MSG_INIT, MSG_CREDIT};
    assign single = field.mtype inside {MSG_NP_RD, MSG_CPL_WR, MSG_INIT, MSG_CREDIT};
    assign multi = field.mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_CPL_RD};

    assign slot_check[slot].bad = !any_type || (single && field.len != '0)
        || (multi && field.len == '0)
        || (field.mtype inside {MSG_P_WR, MSG_NP_WR, MSG_NP_RD}
            && (request.size > 3'(SIZE_MAX) || request.burst == 2'd3));

    assign slot_check[slot].open_match = field.tag == open_tag_q && 5'(field.beat) == open_next_q;
    assign slot_check[slot].p_held_match = p_write_q.valid && field.tag == p_write_q.tag
        && 5'(field.beat) == p_write_q.next_beat;
    assign slot_check[slot].np_held_match = np_write_q.valid && field.tag == np_write_q.tag
        && 5'(field.beat) == np_write_q.next_beat;

    logic unused;
    assign unused = ^{field.qos, field.relaxed, field.strb, field.last, field.nbeats, field.id,
                      request.addr, request.prot, request.cache, request.axlen, request.common};
  end

  always_comb begin
    head_onehot = '0;
    check       = '0;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      head_onehot[slot] = starts_ahead[slot] && (starts_ahead & BEAT_SLOTS'((1 << slot) - 1)) == '0;
      if (head_onehot[slot]) check = check | slot_check[slot];
    end
  end

  // ===========================================================================
  // Header of a new message
  // ===========================================================================
  slot_t hdr_slot;
  hdr_common_t hdr;
  logic [LEN_W-1:0] head_len;
  pos_t head_slots;
  logic head_fits;
  logic head_cut;
  logic head_cont;
  logic is_p_wr, is_p_data, is_np_wr, is_np_data, is_np_rd;
  logic is_cpl_wr, is_cpl_rd, is_init, is_credit;
  logic is_p, is_np, is_cpl;
  logic p_tail_write;
  logic np_tail_write;
  logic p_write_valid;
  logic np_write_valid;
  logic p_continues;
  logic np_continues;
  logic bad_data;
  logic malformed;
  logic counted_malformed;
  logic head_txn_end;
  logic p_txn_drop;
  logic np_txn_drop;
  logic no_session;
  logic overdraw;
  logic accept;
  logic p_accept;
  logic np_accept;
  logic cpl_accept;
  logic [4:0] head_next_beat;
  logic [STAMP_W-1:0] p_count_tail;

  assign hdr_slot = cur_slots[head_pos[1:0]];
  assign hdr = hdr_common_t'(hdr_slot[$bits(hdr_common_t)-1:0]);
  assign head_len = LEN_W'(check.len) + 1'b1;
  assign head_slots = next_pos - head_pos;
  assign head_fits = LEN_W'(head_slots) > LEN_W'(check.len);
  assign head_cut = has_head && !head_fits && more;
  assign head_cont = has_head && !head_fits && !more;

  assign is_p_wr = check.p_wr;
  assign is_p_data = check.p_data;
  assign is_np_wr = check.np_wr;
  assign is_np_data = check.np_data;
  assign is_np_rd = check.np_rd;
  assign is_cpl_wr = check.cpl_wr;
  assign is_cpl_rd = check.cpl_rd;
  assign is_init = check.init;
  assign is_credit = check.credit;
  assign is_p = is_p_wr || is_p_data;
  assign is_np = is_np_wr || is_np_data || is_np_rd;
  assign is_cpl = is_cpl_wr || is_cpl_rd;

  // Write in progress as the tail leaves it, the same as the write state
  // above but built from the per-slot matches
  assign p_tail_write = open_live && tail_end && open_write_q && open_class_q == OPEN_P;
  assign np_tail_write = open_live && tail_end && open_write_q && open_class_q == OPEN_NP;
  assign p_write_valid = p_tail_write ? !open_last_q : !session_end_i && p_write_q.valid;
  assign np_write_valid = np_tail_write ? !open_last_q : !session_end_i && np_write_q.valid;
  assign p_continues = p_tail_write ? !open_last_q && check.open_match
      : !session_end_i && check.p_held_match;
  assign np_continues = np_tail_write ? !open_last_q && check.open_match
      : !session_end_i && check.np_held_match;

  assign bad_data = (is_p_data && !p_continues) || (is_np_data && !np_continues);
  assign malformed = check.bad || bad_data || head_cut;

  // While the session is down no write is in progress, so a data chunk of a
  // write dropped for the session counts with it as NO_SESSION. Only the
  // counters use it, so the queue write enables keep their timing.
  assign counted_malformed = check.bad || head_cut || (bad_data && session_up_i);

  // A new request of a class ends that class's incomplete write, which is
  // dropped whole. A read between the chunks of a non-posted write is taken
  // the same way, because it would otherwise publish the partial write.
  assign p_txn_drop = has_head && is_p_wr && p_write_valid;
  assign np_txn_drop = has_head && (is_np_wr || is_np_rd) && np_write_valid;

  assign head_txn_end = is_np_rd || hdr.last;
  assign head_next_beat = 5'(hdr.beat) + hdr.nbeats;

  assign no_session = has_head && !counted_malformed && (is_p || is_np || is_cpl) && !session_up_i;
  assign overdraw = has_head && !malformed && session_up_i
      && ((is_p && !p_head_room_i) || (is_np && !np_head_room_i));

  // Each class is accepted on its own terms, so the room checks of the
  // queues stay off the completion and control paths
  assign p_accept = has_head && !malformed && session_up_i && is_p && p_head_room_i;
  assign np_accept = has_head && !malformed && session_up_i && is_np && np_head_room_i;
  assign cpl_accept = has_head && !malformed && session_up_i && is_cpl;
  assign accept = p_accept || np_accept || cpl_accept
      || (has_head && !malformed && (is_init || is_credit));

  assign rx_slots_o = cur_slots;
  assign head_hdr_o = hdr_slot;
  assign head_len_m1_o = check.len;
  assign head_stamp_o = p_count_tail;

  // ===========================================================================
  // Queue writes
  // ===========================================================================
  pos_t p_tail_w, np_tail_w;
  pos_t p_head_w, np_head_w;
  pos_t head_data;

  assign head_data = head_fits ? pos_t'(check.len) : head_slots - 1'b1;
  assign head_count_o = SLOT_CNT_W'(head_data);

  assign p_tail_w = (open_live && open_class_q == OPEN_P && (tail_end || tail_cont) && !p_txn_drop)
      ? tail_take : '0;
  assign np_tail_w = (open_live && open_class_q == OPEN_NP && (tail_end || tail_cont) && !np_txn_drop)
      ? tail_take : '0;
  assign p_head_w = p_accept ? head_data : '0;
  assign np_head_w = np_accept ? head_data : '0;

  // Beat slot of each written slot, the tail first. Only these two-bit
  // selects pass through the queue's rotation, and the slots are muxed once.
  function automatic logic [BEAT_SLOTS-1:0][1:0] gather(pos_t from, pos_t tail_w, pos_t head_from);
    for (int index = 0; index < BEAT_SLOTS; index++) begin
      gather[index] = (pos_t'(index) < tail_w) ? 2'(from + pos_t'(index))
          : 2'(head_from + pos_t'(index) - tail_w);
    end
  endfunction

  assign p_wr_count_o    = SLOT_CNT_W'(p_tail_w + p_head_w);
  assign p_tail_count_o  = SLOT_CNT_W'(p_tail_w);
  assign p_wr_source_o   = gather(cur_pos, p_tail_w, head_pos + 1'b1);
  assign p_tail_end_o    = open_live && open_class_q == OPEN_P && tail_end;
  assign p_tail_drop_o   = open_live && open_class_q == OPEN_P && (tail_cut || tail_abort);
  assign p_txn_drop_o    = p_txn_drop;
  assign p_head_push_o   = p_accept;
  assign p_head_end_o    = head_fits;
  assign p_head_txn_end_o = hdr.last;

  assign np_wr_count_o    = SLOT_CNT_W'(np_tail_w + np_head_w);
  assign np_tail_count_o  = SLOT_CNT_W'(np_tail_w);
  assign np_wr_source_o   = gather(cur_pos, np_tail_w, head_pos + 1'b1);
  assign np_tail_end_o    = open_live && open_class_q == OPEN_NP && tail_end;
  assign np_tail_drop_o   = open_live && open_class_q == OPEN_NP && (tail_cut || tail_abort);
  assign np_txn_drop_o    = np_txn_drop;
  assign np_head_push_o   = np_accept;
  assign np_head_end_o    = head_fits;
  assign np_head_txn_end_o = head_txn_end;

  // ===========================================================================
  // Completion beats
  // ===========================================================================
  // Slots are packed into beats of four data slots behind the header. The
  // first beat of a completion of six to eight slots closes short, at the end
  // of the receive beat after which the rest fits in one beat, because the
  // requester takes one beat a cycle and the last receive beat must give it
  // one beat only. A completion cut short, by an abort beat, a cut or a
  // session end, is closed with an abort beat so the requester drops it.
  logic cpl_open;
  logic cpl_live;
  logic cpl_cut;
  logic cpl_tail;
  logic close_head;
  logic close_tail;
  pos_t partial_room;
  pos_t fill_take;
  pos_t rest_take;
  logic push_fill;
  logic push_rest;
  logic push_first;
  logic push_head;
  logic cpl_pop;
  msg_beat_t fill_beat;
  msg_beat_t rest_beat;
  msg_beat_t abort_beat;
  msg_beat_t first_beat;
  msg_beat_t head_beat;
  logic [1:0] push_count;

  function automatic slot_t [BEAT_SLOTS-1:0] shift(slot_t [BEAT_SLOTS-1:0] slots, logic [1:0] from);
    for (int index = 0; index < BEAT_SLOTS; index++) begin
      shift[index] = slots[from+2'(index)];
    end
  endfunction

  assign cpl_open = open_valid_q && !open_drop_q && open_class_q == OPEN_CPL;
  assign cpl_live = cpl_open && !killed;
  assign cpl_cut = cpl_open && (killed || tail_abort || tail_cut);
  assign cpl_tail = cpl_live && (tail_end || tail_cont) && tail_take != '0;
  assign partial_room = pos_t'(BEAT_SLOTS) - pos_t'(partial_q.count);
  assign fill_take = (tail_take < partial_room) ? tail_take : partial_room;
  assign rest_take = tail_take - fill_take;

  // Short first beat, closed at the header's receive beat or a later one
  assign close_head = check.len > 4'(BEAT_SLOTS)
      && LEN_W'(check.len) < LEN_W'(head_slots) + LEN_W'(BEAT_SLOTS);
  assign close_tail = tail_cont && partial_q.sop
      && LEN_W'(partial_q.count) + open_left_q > LEN_W'(BEAT_SLOTS)
      && open_left_q <= LEN_W'(tail_slots) + LEN_W'(BEAT_SLOTS);

  assign push_fill = cpl_tail
      && (fill_take == partial_room || (tail_end && rest_take == '0) || close_tail);
  assign push_rest = cpl_tail && tail_end && rest_take != '0;
  assign push_first = push_fill || cpl_cut;
  assign push_head = cpl_accept && (head_fits || close_head);

  always_comb begin
    fill_beat       = partial_q;
    fill_beat.count = SLOT_CNT_W'(pos_t'(partial_q.count) + fill_take);
    fill_beat.eop   = tail_end && rest_take == '0;
    for (int lane = 0; lane < BEAT_SLOTS; lane++) begin
      if (pos_t'(lane) >= pos_t'(partial_q.count) && pos_t'(lane) < pos_t'(fill_beat.count)) begin
        fill_beat.slots[lane] = cur_slots[2'(cur_pos+pos_t'(lane)-pos_t'(partial_q.count))];
      end
    end

    rest_beat        = '0;
    rest_beat.slots  = shift(cur_slots, 2'(cur_pos + fill_take));
    rest_beat.count  = SLOT_CNT_W'(rest_take);
    rest_beat.eop    = tail_end;

    // Beats without sop need a slot, which the requester discards
    abort_beat       = partial_q;
    abort_beat.eop   = 1'b1;
    abort_beat.abort = 1'b1;
    if (!partial_q.sop && partial_q.count == '0) abort_beat.count = SLOT_CNT_W'(1);

    first_beat      = cpl_cut ? abort_beat : fill_beat;

    head_beat       = '0;
    head_beat.hdr   = hdr_slot;
    head_beat.slots = shift(cur_slots, 2'(head_pos + 1'b1));
    head_beat.count = SLOT_CNT_W'(head_data);
    head_beat.sop   = 1'b1;
    head_beat.eop   = head_fits;
    head_beat.stamp = head_stamp_o;

    partial_d       = partial_q;
    if (cpl_cut || push_fill) partial_d = '0;
    if (cpl_tail && !push_fill) partial_d = fill_beat;
    if (cpl_tail && rest_take != '0 && !tail_end) partial_d = rest_beat;
    if (cpl_accept && !head_fits) partial_d = close_head ? '0 : head_beat;
  end

  assign push_count = 2'(push_first) + 2'(push_rest) + 2'(push_head);
  assign cpl_pop = cpl_used_q != '0 && cpl_ready_i;
  assign cpl_used_d = cpl_used_q + (CPL_PTR_W + 1)'(push_count) - (CPL_PTR_W + 1)'(cpl_pop);

  always_ff @(posedge clk_i) begin
    if (push_first) cpl_fifo_q[cpl_wr_q] <= first_beat;
    if (push_rest) cpl_fifo_q[cpl_wr_q+CPL_PTR_W'(push_first)] <= rest_beat;
    if (push_head) cpl_fifo_q[cpl_wr_q+CPL_PTR_W'(push_first)+CPL_PTR_W'(push_rest)] <= head_beat;
  end

  // ===========================================================================
  // Next open message
  // ===========================================================================
  always_comb begin
    open_valid_d = open_valid_q;
    open_class_d = open_class_q;
    open_drop_d  = open_drop_q || killed;
    open_left_d  = open_left_q;
    open_write_d = open_write_q;
    open_last_d  = open_last_q;
    open_tag_d   = open_tag_q;
    open_next_d  = open_next_q;

    if (tail_end || tail_cut || tail_abort) open_valid_d = 1'b0;
    if (tail_cont) open_left_d = open_left_q - LEN_W'(tail_slots);

    if (head_cont) begin
      open_valid_d = 1'b1;
      open_class_d = is_p ? OPEN_P : is_np ? OPEN_NP : is_cpl ? OPEN_CPL : OPEN_NONE;
      open_drop_d  = !accept;
      open_left_d  = head_len - LEN_W'(head_slots);
      open_write_d = is_p_wr || is_p_data || is_np_wr || is_np_data;
      open_last_d  = hdr.last;
      open_tag_d   = hdr.tag;
      open_next_d  = head_next_beat;
    end
  end

  // Writes in progress, the posted count and the stamps
  always_comb begin
    p_write_d  = p_write_tail;
    np_write_d = np_write_tail;
    if (p_txn_drop) p_write_d.valid = 1'b0;
    if (np_txn_drop) np_write_d.valid = 1'b0;
    if (p_accept && head_fits && (is_p_wr || is_p_data)) begin
      p_write_d = '{valid: !hdr.last, tag: hdr.tag, next_beat: head_next_beat};
    end
    if (np_accept && head_fits && (is_np_wr || is_np_data)) begin
      np_write_d = '{valid: !hdr.last, tag: hdr.tag, next_beat: head_next_beat};
    end
  end

  // The accept of a posted head comes late, so it picks a sum made ahead
  assign p_count_tail = tail_p_done ? p_count_q + 1'b1 : p_count_q;
  assign p_count_d    = (p_accept && head_fits && hdr.last) ? p_count_tail + 1'b1 : p_count_tail;

  // ===========================================================================
  // Credits of dropped requests
  // ===========================================================================
  // The queue frees what it holds of a cut or ended message, and these add
  // its slots that never reached the queue. A request dropped at its header
  // frees its header and LEN data credits, unless it found no room, because
  // the peer never had credit for it. Registered, since the room comes late.
  logic p_cut_drop, np_cut_drop;
  logic p_head_drop, np_head_drop;
  logic p_drop_hdr_q, np_drop_hdr_q;
  logic [LEN_W-1:0] p_drop_data_q, np_drop_data_q;

  assign p_cut_drop = open_live && open_class_q == OPEN_P
      && (tail_cut || tail_abort || (tail_end && p_txn_drop));
  assign np_cut_drop = open_live && open_class_q == OPEN_NP
      && (tail_cut || tail_abort || (tail_end && np_txn_drop));
  assign p_head_drop = has_head && malformed && session_up_i && is_p && p_head_room_i;
  assign np_head_drop = has_head && malformed && session_up_i && is_np && np_head_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_drop_hdr_q   <= 1'b0;
      p_drop_data_q  <= '0;
      np_drop_hdr_q  <= 1'b0;
      np_drop_data_q <= '0;
    end else begin
      p_drop_hdr_q   <= p_head_drop;
      p_drop_data_q  <= (p_cut_drop ? open_left_q : '0) + (p_head_drop ? LEN_W'(check.len) : '0);
      np_drop_hdr_q  <= np_head_drop;
      np_drop_data_q <= (np_cut_drop ? open_left_q : '0) + (np_head_drop ? LEN_W'(check.len) : '0);
    end
  end

  assign p_drop_hdr_o   = p_drop_hdr_q;
  assign p_drop_data_o  = p_drop_data_q;
  assign np_drop_hdr_o  = np_drop_hdr_q;
  assign np_drop_data_o = np_drop_data_q;

  `PYL_ASSERT(a_cut_drop_left, p_cut_drop || np_cut_drop |-> open_left_q != '0)

  // ===========================================================================
  // Beat hold and ready
  // ===========================================================================
  // A beat with several starts is held and taken one start a cycle. The ready
  // also drops while a fresh beat's completion beats might not fit, which
  // needs more than one beat waiting for the requester.
  assign hold_valid_d = cur_valid && more;
  assign hold_pos_d   = next_pos;
  assign tready_d     = !hold_valid_d && cpl_used_d <= (CPL_PTR_W + 1)'(CPL_DEPTH - CPL_PUSH_MAX);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q       <= 1'b0;
      hold_valid_q   <= 1'b0;
      hold_start_q   <= '0;
      hold_kept_q    <= '0;
      hold_pos_q     <= '0;
      open_valid_q   <= 1'b0;
      open_class_q   <= OPEN_NONE;
      open_drop_q    <= 1'b0;
      open_left_q    <= '0;
      open_write_q   <= 1'b0;
      open_last_q    <= 1'b0;
      open_tag_q     <= '0;
      open_next_q    <= '0;
      p_write_q      <= '0;
      np_write_q     <= '0;
      p_count_q      <= '0;
      partial_q      <= '0;
      cpl_wr_q       <= '0;
      cpl_rd_q       <= '0;
      cpl_used_q     <= '0;
      p_received_q   <= 1'b0;
      np_received_q  <= 1'b0;
      cpl_received_q <= 1'b0;
      no_session_q   <= 1'b0;
      aborted_q      <= 1'b0;
      malformed_q    <= 1'b0;
      overdraw_q     <= 1'b0;
    end else begin
      tready_q     <= tready_d;
      hold_valid_q <= hold_valid_d;
      hold_pos_q   <= hold_pos_d;
      if (fresh) begin
        hold_start_q <= cur_start;
        hold_kept_q  <= cur_kept;
      end
      open_valid_q <= open_valid_d;
      open_class_q <= open_class_d;
      open_drop_q <= open_drop_d;
      open_left_q <= open_left_d;
      open_write_q <= open_write_d;
      open_last_q <= open_last_d;
      open_tag_q <= open_tag_d;
      open_next_q <= open_next_d;
      p_write_q <= p_write_d;
      np_write_q <= np_write_d;
      p_count_q <= p_count_d;
      partial_q <= partial_d;
      cpl_wr_q <= cpl_wr_q + CPL_PTR_W'(push_count);
      cpl_rd_q <= cpl_rd_q + CPL_PTR_W'(cpl_pop);
      cpl_used_q <= cpl_used_d;
      p_received_q <= (open_live && open_class_q == OPEN_P && tail_end) || (p_accept && head_fits);
      np_received_q  <= (open_live && open_class_q == OPEN_NP && tail_end) || (np_accept && head_fits);
      cpl_received_q <= cpl_pop && cpl_beat_o.eop && !cpl_beat_o.abort;
      no_session_q <= killed || no_session;
      aborted_q <= open_live && tail_abort;
      malformed_q    <= (open_live && tail_cut) || (has_head && counted_malformed) || p_txn_drop
          || np_txn_drop;
      overdraw_q <= overdraw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh) hold_slots_q <= rx_axis_tdata_i;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign rx_axis_tready_o = tready_q;
  assign cpl_valid_o = cpl_used_q != '0;
  assign cpl_beat_o = cpl_fifo_q[cpl_rd_q];

  assign init_valid_o = has_head && is_init && !check.bad && !head_cut;
  assign init_hdr_o = init_hdr_t'(hdr_slot);
  assign credit_valid_o = has_head && is_credit && !check.bad && !head_cut;
  assign credit_hdr_o = credit_hdr_t'(hdr_slot);

  assign p_received_o = p_received_q;
  assign np_received_o = np_received_q;
  assign cpl_received_o = {1'b0, cpl_received_q};
  assign no_session_o = no_session_q;
  assign aborted_o = aborted_q;
  assign malformed_o = malformed_q;
  assign overdraw_o = overdraw_q;

  assign busy_o = hold_valid_q || cpl_used_q != '0 || p_received_q || np_received_q
      || cpl_received_q || no_session_q || aborted_q || malformed_q || overdraw_q;

  // tlast follows from the length fields, and the fields the parser does not
  // check travel on in the slots
  logic unused;
  assign unused = ^{rx_axis_tlast_i, hdr.qos, hdr.relaxed, hdr.strb, hdr.id, hdr.mtype, hdr.len};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_rx_axis, rx_axis_tvalid_i, rx_axis_tready_o, {
                        rx_axis_tdata_i, rx_axis_tkeep_i, rx_axis_tuser_i, rx_axis_tlast_i})
  `PYL_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_beat_o)
  `PYL_ASSERT(a_cpl_no_overflow, cpl_used_q <= (CPL_PTR_W + 1)'(CPL_DEPTH))
  `PYL_ASSERT(a_hold_no_fresh, hold_valid_q |-> !tready_q)
  `PYL_ASSERT(a_cpl_ready_high, cpl_valid_o |-> cpl_ready_i)
  `PYL_ASSERT(a_one_class_head, $onehot0({p_head_push_o, np_head_push_o, push_head, init_valid_o,
                                          credit_valid_o}))
  `PYL_ASSERT_KNOWN(a_known, {rx_axis_tready_o, cpl_valid_o, busy_o})
  `PYL_ASSERT(a_partial_short, partial_q.count < SLOT_CNT_W'(BEAT_SLOTS))
  `PYL_ASSERT(
      a_cpl_count,
      cpl_valid_o |-> cpl_beat_o.count <= SLOT_CNT_W'(BEAT_SLOTS) && (cpl_beat_o.sop || cpl_beat_o.count != '0))
  `PYL_ASSERT(a_cpl_abort_eop, cpl_valid_o && cpl_beat_o.abort |-> cpl_beat_o.eop)
  `PYL_ASSERT(
      a_short_cpl_one_close,
      push_rest && partial_q.sop |-> LEN_W'(partial_q.count) + open_left_q > LEN_W'(2 * BEAT_SLOTS))
  `PYL_COVER(c_three_pushes, push_first && push_rest && push_head)
  `PYL_COVER(c_close_head, push_head && close_head)
  `PYL_COVER(c_close_tail, push_fill && close_tail && fill_take != partial_room)
  `PYL_COVER(c_tail_and_head, push_first && push_head)
  `PYL_COVER(c_four_starts, fresh && rx_axis_tuser_i[BEAT_SLOTS-1:0] == '1)
  `PYL_COVER(c_cut, tail_cut)

endmodule
