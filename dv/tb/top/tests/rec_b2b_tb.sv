// Recovery job during back-to-back reads

module rec_b2b_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_b2b");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_NORMAL = 4;
  localparam int PAIRS = 3;
  localparam int SEED_PAIRS = 7401;
  localparam int JOB_DELAY = 4000;

  int job_dispatches = 0;
  int aborts = 0;
  bit results_seen[2] = '{1'b0, 1'b0};

  // Count job dispatches and aborts at the back end
  always @(negedge h.clk iff active) begin
    if (|h.dut.u_read.u_back.dispatch_valid && h.dut.u_read.u_back.dispatch_recovery)
      job_dispatches++;
    if (|h.dut.u_read.u_back.abort) aborts++;
  end

  // Second gate of a pair file, as rt.play places it with its default tail
  task automatic second_gate(input string name, output int first, output int last);
    int fd;
    string line;
    int stop;
    first = -1;
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.samples", name));
    while ($fgets(
        line, fd
    ) != 0 && line[0] == "#") begin
      void'($sscanf(line, "# next gate %d stop %d", first, stop));
    end
    $fclose(fd);
    if (first < 0) h.fail($sformatf("%s has no second gate", name));
    last = stop + 23;
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [TAG_W-1:0] expected_tags[$];
    int line_status;
    int results;
    int normals;
    int model_status[$];
    int model_corrected[$];
    int pair_status[$];
    int pair_iterations[$];
    int pair_corrected[$];
    int slot;
    int next_first;
    int next_last;

    wait (active);
    rec.test_name = "rec_b2b";
    h.watchdog_limit = 6000000;
    h.reset(8);
    rt.program_set(SET_NORMAL, 1.5, rec.SCRAMBLER);
    rec.setup_starved();

    // Hold two failed copies of the starved sector, one in each slot
    for (int s = 0; s < 2; s++)
    rec.play_starved(rec.TAG + 16'(s), $sformatf("line%0d", s), line_status, s);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.read_expect(rec.SLOT1 + rec.RSTATUS, {rec.TAG + 16'd1, 13'd0, 3'(rec.STATE_HELD)});
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    rec.write_limits(1, 32'(rec.JOB_ITER_LIMIT));

    // Command both re-decodes during the first of three back-to-back pairs
    expected_tags = {};
    for (int p = 0; p < PAIRS; p++) begin
      string name;
      name = $sformatf("pair%0d", p);
      rt.render(name, $sformatf(
                "--bits-file %s/starved.bits --ratio 1.5 --next-ratio 1.5 --gap 80 --seed %0d --tail 200",
                rt.outdir,
                SEED_PAIRS + p
                ));
      expected_tags.push_back(16'hB200 + 16'(2 * p));
      expected_tags.push_back(16'hB201 + 16'(2 * p));
      fork
        rt.play(name, SET_NORMAL, 16'hB200 + 16'(2 * p), 0, 24, 16'hB201 + 16'(2 * p), 1'b1);
        if (p == 0) begin
          wait (h.rd_gate);
          h.wait_cycles(JOB_DELAY);
          rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
          rec.command(rec.SLOT1, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
          h.note("rec_b2b: both re-decodes commanded during the first read gate");
        end
      join

      // First-pass statuses of the pair in the model
      second_gate(name, next_first, next_last);
      rec.model_gates(name, SET_NORMAL, '{rt.played_first, next_first},
                      '{rt.played_last, next_last}, '{16'hB200 + 16'(2 * p), 16'hB201 + 16'(2 * p)},
                      pair_status, pair_iterations, pair_corrected);
      foreach (pair_status[k]) begin
        model_status.push_back(pair_status[k]);
        model_corrected.push_back(pair_corrected[k]);
      end
    end

    // Normal records in gate order, each result once and equal to the model
    results = 0;
    normals = 0;
    while (normals < 2 * PAIRS || results < 2) begin
      rec.next_record($sformatf("record%0d", normals + results), 400000, beats, status);
      if (status[20]) begin
        if (status[15:0] === rec.TAG && !results_seen[0]) results_seen[0] = 1'b1;
        else if (status[15:0] === rec.TAG + 16'd1 && !results_seen[1]) results_seen[1] = 1'b1;
        else h.fail($sformatf("unexpected or repeated result 0x%016x", status));
        if (status[19:16] !== 4'd0) h.fail($sformatf("result status beat 0x%016x", status));

        // Both copies hold the same samples, each played with its own reset lead
        slot = int'(status[15:0] - rec.TAG);
        rec.job_lines = {};
        rec.model_job($sformatf("job%0d", slot), slot, rec.CMD_REDECODE_LIMITS);
        rec.compare_job($sformatf("result 0x%04x", status[15:0]), beats, status);
        results++;
      end else begin
        if (normals >= 2 * PAIRS) h.fail("an unexpected normal record");
        if (int'(status[19:16]) != model_status[normals])
          h.fail($sformatf(
                 "normal record %0d has status %0d, the model %0d",
                 normals,
                 status[19:16],
                 model_status[normals]
                 ));
        if (status[15:0] !== expected_tags[normals] || status[19:16] !== 4'd0)
          h.fail($sformatf(
                 "normal record %0d status beat 0x%016x, expected tag 0x%04x and OK",
                 normals,
                 status,
                 expected_tags[normals]
                 ));
        if (int'(status[47:32]) != model_corrected[normals])
          h.fail($sformatf(
                 "normal record %0d has %0d corrected bits, the model %0d",
                 normals,
                 status[47:32],
                 model_corrected[normals]
                 ));
        normals++;
      end
      if (beats.size() != DATA_BEATS) h.fail("an OK record without its data beats");
      foreach (beats[k])
      if (beats[k] !== rec.data[k]) h.fail($sformatf("data beat %0d differs", k));
    end

    h.read_expect(rec.FORCED, '0);
    if (job_dispatches < 3)
      h.fail($sformatf("%0d job dispatches, so no job was aborted", job_dispatches));
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.read_expect(rec.SLOT1 + rec.RSTATUS, {rec.TAG + 16'd1, 13'd0, 3'(rec.STATE_HELD)});
    rt.expect_quiet(20000);
    h.note($sformatf(
           "rec_b2b: %0d normal records, %0d results, %0d job dispatches, %0d aborts",
           normals,
           results,
           job_dispatches,
           aborts
           ));
    h.note("rec_b2b: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_b2b_tb test_rec_b2b ();
