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

    // Read and write completions to the requester
    output logic      rd_cpl_valid_o,
    input  logic      rd_cpl_ready_i,
    output msg_beat_t rd_cpl_beat_o,
    output logic      wr_cpl_valid_o,
    input  logic      wr_cpl_ready_i,
    output msg_beat_t wr_cpl_beat_o,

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
  typedef logic [BEAT_SLOTS-1:0] mask_t;

  // Write in progress of one class
  typedef struct packed {
    logic                   valid;
    logic [TAG_FIELD_W-1:0] tag;
    logic [4:0]             next_beat;
  } write_t;

  // ===========================================================================
  // State
  // ===========================================================================
  logic tready_q, tready_d;
  logic hold_valid_q, hold_valid_d;
  slot_t [BEAT_SLOTS-1:0] hold_slots_q;
  mask_t hold_start_q;
  pos_t hold_kept_q;
  mask_t hold_pending_q, hold_pending_d;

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

  logic p_received_q, np_received_q;
  logic no_session_q, aborted_q, malformed_q, overdraw_q;

  // ===========================================================================
  // Current beat
  // ===========================================================================
  logic fresh;
  slot_t [BEAT_SLOTS-1:0] cur_slots;
  mask_t cur_start;
  mask_t pending;
  mask_t port_kept;
  pos_t port_kept_count;
  pos_t cur_kept;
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
  assign cur_slots = tready_q ? rx_axis_tdata_i : hold_slots_q;
  assign cur_start = tready_q ? rx_axis_tuser_i[BEAT_SLOTS-1:0] & port_kept : hold_start_q;
  assign cur_kept  = tready_q ? port_kept_count : hold_kept_q;
  assign cur_abort = fresh && rx_axis_tuser_i[AXIS_ABORT_BIT];

  // A fresh beat has every start pending, a held one those not yet taken
  assign pending   = tready_q ? (rx_axis_tvalid_i ? cur_start : '0) : hold_pending_q;

  // Lowest set bit, the slots below a slot, and more than one bit set
  function automatic mask_t first_of(mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic mask_t lower(int slot);
    return mask_t'((1 << slot) - 1);
  endfunction

  function automatic logic several(mask_t mask);
    return (mask & (mask - 1'b1)) != '0;
  endfunction

  function automatic pos_t position(mask_t onehot);
    position = '0;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      if (onehot[slot]) position = position | pos_t'(slot);
    end
  endfunction

  // First start of the beat, which ends the tail
  logic any_start;
  pos_t first_pos;

  assign any_start = cur_start != '0;
  assign first_pos = position(first_of(cur_start));

  // ===========================================================================
  // Tail of the open message
  // ===========================================================================
  // Only a fresh beat has a tail. In a held beat the open message can belong
  // to a completion taken ahead of the beat's other starts.
  pos_t tail_slots;
  logic tail_fits;
  logic open_live;
  logic killed;
  logic tail_end;
  logic tail_cont;
  logic tail_cut;
  logic tail_abort;
  pos_t tail_take;

  assign tail_slots = any_start ? first_pos : cur_kept;
  assign tail_fits  = LEN_W'(tail_slots) >= open_left_q;

  // A session end drops the open request or completion
  assign killed     = open_valid_q && !open_drop_q && open_class_q != OPEN_NONE && !session_up_i;
  assign open_live  = open_valid_q && !open_drop_q && !killed;
  assign tail_abort = fresh && open_valid_q && cur_abort;
  assign tail_end   = fresh && open_valid_q && !cur_abort && tail_fits;
  assign tail_cut   = fresh && open_valid_q && !cur_abort && !tail_fits && any_start;
  assign tail_cont  = fresh && open_valid_q && !cur_abort && !tail_fits && !any_start;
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
  // Each slot is checked as if it were a header, with its span to the next
  // start of the beat, and the head choices only select the results, to keep
  // the decode off the end of the start search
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
    pos_t span;
    logic fits;
    logic cut;
    logic cont;
    logic open_match;
    logic p_held_match;
    logic np_held_match;
  } slot_check_t;

  slot_check_t [BEAT_SLOTS-1:0] slot_check;
  mask_t                        early_rd;
  mask_t                        early_wr;
  mask_t                        blocking;
  mask_t                        posted;
  mask_t                        posted_last;
  mask_t                        relaxed;

  for (genvar slot = 0; slot < BEAT_SLOTS; slot++) begin : g_check
    hdr_common_t field;
    req_hdr_t    request;
    logic        any_type;
    logic        single;
    logic        multi;
    pos_t        span_end;
    logic        last_start;
    logic        cut_by_start;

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

    // Span to the next start, processed or not, or to the end of the beat
    always_comb begin
      span_end   = cur_kept;
      last_start = 1'b1;
      for (int later = BEAT_SLOTS - 1; later > slot; later--) begin
        if (cur_start[later]) begin
          span_end   = pos_t'(later);
          last_start = 1'b0;
        end
      end
    end

    // A later start within the length cuts the message. This is the same as
    // a short span before a later start, without the subtract and compare.
    always_comb begin
      cut_by_start = 1'b0;
      for (int later = slot + 1; later < BEAT_SLOTS; later++) begin
        if (cur_start[later] && 4'(later - slot) <= field.len) cut_by_start = 1'b1;
      end
    end

    assign slot_check[slot].span = span_end - pos_t'(slot);
    assign slot_check[slot].fits = LEN_W'(slot_check[slot].span) > LEN_W'(field.len);
    assign slot_check[slot].cut  = cut_by_start;
    assign slot_check[slot].cont = !slot_check[slot].fits && last_start;

    `PYL_ASSERT(a_cut_span, cut_by_start == (!slot_check[slot].fits && !last_start))

    assign slot_check[slot].open_match = field.tag == open_tag_q && 5'(field.beat) == open_next_q;
    assign slot_check[slot].p_held_match = p_write_q.valid && field.tag == p_write_q.tag
        && 5'(field.beat) == p_write_q.next_beat;
    assign slot_check[slot].np_held_match = np_write_q.valid && field.tag == np_write_q.tag
        && 5'(field.beat) == np_write_q.next_beat;

    // Completions that pass the field checks can be taken ahead of the
    // beat's other starts, and posted writes that pass them hold back
    // completions that are not relaxed
    assign early_rd[slot] = slot_check[slot].cpl_rd && field.len != '0 && !cut_by_start;
    assign early_wr[slot] = slot_check[slot].cpl_wr && field.len == '0;
    assign posted[slot] = (slot_check[slot].p_wr || slot_check[slot].p_data)
        && !slot_check[slot].bad && !cut_by_start;
    assign posted_last[slot] = posted[slot] && field.last;
    assign blocking[slot] = slot_check[slot].init;
    assign relaxed[slot] = field.relaxed;

    logic unused;
    assign unused = ^{field.qos, field.strb, field.nbeats, field.id, request.addr,
                      request.prot, request.cache, request.axlen, request.common};
  end

  // ===========================================================================
  // Head choice
  // ===========================================================================
  // Each cycle takes at most one in-order head and one read and one write
  // completion ahead of it. The in-order head goes only once every pending
  // start before it is a completion taken in the same cycle. A completion
  // that is not relaxed waits for every posted write before it but the
  // in-order head taken with it, and no completion passes an init, whose
  // session end must reach the completions behind it.
  mask_t rd_pending;
  mask_t wr_pending;
  mask_t in_order;
  mask_t head_onehot;
  mask_t rd_onehot;
  mask_t wr_onehot;
  mask_t head_taken;
  mask_t posted_ahead;
  mask_t clear;
  mask_t after_head;
  logic  has_head;
  logic  rd_take;
  logic  wr_take;
  logic  rd_after_head;
  logic  wr_after_head;

  assign rd_pending = session_up_i ? pending & early_rd : '0;
  assign wr_pending = session_up_i ? pending & early_wr : '0;
  assign in_order = pending & ~rd_pending & ~wr_pending;
  assign head_onehot = first_of(in_order);
  assign rd_onehot = first_of(rd_pending);
  assign wr_onehot = first_of(wr_pending);

  // Each slot's conditions against the slots below it, so that the choices
  // are flat terms of the masks
  always_comb begin
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      head_taken[slot] = in_order[slot] && (in_order & lower(slot)) == '0 &&
          !several(rd_pending & lower(slot)) && !several(wr_pending & lower(slot));
    end
  end

  assign has_head = head_taken != '0;
  assign posted_ahead = pending & posted & ~head_taken;

  always_comb begin
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      clear[slot] = (pending & blocking & lower(slot)) == '0 &&
          (relaxed[slot] || (posted_ahead & lower(slot)) == '0);
      after_head[slot] = (head_taken & lower(slot)) != '0;
    end
  end

  assign rd_take = (rd_onehot & clear) != '0;
  assign wr_take = (wr_onehot & clear) != '0;
  assign rd_after_head = (rd_onehot & after_head) != '0;
  assign wr_after_head = (wr_onehot & after_head) != '0;

  // Results of the chosen slots
  slot_check_t       check;
  slot_check_t       rd_check;
  pos_t              head_pos;
  pos_t              rd_pos;
  logic        [1:0] wr_pos;

  always_comb begin
    check    = '0;
    rd_check = '0;
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      if (head_onehot[slot]) check = check | slot_check[slot];
      if (rd_onehot[slot]) rd_check = rd_check | slot_check[slot];
    end
  end

  assign head_pos = position(head_onehot);
  assign rd_pos   = position(rd_onehot);
  assign wr_pos   = 2'(position(wr_onehot));

  // ===========================================================================
  // Header of the in-order head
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
  logic [4:0] head_next_beat;
  logic [STAMP_W-1:0] p_count_tail;
  logic [STAMP_W-1:0] p_count_next;
  logic [STAMP_W-1:0] p_count_skip;
  logic head_p_done;

  assign hdr_slot = cur_slots[head_pos[1:0]];
  assign hdr = hdr_common_t'(hdr_slot[$bits(hdr_common_t)-1:0]);
  assign head_len = LEN_W'(check.len) + 1'b1;
  assign head_slots = check.span;
  assign head_fits = check.fits;
  assign head_cut = has_head && check.cut;
  assign head_cont = has_head && check.cont;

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

  // Posted writes that a relaxed completion passes, which the in-order head
  // takes in a later cycle. Its stamp counts those that end their transaction,
  // because only a peer that breaks the credits or the write order gets one
  // dropped, and a relaxed stamp is never read.
  mask_t posted_done;

  mask_t passes_done;

  always_comb begin
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      posted_done[slot] = posted_last[slot] && (slot_check[slot].p_wr || (p_tail_write
          ? !open_last_q && slot_check[slot].open_match
          : !session_end_i && slot_check[slot].p_held_match));
    end
    for (int slot = 0; slot < BEAT_SLOTS; slot++) begin
      passes_done[slot] = (posted_ahead & posted_done & lower(slot)) != '0;
    end
  end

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
  // queues stay off the completion and control paths. A completion that
  // passes its checks in session is always taken ahead, so the in-order head
  // never accepts one.
  assign p_accept = has_head && !malformed && session_up_i && is_p && p_head_room_i;
  assign np_accept = has_head && !malformed && session_up_i && is_np && np_head_room_i;
  assign accept = p_accept || np_accept || (has_head && !malformed && (is_init || is_credit));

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
  function automatic logic [BEAT_SLOTS-1:0][1:0] gather(pos_t tail_w, pos_t head_from);
    for (int index = 0; index < BEAT_SLOTS; index++) begin
      gather[index] = (pos_t'(index) < tail_w) ? 2'(index) : 2'(head_from + pos_t'(index) - tail_w);
    end
  endfunction

  assign p_wr_count_o    = SLOT_CNT_W'(p_tail_w + p_head_w);
  assign p_tail_count_o  = SLOT_CNT_W'(p_tail_w);
  assign p_wr_source_o   = gather(p_tail_w, head_pos + 1'b1);
  assign p_tail_end_o    = open_live && open_class_q == OPEN_P && tail_end;
  assign p_tail_drop_o   = open_live && open_class_q == OPEN_P && (tail_cut || tail_abort);
  assign p_txn_drop_o    = p_txn_drop;
  assign p_head_push_o   = p_accept;
  assign p_head_end_o    = head_fits;
  assign p_head_txn_end_o = hdr.last;

  assign np_wr_count_o    = SLOT_CNT_W'(np_tail_w + np_head_w);
  assign np_tail_count_o  = SLOT_CNT_W'(np_tail_w);
  assign np_wr_source_o   = gather(np_tail_w, head_pos + 1'b1);
  assign np_tail_end_o    = open_live && open_class_q == OPEN_NP && tail_end;
  assign np_tail_drop_o   = open_live && open_class_q == OPEN_NP && (tail_cut || tail_abort);
  assign np_txn_drop_o    = np_txn_drop;
  assign np_head_push_o   = np_accept;
  assign np_head_end_o    = head_fits;
  assign np_head_txn_end_o = head_txn_end;

  // ===========================================================================
  // Completions
  // ===========================================================================
  // A completion counts the posted head taken with it and the posted write it
  // passes. Only these data selects see the queue's room.
  slot_t rd_hdr_slot;
  hdr_common_t rd_hdr;
  logic rd_behind_done;
  logic rd_passed;
  logic [STAMP_W-1:0] rd_stamp;
  logic wr_behind_done;
  logic wr_passed;
  logic [STAMP_W-1:0] wr_stamp;
  logic cpl_open;
  logic cpl_room;
  logic [1:0] cpl_received;
  logic cpl_busy;

  assign rd_hdr_slot = cur_slots[rd_pos[1:0]];
  assign rd_hdr = hdr_common_t'(rd_hdr_slot[$bits(hdr_common_t)-1:0]);

  assign rd_behind_done = rd_after_head && head_p_done;
  assign rd_passed = (rd_onehot & passes_done) != '0;
  assign rd_stamp = (rd_behind_done && rd_passed) ? p_count_skip
      : (rd_behind_done || rd_passed) ? p_count_next : p_count_tail;

  assign wr_behind_done = wr_after_head && head_p_done;
  assign wr_passed = (wr_onehot & passes_done) != '0;
  assign wr_stamp = (wr_behind_done && wr_passed) ? p_count_skip
      : (wr_behind_done || wr_passed) ? p_count_next : p_count_tail;

  assign cpl_open = open_valid_q && !open_drop_q && open_class_q == OPEN_CPL;

  pyl_tl_rx_cpl u_cpl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fresh_i       (fresh),
      .slots_i       (cur_slots),
      .cpl_open_i    (cpl_open),
      .killed_i      (killed),
      .tail_end_i    (tail_end),
      .tail_cont_i   (tail_cont),
      .tail_cut_i    (tail_cut),
      .tail_abort_i  (tail_abort),
      .tail_slots_i  (tail_slots),
      .tail_take_i   (tail_take),
      .open_left_i   (open_left_q),
      .rd_take_i     (rd_take),
      .rd_pos_i      (rd_pos),
      .rd_hdr_i      (rd_hdr_slot),
      .rd_len_i      (rd_check.len),
      .rd_span_i     (rd_check.span),
      .rd_fits_i     (rd_check.fits),
      .rd_stamp_i    (rd_stamp),
      .wr_take_i     (wr_take),
      .wr_pos_i      (wr_pos),
      .wr_stamp_i    (wr_stamp),
      .rd_cpl_valid_o(rd_cpl_valid_o),
      .rd_cpl_ready_i(rd_cpl_ready_i),
      .rd_cpl_beat_o (rd_cpl_beat_o),
      .wr_cpl_valid_o(wr_cpl_valid_o),
      .wr_cpl_ready_i(wr_cpl_ready_i),
      .wr_cpl_beat_o (wr_cpl_beat_o),
      .room_o        (cpl_room),
      .cpl_received_o(cpl_received),
      .busy_o        (cpl_busy)
  );

  // ===========================================================================
  // Next open message
  // ===========================================================================
  // Only the beat's last start continues, and either the in-order head or
  // the read completion taken ahead opens it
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

    if (rd_take && rd_check.cont) begin
      open_valid_d = 1'b1;
      open_class_d = OPEN_CPL;
      open_drop_d  = 1'b0;
      open_left_d  = LEN_W'(rd_check.len) + 1'b1 - LEN_W'(rd_check.span);
      open_write_d = 1'b0;
      open_last_d  = rd_hdr.last;
      open_tag_d   = rd_hdr.tag;
      open_next_d  = 5'(rd_hdr.beat) + rd_hdr.nbeats;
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
  assign p_count_next = p_count_tail + 1'b1;
  assign p_count_skip = p_count_tail + STAMP_W'(2);
  assign head_p_done = p_accept && head_fits && hdr.last;
  assign p_count_d = head_p_done ? p_count_next : p_count_tail;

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
  // A beat is held while starts remain that this cycle did not take. The
  // ready also drops while a fresh beat's completion beats might not fit,
  // which needs more than one read completion beat waiting for the
  // requester.
  assign hold_pending_d = pending & ~head_taken & ~(rd_take ? rd_onehot : '0)
      & ~(wr_take ? wr_onehot : '0);
  assign hold_valid_d = hold_pending_d != '0;
  assign tready_d = !hold_valid_d && cpl_room;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q       <= 1'b0;
      hold_valid_q   <= 1'b0;
      hold_start_q   <= '0;
      hold_kept_q    <= '0;
      hold_pending_q <= '0;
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
      p_received_q   <= 1'b0;
      np_received_q  <= 1'b0;
      no_session_q   <= 1'b0;
      aborted_q      <= 1'b0;
      malformed_q    <= 1'b0;
      overdraw_q     <= 1'b0;
    end else begin
      tready_q       <= tready_d;
      hold_valid_q   <= hold_valid_d;
      hold_pending_q <= hold_pending_d;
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
      p_received_q <= (open_live && open_class_q == OPEN_P && tail_end) || (p_accept && head_fits);
      np_received_q  <= (open_live && open_class_q == OPEN_NP && tail_end) || (np_accept && head_fits);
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

  assign init_valid_o = has_head && is_init && !check.bad && !head_cut;
  assign init_hdr_o = init_hdr_t'(hdr_slot);
  assign credit_valid_o = has_head && is_credit && !check.bad && !head_cut;
  assign credit_hdr_o = credit_hdr_t'(hdr_slot);

  assign p_received_o = p_received_q;
  assign np_received_o = np_received_q;
  assign cpl_received_o = cpl_received;
  assign no_session_o = no_session_q;
  assign aborted_o = aborted_q;
  assign malformed_o = malformed_q;
  assign overdraw_o = overdraw_q;

  assign busy_o = hold_valid_q || cpl_busy || p_received_q || np_received_q || no_session_q
      || aborted_q || malformed_q || overdraw_q;

  // tlast follows from the length fields, and the fields the parser does not
  // check travel on in the slots
  logic unused;
  assign unused = ^{rx_axis_tlast_i, hdr.qos, hdr.relaxed, hdr.strb, hdr.id, hdr.mtype, hdr.len,
                    rd_hdr.qos, rd_hdr.relaxed, rd_hdr.strb, rd_hdr.id, rd_hdr.mtype, rd_hdr.len};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_rx_axis, rx_axis_tvalid_i, rx_axis_tready_o, {
                        rx_axis_tdata_i, rx_axis_tkeep_i, rx_axis_tuser_i, rx_axis_tlast_i})
  `PYL_ASSERT(a_hold_no_fresh, hold_valid_q |-> !tready_q)
  `PYL_ASSERT(a_one_class_head, $onehot0({p_head_push_o, np_head_push_o, init_valid_o,
                                          credit_valid_o}))
  `PYL_ASSERT(a_one_head_each, $onehot0(head_taken) && $onehot0(rd_onehot) && $onehot0(wr_onehot))
  `PYL_ASSERT(
      a_heads_apart,
      (head_taken & rd_onehot) == '0 && (head_taken & wr_onehot) == '0 && (rd_onehot & wr_onehot) == '0)
  `PYL_ASSERT(a_head_no_cpl, has_head && is_cpl |-> malformed || !session_up_i)
  `PYL_ASSERT(a_head_first, has_head |-> head_taken == head_onehot)
  `PYL_ASSERT(a_head_behind_rd, has_head && (rd_onehot & (head_onehot - 1'b1)) != '0 |-> rd_take)
  `PYL_ASSERT(a_head_behind_wr, has_head && (wr_onehot & (head_onehot - 1'b1)) != '0 |-> wr_take)
  `PYL_ASSERT(a_taken_pending, ((head_taken | rd_onehot | wr_onehot) & ~pending) == '0)
  `PYL_ASSERT(a_first_start_taken, pending != '0 |-> has_head || rd_take || wr_take)
  `PYL_ASSERT(a_tail_fresh, tail_end || tail_cont || tail_cut || tail_abort |-> fresh)
  `PYL_ASSERT(a_hold_open_cpl, hold_valid_q && open_valid_q |-> open_class_q == OPEN_CPL)
  `PYL_ASSERT(a_one_open, !(head_cont && rd_take && rd_check.cont))
  `PYL_ASSERT_KNOWN(a_known, {rx_axis_tready_o, rd_cpl_valid_o, wr_cpl_valid_o, busy_o})
  `PYL_COVER(c_four_starts, fresh && rx_axis_tuser_i[BEAT_SLOTS-1:0] == '1)
  `PYL_COVER(c_cut, tail_cut)
  `PYL_COVER(c_rd_behind_head, rd_take && rd_after_head)
  `PYL_COVER(c_wr_behind_posted, wr_take && wr_after_head && is_p && p_accept)
  `PYL_COVER(c_early_open_in_hold, hold_valid_q && open_valid_q)
  `PYL_COVER(c_relaxed_passes_posted, (rd_take && rd_passed) || (wr_take && wr_passed))

endmodule
