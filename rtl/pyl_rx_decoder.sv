// =============================================================================
// pyl_rx_decoder.sv : Receive Reed-Solomon correction and CRC-32 check
// =============================================================================

module pyl_rx_decoder
  import pyl_pkg::*;
  import pyl_fec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beats from the receive lanes
    input logic     beat_valid_i,
    input tx_beat_t beat_i,
    input logic     abort_i,

    // Verdict and corrected flit
    output logic                     flit_valid_o,
    output logic                     flit_good_o,
    output rx_flit_t                 flit_o,
    output logic     [CODEWORDS-1:0] corr_o,
    output logic                     uncorr_o,
    output logic                     crc_fail_o,

    output logic busy_o
);

  `include "pyl_assert.svh"

  // The CRC runs over the received beats, with the check bytes zeroed, and is
  // corrected afterwards instead of being rerun on the patched flit. A symbol
  // error e at byte p changes the final register by e(x) W_p(x) mod P(x), so
  // one 32-bit entry per codeword degree and a small multiply per codeword
  // replace a second CRC pass.

  // ===========================================================================
  // Beat accumulation
  // ===========================================================================
  localparam int unsigned ASM_BEATS = BEATS - 1;

  logic [BEAT_IDX_W-1:0] index_d, index_q;
  logic [BEAT_IDX_W-1:0] beat_index;
  logic                  last_beat;

  crc_t crc_d, crc_q;
  cw_sym_t sum0_d, sum0_q;
  cw_sym_t sum1_d, sum1_q;
  beat_data_t [ASM_BEATS-1:0] asm_d, asm_q;

  assign beat_index = beat_i.sof ? '0 : index_q;
  assign last_beat  = beat_valid_i && beat_i.eof;

  // CRC over bytes 0 to 249, check bytes as zeros
  beat_data_t                crc_data;
  crc_t                      crc_next;
  logic       [CRC_IN_W-1:0] crc_in;

  always_comb begin
    crc_data = beat_i.data;
    if (beat_i.eof) crc_data[BEAT_W-1:8*(RS_OFFSET-LAST_BEAT*BEAT_BYTES)] = '0;
  end

  assign crc_in = {crc_data, beat_i.sof ? CRC_INIT : crc_q};

  for (genvar row = 0; row < CRC_W; row++) begin : g_crc
    localparam logic [CRC_IN_W-1:0] ROW_MASK = crc_beat_row(row);
    assign crc_next[row] = ^(crc_in & ROW_MASK);
  end

  // Syndrome class sums
  cw_sym_t class0;
  cw_sym_t class1;
  cw_sym_t syn0_next;
  cw_sym_t syn1_next;

  for (genvar cls = 0; cls < CODEWORDS; cls++) begin : g_class
    for (genvar bit_q = 0; bit_q < SYM_W; bit_q++) begin : g_bit
      localparam beat_data_t SUM0_MASK = rs_sum0_row(cls, bit_q);
      localparam beat_data_t SUM1_MASK = rs_sum1_row(cls, bit_q);
      assign class0[cls][bit_q] = ^(beat_i.data & SUM0_MASK);
      assign class1[cls][bit_q] = ^(beat_i.data & SUM1_MASK);
    end
  end

  always_comb begin
    rs_accumulate(sum0_q, sum1_q, class0, class1, beat_index, beat_i.sof, syn0_next, syn1_next);
  end

  always_comb begin
    index_d = index_q;
    crc_d   = crc_q;
    sum0_d  = sum0_q;
    sum1_d  = sum1_q;
    asm_d   = asm_q;
    if (beat_valid_i) begin
      index_d = beat_index + 1'b1;
      crc_d   = crc_next;
      sum0_d  = syn0_next;
      sum1_d  = syn1_next;
      if (!beat_i.eof) asm_d[beat_index] = beat_i.data;
    end
    if (abort_i) index_d = '0;
  end

  // ===========================================================================
  // Stage 1: syndromes to logarithms
  // ===========================================================================
  logic                 s1_valid_q;
  cw_sym_t              s1_syn0_q;
  cw_sym_t              s1_syn1_q;
  crc_t                 s1_res_q;
  logic    [HOLD_W-1:0] hold_q;

  logic                 s2_valid_q;
  cw_sym_t s2_log0_d, s2_log0_q;
  cw_sym_t s2_log1_d, s2_log1_q;
  logic [CODEWORDS-1:0] s2_nz0_d, s2_nz0_q;
  logic [CODEWORDS-1:0] s2_nz1_d, s2_nz1_q;
  cw_sym_t s2_err_q;
  crc_t    s2_res_q;

  always_comb begin
    for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
      s2_log0_d[cw] = GF_LOG[s1_syn0_q[cw]];
      s2_log1_d[cw] = GF_LOG[s1_syn1_q[cw]];
      s2_nz0_d[cw]  = |s1_syn0_q[cw];
      s2_nz1_d[cw]  = |s1_syn1_q[cw];
    end
  end

  // ===========================================================================
  // Stage 2: error degree, log S1 - log S0 modulo 255
  // ===========================================================================
  logic s3_valid_q;
  degree_t [CODEWORDS-1:0] s3_degree_d, s3_degree_q;
  logic [CODEWORDS-1:0] s3_fix_d, s3_fix_q;
  logic [CODEWORDS-1:0] s3_bad_d, s3_bad_q;
  cw_sym_t s3_err_q;
  crc_t    s3_res_q;

  always_comb begin
    for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
      logic [SYM_W:0] diff;
      sym_t           wrapped;
      sym_t           degree;
      logic           both;
      logic           in_range;
      diff            = {1'b0, s2_log1_q[cw]} - {1'b0, s2_log0_q[cw]};
      wrapped         = s2_log1_q[cw] + ~s2_log0_q[cw];
      degree          = diff[SYM_W] ? wrapped : diff[SYM_W-1:0];
      both            = s2_nz0_q[cw] && s2_nz1_q[cw];
      in_range        = degree < SYM_W'(cw_length(cw));
      s3_degree_d[cw] = degree[CW_LEN_W-1:0];
      s3_fix_d[cw]    = both && in_range;
      s3_bad_d[cw]    = (s2_nz0_q[cw] != s2_nz1_q[cw]) || (both && !in_range);
    end
  end

  // ===========================================================================
  // Stage 3: patch and CRC verdict
  // ===========================================================================
  crc_t [CODEWORDS-1:0] weight;
  crc_t [CODEWORDS-1:0] effect;
  crc_t                 residue;
  logic                 crc_ok;
  logic [   HOLD_W-1:0] patched;

  for (genvar cw = 0; cw < CODEWORDS; cw++) begin : g_weight
    localparam logic [CW_MAX_LEN-1:0][CRC_W-1:0] WEIGHTS = crc_error_table(cw);
    assign weight[cw] = s3_fix_q[cw] ? WEIGHTS[s3_degree_q[cw]] : '0;
    assign effect[cw] = crc_error_effect(s3_err_q[cw], weight[cw]);
  end

  assign residue = s3_res_q ^ effect[0] ^ effect[1] ^ effect[2];
  assign crc_ok  = (residue == '0);

  for (genvar n = 0; n < HOLD_BYTES; n++) begin : g_patch
    localparam int unsigned CW = n % CODEWORDS;
    localparam degree_t DEGREE = degree_t'(byte_degree(n));
    logic hit;
    assign hit = s3_fix_q[CW] && (s3_degree_q[CW] == DEGREE);
    assign patched[8*n+:8] = hit ? hold_q[8*n+:8] ^ s3_err_q[CW] : hold_q[8*n+:8];
  end

  // Output register
  logic                 out_valid_q;
  logic                 out_good_q;
  logic [CODEWORDS-1:0] out_corr_q;
  logic                 out_uncorr_q;
  logic                 out_crc_fail_q;
  logic [   HOLD_W-1:0] out_flit_q;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q        <= '0;
      s1_valid_q     <= 1'b0;
      s2_valid_q     <= 1'b0;
      s3_valid_q     <= 1'b0;
      out_valid_q    <= 1'b0;
      out_corr_q     <= '0;
      out_uncorr_q   <= 1'b0;
      out_crc_fail_q <= 1'b0;
      out_good_q     <= 1'b0;
    end else begin
      index_q        <= index_d;
      s1_valid_q     <= last_beat;
      s2_valid_q     <= s1_valid_q;
      s3_valid_q     <= s2_valid_q;
      out_valid_q    <= s3_valid_q;
      out_corr_q     <= s3_valid_q ? s3_fix_q : '0;
      out_uncorr_q   <= s3_valid_q && (|s3_bad_q);
      out_crc_fail_q <= s3_valid_q && !(|s3_bad_q) && !crc_ok;
      if (s3_valid_q) out_good_q <= !(|s3_bad_q) && crc_ok;
    end
  end

  // Data path, qualified by the stage valids
  always_ff @(posedge clk_i) begin
    crc_q  <= crc_d;
    sum0_q <= sum0_d;
    sum1_q <= sum1_d;
    asm_q  <= asm_d;
    if (last_beat) begin
      s1_syn0_q <= syn0_next;
      s1_syn1_q <= syn1_next;
      s1_res_q  <= crc_next ^ CRC_RESIDUE;
      hold_q    <= {beat_i.data[8*TAIL_OFFSET-1:0], asm_q};
    end
    if (s1_valid_q) begin
      s2_log0_q <= s2_log0_d;
      s2_log1_q <= s2_log1_d;
      s2_nz0_q  <= s2_nz0_d;
      s2_nz1_q  <= s2_nz1_d;
      s2_err_q  <= s1_syn0_q;
      s2_res_q  <= s1_res_q;
    end
    if (s2_valid_q) begin
      s3_degree_q <= s3_degree_d;
      s3_fix_q    <= s3_fix_d;
      s3_bad_q    <= s3_bad_d;
      s3_err_q    <= s2_err_q;
      s3_res_q    <= s2_res_q;
    end
    if (s3_valid_q) out_flit_q <= patched;
  end

  assign flit_valid_o   = out_valid_q;
  assign flit_good_o    = out_good_q;
  assign flit_o.hdr     = hdr_t'(out_flit_q[HDR_W-1:0]);
  assign flit_o.payload = out_flit_q[HDR_W+:PAYLOAD_W];
  assign corr_o         = out_corr_q;
  assign uncorr_o       = out_uncorr_q;
  assign crc_fail_o     = out_crc_fail_q;
  assign busy_o         = s1_valid_q || s2_valid_q || s3_valid_q || out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT(a_sof_first, beat_valid_i |-> (beat_i.sof == (index_q == '0)))
  `PYL_ASSERT(a_eof_last, beat_valid_i |-> (beat_i.eof == (beat_index == BEAT_IDX_W'(LAST_BEAT))))
  `PYL_ASSERT(a_abort_alone, abort_i |-> !beat_valid_i)
  `PYL_ASSERT(a_abort_partial, abort_i |-> (index_q != '0))
  `PYL_ASSERT(a_one_flit_in_flight, s1_valid_q |-> !(s2_valid_q || s3_valid_q || out_valid_q))
  `PYL_ASSERT(a_events_with_valid, (uncorr_o || crc_fail_o || (|corr_o)) |-> flit_valid_o)
  `PYL_ASSERT(a_verdict_exclusive, flit_valid_o |-> $onehot({flit_good_o, uncorr_o, crc_fail_o}))
  `PYL_ASSERT(a_busy_stage, (s1_valid_q || s2_valid_q || s3_valid_q) |-> busy_o)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {flit_valid_o, corr_o, uncorr_o, crc_fail_o, busy_o})
  `PYL_ASSERT_KNOWN(a_known_good, flit_valid_o ? flit_good_o : 1'b0)
  `PYL_COVER(c_corrected, flit_valid_o && flit_good_o && (|corr_o))
  `PYL_COVER(c_all_corrected, flit_valid_o && flit_good_o && (&corr_o))
  `PYL_COVER(c_crc_fail, crc_fail_o)
  `PYL_COVER(c_uncorr, uncorr_o)
  `PYL_COVER(c_abort, abort_i)

endmodule
