// =============================================================================
// tb_ram.sv : RAM wrappers on the ASAP7 macro tiles
// =============================================================================

module tb_ram;

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 512;
  localparam int unsigned SMALL_D = 16;
  localparam int unsigned SMALL_W = 32;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OPS = 20000;

  logic                      clk;
  string                     test_name;
  int unsigned               seed;

  // Single port
  logic                      sp_ce;
  logic                      sp_we;
  logic        [ ADDR_W-1:0] sp_addr;
  logic        [  WIDTH-1:0] sp_wdata;
  logic        [  WIDTH-1:0] sp_rdata;
  logic        [  WIDTH-1:0] sp_mem    [  DEPTH];
  logic        [  WIDTH-1:0] sp_expect;
  logic                      sp_known;

  // One read one write
  logic                      tp_we;
  logic        [ ADDR_W-1:0] tp_waddr;
  logic        [  WIDTH-1:0] tp_wdata;
  logic                      tp_re;
  logic        [ ADDR_W-1:0] tp_raddr;
  logic        [  WIDTH-1:0] tp_rdata;
  logic        [  WIDTH-1:0] tp_mem    [  DEPTH];
  logic        [  WIDTH-1:0] tp_expect;
  logic                      tp_known;

  // Small array left in flops
  logic                      sm_ce;
  logic                      sm_we;
  logic        [        3:0] sm_addr;
  logic        [SMALL_W-1:0] sm_wdata;
  logic        [SMALL_W-1:0] sm_rdata;
  logic        [SMALL_W-1:0] sm_mem    [SMALL_D];
  logic        [SMALL_W-1:0] sm_expect;
  logic                      sm_known;

  pyl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1p (
      .clk_i  (clk),
      .ce_i   (sp_ce),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  pyl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1r1w (
      .clk_i  (clk),
      .we_i   (tp_we),
      .waddr_i(tp_waddr),
      .wdata_i(tp_wdata),
      .re_i   (tp_re),
      .raddr_i(tp_raddr),
      .rdata_o(tp_rdata)
  );

  pyl_ram_1p #(
      .DEPTH(SMALL_D),
      .WIDTH(SMALL_W)
  ) u_ram_small (
      .clk_i  (clk),
      .ce_i   (sm_ce),
      .we_i   (sm_we),
      .addr_i (sm_addr),
      .wdata_i(sm_wdata),
      .rdata_o(sm_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    for (int i = 0; i < WIDTH / 32; i++) random_word[32*i+:32] = $urandom;
  endfunction

  // Reference arrays updated at the clock edge, the old word on a read of a written address
  always @(posedge clk) begin
    if (sp_ce) begin
      if (sp_we) begin
        sp_mem[sp_addr] <= sp_wdata;
      end else begin
        sp_expect <= sp_mem[sp_addr];
        sp_known  <= 1'b1;
      end
    end
    if (tp_re) begin
      tp_expect <= tp_mem[tp_raddr];
      tp_known  <= 1'b1;
    end
    if (tp_we) tp_mem[tp_waddr] <= tp_wdata;
    if (sm_ce) begin
      if (sm_we) begin
        sm_mem[sm_addr] <= sm_wdata;
      end else begin
        sm_expect <= sm_mem[sm_addr];
        sm_known  <= 1'b1;
      end
    end
  end

  initial begin
    test_name = "ram_asap7";
    void'($value$plusargs("test=%s", test_name));
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    sp_known = 1'b0;
    tp_known = 1'b0;
    sm_known = 1'b0;
    sp_ce    = 1'b0;
    sp_we    = 1'b0;
    tp_we    = 1'b0;
    tp_re    = 1'b0;
    sm_ce    = 1'b0;
    sm_we    = 1'b0;

    // Fill both, so that every read has a known word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      sp_ce    = 1'b1;
      sp_we    = 1'b1;
      sp_addr  = ADDR_W'(a);
      sp_wdata = random_word();
      tp_we    = 1'b1;
      tp_waddr = ADDR_W'(a);
      tp_wdata = random_word();
      sm_ce    = a < SMALL_D;
      sm_we    = 1'b1;
      sm_addr  = 4'(a);
      sm_wdata = $urandom;
    end

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (sp_known && sp_rdata !== sp_expect) fail($sformatf("1p read data, op %0d", op));
      if (tp_known && tp_rdata !== tp_expect) fail($sformatf("1r1w read data, op %0d", op));
      if (sm_known && sm_rdata !== sm_expect) fail($sformatf("small read data, op %0d", op));
      sp_ce    = $urandom_range(0, 3) != 0;
      sp_we    = $urandom_range(0, 1) != 0;
      sp_addr  = ADDR_W'($urandom);
      sp_wdata = random_word();
      tp_we    = $urandom_range(0, 1) != 0;
      tp_re    = $urandom_range(0, 2) != 0;
      tp_waddr = ADDR_W'($urandom);
      tp_raddr = $urandom_range(0, 3) == 0 ? tp_waddr : ADDR_W'($urandom);
      tp_wdata = random_word();
      sm_ce    = $urandom_range(0, 1) != 0;
      sm_we    = $urandom_range(0, 1) != 0;
      sm_addr  = 4'($urandom);
      sm_wdata = $urandom;
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (OPS + 2 * DEPTH + 100));
    fail("watchdog expired");
  end

endmodule
