// =============================================================================
// tb_tl_regs.sv : Transaction layer register unit testbench
// =============================================================================

module tb_tl_regs;
  import pyl_tl_pkg::*;

  localparam int unsigned COUNTERS = 19;

  // ===========================================================================
  // Map from the specification
  // ===========================================================================
  localparam logic [11:0] A_ID          = 12'h000;
  localparam logic [11:0] A_CTRL        = 12'h004;
  localparam logic [11:0] A_STATUS      = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS  = 12'h00c;
  localparam logic [11:0] A_IRQ_ENABLE  = 12'h010;
  localparam logic [11:0] A_CPL_TIMEOUT = 12'h014;
  localparam logic [11:0] A_COUNTER     = 12'h100;
  localparam logic [11:0] UNMAPPED[5]   = '{12'h018, 12'h0fc, 12'h14c, 12'h200, 12'hffc};

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;
  string       test_name;
  int          errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  pyl_tb_watchdog u_watchdog (
      .clk_i  (clk),
      .cycle_i(cycle)
  );

  logic [11:0] paddr;
  logic psel, penable, pwrite;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic pready, pslverr, irq, busy;
  tl_status_t status;
  tl_events_t events;
  tl_cfg_t cfg;

  pyl_tl_regs u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pprot_i  (3'd0),
      .prdata_o (prdata),
      .pready_o (pready),
      .pslverr_o(pslverr),
      .status_i (status),
      .events_i (events),
      .cfg_o    (cfg),
      .irq_o    (irq),
      .busy_o   (busy)
  );

  task automatic fail(input string text);
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, text);
    errors++;
  endtask

  // ===========================================================================
  // APB4 manager
  // ===========================================================================
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    logic error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error || data !== value) begin
      fail($sformatf("read %03h gave %08h error %0b, expected %08h", addr, data, error, value));
    end
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value,
                              input logic [3:0] strobe, input bit error_due);
    logic [31:0] data;
    logic error;
    apb(1'b1, addr, value, strobe, data, error);
    if (error !== error_due) fail($sformatf("write %03h error %0b", addr, error));
  endtask

  task automatic pulse(input tl_events_t value);
    @(negedge clk);
    events = value;
    @(negedge clk);
    events = '0;
  endtask

  // ===========================================================================
  // Interrupt model
  // ===========================================================================
  localparam int unsigned IRQS = 6;
  localparam int unsigned IRQ_PROTO_ERR = 4;

  logic [IRQS-1:0] irq_model;
  logic [IRQS-1:0] irq_enabled;

  // Event of a source, PROTO_ERR having three
  function automatic tl_events_t source_event(input int source, input int variant);
    tl_events_t value;
    value = '0;
    case (source)
      0: value.session_start = 1'b1;
      1: value.session_end = 1'b1;
      2: value.timeout = 1'b1;
      3: value.p_failed = 1'b1;
      4: begin
        if (variant == 0) value.malformed = 1'b1;
        else if (variant == 1) value.overdraw = 1'b1;
        else value.unexpected = 1'b1;
      end
      default: begin
        value.p_lost       = 1'b1;
        value.p_lost_count = 1;
      end
    endcase
    return value;
  endfunction

  function automatic logic [IRQS-1:0] source_bits(input tl_events_t value);
    logic [IRQS-1:0] bits;
    bits    = '0;
    bits[0] = value.session_start;
    bits[1] = value.session_end;
    bits[2] = value.timeout;
    bits[3] = value.p_failed;
    bits[4] = value.malformed | value.overdraw | value.unexpected;
    bits[5] = value.p_lost;
    return bits;
  endfunction

  task automatic check_irq();
    expect_read(A_IRQ_STATUS, 32'(irq_model));
    if (irq !== |(irq_model & irq_enabled)) begin
      fail($sformatf("irq %0b with IRQ_STATUS %02h and IRQ_ENABLE %02h", irq, irq_model,
                     irq_enabled));
    end
  endtask

  task automatic raise(input tl_events_t value);
    pulse(value);
    irq_model |= source_bits(value);
  endtask

  // The event is driven in the access phase of the clearing write
  task automatic clear_during(input logic [31:0] mask, input logic [3:0] strobe,
                              input tl_events_t value);
    logic [IRQS-1:0] cleared;
    fork
      expect_write(A_IRQ_STATUS, mask, strobe, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        events = value;
        @(negedge clk);
        events = '0;
      end
    join
    cleared = '0;
    if (strobe[0]) cleared = mask[IRQS-1:0];
    irq_model = (irq_model & ~cleared) | source_bits(value);
  endtask

  task automatic irq_set_wins_test();
    int variants;
    irq_model   = '0;
    irq_enabled = '1;
    expect_write(A_IRQ_ENABLE, 32'(irq_enabled), 4'hf, 1'b0);

    // Clear of a set bit against its own event
    for (int source = 0; source < IRQS; source++) begin
      variants = (source == IRQ_PROTO_ERR) ? 3 : 1;
      for (int variant = 0; variant < variants; variant++) begin
        raise(source_event(source, variant));
        check_irq();
        clear_during(32'(1) << source, 4'hf, source_event(source, variant));
        check_irq();
        clear_during(32'(1) << source, 4'hf, '0);
        check_irq();
      end
    end

    // Clear of a clear bit against its own event
    for (int source = 0; source < IRQS; source++) begin
      clear_during(32'(1) << source, 4'hf, source_event(source, 0));
      check_irq();
      clear_during(32'(1) << source, 4'hf, '0);
      check_irq();
    end

    // Clear of every bit against one event, and against two
    for (int source = 0; source < IRQS; source++) begin
      for (int other = 0; other < IRQS; other++) raise(source_event(other, 0));
      check_irq();
      clear_during(32'h3f, 4'hf, source_event(source, 0));
      check_irq();
      clear_during(32'h3f, 4'hf,
                   source_event(source, 0) | source_event((source + 3) % IRQS, 0));
      check_irq();
      clear_during(32'h3f, 4'hf, '0);
      check_irq();
    end

    // Event of one source while another is cleared
    raise(source_event(1, 0));
    raise(source_event(4, 1));
    clear_during(32'h02, 4'hf, source_event(2, 0));
    check_irq();
    clear_during(32'h14, 4'hf, source_event(5, 0));
    check_irq();

    // A write without byte 0 clears nothing
    clear_during(32'h3f, 4'b1110, source_event(0, 0));
    check_irq();

    // Only disabled sources pending
    irq_enabled = 6'h09;
    expect_write(A_IRQ_ENABLE, 32'(irq_enabled), 4'hf, 1'b0);
    clear_during(32'h3f, 4'hf, source_event(2, 0));
    check_irq();
    clear_during(32'h3f, 4'hf, source_event(3, 0));
    check_irq();
    clear_during(32'h08, 4'hf, source_event(3, 0));
    check_irq();
    clear_during(32'h3f, 4'hf, '0);
    check_irq();
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    logic [31:0] data;
    logic error;
    tl_events_t event_value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tl_regs_apb";
    errors = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    events = '0;
    status = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    if (pready || irq) fail("pready or irq high in reset");

    if (test_name == "irq_set_wins") begin
      @(negedge clk);
      rst_n = 1'b1;
      irq_set_wins_test();
      if (errors == 0) $display("PASS %s", test_name);
      $finish;
    end

    // Setup phase in the first cycle after reset, no wait state
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    paddr = A_ID;
    if (pready) fail("pready high in the first cycle after reset");
    @(negedge clk);
    penable = 1'b1;
    if (!pready || prdata !== 32'h504C5401 || pslverr) begin
      fail("read set up in the first cycle after reset not completed in the second");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Reset values
    expect_read(A_ID, 32'h504C5401);
    expect_read(A_CTRL, 32'h1);
    expect_read(A_STATUS, 32'h0);
    expect_read(A_IRQ_STATUS, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);
    expect_read(A_CPL_TIMEOUT, 32'h0010_0000);
    for (int k = 0; k < COUNTERS; k++) expect_read(A_COUNTER + 12'(4 * k), 32'h0);
    if (cfg.enable !== 1'b1 || cfg.cpl_timeout !== 24'h10_0000) fail("configuration reset values");

    // Read-write fields, reserved bits and strobes
    expect_write(A_CTRL, 32'hffff_fffe, 4'hf, 1'b0);
    expect_read(A_CTRL, 32'h0);
    if (cfg.enable !== 1'b0) fail("CTRL.ENABLE not cleared");
    expect_write(A_CTRL, 32'h1, 4'hf, 1'b0);
    expect_write(A_CPL_TIMEOUT, 32'hffff_ffff, 4'hf, 1'b0);
    expect_read(A_CPL_TIMEOUT, 32'h00ff_ffff);
    expect_write(A_CPL_TIMEOUT, 32'h0000_1200, 4'b0010, 1'b0);
    expect_read(A_CPL_TIMEOUT, 32'h00ff_12ff);
    if (cfg.cpl_timeout !== 24'hff_12ff) fail("CPL_TIMEOUT not on cfg");
    expect_write(A_IRQ_ENABLE, 32'hffff_ffff, 4'hf, 1'b0);
    expect_read(A_IRQ_ENABLE, 32'h3f);

    // Errors change nothing
    expect_write(A_ID, 32'h0, 4'hf, 1'b1);
    expect_write(A_STATUS, 32'hffff_ffff, 4'hf, 1'b1);
    expect_read(A_ID, 32'h504C5401);
    foreach (UNMAPPED[index]) begin
      logic [11:0] address;
      address = UNMAPPED[index];
      apb(1'b0, address, '0, '0, data, error);
      if (!error || data !== 32'h0) fail($sformatf("read of unmapped %03h", address));
      expect_write(address, 32'h1, 4'hf, 1'b1);
    end

    // Status, one cycle old
    @(negedge clk);
    status = '{link_up: 1'b1, session_up: 1'b1, init_sent: 1'b1, init_received: 1'b0,
               draining: 1'b1, tags_used: 8'h2a, mgr_outstanding: 8'h51};
    expect_read(A_STATUS, 32'h0051_2a17);

    // Counters count, add and take writes
    event_value = '1;
    event_value.cpl_received = 2'd2;
    event_value.p_lost_count = 8'd5;
    pulse(event_value);
    for (int k = 0; k < COUNTERS; k++) begin
      expect_read(A_COUNTER + 12'(4 * k), (k == 15) ? 32'd5 : (k == 5) ? 32'd2 : 32'd1);
    end
    expect_write(A_COUNTER + 12'(4 * 3), 32'hffff_ffff, 4'hf, 1'b0);
    expect_read(A_COUNTER + 12'(4 * 3), 32'hffff_ffff);
    event_value = '0;
    event_value.p_received = 1'b1;
    pulse(event_value);
    expect_read(A_COUNTER + 12'(4 * 3), 32'h0);

    // Write in the cycle of an event keeps the event
    fork
      expect_write(A_COUNTER + 12'(4 * 13), 32'd100, 4'hf, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        events.malformed = 1'b1;
        @(negedge clk);
        events = '0;
      end
    join
    expect_read(A_COUNTER + 12'(4 * 13), 32'd101);

    // Interrupts: every source set by the pulse above, W1C, set wins
    expect_read(A_IRQ_STATUS, 32'h3f);
    if (!irq) fail("irq low with sources pending and enabled");
    expect_write(A_IRQ_STATUS, 32'h3f, 4'hf, 1'b0);
    expect_read(A_IRQ_STATUS, 32'h0);
    @(posedge clk);
    if (irq) fail("irq high after clearing");
    event_value = '0;
    event_value.overdraw = 1'b1;
    pulse(event_value);
    expect_read(A_IRQ_STATUS, 32'h10);
    expect_write(A_IRQ_ENABLE, 32'h0f, 4'hf, 1'b0);
    @(posedge clk);
    @(posedge clk);
    if (irq) fail("irq high with its source disabled");
    expect_write(A_IRQ_STATUS, 32'h10, 4'hf, 1'b0);

    // Setup phase in reset, one wait state
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = A_CTRL;
    @(negedge clk);
    rst_n = 1'b1;
    penable = 1'b1;
    if (pready) fail("pready high in the first cycle after reset");
    @(negedge clk);
    if (!pready || prdata !== 32'h1 || pslverr) fail("read set up in reset not completed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_read(A_IRQ_ENABLE, 32'h0);

    if (errors == 0) $display("PASS %s", test_name);
    $finish;
  end

endmodule
