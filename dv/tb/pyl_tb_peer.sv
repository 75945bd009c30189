// =============================================================================
// pyl_tb_peer.sv : Flit-level link peer and PHY model
// =============================================================================

module pyl_tb_peer
  import pyl_pkg::*;
  import pyl_tb_fec_pkg::*;
#(
  parameter int unsigned LANE_READY_DELAY = 20,
  parameter int unsigned EIDLE_ACK_DELAY  = 8,
  parameter int unsigned WAKE_DELAY       = 40
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [LANES-1:0][LANE_W-1:0] phy_tx_data_i,
  input  lane_mask_t                   phy_tx_valid_i,
  output logic [LANES-1:0][LANE_W-1:0] phy_rx_data_o,
  output lane_mask_t                   phy_rx_valid_o,
  input  lane_mask_t                   phy_lane_en_i,
  output lane_mask_t                   phy_lane_ready_o,
  input  logic                         phy_eidle_req_i,
  output logic                         phy_eidle_ack_o
);

  // ===========================================================================
  // Types
  // ===========================================================================
  localparam logic [PMSG_W-1:0] PMSG_UNUSED = 4'd4;

  typedef enum int {
    PEER_INIT,
    PEER_UP
  } peer_state_e;

  typedef enum int {
    FAULT_DROP,
    FAULT_SINGLE,
    FAULT_UNCORR,
    FAULT_MISCORRECT
  } fault_e;

  typedef enum int {
    MATCH_PAYLOAD_SEQ,
    MATCH_CONTROL,
    MATCH_NUMBER
  } match_e;

  typedef struct {
    match_e      match;
    seq_t        seq;
    int unsigned number;
    fault_e      fault;
  } tx_fault_t;

  typedef struct packed {
    logic              start;
    logic [SLOT_W-1:0] data;
  } slot_t;

  typedef struct packed {
    logic [31:0]       epoch;
    logic              start;
    logic [SLOT_W-1:0] data;
  } out_slot_t;

  // One flit seen on a wire
  typedef struct packed {
    logic [63:0] start_cycle;
    logic [63:0] end_cycle;
    hdr_t        hdr;
    logic        is_new;
    logic        faulted;
    logic [3:0]  lanes;
  } flit_log_t;

  typedef struct packed {
    logic [63:0] cycle;
    seq_t        seq;
    logic        from_control;
  } gap_log_t;

  // ===========================================================================
  // Settings, written by the testbench
  // ===========================================================================
  int unsigned ack_bound_cycles = 16;
  int unsigned ack_bound_flits  = 4;
  int unsigned nak_timeout      = 256;
  int unsigned replay_timeout   = 1000;
  int unsigned init_period      = 128;
  int unsigned retrain_gap      = 32;
  bit          ack_hold         = 1'b0;
  bit          credit_hold      = 1'b0;
  bit          replay_hold      = 1'b0;
  bit          new_hold         = 1'b0;
  bit          nak_hold         = 1'b0;
  bit          report_now       = 1'b0;
  bit          width_hold       = 1'b0;
  bit          ignore_unseen    = 1'b0;
  int unsigned answer_delay     = 0;
  bit          check_dut_fec    = 1'b1;
  bit          check_phy        = 1'b1;
  bit          check_wire       = 1'b1;
  bit          verbose          = 1'b0;

  // ===========================================================================
  // Status, read by the testbench
  // ===========================================================================
  logic [63:0]      cycle;
  int unsigned      errors;
  string            first_error;
  peer_state_e      state;
  logic [63:0]      up_cycle;
  int unsigned      link_ups;
  flit_log_t        dut_log      [$];
  flit_log_t        peer_log     [$];
  gap_log_t         gap_log      [$];
  int unsigned      dut_sent     [int];
  int unsigned      dut_init_count;
  int unsigned      dut_retrain_msgs;
  int unsigned      dut_credit_reqs;
  int unsigned      stale_width_acks;
  int unsigned      dut_naks     [int];
  int unsigned      rx_dups;
  int unsigned      dut_new_total;
  int unsigned      tx_new_total;
  int unsigned      rx_discarded;
  int unsigned      dut_wire_lanes;
  int unsigned      tx_lanes;
  slot_t            rx_expect    [$];
  out_slot_t        out_expect   [$];
  logic [31:0]      out_epoch;
  logic [63:0]      eidle_req_cycle;
  int unsigned      eidle_req_count;
  int unsigned      miscorrections;
  int unsigned      miscorrect_codeword;
  int unsigned      miscorrect_first;
  int unsigned      miscorrect_second;
  bit               carrier_armed;
  seq_t             carrier_target;
  bit               carrier_lost;
  hdr_t             carrier_hdr;

  // ===========================================================================
  // Protocol state
  // ===========================================================================

  // Init handshake
  bit               seen;
  bit               init_answer;
  logic [63:0]      answer_at;
  int unsigned      init_timer;

  // Receive side
  seq_t             rx_ack;
  int unsigned      rx_horizon;
  bit               rx_held      [WINDOW];
  payload_t         rx_payload   [WINDOW];
  slot_idx_t        rx_slots     [WINDOW];
  slot_idx_t        rx_first     [WINDOW];
  bit               nak_sent     [WINDOW];
  logic [63:0]      nak_cycle    [WINDOW];
  seq_t             forced_nak   [$];
  credit_t          credit_ret;
  int unsigned      rx_msg_left;
  int unsigned      rx_discard   [int];

  // Reported link-control fields
  seq_t             reported_ack;
  credit_t          reported_credit;
  bit               dup_pending;
  bit               credit_answer;
  bit               progress;
  logic [63:0]      progress_cycle;
  int unsigned      flits_since_report;

  // Transmit side
  seq_t             tx_next;
  seq_t             tx_oldest;
  seq_t             tx_last_new;
  credit_t          tx_new_count;
  credit_t          dut_credit;
  payload_t         tx_store     [SEQ_MOD];
  slot_idx_t        tx_store_slots [SEQ_MOD];
  slot_idx_t        tx_store_first [SEQ_MOD];
  seq_t             replay_queue [$];
  logic [63:0]      replay_timer_start;
  slot_t            tx_slots     [$];
  logic [PMSG_W-1:0] pmsg_queue  [$];
  int unsigned      pmsg_lanes   [$];
  int unsigned      width_request;
  bit               request_tag;
  bit               answered;
  bit               answered_tag;
  logic [PMSG_W-1:0] held_requests [$];
  int unsigned      retrain_wait;
  flit_bits_t       raw_queue    [$];
  tx_fault_t        tx_faults    [$];

  // Wire tracking of the DUT transmitter
  seq_t             dut_wire_next;
  credit_t          dut_new_count;

  // Transmitter
  bit               tx_busy;
  flit_bits_t       tx_flit;
  bit               tx_drop;
  int unsigned      tx_cycle;
  int unsigned      tx_cycles;
  int unsigned      tx_flit_lanes;
  int unsigned      tx_switch_lanes;

  // Receiver framing
  bit               rx_busy;
  bit               rx_skip;
  lane_mask_t       rx_pattern;
  int unsigned      rx_lanes;
  int unsigned      rx_cycle;
  logic [63:0]      rx_start_cycle;
  flit_bits_t       rx_buf;

  // PHY control and drive values
  lane_mask_t                   ready_q;
  int unsigned                  ready_count [LANES];
  logic                         eidle_ack_q;
  logic                         eidle_req_q;
  int unsigned                  eidle_count;
  logic [LANES-1:0][LANE_W-1:0] drive_data;
  lane_mask_t                   drive_valid;
  logic [31:0]                  rand_state;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic void error(string text);
    if (!check_wire && text.substr(0, 2) == "DUT") return;
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 10) $display("peer: cycle %0d: %s", cycle, text);
  endfunction

  function automatic string describe(hdr_t hdr);
    return $sformatf("type %0d seq %0d ack %0d nak %0d credit %0d pmsg %0d first %0d slots %0d",
                     hdr.ftype, hdr.seq, hdr.ack, hdr.nak, hdr.credit, hdr.pmsg, hdr.first,
                     hdr.slots);
  endfunction

  function automatic int unsigned seq_dist(seq_t to, seq_t from);
    seq_t diff;
    diff = to - from;
    return int'(diff);
  endfunction

  function automatic int unsigned lanes_of(lane_mask_t pattern);
    case (pattern)
      8'hff:   return 8;
      8'h0f:   return 4;
      8'h03:   return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned width_lanes_of(width_e width);
    case (width)
      WIDTH_X8: return 8;
      WIDTH_X4: return 4;
      default:  return 2;
    endcase
  endfunction

  function automatic width_e lanes_width(int unsigned lanes);
    case (lanes)
      8:       return WIDTH_X8;
      4:       return WIDTH_X4;
      default: return WIDTH_X2;
    endcase
  endfunction

  function automatic logic [31:0] rand32();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned tx_outstanding();
    return seq_dist(tx_next, tx_oldest);
  endfunction

  function automatic int unsigned tx_credit();
    int unsigned used;
    used = int'(credit_t'(tx_new_count - dut_credit));
    return (used >= CREDITS_INIT) ? 0 : CREDITS_INIT - used;
  endfunction

  // ===========================================================================
  // Testbench tasks
  // ===========================================================================
  function automatic void seed(int unsigned value);
    rand_state = (value == 0) ? 32'h1234_5678 : value;
  endfunction

  // Message for the DUT, checked at its receive port
  function automatic void send_message(logic [SLOT_W-1:0] slots[$]);
    foreach (slots[k]) begin
      tx_slots.push_back({k == 0, slots[k]});
      out_expect.push_back({out_epoch, k == 0, slots[k]});
    end
  endfunction

  // Message accepted by the DUT, checked when the peer delivers it
  function automatic void expect_message(logic [SLOT_W-1:0] slots[$]);
    foreach (slots[k]) rx_expect.push_back({k == 0, slots[k]});
  endfunction

  function automatic void fault_payload(seq_t seq, fault_e fault);
    tx_faults.push_back('{MATCH_PAYLOAD_SEQ, seq, 0, fault});
  endfunction

  function automatic void drop_payload(seq_t seq);
    fault_payload(seq, FAULT_DROP);
  endfunction

  function automatic void miscorrect_payload(seq_t seq);
    fault_payload(seq, FAULT_MISCORRECT);
  endfunction

  function automatic void correctable_payload(seq_t seq);
    fault_payload(seq, FAULT_SINGLE);
  endfunction

  function automatic void uncorrectable_payload(seq_t seq);
    fault_payload(seq, FAULT_UNCORR);
  endfunction

  function automatic void drop_control();
    tx_faults.push_back('{MATCH_CONTROL, '0, 0, FAULT_DROP});
  endfunction

  // Flit number n from now, of any type, counting from 1
  function automatic void fault_flit_number(int unsigned number, fault_e fault);
    tx_faults.push_back('{MATCH_NUMBER, '0, peer_log.size() + number - 1, fault});
  endfunction

  function automatic void drop_flit_number(int unsigned number);
    fault_flit_number(number, FAULT_DROP);
  endfunction

  function automatic void uncorrectable_flit_number(int unsigned number);
    fault_flit_number(number, FAULT_UNCORR);
  endfunction

  // The first DUT flit whose ACK covers this peer flit is lost on the wire
  function automatic void lose_ack_carrier(seq_t seq);
    carrier_armed  = 1'b1;
    carrier_target = seq;
    carrier_lost   = 1'b0;
  endfunction

  function automatic bit is_up();
    return state == PEER_UP;
  endfunction

  // Treat the next receptions of a DUT payload flit as failed
  function automatic void discard_rx(seq_t seq, int unsigned count);
    rx_discard[int'(seq)] = count;
  endfunction

  function automatic void send_nak(seq_t seq);
    forced_nak.push_back(seq);
  endfunction

  // A power message with no effect on the peer state, switch_lanes aside
  function automatic void send_pmsg(logic [PMSG_W-1:0] pmsg, int unsigned switch_lanes = 0);
    pmsg_queue.push_back(pmsg);
    pmsg_lanes.push_back(switch_lanes);
  endfunction

  // New width request, its tag toggled from the previous one
  function automatic void request_width(int unsigned lanes);
    width_request = lanes;
    request_tag   = !request_tag;
    send_pmsg(pmsg_req(lanes_width(lanes), request_tag));
  endfunction

  function automatic void repeat_width_request();
    if (width_request != 0) send_pmsg(pmsg_req(lanes_width(width_request), request_tag));
  endfunction

  // Width requests of the DUT held by width_hold are answered now
  function automatic void release_width_answers();
    width_hold = 1'b0;
    while (held_requests.size() > 0) answer_width(held_requests.pop_front());
  endfunction

  // A copy of an earlier payload flit, for duplicate and window tests
  function automatic void send_raw_payload(seq_t seq, payload_t payload, slot_idx_t slots,
                                           slot_idx_t first);
    hdr_t hdr;
    hdr = make_hdr(FLIT_PAYLOAD, seq, reported_ack, '0, reported_credit, PMSG_NONE, first,
                   slots);
    raw_queue.push_back(build_flit(hdr, payload));
  endfunction

  function automatic void send_duplicate(seq_t seq);
    send_raw_payload(seq, tx_store[int'(seq)], tx_store_slots[int'(seq)],
                     tx_store_first[int'(seq)]);
  endfunction

  // The peer itself is reset: init flits without the seen bit follow
  function automatic void peer_reset();
    restart(1'b0);
    tx_slots.delete();
    out_epoch++;
  endfunction

  function automatic bit tx_idle();
    return tx_outstanding() == 0 && tx_slots.size() == 0 && replay_queue.size() == 0;
  endfunction

  // ===========================================================================
  // Link state
  // ===========================================================================
  function automatic void fresh_state();
    tx_next            = '0;
    tx_oldest          = '0;
    tx_last_new        = '1;
    tx_new_count       = '0;
    dut_credit         = '0;
    replay_queue.delete();
    forced_nak.delete();
    raw_queue.delete();
    rx_ack             = '1;
    rx_horizon         = 0;
    credit_ret         = '0;
    reported_ack       = '1;
    reported_credit    = '0;
    dup_pending        = 1'b0;
    credit_answer      = 1'b0;
    progress           = 1'b0;
    flits_since_report = 0;
    retrain_wait       = 0;
    width_request      = 0;
    request_tag        = 1'b1;
    answered           = 1'b0;
    answered_tag       = 1'b0;
    held_requests.delete();
    for (int i = 0; i < WINDOW; i++) begin
      rx_held[i]  = 1'b0;
      nak_sent[i] = 1'b0;
    end
  endfunction

  function automatic void go_up();
    state    = PEER_UP;
    up_cycle = cycle;
    link_ups++;
    fresh_state();
  endfunction

  // Restart after a reset of either end
  function automatic void restart(bit keep_seen);
    state       = PEER_INIT;
    seen        = keep_seen;
    init_answer = 1'b0;
    init_timer  = 0;
    tx_switch_lanes = 2;
    pmsg_queue.delete();
    pmsg_lanes.delete();
    fresh_state();

    // Cut message from the DUT
    for (int k = 0; k < rx_msg_left && rx_expect.size() > 0; k++) void'(rx_expect.pop_front());
    rx_msg_left = 0;
  endfunction

  // ===========================================================================
  // Receive processing
  // ===========================================================================
  function automatic void link_fields(hdr_t hdr);
    int unsigned span;
    int unsigned ahead;
    int unsigned used;
    seq_t        nak_seq;
    bit          queued;

    // ACK
    span  = tx_outstanding();
    ahead = seq_dist(hdr.ack, tx_oldest);
    if (ahead < span) begin
      tx_oldest = hdr.ack + 1'b1;
      replay_timer_start = cycle;
      for (int i = replay_queue.size() - 1; i >= 0; i--) begin
        if (seq_dist(replay_queue[i], tx_oldest) >= tx_outstanding()) replay_queue.delete(i);
      end
    end else if (hdr.ack != seq_t'(tx_oldest - 1'b1)) begin
      error($sformatf("DUT ACK %0d outside [%0d, %0d]", hdr.ack, seq_t'(tx_oldest - 1'b1),
                      seq_t'(tx_next - 1'b1)));
    end

    // Credit
    used = int'(credit_t'(tx_new_count - hdr.credit));
    if (used > CREDITS_INIT) begin
      error($sformatf("DUT credit count %0d exceeds the %0d new flits sent", hdr.credit,
                      tx_new_count));
    end else begin
      dut_credit = hdr.credit;
    end

    // NAK, relative to the ACK of its own header
    if (hdr.nak != 0) begin
      nak_seq = hdr.ack + seq_t'(hdr.nak);
      if (!dut_naks.exists(int'(nak_seq))) dut_naks[int'(nak_seq)] = 0;
      dut_naks[int'(nak_seq)]++;
      if (seq_dist(nak_seq, tx_oldest) < tx_outstanding()) begin
        queued = 1'b0;
        foreach (replay_queue[i]) if (replay_queue[i] == nak_seq) queued = 1'b1;
        if (!queued) replay_queue.push_back(nak_seq);
      end
    end

    // Power message
    if (pmsg_is_req(hdr.pmsg)) begin
      if (width_hold) held_requests.push_back(hdr.pmsg);
      else answer_width(hdr.pmsg);
    end else if (pmsg_is_ack(hdr.pmsg)) begin
      if (width_request != 0 && width_lanes_of(pmsg_width(hdr.pmsg)) == width_request &&
          pmsg_tag(hdr.pmsg) == request_tag) begin
        tx_switch_lanes = width_request;
        width_request   = 0;
      end else begin
        stale_width_acks++;
      end
    end
    case (hdr.pmsg)
      PMSG_RETRAIN: begin
        dut_retrain_msgs++;
        retrain_wait = retrain_gap;
      end
      PMSG_CREDIT_REQ: begin
        dut_credit_reqs++;
        credit_answer = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // Responder side of the width negotiation
  function automatic void answer_width(logic [PMSG_W-1:0] code);
    int unsigned lanes;
    bit          tag;
    lanes = width_lanes_of(pmsg_width(code));
    tag   = pmsg_tag(code);

    // Repeat of the request answered last
    if (answered && tag == answered_tag) begin
      send_pmsg(pmsg_ack(pmsg_width(code), tag));
      return;
    end

    // Crossing requests, the narrower wins
    if (width_request != 0) begin
      if (lanes > width_request) return;
      if (lanes < width_request) width_request = 0;
    end
    answered     = 1'b1;
    answered_tag = tag;
    send_pmsg(pmsg_ack(pmsg_width(code), tag), lanes);
  endfunction

  function automatic void see_sequence(seq_t seq, bit from_control);
    int unsigned ahead;
    ahead = seq_dist(seq, rx_ack);
    if (ahead >= 1 && ahead <= WINDOW && ahead > rx_horizon) begin
      if (ahead > rx_horizon + 1 || !rx_held[int'(seq) % WINDOW]) begin
        gap_log.push_back({cycle, seq, from_control});
      end
      rx_horizon = ahead;
    end
  endfunction

  function automatic void unpack(payload_t payload, slot_idx_t slots, slot_idx_t first, seq_t seq);
    logic [SLOT_W-1:0] data;
    logic              start;
    int unsigned       parsed_first;
    slot_t             expected;
    parsed_first = NO_FIRST;
    for (int k = 0; k < slots; k++) begin
      data  = payload[SLOT_W*k+:SLOT_W];
      start = (rx_msg_left == 0);
      if (start) begin
        rx_msg_left = int'(data[3:0]) + 1;
        if (parsed_first == NO_FIRST) parsed_first = k;
      end
      if (rx_expect.size() == 0) begin
        error($sformatf("slot %0d of DUT flit %0d was never sent", k, seq));
      end else begin
        expected = rx_expect.pop_front();
        if (expected.data !== data || expected.start != start)
          error($sformatf("slot %0d of DUT flit %0d differs from the sent slot", k, seq));
      end
      rx_msg_left--;
    end
    if (int'(first) != parsed_first) begin
      error($sformatf("DUT flit %0d has first-message offset %0d, parse gives %0d", seq, first,
                      parsed_first));
    end
  endfunction

  function automatic void deliver();
    int unsigned index;
    index = (int'(rx_ack) + 1) % WINDOW;
    while (rx_held[index]) begin
      unpack(rx_payload[index], rx_slots[index], rx_first[index], rx_ack + 1'b1);
      rx_held[index]  = 1'b0;
      nak_sent[index] = 1'b0;
      rx_ack++;
      credit_ret++;
      if (rx_horizon > 0) rx_horizon--;
      index = (int'(rx_ack) + 1) % WINDOW;
    end
  endfunction

  function automatic void on_payload(hdr_t hdr, payload_t payload, int unsigned lanes);
    int unsigned ahead;
    int unsigned behind;
    int unsigned index;

    if (state != PEER_UP) return;
    if (rx_discard.exists(int'(hdr.seq)) && rx_discard[int'(hdr.seq)] > 0) begin
      rx_discard[int'(hdr.seq)]--;
      rx_discarded++;
      return;
    end
    flits_since_report++;

    ahead  = seq_dist(hdr.seq, rx_ack);
    behind = seq_dist(rx_ack, hdr.seq);
    index  = int'(hdr.seq) % WINDOW;
    if (ahead >= 1 && ahead <= WINDOW) begin
      if (rx_held[index]) begin
        rx_dups++;
        dup_pending = 1'b1;
      end else begin
        rx_held[index]    = 1'b1;
        rx_payload[index] = payload;
        rx_slots[index]   = hdr.slots;
        rx_first[index]   = hdr.first;
        see_sequence(hdr.seq, 1'b0);
      end
    end else if (behind < WINDOW) begin
      rx_dups++;
      dup_pending = 1'b1;
    end else begin
      error($sformatf("DUT payload flit %0d outside the window after ACK %0d", hdr.seq, rx_ack));
    end
    link_fields(hdr);
    deliver();
  endfunction

  function automatic void on_control(hdr_t hdr);
    if (state != PEER_UP) return;
    see_sequence(hdr.seq, 1'b1);
    link_fields(hdr);
  endfunction

  function automatic void on_init(hdr_t hdr);
    bit init_seen;
    bit init_up;
    init_seen = hdr.pmsg[INIT_SEEN_BIT];
    init_up   = hdr.pmsg[INIT_UP_BIT];
    dut_init_count++;
    if (!init_up) begin
      dut_wire_next = '0;
      dut_new_count = '0;
    end

    // Lost on the channel
    if (ignore_unseen && !init_seen) return;
    answer_at = cycle + answer_delay;
    if (state == PEER_INIT) begin
      seen = 1'b1;
      if (init_seen) begin
        go_up();
        if (!init_up) init_answer = 1'b1;
      end
    end else if (!init_seen) begin
      restart(1'b1);
    end else if (!init_up) begin
      init_answer = 1'b1;
    end
  endfunction

  // Checks that hold on the wire whatever the peer state
  function automatic bit wire_checks(hdr_t hdr, flit_bits_t flit, int unsigned lanes);
    payload_t payload;
    bit       is_new;
    payload = flit_payload(flit);
    is_new  = 1'b0;
    case (hdr.ftype)
      FLIT_INIT: begin
        if (lanes != 2) error($sformatf("DUT init flit at x%0d", lanes));
        if (hdr.seq != 0 || hdr.ack != 0 || hdr.nak != 0 || hdr.credit != 0 ||
            hdr.pmsg[3:2] != 0 || hdr.first != NO_FIRST || hdr.slots != 0 || payload != '0)
          error($sformatf("DUT init flit header %h or payload not as specified", hdr));
      end
      FLIT_CONTROL: begin
        if (hdr.pmsg == PMSG_UNUSED) error("DUT control flit with the unused power message 4");
        if (hdr.first != NO_FIRST || hdr.slots != 0 || payload != '0)
          error($sformatf("DUT control flit header %h or payload not as specified", hdr));
        if (hdr.seq != seq_t'(dut_wire_next - 1'b1))
          error($sformatf("DUT control flit sequence %0d, last new payload flit was %0d",
                          hdr.seq, seq_t'(dut_wire_next - 1'b1)));
      end
      FLIT_PAYLOAD: begin
        if (hdr.pmsg == PMSG_UNUSED) error("DUT payload flit with the unused power message 4");
        if (hdr.slots == 0 || hdr.slots > SLOTS)
          error($sformatf("DUT payload flit %0d with slot count %0d", hdr.seq, hdr.slots));
        else if ((payload >> (SLOT_W * hdr.slots)) != '0)
          error($sformatf("DUT payload flit %0d has nonzero unused slots", hdr.seq));
        if (seq_dist(hdr.seq, dut_wire_next) < WINDOW) begin
          if (hdr.seq != dut_wire_next)
            error($sformatf("DUT payload flit %0d skips new flit %0d", hdr.seq, dut_wire_next));
          dut_wire_next = hdr.seq;
          is_new = 1'b1;
          dut_new_total++;
          dut_wire_next++;
          dut_new_count++;
          if (state == PEER_UP && seq_dist(hdr.seq, reported_ack + 1'b1) >= WINDOW)
            error($sformatf("DUT new flit %0d beyond the window of reported ACK %0d", hdr.seq,
                            reported_ack));
          if (state == PEER_UP && int'(credit_t'(dut_new_count - reported_credit)) >
              CREDITS_INIT)
            error($sformatf("DUT new flit %0d without credit (%0d sent, %0d returned)",
                            hdr.seq, dut_new_count, reported_credit));
        end else if (seq_dist(dut_wire_next, hdr.seq) > WINDOW ||
                     seq_dist(dut_wire_next, hdr.seq) == 0) begin
          error($sformatf("DUT payload flit %0d out of order, next new is %0d", hdr.seq,
                          dut_wire_next));
        end
        if (!dut_sent.exists(int'(hdr.seq)) || is_new) dut_sent[int'(hdr.seq)] = 0;
        dut_sent[int'(hdr.seq)]++;
      end
      default: error("DUT sent a flit of reserved type");
    endcase
    return is_new;
  endfunction

  function automatic void rx_flit_done(flit_bits_t flit, int unsigned lanes);
    fec_verdict_t verdict;
    hdr_t         hdr;
    bit           is_new;
    verdict = fec_decode(flit);
    if (!verdict.good || verdict.corr != 0) begin
      if (check_dut_fec) error("DUT flit fails the CRC or FEC check on a clean channel");
      return;
    end
    hdr            = flit_hdr(verdict.flit);
    dut_wire_lanes = lanes;
    is_new         = wire_checks(hdr, verdict.flit, lanes);
    dut_log.push_back({rx_start_cycle, cycle, hdr, is_new, 1'b0, 4'(lanes)});
    if (verbose) $display("peer: cycle %0d: DUT x%0d %s", cycle, lanes, describe(hdr));
    if (carrier_armed && hdr.ftype != FLIT_INIT && state == PEER_UP &&
        seq_dist(hdr.ack, carrier_target) < WINDOW) begin
      carrier_armed = 1'b0;
      carrier_lost  = 1'b1;
      carrier_hdr   = hdr;
      dut_log[dut_log.size() - 1].faulted = 1'b1;
      rx_discarded++;
      return;
    end
    case (hdr.ftype)
      FLIT_INIT:    on_init(hdr);
      FLIT_CONTROL: on_control(hdr);
      FLIT_PAYLOAD: on_payload(hdr, flit_payload(verdict.flit), lanes);
      default:      ;
    endcase
  endfunction

  // ===========================================================================
  // Transmit processing
  // ===========================================================================
  function automatic bit nak_candidate(output seq_t seq);
    int unsigned index;
    for (int unsigned d = 1; d <= rx_horizon; d++) begin
      seq   = rx_ack + seq_t'(d);
      index = int'(seq) % WINDOW;
      if (!rx_held[index] && (!nak_sent[index] || cycle - nak_cycle[index] >= nak_timeout))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic hdr_t link_hdr(flit_type_e ftype, seq_t seq, slot_idx_t first,
                                    slot_idx_t slots);
    hdr_t        hdr;
    seq_t        ack_field;
    credit_t     credit_field;
    nak_t        nak_field;
    seq_t        missing;
    int unsigned offset;
    logic [PMSG_W-1:0] pmsg;

    ack_field    = ack_hold ? reported_ack : rx_ack;
    credit_field = credit_hold ? reported_credit : credit_ret;

    // NAK
    nak_field = '0;
    if (forced_nak.size() > 0) begin
      missing = forced_nak.pop_front();
      offset  = seq_dist(missing, ack_field);
      if (offset >= 1 && offset <= WINDOW) begin
        nak_field = nak_t'(offset);
        nak_sent[int'(missing)%WINDOW]  = 1'b1;
        nak_cycle[int'(missing)%WINDOW] = cycle;
      end
    end else if (!nak_hold && nak_candidate(missing)) begin
      offset = seq_dist(missing, ack_field);
      if (offset >= 1 && offset <= WINDOW) begin
        nak_field = nak_t'(offset);
        nak_sent[int'(missing)%WINDOW]  = 1'b1;
        nak_cycle[int'(missing)%WINDOW] = cycle;
      end
    end

    // Power message
    pmsg = PMSG_NONE;
    if (pmsg_queue.size() > 0) begin
      pmsg = pmsg_queue.pop_front();
      if (pmsg_lanes[0] != 0) tx_switch_lanes = pmsg_lanes[0];
      void'(pmsg_lanes.pop_front());
    end

    hdr = make_hdr(ftype, seq, ack_field, nak_field, credit_field, pmsg, first, slots);
    reported_ack       = ack_field;
    reported_credit    = credit_field;
    dup_pending        = 1'b0;
    credit_answer      = 1'b0;
    report_now         = 1'b0;
    progress           = 1'b0;
    flits_since_report = 0;
    return hdr;
  endfunction

  function automatic bit control_needed();
    seq_t missing;
    bit   unreported;
    if ((!nak_hold && nak_candidate(missing)) || forced_nak.size() > 0 ||
        pmsg_queue.size() > 0 || credit_answer || dup_pending || report_now)
      return 1'b1;
    unreported = (!ack_hold && rx_ack != reported_ack) ||
        (!credit_hold && credit_ret != reported_credit);
    return unreported && (cycle - progress_cycle >= ack_bound_cycles ||
                          flits_since_report >= ack_bound_flits);
  endfunction

  // Fault injection on one outgoing flit
  function automatic flit_bits_t inject(flit_bits_t flit, fault_e fault);
    int unsigned  cw;
    int unsigned  first_pos;
    int unsigned  second_pos;
    flit_bits_t   trial;
    fec_verdict_t verdict;
    case (fault)
      FAULT_SINGLE: begin
        for (int unsigned c = 0; c < 3; c++) begin
          first_pos = c + 3 * (rand32() % codeword_length(c));
          flit = set_byte(flit, first_pos, get_byte(flit, first_pos) ^ (8'(rand32() % 255) + 1));
        end
      end
      FAULT_UNCORR: begin
        flit = set_byte(flit, 10, get_byte(flit, 10) ^ 8'h5a);
        flit = set_byte(flit, 13, get_byte(flit, 13) ^ 8'h5a);
      end
      FAULT_MISCORRECT: begin
        // Two symbols in one codeword that decode to another codeword
        for (int attempt = 0; attempt < 10000; attempt++) begin
          cw         = rand32() % 3;
          first_pos  = cw + 3 * (rand32() % codeword_length(cw));
          second_pos = cw + 3 * (rand32() % codeword_length(cw));
          if (first_pos == second_pos) continue;
          trial = set_byte(flit, first_pos, get_byte(flit, first_pos) ^ (8'(rand32() % 255) + 1));
          trial = set_byte(trial, second_pos,
                           get_byte(trial, second_pos) ^ (8'(rand32() % 255) + 1));
          verdict = fec_decode(trial);
          if (verdict.crc_fail && verdict.corr == 3'(1 << cw)) begin
            miscorrections++;
            miscorrect_codeword = cw;
            miscorrect_first    = first_pos;
            miscorrect_second   = second_pos;
            return trial;
          end
        end
        error("no miscorrecting error pattern found");
      end
      default: ;
    endcase
    return flit;
  endfunction

  function automatic void start_flit(flit_bits_t flit, int unsigned lanes, bit is_new);
    hdr_t   hdr;
    bit     faulted;
    fault_e fault;
    int     match;
    hdr     = flit_hdr(flit);
    faulted = 1'b0;
    fault   = FAULT_DROP;
    match   = -1;
    foreach (tx_faults[i]) begin
      if (match < 0 && ((tx_faults[i].match == MATCH_NUMBER &&
                         tx_faults[i].number == peer_log.size()) ||
          (tx_faults[i].match == MATCH_CONTROL && hdr.ftype == FLIT_CONTROL) ||
          (tx_faults[i].match == MATCH_PAYLOAD_SEQ && hdr.ftype == FLIT_PAYLOAD &&
           hdr.seq == tx_faults[i].seq)))
        match = i;
    end
    if (match >= 0) begin
      faulted = 1'b1;
      fault   = tx_faults[match].fault;
      tx_faults.delete(match);
    end
    tx_drop = faulted && fault == FAULT_DROP;
    if (faulted && !tx_drop) flit = inject(flit, fault);
    tx_busy       = 1'b1;
    tx_flit       = flit;
    tx_cycle      = 0;
    tx_flit_lanes = lanes;
    tx_cycles     = FLIT_BYTES / (8 * lanes);
    peer_log.push_back({cycle + 1, cycle + tx_cycles, hdr, is_new, faulted, 4'(lanes)});
    if (verbose)
      $display("peer: cycle %0d: peer x%0d %s%s", cycle + 1, lanes, describe(hdr),
               faulted ? " faulted" : "");
  endfunction

  function automatic void start_init();
    hdr_t              hdr;
    logic [PMSG_W-1:0] bits;
    bits = '0;
    bits[INIT_SEEN_BIT] = seen;
    bits[INIT_UP_BIT]   = (state == PEER_UP);
    hdr = make_hdr(FLIT_INIT, '0, '0, '0, '0, bits, slot_idx_t'(NO_FIRST), '0);
    start_flit(build_flit(hdr, '0), 2, 1'b0);
  endfunction

  function automatic void start_payload();
    payload_t    payload;
    slot_t       slot;
    int unsigned count;
    int unsigned first;
    seq_t        seq;
    payload = '0;
    count   = 0;
    first   = NO_FIRST;
    while (count < SLOTS && tx_slots.size() > 0) begin
      slot = tx_slots.pop_front();
      if (slot.start && first == NO_FIRST) first = count;
      payload[SLOT_W*count+:SLOT_W] = slot.data;
      count++;
    end
    seq                 = tx_next;
    tx_store[int'(seq)] = payload;
    tx_store_slots[int'(seq)] = slot_idx_t'(count);
    tx_store_first[int'(seq)] = slot_idx_t'(first);
    if (tx_outstanding() == 0) replay_timer_start = cycle;
    tx_next++;
    tx_new_count++;
    tx_new_total++;
    tx_last_new = seq;
    start_flit(build_flit(link_hdr(FLIT_PAYLOAD, seq, slot_idx_t'(first), slot_idx_t'(count)),
                          payload), tx_lanes, 1'b1);
  endfunction

  function automatic void start_replay();
    seq_t seq;
    seq = replay_queue.pop_front();
    if (seq == tx_oldest) replay_timer_start = cycle;
    start_flit(build_flit(link_hdr(FLIT_PAYLOAD, seq, tx_store_first[int'(seq)],
                                   tx_store_slots[int'(seq)]), tx_store[int'(seq)]),
               tx_lanes, 1'b0);
  endfunction

  function automatic void start_control();
    start_flit(build_flit(link_hdr(FLIT_CONTROL, tx_last_new, slot_idx_t'(NO_FIRST), '0), '0),
               tx_lanes, 1'b0);
  endfunction

  function automatic int unsigned lanes_needed();
    if (state == PEER_INIT || init_answer) return 2;
    return (tx_switch_lanes != 0) ? tx_switch_lanes : tx_lanes;
  endfunction

  function automatic void select_flit();
    bit queued;
    if (tx_switch_lanes != 0) begin
      tx_lanes        = tx_switch_lanes;
      tx_switch_lanes = 0;
    end

    if (state == PEER_INIT) begin
      if (init_timer == 0) begin
        start_init();
        init_timer = init_period;
      end
      return;
    end
    if (init_answer) begin
      if (cycle < answer_at) return;
      init_answer = 1'b0;
      start_init();
      return;
    end

    // Retrain of this transmitter
    if (retrain_wait > 0) begin
      retrain_wait--;
      if (retrain_wait == 0) begin
        replay_queue.delete();
        for (int unsigned d = 0; d < tx_outstanding(); d++)
          replay_queue.push_back(tx_oldest + seq_t'(d));
      end
      return;
    end

    if (raw_queue.size() > 0) begin
      start_flit(raw_queue.pop_front(), tx_lanes, 1'b0);
    end else if (!replay_hold && replay_queue.size() > 0) begin
      start_replay();
    end else if (!new_hold && tx_slots.size() > 0 && tx_credit() > 0 &&
                 tx_outstanding() < WINDOW) begin
      start_payload();
    end else if (control_needed()) begin
      start_control();
    end
  endfunction

  function automatic void tx_step();
    int unsigned base;
    drive_valid = '0;

    // A reset of the DUT returns its lanes to x2 and cuts a flit on the wire
    if (!rst_ni && tx_busy && tx_flit_lanes > 2) tx_busy = 1'b0;

    // A flit starts only on lanes that the DUT has enabled and the PHY reports ready
    if (!tx_busy && rst_ni &&
        (lane_mask_t'((1 << lanes_needed()) - 1) & ~(phy_lane_en_i & ready_q)) == 0)
      select_flit();
    if (!tx_busy) return;
    base = tx_cycle * 8 * tx_flit_lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < tx_flit_lanes) drive_data[lane] = tx_flit[8*(base+8*lane)+:LANE_W];
      else drive_data[lane] = '0;
    end
    if (!tx_drop) drive_valid = lane_mask_t'((1 << tx_flit_lanes) - 1);
    if (check_phy && (drive_valid & ~(phy_lane_en_i & ready_q)) != 0)
      error($sformatf("DUT disabled a lane inside a peer flit at x%0d (enable %h, ready %h)",
                      tx_flit_lanes, phy_lane_en_i, ready_q));
    tx_cycle++;
    if (tx_cycle == tx_cycles) tx_busy = 1'b0;
  endfunction

  // ===========================================================================
  // PHY control and receive framing
  // ===========================================================================
  function automatic void phy_step();
    for (int lane = 0; lane < LANES; lane++) begin
      if (!phy_lane_en_i[lane]) begin
        ready_count[lane] = 0;
        ready_q[lane]     = 1'b0;
      end else if (ready_count[lane] < LANE_READY_DELAY) begin
        ready_count[lane]++;
      end else begin
        ready_q[lane] = 1'b1;
      end
    end

    if (phy_eidle_req_i != eidle_ack_q) begin
      eidle_count++;
      if (eidle_count >= (phy_eidle_req_i ? EIDLE_ACK_DELAY : WAKE_DELAY)) begin
        eidle_ack_q = phy_eidle_req_i;
        eidle_count = 0;
      end
    end else begin
      eidle_count = 0;
    end
  endfunction

  function automatic void rx_step();
    lane_mask_t  pattern;
    int unsigned base;
    pattern = phy_tx_valid_i;
    if (!rst_ni) begin
      rx_busy = 1'b0;
      rx_skip = 1'b0;
      return;
    end

    if (check_phy && (pattern & ~(phy_lane_en_i & ready_q)) != 0)
      error($sformatf("DUT valid %h on lanes not enabled and ready (enable %h, ready %h)",
                      pattern, phy_lane_en_i, ready_q));
    if (check_phy && pattern != 0 && (phy_eidle_req_i || eidle_ack_q))
      error("DUT transmits while in electrical idle");

    if (rx_busy && pattern != rx_pattern) begin
      error($sformatf("DUT valid pattern changed from %h to %h inside a flit", rx_pattern,
                      pattern));
      rx_busy = 1'b0;
      rx_skip = 1'b1;
    end
    if (rx_skip) begin
      if (pattern == 0) rx_skip = 1'b0;
      return;
    end
    if (!rx_busy && pattern != 0) begin
      if (lanes_of(pattern) == 0) begin
        error($sformatf("DUT sends invalid valid pattern %h", pattern));
        rx_skip = 1'b1;
        return;
      end
      rx_busy        = 1'b1;
      rx_pattern     = pattern;
      rx_lanes       = lanes_of(pattern);
      rx_cycle       = 0;
      rx_start_cycle = cycle;
    end
    if (!rx_busy) return;

    base = rx_cycle * 8 * rx_lanes;
    for (int lane = 0; lane < rx_lanes; lane++) rx_buf[8*(base+8*lane)+:LANE_W] = phy_tx_data_i[lane];
    rx_cycle++;
    if (rx_cycle == FLIT_BYTES / (8 * rx_lanes)) begin
      rx_busy = 1'b0;
      rx_flit_done(rx_buf, rx_lanes);
    end
  endfunction

  // ===========================================================================
  // Cycle process
  // ===========================================================================
  initial begin
    cycle           = '0;
    errors          = 0;
    first_error     = "";
    link_ups        = 0;
    out_epoch       = '0;
    rand_state      = 32'h2545_f491;
    tx_lanes        = 2;
    tx_busy         = 1'b0;
    rx_busy         = 1'b0;
    rx_skip         = 1'b0;
    rx_msg_left     = 0;
    ready_q         = '0;
    eidle_ack_q     = 1'b1;
    eidle_req_q     = 1'b1;
    eidle_count     = 0;
    eidle_req_count = 0;
    dut_wire_next   = '0;
    dut_new_count   = '0;
    dut_init_count  = 0;
    miscorrections  = 0;
    carrier_armed   = 1'b0;
    carrier_lost    = 1'b0;
    answer_at       = '0;
    dut_wire_lanes  = 0;
    dut_new_total   = 0;
    tx_new_total    = 0;
    for (int lane = 0; lane < LANES; lane++) ready_count[lane] = 0;
    restart(1'b0);
    phy_rx_data_o    = '0;
    phy_rx_valid_o   = '0;
    phy_lane_ready_o = '0;
    phy_eidle_ack_o  = 1'b1;
    drive_data       = '0;
    drive_valid      = '0;
  end

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && phy_eidle_req_i && !eidle_req_q) begin
      eidle_req_cycle = cycle;
      eidle_req_count++;
    end
    eidle_req_q = phy_eidle_req_i && rst_ni;
    rx_step();
    phy_step();
    if (state == PEER_INIT && init_timer > 0) init_timer--;

    // Unreported progress and replay timer
    if (!progress && ((!ack_hold && rx_ack != reported_ack) ||
                      (!credit_hold && credit_ret != reported_credit))) begin
      progress       = 1'b1;
      progress_cycle = cycle;
    end
    if (state == PEER_UP && tx_outstanding() > 0 && retrain_wait == 0 &&
        cycle - replay_timer_start >= replay_timeout) begin
      replay_timer_start = cycle;
      if (replay_queue.size() == 0 || replay_queue[0] != tx_oldest)
        replay_queue.push_front(tx_oldest);
    end

    tx_step();
  end

  // Drive away from the clock edge so that gated DUT clocks cannot race the inputs
  always @(negedge clk_i) begin
    phy_rx_data_o    <= drive_data;
    phy_rx_valid_o   <= drive_valid & phy_lane_en_i;
    phy_lane_ready_o <= ready_q;
    phy_eidle_ack_o  <= eidle_ack_q;
  end

endmodule
