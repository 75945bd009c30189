// =============================================================================
// tb_regs.sv : Unit testbench of the APB registers
// =============================================================================

module tb_regs;

  import pyl_pkg::*;

  localparam int unsigned COUNTERS = 24;
  localparam int unsigned IRQS = 7;
  localparam int unsigned WATCHDOG = 200000;

  // ===========================================================================
  // Register map from the specification
  // ===========================================================================
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS = 12'h00c;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] A_HOLD = 12'h014;
  localparam logic [11:0] A_ACK_BOUND = 12'h018;
  localparam logic [11:0] A_REPLAY_TIMEOUT = 12'h01c;
  localparam logic [11:0] A_NAK_TIMEOUT = 12'h020;
  localparam logic [11:0] A_IDLE_COUNT = 12'h024;
  localparam logic [11:0] A_INIT_PERIOD = 12'h028;
  localparam logic [11:0] A_WIDTH_TIMEOUT = 12'h02c;
  localparam logic [11:0] A_CREDIT_TIMEOUT = 12'h030;
  localparam logic [11:0] A_QUIET = 12'h034;
  localparam logic [11:0] A_COUNTER = 12'h100;

  localparam logic [11:0] RW_ADDR[12] = '{
      A_CTRL,
      A_IRQ_ENABLE,
      A_HOLD,
      A_ACK_BOUND,
      A_REPLAY_TIMEOUT,
      A_NAK_TIMEOUT,
      A_IDLE_COUNT,
      A_INIT_PERIOD,
      A_WIDTH_TIMEOUT,
      A_CREDIT_TIMEOUT,
      A_QUIET,
      A_IRQ_STATUS
  };
  localparam logic [31:0] RW_RESET[12] = '{
      32'h0000_0102,
      32'h0,
      32'h28,
      32'h0010_0040,
      32'h200,
      32'h100,
      32'h100,
      32'h80,
      32'h200,
      32'h200,
      32'h200,
      32'h0
  };
  localparam logic [31:0] RW_MASK[12] = '{
      32'h0000_0103,
      32'h7f,
      32'hffff,
      32'h00ff_ffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'h7f
  };

  localparam logic [11:0] UNMAPPED[8] = '{
      12'h038,
      12'h03c,
      12'h0fc,
      12'h160,
      12'h17c,
      12'h200,
      12'h800,
      12'hffc
  };

  // ===========================================================================
  // Design under test on its own clock gate
  // ===========================================================================
  logic           clk;
  logic           rst_n;
  logic           gclk;
  logic    [11:0] paddr;
  logic           psel;
  logic           penable;
  logic           pwrite;
  logic    [31:0] pwdata;
  logic    [ 3:0] pstrb;
  logic    [ 2:0] pprot;
  logic    [31:0] prdata;
  logic           pready;
  logic           pslverr;
  cfg_t           cfg;
  status_t        status;
  events_t        events;
  logic           irq;
  logic           busy;

  pyl_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (busy | psel | (|events)),
      .test_en_i(1'b0),
      .gclk_o   (gclk)
  );

  pyl_regs u_dut (
      .clk_i    (gclk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (pprot),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .cfg_o    (cfg),
      .status_i (status),
      .events_i (events),
      .irq_o    (irq),
      .busy_o   (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  string              test_name;
  int unsigned        cycle;
  int unsigned        seed;
  logic        [31:0] exp_rw            [      12];
  logic        [31:0] exp_counter       [COUNTERS];
  logic        [ 6:0] exp_irq_status;
  logic               exp_irq;
  int unsigned        width_pulses;
  int unsigned        exp_width_pulses;
  logic               exp_wake;
  logic               exp_width_pending;
  int unsigned        wake_pulses;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{strb[b]}};
  endfunction

  function automatic logic [COUNTERS-1:0] event_vector(events_t ev);
    event_vector = {
      ev.link_up,
      ev.credit_req,
      ev.width_change,
      ev.peer_reset,
      ev.retrain,
      ev.replay_timeout,
      ev.rx_init,
      ev.rx_control,
      ev.rx_payload,
      ev.tx_replay,
      ev.tx_init,
      ev.tx_control,
      ev.tx_payload,
      ev.first_mismatch,
      ev.malformed,
      ev.ack_bad,
      ev.proto_drop,
      ev.dup,
      ev.frame_err,
      ev.crc_fail,
      ev.fec_uncorr,
      ev.fec_corr[2],
      ev.fec_corr[1],
      ev.fec_corr[0]
    };
  endfunction

  function automatic logic [6:0] irq_sources(events_t ev);
    irq_sources = {
      ev.frame_err,
      ev.width_change,
      ev.proto_drop | ev.ack_bad,
      ev.malformed,
      ev.retrain,
      ev.peer_reset,
      ev.link_up
    };
  endfunction

  function automatic int rw_index(logic [11:0] addr);
    rw_index = -1;
    for (int i = 0; i < 12; i++) if (RW_ADDR[i] == addr) rw_index = i;
  endfunction

  function automatic logic [31:0] status_word(status_t st);
    status_word = {
      3'd0,
      st.rxbuf_empty,
      st.replay_empty,
      st.width_busy,
      st.eidle_ack,
      st.eidle_req,
      st.lane_ready,
      st.lane_en,
      st.rx_width,
      st.tx_width,
      1'b0,
      st.link_state
    };
  endfunction

  function automatic logic [31:0] expected_read(logic [11:0] addr);
    int index;
    index = rw_index(addr);
    if (addr == A_ID) return 32'h504c_4c01;
    if (addr == A_STATUS) return status_word(status) | {5'd0, exp_width_pending, 26'd0};
    if (addr == A_IRQ_STATUS) return {25'd0, exp_irq_status};
    if (index >= 0) return exp_rw[index];
    if (addr >= A_COUNTER && 32'(addr) < 32'(A_COUNTER) + 4 * COUNTERS)
      return exp_counter[(addr-A_COUNTER)/4];
    return 32'h0;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < 12; i++) exp_rw[i] = RW_RESET[i];
    for (int k = 0; k < COUNTERS; k++) exp_counter[k] = '0;
    exp_irq_status    = '0;
    exp_irq           = 1'b0;
    exp_wake          = 1'b0;
    exp_width_pending = 1'b0;
  endtask

  // Model update at every clock edge out of reset
  always @(posedge clk) begin
    logic                write;
    logic [COUNTERS-1:0] inc;
    int                  index;
    logic [        31:0] mask;
    if (!rst_n) begin
      model_reset();
    end else begin
      write = psel && penable && pwrite && pready;
      mask  = strobe_mask(pstrb);
      inc   = event_vector(events);
      index = rw_index(paddr);
      for (int k = 0; k < COUNTERS; k++) begin
        if (write && paddr == A_COUNTER + 12'(4 * k)) begin
          exp_counter[k] = (exp_counter[k] & ~mask) | (pwdata & mask);
        end
        exp_counter[k] += 32'(inc[k]);
      end
      if (write && paddr == A_IRQ_STATUS) exp_irq_status &= ~(pwdata[6:0] & mask[6:0]);
      exp_irq_status |= irq_sources(events);
      if (write && index >= 0 && paddr != A_IRQ_STATUS) begin
        if (paddr == A_CTRL) begin
          if (pstrb[0] && pwdata[1:0] != 2'd3) begin
            exp_rw[index][1:0] = pwdata[1:0];
            exp_width_pulses++;
          end
          if (pstrb[1]) exp_rw[index][8] = pwdata[8];
        end else begin
          exp_rw[index] = ((exp_rw[index] & ~mask) | (pwdata & mask)) & RW_MASK[index];
        end
      end
      exp_rw[rw_index(A_IRQ_STATUS)] = {25'd0, exp_irq_status};
      exp_irq = |(exp_irq_status & exp_rw[rw_index(A_IRQ_ENABLE)][6:0]);
      exp_wake = write && paddr == A_CTRL && pstrb[1] && pwdata[9];

      // WIDTH_BUSY is read as set in the cycle after a write of a width other than the one in
      // force, after which the manager's own status carries it
      exp_width_pending = write && paddr == A_CTRL && pstrb[0] && pwdata[1:0] != 2'd3
          && (pwdata[1:0] != status.tx_width || status.width_busy);
    end
  end

  // ===========================================================================
  // Checks every cycle
  // ===========================================================================
  int unsigned errors;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endtask

  logic armed;

  // Checks one step after the driving edge, once the design has settled
  always @(negedge clk) begin
    cycle++;
    #1;
    if (armed) begin
      if (cycle > WATCHDOG) fail("watchdog expired");
      if (!rst_n && pready) fail("pready high in reset");
      if (!rst_n && irq) fail("irq high in reset");
      if (rst_n && irq !== exp_irq) fail($sformatf("irq_o %b, expected %b", irq, exp_irq));
      if (rst_n && cfg.target_width_wr) width_pulses++;
      if (rst_n && cfg.wake !== exp_wake)
        fail($sformatf("cfg_o.wake %b, expected %b", cfg.wake, exp_wake));
      if (rst_n && cfg.wake) wake_pulses++;
      if (rst_n) begin
        if (cfg.target_width != width_e'(exp_rw[0][1:0]) || cfg.standby_en != exp_rw[0][8])
          fail("cfg_o control fields differ from CTRL");
        if (cfg.hold != exp_rw[2][15:0] || cfg.ack_cycles != exp_rw[3][15:0]
            || cfg.ack_flits != exp_rw[3][23:16] || cfg.replay_timeout != exp_rw[4][15:0]
            || cfg.nak_timeout != exp_rw[5][15:0] || cfg.idle_count != exp_rw[6][15:0]
            || cfg.init_period != exp_rw[7][15:0] || cfg.width_timeout != exp_rw[8][15:0]
            || cfg.credit_timeout != exp_rw[9][15:0] || cfg.quiet != exp_rw[10][15:0])
          fail("cfg_o timer fields differ from the registers");
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  // The expected read data is what the register holds in the setup phase. Every access takes
  // exactly one access phase.
  task automatic apb_access(input logic [11:0] addr, input logic write, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                            output logic [31:0] expected);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    #1;
    expected = expected_read(addr);
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready) fail($sformatf("wait state in the access phase at 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                           logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic        err;
    apb_access(addr, 1'b1, data, strb, rdata, err, expected);
    if (err !== expect_err)
      fail($sformatf("write 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic apb_check(logic [11:0] addr, logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic        err;
    apb_access(addr, 1'b0, '0, '0, rdata, err, expected);
    if (err !== expect_err)
      fail($sformatf("read 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
    if (!expect_err && rdata !== expected)
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, expected));
  endtask

  task automatic check_all();
    apb_check(A_ID);
    apb_check(A_STATUS);
    for (int i = 0; i < 12; i++) apb_check(RW_ADDR[i]);
    for (int k = 0; k < COUNTERS; k++) apb_check(A_COUNTER + 12'(4 * k));
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready not low in reset");
    end
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    check_all();
    for (int i = 0; i < 20; i++) begin
      status = status_t'({$urandom, $urandom});
      status.link_state = link_state_e'($urandom_range(0, 5));
      @(negedge clk);
      apb_check(A_STATUS);
    end
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    logic [ 3:0] strb;
    for (int round = 0; round < 400; round++) begin
      int index;
      index = $urandom_range(0, 10);
      data  = $urandom;
      strb  = 4'($urandom);
      apb_write(RW_ADDR[index], data, strb);
      apb_check(RW_ADDR[index]);
    end
    for (int k = 0; k < COUNTERS; k++) begin
      apb_write(A_COUNTER + 12'(4 * k), $urandom, 4'($urandom));
    end
    check_all();
  endtask

  task automatic test_slverr();
    apb_write(A_HOLD, 32'h1234, 4'hf);
    for (int i = 0; i < 8; i++) begin
      apb_write(UNMAPPED[i], 32'hffff_ffff, 4'hf, 1'b1);
      apb_check(UNMAPPED[i], 1'b1);
    end
    apb_write(A_ID, 32'h0, 4'hf, 1'b1);
    apb_write(A_STATUS, 32'hffff_ffff, 4'hf, 1'b1);
    check_all();
  endtask

  // Event pulses in random cycles, some on the cycle of a counter write
  task automatic test_counters();
    fork
      begin
        for (int i = 0; i < 3000; i++) begin
          @(negedge clk);
          events = '0;
          if ($urandom_range(0, 3) == 0) events = events_t'({$urandom} & {$urandom});
        end
        @(negedge clk);
        events = '0;
      end
      begin
        for (int i = 0; i < 300; i++) begin
          apb_write(A_COUNTER + 12'(4 * $urandom_range(0, COUNTERS - 1)), $urandom, 4'($urandom));
          apb_check(A_COUNTER + 12'(4 * $urandom_range(0, COUNTERS - 1)));
        end
      end
    join
    check_all();
  endtask

  task automatic test_counter_write_increment();
    for (int k = 0; k < COUNTERS; k++) begin
      logic [        31:0] rdata;
      logic [        31:0] expected;
      logic                err;
      logic [COUNTERS-1:0] one_hot;
      one_hot = COUNTERS'(1) << k;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = A_COUNTER + 12'(4 * k);
      pwdata  = 32'hffff_fff0 + 32'(k);
      pstrb   = 4'hf;
      @(negedge clk);
      penable               = 1'b1;
      events                = '0;
      events.fec_corr       = one_hot[2:0];
      events.fec_uncorr     = one_hot[3];
      events.crc_fail       = one_hot[4];
      events.frame_err      = one_hot[5];
      events.dup            = one_hot[6];
      events.proto_drop     = one_hot[7];
      events.ack_bad        = one_hot[8];
      events.malformed      = one_hot[9];
      events.first_mismatch = one_hot[10];
      events.tx_payload     = one_hot[11];
      events.tx_control     = one_hot[12];
      events.tx_init        = one_hot[13];
      events.tx_replay      = one_hot[14];
      events.rx_payload     = one_hot[15];
      events.rx_control     = one_hot[16];
      events.rx_init        = one_hot[17];
      events.replay_timeout = one_hot[18];
      events.retrain        = one_hot[19];
      events.peer_reset     = one_hot[20];
      events.width_change   = one_hot[21];
      events.credit_req     = one_hot[22];
      events.link_up        = one_hot[23];
      @(negedge clk);
      events  = '0;
      psel    = 1'b0;
      penable = 1'b0;
      apb_access(A_COUNTER + 12'(4 * k), 1'b0, '0, '0, rdata, err, expected);
      if (rdata !== 32'hffff_fff1 + 32'(k))
        fail($sformatf("counter %0d written during its event reads 0x%08h", k, rdata));
    end
    // Wrap at 2^32 with a byte write
    apb_write(A_COUNTER, 32'hffff_ffff, 4'hf);
    @(negedge clk);
    events.fec_corr = 3'b001;
    @(negedge clk);
    events = '0;
    apb_check(A_COUNTER);
    check_all();
  endtask

  task automatic test_irq();
    apb_write(A_IRQ_ENABLE, 32'h7f);
    // Each source alone
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      @(negedge clk);
      events = '0;
      unique case (bit_index)
        0:       events.link_up = 1'b1;
        1:       events.peer_reset = 1'b1;
        2:       events.retrain = 1'b1;
        3:       events.malformed = 1'b1;
        4:       events.proto_drop = 1'b1;
        5:       events.width_change = 1'b1;
        6:       events.frame_err = 1'b1;
        default: events.ack_bad = 1'b1;
      endcase
      @(negedge clk);
      events = '0;
      apb_check(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, 32'h7f);
      apb_check(A_IRQ_STATUS);
    end

    // Clear while the source fires, set wins
    @(negedge clk);
    events.retrain   = 1'b1;
    events.frame_err = 1'b1;
    @(negedge clk);
    events = '0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_IRQ_STATUS;
    pwdata  = 32'h7f;
    pstrb   = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    events.retrain = 1'b1;
    @(negedge clk);
    events  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    if (exp_irq_status != 7'b000_0100) fail("model set-wins case not reached");
    apb_check(A_IRQ_STATUS);

    // Mask, a pending bit without enable raises nothing
    apb_write(A_IRQ_ENABLE, 32'h00);
    if (irq) fail("irq_o high with every source masked");
    apb_write(A_IRQ_ENABLE, 32'h04);
    if (!irq) fail("irq_o low with an enabled pending source");
    apb_write(A_IRQ_STATUS, 32'h04, 4'h2);
    if (!irq) fail("write without byte 0 cleared the status");
    apb_write(A_IRQ_STATUS, 32'h04, 4'h1);
    if (irq) fail("irq_o still high after clearing");
    for (int i = 0; i < 500; i++) begin
      @(negedge clk);
      events = '0;
      if ($urandom_range(0, 7) == 0) events = events_t'({$urandom} & {$urandom});
      if ($urandom_range(0, 15) == 0) begin
        events = '0;
        apb_write($urandom_range(0, 1) != 0 ? A_IRQ_STATUS : A_IRQ_ENABLE, $urandom, 4'($urandom));
      end
    end
    events = '0;
    check_all();
  endtask

  task automatic test_target_width();
    exp_width_pulses = 0;
    width_pulses     = 0;
    apb_write(A_CTRL, 32'h0000_0000);
    apb_write(A_CTRL, 32'h0000_0003);
    apb_write(A_CTRL, 32'h0000_0001, 4'h2);
    apb_write(A_CTRL, 32'h0000_0001, 4'h1);
    apb_write(A_CTRL, 32'h0000_0002, 4'h3);
    apb_write(A_CTRL, 32'h0000_0002, 4'h3);
    repeat (4) @(negedge clk);
    if (exp_width_pulses != 4) fail("model pulse count");
    if (width_pulses != exp_width_pulses)
      fail($sformatf("%0d target_width_wr cycles, expected %0d", width_pulses, exp_width_pulses));
    check_all();
  endtask

  // CTRL.WAKE pulses once per write of 1, reads as 0, and no other access pulses it
  task automatic test_wake();
    wake_pulses = 0;
    apb_write(A_CTRL, 32'h0000_0302);
    apb_check(A_CTRL);
    if (wake_pulses != 1) fail($sformatf("%0d wake pulses after one write of WAKE", wake_pulses));
    apb_write(A_CTRL, 32'h0000_0200, 4'h1);
    apb_write(A_CTRL, 32'h0000_0100, 4'h2);
    apb_write(A_CTRL, 32'h0000_0302, 4'hd);
    repeat (2) @(negedge clk);
    if (wake_pulses != 1) fail("a write without WAKE set in byte 1 pulsed it");
    apb_write(A_CTRL, 32'h0000_0200, 4'h2);
    apb_write(A_CTRL, 32'h0000_0300, 4'h2);
    repeat (2) @(negedge clk);
    if (wake_pulses != 3) fail($sformatf("%0d wake pulses, expected 3", wake_pulses));
    apb_check(A_CTRL);

    // Reads, writes and errors elsewhere, with events running
    for (int i = 0; i < 300; i++) begin
      logic [11:0] addr;
      addr   = (i % 3 == 0) ? UNMAPPED[$urandom_range(0, 7)] : RW_ADDR[$urandom_range(1, 10)];
      events = events_t'({$urandom} & {$urandom});
      if ($urandom_range(0, 1) == 0) apb_check(addr, i % 3 == 0);
      else apb_write(addr, $urandom, 4'($urandom), i % 3 == 0);
      apb_check(A_STATUS);
    end
    events = '0;
    if (wake_pulses != 3) fail("an access other than a CTRL write pulsed WAKE");
    check_all();
  endtask

  // STATUS and the counters change every cycle, a read returns its setup-phase value
  task automatic test_sample();
    fork
      begin
        for (int i = 0; i < 2000; i++) begin
          @(negedge clk);
          status            = status_t'({$urandom, $urandom});
          status.link_state = link_state_e'($urandom_range(0, 5));
          events            = events_t'({$urandom} & {$urandom});
        end
        @(negedge clk);
        events = '0;
      end
      begin
        for (int i = 0; i < 200; i++) begin
          apb_check(A_STATUS);
          apb_check(A_COUNTER + 12'(4 * $urandom_range(0, COUNTERS - 1)));
          apb_check(A_IRQ_STATUS);
        end
      end
    join
    check_all();
  endtask

  // Setup phase in the first cycle after reset, then a reset in mid-traffic
  task automatic test_first_cycle();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic        err;
    apb_write(A_HOLD, 32'h55);
    apb_write(A_COUNTER + 12'h10, 32'h1234_5678);
    @(negedge clk);
    rst_n = 1'b0;
    psel  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_HOLD;
    pwdata  = 32'h77;
    pstrb   = 4'hf;
    @(negedge clk);
    #1;
    if (!pready) fail("pready low in the access phase after reset");
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    apb_check(A_HOLD);
    apb_check(A_COUNTER + 12'h10);

    // Read in the first cycle after a reset that cut a transfer
    @(negedge clk);
    psel   = 1'b1;
    paddr  = A_ID;
    pwrite = 1'b0;
    rst_n  = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    #1;
    if (pready) fail("pready high in reset during an access");
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    apb_access(A_ID, 1'b0, '0, '0, rdata, err, expected);
    if (rdata !== 32'h504c_4c01 || err) fail("ID after reset");
    check_all();
  endtask

  // An access whose setup phase fell in reset is decoded after release, with one wait state
  task automatic span_reset(logic [11:0] addr, logic write, logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hf : 4'h0;
    repeat (2) @(negedge clk);
    penable = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (pready) fail($sformatf("pready high in the first cycle after reset at 0x%03h", addr));
    @(negedge clk);
    #1;
    if (!pready) fail($sformatf("more than one wait state after reset at 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic test_reset_span();
    logic [31:0] rdata;
    logic        err;
    span_reset(A_ID, 1'b0, '0, rdata, err);
    if (rdata !== 32'h504c_4c01 || err !== 1'b0)
      fail($sformatf("ID across reset: 0x%08h, pslverr %b", rdata, err));
    apb_check(A_ID);
    span_reset(UNMAPPED[0], 1'b0, '0, rdata, err);
    if (err !== 1'b1) fail("no pslverr on an unmapped read across reset");
    apb_check(A_STATUS);
    span_reset(A_HOLD, 1'b1, 32'h66, rdata, err);
    if (err !== 1'b0) fail("pslverr on a write across reset");
    apb_check(A_HOLD);
    if (exp_rw[2] != 32'h66) fail("model missed the write across reset");
    span_reset(A_ID, 1'b1, 32'h0, rdata, err);
    if (err !== 1'b1) fail("no pslverr on an ID write across reset");
    check_all();
  endtask

  // WIDTH_BUSY in the STATUS read right after a CTRL write
  task automatic read_width_busy(output logic busy);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic        err;
    apb_access(A_STATUS, 1'b0, '0, '0, rdata, err, expected);
    if (rdata !== expected) fail($sformatf("STATUS 0x%08h, expected 0x%08h", rdata, expected));
    busy = rdata[26];
  endtask

  task automatic test_width_pending();
    logic busy;
    status            = '0;
    status.link_state = LINK_UP;
    status.tx_width   = WIDTH_X8;

    // A new width shows at once, the manager holds it from the next read on
    apb_write(A_CTRL, 32'h0000_0101, 4'h1);
    read_width_busy(busy);
    if (!busy) fail("WIDTH_BUSY clear in the read after a write of x4 at x8");
    read_width_busy(busy);
    if (busy) fail("WIDTH_BUSY held by the register unit alone");

    // The width in force, an ignored code, a write without byte 0
    apb_write(A_CTRL, 32'h0000_0102, 4'h1);
    read_width_busy(busy);
    if (busy) fail("WIDTH_BUSY set by a write of the width in force");
    apb_write(A_CTRL, 32'h0000_0103, 4'h1);
    read_width_busy(busy);
    if (busy) fail("WIDTH_BUSY set by a write of width code 3");
    apb_write(A_CTRL, 32'h0000_0100, 4'h2);
    read_width_busy(busy);
    if (busy) fail("WIDTH_BUSY set by a write without byte 0");

    // In standby
    status.link_state = LINK_STANDBY;
    status.eidle_req  = 1'b1;
    status.eidle_ack  = 1'b1;
    apb_write(A_CTRL, 32'h0000_0100, 4'h1);
    read_width_busy(busy);
    if (!busy) fail("WIDTH_BUSY clear in the read after a write of x2 in standby");

    // Random status in every cycle, a STATUS read after each write
    fork
      begin
        for (int i = 0; i < 3000; i++) begin
          @(negedge clk);
          status            = status_t'({$urandom, $urandom});
          status.link_state = link_state_e'($urandom_range(0, 5));
          status.tx_width   = width_e'($urandom_range(0, 2));
          status.width_busy = $urandom_range(0, 3) == 0;
        end
      end
      begin
        for (int i = 0; i < 300; i++) begin
          apb_write(A_CTRL, {22'd0, 2'b01, 6'd0, 2'($urandom)}, 4'($urandom) | 4'h1);
          read_width_busy(busy);
          if ($urandom_range(0, 1) == 0) read_width_busy(busy);
        end
      end
    join
    check_all();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    test_name = "regs";
    void'($value$plusargs("test=%s", test_name));
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle            = 0;
    armed            = 1'b0;
    rst_n            = 1'b1;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    events           = '0;
    status           = '0;
    exp_width_pulses = 0;
    width_pulses     = 0;
    wake_pulses      = 0;
    model_reset();

    // A falling edge, so that the asynchronous reset acts while the gate is shut
    #1 rst_n = 1'b0;
    armed = 1'b1;
    apply_reset(5);

    unique case (test_name)
      "regs_reset":      test_reset_values();
      "regs_rw":         test_read_write();
      "regs_slverr":     test_slverr();
      "regs_counters": begin
        test_counter_write_increment();
        test_counters();
      end
      "regs_irq":        test_irq();
      "regs_ctrl":       test_target_width();
      "regs_first":      test_first_cycle();
      "regs_wake":       test_wake();
      "regs_sample":     test_sample();
      "regs_reset_span": test_reset_span();
      "regs_width_busy": test_width_pending();
      default: begin
        test_reset_values();
        test_read_write();
        test_slverr();
        test_counter_write_increment();
        test_counters();
        test_irq();
        test_target_width();
        test_wake();
        test_sample();
        test_width_pending();
        test_first_cycle();
        test_reset_span();
      end
    endcase
    repeat (5) @(negedge clk);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
