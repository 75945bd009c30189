// =============================================================================
// pyl_tl_req_arrive.sv : Requester arrival order queue in RAM
// =============================================================================

module pyl_tl_req_arrive
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
#(
    parameter  int unsigned DEPTH = ARRIVE_DEPTH,
    parameter  int unsigned WIDTH = $bits(arrive_t),
    localparam int unsigned CNT_W = $clog2(DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [WIDTH-1:0] push_data_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [WIDTH-1:0] data_o,

    output logic             empty_o,
    output logic [CNT_W-1:0] count_o
);

  `include "pyl_assert.svh"

  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_PTR_W = 2;

  // ===========================================================================
  // Input stage
  // ===========================================================================
  // Pushes are registered once, so the macro's write pins see a register.
  logic    in_valid_q;
  logic [WIDTH-1:0] in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      in_q <= push_data_i;
    end
  end

  // ===========================================================================
  // Head entries in flops
  // ===========================================================================
  logic [WIDTH-1:0] head_q[HEAD_DEPTH];
  logic [HEAD_PTR_W-1:0] head_rd_d, head_rd_q;
  logic [HEAD_PTR_W-1:0] head_wr_d, head_wr_q;
  logic [HEAD_PTR_W-1:0] head_count_d, head_count_q;
  logic    head_push;
  logic [WIDTH-1:0] head_push_data;
  logic    pop;

  // ===========================================================================
  // RAM between the input stage and the head
  // ===========================================================================
  logic [RAM_ADDR_W-1:0] ram_wr_d, ram_wr_q;
  logic [RAM_ADDR_W-1:0] ram_rd_d, ram_rd_q;
  logic [CNT_W-1:0] ram_count_d, ram_count_q;
  logic read_d, read_q;
  logic                    bypass;
  logic                    ram_we;
  logic                    ram_re;
  logic [ARRIVE_RAM_W-1:0] ram_rdata;

  // An entry skips the RAM only when nothing older is there or on its way
  // out, and the read is decided from registers alone, because the macro
  // needs its read address early in the cycle.
  assign bypass = in_valid_q && ram_count_q == '0 && !read_q
                && head_count_q < HEAD_PTR_W'(HEAD_DEPTH);
  assign ram_we = in_valid_q && !bypass;
  assign ram_re = ram_count_q != '0 && ({1'b0, head_count_q} + {2'b00, read_q}) < 3'(HEAD_DEPTH);

  pyl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ARRIVE_RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_wr_q),
      .wdata_i(ARRIVE_RAM_W'(in_q)),
      .re_i   (ram_re),
      .raddr_i(ram_rd_q),
      .rdata_o(ram_rdata)
  );

  assign head_push      = bypass || read_q;
  assign head_push_data = read_q ? ram_rdata[WIDTH-1:0] : in_q;
  assign pop            = valid_o && ready_i;

  always_comb begin
    ram_wr_d     = ram_wr_q;
    ram_rd_d     = ram_rd_q;
    ram_count_d  = ram_count_q;
    read_d       = ram_re;
    head_rd_d    = head_rd_q;
    head_wr_d    = head_wr_q;
    head_count_d = head_count_q;

    if (ram_we) begin
      ram_wr_d = ram_wr_q + RAM_ADDR_W'(1);
    end
    if (ram_re) begin
      ram_rd_d = ram_rd_q + RAM_ADDR_W'(1);
    end
    ram_count_d = ram_count_q + CNT_W'(ram_we) - CNT_W'(ram_re);

    if (head_push) begin
      head_wr_d = (head_wr_q == HEAD_PTR_W'(HEAD_DEPTH - 1)) ? '0 : head_wr_q + HEAD_PTR_W'(1);
    end
    if (pop) begin
      head_rd_d = (head_rd_q == HEAD_PTR_W'(HEAD_DEPTH - 1)) ? '0 : head_rd_q + HEAD_PTR_W'(1);
    end
    head_count_d = head_count_q + HEAD_PTR_W'(head_push) - HEAD_PTR_W'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_wr_q     <= '0;
      ram_rd_q     <= '0;
      ram_count_q  <= '0;
      read_q       <= 1'b0;
      head_rd_q    <= '0;
      head_wr_q    <= '0;
      head_count_q <= '0;
    end else begin
      ram_wr_q     <= ram_wr_d;
      ram_rd_q     <= ram_rd_d;
      ram_count_q  <= ram_count_d;
      read_q       <= read_d;
      head_rd_q    <= head_rd_d;
      head_wr_q    <= head_wr_d;
      head_count_q <= head_count_d;
    end
  end

  // Head storage, qualified by the head count
  always_ff @(posedge clk_i) begin
    if (head_push) begin
      head_q[head_wr_q] <= head_push_data;
    end
  end

  // An entry that skips the RAM into empty head entries is offered from the
  // input stage in the same cycle, so a server that finishes its entry then
  // takes the next one without a gap. Taken there, it passes through the head
  // entries with both pointers moving.
  assign valid_o = head_count_q != '0 || bypass;
  assign data_o  = (head_count_q != '0) ? head_q[head_rd_q] : in_q;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [CNT_W-1:0] total_d, total_q;

  assign total_d = total_q + CNT_W'(push_i) - CNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else begin
      total_q <= total_d;
    end
  end

  assign empty_o = total_q == '0;
  assign count_o = total_q;

  logic unused_rdata;
  assign unused_rdata = ^ram_rdata[ARRIVE_RAM_W-1:WIDTH];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_ram_room, ram_we |-> ram_count_q < CNT_W'(DEPTH))
  `PYL_ASSERT(a_head_room, head_push |-> head_count_q < HEAD_PTR_W'(HEAD_DEPTH))
  `PYL_ASSERT(a_total_bound, total_q <= CNT_W'(DEPTH))
  `PYL_ASSERT(a_empty_consistent,
              empty_o |-> !in_valid_q && ram_count_q == '0 && !read_q && head_count_q == '0)
  `PYL_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, data_o)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {valid_o, empty_o})
  `PYL_COVER(c_through_ram, read_q)
  `PYL_COVER(c_from_input, bypass && head_count_q == '0 && ready_i)

endmodule
