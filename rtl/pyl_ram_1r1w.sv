// =============================================================================
// pyl_ram_1r1w.sv : One-read one-write RAM wrapper
// =============================================================================

module pyl_ram_1r1w #(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 512,
    // Size of the whole buffer when it is split into banks of this wrapper
    parameter  int unsigned BUFFER_BITS = DEPTH * WIDTH,
    localparam int unsigned ADDR_W      = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef PYL_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
`else
  localparam int unsigned MACRO_MIN_BITS = BUFFER_BITS;
`endif

  if (BUFFER_BITS > MACRO_MIN_BITS) begin : g_macro
    // =========================================================================
    // ASAP7 fakeregfile_128x64 tiles
    // =========================================================================
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_row   [ROWS];
    logic [    MACRO_ADDR_W-1:0] macro_waddr;
    logic [    MACRO_ADDR_W-1:0] macro_raddr;
    logic [           ROW_W-1:0] write_row;
    logic [           ROW_W-1:0] read_row;
    logic [           ROW_W-1:0] read_row_q;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata_i);

    if (ROWS > 1) begin : g_rows
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign write_row   = waddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign read_row    = raddr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i && write_row == ROW_W'(r)),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i && read_row == ROW_W'(r)),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row of the last read, so the output holds like one macro
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = rdata_row[read_row_q][WIDTH-1:0];

  end else begin : g_behav
    // Behavioural array, read data held until the next read
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

endmodule
