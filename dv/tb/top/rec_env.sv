// Recovery test environment

module rec_env;
  import mk_pkg::*;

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
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;

  // Commands and outcomes
  localparam logic [31:0] CMD_REDECODE_LIMITS = 32'h0000_0801;
  localparam logic [31:0] CMD_REDECODE_FIR = 32'h0000_0101;
  localparam logic [31:0] CMD_REDECODE_ALL = 32'h0000_0B01;
  localparam logic [31:0] CMD_RELEASE = 32'h0000_0002;
  localparam int ERR_NONE = 0;
  localparam int ERR_EMPTY = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_OP = 4;
  localparam int STATE_HELD = 1;
  localparam int STATE_JOB = 3;
  localparam int TAPS = 16;

  // The starved sector: its set limits the line decode to one LDPC iteration
  localparam int SET_STARVED = 3;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00EC_0DE0_0001;
  localparam int SEED_CHANNEL = 7301;
  localparam logic [TAG_W-1:0] TAG = 16'hEC01;
  localparam int LINE_ITER_LIMIT = 1;
  localparam int JOB_ITER_LIMIT = 20;

  string test_name = "rec";
  logic [DATA_W-1:0] data[$];
  int starved_first = 0;
  int starved_last = 0;

  // Readers of the starved sector, set to 2 by the two-reader tests before setup_starved
  int readers = 1;
  localparam real TDMR_READER_DELAY = 1.25;

  // Channel seed of the two-reader rendering, which a two-reader test may change
  int tdmr_seed = SEED_CHANNEL;

  // Cycles from the reset rise to word 0 of the starved file at the pins, for the model, as
  // played for the copy held in each slot
  longint slot_lead[2] = '{0, 0};

  // Settings registers as written, per slot
  logic [31:0] set_limits[2];
  logic [31:0] set_target[2];
  logic [11:0] set_taps[2][2*TAPS];

  // Jobs given to the model since the buffer was handed over, and the latest result
  string job_lines[$];
  int job_status = 0;
  int job_iterations = 0;
  int job_globals = 0;
  int job_corrected = 0;
  int job_has_data = 0;
  logic [DATA_W-1:0] job_data[$];
  int compared = 0;

  // Clear the register shadows, as a reset does
  task automatic clear_settings();
    for (int s = 0; s < 2; s++) begin
      set_limits[s] = '0;
      set_target[s] = '0;
      foreach (set_taps[s][k]) set_taps[s][k] = '0;
    end
    job_lines = {};
  endtask

  // Write a slot's settings and keep a copy for the model
  task automatic write_limits(input int slot, input logic [31:0] value);
    h.write_ok((slot == 0 ? SLOT0 : SLOT1) + RLIMITS, value);
    set_limits[slot] = value;
  endtask

  task automatic write_target(input int slot, input logic [31:0] value);
    h.write_ok((slot == 0 ? SLOT0 : SLOT1) + RTARGET, value);
    set_target[slot] = value;
  endtask

  task automatic write_tap(input int slot, input int index, input logic [11:0] value);
    h.write_ok((slot == 0 ? SLOT0 : SLOT1) + RTAP + 16'(4 * index), 32'(value));
    set_taps[slot][index] = value;
  endtask

  // Program the starved set, load the code and render the starved sector
  task automatic setup_starved();
    logic [127:0] row;
    clear_settings();
    rt.program_set(SET_STARVED, 1.5, SCRAMBLER);
    row = '0;
    row[7:0] = 8'(LINE_ITER_LIMIT);
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'(rt.SECTOR_TIME);
    row[59:44] = 16'(rt.COMMIT_TIME);
    row[75:60] = 16'(rt.GLOBAL_COST);
    rt.zone_write(SET_STARVED, 25, row);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("starved", SET_STARVED, TAG, data);
    if (readers == 2) begin
      td.render(
          "starved", $sformatf(
          "--ratio 1.5 --reader-delay %0.5f --seed %0d --tail 200", TDMR_READER_DELAY, tdmr_seed));
      td.program_delay(SET_STARVED, "starved");
    end else begin
      rt.render(
          "starved", $sformatf(
          "--bits-file %s/starved.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL
          ));
    end
  endtask

  // Model options of the starved file: readers and the reset lead of the slot's copy
  function automatic string model_options(input int slot);
    return $sformatf(" --readers %0d --reset-lead %0d", readers, slot_lead[slot]);
  endfunction

  // Cycles from the reset rise to word 0 of the file played last, whose last gate rose last
  function automatic longint played_lead(input int last_first);
    longint lead;
    lead = h.last_rise_cycle - longint'(last_first) - model.reset_cycle;
    if (lead < 0) h.fail($sformatf("rec: the file began %0d cycles before reset rose", -lead));
    return lead;
  endfunction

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
           "%s: record %s, tag 0x%04x, status %0d, recovery %0b, %0d data beats, %0d iterations",
           test_name,
           name,
           status[15:0],
           status[19:16],
           status[20],
           beats.size(),
           status[31:24]
           ));
  endtask

  // Play the starved sector, which must fail at the line, and return its status
  task automatic play_starved(input logic [TAG_W-1:0] tag, input string name,
                              output int line_status, input int slot = 0);
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    int model_status[$];
    int model_iterations[$];
    int model_corrected[$];
    if (readers == 2) begin
      td.play("starved", SET_STARVED, tag);
      starved_first = td.played_first[0];
      starved_last  = td.played_last[0];
    end else begin
      rt.play("starved", SET_STARVED, tag, 0);
      starved_first = rt.played_first;
      starved_last  = rt.played_last;
    end
    slot_lead[slot] = played_lead(starved_first);
    next_record(name, 200000, beats, status);
    line_status = int'(status[19:16]);
    if (status[15:0] !== tag || status[20] !== 1'b0)
      h.fail($sformatf("line record status beat 0x%016x", status));
    if (line_status == 0) h.fail("the starved line decode passed, so the test shows nothing");
    if (beats.size() != DATA_BEATS) h.fail("the failed line record lacks its data beats");

    // The line record's status, iterations and corrected bits against the model's first pass
    model_gates("starved", SET_STARVED, '{starved_first}, '{starved_last}, '{tag}, model_status,
                model_iterations, model_corrected);
    if (line_status != model_status[0] || int'(status[31:24]) != model_iterations[0] ||
        int'(status[47:32]) != model_corrected[0])
      h.fail($sformatf(
             "%s status %0d iterations %0d corrected %0d, model %0d %0d %0d",
             name,
             line_status,
             status[31:24],
             status[47:32],
             model_status[0],
             model_iterations[0],
             model_corrected[0]
             ));
    h.note($sformatf(
           "%s: line record %s equals the model's first pass (corrected %0d)",
           test_name,
           name,
           status[47:32]
           ));
  endtask

  // Command a slot and check the outcome in RERROR
  task automatic command(input logic [APB_ADDR_W-1:0] slot, input logic [31:0] value,
                         input int code);
    h.write_ok(slot + RCMD, value);
    h.read_expect(slot + RERROR, 32'(code));
  endtask

  // Re-decode the starved gate in the read chain model with every job since the handover
  task automatic model_job(input string name, input int slot, input logic [31:0] cmd);
    string taps;
    string jobs_path;
    string result_path;
    string line;
    int fd;
    int code;
    int index;
    int gate;
    int cycles;
    logic [DATA_W-1:0] word;

    taps = "";
    for (int k = 2 * TAPS - 1; k >= 0; k--) taps = {taps, $sformatf("%03x", set_taps[slot][k])};
    job_lines.push_back($sformatf(
                        "job 0 %x %0d %0d 0 0 0 %0d %0d %s",
                        cmd[11:8],
                        set_limits[slot][7:0],
                        set_limits[slot][10:8],
                        set_target[slot][7:0],
                        set_target[slot][15:8],
                        taps
                        ));

    // Job list, then the model on the starved gate
    jobs_path = {rt.outdir, "/rec_jobs.txt"};
    result_path = {rt.outdir, "/", name, ".model"};
    fd = $fopen(jobs_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", jobs_path));
    foreach (job_lines[i]) $fdisplay(fd, "%s", job_lines[i]);
    $fclose(fd);
    rt.run_read_chain("starved", starved_first, starved_last, SET_STARVED, TAG, {
                      "--rec-jobs ", jobs_path, " ", rt.outdir, "/rec_job", model_options(slot)},
                      result_path);

    // Take the last job's line and its data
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
          job_corrected,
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
           "%s: model %s status %0d iterations %0d globals %0d corrected %0d cycles %0d",
           test_name,
           name,
           job_status,
           job_iterations,
           job_globals,
           job_corrected,
           cycles
           ));
  endtask

  // Compare a result record's status, counts and data with the model's latest job
  task automatic compare_job(input string name, input logic [DATA_W-1:0] beats[$],
                             input logic [DATA_W-1:0] status);
    if (status[20] !== 1'b1) h.fail($sformatf("%s lacks the recovery flag", name));
    if (int'(status[19:16]) != job_status || int'(status[31:24]) != job_iterations ||
        int'(status[23:21]) != job_globals ||
        int'(status[47:32]) != job_corrected) begin
      h.fail($sformatf(
             "%s status %0d iterations %0d globals %0d corrected %0d, model %0d %0d %0d %0d",
             name,
             status[19:16],
             status[31:24],
             status[23:21],
             status[47:32],
             job_status,
             job_iterations,
             job_globals,
             job_corrected
             ));
    end
    if (beats.size() != job_data.size())
      h.fail($sformatf("%s has %0d data beats, the model %0d", name, beats.size(), job_data.size()
             ));
    foreach (beats[k]) begin
      if (beats[k] !== job_data[k])
        h.fail($sformatf(
               "%s data beat %0d is 0x%016x, model 0x%016x", name, k, beats[k], job_data[k]));
    end
    compared++;
    h.note($sformatf("%s: %s equals the model (corrected %0d)", test_name, name, status[47:32]));
  endtask

  // First-pass status, iterations and corrected bits of the gates of the sample file played
  // last in the read chain model
  task automatic model_gates(input string name, input int set, input int first[$],
                             input int last[$], input logic [TAG_W-1:0] tag[$],
                             output int status[$], output int iterations[$],
                             output int corrected[$]);
    string options;
    string result_path;
    string line;
    int fd;
    int gate;
    int fields[4];
    logic [15:0] model_tag;

    options = "";
    for (int g = 1; g < first.size(); g++)
      options = {options, $sformatf(" --gate %0d %0d %0d 0x%04x", first[g], last[g], set, tag[g])};
    options = {
      options, $sformatf(" --readers %0d --reset-lead %0d", readers, played_lead(first[$]))
    };
    result_path = {rt.outdir, "/", name, ".model"};
    rt.run_read_chain(name, first[0], last[0], set, tag[0], options, result_path);
    status = {};
    iterations = {};
    corrected = {};
    fd = $fopen(result_path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", result_path));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 5 || line.substr(0, 4) != "gate ") continue;
      if ($sscanf(
              line,
              "gate %d tag 0x%h status %d iterations %d globals %d corrected %d",
              gate,
              model_tag,
              fields[0],
              fields[1],
              fields[2],
              fields[3]
          ) != 6 || gate != status.size() || model_tag != tag[gate])
        h.fail($sformatf("unparsed model line: %s", line));
      status.push_back(fields[0]);
      iterations.push_back(fields[1]);
      corrected.push_back(fields[3]);
    end
    $fclose(fd);
    if (status.size() != first.size())
      h.fail($sformatf("the model gives %0d of %0d gates of %s", status.size(), first.size(), name
             ));
  endtask

endmodule
