// =============================================================================
// tb_tx_encoder.sv : Transmit encoder testbench against the flit vectors
// =============================================================================

module tb_tx_encoder;

  import pyl_pkg::*;

  typedef logic [FLIT_W-1:0] flit_bits_t;

  localparam int unsigned MIN_RECORDS  = 100;
  localparam int unsigned LATENCY      = 2;
  localparam int unsigned WATCHDOG     = 2_000_000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic       clk;
  logic       rst_n;

  logic       in_valid;
  logic       in_ready;
  tx_beat_t   in_beat;
  lc_fields_t lc;
  logic       sent_valid;
  hdr_t       sent_hdr;
  logic       out_valid;
  logic       out_ready;
  tx_beat_t   out_beat;
  logic       busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pyl_tx_encoder u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .beat_valid_i (in_valid),
    .beat_ready_o (in_ready),
    .beat_i       (in_beat),
    .lc_i         (lc),
    .sent_valid_o (sent_valid),
    .sent_hdr_o   (sent_hdr),
    .beat_valid_o (out_valid),
    .beat_ready_i (out_ready),
    .beat_o       (out_beat),
    .busy_o       (busy)
  );

  // ===========================================================================
  // Options and vectors
  // ===========================================================================
  string       test_name;
  int unsigned seed;
  int unsigned gap_pct;
  int unsigned stall_pct;
  int unsigned reset_at;
  int unsigned max_flits;

  flit_bits_t  vectors[$];
  hdr_t        expect_hdr[$];
  flit_bits_t  expect_flit[$];

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endtask

  task automatic load_vectors(string path);
    int         file;
    string      line;
    string      kind;
    int         fields;
    int         id;
    int         nerr[3];
    int         good;
    int         corr;
    int         uncorr;
    int         crc_fail;
    flit_bits_t tx_flit;
    flit_bits_t rx_flit;
    flit_bits_t out_flit;
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%d %s %d %d %d %h %h %d %h %d %d %h", id, kind, nerr[0], nerr[1],
                       nerr[2], tx_flit, rx_flit, good, corr, uncorr, crc_fail, out_flit);
      if (fields != 12) fail($sformatf("record %0d: %0d fields parsed", id, fields));
      if (kind == "clean" || kind == "single") vectors.push_back(tx_flit);
    end
    $fclose(file);
    if (vectors.size() < MIN_RECORDS) fail($sformatf("only %0d records in %s", vectors.size(), path));
  endtask

  initial begin
    string path;
    test_name = "tx_encoder";
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/fec_vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("flits=%d", max_flits)) max_flits = 0;
    load_vectors(path);
    if (max_flits != 0 && max_flits < vectors.size()) vectors = vectors[0:max_flits-1];
    void'($urandom(seed));
  end

  // ===========================================================================
  // Reset, once at start and optionally in mid-traffic
  // ===========================================================================
  int unsigned cycle;
  logic        reset_done;

  initial begin
    rst_n      = 1'b0;
    reset_done = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_at != 0) begin
      wait (cycle == reset_at);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("port active in reset");
      @(negedge clk);
      rst_n = 1'b1;
      reset_done = 1'b1;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // ===========================================================================
  // Source: one vector per flit, link-control fields from its header
  // ===========================================================================
  int unsigned next_vector;
  int unsigned beat_index;
  flit_bits_t  src_flit;
  hdr_t        src_hdr;
  logic        src_garble;
  int unsigned accepted_sof_cycle;

  function automatic lc_fields_t random_lc();
    return lc_fields_t'({$urandom, $urandom});
  endfunction

  function automatic tx_beat_t make_beat(flit_bits_t flit, int unsigned index, logic garble);
    tx_beat_t beat;
    beat.sof  = (index == 0);
    beat.eof  = (index == BEATS - 1);
    beat.data = flit[BEAT_W*index+:BEAT_W];
    if (index == 0 && garble) beat.data[39:12] = random_lc();
    if (index == BEATS - 1) begin
      for (int unsigned k = CRC_OFFSET - 192; k < BEAT_BYTES; k++) beat.data[8*k+:8] = 8'($urandom);
    end
    return beat;
  endfunction

  // Fields must be sampled in the cycle beat 0 is accepted
  lc_fields_t lc_noise;

  assign lc = (in_valid && in_beat.sof && src_hdr.ftype inside {FLIT_PAYLOAD, FLIT_CONTROL}) ?
      lc_fields_t'(src_hdr[39:12]) : lc_noise;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      beat_index = 0;
    end else begin
      lc_noise <= random_lc();
      if (in_valid && in_ready) begin
        if (beat_index == 0) begin
          expect_hdr.push_back(hdr_t'(src_flit[HDR_W-1:0]));
          expect_flit.push_back(src_flit);
          accepted_sof_cycle <= cycle;
        end
        beat_index = (beat_index + 1) % BEATS;
        in_valid <= 1'b0;
      end
      if ((!in_valid || in_ready) && ($urandom % 100) >= gap_pct) begin
        if (beat_index != 0) begin
          in_valid <= 1'b1;
          in_beat  <= make_beat(src_flit, beat_index, src_garble);
        end else if (next_vector < vectors.size()) begin
          src_flit   = vectors[next_vector];
          src_hdr    = hdr_t'(src_flit[HDR_W-1:0]);
          src_garble = src_hdr.ftype inside {FLIT_PAYLOAD, FLIT_CONTROL} && next_vector[0];
          next_vector++;
          in_valid <= 1'b1;
          in_beat  <= make_beat(src_flit, 0, src_garble);
        end
      end
    end
  end

  // ===========================================================================
  // Sink with random backpressure and scoreboard
  // ===========================================================================
  int unsigned out_index;
  flit_bits_t  out_flit;
  int unsigned flits_checked;
  int unsigned sent_count;
  int unsigned first_out_cycle;
  int unsigned last_out_cycle;
  int unsigned first_in_cycle;
  logic        first_seen;

  always @(posedge clk) begin
    out_ready <= ($urandom % 100) >= stall_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_index  = 0;
      sent_count = 0;
      expect_hdr.delete();
      expect_flit.delete();
    end else begin
      if (sent_valid) begin
        if (expect_hdr.size() <= sent_count) fail("sent_valid_o without a flit");
        if (sent_hdr !== expect_hdr[sent_count])
          fail($sformatf("sent_hdr_o %h, expected %h", sent_hdr, expect_hdr[sent_count]));
        if (cycle != accepted_sof_cycle + 1) fail("sent_valid_o not in the cycle after beat 0");
        sent_count++;
      end
      if (out_valid && out_ready) begin
        if (!first_seen) begin
          first_seen      = 1'b1;
          first_out_cycle = cycle;
        end
        last_out_cycle = cycle;
        if (out_beat.sof !== (out_index == 0) || out_beat.eof !== (out_index == BEATS - 1))
          fail($sformatf("beat %0d has sof %b eof %b", out_index, out_beat.sof, out_beat.eof));
        out_flit[BEAT_W*out_index+:BEAT_W] = out_beat.data;
        out_index++;
        if (out_index == BEATS) begin
          if (expect_flit.size() == 0) fail("flit out without a flit in");
          if (out_flit !== expect_flit[0]) begin
            for (int unsigned n = 0; n < FLIT_BYTES; n++) begin
              if (out_flit[8*n+:8] !== expect_flit[0][8*n+:8]) begin
                $display("byte %0d: %h, expected %h", n, out_flit[8*n+:8], expect_flit[0][8*n+:8]);
              end
            end
            fail($sformatf("flit %0d differs", flits_checked));
          end
          void'(expect_flit.pop_front());
          void'(expect_hdr.pop_front());
          sent_count--;
          out_index = 0;
          flits_checked++;
        end
      end
    end
  end

  initial first_seen = 1'b0;

  // First acceptance, for the latency measurement
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready && first_in_cycle == 0) first_in_cycle = cycle;
  end

  // ===========================================================================
  // End of test and watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail("watchdog expired");
    if (rst_n && vectors.size() != 0 && next_vector == vectors.size() && !in_valid &&
        expect_flit.size() == 0 && !out_valid && !busy && (reset_at == 0 || reset_done)) begin
      if (flits_checked < vectors.size() / 2) fail($sformatf("only %0d flits checked", flits_checked));
      if (gap_pct == 0 && stall_pct == 0 && reset_at == 0) begin
        if (first_out_cycle - first_in_cycle != LATENCY)
          fail($sformatf("latency %0d cycles", first_out_cycle - first_in_cycle));
        if (last_out_cycle - first_out_cycle + 1 != BEATS * flits_checked)
          fail($sformatf("%0d beats in %0d cycles", BEATS * flits_checked,
                         last_out_cycle - first_out_cycle + 1));
        $display("MEASURE tx_encoder latency %0d cycles, %0d beats back to back", LATENCY,
                 BEATS * flits_checked);
      end
      $display("%0d flits checked", flits_checked);
      $display("PASS %s", test_name);
      $finish;
    end
  end

endmodule
