// =============================================================================
// pyl_tb_apb.sv : APB4 master driver
// =============================================================================

module pyl_tb_apb
  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;
#(
  parameter string NAME = "apb"
) (
  input  logic                  clk_i,
  output logic [APB_ADDR_W-1:0] paddr_o,
  output logic                  psel_o,
  output logic                  penable_o,
  output logic                  pwrite_o,
  output logic [APB_DATA_W-1:0] pwdata_o,
  output logic [APB_STRB_W-1:0] pstrb_o,
  output logic [2:0]            pprot_o,
  input  logic [APB_DATA_W-1:0] prdata_i,
  input  logic                  pready_i,
  input  logic                  pslverr_i
);

  localparam int unsigned WAIT_LIMIT = 16;

  longint unsigned accesses;

  initial begin
    paddr_o    = '0;
    psel_o     = 1'b0;
    penable_o  = 1'b0;
    pwrite_o   = 1'b0;
    pwdata_o   = '0;
    pstrb_o    = '0;
    pprot_o    = '0;
    accesses   = 0;
  end

  // ===========================================================================
  // One transfer
  // ===========================================================================
  // The caller returns right after a rising edge, so the setup phase starts in
  // the cycle that follows the call.
  task automatic transfer(input logic [APB_ADDR_W-1:0] addr, input logic write,
                          input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                          output logic [APB_DATA_W-1:0] rdata, output logic error);
    int unsigned waits;

    // Setup phase
    paddr_o   <= addr;
    pwrite_o  <= write;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? strb : '0;
    pprot_o   <= 3'b010;
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    @(posedge clk_i);

    // Access phase
    penable_o <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk_i);
      waits++;
    end while (!pready_i && waits < WAIT_LIMIT);
    if (!pready_i) sb_error($sformatf("%s: no PREADY within %0d cycles at 0x%03h", NAME, WAIT_LIMIT, addr));
    else if (waits > 1) sb_error($sformatf("%s: %0d wait states at 0x%03h", NAME, waits - 1, addr));
    rdata = prdata_i;
    error = pslverr_i;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    accesses++;

    // One idle cycle, because Verilator can order this deselect after the
    // next transfer's select when both are scheduled in one time step
    @(posedge clk_i);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [APB_STRB_W-1:0] strb = '1, input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
    transfer(addr, 1'b1, data, strb, rdata, error);
    if (error != expect_error) begin
      sb_error($sformatf("%s: write 0x%03h PSLVERR %0b, expected %0b", NAME, addr, error, expect_error));
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    logic error;
    transfer(addr, 1'b0, '0, '0, data, error);
    if (error != expect_error) begin
      sb_error($sformatf("%s: read 0x%03h PSLVERR %0b, expected %0b", NAME, addr, error, expect_error));
    end
  endtask

  task automatic check(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] expected,
                       input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      sb_error($sformatf("%s: read 0x%03h = %08h, expected %08h under mask %08h", NAME, addr,
                         data, expected, mask));
    end
  endtask

endmodule
