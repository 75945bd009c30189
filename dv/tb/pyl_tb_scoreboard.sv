// =============================================================================
// pyl_tb_scoreboard.sv : Message scoreboard for both link directions
// =============================================================================

package pyl_tb_scoreboard_pkg;

  import pyl_pkg::*;

  // ===========================================================================
  // Message layout
  // ===========================================================================
  localparam int unsigned DIRS         = 2;
  localparam int unsigned MSG_W        = MSG_MAX_SLOTS * SLOT_W;
  localparam int unsigned ID_BYTE      = 1;
  localparam int unsigned SUM_BYTE     = 5;
  localparam int unsigned MAX_REPORTED = 20;

  typedef logic [MSG_W-1:0] msg_data_t;

  // Channel fault of one transmission of a traced flit
  typedef enum int unsigned {
    SEQ_CLEAN,
    SEQ_CORRUPT,
    SEQ_SYMBOL,
    SEQ_UNCORR
  } seq_fault_e;

  typedef struct packed {
    logic        drop;
    logic [4:0]  len;
    logic [31:0] id;
    msg_data_t   data;
  } msg_t;

  // ===========================================================================
  // State
  // ===========================================================================
  msg_t            expected_ab[$];
  msg_t            expected_ba[$];
  int unsigned     deliverable[DIRS];
  bit              at_most_once[DIRS];
  bit              strict_set[DIRS];
  int unsigned     strict_from[DIRS];
  int unsigned     channel_delay[DIRS];
  longint unsigned accept_cycle[longint unsigned];

  int unsigned     errors;
  string           first_error;
  longint unsigned delivered[DIRS];
  longint unsigned delivered_slots[DIRS];
  longint unsigned lost[DIRS];
  longint unsigned aborts[DIRS];
  longint unsigned first_delivery[DIRS];
  longint unsigned last_delivery[DIRS];
  longint unsigned latency_max[DIRS];
  longint unsigned latency_sum[DIRS];
  longint unsigned latency_count[DIRS];

  // ===========================================================================
  // Errors
  // ===========================================================================
  function automatic void sb_error(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= MAX_REPORTED) $display("ERROR %0t: %s", $time, text);
    if (errors == MAX_REPORTED) $display("ERROR further errors not shown");
  endfunction

  // ===========================================================================
  // Message contents
  // ===========================================================================
  function automatic logic [7:0] msg_byte(msg_data_t data, int unsigned index);
    return data[8*index+:8];
  endfunction

  // FNV-1a over the message with the checksum field read as zero
  function automatic logic [31:0] msg_checksum(msg_data_t data, int unsigned len);
    logic [31:0] hash;
    logic [7:0]  value;
    hash = 32'h811c9dc5;
    for (int unsigned i = 0; i < len * SLOT_BYTES; i++) begin
      value = (i >= SUM_BYTE && i < SUM_BYTE + 4) ? 8'h00 : data[8*i+:8];
      hash  = (hash ^ {24'h0, value}) * 32'h01000193;
    end
    return hash;
  endfunction

  function automatic logic [31:0] msg_id(msg_data_t data);
    return data[8*ID_BYTE+:32];
  endfunction

  function automatic logic [31:0] msg_sum_field(msg_data_t data);
    return data[8*SUM_BYTE+:32];
  endfunction

  function automatic longint unsigned accept_key(int unsigned dir, int unsigned id);
    return (longint'(dir) << 32) | longint'(id);
  endfunction

  // ===========================================================================
  // Queue access
  // ===========================================================================
  function automatic int unsigned queue_size(int unsigned dir);
    return (dir == 0) ? expected_ab.size() : expected_ba.size();
  endfunction

  function automatic msg_t queue_head(int unsigned dir);
    return (dir == 0) ? expected_ab[0] : expected_ba[0];
  endfunction

  function automatic void queue_pop(int unsigned dir);
    msg_t head;
    head = (dir == 0) ? expected_ab.pop_front() : expected_ba.pop_front();
    if (!head.drop) deliverable[dir]--;
  endfunction

  // ===========================================================================
  // Source side
  // ===========================================================================
  function automatic void sb_expect(int unsigned dir, msg_t message);
    if (dir == 0) expected_ab.push_back(message);
    else expected_ba.push_back(message);
    if (!message.drop) deliverable[dir]++;
  endfunction

  function automatic void sb_accepted(int unsigned dir, int unsigned id, longint unsigned cycle);
    accept_cycle[accept_key(dir, id)] = cycle;
  endfunction

  // ===========================================================================
  // Sink side
  // ===========================================================================
  function automatic void sb_received(int unsigned dir, msg_data_t data, int unsigned len,
                                      longint unsigned cycle);
    int unsigned     id;
    msg_t            head;
    longint unsigned key;
    longint unsigned latency;
    id = msg_id(data);

    // Drops and losses ahead of the message
    while (queue_size(dir) != 0) begin
      head = queue_head(dir);
      if (head.id == id && !head.drop) break;
      if (head.drop) begin
        queue_pop(dir);
      end else if (at_most_once[dir] && head.id < id &&
                   !(strict_set[dir] && head.id >= strict_from[dir])) begin
        lost[dir]++;
        accept_cycle.delete(accept_key(dir, head.id));
        queue_pop(dir);
      end else begin
        break;
      end
    end

    if (queue_size(dir) == 0) begin
      sb_error($sformatf("dir %0d: message id %0d len %0d delivered but not expected", dir, id,
                         len));
      return;
    end
    head = queue_head(dir);
    if (head.id != id) begin
      sb_error($sformatf("dir %0d: message id %0d delivered, expected id %0d", dir, id,
                         head.id));
      return;
    end
    if (head.len != len) begin
      sb_error($sformatf("dir %0d: message id %0d has %0d slots, expected %0d", dir, id, len,
                         head.len));
    end else begin
      for (int unsigned s = 0; s < len; s++) begin
        if (head.data[SLOT_W*s+:SLOT_W] != data[SLOT_W*s+:SLOT_W]) begin
          sb_error($sformatf("dir %0d: message id %0d corrupted in slot %0d", dir, id, s));
          break;
        end
      end
    end
    queue_pop(dir);

    // Statistics and latency
    if (delivered[dir] == 0) first_delivery[dir] = cycle;
    last_delivery[dir] = cycle;
    delivered[dir]++;
    delivered_slots[dir] += len;
    key = accept_key(dir, id);
    if (accept_cycle.exists(key)) begin
      latency = cycle - accept_cycle[key] - channel_delay[dir];
      if (latency > latency_max[dir]) latency_max[dir] = latency;
      latency_sum[dir] += latency;
      latency_count[dir]++;
      accept_cycle.delete(key);
    end
  endfunction

  function automatic void sb_aborted(int unsigned dir);
    aborts[dir]++;
    if (!at_most_once[dir]) sb_error($sformatf("dir %0d: abort beat without a restart", dir));
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================
  function automatic void sb_set_at_most_once(int unsigned dir, bit enable);
    at_most_once[dir] = enable;
    strict_set[dir]   = 1'b0;
  endfunction

  // Messages from this id on must not be lost
  function automatic void sb_set_strict_from(int unsigned dir, int unsigned id);
    strict_set[dir]  = 1'b1;
    strict_from[dir] = id;
  endfunction

  function automatic int unsigned sb_pending(int unsigned dir);
    return deliverable[dir];
  endfunction

  function automatic void sb_clear_stats();
    for (int unsigned dir = 0; dir < DIRS; dir++) begin
      delivered[dir]       = 0;
      delivered_slots[dir] = 0;
      latency_max[dir]     = 0;
      latency_sum[dir]     = 0;
      latency_count[dir]   = 0;
      first_delivery[dir]  = 0;
      last_delivery[dir]   = 0;
    end
  endfunction

  // Deliverable messages left at the end of a strict test
  function automatic void sb_check_drained(int unsigned dir);
    msg_t head;
    while (queue_size(dir) != 0) begin
      head = queue_head(dir);
      if (!head.drop) begin
        if (!at_most_once[dir] || (strict_set[dir] && head.id >= strict_from[dir])) begin
          sb_error($sformatf("dir %0d: message id %0d never delivered (%0d left)", dir,
                             head.id, deliverable[dir]));
          return;
        end
        lost[dir]++;
      end
      queue_pop(dir);
    end
  endfunction

endpackage
