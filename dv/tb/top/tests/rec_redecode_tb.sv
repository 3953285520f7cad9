// Re-decode of a sector that failed at the line

module rec_redecode_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_redecode");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] CODE_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam int RESULTS = 4;

  // Check a result record against the model, the payload and RFIRST
  task automatic expect_result(input string name, input int first);
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [31:0] value;
    rec.next_record(name, 400000, beats, status);
    rec.compare_job(name, beats, status);
    if (status[15:0] !== rec.TAG) h.fail($sformatf("%s has tag 0x%04x", name, status[15:0]));
    if (status[19:16] !== 4'd0) h.fail($sformatf("%s has status %0d", name, status[19:16]));
    if (status[63:48] !== 16'd0) h.fail($sformatf("%s has energy %0d", name, status[63:48]));
    if (beats.size() != DATA_BEATS) h.fail($sformatf("%s has %0d data beats", name, beats.size()));
    foreach (beats[k]) begin
      if (beats[k] !== rec.data[k]) begin
        h.fail($sformatf(
               "%s data beat %0d is 0x%016x, expected 0x%016x", name, k, beats[k], rec.data[k]));
      end
    end

    // Wait for the slot to leave RESULT, then compare the latest job's fields
    h.wait_cycles(4);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.read_ok(rec.SLOT0 + rec.RFIRST, value);
    if (value[3:0] != 4'(first) || value[7:4] != 4'd0 || value[15:8] != status[31:24]
        || value[18:16] != status[23:21] || value[19] != 1'b1) begin
      h.fail($sformatf("RFIRST 0x%08x after %s, status beat 0x%016x", value, name, status));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [31:0] value;
    logic [3*128-1:0] fir;
    logic [3:0] last;
    int line_status;

    wait (active);
    rec.test_name = "rec_redecode";
    h.watchdog_limit = 3000000;
    h.reset(8);
    rec.setup_starved();

    // Check the empty region and its unmapped words
    h.note("rec_redecode: empty slots");
    h.read_expect(rec.SLOT0 + rec.RERROR, '0);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, '0);
    h.read_expect(rec.SLOT0 + rec.RFIRST, '0);
    h.read_expect(rec.SLOT1 + rec.RSTATUS, '0);
    h.read_err(rec.SLOT0 + rec.RCMD);
    h.read_err(rec.SLOT0 + 16'h20);
    h.read_err(16'h1200);
    h.write_err(rec.SLOT0 + rec.RSTATUS, '0);
    h.write_err(rec.SLOT0 + rec.RLIMITS, 32'h14, 4'h3);
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_EMPTY);
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_EMPTY);

    // Check the settings registers
    h.write_ok(rec.SLOT0 + rec.RERASE, 32'hFFFF_FFFF);
    h.read_expect(rec.SLOT0 + rec.RERASE, 32'h3);
    h.write_ok(rec.SLOT0 + rec.RWINDOW, 32'h1234_5678);
    h.read_expect(rec.SLOT0 + rec.RWINDOW, 32'h1234_5678);
    h.write_ok(rec.SLOT0 + rec.RTARGET, 32'hFFFF_A5C3);
    h.read_expect(rec.SLOT0 + rec.RTARGET, 32'h0000_A5C3);
    h.write_ok(rec.SLOT0 + rec.RTAP + 16'h7C, 32'hFFFF_FABC);
    h.read_expect(rec.SLOT0 + rec.RTAP + 16'h7C, 32'h0000_0ABC);
    h.write_ok(rec.SLOT0 + rec.RERASE, '0);
    h.write_ok(rec.SLOT0 + rec.RWINDOW, '0);
    rec.write_target(0, '0);
    rec.write_tap(0, 31, '0);

    // Read the sector on the starved set, which recovery then holds with the line status
    rec.play_starved(rec.TAG, "line", line_status);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.read_expect(rec.SLOT0 + rec.RFIRST, 32'(line_status));
    h.read_expect(rec.SLOT1 + rec.RSTATUS, '0);

    // A code load is refused while recovery holds a buffer, so CODE cannot occur here
    h.write_ok(ERRORS, 32'hFF);
    h.write_ok(CODE_CTRL, 32'h1);
    h.read_expect(ERRORS, 32'h8, 32'h8);
    h.read_expect(16'h0018, 32'h1, 32'h7);

    // Refuse bad operations in HELD
    rec.command(rec.SLOT0, 32'h0000_0800, rec.ERR_OP);
    rec.command(rec.SLOT0, 32'h0000_0803, rec.ERR_OP);
    rec.command(rec.SLOT1, rec.CMD_REDECODE_LIMITS, rec.ERR_EMPTY);

    // Re-decode with the usual iteration limit
    h.note("rec_redecode: first re-decode");
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    rec.model_job("result_1", 0, rec.CMD_REDECODE_LIMITS);
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_BUSY);
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_BUSY);
    rec.command(rec.SLOT0, 32'h0, rec.ERR_BUSY);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_JOB)});
    expect_result("result_1", line_status);

    // Re-command the same slot
    h.note("rec_redecode: second re-decode");
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    rec.model_job("result_2", 0, rec.CMD_REDECODE_LIMITS);
    expect_result("result_2", line_status);

    // Re-decode with every FIR tap at zero, which leaves the engine nothing to decode from
    h.note("rec_redecode: re-decode with zero taps");
    rec.command(rec.SLOT0, rec.CMD_REDECODE_FIR, rec.ERR_NONE);
    rec.model_job("zero_taps", 0, rec.CMD_REDECODE_FIR);
    rec.next_record("zero_taps", 400000, beats, status);
    rec.compare_job("zero_taps", beats, status);
    if (status[15:0] !== rec.TAG || status[19:16] === 4'd0)
      h.fail($sformatf("zero-tap result status beat 0x%016x, expected a failure", status));
    if (beats.size() != ((status[19:16] == 4'd3) ? DATA_BEATS : 0))
      h.fail($sformatf("zero-tap result has %0d data beats", beats.size()));

    // A job that ended OK but fails its CRC shows OK in LAST and CRC on the stream
    last = (status[19:16] == 4'd3) ? 4'd0 : status[19:16];
    h.wait_cycles(4);
    h.read_expect(rec.SLOT0 + rec.RFIRST, {
                  12'd0, 1'b1, 3'(status[23:21]), status[31:24], last, 4'(line_status)});

    // Write the set's own taps and target and re-decode with all of them
    fir = {
      rt.zone_image[rec.SET_STARVED][ZROW_FIR+2],
      rt.zone_image[rec.SET_STARVED][ZROW_FIR+1],
      rt.zone_image[rec.SET_STARVED][ZROW_FIR]
    };
    for (int j = 0; j < 2 * rec.TAPS; j++) rec.write_tap(0, j, fir[12*j+:12]);
    rec.write_target(0, 32'(rt.zone_image[rec.SET_STARVED][ZROW_TARGET][15:0]));
    h.note("rec_redecode: re-decode with the set's taps and target");
    rec.command(rec.SLOT0, rec.CMD_REDECODE_ALL, rec.ERR_NONE);
    rec.model_job("result_3", 0, rec.CMD_REDECODE_ALL);
    expect_result("result_3", line_status);

    // Release and check the slot is empty again
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_NONE);
    h.wait_cycles(2);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, '0);
    h.read_expect(rec.SLOT0 + rec.RFIRST, '0);
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_EMPTY);

    h.read_expect(rec.FORCED, '0);
    rt.expect_quiet(20000);
    if (rec.compared != RESULTS)
      h.fail($sformatf("%0d of %0d results compared with the model", rec.compared, RESULTS));
    h.note("rec_redecode: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_redecode_tb test_rec_redecode ();
