// =============================================================================
// pyl_tl_req_pkg.sv : Requester internal types and lane helpers
// =============================================================================

package pyl_tl_req_pkg;
  import pyl_tl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NP_IDS = 8;
  localparam int unsigned ARRIVE_DEPTH = 128;
  localparam int unsigned ARR_CNT_W = $clog2(ARRIVE_DEPTH) + 1;
  // Arrival entries are padded to the macro's 64-bit word. At their own 32
  // bits the queue is exactly 4,096 bits and the RAM wrapper would keep it in
  // flops, which take about ten times the area of the one macro.
  localparam int unsigned ARRIVE_RAM_W = 64;
  // Reads enter their queue once per chunk, and a chunk can be a single beat
  // of one slot, so the read queue holds an entry for every slot of the
  // completion buffer besides the local answers.
  localparam int unsigned RD_ARRIVE_DEPTH = 1024;
  localparam int unsigned RD_ARR_CNT_W = $clog2(RD_ARRIVE_DEPTH) + 1;
  localparam int unsigned RES_ENTRIES = TAGS;
  localparam int unsigned RES_W = $clog2(RES_ENTRIES);
  localparam int unsigned CBUF_BANKS = 4;
  localparam int unsigned CBUF_ROWS = CBUF_SLOTS / CBUF_BANKS;
  localparam int unsigned CBUF_ROW_W = $clog2(CBUF_ROWS);
  localparam int unsigned BODY_SLOTS = 1 + CHUNK_SLOTS;
  localparam int unsigned ROOM_W = CBUF_ADDR_W + 1;
  localparam int unsigned TXN_SLOTS_W = 7;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CBUF_ADDR_W-1:0] cbuf_addr_t;
  typedef logic [RES_W-1:0] res_t;

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  // One read transaction, after the split
  typedef struct packed {
    logic [ID_MAX_W-1:0]   id;
    logic [ADDR_MAX_W-1:0] addr;
    logic [3:0]            axlen;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic                  relaxed;
    logic                  burst_last;
  } rd_txn_t;

  // What the response path needs of a tag
  typedef struct packed {
    logic                is_write;
    logic [ID_MAX_W-1:0] id;
    logic [2:0]          size;
    logic [5:0]          lane0;
    logic [5:0]          wrap_mask;
    logic [3:0]          axlen;
    logic                relaxed;
    logic                burst_last;
  } tag_info_t;

  // Burst answered locally with SLVERR
  typedef struct packed {
    logic [ID_MAX_W-1:0] id;
    logic [7:0]          beats_m1;
  } local_t;

  // Entry of the arrival order queue
  typedef struct packed {
    logic   is_local;
    logic   is_write;
    tag_t   tag;
    local_t local_answer;
  } arrive_t;

  // Entry of the read arrival order queue, one beat range of a tag
  typedef struct packed {
    logic               is_local;
    tag_t               tag;
    logic [3:0]         beat;
    logic [4:0]         beat_end;
    logic [STAMP_W-1:0] stamp;
    logic               fill;
    local_t             local_answer;
  } rd_arrive_t;

  // Place of an NP write message in its transaction and burst
  typedef struct packed {
    logic                first_msg;
    logic                last_msg;
    logic [ID_MAX_W-1:0] id;
    logic                relaxed;
    logic                burst_last;
  } wr_msg_t;

  // NP write beat held in the chunker's output stage
  typedef struct packed {
    msg_beat_t beat;
    wr_msg_t   msg;
  } wr_np_t;

  // Posted answer or answer from the far die
  typedef struct packed {
    logic                from_np;
    logic [ID_MAX_W-1:0] id;
    logic [1:0]          resp;
  } b_entry_t;

  // ===========================================================================
  // Lane helpers
  // ===========================================================================
  // Lanes inside which the beat address of a burst wraps; FIXED never moves
  function automatic logic [5:0] wrap_mask(input logic [1:0] burst, input logic [2:0] size,
                                           input logic [3:0] axlen);
    logic [10:0] span;
    span = (11'(axlen) + 11'd1) << size;
    if (burst == BURST_FIXED) begin
      return 6'd0;
    end else if (burst == BURST_WRAP && span < 11'd64) begin
      return 6'(span - 11'd1);
    end
    return 6'h3f;
  endfunction

  // Byte lane of beat n of a transaction whose first container is at lane0
  function automatic logic [5:0] beat_lane(input logic [5:0] lane0, input logic [3:0] beat,
                                           input logic [2:0] size, input logic [5:0] mask);
    logic [5:0] step;
    step = 6'((10'(beat) << size));
    return (lane0 & ~mask) | ((lane0 + step) & mask);
  endfunction

  // Bytes of a beat's container on the data bus
  function automatic logic [63:0] beat_window(input logic [5:0] lane, input logic [2:0] size);
    logic [6:0] bytes;
    logic [6:0] offset;
    bytes = 7'd1 << size;
    for (int b = 0; b < 64; b++) begin
      offset = 7'(b) - 7'(lane);
      beat_window[b] = 7'(b) >= 7'(lane) && offset < bytes;
    end
  endfunction

  // Bus rotated left by whole bytes, byte j taking byte j - amount
  function automatic logic [511:0] rotate_bytes(input logic [511:0] data, input logic [5:0] amount);
    for (int b = 0; b < 64; b++) begin
      rotate_bytes[b*8+:8] = data[8*int'(6'(6'(b)-amount))+:8];
    end
  endfunction

  // Address aligned down to the beat size
  function automatic logic [5:0] align_lane(input logic [5:0] lane, input logic [2:0] size);
    return lane & ~6'((7'd1 << size) - 7'd1);
  endfunction

  // Completion buffer slots before beat n of a transaction
  function automatic cbuf_addr_t beat_offset(input logic [4:0] beat, input logic [2:0] size);
    return cbuf_addr_t'(beat) << ((size > 3'd4) ? (size - 3'd4) : 3'd0);
  endfunction

  // Stamp satisfied by the count of posted writes done
  function automatic logic stamp_ok(input logic [STAMP_W-1:0] done,
                                    input logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] diff;
    diff = done - stamp;
    return !diff[STAMP_W-1];
  endfunction

  // Worse of two responses, EXOKAY read as OKAY
  function automatic logic [1:0] worse(input logic [1:0] a, input logic [1:0] b);
    logic [1:0] a_clean;
    logic [1:0] b_clean;
    a_clean = (a == RESP_EXOKAY) ? RESP_OKAY : a;
    b_clean = (b == RESP_EXOKAY) ? RESP_OKAY : b;
    return (a_clean > b_clean) ? a_clean : b_clean;
  endfunction

endpackage
