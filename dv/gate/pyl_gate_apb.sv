// =============================================================================
// pyl_gate_apb.sv : APB4 master of the gate-level bench
// =============================================================================

`timescale 1ns / 1ps

module pyl_gate_apb
  import pyl_pkg::*;
  import pyl_gate_pkg::*;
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

  localparam int unsigned WAIT_LIMIT   = 16;
  localparam int unsigned MAX_REPORTED = 10;

  int unsigned           errors;
  logic [APB_DATA_W-1:0] prdata_s;
  logic                  pready_s;
  logic                  pslverr_s;

  initial begin
    errors    = 0;
    paddr_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  always @(negedge clk_i) begin
    prdata_s  = prdata_i;
    pready_s  = pready_i;
    pslverr_s = pslverr_i;
  end

  task automatic error(input string text);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR %0t: %s: %s", $time, NAME, text);
  endtask

  // ===========================================================================
  // One transfer, started after a rising edge
  // ===========================================================================
  task automatic transfer(input logic [APB_ADDR_W-1:0] addr, input logic write,
                          input logic [APB_DATA_W-1:0] wdata,
                          output logic [APB_DATA_W-1:0] rdata);
    int unsigned waits;

    // Setup phase
    paddr_o   <= addr;
    pwrite_o  <= write;
    pwdata_o  <= write ? wdata : '0;
    pstrb_o   <= write ? '1 : '0;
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
    end while (pready_s !== 1'b1 && waits < WAIT_LIMIT);
    rdata = prdata_s;
    if (pready_s !== 1'b1) error($sformatf("no PREADY in %0d cycles at 0x%03h", WAIT_LIMIT, addr));
    else if (waits > 1) error($sformatf("%0d wait states at 0x%03h", waits - 1, addr));
    if (pslverr_s !== 1'b0) error($sformatf("PSLVERR %b at 0x%03h", pslverr_s, addr));
    if (!write && unknown(rdata)) error($sformatf("read 0x%03h = %h", addr, rdata));
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
    @(posedge clk_i);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] rdata;
    transfer(addr, 1'b1, data, rdata);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    transfer(addr, 1'b0, '0, data);
  endtask

endmodule
