// =============================================================================
// pyl_tb_fec_pkg.sv : Testbench flit builder, CRC and FEC model
// =============================================================================

package pyl_tb_fec_pkg;

  import pyl_pkg::*;

  typedef logic [FLIT_W-1:0] flit_bits_t;

  typedef struct packed {
    logic       good;
    logic [2:0] corr;
    logic       uncorr;
    logic       crc_fail;
    flit_bits_t flit;
  } fec_verdict_t;

  localparam int unsigned   CODEWORDS  = 3;
  localparam logic [7:0]    GF_POLY    = 8'h1d;
  localparam logic [31:0]   CRC_POLY   = 32'hedb88320;

  // ===========================================================================
  // Byte access
  // ===========================================================================
  function automatic logic [7:0] get_byte(flit_bits_t flit, int unsigned index);
    return flit[8*index+:8];
  endfunction

  function automatic flit_bits_t set_byte(flit_bits_t flit, int unsigned index,
                                          logic [7:0] value);
    flit[8*index+:8] = value;
    return flit;
  endfunction

  function automatic hdr_t flit_hdr(flit_bits_t flit);
    return hdr_t'(flit[HDR_W-1:0]);
  endfunction

  function automatic payload_t flit_payload(flit_bits_t flit);
    return flit[8*PAYLOAD_OFFSET+:PAYLOAD_W];
  endfunction

  function automatic int unsigned codeword_length(int unsigned codeword);
    return (codeword == 0) ? 86 : 85;
  endfunction

  // Symbol k of a codeword, k = 0 is the highest-degree coefficient
  function automatic int unsigned codeword_byte(int unsigned codeword, int unsigned k);
    return codeword + 3 * k;
  endfunction

  // ===========================================================================
  // GF(2^8) arithmetic
  // ===========================================================================
  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (b[bit_index]) product ^= shifted;
      shifted = shifted[7] ? ((shifted << 1) ^ GF_POLY) : (shifted << 1);
    end
    return product;
  endfunction

  // Discrete log to base 2, only for nonzero arguments
  function automatic int unsigned gf_log(logic [7:0] value);
    logic [7:0] power;
    power = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (power == value) return exponent;
      power = gf_mul(power, 8'h02);
    end
    return 0;
  endfunction

  // ===========================================================================
  // CRC-32, reflected, over bytes 0 to 245
  // ===========================================================================
  function automatic logic [31:0] crc32(flit_bits_t flit);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < CRC_OFFSET; index++) begin
      crc ^= {24'd0, get_byte(flit, index)};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC_POLY) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] stored_crc(flit_bits_t flit);
    return flit[8*CRC_OFFSET+:32];
  endfunction

  // ===========================================================================
  // Encoder
  // ===========================================================================

  // Remainder of m(x) x^2 by g(x) = x^2 + 3x + 2
  function automatic flit_bits_t rs_encode(flit_bits_t flit);
    logic [7:0] rem_high;
    logic [7:0] rem_low;
    logic [7:0] feedback;
    int unsigned length;
    for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
      length   = codeword_length(cw);
      rem_high = '0;
      rem_low  = '0;
      for (int unsigned k = 0; k < length - 2; k++) begin
        feedback = get_byte(flit, codeword_byte(cw, k)) ^ rem_high;
        rem_high = rem_low ^ gf_mul(feedback, 8'h03);
        rem_low  = gf_mul(feedback, 8'h02);
      end
      flit = set_byte(flit, codeword_byte(cw, length - 2), rem_high);
      flit = set_byte(flit, codeword_byte(cw, length - 1), rem_low);
    end
    return flit;
  endfunction

  // Fills bytes 246 to 255 from bytes 0 to 245
  function automatic flit_bits_t fec_encode(flit_bits_t flit);
    flit[8*CRC_OFFSET+:32] = crc32(flit);
    return rs_encode(flit);
  endfunction

  function automatic hdr_t make_hdr(flit_type_e ftype, seq_t seq, seq_t ack, nak_t nak,
                                    credit_t credit, logic [PMSG_W-1:0] pmsg,
                                    slot_idx_t first, slot_idx_t slots);
    hdr_t hdr;
    hdr.ftype  = ftype;
    hdr.seq    = seq;
    hdr.ack    = ack;
    hdr.nak    = nak;
    hdr.credit = credit;
    hdr.pmsg   = pmsg;
    hdr.first  = first;
    hdr.slots  = slots;
    return hdr;
  endfunction

  function automatic flit_bits_t build_flit(hdr_t hdr, payload_t payload);
    flit_bits_t flit;
    flit = '0;
    flit[HDR_W-1:0] = hdr;
    flit[8*PAYLOAD_OFFSET+:PAYLOAD_W] = payload;
    return fec_encode(flit);
  endfunction

  // ===========================================================================
  // Decoder
  // ===========================================================================
  function automatic fec_verdict_t fec_decode(flit_bits_t flit);
    fec_verdict_t verdict;
    logic [7:0] s0;
    logic [7:0] s1;
    logic [7:0] symbol;
    int unsigned length;
    int unsigned degree;
    int unsigned position;

    verdict.good     = 1'b0;
    verdict.corr     = '0;
    verdict.uncorr   = 1'b0;
    verdict.crc_fail = 1'b0;
    verdict.flit     = flit;

    // Syndromes and single-symbol correction
    for (int unsigned cw = 0; cw < CODEWORDS; cw++) begin
      length = codeword_length(cw);
      s0 = '0;
      s1 = '0;
      for (int unsigned k = 0; k < length; k++) begin
        symbol = get_byte(flit, codeword_byte(cw, k));
        s0 ^= symbol;
        s1 = gf_mul(s1, 8'h02) ^ symbol;
      end
      if (s0 == 0 && s1 == 0) continue;
      if (s0 == 0 || s1 == 0) begin
        verdict.uncorr = 1'b1;
        continue;
      end
      degree = (gf_log(s1) + 255 - gf_log(s0)) % 255;
      if (degree >= length) begin
        verdict.uncorr = 1'b1;
        continue;
      end
      position = codeword_byte(cw, length - 1 - degree);
      verdict.flit = set_byte(verdict.flit, position, get_byte(verdict.flit, position) ^ s0);
      verdict.corr[cw] = 1'b1;
    end

    // CRC after correction
    if (!verdict.uncorr) begin
      if (crc32(verdict.flit) == stored_crc(verdict.flit)) verdict.good = 1'b1;
      else verdict.crc_fail = 1'b1;
    end
    return verdict;
  endfunction

endpackage
