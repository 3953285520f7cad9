// Recovery job during back-to-back reads

module rec_b2b_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_b2b");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_STARVED = 3;
  localparam int SET_NORMAL = 4;
  localparam int PAIRS = 3;
  localparam int SEED_PAIRS = 7401;
  localparam int JOB_DELAY = 4000;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00EC_0DE0_0001;
  localparam int SEED_CHANNEL = 7301;
  localparam logic [TAG_W-1:0] TAG = 16'hEC01;

  // Recovery region of slot 0 and slot 1
  localparam logic [APB_ADDR_W-1:0] SLOT0 = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] SLOT1 = 16'h1100;
  localparam logic [APB_ADDR_W-1:0] RSTATUS = 16'h00;
  localparam logic [APB_ADDR_W-1:0] RFIRST = 16'h04;
  localparam logic [APB_ADDR_W-1:0] RCMD = 16'h08;
  localparam logic [APB_ADDR_W-1:0] RERROR = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] RLIMITS = 16'h10;
  localparam logic [APB_ADDR_W-1:0] RTARGET = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;

  // Commands and outcomes
  localparam logic [31:0] CMD_REDECODE_LIMITS = 32'h0000_0801;
  localparam logic [31:0] CMD_RELEASE = 32'h0000_0002;
  localparam int ERR_NONE = 0;
  localparam int ERR_EMPTY = 1;
  localparam int STATE_HELD = 1;
  localparam int STATE_JOB = 3;

  // Line decode starved to one LDPC iteration, re-decode with the usual limit
  localparam int LINE_ITER_LIMIT = 1;
  localparam int JOB_ITER_LIMIT = 20;

  logic [DATA_W-1:0] data[$];
  int job_dispatches = 0;
  int aborts = 0;
  bit results_seen[2] = '{1'b0, 1'b0};

  // Model result of the re-decode, the same for both held copies of the starved sector
  int job_status;
  int job_iterations;
  int job_globals;
  int job_has_data;
  logic [DATA_W-1:0] job_data[$];
  int starved_first;
  int starved_last;

  // Re-decode the starved gate in the read chain model with RLIMITS and SET_LIMITS only
  task automatic model_job();
    string bin;
    string rows_path;
    string jobs_path;
    string result_path;
    string line;
    int fd;
    int code;
    int index;
    int gate;
    int corrected;
    int cycles;
    logic [DATA_W-1:0] word;

    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");
    rows_path = {rt.outdir, "/rec_jobs.rows"};
    jobs_path = {rt.outdir, "/rec_jobs.txt"};
    result_path = {rt.outdir, "/rec_jobs.model"};
    fd = $fopen(rows_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", rows_path));
    for (int row = 0; row < 32; row++) begin
      if (rt.zone_written[SET_STARVED][row])
        $fdisplay(fd, "%0d %0d %032h", SET_STARVED, row, rt.zone_image[SET_STARVED][row]);
    end
    $fclose(fd);
    fd = $fopen(jobs_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", jobs_path));
    $fdisplay(fd, "job 0 %x %0d 0 0 0 0 0 0 %096x", CMD_REDECODE_LIMITS[11:8], JOB_ITER_LIMIT, 384'h0);
    $fclose(fd);
    code = $system($sformatf(
                   "%s/read_chain --code %s/dv/tests/cases/codes %s --rows %s --samples %s/starved.samples --gate %0d %0d %0d 0x%04x --rec-jobs %s %s/rec_job > %s",
                   bin, rt.root, rt.code_name, rows_path, rt.outdir, starved_first, starved_last,
                   SET_STARVED, TAG, jobs_path, rt.outdir, result_path));
    if (code != 0) h.fail($sformatf("read chain model failed, exit %0d", code));

    fd = $fopen(result_path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", result_path));
    code = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 8 || line.substr(0, 7) != "rec job ") continue;
      code = $sscanf(
          line,
          "rec job %d gate %d status %d iterations %d globals %d corrected %d cycles %d data %d",
          index,
          gate,
          job_status,
          job_iterations,
          job_globals,
          corrected,
          cycles,
          job_has_data
      );
    end
    $fclose(fd);
    if (code != 8) h.fail($sformatf("no model job line in %s", result_path));
    job_data = {};
    if (job_has_data) begin
      fd = $fopen({rt.outdir, "/rec_job0.data"}, "r");
      if (fd == 0) h.fail("cannot open the model data of the job");
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed model data: %s", line));
        job_data.push_back(word);
      end
      $fclose(fd);
    end
    if (job_data.size() != (job_has_data ? DATA_BEATS : 0))
      h.fail($sformatf("model data has %0d words", job_data.size()));
    h.note($sformatf("rec_b2b: model job status %0d iterations %0d globals %0d cycles %0d", job_status,
                     job_iterations, job_globals, cycles));
  endtask

  // Count job dispatches and aborts, so that a restarted job shows
  always @(negedge h.clk iff active) begin
    if (|h.dut.u_read.u_back.dispatch_valid && h.dut.u_read.u_back.dispatch_recovery) job_dispatches++;
    if (|h.dut.u_read.u_back.abort) aborts++;
  end

  // Take the next record off the read stream
  task automatic next_record(input string name, input int limit, output logic [DATA_W-1:0] beats[$],
                             output logic [DATA_W-1:0] status);
    int waited;
    int end_index;
    waited = 0;
    end_index = -1;
    while (end_index < 0) begin
      for (int i = rt.rs_taken; i < h.rs_log.size(); i++) begin
        if (h.rs_log[i].user || h.rs_log[i].last) begin
          end_index = i;
          break;
        end
      end
      if (end_index >= 0) break;
      @(negedge h.clk);
      waited++;
      if (waited > limit) h.fail($sformatf("record %s did not arrive in %0d cycles", name, limit));
    end
    beats = {};
    for (int i = rt.rs_taken; i < end_index; i++) beats.push_back(h.rs_log[i].data);
    if (!(h.rs_log[end_index].user && h.rs_log[end_index].last))
      h.fail($sformatf("record %s status beat lacks TUSER or TLAST", name));
    status = h.rs_log[end_index].data;
    rt.rs_taken = end_index + 1;
    h.note($sformatf(
           "rec_b2b: record %s, tag 0x%04x, status %0d, recovery %0b, %0d data beats, %0d iterations",
           name,
           status[15:0],
           status[19:16],
           status[20],
           beats.size(),
           status[31:24]
           ));
  endtask

  // Command a slot and check the outcome in RERROR
  task automatic command(input logic [APB_ADDR_W-1:0] slot, input logic [31:0] value,
                         input int code);
    h.write_ok(slot + RCMD, value);
    h.read_expect(slot + RERROR, 32'(code));
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [127:0] row;
    logic [TAG_W-1:0] expected_tags[$];
    int line_status;
    int results;
    int normals;

    wait (active);
    h.watchdog_limit = 6000000;
    h.reset(8);
    rt.program_set(SET_STARVED, 1.5, SCRAMBLER);
    rt.program_set(SET_NORMAL, 1.5, SCRAMBLER);

    // Starve the line decode of one set only
    row = '0;
    row[7:0] = 8'(LINE_ITER_LIMIT);
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'(rt.SECTOR_TIME);
    row[59:44] = 16'(rt.COMMIT_TIME);
    row[75:60] = 16'(rt.GLOBAL_COST);
    rt.zone_write(SET_STARVED, 25, row);
    rt.load("code_23x152");

    // Fail a sector twice at the line and hold it in both slots
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("starved", SET_STARVED, TAG, data);
    rt.render(
        "starved", $sformatf(
        "--bits-file %s/starved.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL));
    for (int s = 0; s < 2; s++) begin
      rt.play("starved", SET_STARVED, TAG + 16'(s), 0);
      starved_first = rt.played_first;
      starved_last  = rt.played_last;
      next_record($sformatf("line%0d", s), 200000, beats, status);
      line_status = int'(status[19:16]);
      if (line_status == 0) h.fail("the starved line decode passed, so the test shows nothing");
    end
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_expect(SLOT1 + RSTATUS, {TAG + 16'd1, 13'd0, 3'(STATE_HELD)});
    h.write_ok(SLOT0 + RLIMITS, 32'(JOB_ITER_LIMIT));
    h.write_ok(SLOT1 + RLIMITS, 32'(JOB_ITER_LIMIT));
    model_job();

    // Command both re-decodes 4,000 cycles into the first of the back-to-back pairs, so that both
    // engines run jobs when its first sector becomes ready about 8,300 cycles after its gate rises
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
          command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
          command(SLOT1, CMD_REDECODE_LIMITS, ERR_NONE);
          h.note("rec_b2b: both re-decodes commanded during the first read gate");
        end
      join
    end

    // Every normal record in gate order, each result exactly once between records
    results = 0;
    normals = 0;
    while (normals < 2 * PAIRS || results < 2) begin
      next_record($sformatf("record%0d", normals + results), 400000, beats, status);
      if (status[20]) begin
        if (status[15:0] === TAG && !results_seen[0]) results_seen[0] = 1'b1;
        else if (status[15:0] === TAG + 16'd1 && !results_seen[1]) results_seen[1] = 1'b1;
        else h.fail($sformatf("unexpected or repeated result 0x%016x", status));
        if (status[19:16] !== 4'd0) h.fail($sformatf("result status beat 0x%016x", status));
        if (int'(status[19:16]) != job_status || int'(status[31:24]) != job_iterations ||
            int'(status[23:21]) != job_globals)
          h.fail($sformatf(
                 "result 0x%04x status %0d iterations %0d globals %0d, model %0d %0d %0d",
                 status[15:0],
                 status[19:16],
                 status[31:24],
                 status[23:21],
                 job_status,
                 job_iterations,
                 job_globals
                 ));
        foreach (beats[k])
          if (k < job_data.size() && beats[k] !== job_data[k])
            h.fail($sformatf("result data beat %0d differs from the model", k));
        results++;
      end else begin
        if (normals >= 2 * PAIRS) h.fail("an unexpected normal record");
        if (status[15:0] !== expected_tags[normals] || status[19:16] !== 4'd0)
          h.fail($sformatf(
                 "normal record %0d status beat 0x%016x, expected tag 0x%04x and OK",
                 normals,
                 status,
                 expected_tags[normals]
                 ));
        normals++;
      end
      if (beats.size() != DATA_BEATS) h.fail("an OK record without its data beats");
      foreach (beats[k]) if (beats[k] !== data[k]) h.fail($sformatf("data beat %0d differs", k));
    end

    // No force-end, a job gave its engine up and ran again, and both slots are held again
    h.read_expect(FORCED, '0);
    if (job_dispatches < 3)
      h.fail($sformatf("%0d job dispatches, so no job was aborted", job_dispatches));
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_expect(SLOT1 + RSTATUS, {TAG + 16'd1, 13'd0, 3'(STATE_HELD)});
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
