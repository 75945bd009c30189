// =============================================================================
// pyl_tb_tl_monitor.sv : Slot-stream decoder and message checker
// =============================================================================

module pyl_tb_tl_monitor
  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;
#(
  parameter int unsigned SIDE = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      link_up_i,

  input  logic [DATA_W-1:0]         tx_tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    tx_tkeep_i,
  input  logic [AXIS_TX_USER_W-1:0] tx_tuser_i,
  input  logic                      tx_tlast_i,
  input  logic                      tx_tvalid_i,
  input  logic                      tx_tready_i,

  input  logic [DATA_W-1:0]         rx_tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    rx_tkeep_i,
  input  logic [AXIS_RX_USER_W-1:0] rx_tuser_i,
  input  logic                      rx_tlast_i,
  input  logic                      rx_tvalid_i,
  input  logic                      rx_tready_i
);

  localparam int unsigned GRACE   = 16;
  localparam int unsigned MOD     = 4096;
  localparam int unsigned KINDS   = 4;
  localparam int unsigned K_P_HDR = 0;
  localparam int unsigned K_P_DAT = 1;
  localparam int unsigned K_N_HDR = 2;
  localparam int unsigned K_N_DAT = 3;

  typedef logic [127:0] slot_t;

  typedef struct {
    bit          open;
    int unsigned tag;
    int unsigned size;
    int unsigned beats;
    int unsigned next;
  } wr_prog_t;

  typedef struct {
    bit          open;
    bit          write;
    int unsigned id;
    int unsigned beats;
    int unsigned size;
    int unsigned next;
    bit          relaxed;
  } peer_req_t;

  // ===========================================================================
  // State
  // ===========================================================================
  slot_t       tx_msg[16];
  int unsigned tx_have;
  int unsigned tx_need;
  slot_t       rx_msg[16];
  int unsigned rx_have;
  int unsigned rx_need;
  longint      tx_begin;
  longint      rx_begin;
  int unsigned tx_slot;
  int unsigned rx_slot;

  // Session as seen on the streams
  bit          sent;
  bit          recv;
  longint      grace_until;
  longint      recv_changed;
  longint      link_fell;
  logic        link_q;
  longint      reset_seen;
  longint      enable_seen;
  bit          enable_q;
  int unsigned p_unconfirmed;

  // Credits of the peer's receive queues, and this end's own updates
  int unsigned cap[KINDS];
  int unsigned freed[KINDS];
  int unsigned consumed[KINDS];
  bit          have_cap;
  int unsigned own_last[KINDS];

  // Tags this end has outstanding, and the peer's requests this end must complete
  bit          tag_busy[64];
  peer_req_t   peer_req[64];
  wr_prog_t    tx_wr[2];

  // Held beat at tx
  logic        tx_hold;
  logic [580:0] tx_prev;
  bit          trace;

  function automatic void reset_session(bit hard);
    // The peer's P queue frees in order, so returns pay first for the posted
    // work that its init held back
    if (have_cap) begin
      int unsigned held   = full_cap(K_P_HDR) - cap[K_P_HDR];
      int unsigned excess = (freed[K_P_HDR] + MOD - held) % MOD;
      if (excess >= MOD / 2) excess = 0;
      p_unconfirmed = (consumed[K_P_HDR] + MOD - excess) % MOD;
    end
    sent     = hard ? 1'b0 : sent;
    have_cap = 1'b0;
    for (int i = 0; i < 64; i++) begin
      tag_busy[i]      = 1'b0;
      peer_req[i].open = 1'b0;
    end
    tx_wr[0].open = 1'b0;
    tx_wr[1].open = 1'b0;
    grace_until   = now() + GRACE;
    session_cut(SIDE);
    if (trace) $display("TRACE %0d side %0d session end seen, link_up_i %0d", now(), SIDE, link_up_i);
  endfunction

  initial begin
    trace   = $test$plusargs("trace");
    tx_have = 0;
    tx_need = 0;
    rx_have = 0;
    rx_need = 0;
    sent    = 1'b0;
    recv    = 1'b0;
    link_q  = 1'b0;
    grace_until = 0;
    reset_seen    = 0;
    enable_seen   = 0;
    enable_q      = 1'b1;
    p_unconfirmed = 0;
    have_cap      = 1'b0;
    reset_session(1'b1);
  end

  function automatic string who();
    return $sformatf("side %0d tx", SIDE);
  endfunction

  function automatic bit in_session();
    return sent && recv && have_cap;
  endfunction

  function automatic bit graced();
    return now() <= grace_until || (!link_up_i && now() <= link_fell + GRACE);
  endfunction

  // ===========================================================================
  // Messages sent by this end
  // ===========================================================================
  function automatic int unsigned slots_per_beat(int unsigned size);
    return size > 4 ? 1 << (size - 4) : 1;
  endfunction

  function automatic int unsigned beats_per_chunk(int unsigned size);
    return size > 4 ? 8 >> (size - 4) : 8;
  endfunction

  function automatic void check_write(slot_t msg[16], int unsigned n, int unsigned cls, bit checked);
    slot_t       h      = msg[0];
    int unsigned mtype  = h[7:4];
    int unsigned len    = h[3:0];
    int unsigned tag    = h[15:8];
    int unsigned beat   = h[35:32];
    int unsigned nbeats = h[40:36];
    bit          last   = h[41];
    bit          strb   = h[42];
    bit          first  = (mtype == MSG_P_WR || mtype == MSG_NP_WR);
    int unsigned size;
    int unsigned beats;
    int unsigned bs;
    bit          clear_seen;
    logic [127:0] mask;

    if (first) begin
      if (tx_wr[cls].open) tl_error($sformatf("%s: write request while a write of its class is incomplete", who()));
      if (h[54:52] > 6 || h[56:55] == 3) tl_error($sformatf("%s: write request with SIZE %0d BURST %0d", who(), h[54:52], h[56:55]));
      tx_wr[cls].open  = 1'b1;
      tx_wr[cls].tag   = tag;
      tx_wr[cls].size  = h[54:52];
      tx_wr[cls].beats = h[51:48] + 1;
      tx_wr[cls].next  = 0;
    end else begin
      if (h[127:48] != '0) tl_error($sformatf("%s: data message with request bits %h", who(), h[127:48]));
      if (!tx_wr[cls].open) begin
        if (checked) tl_error($sformatf("%s: data message type %0h with no write in progress", who(), mtype));
        return;
      end
      if (tag != tx_wr[cls].tag) tl_error($sformatf("%s: data message tag %0d in a write of tag %0d", who(), tag, tx_wr[cls].tag));
    end

    size  = tx_wr[cls].size;
    beats = tx_wr[cls].beats;
    bs    = slots_per_beat(size);
    if (beat != tx_wr[cls].next) tl_error($sformatf("%s: write chunk BEAT %0d, expected %0d", who(), beat, tx_wr[cls].next));
    if (nbeats != ((beats - beat) < beats_per_chunk(size) ? beats - beat : beats_per_chunk(size)))
      tl_error($sformatf("%s: write chunk at beat %0d of %0d has NBEATS %0d, size %0d", who(), beat, beats, nbeats, size));
    if (last != (beat + nbeats == beats)) tl_error($sformatf("%s: write chunk LAST %0d at beat %0d of %0d", who(), last, beat, beats));
    if (len != strb + nbeats * bs) tl_error($sformatf("%s: write chunk LEN %0d with STRB %0d and %0d beats of size %0d", who(), len, strb, nbeats, size));
    if (cls == 0 && tag != 0) tl_error($sformatf("%s: posted write with TAG %0d", who(), tag));

    // Narrow padding is zero, and a strobe slot means a container byte is clear
    if (size < 4) begin
      for (int unsigned d = 0; d < nbeats && 1 + strb + d < n; d++) begin
        for (int b = 1 << size; b < 16; b++) begin
          if (msg[1 + strb + d][8*b+:8] != 8'h00) begin
            tl_error($sformatf("%s: narrow data slot %0d with padding byte %0d = %02h", who(), d, b, msg[1 + strb + d][8*b+:8]));
            break;
          end
        end
      end
    end
    if (strb && n > 1) begin
      mask       = msg[1];
      clear_seen = 1'b0;
      for (int unsigned d = 0; d < nbeats * bs; d++) begin
        for (int b = 0; b < 16; b++) begin
          if (size < 4 && b >= (1 << size)) begin
            if (mask[16*d + b]) tl_error($sformatf("%s: strobe bit set on padding byte %0d of slot %0d", who(), b, d));
          end else if (!mask[16*d + b]) begin
            clear_seen = 1'b1;
          end
        end
      end
      if (!clear_seen) tl_error($sformatf("%s: strobe slot with every container byte set", who()));
    end

    tx_wr[cls].next = beat + nbeats;
    if (last) tx_wr[cls].open = 1'b0;
  endfunction

  function automatic int unsigned full_cap(int unsigned k);
    case (k)
      K_P_HDR: return RX_P_HDR;
      K_P_DAT: return RX_P_DATA;
      K_N_HDR: return RX_NP_HDR;
      default: return RX_NP_DATA;
    endcase
  endfunction

  function automatic void take_credit(int unsigned hk, int unsigned dk, int unsigned data_slots, bit checked);
    int unsigned used;
    if (!have_cap) return;
    consumed[hk] = (consumed[hk] + 1) % MOD;
    consumed[dk] = (consumed[dk] + data_slots) % MOD;
    for (int unsigned k = hk; k <= dk; k++) begin
      used = (consumed[k] + MOD - freed[k]) % MOD;
      if (used < MOD / 2 && used > cap[k] && checked)
        tl_error($sformatf("%s: credit overdrawn, kind %0d uses %0d of %0d", who(), k, used, cap[k]));
    end
  endfunction

  function automatic void tx_message(slot_t msg[16], int unsigned n);
    slot_t       h      = msg[0];
    int unsigned mtype  = h[7:4];
    int unsigned len    = h[3:0];
    int unsigned tag    = h[15:8];
    int unsigned beat   = h[35:32];
    int unsigned nbeats = h[40:36];
    int unsigned counts[KINDS];
    bit          same;
    bit          checked = in_session() && !graced();

    if (trace) $display("TRACE %0d side %0d tx type %0h len %0d tag %0d id %0h beat %0d nbeats %0d last %0d addr %0h",
                        now(), SIDE, mtype, len, tag, h[31:16], beat, nbeats, h[41], h[127:64]);
    tx_msgs[SIDE]++;
    tx_type_msgs[SIDE][mtype]++;
    tx_last_msg_at[SIDE] = now();

    if (!(mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD, MSG_CPL_WR, MSG_CPL_RD,
                        MSG_INIT, MSG_CREDIT})) begin
      tl_error($sformatf("%s: message type %0h", who(), mtype));
      return;
    end
    if ((mtype inside {MSG_NP_RD, MSG_CPL_WR, MSG_INIT, MSG_CREDIT}) && len != 0)
      tl_error($sformatf("%s: type %0h with LEN %0d", who(), mtype, len));
    if ((mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_CPL_RD}) && len == 0)
      tl_error($sformatf("%s: type %0h with LEN 0", who(), mtype));
    if (!(mtype inside {MSG_INIT, MSG_CREDIT}) && tag > 63)
      tl_error($sformatf("%s: type %0h with TAG %0d", who(), mtype, tag));

    // Requests, completions and updates go only in a session
    if (!(mtype == MSG_INIT) && !in_session() && !graced())
      tl_error($sformatf("%s: type %0h sent outside a session", who(), mtype));
    if (mtype != MSG_INIT && !link_up_i && !graced())
      tl_error($sformatf("%s: type %0h sent with link_up_i low", who(), mtype));

    case (mtype)
      MSG_INIT: begin
        if (!link_up_i) tl_error($sformatf("%s: init sent with link_up_i low", who()));
        if (h[8] != recv && now() > recv_changed + GRACE)
          tl_error($sformatf("%s: init REPLY %0d with INIT_RECEIVED %0d", who(), h[8], recv));
        if (h[23:16] > RX_P_HDR || h[39:24] > RX_P_DATA || h[47:40] > RX_NP_HDR || h[63:48] > RX_NP_DATA)
          tl_error($sformatf("%s: init grants %0d %0d %0d %0d above the capacities", who(), h[23:16], h[39:24], h[47:40], h[63:48]));
        if (h[71:64] != RX_P_HDR - h[23:16])
          tl_error($sformatf("%s: init holds back %0d P headers with a grant of %0d", who(), h[71:64], h[23:16]));
        sent = 1'b1;
        for (int k = 0; k < KINDS; k++) own_last[k] = 0;

        // A write started in the grace cycles after a session end has its rest
        // dropped, so no write in progress outlives an init
        tx_wr[0].open = 1'b0;
        tx_wr[1].open = 1'b0;
      end
      MSG_CREDIT: begin
        counts[K_P_HDR] = h[27:16];
        counts[K_P_DAT] = h[43:32];
        counts[K_N_HDR] = h[59:48];
        counts[K_N_DAT] = h[75:64];
        same = 1'b1;
        for (int k = 0; k < KINDS; k++) begin
          if (counts[k] != own_last[k]) same = 1'b0;
          if ((counts[k] + MOD - own_last[k]) % MOD >= MOD / 2)
            tl_error($sformatf("%s: credit count %0d of kind %0d below the previous %0d", who(), counts[k], k, own_last[k]));
          own_last[k] = counts[k];
        end
        if (same) tl_error($sformatf("%s: credit update with nothing freed", who()));
      end
      MSG_P_WR, MSG_P_DATA: begin
        check_write(msg, n, 0, checked);
        if (in_session()) take_credit(K_P_HDR, K_P_DAT, len, checked);
        tx_p_data_slots[SIDE] += h[40:36] * slots_per_beat(tx_wr[0].size);
      end
      MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD: begin
        if (mtype == MSG_NP_RD) begin
          if (h[35:32] != 0 || h[40:36] != 0 || h[41] || h[42]) tl_error($sformatf("%s: NP_RD with chunk fields set", who()));
          if (h[54:52] > 6 || h[56:55] == 3) tl_error($sformatf("%s: read request with SIZE %0d BURST %0d", who(), h[54:52], h[56:55]));
        end else begin
          check_write(msg, n, 1, checked);
        end
        if (mtype != MSG_NP_DATA && checked) begin
          if (tag_busy[tag]) tl_error($sformatf("%s: tag %0d reused while outstanding", who(), tag));
          tag_busy[tag] = 1'b1;
        end
        if (in_session()) take_credit(K_N_HDR, K_N_DAT, len, checked);
      end
      MSG_CPL_WR, MSG_CPL_RD: begin
        if (checked) begin
          if (!peer_req[tag].open) begin
            tl_error($sformatf("%s: completion for tag %0d that the peer has not requested", who(), tag));
          end else if (peer_req[tag].write != (mtype == MSG_CPL_WR)) begin
            tl_error($sformatf("%s: completion type %0h for a %s", who(), mtype, peer_req[tag].write ? "write" : "read"));
          end else begin
            if (h[31:16] != peer_req[tag].id) tl_error($sformatf("%s: completion ID %0h for a request of ID %0h", who(), h[31:16], peer_req[tag].id));
            if (h[43] != peer_req[tag].relaxed) tl_error($sformatf("%s: completion RELAXED %0d differs from its request", who(), h[43]));
            if (mtype == MSG_CPL_WR) begin
              if (beat != 0 || nbeats != 0 || !h[41]) tl_error($sformatf("%s: CPL_WR with BEAT %0d NBEATS %0d LAST %0d", who(), beat, nbeats, h[41]));
              peer_req[tag].open = 1'b0;
            end else begin
              if (beat != peer_req[tag].next) tl_error($sformatf("%s: read completion BEAT %0d, expected %0d", who(), beat, peer_req[tag].next));
              if (nbeats == 0 || nbeats * slots_per_beat(peer_req[tag].size) > 8)
                tl_error($sformatf("%s: read completion with NBEATS %0d of size %0d", who(), nbeats, peer_req[tag].size));
              if (len != nbeats * slots_per_beat(peer_req[tag].size))
                tl_error($sformatf("%s: read completion LEN %0d for %0d beats of size %0d", who(), len, nbeats, peer_req[tag].size));
              if (h[41] != (beat + nbeats == peer_req[tag].beats))
                tl_error($sformatf("%s: read completion LAST %0d at beats %0d+%0d of %0d", who(), h[41], beat, nbeats, peer_req[tag].beats));
              tx_cpl_data_slots[SIDE] += len;
              peer_req[tag].next = beat + nbeats;
              if (h[41] || peer_req[tag].next >= peer_req[tag].beats) peer_req[tag].open = 1'b0;
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Messages received by this end
  // ===========================================================================
  function automatic void rx_message(slot_t msg[16], int unsigned n);
    slot_t       h     = msg[0];
    int unsigned mtype = h[7:4];
    int unsigned tag   = h[15:8];
    int unsigned counts[KINDS];
    bit          was_up = sent && recv;

    rx_type_msgs[SIDE][mtype]++;
    rx_end_at[SIDE][mtype] = now();

    // The receiver drops malformed messages, so they change nothing here
    if ((mtype inside {MSG_NP_RD, MSG_CPL_WR, MSG_INIT, MSG_CREDIT}) && h[3:0] != 0) return;
    if ((mtype inside {MSG_P_WR, MSG_NP_WR, MSG_NP_RD}) && (h[54:52] > 6 || h[56:55] == 3)) return;
    if ((mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_CPL_RD}) && h[3:0] == 0) return;
    if (mtype inside {MSG_P_WR, MSG_P_DATA, MSG_NP_WR, MSG_NP_DATA, MSG_NP_RD, MSG_CPL_WR, MSG_CPL_RD}) begin
      if (!rx_req_at[SIDE].exists(now())) rx_req_at[SIDE][now()] = 0;
      rx_req_at[SIDE][now()]++;
      if (!(mtype inside {MSG_P_DATA, MSG_NP_DATA})) rx_first_at[SIDE][now()] = 1'b1;
    end
    case (mtype)
      MSG_INIT: begin

        // Inits are dropped while disabled and in the quiet time after enabling
        if (!ctrl_enable[SIDE] || now() - enable_seen < QUIET_CYCLES) return;

        // An answer that arrives while up is ignored, grants included
        if (was_up && h[8]) return;
        if (was_up) reset_session(1'b1);
        recv         = 1'b1;
        recv_changed = now();
        cap[K_P_HDR] = h[23:16];
        cap[K_P_DAT] = h[39:24];
        cap[K_N_HDR] = h[47:40];
        cap[K_N_DAT] = h[63:48];
        for (int k = 0; k < KINDS; k++) begin
          freed[k]    = 0;
          consumed[k] = 0;
        end
        have_cap = 1'b1;
      end
      MSG_CREDIT: begin
        counts[K_P_HDR] = h[27:16];
        counts[K_P_DAT] = h[43:32];
        counts[K_N_HDR] = h[59:48];
        counts[K_N_DAT] = h[75:64];
        if (have_cap && in_session() && !graced()) begin
          for (int k = 0; k < KINDS; k++) begin
            if ((counts[k] + MOD - freed[k]) % MOD >= MOD / 2)
              tl_error($sformatf("side %0d rx: credit count %0d of kind %0d below the previous %0d", SIDE, counts[k], k, freed[k]));
            // Work of the ended session that still held room at the init frees it
            // now, so the counts may pass the consumption by what the init withheld
            if ((consumed[k] + MOD - counts[k]) % MOD >= MOD / 2 &&
                (counts[k] + MOD - consumed[k]) % MOD > full_cap(k) - cap[k])
              tl_error($sformatf("side %0d rx: peer freed %0d credits of kind %0d, only %0d consumed and %0d withheld at its init",
                                 SIDE, counts[k], k, consumed[k], full_cap(k) - cap[k]));
          end
        end
        for (int k = 0; k < KINDS; k++) freed[k] = counts[k];
      end
      MSG_NP_RD, MSG_NP_WR: begin
        if (in_session() && tag < 64) begin
          peer_req[tag].open    = 1'b1;
          peer_req[tag].write   = (mtype == MSG_NP_WR);
          peer_req[tag].id      = h[31:16];
          peer_req[tag].beats   = h[51:48] + 1;
          peer_req[tag].size    = h[54:52];
          peer_req[tag].next    = 0;
          peer_req[tag].relaxed = h[43];
        end
      end
      MSG_CPL_WR, MSG_CPL_RD: begin
        if (tag < 64 && h[41]) tag_busy[tag] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Beat parsing
  // ===========================================================================
  function automatic int unsigned kept_slots(logic [63:0] keep, output bit ok);
    int unsigned count = 0;
    ok = 1'b1;
    for (int s = 0; s < 4; s++) begin
      if (keep[16*s+:16] == 16'hFFFF) begin
        if (count != s) ok = 1'b0;
        count++;
      end else if (keep[16*s+:16] != 16'h0000) begin
        ok = 1'b0;
      end
    end
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned count;
    bit          ok;
    bit          ends;
    if (!rst_ni) begin
      tx_have = 0;
      tx_need = 0;
      rx_have = 0;
      rx_need = 0;
      recv    = 1'b0;
      tx_hold = 1'b0;
      reset_session(1'b1);
      reset_seen = now();
    end else begin

      // Link falls or the layer is disabled: the attempt ends and both init
      // flags clear, and they clear again when a new attempt opens
      if (link_q && !(link_up_i && ctrl_enable[SIDE])) begin
        link_fell = now();
        recv = 1'b0;
        reset_session(1'b1);
      end
      if (!link_q && link_up_i && ctrl_enable[SIDE]) recv = 1'b0;
      if (!enable_q && ctrl_enable[SIDE]) enable_seen = now();
      enable_q = ctrl_enable[SIDE];
      link_q <= link_up_i && ctrl_enable[SIDE];

      settle_cuts(SIDE);

      // Transmit beats
      if (tx_hold && (!tx_tvalid_i || tx_prev != {tx_tdata_i, tx_tkeep_i, tx_tuser_i, tx_tlast_i}))
        tl_error($sformatf("%s: beat dropped or changed before tx_axis_tready_i", who()));
      tx_hold = tx_tvalid_i && !tx_tready_i;
      tx_prev = {tx_tdata_i, tx_tkeep_i, tx_tuser_i, tx_tlast_i};

      if (tx_tvalid_i && tx_tready_i) begin
        count = kept_slots(tx_tkeep_i, ok);
        if (!ok || count == 0) tl_error($sformatf("%s: TKEEP %016h is not a prefix of whole slots", who(), tx_tkeep_i));
        ends = 1'b0;
        for (int unsigned s = 0; s < count; s++) begin
          if (tx_need == 0) begin
            if (!tx_tuser_i[s]) tl_error($sformatf("%s: slot %0d starts a message without its TUSER mark", who(), s));
            tx_need  = tx_tdata_i[128*s+:4] + 1;
            tx_have  = 0;
            tx_begin = now();
            tx_slot  = s;
            tx_start_at[SIDE][tx_tdata_i[128*s+4+:4]] = now();
            if (now() - reset_seen < QUIET_CYCLES - 1)
              tl_error($sformatf("%s: message type %0h sent %0d cycles after reset, within the quiet time of %0d", who(),
                                 tx_tdata_i[128*s+4+:4], now() - reset_seen, QUIET_CYCLES));
            if (tx_tdata_i[128*s+4+:4] inside {MSG_NP_RD, MSG_NP_WR}) note_np_tx(SIDE, tx_tdata_i[128*s+:128]);
            if (tx_tdata_i[128*s+4+:4] == MSG_P_WR) note_p_tx(SIDE, tx_tdata_i[128*s+:128]);
          end else if (tx_tuser_i[s]) begin
            tl_error($sformatf("%s: TUSER mark on slot %0d inside a message", who(), s));
          end
          tx_msg[tx_have] = tx_tdata_i[128*s+:128];
          tx_have++;
          ends = (tx_have == tx_need);
          if (ends) begin
            if (msg_log_on) tx_log[SIDE].push_back('{start: tx_begin, stop: now(), slot: tx_slot, hdr: tx_msg[0]});
            tx_message(tx_msg, tx_have);
            tx_need = 0;
          end
        end
        for (int unsigned s = count; s < 4; s++)
          if (tx_tuser_i[s]) tl_error($sformatf("%s: TUSER mark on dropped slot %0d", who(), s));
        if (tx_tlast_i != ends) tl_error($sformatf("%s: TLAST %0d on a beat whose last slot %s a message", who(), tx_tlast_i,
                                                   ends ? "ends" : "does not end"));
      end

      // Receive beats, from the stream model
      if (rx_tvalid_i && rx_tready_i) begin
        if (rx_tuser_i[AXIS_ABORT_BIT]) begin
          rx_need = 0;
        end else begin
          count = kept_slots(rx_tkeep_i, ok);
          for (int unsigned s = 0; s < count; s++) begin
            if (rx_tuser_i[s]) begin
              rx_need  = rx_tdata_i[128*s+:4] + 1;
              rx_have  = 0;
              rx_begin = now();
              rx_slot  = s;
            end
            if (rx_need == 0) continue;
            rx_msg[rx_have] = rx_tdata_i[128*s+:128];
            rx_have++;
            if (rx_have == rx_need) begin
              if (msg_log_on) rx_log[SIDE].push_back('{start: rx_begin, stop: now(), slot: rx_slot, hdr: rx_msg[0]});
              rx_message(rx_msg, rx_have);
              rx_need = 0;
            end
          end
        end
      end
    end
  end

endmodule
