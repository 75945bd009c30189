// =============================================================================
// pyl_fec_pkg.sv : CRC-32 and GF(2^8) constants and helpers
// =============================================================================

package pyl_fec_pkg;

  import pyl_pkg::*;

  // ===========================================================================
  // Code geometry
  // ===========================================================================
  localparam int unsigned CODEWORDS = 3;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned GF_ORDER = 255;
  localparam logic [8:0] GF_POLY = 9'h11d;
  localparam int unsigned CW_MAX_LEN = 86;
  localparam int unsigned CW_LEN_W = 7;
  localparam int unsigned CLASS_MAX = 22;
  localparam int unsigned CHECK_BYTES = FLIT_BYTES - RS_OFFSET;
  localparam int unsigned CRC_BYTES = RS_OFFSET - CRC_OFFSET;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_IN_W = CRC_W + BEAT_W;
  localparam logic [31:0] CRC_POLY = 32'hedb88320;
  localparam logic [31:0] CRC_INIT = 32'hffffffff;
  localparam int unsigned LAST_BEAT = BEATS - 1;
  localparam int unsigned TAIL_OFFSET = CRC_OFFSET - LAST_BEAT * BEAT_BYTES;
  localparam int unsigned HOLD_BYTES = CRC_OFFSET;
  localparam int unsigned HOLD_W = HOLD_BYTES * 8;

  typedef logic [SYM_W-1:0] sym_t;
  typedef sym_t [CODEWORDS-1:0] cw_sym_t;
  typedef logic [CW_LEN_W-1:0] degree_t;
  typedef logic [CRC_W-1:0] crc_t;

  // ===========================================================================
  // Flit byte to codeword symbol
  // ===========================================================================
  function automatic int unsigned cw_length(int unsigned codeword);
    return (codeword == 0) ? CW_MAX_LEN : CW_MAX_LEN - 1;
  endfunction

  // Degree 0 is the last check byte of the codeword
  function automatic int unsigned byte_degree(int unsigned index);
    return cw_length(index % CODEWORDS) - 1 - index / CODEWORDS;
  endfunction

  // ===========================================================================
  // GF(2^8) tables
  // ===========================================================================
  function automatic logic [GF_ORDER-1:0][SYM_W-1:0] gf_exp_init();
    logic [GF_ORDER-1:0][SYM_W-1:0] table_exp;
    logic [8:0] value;
    value = 9'd1;
    for (int unsigned power = 0; power < GF_ORDER; power++) begin
      table_exp[power] = value[7:0];
      value = value << 1;
      if (value[8]) value = value ^ GF_POLY;
    end
    return table_exp;
  endfunction

  localparam logic [GF_ORDER-1:0][SYM_W-1:0] GF_EXP = gf_exp_init();

  function automatic logic [255:0][SYM_W-1:0] gf_log_init();
    logic [255:0][SYM_W-1:0] table_log;
    table_log = '0;
    for (int unsigned power = 0; power < GF_ORDER; power++) begin
      table_log[GF_EXP[power]] = SYM_W'(power);
    end
    return table_log;
  endfunction

  localparam logic [255:0][SYM_W-1:0] GF_LOG = gf_log_init();

  // Multiply by alpha^power; power is a constant at every call site
  function automatic sym_t gf_mul_pow(sym_t value, int unsigned power);
    sym_t product;
    product = '0;
    for (int unsigned bit_idx = 0; bit_idx < SYM_W; bit_idx++) begin
      if (value[bit_idx]) product = product ^ GF_EXP[(bit_idx+power)%GF_ORDER];
    end
    return product;
  endfunction

  // 1 / (1 + alpha), to solve for the degree-1 check byte
  localparam int unsigned INV_G1_POW = GF_ORDER - int'(GF_LOG[3]);

  // ===========================================================================
  // Reed-Solomon sums of one beat
  // ===========================================================================
  // Beat bytes fall into three classes by index mod 3. Each class belongs to one
  // codeword, chosen by the beat index, and is weighted by powers of alpha
  // counted from the end of the beat, so the sums of a flit are built by Horner
  // steps of alpha^21 or alpha^22 per beat.
  function automatic int unsigned class_size(int unsigned class_idx);
    return (class_idx == 0) ? CLASS_MAX : CLASS_MAX - 1;
  endfunction

  function automatic beat_data_t rs_sum0_row(int unsigned class_idx, logic [2:0] bit_q);
    beat_data_t mask;
    mask = '0;
    for (int unsigned byte_idx = class_idx; byte_idx < BEAT_BYTES; byte_idx += CODEWORDS) begin
      mask[8*byte_idx+int'(bit_q)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic sym_t gf_xtime(sym_t value);
    return value[7] ? ((value << 1) ^ GF_POLY[7:0]) : (value << 1);
  endfunction

  function automatic beat_data_t rs_sum1_row(int unsigned class_idx, logic [2:0] bit_q);
    beat_data_t mask;
    sym_t       weight;
    sym_t       column;
    mask   = '0;
    weight = 8'd1;
    for (int byte_idx = BEAT_BYTES - 1; byte_idx >= 0; byte_idx--) begin
      if (byte_idx % CODEWORDS == class_idx) begin
        column = weight;
        for (int unsigned bit_idx = 0; bit_idx < SYM_W; bit_idx++) begin
          mask[8*byte_idx+bit_idx] = column[bit_q];
          column = gf_xtime(column);
        end
        weight = gf_xtime(weight);
      end
    end
    return mask;
  endfunction

  // Class of beat bytes that carries codeword cw in beat index
  function automatic int unsigned beat_class(int unsigned codeword, int unsigned index);
    return (codeword + CODEWORDS - (index % CODEWORDS)) % CODEWORDS;
  endfunction

  // Horner step of the flit sums by one beat
  function automatic void rs_accumulate(input cw_sym_t sum0, input cw_sym_t sum1,
                                        input cw_sym_t class0, input cw_sym_t class1,
                                        input logic [BEAT_IDX_W-1:0] index, input logic first,
                                        output cw_sym_t next0, output cw_sym_t next1);
    for (int unsigned codeword = 0; codeword < CODEWORDS; codeword++) begin
      sym_t part0;
      sym_t part1;
      sym_t scaled;
      unique case (index)
        2'd1: begin
          part0  = class0[beat_class(codeword, 1)];
          part1  = class1[beat_class(codeword, 1)];
          scaled = gf_mul_pow(sum1[codeword], class_size(beat_class(codeword, 1)));
        end
        2'd2: begin
          part0  = class0[beat_class(codeword, 2)];
          part1  = class1[beat_class(codeword, 2)];
          scaled = gf_mul_pow(sum1[codeword], class_size(beat_class(codeword, 2)));
        end
        default: begin
          part0  = class0[codeword];
          part1  = class1[codeword];
          scaled = gf_mul_pow(sum1[codeword], class_size(codeword));
        end
      endcase
      next0[codeword] = first ? part0 : sum0[codeword] ^ part0;
      next1[codeword] = first ? part1 : scaled ^ part1;
    end
  endfunction

  // ===========================================================================
  // CRC-32
  // ===========================================================================
  // The reflected register shifts right, so one zero bit multiplies the
  // register polynomial by x and bit 31 holds x^0.
  function automatic crc_t crc_mulx(crc_t state);
    return state[0] ? ((state >> 1) ^ CRC_POLY) : (state >> 1);
  endfunction

  function automatic crc_t crc_divx(crc_t state);
    return ((state[31] ? (state ^ CRC_POLY) : state) << 1) | crc_t'(state[31]);
  endfunction

  function automatic crc_t crc_shift(crc_t state, int unsigned bits);
    crc_t value;
    value = state;
    for (int unsigned step = 0; step < bits; step++) value = crc_mulx(value);
    return value;
  endfunction

  // Row of the beat update over {data, state}; a state bit acts like the data
  // bit of the same index because the state is folded into the first 32 bits
  function automatic logic [CRC_IN_W-1:0] crc_beat_row(logic [4:0] row);
    logic [CRC_IN_W-1:0] mask;
    crc_t column;
    mask   = '0;
    column = CRC_POLY;
    for (int bit_idx = BEAT_W - 1; bit_idx >= 0; bit_idx--) begin
      mask[CRC_W+bit_idx] = column[row];
      if (bit_idx < CRC_W) mask[bit_idx] = column[row];
      column = crc_mulx(column);
    end
    return mask;
  endfunction

  // Row of the map that removes the ten zero bytes that stand in for bytes
  // 246 to 255 on the transmit side
  localparam int unsigned UNWIND_BITS = 8 * (FLIT_BYTES - CRC_OFFSET);

  function automatic crc_t crc_unwind_row(logic [4:0] row);
    crc_t mask;
    crc_t column;
    column = 32'h80000000;
    for (int unsigned step = 0; step < UNWIND_BITS; step++) column = crc_divx(column);
    for (int col = CRC_W - 1; col >= 0; col--) begin
      mask[col] = column[row];
      column    = crc_mulx(column);
    end
    return mask;
  endfunction

  // Register after a good flit with its check bytes replaced by zeros
  localparam crc_t CRC_RESIDUE = crc_shift(32'hdebb20e3, 8 * CHECK_BYTES);

  // Residue change per unit error polynomial at each degree of a codeword. An
  // error e at flit byte p changes the final register by e(x) W(x), where e(x)
  // takes bit j of e as x^(7-j) and W = x^(24 + 8 (256 - p)). Check bytes are
  // zeroed before the CRC, so their entries are zero.
  function automatic logic [CW_MAX_LEN-1:0][CRC_W-1:0] crc_error_table(int unsigned codeword);
    logic        [CW_MAX_LEN-1:0][CRC_W-1:0] table_w;
    crc_t                                    value;
    int unsigned                             position;
    table_w  = '0;
    position = codeword + CODEWORDS * (cw_length(codeword) - 1);
    value    = crc_shift(32'h80000000, 24 + 8 * (FLIT_BYTES - position));
    for (int unsigned degree = 0; degree < cw_length(codeword); degree++) begin
      if (position < RS_OFFSET) table_w[degree] = value;
      value    = crc_shift(value, 8 * CODEWORDS);
      position = position - CODEWORDS;
    end
    return table_w;
  endfunction

  // Register change for error value e with table entry W
  function automatic crc_t crc_error_effect(sym_t error, crc_t weight);
    crc_t effect;
    crc_t term;
    effect = '0;
    term   = weight;
    for (int bit_idx = SYM_W - 1; bit_idx >= 0; bit_idx--) begin
      if (error[bit_idx]) effect = effect ^ term;
      term = crc_mulx(term);
    end
    return effect;
  endfunction

endpackage
