// =============================================================================
// pyl_fv_ram_1r1w.sv : Narrow one-read one-write RAM for proofs
// =============================================================================

// Stands in for the RAM wrapper in the proofs. Only the low SEQ_W bits of each
// row are stored, so the sequence tag that the harness places there survives
// and the rest of the row reads as zero.
module pyl_ram_1r1w
  import pyl_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [SEQ_W-1:0] tag_q[DEPTH];
  logic [SEQ_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      tag_q[waddr_i] <= wdata_i[SEQ_W-1:0];
    end
    if (re_i) begin
      rdata_q <= tag_q[raddr_i];
    end
  end

  assign rdata_o = WIDTH'(rdata_q);

endmodule
