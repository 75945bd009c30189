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
    event_value.p_lost_count = 8'd5;
    pulse(event_value);
    for (int k = 0; k < COUNTERS; k++) begin
      expect_read(A_COUNTER + 12'(4 * k), (k == 15) ? 32'd5 : 32'd1);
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
