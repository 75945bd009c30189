// =============================================================================
// pyl_tb_tl_apb.sv : APB4 driver for the transaction layer registers
// =============================================================================

module pyl_tb_tl_apb
  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;
#(
  parameter int unsigned SIDE = 0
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

  int unsigned last_waits;

  initial begin
    paddr_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // Called right after a rising edge; the setup phase is the next cycle
  task automatic transfer(input logic [APB_ADDR_W-1:0] addr, input logic write,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output logic error);
    int unsigned waits = 0;
    paddr_o   <= addr;
    pwrite_o  <= write;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? 4'hF : 4'h0;
    pprot_o   <= 3'b000;
    psel_o    <= 1'b1;
    penable_o <= 1'b0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waits++;
    end while (!pready_i && waits < WAIT_LIMIT);
    if (!pready_i) tl_error($sformatf("side %0d APB: no PREADY within %0d cycles at %03h", SIDE, WAIT_LIMIT, addr));
    last_waits = waits - 1;
    rdata      = prdata_i;
    error      = pslverr_i;
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    @(posedge clk_i);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
    transfer(addr, 1'b1, data, rdata, error);
    if (error) tl_error($sformatf("side %0d APB: write %03h answered PSLVERR", SIDE, addr));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic error;
    transfer(addr, 1'b0, '0, data, error);
    if (error) tl_error($sformatf("side %0d APB: read %03h answered PSLVERR", SIDE, addr));
  endtask

endmodule
