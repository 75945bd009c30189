// =============================================================================
// tb_rx_decoder.sv : Receive lanes and decoder against the flit vectors
// =============================================================================

module tb_rx_decoder;

  import pyl_pkg::*;

  typedef logic [FLIT_W-1:0] flit_bits_t;
  typedef logic [LANES-1:0][LANE_W-1:0] lanes_t;

  localparam int unsigned MIN_RECORDS = 100;
  localparam int unsigned LATENCY     = 5;
  localparam int unsigned WATCHDOG    = 2_000_000;

  typedef struct {
    int unsigned id;
    string       kind;
    flit_bits_t  rx_flit;
    logic        good;
    logic [2:0]  corr;
    logic        uncorr;
    logic        crc_fail;
    flit_bits_t  out_flit;
  } record_t;

  typedef struct {
    lane_mask_t  valid;
    lanes_t      data;
    logic        last;
  } phy_cycle_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic       clk;
  logic       rst_n;

  lanes_t     phy_data;
  lane_mask_t phy_valid;
  logic       lr_beat_valid;
  tx_beat_t   lr_beat;
  logic       lr_abort;
  width_e     lr_width;
  logic       lr_frame_err;
  logic       lr_busy;

  logic       flit_valid;
  logic       flit_good;
  rx_flit_t   flit;
  logic [2:0] corr;
  logic       uncorr;
  logic       crc_fail;
  logic       dec_busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pyl_lane_rx u_lane_rx (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .phy_rx_data_i  (phy_data),
    .phy_rx_valid_i (phy_valid),
    .beat_valid_o   (lr_beat_valid),
    .beat_o         (lr_beat),
    .abort_o        (lr_abort),
    .width_o        (lr_width),
    .frame_err_o    (lr_frame_err),
    .busy_o         (lr_busy)
  );

  pyl_rx_decoder u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .beat_valid_i (lr_beat_valid),
    .beat_i       (lr_beat),
    .abort_i      (lr_abort),
    .flit_valid_o (flit_valid),
    .flit_good_o  (flit_good),
    .flit_o       (flit),
    .corr_o       (corr),
    .uncorr_o     (uncorr),
    .crc_fail_o   (crc_fail),
    .busy_o       (dec_busy)
  );

  // ===========================================================================
  // Options and vectors
  // ===========================================================================
  string       test_name;
  int unsigned seed;
  int unsigned gap_pct;
  int unsigned abort_pct;
  int unsigned narrow_pct;
  int unsigned max_flits;
  int unsigned stride;

  record_t     records[$];
  record_t     expected[$];
  int unsigned sent_last_cycle[$];
  phy_cycle_t  stream[$];
  int unsigned aborts_sent;
  int unsigned aborts_expected;
  int unsigned kinds[string];

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endtask

  task automatic load_vectors(string path);
    int         file;
    string      line;
    int         fields;
    int         nerr[3];
    int         good;
    int         corr_hex;
    int         uncorr_int;
    int         crc_fail_int;
    flit_bits_t tx_flit;
    record_t    rec;
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%d %s %d %d %d %h %h %d %h %d %d %h", rec.id, rec.kind, nerr[0],
                       nerr[1], nerr[2], tx_flit, rec.rx_flit, good, corr_hex, uncorr_int,
                       crc_fail_int, rec.out_flit);
      if (fields != 12) fail($sformatf("record %0d: %0d fields parsed", rec.id, fields));
      rec.good     = good[0];
      rec.corr     = corr_hex[2:0];
      rec.uncorr   = uncorr_int[0];
      rec.crc_fail = crc_fail_int[0];
      records.push_back(rec);
    end
    $fclose(file);
    if (records.size() < MIN_RECORDS) fail($sformatf("only %0d records in %s", records.size(), path));
  endtask

  // Lane contents of one cycle of a flit, written from the striping rules
  function automatic lanes_t stripe(flit_bits_t data, width_e width, int unsigned cycle);
    lanes_t      lanes;
    int unsigned per_beat;
    int unsigned beat;
    int unsigned slice;
    for (int unsigned lane = 0; lane < LANES; lane++) lanes[lane] = {$urandom, $urandom};
    per_beat = int'(width_beat_cycles(width));
    beat     = cycle / per_beat;
    slice    = cycle % per_beat;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (width_lanes(width)[lane]) begin
        lanes[lane] = data[8*(BEAT_BYTES*beat+(BEAT_BYTES/per_beat)*slice+8*lane)+:LANE_W];
      end
    end
    return lanes;
  endfunction

  function automatic width_e pick_width();
    if (($urandom % 100) >= narrow_pct) return WIDTH_X8;
    return ($urandom % 2 == 0) ? WIDTH_X4 : WIDTH_X2;
  endfunction

  task automatic build_stream();
    foreach (records[i]) begin
      width_e      width;
      int unsigned cycles;
      phy_cycle_t  item;

      // Partial flit cut by an idle cycle
      if (($urandom % 100) < abort_pct) begin
        width  = pick_width();
        cycles = 1 + $urandom % (BEATS * width_beat_cycles(width) - 1);
        for (int unsigned c = 0; c < cycles; c++) begin
          item.valid = width_lanes(width);
          item.data  = stripe({FLIT_W / 32 {$urandom}}, width, c);
          item.last  = 1'b0;
          stream.push_back(item);
        end
        item.valid = '0;
        item.data  = stripe('0, WIDTH_X8, 0);
        stream.push_back(item);
        aborts_sent++;
        if (cycles >= width_beat_cycles(width)) aborts_expected++;
      end

      width  = pick_width();
      cycles = BEATS * width_beat_cycles(width);
      for (int unsigned c = 0; c < cycles; c++) begin
        item.valid = width_lanes(width);
        item.data  = stripe(records[i].rx_flit, width, c);
        item.last  = (c == cycles - 1);
        stream.push_back(item);
      end
      expected.push_back(records[i]);

      while (($urandom % 100) < gap_pct) begin
        item.valid = '0;
        item.data  = stripe('0, WIDTH_X8, 0);
        item.last  = 1'b0;
        stream.push_back(item);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned cycle;

  initial begin
    string path;
    test_name = "rx_decoder";
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/fec_vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("abort=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("narrow=%d", narrow_pct)) narrow_pct = 0;
    if (!$value$plusargs("flits=%d", max_flits)) max_flits = 0;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    void'($urandom(seed));
    load_vectors(path);
    if (stride > 1) begin
      record_t picked[$];
      foreach (records[i]) if (i % stride == 0) picked.push_back(records[i]);
      records = picked;
    end
    if (max_flits != 0 && max_flits < records.size()) records = records[0:max_flits-1];
    foreach (records[i]) begin
      if (!kinds.exists(records[i].kind)) kinds[records[i].kind] = 0;
      kinds[records[i].kind]++;
    end
    build_stream();

    rst_n     = 1'b0;
    phy_valid = '0;
    phy_data  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (stream.size() != 0) begin
      phy_cycle_t item;
      item = stream.pop_front();
      phy_valid <= item.valid;
      phy_data  <= item.data;
      if (item.last) sent_last_cycle.push_back(cycle + 1);
      @(posedge clk);
    end
    phy_valid <= '0;
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  int unsigned checked;
  int unsigned aborts_seen;
  int unsigned frame_errs_seen;
  int unsigned verdicts[string];
  rx_flit_t    held_flit;
  logic        held_good;
  logic        holding;

  initial holding = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lr_abort) aborts_seen++;
      if (lr_frame_err) frame_errs_seen++;

      // Output held between verdicts
      if (holding && !flit_valid && (flit !== held_flit || flit_good !== held_good))
        fail("flit_o changed between verdicts");

      if (flit_valid) begin
        record_t     rec;
        int unsigned latency;
        if (expected.size() == 0) fail("verdict without a flit");
        rec     = expected.pop_front();
        latency = cycle - sent_last_cycle.pop_front();
        if (latency != LATENCY) fail($sformatf("record %0d: verdict after %0d cycles", rec.id, latency));
        if (flit_good !== rec.good || corr !== rec.corr || uncorr !== rec.uncorr ||
            crc_fail !== rec.crc_fail) begin
          fail($sformatf("record %0d (%s): good %b corr %h uncorr %b crc_fail %b, expected %b %h %b %b",
                         rec.id, rec.kind, flit_good, corr, uncorr, crc_fail, rec.good, rec.corr,
                         rec.uncorr, rec.crc_fail));
        end
        if (rec.good && (flit.hdr !== rec.out_flit[HDR_W-1:0] ||
                         flit.payload !== rec.out_flit[HDR_W+:PAYLOAD_W]))
          fail($sformatf("record %0d (%s): corrected flit differs", rec.id, rec.kind));
        held_flit = flit;
        held_good = flit_good;
        holding   = 1'b1;
        checked++;
        if (!verdicts.exists(rec.kind)) verdicts[rec.kind] = 0;
        verdicts[rec.kind]++;
      end else if (corr != '0 || uncorr || crc_fail) begin
        fail("event without flit_valid_o");
      end
    end
  end

  // ===========================================================================
  // End of test and watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail("watchdog expired");
    if (rst_n && cycle > 10 && stream.size() == 0 && phy_valid == '0 && !lr_busy && !dec_busy) begin
      if (expected.size() != 0) fail($sformatf("%0d flits without a verdict", expected.size()));
      if (checked != records.size()) fail($sformatf("%0d verdicts for %0d flits", checked, records.size()));
      if (frame_errs_seen != aborts_sent)
        fail($sformatf("%0d frame errors for %0d partial flits", frame_errs_seen, aborts_sent));
      if (aborts_seen != aborts_expected)
        fail($sformatf("%0d aborts, expected %0d", aborts_seen, aborts_expected));
      foreach (verdicts[kind]) $display("%-10s %0d flits", kind, verdicts[kind]);
      $display("%0d partial flits, %0d aborts", aborts_sent, aborts_seen);
      $display("MEASURE rx_decoder beat 3 at PHY to verdict %0d cycles", LATENCY);
      $display("PASS %s", test_name);
      $finish;
    end
  end

endmodule
