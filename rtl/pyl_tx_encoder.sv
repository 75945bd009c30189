// =============================================================================
// pyl_tx_encoder.sv : Transmit CRC-32 and Reed-Solomon encoder
// =============================================================================

module pyl_tx_encoder
  import pyl_pkg::*;
  import pyl_fec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beats from the retry controller
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  tx_beat_t   beat_i,
    input  lc_fields_t lc_i,

    // Header of each flit sent
    output logic sent_valid_o,
    output hdr_t sent_hdr_o,

    // Beats to the transmit lanes
    output logic     beat_valid_o,
    input  logic     beat_ready_i,
    output tx_beat_t beat_o,

    output logic busy_o
);

  `include "pyl_assert.svh"

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  // Both stages move together into the output skid buffer, whose registered
  // ready is the input ready. The CRC register and the Reed-Solomon sums follow
  // stage 1 and are read by stage 2 while the last beat sits in stage 1.
  logic advance;
  logic accept;
  logic [BEAT_IDX_W-1:0] index_d, index_q;
  logic [BEAT_IDX_W-1:0] beat_index;

  logic mid_valid_d, mid_valid_q;
  tx_beat_t mid_beat_d, mid_beat_q;
  tx_beat_t out_beat;

  crc_t crc_d, crc_q;
  cw_sym_t sum0_d, sum0_q;
  cw_sym_t sum1_d, sum1_q;

  logic sent_valid_d, sent_valid_q;
  hdr_t sent_hdr_d, sent_hdr_q;

  assign beat_ready_o = advance;
  assign accept       = beat_valid_i && advance;
  assign beat_index   = beat_i.sof ? '0 : index_q;

  // ===========================================================================
  // Stage 1: header fill, CRC and Reed-Solomon sums
  // ===========================================================================
  hdr_t       hdr_in;
  hdr_t       hdr_final;
  beat_data_t beat_data;

  // Link-control fields
  always_comb begin
    hdr_in    = hdr_t'(beat_i.data[HDR_W-1:0]);
    hdr_final = hdr_in;
    if (hdr_in.ftype == FLIT_PAYLOAD || hdr_in.ftype == FLIT_CONTROL) begin
      hdr_final.ack    = lc_i.ack;
      hdr_final.nak    = lc_i.nak;
      hdr_final.credit = lc_i.credit;
      hdr_final.pmsg   = lc_i.pmsg;
    end
  end

  // Bytes 246 to 255 enter as zeros and are filled in stage 2
  always_comb begin
    beat_data = beat_i.data;
    if (beat_i.sof) beat_data[HDR_W-1:0] = hdr_final;
    if (beat_i.eof) beat_data[BEAT_W-1:8*TAIL_OFFSET] = '0;
  end

  // CRC register update
  crc_t                crc_start;
  crc_t                crc_next;
  logic [CRC_IN_W-1:0] crc_in;

  assign crc_start = beat_i.sof ? CRC_INIT : crc_q;
  assign crc_in    = {beat_data, crc_start};

  for (genvar row = 0; row < CRC_W; row++) begin : g_crc
    localparam logic [CRC_IN_W-1:0] ROW_MASK = crc_beat_row(row);
    assign crc_next[row] = ^(crc_in & ROW_MASK);
  end

  // Reed-Solomon class sums
  cw_sym_t class0;
  cw_sym_t class1;

  for (genvar cls = 0; cls < CODEWORDS; cls++) begin : g_class
    for (genvar bit_q = 0; bit_q < SYM_W; bit_q++) begin : g_bit
      localparam beat_data_t SUM0_MASK = rs_sum0_row(cls, bit_q);
      localparam beat_data_t SUM1_MASK = rs_sum1_row(cls, bit_q);
      assign class0[cls][bit_q] = ^(beat_data & SUM0_MASK);
      assign class1[cls][bit_q] = ^(beat_data & SUM1_MASK);
    end
  end

  // Flit state and stage 1 register
  always_comb begin
    index_d      = index_q;
    crc_d        = crc_q;
    sum0_d       = sum0_q;
    sum1_d       = sum1_q;
    mid_valid_d  = mid_valid_q;
    mid_beat_d   = mid_beat_q;
    sent_valid_d = 1'b0;
    sent_hdr_d   = sent_hdr_q;

    if (accept) begin
      index_d = beat_index + 1'b1;
      crc_d   = crc_next;
      rs_accumulate(sum0_q, sum1_q, class0, class1, beat_index, beat_i.sof, sum0_d, sum1_d);
    end

    if (advance) begin
      mid_valid_d     = accept;
      mid_beat_d.sof  = beat_i.sof;
      mid_beat_d.eof  = beat_i.eof;
      mid_beat_d.data = beat_data;
    end

    if (accept && beat_i.sof) begin
      sent_valid_d = 1'b1;
      sent_hdr_d   = hdr_final;
    end
  end

  // ===========================================================================
  // Stage 2: CRC bytes and check bytes
  // ===========================================================================
  crc_t    crc_raw;
  crc_t    crc_value;
  cw_sym_t check_sum0;
  cw_sym_t check_sum1;
  cw_sym_t check_hi;
  cw_sym_t check_lo;

  // Drop the ten zero bytes
  for (genvar row = 0; row < CRC_W; row++) begin : g_unwind
    localparam crc_t ROW_MASK = crc_unwind_row(row);
    assign crc_raw[row] = ^(crc_q & ROW_MASK);
  end

  assign crc_value = ~crc_raw;

  // Sums with the CRC bytes, then solve for the two check bytes
  always_comb begin
    check_sum0 = sum0_q;
    check_sum1 = sum1_q;
    for (int unsigned k = 0; k < CRC_BYTES; k++) begin
      check_sum0[(CRC_OFFSET+k)%CODEWORDS] ^= crc_value[8*k+:8];
      check_sum1[(CRC_OFFSET+k)%CODEWORDS] ^= gf_mul_pow(
          crc_value[8*k+:8], byte_degree(CRC_OFFSET + k)
      );
    end
    for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
      check_hi[cw] = gf_mul_pow(check_sum0[cw] ^ check_sum1[cw], INV_G1_POW);
      check_lo[cw] = check_sum0[cw] ^ check_hi[cw];
    end
  end

  // Tail bytes of the last beat
  always_comb begin
    out_beat = mid_beat_q;
    if (mid_beat_q.eof) begin
      out_beat.data[8*TAIL_OFFSET+:CRC_W] = crc_value;
      for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
        out_beat.data[8*(cw+CODEWORDS*(cw_length(cw)-2)-LAST_BEAT*BEAT_BYTES)+:8] = check_hi[cw];
        out_beat.data[8*(cw+CODEWORDS*(cw_length(cw)-1)-LAST_BEAT*BEAT_BYTES)+:8] = check_lo[cw];
      end
    end
  end

  // ===========================================================================
  // Output skid buffer
  // ===========================================================================
  pyl_skid #(
      .data_t(tx_beat_t)
  ) u_out_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mid_valid_q),
      .ready_o(advance),
      .data_i (out_beat),
      .valid_o(beat_valid_o),
      .ready_i(beat_ready_i),
      .data_o (beat_o)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      mid_valid_q  <= 1'b0;
      sent_valid_q <= 1'b0;
      crc_q        <= CRC_INIT;
      sum0_q       <= '0;
      sum1_q       <= '0;
    end else begin
      index_q      <= index_d;
      mid_valid_q  <= mid_valid_d;
      sent_valid_q <= sent_valid_d;
      crc_q        <= crc_d;
      sum0_q       <= sum0_d;
      sum1_q       <= sum1_d;
    end
  end

  // The running CRC and check sums above are reset although every flit start
  // reloads them, because the synthesized reload keeps some sum bits unknown
  // in a gate-level run started from X.

  // Data path, qualified by the valids above
  always_ff @(posedge clk_i) begin
    mid_beat_q <= mid_beat_d;
    sent_hdr_q <= sent_hdr_d;
  end

  assign sent_valid_o = sent_valid_q;
  assign sent_hdr_o   = sent_hdr_q;
  assign busy_o       = mid_valid_q || beat_valid_o || sent_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The wait flags are reset with the unit because the gated clock may not
  // tick while rst_ni is low, which would leave a pending check alive
  logic     in_wait_q;
  logic     out_wait_q;
  tx_beat_t in_beat_q;
  tx_beat_t out_beat_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q  <= 1'b0;
      out_wait_q <= 1'b0;
    end else begin
      in_wait_q  <= beat_valid_i && !beat_ready_o;
      out_wait_q <= beat_valid_o && !beat_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_beat_q       <= beat_i;
    out_beat_seen_q <= beat_o;
  end

  `PYL_ASSERT(a_beat_in_hold, in_wait_q |-> beat_valid_i)
  `PYL_ASSERT(a_beat_in_stable, in_wait_q |-> (beat_i == in_beat_q))
  `PYL_ASSERT(a_beat_out_hold, out_wait_q |-> beat_valid_o)
  `PYL_ASSERT(a_beat_out_stable, out_wait_q |-> (beat_o == out_beat_seen_q))
`endif
  `PYL_ASSERT(a_sof_first, accept |-> (beat_i.sof == (index_q == '0)))
  `PYL_ASSERT(a_eof_last, accept |-> (beat_i.eof == (beat_index == BEAT_IDX_W'(LAST_BEAT))))
  `PYL_ASSERT(a_sent_once, sent_valid_o |=> !sent_valid_o)
  `PYL_ASSERT(a_busy_out, beat_valid_o |-> busy_o)
  `PYL_ASSERT_KNOWN(a_known_ready, beat_ready_o)
  `PYL_ASSERT_KNOWN(a_known_valid, {beat_valid_o, sent_valid_o, busy_o})
  `PYL_ASSERT_KNOWN(a_known_hdr, sent_valid_o ? sent_hdr_o : '0)
  `PYL_COVER(c_back_to_back, accept && beat_i.eof ##1 accept && beat_i.sof)
  `PYL_COVER(c_stall_last, beat_valid_o && beat_o.eof && !beat_ready_i)

endmodule
