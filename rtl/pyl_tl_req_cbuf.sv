// =============================================================================
// pyl_tl_req_cbuf.sv : Requester completion buffer, four slot banks
// =============================================================================

module pyl_tl_req_cbuf
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,

    input logic  [CBUF_BANKS-1:0] wr_en_i,
    input logic  [CBUF_ROW_W-1:0] wr_row_i [CBUF_BANKS],
    input slot_t                  wr_data_i[CBUF_BANKS],

    input  logic  [CBUF_BANKS-1:0] rd_en_i,
    input  logic  [CBUF_ROW_W-1:0] rd_row_i [CBUF_BANKS],
    output slot_t                  rd_data_o[CBUF_BANKS]
);

  // Slot address mod 4 picks the bank
  for (genvar bank = 0; bank < CBUF_BANKS; bank++) begin : g_bank
    pyl_ram_1r1w #(
        .DEPTH(CBUF_ROWS),
        .WIDTH(SLOT_W)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (wr_en_i[bank]),
        .waddr_i(wr_row_i[bank]),
        .wdata_i(wr_data_i[bank]),
        .re_i   (rd_en_i[bank]),
        .raddr_i(rd_row_i[bank]),
        .rdata_o(rd_data_o[bank])
    );
  end

endmodule
