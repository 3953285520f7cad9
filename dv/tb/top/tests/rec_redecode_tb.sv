// Re-decode of a sector that failed at the line

module rec_redecode_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_redecode");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_STARVED = 3;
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
  localparam logic [APB_ADDR_W-1:0] RERASE = 16'h14;
  localparam logic [APB_ADDR_W-1:0] RWINDOW = 16'h18;
  localparam logic [APB_ADDR_W-1:0] RTARGET = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] RTAP = 16'h40;
  localparam logic [APB_ADDR_W-1:0] CODE_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;

  // Commands and outcomes
  localparam logic [31:0] CMD_REDECODE_LIMITS = 32'h0000_0801;
  localparam logic [31:0] CMD_REDECODE_FIR = 32'h0000_0101;
  localparam logic [31:0] CMD_REDECODE_ALL = 32'h0000_0B01;
  localparam logic [31:0] CMD_RELEASE = 32'h0000_0002;
  localparam int TAPS = 16;
  localparam int ERR_NONE = 0;
  localparam int ERR_EMPTY = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_OP = 4;
  localparam int STATE_HELD = 1;
  localparam int STATE_JOB = 3;

  // Line decode starved to one LDPC iteration, re-decode with the usual limit
  localparam int LINE_ITER_LIMIT = 1;
  localparam int JOB_ITER_LIMIT = 20;

  logic [DATA_W-1:0] data[$];

  // Settings registers of slot 0 as written, and the jobs given to the model so far
  logic [31:0] set_limits = '0;
  logic [31:0] set_target = '0;
  logic [11:0] set_taps[2*16];
  string job_lines[$];
  int model_fields = 0;

  // Model result of the latest job
  int job_status;
  int job_iterations;
  int job_globals;
  int job_has_data;
  logic [DATA_W-1:0] job_data[$];

  // Re-decode the played gate in the read chain model with every job so far
  task automatic model_job(input string name, input logic [31:0] cmd);
    string bin;
    string taps;
    string rows_path;
    string jobs_path;
    string result_path;
    string command;
    string line;
    int fd;
    int code;
    int index;
    int gate;
    int corrected;
    int cycles;
    logic [DATA_W-1:0] word;

    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");
    taps = "";
    for (int k = 2 * 16 - 1; k >= 0; k--) taps = {taps, $sformatf("%03x", set_taps[k])};
    job_lines.push_back($sformatf(
                        "job 0 %x %0d %0d 0 0 0 %0d %0d %s", cmd[11:8], set_limits[7:0], set_limits[10:8],
                        set_target[7:0], set_target[15:8], taps));

    rows_path = {rt.outdir, "/rec_jobs.rows"};
    jobs_path = {rt.outdir, "/rec_jobs.txt"};
    result_path = {rt.outdir, "/", name, ".model"};
    fd = $fopen(rows_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", rows_path));
    for (int row = 0; row < 32; row++) begin
      if (rt.zone_written[rt.played_set][row])
        $fdisplay(fd, "%0d %0d %032h", rt.played_set, row, rt.zone_image[rt.played_set][row]);
    end
    $fclose(fd);
    fd = $fopen(jobs_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", jobs_path));
    foreach (job_lines[i]) $fdisplay(fd, "%s", job_lines[i]);
    $fclose(fd);

    command = $sformatf(
        "%s/read_chain --code %s/dv/tests/cases/codes %s --rows %s --samples %s/starved.samples --gate %0d %0d %0d 0x%04x --rec-jobs %s %s/rec_job > %s",
        bin, rt.root, rt.code_name, rows_path, rt.outdir, rt.played_first, rt.played_last,
        rt.played_set, TAG, jobs_path, rt.outdir, result_path);
    code = $system(command);
    if (code != 0) h.fail($sformatf("read chain model failed for %s, exit %0d", name, code));

    // Take the last job's line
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
    if (code != 8 || index != job_lines.size() - 1)
      h.fail($sformatf("no model line for job %0d in %s", job_lines.size() - 1, result_path));

    job_data = {};
    if (job_has_data) begin
      fd = $fopen($sformatf("%s/rec_job%0d.data", rt.outdir, index), "r");
      if (fd == 0) h.fail($sformatf("cannot open the model data of job %0d", index));
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed model data: %s", line));
        job_data.push_back(word);
      end
      $fclose(fd);
      if (job_data.size() != DATA_BEATS)
        h.fail($sformatf("model data of job %0d has %0d words", index, job_data.size()));
    end
    h.note($sformatf(
           "rec_redecode: model %s status %0d iterations %0d globals %0d corrected %0d cycles %0d",
           name,
           job_status,
           job_iterations,
           job_globals,
           corrected,
           cycles
           ));
  endtask

  // Compare a result record with the model's job
  task automatic compare_job(input string name, input logic [DATA_W-1:0] beats[$],
                             input logic [DATA_W-1:0] status);
    if (int'(status[19:16]) != job_status || int'(status[31:24]) != job_iterations ||
        int'(status[23:21]) != job_globals) begin
      h.fail($sformatf(
             "%s status %0d iterations %0d globals %0d, model %0d %0d %0d",
             name,
             status[19:16],
             status[31:24],
             status[23:21],
             job_status,
             job_iterations,
             job_globals
             ));
    end
    if (beats.size() != (job_has_data ? DATA_BEATS : 0))
      h.fail($sformatf("%s has %0d data beats, the model %0d", name, beats.size(), job_data.size()));
    foreach (beats[k]) begin
      if (beats[k] !== job_data[k])
        h.fail($sformatf("%s data beat %0d is 0x%016x, model 0x%016x", name, k, beats[k], job_data[k]));
    end
    model_fields++;
    h.note($sformatf("rec_redecode: %s equals the model", name));
  endtask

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
           "rec_redecode: record %s, tag 0x%04x, status %0d, recovery %0b, %0d data beats, %0d iterations",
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

  // Check a result record against the payload and RFIRST
  task automatic expect_result(input string name, input int first);
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [31:0] value;
    next_record(name, 400000, beats, status);
    compare_job(name, beats, status);
    if (status[15:0] !== TAG) h.fail($sformatf("%s has tag 0x%04x", name, status[15:0]));
    if (status[20] !== 1'b1) h.fail($sformatf("%s lacks the recovery flag", name));
    if (status[19:16] !== 4'd0) h.fail($sformatf("%s has status %0d", name, status[19:16]));
    if (status[63:48] !== 16'd0) h.fail($sformatf("%s has energy %0d", name, status[63:48]));
    if (beats.size() != DATA_BEATS) h.fail($sformatf("%s has %0d data beats", name, beats.size()));
    foreach (beats[k]) begin
      if (beats[k] !== data[k]) begin
        h.fail($sformatf("%s data beat %0d is 0x%016x, expected 0x%016x", name, k, beats[k], data[k]
               ));
      end
    end

    // Wait for the slot to leave RESULT, then compare the latest job's fields
    h.wait_cycles(4);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_ok(SLOT0 + RFIRST, value);
    if (value[3:0] != 4'(first) || value[7:4] != 4'd0 || value[15:8] != status[31:24]
        || value[18:16] != status[23:21] || value[19] != 1'b1) begin
      h.fail($sformatf("RFIRST 0x%08x after %s, status beat 0x%016x", value, name, status));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [127:0] row;
    logic [31:0] value;
    logic [3*128-1:0] fir;
    logic [3:0] last;
    int line_status;

    wait (active);
    foreach (set_taps[k]) set_taps[k] = '0;
    h.watchdog_limit = 3000000;
    h.reset(8);
    rt.program_set(SET_STARVED, 1.5, SCRAMBLER);

    // Starve the line decode of its set
    row = '0;
    row[7:0] = 8'(LINE_ITER_LIMIT);
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'(rt.SECTOR_TIME);
    row[59:44] = 16'(rt.COMMIT_TIME);
    row[75:60] = 16'(rt.GLOBAL_COST);
    rt.zone_write(SET_STARVED, 25, row);
    rt.load("code_23x152");

    // Check the empty region and its unmapped words
    h.note("rec_redecode: empty slots");
    h.read_expect(SLOT0 + RERROR, '0);
    h.read_expect(SLOT0 + RSTATUS, '0);
    h.read_expect(SLOT0 + RFIRST, '0);
    h.read_expect(SLOT1 + RSTATUS, '0);
    h.read_err(SLOT0 + RCMD);
    h.read_err(SLOT0 + 16'h20);
    h.read_err(16'h1200);
    h.write_err(SLOT0 + RSTATUS, '0);
    h.write_err(SLOT0 + RLIMITS, 32'h14, 4'h3);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_EMPTY);
    command(SLOT0, CMD_RELEASE, ERR_EMPTY);

    // Check the settings registers
    h.write_ok(SLOT0 + RERASE, 32'hFFFF_FFFF);
    h.read_expect(SLOT0 + RERASE, 32'h3);
    h.write_ok(SLOT0 + RWINDOW, 32'h1234_5678);
    h.read_expect(SLOT0 + RWINDOW, 32'h1234_5678);
    h.write_ok(SLOT0 + RTARGET, 32'hFFFF_A5C3);
    h.read_expect(SLOT0 + RTARGET, 32'h0000_A5C3);
    h.write_ok(SLOT0 + RTAP + 16'h7C, 32'hFFFF_FABC);
    h.read_expect(SLOT0 + RTAP + 16'h7C, 32'h0000_0ABC);
    h.write_ok(SLOT0 + RERASE, '0);
    h.write_ok(SLOT0 + RWINDOW, '0);
    h.write_ok(SLOT0 + RTARGET, '0);
    h.write_ok(SLOT0 + RTAP + 16'h7C, '0);

    // Write and read the sector on the starved set
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("starved", SET_STARVED, TAG, data);
    rt.render(
        "starved", $sformatf(
        "--bits-file %s/starved.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL));
    rt.play("starved", SET_STARVED, TAG, 0);
    next_record("line", 200000, beats, status);
    line_status = int'(status[19:16]);
    if (status[15:0] !== TAG || status[20] !== 1'b0)
      h.fail($sformatf("line record status beat 0x%016x", status));
    if (line_status == 0) h.fail("the starved line decode passed, so the test shows nothing");
    if (beats.size() != DATA_BEATS) h.fail("the failed line record lacks its data beats");

    // The buffer is held in slot 0 with the line status
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_expect(SLOT0 + RFIRST, 32'(line_status));
    h.read_expect(SLOT1 + RSTATUS, '0);

    // A code load is refused while recovery holds a buffer, so CODE cannot occur here
    h.write_ok(ERRORS, 32'hFF);
    h.write_ok(CODE_CTRL, 32'h1);
    h.read_expect(ERRORS, 32'h8, 32'h8);
    h.read_expect(16'h0018, 32'h1, 32'h7);

    // Refuse bad operations in HELD
    command(SLOT0, 32'h0000_0800, ERR_OP);
    command(SLOT0, 32'h0000_0803, ERR_OP);
    command(SLOT1, CMD_REDECODE_LIMITS, ERR_EMPTY);

    // Re-decode with the usual iteration limit
    h.note("rec_redecode: first re-decode");
    h.write_ok(SLOT0 + RLIMITS, 32'(JOB_ITER_LIMIT));
    set_limits = 32'(JOB_ITER_LIMIT);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    model_job("result_1", CMD_REDECODE_LIMITS);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_BUSY);
    command(SLOT0, CMD_RELEASE, ERR_BUSY);
    command(SLOT0, 32'h0, ERR_BUSY);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_JOB)});
    expect_result("result_1", line_status);

    // Re-command the same slot
    h.note("rec_redecode: second re-decode");
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    model_job("result_2", CMD_REDECODE_LIMITS);
    expect_result("result_2", line_status);

    // Re-decode with every FIR tap at zero, which leaves the engine nothing to decode from
    h.note("rec_redecode: re-decode with zero taps");
    command(SLOT0, CMD_REDECODE_FIR, ERR_NONE);
    model_job("zero_taps", CMD_REDECODE_FIR);
    next_record("zero_taps", 400000, beats, status);
    compare_job("zero_taps", beats, status);
    if (status[15:0] !== TAG || status[20] !== 1'b1 || status[19:16] === 4'd0)
      h.fail($sformatf("zero-tap result status beat 0x%016x, expected a failure", status));
    if (beats.size() != ((status[19:16] == 4'd3) ? DATA_BEATS : 0))
      h.fail($sformatf("zero-tap result has %0d data beats", beats.size()));

    // A job that ended OK but fails its CRC shows OK in LAST and CRC on the stream
    last = (status[19:16] == 4'd3) ? 4'd0 : status[19:16];
    h.wait_cycles(4);
    h.read_expect(SLOT0 + RFIRST, {
                  12'd0, 1'b1, 3'(status[23:21]), status[31:24], last, 4'(line_status)});

    // Write the set's own taps and target and re-decode with all of them
    fir = {
      rt.zone_image[SET_STARVED][ZROW_FIR+2],
      rt.zone_image[SET_STARVED][ZROW_FIR+1],
      rt.zone_image[SET_STARVED][ZROW_FIR]
    };
    for (int j = 0; j < 2 * TAPS; j++) begin
      h.write_ok(SLOT0 + RTAP + 16'(4 * j), 32'(fir[12*j+:12]));
      set_taps[j] = fir[12*j+:12];
    end
    h.write_ok(SLOT0 + RTARGET, 32'(rt.zone_image[SET_STARVED][ZROW_TARGET][15:0]));
    set_target = 32'(rt.zone_image[SET_STARVED][ZROW_TARGET][15:0]);
    h.note("rec_redecode: re-decode with the set's taps and target");
    command(SLOT0, CMD_REDECODE_ALL, ERR_NONE);
    model_job("result_3", CMD_REDECODE_ALL);
    expect_result("result_3", line_status);

    // Release and check the slot is empty again
    command(SLOT0, CMD_RELEASE, ERR_NONE);
    h.wait_cycles(2);
    h.read_expect(SLOT0 + RSTATUS, '0);
    h.read_expect(SLOT0 + RFIRST, '0);
    command(SLOT0, CMD_RELEASE, ERR_EMPTY);

    h.read_expect(FORCED, '0);
    rt.expect_quiet(20000);
    if (model_fields != 4) h.fail($sformatf("%0d of 4 results compared with the model", model_fields));
    h.note("rec_redecode: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_redecode_tb test_rec_redecode ();
