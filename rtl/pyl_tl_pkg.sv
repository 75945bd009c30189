// =============================================================================
// pyl_tl_pkg.sv : Transaction layer shared types and constants
// =============================================================================

package pyl_tl_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned DATA_W       = 512;
  localparam int unsigned DATA_BYTES   = DATA_W / 8;
  localparam int unsigned STRB_W       = DATA_BYTES;
  localparam int unsigned SLOT_W       = 128;
  localparam int unsigned SLOT_BYTES   = SLOT_W / 8;
  localparam int unsigned BEAT_SLOTS   = DATA_W / SLOT_W;
  localparam int unsigned SLOT_CNT_W   = 3;
  localparam int unsigned MSG_MAX      = 16;
  localparam int unsigned CHUNK_SLOTS  = 8;
  localparam int unsigned CHUNK_BYTES  = CHUNK_SLOTS * SLOT_BYTES;
  localparam int unsigned TXN_BEATS    = 16;
  localparam int unsigned SIZE_MAX     = 6;

  // Slot stream ports, as the link's AXI4-Stream ports
  localparam int unsigned AXIS_KEEP_W    = DATA_BYTES;
  localparam int unsigned AXIS_TX_USER_W = BEAT_SLOTS;
  localparam int unsigned AXIS_RX_USER_W = BEAT_SLOTS + 1;
  localparam int unsigned AXIS_ABORT_BIT = BEAT_SLOTS;

  // Header field widths; the port widths of the top may be narrower
  localparam int unsigned ADDR_MAX_W = 64;
  localparam int unsigned ID_MAX_W   = 16;
  localparam int unsigned TAG_FIELD_W = 8;

  // APB4 port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // ===========================================================================
  // Buffer sizes
  // ===========================================================================
  // Requester
  localparam int unsigned TAGS        = 64;
  localparam int unsigned TAG_W       = $clog2(TAGS);
  localparam int unsigned CBUF_SLOTS  = 512;
  localparam int unsigned CBUF_ADDR_W = $clog2(CBUF_SLOTS);
  localparam int unsigned AR_ENTRIES  = 4;

  // Receive queues, capacities sent in init
  localparam int unsigned RX_P_HDR    = 64;
  localparam int unsigned RX_P_DATA   = 512;
  localparam int unsigned RX_NP_HDR   = 64;
  localparam int unsigned RX_NP_DATA  = 128;

  // Transmit queues
  localparam int unsigned TX_P_HDR    = 16;
  localparam int unsigned TX_P_DATA   = 128;
  localparam int unsigned TX_NP_HDR   = 16;
  localparam int unsigned TX_NP_DATA  = 128;
  localparam int unsigned TX_CPL_HDR  = 16;
  localparam int unsigned TX_CPL_DATA = 128;

  // ===========================================================================
  // Counts and timers
  // ===========================================================================
  localparam int unsigned CREDIT_W     = 12;
  localparam int unsigned CAP_HDR_W    = 8;
  localparam int unsigned CAP_DATA_W   = 16;
  localparam int unsigned STAMP_W      = 16;
  localparam int unsigned CREDIT_BOUND = 16;
  localparam int unsigned QUIET_CYCLES = 1024;
  localparam int unsigned TIMEOUT_W    = 24;
  localparam int unsigned COUNT_W      = 8;
  localparam int unsigned COUNTER_W    = 32;

  // ===========================================================================
  // Message types, byte 0 bits 7:4 of the header slot
  // ===========================================================================
  // Bits 3:2 of the type are the class
  typedef enum logic [1:0] {
    CLASS_P    = 2'd0,
    CLASS_NP   = 2'd1,
    CLASS_CPL  = 2'd2,
    CLASS_CTRL = 2'd3
  } msg_class_e;

  typedef enum logic [3:0] {
    MSG_P_WR    = 4'h0,
    MSG_P_DATA  = 4'h1,
    MSG_NP_WR   = 4'h4,
    MSG_NP_DATA = 4'h5,
    MSG_NP_RD   = 4'h6,
    MSG_CPL_WR  = 4'h8,
    MSG_CPL_RD  = 4'h9,
    MSG_INIT    = 4'hC,
    MSG_CREDIT  = 4'hD
  } msg_type_e;

  // ===========================================================================
  // AXI4 codes
  // ===========================================================================
  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } resp_e;

  // ===========================================================================
  // Header slot
  // ===========================================================================
  typedef logic [SLOT_W-1:0] slot_t;

  // Bits 47:0, common to requests, data and completions
  typedef struct packed {
    logic [3:0]             qos;
    logic                   relaxed;
    logic                   strb;
    logic                   last;
    logic [4:0]             nbeats;
    logic [3:0]             beat;
    logic [ID_MAX_W-1:0]    id;
    logic [TAG_FIELD_W-1:0] tag;
    msg_type_e              mtype;
    logic [3:0]             len;
  } hdr_common_t;

  // Request and write data header
  typedef struct packed {
    logic [ADDR_MAX_W-1:0] addr;
    logic [2:0]            prot;
    logic [3:0]            cache;
    logic [1:0]            burst;
    logic [2:0]            size;
    logic [3:0]            axlen;
    hdr_common_t           common;
  } req_hdr_t;

  // Completion header, two response bits per beat of the chunk
  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [31:0] resp;
    logic [15:0] reserved_lo;
    hdr_common_t common;
  } cpl_hdr_t;

  // Init
  typedef struct packed {
    logic [55:0]           reserved_hi;
    logic [CAP_HDR_W-1:0]  p_held;
    logic [CAP_DATA_W-1:0] np_data;
    logic [CAP_HDR_W-1:0]  np_hdr;
    logic [CAP_DATA_W-1:0] p_data;
    logic [CAP_HDR_W-1:0]  p_hdr;
    logic [6:0]            reserved_lo;
    logic                  reply;
    msg_type_e             mtype;
    logic [3:0]            len;
  } init_hdr_t;

  // Credit update, running counts of freed credits
  typedef struct packed {
    logic [51:0]         reserved_hi;
    logic [CREDIT_W-1:0] np_data;
    logic [3:0]          reserved_3;
    logic [CREDIT_W-1:0] np_hdr;
    logic [3:0]          reserved_2;
    logic [CREDIT_W-1:0] p_data;
    logic [3:0]          reserved_1;
    logic [CREDIT_W-1:0] p_hdr;
    logic [7:0]          reserved_0;
    msg_type_e           mtype;
    logic [3:0]          len;
  } credit_hdr_t;

  // ===========================================================================
  // Internal message stream
  // ===========================================================================
  // One message per beat. The sop beat carries the header slot beside up to
  // four of the slots after it, so a 9-slot message takes two beats. Data
  // slots are a prefix of count. The stamp is meaningful on the sop beat of
  // NP and CPL messages only, and abort only on an eop beat of the receiver's
  // completion stream.
  typedef struct packed {
    slot_t                  hdr;
    slot_t [BEAT_SLOTS-1:0] slots;
    logic [SLOT_CNT_W-1:0]  count;
    logic                   sop;
    logic                   eop;
    logic                   abort;
    logic [STAMP_W-1:0]     stamp;
  } msg_beat_t;

  // Capacities and running credit counts, per class and kind
  typedef struct packed {
    logic [CAP_HDR_W-1:0]  p_hdr;
    logic [CAP_DATA_W-1:0] p_data;
    logic [CAP_HDR_W-1:0]  np_hdr;
    logic [CAP_DATA_W-1:0] np_data;
  } credit_cap_t;

  typedef struct packed {
    logic [CREDIT_W-1:0] p_hdr;
    logic [CREDIT_W-1:0] p_data;
    logic [CREDIT_W-1:0] np_hdr;
    logic [CREDIT_W-1:0] np_data;
  } credit_cnt_t;

  // ===========================================================================
  // AXI4 channels inside the layer, at the header field widths
  // ===========================================================================
  typedef struct packed {
    logic [ID_MAX_W-1:0]   id;
    logic [ADDR_MAX_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic                  relaxed;
  } axi_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [ID_MAX_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [ID_MAX_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  // ===========================================================================
  // Configuration, status and events
  // ===========================================================================
  typedef struct packed {
    logic                 enable;
    logic [TIMEOUT_W-1:0] cpl_timeout;
  } tl_cfg_t;

  typedef struct packed {
    logic               link_up;
    logic               session_up;
    logic               init_sent;
    logic               init_received;
    logic               draining;
    logic [7:0]         tags_used;
    logic [7:0]         mgr_outstanding;
  } tl_status_t;

  // Counter events, one pulse per cycle unless a count is given
  typedef struct packed {
    logic               p_sent;
    logic               np_sent;
    logic               cpl_sent;
    logic               p_received;
    logic               np_received;
    logic [1:0]         cpl_received;
    logic               txn_done;
    logic               slverr;
    logic               decerr;
    logic               timeout;
    logic               unexpected;
    logic               no_session;
    logic               aborted;
    logic               malformed;
    logic               p_failed;
    logic               p_lost;
    logic [COUNT_W-1:0] p_lost_count;
    logic               overdraw;
    logic               session_start;
    logic               session_end;
  } tl_events_t;

  typedef struct packed {
    logic txn_done;
    logic slverr;
    logic decerr;
    logic timeout;
    logic unexpected;
  } req_events_t;

  typedef struct packed {
    logic               p_sent;
    logic               np_sent;
    logic               cpl_sent;
    logic               p_lost;
    logic [COUNT_W-1:0] p_lost_count;
  } tx_events_t;

  // A read and a write completion can be passed in one cycle
  typedef struct packed {
    logic       p_received;
    logic       np_received;
    logic [1:0] cpl_received;
    logic       no_session;
    logic aborted;
    logic malformed;
    logic overdraw;
    logic session_start;
    logic session_end;
  } rx_events_t;

  typedef struct packed {
    logic p_failed;
  } cpl_events_t;

  // ===========================================================================
  // Units and clock enables
  // ===========================================================================
  localparam int unsigned UNITS     = 5;
  localparam int unsigned UNIT_REQ  = 0;
  localparam int unsigned UNIT_TX   = 1;
  localparam int unsigned UNIT_RX   = 2;
  localparam int unsigned UNIT_CPL  = 3;
  localparam int unsigned UNIT_REGS = 4;

  // ===========================================================================
  // Reset values of the configuration registers
  // ===========================================================================
  localparam logic [TIMEOUT_W-1:0] DEF_CPL_TIMEOUT = 24'h10_0000;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Slots taken by one beat of the given size
  function automatic logic [2:0] beat_slots(input logic [2:0] size);
    return (size > 3'd4) ? (3'd1 << (size - 3'd4)) : 3'd1;
  endfunction

  // Beats held by one chunk of the given size
  function automatic logic [3:0] chunk_beats(input logic [2:0] size);
    return (size > 3'd4) ? (4'd8 >> (size - 3'd4)) : 4'd8;
  endfunction

endpackage
