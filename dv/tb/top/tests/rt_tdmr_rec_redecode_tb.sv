// Re-decode of a two-reader sector that failed at the line

module rt_tdmr_rec_redecode_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_rec_redecode");
    if (active) rt.active = 1'b1;
  end

  localparam logic [31:0] CMD_REDECODE_FIR_TARGET = 32'h0000_0301;
  localparam int RESULTS = 3;

  // Reader 0's taps and the target of the fit to reader 0 alone
  localparam int TAPS = 16;
  logic [11:0] alone_taps[TAPS];
  logic [15:0] alone_target;

  // Take rows 4 to 7 of the reader 0 fit from +eq_alone
  task automatic read_alone_fit();
    string path;
    string line;
    int fd;
    int row;
    logic [127:0] value;
    logic [127:0] rows[4];
    bit seen[4];
    logic [3*128-1:0] fir;
    if (!$value$plusargs("eq_alone=%s", path)) h.fail("missing +eq_alone=<zone rows file>");
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    seen = '{default: 1'b0};
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h", row, value) != 2) h.fail($sformatf("unparsed row: %s", line));
      if (row >= ZROW_FIR && row <= ZROW_TARGET) begin
        rows[row-ZROW_FIR] = value;
        seen[row-ZROW_FIR] = 1'b1;
      end
    end
    $fclose(fd);
    foreach (seen[i]) if (!seen[i]) h.fail($sformatf("%s holds no row %0d", path, ZROW_FIR + i));
    fir = {rows[2], rows[1], rows[0]};
    for (int j = 0; j < TAPS; j++) alone_taps[j] = fir[12*j+:12];
    for (int j = TAPS; j < 2 * TAPS; j++) begin
      if (fir[12*j+:12] !== '0) h.fail("the reader 0 fit has a reader 1 tap that is not zero");
    end
    alone_target = rows[3][15:0];
  endtask

  // Drive timing recovery of the starved set from both readers with the tracking gains, the
  // acquisition gains and the acquisition length of +rec_gains
  task automatic program_both_readers();
    string text;
    int gain[9];
    logic [127:0] row;
    if (!$value$plusargs("rec_gains=%s", text))
      h.fail(
          "missing +rec_gains=KP,KP_FRAC,KI,KI_FRAC,KP_ACQ,KP_ACQ_FRAC,KI_ACQ,KI_ACQ_FRAC,ACQ_LEN");
    if ($sscanf(
            text,
            "%d,%d,%d,%d,%d,%d,%d,%d,%d",
            gain[0],
            gain[1],
            gain[2],
            gain[3],
            gain[4],
            gain[5],
            gain[6],
            gain[7],
            gain[8]
        ) != 9)
      h.fail($sformatf("unparsed +rec_gains=%s", text));
    row = rt.zone_image[rec.SET_STARVED][ZROW_ITR];
    row[52:48] = 5'(gain[0]);
    row[90:89] = 2'(gain[1]);
    row[57:53] = 5'(gain[2]);
    row[92:91] = 2'(gain[3]);
    row[93] = 1'b1;
    row[98:94] = 5'(gain[4]);
    row[105:104] = 2'(gain[5]);
    row[103:99] = 5'(gain[6]);
    row[107:106] = 2'(gain[7]);
    row[115:108] = 8'(gain[8]);
    rt.zone_write(rec.SET_STARVED, ZROW_ITR, row);
    h.note($sformatf("rt_tdmr_rec_redecode: timing on both readers, gains %s", text));
  endtask

  // Take a result, compare it with the model's latest job and require the payload
  task automatic expect_result(input string name);
    logic [DATA_W-1:0] beats  [$];
    logic [DATA_W-1:0] status;
    rec.next_record(name, 400000, beats, status);
    rec.compare_job(name, beats, status);
    if (status[15:0] !== rec.TAG || status[19:16] !== 4'd0)
      h.fail($sformatf("%s status beat 0x%016x, expected tag 0x%04x and OK", name, status, rec.TAG
             ));
    if (beats.size() != DATA_BEATS) h.fail($sformatf("%s has %0d data beats", name, beats.size()));
    foreach (beats[k]) begin
      if (beats[k] !== rec.data[k])
        h.fail($sformatf("%s data beat %0d differs from the payload", name, k));
    end
    h.wait_cycles(4);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
  endtask

  // Re-decode with one reader's taps from the reader 0 fit and the other reader's taps zero
  task automatic one_reader(input string name, input int reader);
    for (int r = 0; r < 2; r++) begin
      for (int j = 0; j < TAPS; j++)
      rec.write_tap(0, TAPS * r + j, (r == reader) ? alone_taps[j] : 12'd0);
    end
    rec.write_target(0, 32'(alone_target));
    h.note($sformatf("rt_tdmr_rec_redecode: re-decode from reader %0d's samples alone", reader));
    rec.command(rec.SLOT0, CMD_REDECODE_FIR_TARGET, rec.ERR_NONE);
    rec.model_job(name, 0, CMD_REDECODE_FIR_TARGET);

    // A failing model job would not show that the engine reads this reader's samples
    if (rec.job_status != 0)
      h.fail($sformatf("rt_tdmr_rec_redecode: the model fails %s (status %0d)", name, rec.job_status
             ));
    expect_result(name);
  endtask

  initial begin
    int line_status;
    wait (active);
    rec.test_name = "rt_tdmr_rec_redecode";
    td.start();
    h.watchdog_limit = 3000000;
    h.reset(8);
    rec.readers = 2;
    if (!$value$plusargs("rec_seed=%d", rec.tdmr_seed)) h.fail("missing +rec_seed=<channel seed>");
    read_alone_fit();
    rec.setup_starved();
    program_both_readers();

    // Fail the sector at the line and hold it in slot 0
    rec.play_starved(rec.TAG, "line", line_status);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.read_expect(rec.SLOT0 + rec.RFIRST, 32'(line_status));

    // Re-decode with the usual limit and the area of the line pass
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    h.note("rt_tdmr_rec_redecode: re-decode from both readers' samples");
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    rec.model_job("both", 0, rec.CMD_REDECODE_LIMITS);
    expect_result("both");

    // Each reader's kept samples alone
    one_reader("reader1", 1);
    one_reader("reader0", 0);

    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_NONE);
    h.wait_cycles(2);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, '0);
    h.read_expect(rec.FORCED, '0);
    rt.expect_quiet(20000);
    if (rec.compared != RESULTS)
      h.fail($sformatf("%0d of %0d results compared with the model", rec.compared, RESULTS));
    h.note("rt_tdmr_rec_redecode: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_rec_redecode_tb test_rt_tdmr_rec_redecode ();
