// =============================================================================
// pyl_tb_axis_src.sv : AXI4-Stream slot stream source
// =============================================================================

module pyl_tb_axis_src
  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter int unsigned DIR = 0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic [63:0]               cycle_i,
  output logic [AXIS_DATA_W-1:0]    tdata_o,
  output logic [AXIS_KEEP_W-1:0]    tkeep_o,
  output logic [AXIS_TX_USER_W-1:0] tuser_o,
  output logic                      tlast_o,
  output logic                      tvalid_o,
  input  logic                      tready_i
);

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum int unsigned {
    MAL_NONE,
    MAL_KEEP,
    MAL_NO_START,
    MAL_EXTRA_START,
    MAL_TLAST
  } malformed_e;

  typedef struct packed {
    logic [SLOT_W-1:0] data;
    logic [31:0]       id;
    logic              first;
    logic              last;
    logic              deliver;
    logic              start_mark;
    logic              break_before;
    logic              break_after;
    logic              bad_keep;
    logic              flip_tlast;
  } slot_t;

  localparam int unsigned QUEUE_LOW   = 24;
  localparam int unsigned TOKEN_SCALE = 1000;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  bit              enabled;
  longint unsigned msg_limit;
  int unsigned     load_permille;
  int unsigned     gap_percent;
  int unsigned     partial_percent;
  int unsigned     malformed_percent;
  int unsigned     malformed_kinds;
  int unsigned     min_len;
  int unsigned     max_len;
  logic [63:0]     rng;

  // ===========================================================================
  // State and statistics
  // ===========================================================================
  slot_t                     slot_q[$];
  int unsigned               beat_slots;
  logic                      beat_valid;
  logic [AXIS_DATA_W-1:0]    beat_data;
  logic [AXIS_KEEP_W-1:0]    beat_keep;
  logic [AXIS_TX_USER_W-1:0] beat_user;
  logic                      beat_last;
  logic                      beat_valid_q;
  logic [AXIS_DATA_W-1:0]    beat_data_q;
  logic [AXIS_KEEP_W-1:0]    beat_keep_q;
  logic [AXIS_TX_USER_W-1:0] beat_user_q;
  logic                      beat_last_q;
  longint unsigned next_id;
  longint unsigned generated;
  longint unsigned malformed_sent;
  bit              last_malformed;
  longint unsigned malformed_of_kind[5];
  longint unsigned accepted_beats;
  longint unsigned accepted_slots;
  longint unsigned tokens;
  int unsigned     next_len;

  initial begin
    enabled           = 1'b0;
    msg_limit         = 0;
    load_permille     = 0;
    gap_percent       = 0;
    partial_percent   = 0;
    malformed_percent = 0;
    malformed_kinds   = 4'hf;
    min_len           = 1;
    max_len           = MSG_MAX_SLOTS;
    rng               = 64'h9e3779b97f4a7c15 ^ (64'(DIR + 1) << 40);
    next_id           = 0;
    generated         = 0;
    malformed_sent    = 0;
    last_malformed    = 1'b0;
    for (int k = 0; k < 5; k++) malformed_of_kind[k] = 0;
    accepted_beats    = 0;
    accepted_slots    = 0;
    tokens            = 0;
    next_len          = 0;
    beat_slots        = 0;
    beat_valid        = 1'b0;
    beat_data         = '0;
    beat_keep         = '0;
    beat_user         = '0;
    beat_last         = 1'b0;
    beat_valid_q      = 1'b0;
  end

  assign tvalid_o = beat_valid_q;
  assign tdata_o  = beat_data_q;
  assign tkeep_o  = beat_keep_q;
  assign tuser_o  = beat_user_q;
  assign tlast_o  = beat_last_q;

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  function automatic logic [63:0] rand64();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_range(0, 99) < percent;
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================
  task automatic seed(input longint unsigned value);
    rng = 64'h9e3779b97f4a7c15 ^ (value * 64'h2545f4914f6cdd1d) ^ (64'(DIR + 1) << 40);
    if (rng == 0) rng = 64'h1;
  endtask

  task automatic start(input longint unsigned messages);
    msg_limit = generated + messages;
    enabled   = 1'b1;
  endtask

  task automatic stop();
    msg_limit = generated;
  endtask

  function automatic bit done();
    return generated >= msg_limit && slot_q.size() == 0 && !beat_valid;
  endfunction

  // ===========================================================================
  // Message generation
  // ===========================================================================
  function automatic msg_data_t build_message(int unsigned len, logic [31:0] id);
    msg_data_t data;
    for (int unsigned i = 0; i < MSG_MAX_SLOTS * SLOT_W / 64; i++) data[64*i+:64] = rand64();
    for (int unsigned s = len; s < MSG_MAX_SLOTS; s++) data[SLOT_W*s+:SLOT_W] = '0;
    data[7:0]               = {4'(DIR + 1), 4'(len - 1)};
    data[8*ID_BYTE+:32]     = id;
    data[8*SUM_BYTE+:32]    = msg_checksum(data, len);
    return data;
  endfunction

  function automatic malformed_e draw_malformed(int unsigned len);
    int unsigned kind;
    // A well-formed message between two malformed ones keeps each drop separate
    if (malformed_percent == 0 || last_malformed || !chance(malformed_percent)) return MAL_NONE;
    kind = rand_range(0, 3);
    if (kind == 2 && len < 2) kind = 1;
    if (((malformed_kinds >> kind) & 1) == 0) return MAL_NONE;
    case (kind)
      0:       return MAL_KEEP;
      1:       return MAL_NO_START;
      2:       return MAL_EXTRA_START;
      default: return MAL_TLAST;
    endcase
  endfunction

  // Push one message, with an embedded well-formed tail for an extra start mark
  function automatic void generate_message(int unsigned len);
    msg_data_t  data;
    msg_data_t  tail;
    msg_t       record;
    slot_t      slot;
    malformed_e kind;
    int unsigned tail_at;
    int unsigned tail_len;
    int unsigned flag_at;
    logic [31:0] id;
    logic [31:0] tail_id;

    kind    = draw_malformed(len);
    id      = 32'(next_id++);
    data    = build_message(len, id);
    tail_at = len;
    tail_id = '0;
    tail    = '0;
    if (kind == MAL_EXTRA_START) begin
      tail_at  = rand_range(1, len - 1);
      tail_len = len - tail_at;
      tail_id  = 32'(next_id++);
      tail     = build_message(tail_len, tail_id);
      for (int unsigned s = tail_at; s < len; s++) begin
        data[s*SLOT_W+:SLOT_W] = tail[(s-tail_at)*SLOT_W+:SLOT_W];
      end
      data[8*SUM_BYTE+:32] = msg_checksum(data, len);
    end

    record.drop = (kind != MAL_NONE);
    record.len  = 5'(len);
    record.id   = id;
    record.data = data;
    sb_expect(DIR, record);
    if (kind == MAL_EXTRA_START) begin
      record.drop = 1'b0;
      record.len  = 5'(tail_len);
      record.id   = tail_id;
      record.data = tail;
      sb_expect(DIR, record);
    end
    if (kind != MAL_NONE) malformed_sent++;
    last_malformed = (kind != MAL_NONE);
    malformed_of_kind[kind]++;

    // Malformed messages sit in beats of their own
    flag_at = (kind == MAL_TLAST) ? rand_range(0, len - 1) : len - 1;
    for (int unsigned s = 0; s < len; s++) begin
      slot              = '0;
      slot.data         = data[s*SLOT_W+:SLOT_W];
      slot.first        = (s == 0);
      slot.id           = (s >= tail_at) ? tail_id : id;
      slot.last         = (s == len - 1);
      slot.deliver      = (kind == MAL_NONE) || (s >= tail_at);
      slot.start_mark   = (s == 0 && kind != MAL_NO_START) || (s == tail_at);
      slot.break_before = (s == 0 && kind != MAL_NONE);
      slot.break_after  = (s == len - 1 && kind != MAL_NONE) || (kind == MAL_TLAST && s == flag_at);
      slot.bad_keep     = (s == 0 && kind == MAL_KEEP);
      slot.flip_tlast   = (kind == MAL_TLAST && s == flag_at);
      slot_q.push_back(slot);
    end
    generated++;
  endfunction

  // Directed message, queued at once
  task automatic send(input int unsigned len);
    if (msg_limit < generated + 1) msg_limit = generated + 1;
    enabled = 1'b1;
    generate_message(len);
  endtask

  // ===========================================================================
  // Beat building
  // ===========================================================================
  function automatic logic [AXIS_KEEP_W-1:0] keep_of(int unsigned slots);
    logic [AXIS_KEEP_W-1:0] keep;
    keep = '0;
    for (int unsigned s = 0; s < slots; s++) keep[SLOT_BYTES*s+:SLOT_BYTES] = '1;
    return keep;
  endfunction

  function automatic logic [AXIS_KEEP_W-1:0] bad_keep_of(int unsigned slots);
    logic [AXIS_KEEP_W-1:0] keep;
    keep = keep_of(slots);
    case (rand_range(0, 2))
      0: begin
        keep[SLOT_BYTES-1:0] = '0;
        if (slots < BEAT_SLOTS) keep[SLOT_BYTES*slots+:SLOT_BYTES] = '1;
      end
      1:       keep[SLOT_BYTES*slots-1] = 1'b0;
      default: keep = '0;
    endcase
    return keep;
  endfunction

  function automatic void build_beat();
    int unsigned target;
    int unsigned count;
    bit          bad;
    bit          flip;

    target = BEAT_SLOTS;
    if (partial_percent != 0 && chance(partial_percent)) target = rand_range(1, BEAT_SLOTS);
    count = 0;
    bad   = 1'b0;
    flip  = 1'b0;
    while (count < target && count < slot_q.size()) begin
      if (count != 0 && slot_q[count].break_before) break;
      bad |= slot_q[count].bad_keep;
      count++;
      if (slot_q[count-1].break_after) break;
    end

    beat_data = '0;
    beat_user = '0;
    for (int unsigned s = 0; s < count; s++) begin
      beat_data[SLOT_W*s+:SLOT_W] = slot_q[s].data;
      beat_user[s]                = slot_q[s].start_mark;
    end
    flip       = slot_q[count-1].flip_tlast;
    beat_last  = slot_q[count-1].last ^ flip;
    beat_keep  = bad ? bad_keep_of(count) : keep_of(count);
    beat_valid = 1'b1;
    beat_slots = count;
  endfunction

  function automatic void accept_beat();
    slot_t slot;
    for (int unsigned s = 0; s < beat_slots; s++) begin
      slot = slot_q.pop_front();
      if (slot.last && slot.deliver) sb_accepted(DIR, slot.id, cycle_i);
    end
    accepted_beats++;
    accepted_slots    += beat_slots;
    beat_slots        = 0;
    beat_valid        = 1'b0;
  endfunction

  // ===========================================================================
  // Source process
  // ===========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Abandon the message whose head was already taken
      beat_valid = 1'b0;
      beat_slots = 0;
      while (slot_q.size() != 0 && !slot_q[0].first) void'(slot_q.pop_front());
    end else begin
      if (beat_valid && tready_i) accept_beat();

      // Refill the slot queue
      if (enabled) begin
        if (load_permille != 0 && tokens < 64'(TOKEN_SCALE) * 64) begin
          tokens += 64'(load_permille) * 15 / 4;
        end
        while (generated < msg_limit && slot_q.size() < QUEUE_LOW) begin
          if (next_len == 0) next_len = rand_range(min_len, max_len);
          if (load_permille != 0) begin
            if (tokens < 64'(next_len) * TOKEN_SCALE) break;
            tokens -= 64'(next_len) * TOKEN_SCALE;
          end
          generate_message(next_len);
          next_len = 0;
        end
      end

      if (!beat_valid && slot_q.size() != 0 && !(gap_percent != 0 && chance(gap_percent))) begin
        build_beat();
      end
    end

    beat_valid_q <= beat_valid;
    beat_data_q  <= beat_data;
    beat_keep_q  <= beat_keep;
    beat_user_q  <= beat_user;
    beat_last_q  <= beat_last;
  end

endmodule
