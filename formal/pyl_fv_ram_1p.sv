// =============================================================================
// pyl_fv_ram_1p.sv : Narrow marked single-port RAM for proofs
// =============================================================================

// Stands in for the RAM wrapper in the proofs. Only the low KEEP_W bits of each
// word are stored, which hold the flit type and sequence of a header beat. The
// top bit of the read data is forced high so that the harness can tell a beat
// read back from the RAM from one built from the packer's flit.
module pyl_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    parameter  int unsigned KEEP_W = 12,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [KEEP_W-1:0] mem_q[DEPTH];
  logic [KEEP_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i[KEEP_W-1:0];
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = {1'b1, (WIDTH - 1)'(rdata_q)};

endmodule
