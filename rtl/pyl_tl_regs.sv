// =============================================================================
// pyl_tl_regs.sv : Transaction layer APB4 registers and counters
// =============================================================================

module pyl_tl_regs
  import pyl_tl_pkg::*;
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

    // Layer
    input  tl_status_t status_i,
    input  tl_events_t events_i,
    output tl_cfg_t    cfg_o,
    output logic       irq_o,
    output logic       busy_o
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
  localparam logic [WORD_W-1:0] W_CPL_TIMEOUT = 10'h005;
  localparam logic [WORD_W-1:0] W_COUNTER = 10'h040;

  localparam logic [31:0] ID_VALUE = 32'h504c_5401;
  localparam int unsigned COUNTERS = 19;
  localparam int unsigned IRQS = 6;

  // Interrupt sources
  localparam int unsigned IRQ_SESSION_UP = 0;
  localparam int unsigned IRQ_SESSION_END = 1;
  localparam int unsigned IRQ_TIMEOUT = 2;
  localparam int unsigned IRQ_P_FAILED = 3;
  localparam int unsigned IRQ_PROTO_ERR = 4;
  localparam int unsigned IRQ_P_LOST = 5;

  // Counters that add a count
  localparam int unsigned C_CPL_RECEIVED = 5;
  localparam int unsigned C_P_LOST = 15;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                  decoded_q;
  logic                  decoded_d;
  logic                  enable_q;
  logic                  enable_d;
  logic [ TIMEOUT_W-1:0] timeout_q;
  logic [ TIMEOUT_W-1:0] timeout_d;
  logic [      IRQS-1:0] irq_status_q;
  logic [      IRQS-1:0] irq_status_d;
  logic [      IRQS-1:0] irq_enable_q;
  logic [      IRQS-1:0] irq_enable_d;
  logic                  irq_q;
  logic [ COUNTER_W-1:0] counter_q     [COUNTERS];
  logic [ COUNTER_W-1:0] counter_d     [COUNTERS];
  logic [APB_DATA_W-1:0] rdata_q;
  logic                  slverr_q;

  // ===========================================================================
  // Access decode
  // ===========================================================================
  logic [    WORD_W-1:0] word;
  logic                  access;
  logic                  write;
  logic                  mapped;
  logic                  read_only;
  logic                  is_counter;
  logic [           4:0] counter_index;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] rdata;
  logic [  COUNTERS-1:0] increment;
  logic [      IRQS-1:0] irq_source;
  logic                  unused_inputs;

  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  assign word          = paddr_i[APB_ADDR_W-1:2];
  assign access        = psel_i && penable_i && decoded_q;
  assign counter_index = word[4:0];
  assign is_counter    = word[WORD_W-1:5] == W_COUNTER[WORD_W-1:5] && counter_index < 5'(COUNTERS);
  assign mapped        = word <= W_CPL_TIMEOUT || is_counter;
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
    events_i.session_end,
    events_i.session_start,
    events_i.overdraw,
    events_i.p_lost,
    events_i.p_failed,
    events_i.malformed,
    events_i.aborted,
    events_i.no_session,
    events_i.unexpected,
    events_i.timeout,
    events_i.decerr,
    events_i.slverr,
    events_i.txn_done,
    |events_i.cpl_received,
    events_i.np_received,
    events_i.p_received,
    events_i.cpl_sent,
    events_i.np_sent,
    events_i.p_sent
  };

  always_comb begin
    irq_source                  = '0;
    irq_source[IRQ_SESSION_UP]  = events_i.session_start;
    irq_source[IRQ_SESSION_END] = events_i.session_end;
    irq_source[IRQ_TIMEOUT]     = events_i.timeout;
    irq_source[IRQ_P_FAILED]    = events_i.p_failed;
    irq_source[IRQ_PROTO_ERR]   = events_i.malformed || events_i.overdraw || events_i.unexpected;
    irq_source[IRQ_P_LOST]      = events_i.p_lost;
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  always_comb begin
    enable_d     = enable_q;
    timeout_d    = timeout_q;
    irq_enable_d = irq_enable_q;
    irq_status_d = irq_status_q;

    if (write && word == W_CTRL && pstrb_i[0]) enable_d = pwdata_i[0];
    if (write && word == W_CPL_TIMEOUT) begin
      timeout_d = TIMEOUT_W'(merge(32'(timeout_q), pwdata_i, strobe_mask));
    end
    if (write && word == W_IRQ_ENABLE && pstrb_i[0]) irq_enable_d = pwdata_i[IRQS-1:0];

    // Set wins over clear
    if (write && word == W_IRQ_STATUS && pstrb_i[0]) begin
      irq_status_d = irq_status_q & ~pwdata_i[IRQS-1:0];
    end
    irq_status_d |= irq_source;
  end

  // A write in the cycle of an event keeps the event
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_d[counter] = counter_q[counter];
      if (write && is_counter && counter_index == 5'(counter)) begin
        counter_d[counter] = merge(counter_q[counter], pwdata_i, strobe_mask);
      end
      if (counter == C_P_LOST) begin
        if (events_i.p_lost) counter_d[counter] += COUNTER_W'(events_i.p_lost_count);
      end else if (counter == C_CPL_RECEIVED) begin
        counter_d[counter] += COUNTER_W'(events_i.cpl_received);
      end else begin
        counter_d[counter] += COUNTER_W'(increment[counter]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b1;
      timeout_q    <= DEF_CPL_TIMEOUT;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counter_q[counter] <= '0;
      end
    end else begin
      enable_q     <= enable_d;
      timeout_q    <= timeout_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
      counter_q    <= counter_d;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================
  // STATUS is taken from the layer in the setup phase and presented from the
  // read register, so it is one cycle old and needs no clock while idle
  always_comb begin
    rdata = '0;
    unique case (word)
      W_ID:          rdata = ID_VALUE;
      W_CTRL:        rdata = 32'(enable_q);
      W_STATUS: begin
        rdata[0]     = status_i.link_up;
        rdata[1]     = status_i.session_up;
        rdata[2]     = status_i.init_sent;
        rdata[3]     = status_i.init_received;
        rdata[4]     = status_i.draining;
        rdata[15:8]  = status_i.tags_used;
        rdata[23:16] = status_i.mgr_outstanding;
      end
      W_IRQ_STATUS:  rdata = 32'(irq_status_q);
      W_IRQ_ENABLE:  rdata = 32'(irq_enable_q);
      W_CPL_TIMEOUT: rdata = 32'(timeout_q);
      default:       if (is_counter) rdata = counter_q[counter_index];
    endcase
  end

  // Read data and error are decoded in every selected cycle that does not
  // complete an access and presented with PREADY in the next. A transfer whose
  // setup phase fell in reset gets one wait state.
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

  assign prdata_o  = rdata_q;
  assign pready_o  = decoded_q;
  assign pslverr_o = slverr_q;
  assign irq_o     = irq_q;

  // A decode left by a dropped PSEL must clear before the clock stops
  assign busy_o    = decoded_q;

  assign cfg_o     = '{enable: enable_q, cpl_timeout: timeout_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_penable_after_setup, psel_i && penable_i |-> $past(psel_i))
  `PYL_ASSERT(a_slverr_in_access, pslverr_o |-> psel_i && penable_i)
  `PYL_ASSERT(a_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `PYL_ASSERT(a_ready_decoded, pready_o |-> $past(psel_i))
  `PYL_ASSERT_KNOWN(a_prdata_known, psel_i && penable_i && !pwrite_i ? prdata_o : '0)
  `PYL_ASSERT_KNOWN(a_irq_known, irq_o)
  `PYL_COVER(c_counter_write_event, write && is_counter && increment[counter_index])
  `PYL_COVER(c_irq_set_wins, write && word == W_IRQ_STATUS && |(irq_source & pwdata_i[IRQS-1:0]))

endmodule
