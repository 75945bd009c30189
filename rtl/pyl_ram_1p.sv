// =============================================================================
// pyl_ram_1p.sv : Single-port RAM wrapper
// =============================================================================

module pyl_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef PYL_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
`else
  localparam int unsigned MACRO_MIN_BITS = DEPTH * WIDTH;
`endif

  if (DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    // =========================================================================
    // ASAP7 fakeram7_256x256 tiles
    // =========================================================================
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_row  [ROWS];
    logic [    MACRO_ADDR_W-1:0] macro_addr;
    logic [           ROW_W-1:0] row;
    logic [           ROW_W-1:0] read_row_q;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);

    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row        = addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign row        = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (ce_i && row == ROW_W'(r)),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row of the last read, so the output holds like one macro
    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = rdata_row[read_row_q][WIDTH-1:0];

  end else begin : g_behav
    // Behavioural array, read data held until the next read
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
