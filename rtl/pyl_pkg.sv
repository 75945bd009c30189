// =============================================================================
// pyl_pkg.sv : Poissy-LL shared types and constants
// =============================================================================

package pyl_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned LANES          = 8;
  localparam int unsigned LANE_W         = 64;
  localparam int unsigned BEAT_W         = 512;
  localparam int unsigned BEAT_BYTES     = 64;
  localparam int unsigned FLIT_BYTES     = 256;
  localparam int unsigned FLIT_W         = FLIT_BYTES * 8;
  localparam int unsigned BEATS          = 4;
  localparam int unsigned BEAT_IDX_W     = 2;
  localparam int unsigned SLOT_W         = 128;
  localparam int unsigned SLOT_BYTES     = 16;
  localparam int unsigned SLOTS          = 15;
  localparam int unsigned BEAT_SLOTS     = 4;
  localparam int unsigned PAYLOAD_W      = SLOTS * SLOT_W;
  localparam int unsigned HDR_BYTES      = 6;
  localparam int unsigned HDR_W          = HDR_BYTES * 8;
  localparam int unsigned PAYLOAD_OFFSET = 6;
  localparam int unsigned CRC_OFFSET     = 246;
  localparam int unsigned RS_OFFSET      = 250;
  localparam int unsigned MSG_MAX_SLOTS  = 16;

  // AXI4-Stream ports
  localparam int unsigned AXIS_DATA_W    = BEAT_W;
  localparam int unsigned AXIS_KEEP_W    = BEAT_W / 8;
  localparam int unsigned AXIS_TX_USER_W = BEAT_SLOTS;
  localparam int unsigned AXIS_RX_USER_W = BEAT_SLOTS + 1;
  localparam int unsigned AXIS_ABORT_BIT = BEAT_SLOTS;

  // APB4 port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // ===========================================================================
  // Link protocol
  // ===========================================================================
  localparam int unsigned SEQ_W        = 10;
  localparam int unsigned SEQ_MOD      = 1 << SEQ_W;
  localparam int unsigned WINDOW       = 64;
  localparam int unsigned WIN_IDX_W    = 6;
  localparam int unsigned CREDIT_W     = 7;
  localparam int unsigned CREDITS_INIT = 64;
  localparam int unsigned NAK_W        = 7;
  localparam int unsigned PMSG_W       = 4;
  localparam int unsigned SLOT_IDX_W   = 4;
  localparam int unsigned MAX_REPLAYS  = 4;
  localparam int unsigned REPLAY_CNT_W = 3;
  localparam int unsigned NO_FIRST     = 15;

  localparam int unsigned TIMER_W      = 16;
  localparam int unsigned COUNTER_W    = 32;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [NAK_W-1:0] nak_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [PAYLOAD_W-1:0] payload_t;

  typedef enum logic [1:0] {
    FLIT_PAYLOAD = 2'd0,
    FLIT_CONTROL = 2'd1,
    FLIT_INIT    = 2'd2,
    FLIT_RSVD    = 2'd3
  } flit_type_e;

  // Power message field of payload and control flits
  typedef enum logic [PMSG_W-1:0] {
    PMSG_NONE       = 4'd0,
    PMSG_REQ_X8     = 4'd1,
    PMSG_REQ_X4     = 4'd2,
    PMSG_REQ_X2     = 4'd3,
    PMSG_ACK_X8     = 4'd5,
    PMSG_ACK_X4     = 4'd6,
    PMSG_ACK_X2     = 4'd7,
    PMSG_RETRAIN    = 4'd8,
    PMSG_CREDIT_REQ = 4'd9,
    PMSG_REQ1_X8    = 4'd10,
    PMSG_REQ1_X4    = 4'd11,
    PMSG_REQ1_X2    = 4'd12,
    PMSG_ACK1_X8    = 4'd13,
    PMSG_ACK1_X4    = 4'd14,
    PMSG_ACK1_X2    = 4'd15
  } pmsg_e;

  // Power message field of init flits
  localparam int unsigned INIT_SEEN_BIT = 0;
  localparam int unsigned INIT_UP_BIT   = 1;

  // Header, bit i is bit (i mod 8) of flit byte (i div 8)
  typedef struct packed {
    slot_idx_t  slots;   // 47:44
    slot_idx_t  first;   // 43:40
    logic [PMSG_W-1:0] pmsg;  // 39:36
    credit_t    credit;  // 35:29
    nak_t       nak;     // 28:22
    seq_t       ack;     // 21:12
    seq_t       seq;     // 11:2
    flit_type_e ftype;   // 1:0
  } hdr_t;

  // Link-control fields filled at transmission
  typedef struct packed {
    logic [PMSG_W-1:0] pmsg;
    credit_t           credit;
    nak_t              nak;
    seq_t              ack;
  } lc_fields_t;

  // ===========================================================================
  // Widths and link states
  // ===========================================================================
  typedef enum logic [1:0] {
    WIDTH_X2 = 2'd0,
    WIDTH_X4 = 2'd1,
    WIDTH_X8 = 2'd2
  } width_e;

  typedef enum logic [2:0] {
    LINK_QUIET   = 3'd0,
    LINK_INIT    = 3'd1,
    LINK_UP      = 3'd2,
    LINK_RETRAIN = 3'd3,
    LINK_STANDBY = 3'd4,
    LINK_WAKE    = 3'd5
  } link_state_e;

  function automatic lane_mask_t width_lanes(width_e width);
    unique case (width)
      WIDTH_X8: width_lanes = 8'hff;
      WIDTH_X4: width_lanes = 8'h0f;
      default:  width_lanes = 8'h03;
    endcase
  endfunction

  // Cycles one beat occupies on the lanes
  function automatic logic [2:0] width_beat_cycles(width_e width);
    unique case (width)
      WIDTH_X8: width_beat_cycles = 3'd1;
      WIDTH_X4: width_beat_cycles = 3'd2;
      default:  width_beat_cycles = 3'd4;
    endcase
  endfunction

  // Width request and acknowledge codes, with the request's tag bit
  function automatic logic [PMSG_W-1:0] pmsg_req(width_e width, logic tag = 1'b0);
    unique case (width)
      WIDTH_X8: pmsg_req = tag ? PMSG_REQ1_X8 : PMSG_REQ_X8;
      WIDTH_X4: pmsg_req = tag ? PMSG_REQ1_X4 : PMSG_REQ_X4;
      default:  pmsg_req = tag ? PMSG_REQ1_X2 : PMSG_REQ_X2;
    endcase
  endfunction

  function automatic logic [PMSG_W-1:0] pmsg_ack(width_e width, logic tag = 1'b0);
    unique case (width)
      WIDTH_X8: pmsg_ack = tag ? PMSG_ACK1_X8 : PMSG_ACK_X8;
      WIDTH_X4: pmsg_ack = tag ? PMSG_ACK1_X4 : PMSG_ACK_X4;
      default:  pmsg_ack = tag ? PMSG_ACK1_X2 : PMSG_ACK_X2;
    endcase
  endfunction

  function automatic logic pmsg_is_req(logic [PMSG_W-1:0] code);
    return (code >= PMSG_REQ_X8 && code <= PMSG_REQ_X2)
        || (code >= PMSG_REQ1_X8 && code <= PMSG_REQ1_X2);
  endfunction

  function automatic logic pmsg_is_ack(logic [PMSG_W-1:0] code);
    return (code >= PMSG_ACK_X8 && code <= PMSG_ACK_X2)
        || (code >= PMSG_ACK1_X8);
  endfunction

  function automatic logic pmsg_tag(logic [PMSG_W-1:0] code);
    return code >= PMSG_REQ1_X8;
  endfunction

  function automatic width_e pmsg_width(logic [PMSG_W-1:0] code);
    unique case (code)
      PMSG_REQ_X8, PMSG_ACK_X8, PMSG_REQ1_X8, PMSG_ACK1_X8: pmsg_width = WIDTH_X8;
      PMSG_REQ_X4, PMSG_ACK_X4, PMSG_REQ1_X4, PMSG_ACK1_X4: pmsg_width = WIDTH_X4;
      default:                                              pmsg_width = WIDTH_X2;
    endcase
  endfunction

  // ===========================================================================
  // Unit bundles
  // ===========================================================================

  // Closed flit from the packer
  typedef struct packed {
    slot_idx_t slots;
    slot_idx_t first;
    payload_t  payload;
  } tx_flit_t;

  // Transmit beat, flit bytes 64b to 64b+63
  typedef struct packed {
    logic       sof;
    logic       eof;
    beat_data_t data;
  } tx_beat_t;

  // Verified flit from the decoder
  typedef struct packed {
    hdr_t     hdr;
    payload_t payload;
  } rx_flit_t;

  // Flit handed to the unpacker
  typedef struct packed {
    slot_idx_t slots;
    slot_idx_t first;
    payload_t  payload;
  } up_flit_t;

  // ===========================================================================
  // Clock-gated units
  // ===========================================================================
  localparam int unsigned UNIT_PACK  = 0;
  localparam int unsigned UNIT_RETRY = 1;
  localparam int unsigned UNIT_LCTRL = 2;
  localparam int unsigned UNIT_ENC   = 3;
  localparam int unsigned UNIT_LTX   = 4;
  localparam int unsigned UNIT_LRX   = 5;
  localparam int unsigned UNIT_DEC   = 6;
  localparam int unsigned UNIT_TRK   = 7;
  localparam int unsigned UNIT_UNPK  = 8;
  localparam int unsigned UNIT_REGS  = 9;
  localparam int unsigned UNITS      = 10;

  typedef logic [UNITS-1:0] unit_vec_t;

  // ===========================================================================
  // Configuration, status and counter events
  // ===========================================================================
  typedef struct packed {
    width_e target_width;
    logic   target_width_wr;
    logic   standby_en;
    logic   wake;
    timer_t hold;
    timer_t ack_cycles;
    logic [7:0] ack_flits;
    timer_t replay_timeout;
    timer_t nak_timeout;
    timer_t idle_count;
    timer_t init_period;
    timer_t width_timeout;
    timer_t credit_timeout;
    timer_t quiet;
  } cfg_t;

  typedef struct packed {
    link_state_e link_state;
    width_e      tx_width;
    width_e      rx_width;
    lane_mask_t  lane_en;
    lane_mask_t  lane_ready;
    logic        eidle_req;
    logic        eidle_ack;
    logic        width_busy;
    logic        replay_empty;
    logic        rxbuf_empty;
  } status_t;

  typedef struct packed {
    logic [2:0] fec_corr;
    logic       fec_uncorr;
    logic       crc_fail;
    logic       frame_err;
    logic       dup;
    logic       proto_drop;
    logic       ack_bad;
    logic       malformed;
    logic       first_mismatch;
    logic       tx_payload;
    logic       tx_control;
    logic       tx_init;
    logic       tx_replay;
    logic       rx_payload;
    logic       rx_control;
    logic       rx_init;
    logic       replay_timeout;
    logic       retrain;
    logic       peer_reset;
    logic       width_change;
    logic       credit_req;
    logic       link_up;
  } events_t;

  // ===========================================================================
  // Reset values of the configuration registers
  // ===========================================================================
  localparam width_e DEF_TARGET_WIDTH   = WIDTH_X8;
  localparam timer_t DEF_HOLD           = 16'd40;
  localparam timer_t DEF_ACK_CYCLES     = 16'd64;
  localparam logic [7:0] DEF_ACK_FLITS  = 8'd16;
  localparam timer_t DEF_REPLAY_TIMEOUT = 16'd512;
  localparam timer_t DEF_NAK_TIMEOUT    = 16'd256;
  localparam timer_t DEF_IDLE_COUNT     = 16'd256;
  localparam timer_t DEF_INIT_PERIOD    = 16'd128;
  localparam timer_t DEF_WIDTH_TIMEOUT  = 16'd512;
  localparam timer_t DEF_CREDIT_TIMEOUT = 16'd512;
  localparam timer_t DEF_QUIET          = 16'd512;

endpackage
