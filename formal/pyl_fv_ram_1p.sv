// =============================================================================
// pyl_fv_ram_1p.sv : Header-only single-port RAM for proofs
// =============================================================================

// Stands in for the RAM wrapper in the proofs. Only the flit type and sequence
// of each header row (beat 0 of a flit) are stored; the other rows read as zero,
// because no property looks past the header of a replayed flit. The top bit of
// the read data is forced high so that the harness can tell a beat read back
// from the RAM from one built from the packer's flit.
module pyl_ram_1p
  import pyl_pkg::*;
#(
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

  localparam int unsigned KEEP_W = $bits(flit_type_e) + SEQ_W;
  localparam int unsigned ENTRIES = DEPTH / BEATS;

  logic [          ENTRIES-1:0][KEEP_W-1:0] hdr_q;
  logic [           KEEP_W-1:0]             rdata_q;
  logic                                     header_row;
  logic [ADDR_W-BEAT_IDX_W-1:0]             entry;

  assign header_row = addr_i[BEAT_IDX_W-1:0] == '0;
  assign entry = addr_i[ADDR_W-1:BEAT_IDX_W];

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        if (header_row) begin
          hdr_q[entry] <= wdata_i[KEEP_W-1:0];
        end
      end else begin
        rdata_q <= header_row ? hdr_q[entry] : '0;
      end
    end
  end

  assign rdata_o = {1'b1, (WIDTH - 1)'(rdata_q)};

endmodule
