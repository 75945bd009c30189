// =============================================================================
// tb_fec_model.sv : Testbench FEC model against the vector file
// =============================================================================

module tb_fec_model;

  import pyl_pkg::*;
  import pyl_tb_fec_pkg::*;

  localparam int unsigned MIN_RECORDS = 1000;

  string        test_name;
  string        path;
  string        line;
  string        kind;
  int           file;
  int           fields;
  int           records;
  int           errors;
  int           id;
  int           nerr[3];
  flit_bits_t   tx_flit;
  flit_bits_t   rx_flit;
  flit_bits_t   out_flit;
  flit_bits_t   encoded;
  logic         good;
  logic [3:0]   corr;
  logic         uncorr;
  logic         crc_fail;
  fec_verdict_t verdict;
  int           kinds[string];

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $finish;
    forever #1ns;
  endtask

  function automatic string mismatch(int record, string what);
    return $sformatf("record %0d (%s) %s", record, kind, what);
  endfunction

  initial begin
    test_name = "fec_model_vectors";
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/fec_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));

    records = 0;
    errors  = 0;
    while ($fgets(line, file) > 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%d %s %d %d %d %h %h %b %h %b %b %h", id, kind, nerr[0], nerr[1],
                       nerr[2], tx_flit, rx_flit, good, corr, uncorr, crc_fail, out_flit);
      if (fields != 12) fail($sformatf("record %0d: %0d fields parsed", records, fields));

      // Encoder
      encoded = tx_flit;
      encoded[FLIT_W-1:8*CRC_OFFSET] = '0;
      encoded = fec_encode(encoded);
      if (encoded !== tx_flit) begin
        errors++;
        if (errors <= 5) $display("record %0d: check bytes %h, expected %h", id,
                                  encoded[FLIT_W-1:8*CRC_OFFSET], tx_flit[FLIT_W-1:8*CRC_OFFSET]);
      end

      // Decoder
      verdict = fec_decode(rx_flit);
      if (verdict.good !== good || verdict.corr !== corr[2:0] || verdict.uncorr !== uncorr ||
          verdict.crc_fail !== crc_fail || verdict.flit !== out_flit) begin
        errors++;
        if (errors <= 5)
          $display("record %0d (%s): verdict good %b corr %h uncorr %b crc_fail %b flit %s",
                   id, kind, verdict.good, verdict.corr, verdict.uncorr, verdict.crc_fail,
                   (verdict.flit === out_flit) ? "ok" : "differs");
      end
      if (!kinds.exists(kind)) kinds[kind] = 0;
      kinds[kind]++;
      records++;
    end
    $fclose(file);

    if (errors != 0) fail($sformatf("%0d of %0d records disagree", errors, records));
    if (records < MIN_RECORDS) fail($sformatf("only %0d records in %s", records, path));
    foreach (kinds[name]) $display("%-10s %0d records", name, kinds[name]);
    $display("PASS %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    #100ms;
    fail("watchdog expired");
  end

endmodule
