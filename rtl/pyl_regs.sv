// =============================================================================
// pyl_regs.sv : APB4 registers, counters and interrupts
// =============================================================================

module pyl_regs
  import pyl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Link
    output cfg_t    cfg_o,
    input  status_t status_i,
    input  events_t events_i,
    output logic    irq_o,
    output logic    busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Map
  // ===========================================================================
  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  localparam logic [WORD_W-1:0] W_ID = 10'h000;
  localparam logic [WORD_W-1:0] W_CTRL = 10'h001;
  localparam logic [WORD_W-1:0] W_STATUS = 10'h002;
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = 10'h003;
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = 10'h004;
  localparam logic [WORD_W-1:0] W_HOLD = 10'h005;
  localparam logic [WORD_W-1:0] W_ACK_BOUND = 10'h006;
  localparam logic [WORD_W-1:0] W_REPLAY_TIMEOUT = 10'h007;
  localparam logic [WORD_W-1:0] W_NAK_TIMEOUT = 10'h008;
  localparam logic [WORD_W-1:0] W_IDLE_COUNT = 10'h009;
  localparam logic [WORD_W-1:0] W_INIT_PERIOD = 10'h00a;
  localparam logic [WORD_W-1:0] W_WIDTH_TIMEOUT = 10'h00b;
  localparam logic [WORD_W-1:0] W_CREDIT_TIMEOUT = 10'h00c;
  localparam logic [WORD_W-1:0] W_QUIET = 10'h00d;
  localparam logic [WORD_W-1:0] W_COUNTER = 10'h040;

  localparam logic [31:0] ID_VALUE = 32'h504c_4c01;
  localparam int unsigned COUNTERS = 24;
  localparam int unsigned IRQS = 7;
  localparam int unsigned TIMERS = 8;

  // Timer registers, in map order
  localparam int unsigned T_HOLD = 0;
  localparam int unsigned T_REPLAY = 1;
  localparam int unsigned T_NAK = 2;
  localparam int unsigned T_IDLE = 3;
  localparam int unsigned T_INIT = 4;
  localparam int unsigned T_WIDTH = 5;
  localparam int unsigned T_CREDIT = 6;
  localparam int unsigned T_QUIET = 7;

  // Interrupt sources
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_PEER_RESET = 1;
  localparam int unsigned IRQ_RETRAIN = 2;
  localparam int unsigned IRQ_MALFORMED = 3;
  localparam int unsigned IRQ_PROTO_ERR = 4;
  localparam int unsigned IRQ_WIDTH_CHANGE = 5;
  localparam int unsigned IRQ_FRAME_ERR = 6;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                    decoded_q;
  logic                    decoded_d;
  logic   [           1:0] target_width_q;
  logic   [           1:0] target_width_d;
  logic                    target_width_wr_q;
  logic                    target_width_wr_d;
  logic                    width_pending_q;
  logic                    width_pending_d;
  logic                    standby_en_q;
  logic                    standby_en_d;
  logic                    wake_q;
  logic                    wake_d;
  logic   [      IRQS-1:0] irq_status_q;
  logic   [      IRQS-1:0] irq_status_d;
  logic   [      IRQS-1:0] irq_enable_q;
  logic   [      IRQS-1:0] irq_enable_d;
  logic                    irq_q;
  timer_t                  timer_q           [  TIMERS];
  timer_t                  timer_d           [  TIMERS];
  timer_t                  ack_cycles_q;
  timer_t                  ack_cycles_d;
  logic   [           7:0] ack_flits_q;
  logic   [           7:0] ack_flits_d;
  logic   [ COUNTER_W-1:0] counter_q         [COUNTERS];
  logic   [ COUNTER_W-1:0] counter_d         [COUNTERS];
  logic   [APB_DATA_W-1:0] rdata_q;
  logic                    slverr_q;

  // ===========================================================================
  // Access decode
  // ===========================================================================
  logic   [    WORD_W-1:0] word;
  logic                    access;
  logic                    write;
  logic                    mapped;
  logic                    read_only;
  logic                    is_counter;
  logic   [           4:0] counter_index;
  logic   [APB_DATA_W-1:0] strobe_mask;
  logic   [APB_DATA_W-1:0] rdata;
  logic   [  COUNTERS-1:0] increment;
  logic   [      IRQS-1:0] irq_source;
  logic                    unused_inputs;

  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  assign word          = paddr_i[APB_ADDR_W-1:2];
  assign access        = psel_i && penable_i && decoded_q;
  assign counter_index = word[4:0];
  assign is_counter    = word[WORD_W-1:5] == W_COUNTER[WORD_W-1:5] && counter_index < 5'(COUNTERS);
  assign mapped        = word <= W_QUIET || is_counter;
  assign read_only     = word == W_ID || word == W_STATUS;
  assign write         = access && pwrite_i && mapped && !read_only;

  for (genvar lane = 0; lane < APB_STRB_W; lane++) begin : g_strobe
    assign strobe_mask[8*lane+:8] = {8{pstrb_i[lane]}};
  end

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old_value,
                                                  logic [APB_DATA_W-1:0] new_value,
                                                  logic [APB_DATA_W-1:0] mask);
    merge = (old_value & ~mask) | (new_value & mask);
  endfunction

  // ===========================================================================
  // Counter events and interrupt sources
  // ===========================================================================
  assign increment = {
    events_i.link_up,
    events_i.credit_req,
    events_i.width_change,
    events_i.peer_reset,
    events_i.retrain,
    events_i.replay_timeout,
    events_i.rx_init,
    events_i.rx_control,
    events_i.rx_payload,
    events_i.tx_replay,
    events_i.tx_init,
    events_i.tx_control,
    events_i.tx_payload,
    events_i.first_mismatch,
    events_i.malformed,
    events_i.ack_bad,
    events_i.proto_drop,
    events_i.dup,
    events_i.frame_err,
    events_i.crc_fail,
    events_i.fec_uncorr,
    events_i.fec_corr[2],
    events_i.fec_corr[1],
    events_i.fec_corr[0]
  };

  always_comb begin
    irq_source                   = '0;
    irq_source[IRQ_LINK_UP]      = events_i.link_up;
    irq_source[IRQ_PEER_RESET]   = events_i.peer_reset;
    irq_source[IRQ_RETRAIN]      = events_i.retrain;
    irq_source[IRQ_MALFORMED]    = events_i.malformed;
    irq_source[IRQ_PROTO_ERR]    = events_i.proto_drop || events_i.ack_bad;
    irq_source[IRQ_WIDTH_CHANGE] = events_i.width_change;
    irq_source[IRQ_FRAME_ERR]    = events_i.frame_err;
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  always_comb begin
    target_width_d    = target_width_q;
    target_width_wr_d = 1'b0;
    width_pending_d   = 1'b0;
    standby_en_d      = standby_en_q;
    wake_d            = 1'b0;
    irq_enable_d      = irq_enable_q;
    irq_status_d      = irq_status_q;
    ack_cycles_d      = ack_cycles_q;
    ack_flits_d       = ack_flits_q;
    timer_d           = timer_q;

    // Control, a width of 3 is ignored. STATUS lags the manager by a cycle, so a new width shows
    // as busy here while its pulse is in flight, and in the manager's status from then on.
    if (write && word == W_CTRL) begin
      if (pstrb_i[0] && pwdata_i[1:0] != 2'd3) begin
        target_width_d    = pwdata_i[1:0];
        target_width_wr_d = 1'b1;
        width_pending_d   = pwdata_i[1:0] != status_i.tx_width || status_i.width_busy;
      end
      if (pstrb_i[1]) begin
        standby_en_d = pwdata_i[8];
        wake_d       = pwdata_i[9];
      end
    end

    // Interrupts, set wins over clear
    if (write && word == W_IRQ_STATUS && pstrb_i[0]) begin
      irq_status_d = irq_status_q & ~pwdata_i[IRQS-1:0];
    end
    irq_status_d |= irq_source;
    if (write && word == W_IRQ_ENABLE && pstrb_i[0]) irq_enable_d = pwdata_i[IRQS-1:0];

    // Timers
    if (write && word == W_ACK_BOUND) begin
      {ack_flits_d, ack_cycles_d} =
          24'(merge({8'h00, ack_flits_q, ack_cycles_q}, pwdata_i, strobe_mask));
    end
    for (int timer = 0; timer < TIMERS; timer++) begin
      if (write && word == timer_word(timer)) begin
        timer_d[timer] = 16'(merge({16'h0000, timer_q[timer]}, pwdata_i, strobe_mask));
      end
    end
  end

  function automatic logic [WORD_W-1:0] timer_word(int timer);
    unique case (timer)
      T_HOLD:   timer_word = W_HOLD;
      T_REPLAY: timer_word = W_REPLAY_TIMEOUT;
      T_NAK:    timer_word = W_NAK_TIMEOUT;
      T_IDLE:   timer_word = W_IDLE_COUNT;
      T_INIT:   timer_word = W_INIT_PERIOD;
      T_WIDTH:  timer_word = W_WIDTH_TIMEOUT;
      T_CREDIT: timer_word = W_CREDIT_TIMEOUT;
      default:  timer_word = W_QUIET;
    endcase
  endfunction

  // A write in the cycle of an event keeps the event
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_d[counter] = counter_q[counter];
      if (write && is_counter && counter_index == 5'(counter)) begin
        counter_d[counter] = merge(counter_q[counter], pwdata_i, strobe_mask);
      end
      counter_d[counter] = counter_d[counter] + COUNTER_W'(increment[counter]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_width_q    <= DEF_TARGET_WIDTH;
      target_width_wr_q <= 1'b0;
      width_pending_q   <= 1'b0;
      standby_en_q      <= 1'b1;
      wake_q            <= 1'b0;
      irq_status_q      <= '0;
      irq_enable_q      <= '0;
      irq_q             <= 1'b0;
      ack_cycles_q      <= DEF_ACK_CYCLES;
      ack_flits_q       <= DEF_ACK_FLITS;
      timer_q[T_HOLD]   <= DEF_HOLD;
      timer_q[T_REPLAY] <= DEF_REPLAY_TIMEOUT;
      timer_q[T_NAK]    <= DEF_NAK_TIMEOUT;
      timer_q[T_IDLE]   <= DEF_IDLE_COUNT;
      timer_q[T_INIT]   <= DEF_INIT_PERIOD;
      timer_q[T_WIDTH]  <= DEF_WIDTH_TIMEOUT;
      timer_q[T_CREDIT] <= DEF_CREDIT_TIMEOUT;
      timer_q[T_QUIET]  <= DEF_QUIET;
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counter_q[counter] <= '0;
      end
    end else begin
      target_width_q    <= target_width_d;
      target_width_wr_q <= target_width_wr_d;
      width_pending_q   <= width_pending_d;
      standby_en_q      <= standby_en_d;
      wake_q            <= wake_d;
      irq_status_q      <= irq_status_d;
      irq_enable_q      <= irq_enable_d;
      irq_q             <= |(irq_status_d & irq_enable_d);
      ack_cycles_q      <= ack_cycles_d;
      ack_flits_q       <= ack_flits_d;
      timer_q           <= timer_d;
      counter_q         <= counter_d;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  always_comb begin
    rdata = '0;
    unique case (word)
      W_ID:             rdata = ID_VALUE;
      W_CTRL:           rdata = {23'd0, standby_en_q, 6'd0, target_width_q};
      W_STATUS: begin
        rdata[2:0]   = status_i.link_state;
        rdata[5:4]   = status_i.tx_width;
        rdata[7:6]   = status_i.rx_width;
        rdata[15:8]  = status_i.lane_en;
        rdata[23:16] = status_i.lane_ready;
        rdata[24]    = status_i.eidle_req;
        rdata[25]    = status_i.eidle_ack;
        rdata[26]    = status_i.width_busy || width_pending_q;
        rdata[27]    = status_i.replay_empty;
        rdata[28]    = status_i.rxbuf_empty;
      end
      W_IRQ_STATUS:     rdata = 32'(irq_status_q);
      W_IRQ_ENABLE:     rdata = 32'(irq_enable_q);
      W_HOLD:           rdata = 32'(timer_q[T_HOLD]);
      W_ACK_BOUND:      rdata = {8'd0, ack_flits_q, ack_cycles_q};
      W_REPLAY_TIMEOUT: rdata = 32'(timer_q[T_REPLAY]);
      W_NAK_TIMEOUT:    rdata = 32'(timer_q[T_NAK]);
      W_IDLE_COUNT:     rdata = 32'(timer_q[T_IDLE]);
      W_INIT_PERIOD:    rdata = 32'(timer_q[T_INIT]);
      W_WIDTH_TIMEOUT:  rdata = 32'(timer_q[T_WIDTH]);
      W_CREDIT_TIMEOUT: rdata = 32'(timer_q[T_CREDIT]);
      W_QUIET:          rdata = 32'(timer_q[T_QUIET]);
      default:          if (is_counter) rdata = counter_q[counter_index];
    endcase
  end

  // Read data and error are decoded in every selected cycle that does not complete an access
  // and presented from registers, with PREADY, in the next. A compliant access is decoded in its
  // setup phase. One whose setup phase fell in reset gets one wait state.
  assign decoded_d = psel_i && !(penable_i && decoded_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
      rdata_q   <= '0;
      slverr_q  <= 1'b0;
    end else begin
      decoded_q <= decoded_d;
      rdata_q   <= (decoded_d && !pwrite_i) ? rdata : '0;
      slverr_q  <= decoded_d && (!mapped || (pwrite_i && read_only));
    end
  end

  assign prdata_o = rdata_q;
  assign pready_o = decoded_q;
  assign pslverr_o = slverr_q;
  assign irq_o = irq_q;

  // The write pulses and a decode left by a dropped PSEL must clear before the clock stops
  assign busy_o = decoded_q || target_width_wr_q || width_pending_q || wake_q;

  assign cfg_o = '{
          target_width: width_e'(target_width_q),
          target_width_wr: target_width_wr_q,
          standby_en: standby_en_q,
          wake: wake_q,
          hold: timer_q[T_HOLD],
          ack_cycles: ack_cycles_q,
          ack_flits: ack_flits_q,
          replay_timeout: timer_q[T_REPLAY],
          nak_timeout: timer_q[T_NAK],
          idle_count: timer_q[T_IDLE],
          init_period: timer_q[T_INIT],
          width_timeout: timer_q[T_WIDTH],
          credit_timeout: timer_q[T_CREDIT],
          quiet: timer_q[T_QUIET]
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_penable_after_setup, psel_i && penable_i |-> $past(psel_i))
  `PYL_ASSERT(a_slverr_in_access, pslverr_o |-> psel_i && penable_i)
  `PYL_ASSERT(a_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `PYL_ASSERT(a_width_legal, target_width_q != 2'd3)
  `PYL_ASSERT(a_width_wr_pulse, target_width_wr_q |-> $past(write && word == W_CTRL) && busy_o)
  `PYL_ASSERT(a_width_pending_pulse, width_pending_q |-> target_width_wr_q)
  `PYL_ASSERT(a_ready_decoded, pready_o |-> $past(psel_i))
  `PYL_ASSERT(a_wake_pulse, wake_q |-> $past(write && word == W_CTRL) && busy_o)
  `PYL_ASSERT_KNOWN(a_prdata_known, psel_i && penable_i && !pwrite_i ? prdata_o : '0)
  `PYL_ASSERT_KNOWN(a_irq_known, irq_o)
  `PYL_COVER(c_counter_write_event, write && is_counter && increment[counter_index])
  `PYL_COVER(c_irq_set_wins, write && word == W_IRQ_STATUS && |(irq_source & pwdata_i[IRQS-1:0]))

endmodule
