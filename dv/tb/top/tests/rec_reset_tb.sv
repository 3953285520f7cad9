// Reset in the middle of a recovery job

module rec_reset_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_reset");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] CREDIT = 16'h003C;

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    int line_status;

    wait (active);
    rec.test_name = "rec_reset";
    h.watchdog_limit = 3000000;
    h.reset(8);
    rec.setup_starved();

    // Fail a sector at the line and hold it
    rec.play_starved(rec.TAG, "line", line_status);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});

    // Start a re-decode and reset while the engine runs it
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    rec.write_target(0, 32'h0000_1234);
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    h.wait_cycles(2000);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_JOB)});
    if (h.rs_log.size() != rt.rs_taken) h.fail("the job ended before the reset");
    h.note("rec_reset: reset in mid-job");
    h.reset(8);
    rec.clear_settings();

    // Access the region in the first cycle after reset, then check every slot field is cleared
    h.read_expect(rec.SLOT0 + rec.RSTATUS, '0);
    h.read_expect(rec.SLOT0 + rec.RFIRST, '0);
    h.read_expect(rec.SLOT0 + rec.RERROR, '0);
    h.read_expect(rec.SLOT0 + rec.RLIMITS, '0);
    h.read_expect(rec.SLOT0 + rec.RTARGET, '0);
    h.read_expect(rec.SLOT1 + rec.RSTATUS, '0);
    h.read_expect(CREDIT, '0);
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_EMPTY);

    // The aborted job leaves nothing on the stream
    rt.expect_quiet(20000);

    // Recovery holds the next failed sector again after the reset
    h.note("rec_reset: second failure after reset");
    rt.load("code_23x152");
    rec.play_starved(rec.TAG + 1'b1, "line_again", line_status);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG + 1'b1, 13'd0, 3'(rec.STATE_HELD)});
    h.read_expect(rec.SLOT0 + rec.RFIRST, 32'(line_status));
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    rec.model_job("result", 0, rec.CMD_REDECODE_LIMITS);
    rec.next_record("result", 400000, beats, status);
    rec.compare_job("result", beats, status);
    if (status[15:0] !== rec.TAG + 1'b1 || status[19:16] !== 4'd0)
      h.fail($sformatf("result status beat 0x%016x", status));
    if (beats.size() != DATA_BEATS) h.fail("the result lacks its data beats");
    foreach (beats[k])
    if (beats[k] !== rec.data[k]) h.fail($sformatf("result data beat %0d differs", k));
    h.read_expect(rec.FORCED, '0);
    rt.expect_quiet(20000);
    h.note("rec_reset: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_reset_tb test_rec_reset ();
