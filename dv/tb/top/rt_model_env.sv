// Model-checked read runs

module rt_model_env;
  import mk_pkg::*;

  `include "model_result.svh"

  localparam logic [APB_ADDR_W-1:0] OVERRUN = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;
  localparam int STATUS_OK = 0;
  localparam int STATUS_ITER = 1;
  localparam int STATUS_DEADLINE = 2;
  localparam int STATUS_CRC = 3;
  localparam int STATUS_FORCED = 4;
  localparam int SECTORS_MAX = 64;

  // One sector of the run and what the model expects of it
  typedef struct {
    int first;
    int last;
    int set;
    logic [TAG_W-1:0] tag;
    int status;
    int iterations;
    int globals;
    int corrected;
    int energy;
    bit energy_known;
  } sector_t;

  string model_dir = "";
  sector_t sectors[$];

  // Cycle of the last reset rise and of the last read gate rise, for the model's read path timing
  longint reset_cycle = 0;
  longint read_rise_cycle = 0;
  logic reset_seen = 1'b0;
  logic read_seen = 1'b0;

  // ADAPT_CTRL as software last wrote it
  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  logic [31:0] adapt_ctrl = '0;

  always @(negedge h.clk) begin
    if (h.rst_n !== 1'b1) adapt_ctrl = '0;
    else if (h.psel && h.penable && h.pready && h.pwrite && !h.pslverr && h.paddr == ADAPT_CTRL)
      adapt_ctrl = h.pwdata;
    if (h.rst_n === 1'b1 && reset_seen !== 1'b1) reset_cycle = h.cycle;
    if (h.rd_gate === 1'b1 && read_seen !== 1'b1) read_rise_cycle = h.cycle;
    reset_seen = h.rst_n;
    read_seen  = h.rd_gate;
  end
  logic [DATA_W-1:0] payload[$];
  int rows_written = 0;

  // Counts of the last check
  int delivered_ok = 0;
  int model_ok = 0;
  int status_mismatches = 0;
  int field_mismatches = 0;
  int rtl_globals = 0;
  int model_globals = 0;
  int forced_count = 0;

  // Program every row of a rows file (SET ROW HEX)
  task automatic program_rows(input string path);
    int fd;
    string line;
    int set;
    int row;
    logic [127:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open zone rows %s", path));
    rows_written = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h", set, row, value) != 3) h.fail($sformatf("unparsed row: %s", line));
      rt.zone_write(set, row, value);
      rows_written++;
    end
    $fclose(fd);
    h.note($sformatf("model: %0d zone rows programmed from %s", rows_written, path));
  endtask

  // Take the run folder from +model, reset, program the run's rows, load its code and read it
  task automatic start_run(input longint watchdog, output string dir);
    if (!$value$plusargs("model=%s", dir)) h.fail("missing +model=<run folder>");
    h.watchdog_limit = watchdog;
    h.reset(8);
    program_rows({dir, "/rows.txt"});
    rt.load("code_23x152");
    load_run(dir);
  endtask

  // Read the gates, the payloads and the model's expectations of a run folder
  task automatic load_run(input string dir);
    int fd;
    string line;
    sector_t sector;
    model_gate_t gates[$];
    model_dir = dir;
    sectors = {};

    fd = $fopen({dir, "/run.gates"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/run.gates", dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      sector = '{default: 0};
      if ($sscanf(line, "%d %d %d %h", sector.first, sector.last, sector.set, sector.tag) != 4)
        h.fail($sformatf("unparsed gate: %s", line));
      sectors.push_back(sector);
    end
    $fclose(fd);

    read_hex_words({dir, "/run.payload"}, payload);
    if (payload.size() != DATA_BEATS * sectors.size())
      h.fail($sformatf("%0d payload words for %0d sectors", payload.size(), sectors.size()));

    // Model results, one line per gate in order
    read_model_gates({dir, "/expect.txt"}, gates);
    if (gates.size() != sectors.size())
      h.fail($sformatf("model gives %0d gates, the run has %0d", gates.size(), sectors.size()));
    foreach (gates[i]) begin
      if (gates[i].tag != sectors[i].tag)
        h.fail($sformatf("model gate %0d has tag 0x%04x, the run 0x%04x", i, gates[i].tag,
                         sectors[i].tag));
      sectors[i].status = gates[i].status;
      sectors[i].iterations = gates[i].iterations;
      sectors[i].globals = gates[i].globals;
      sectors[i].corrected = gates[i].corrected;
      sectors[i].energy = gates[i].energy;
      sectors[i].energy_known = gates[i].energy_known != 0;
    end
    h.note($sformatf("model: run %s with %0d sectors loaded", dir, sectors.size()));
  endtask

  // Queue the run's words and drive a read gate over every sector. Word 0 reaches the pins
  // +run_lead cycles after reset rises, the lead that the model was run with.
  task automatic play_run();
    int run_lead;
    logic [63:0] lines[$];
    logic [7:0] sample;
    logic [0:0][LANES-1:0][ADC_W-1:0] adc;
    logic [0:0][LANES-1:0][ADC_W-1:0] words[$];
    int edges;

    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before the run");
    read_hex_words({model_dir, "/run.samples"}, lines);
    foreach (lines[i]) begin
      for (int l = 0; l < LANES; l++) begin
        sample = lines[i][8*l+:8];
        if (sample[1:0] != 2'b00) h.fail($sformatf("sample 0x%02x is not an ADC code", sample));
        adc[0][l] = sample[7:2];
      end
      words.push_back(adc);
    end
    if (!$value$plusargs("run_lead=%d", run_lead)) h.fail("missing +run_lead=<cycles>");
    if (h.cycle >= reset_cycle + run_lead)
      h.fail($sformatf("model: the run should start %0d cycles after reset, it is %0d already",
                       run_lead, h.cycle - reset_cycle));
    while (h.cycle < reset_cycle + run_lead - 1) @(negedge h.clk);
    h.note($sformatf("model: %0d ADC words queued, word 0 at the pins %0d cycles after reset",
                     words.size(), run_lead));

    foreach (words[i]) h.adc_words.push_back(words[i]);
    edges = 0;
    foreach (sectors[i]) begin
      rt.gate_words_of(sectors[i].first, sectors[i].last, sectors[i].set, sectors[i].tag,
                       words[sectors[i].first], edges);
    end
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Take one record per gate and compare it with the model
  task automatic check_records(input string name, input int limit);
    int taken;
    int waited;
    int end_index;
    int beats;
    logic [DATA_W-1:0] status;
    int seen_status;
    taken = rt.rs_taken;
    delivered_ok = 0;
    model_ok = 0;
    status_mismatches = 0;
    field_mismatches = 0;
    rtl_globals = 0;
    model_globals = 0;

    foreach (sectors[i]) begin
      // Skip a gate that the model refuses, because it gets no record
      if (sectors[i].status < 0) begin
        h.note($sformatf("%s: gate %0d tag 0x%04x refused by the model, no record expected", name, i,
                         sectors[i].tag));
        continue;
      end
      waited = 0;
      end_index = -1;
      while (end_index < 0) begin
        for (int k = taken; k < h.rs_log.size(); k++) begin
          if (h.rs_log[k].user || h.rs_log[k].last) begin
            end_index = k;
            break;
          end
        end
        if (end_index >= 0) break;
        @(negedge h.clk);
        waited++;
        if (waited > limit) h.fail($sformatf("%s: record %0d did not arrive in %0d cycles", name, i, limit));
      end
      beats = end_index - taken;
      status = h.rs_log[end_index].data;
      seen_status = int'(status[19:16]);
      if (!(h.rs_log[end_index].user && h.rs_log[end_index].last))
        h.fail($sformatf("%s: record %0d status beat without TUSER and TLAST", name, i));
      if (status[15:0] !== sectors[i].tag)
        h.fail($sformatf("%s: record %0d has tag 0x%04x, expected 0x%04x (order)", name, i,
                         status[15:0], sectors[i].tag));
      if (sectors[i].status == STATUS_OK) model_ok++;
      model_globals += sectors[i].globals;
      rtl_globals += int'(status[23:21]);

      // Status code, then data and the status fields of a decoded sector
      if (seen_status != sectors[i].status) begin
        status_mismatches++;
        h.note($sformatf("%s: MISMATCH record %0d tag 0x%04x status %0d, model %0d", name, i,
                         sectors[i].tag, seen_status, sectors[i].status));
      end
      if (seen_status == STATUS_OK) begin
        if (beats != DATA_BEATS) h.fail($sformatf("%s: record %0d has %0d data beats", name, i, beats));
        for (int k = 0; k < DATA_BEATS; k++) begin
          if (h.rs_log[taken+k].data !== payload[DATA_BEATS*i+k])
            h.fail($sformatf("%s: record %0d data beat %0d is 0x%016x, expected 0x%016x", name, i, k,
                             h.rs_log[taken+k].data, payload[DATA_BEATS*i+k]));
        end
        delivered_ok += sectors[i].status == STATUS_OK;
      end
      if (seen_status == sectors[i].status &&
          (seen_status == STATUS_OK || seen_status == STATUS_ITER || seen_status == STATUS_CRC)) begin
        if (int'(status[31:24]) != sectors[i].iterations || int'(status[23:21]) != sectors[i].globals ||
            int'(status[47:32]) != sectors[i].corrected) begin
          field_mismatches++;
          h.note($sformatf(
                 "%s: MISMATCH record %0d fields iterations %0d globals %0d corrected %0d, model %0d %0d %0d",
                 name, i, status[31:24], status[23:21], status[47:32], sectors[i].iterations,
                 sectors[i].globals, sectors[i].corrected));
        end
        if (sectors[i].energy_known && int'(status[63:48]) != sectors[i].energy) begin
          field_mismatches++;
          h.note($sformatf("%s: MISMATCH record %0d energy %0d, model %0d", name, i, status[63:48],
                           sectors[i].energy));
        end
      end
      h.note($sformatf("%s: record %0d tag 0x%04x status %0d (model %0d), %0d beats, iterations %0d, globals %0d, corrected %0d",
                       name, i, status[15:0], seen_status, sectors[i].status, beats, status[31:24],
                       status[23:21], status[47:32]));
      taken = end_index + 1;
    end
    rt.rs_taken = taken;
  endtask

  // Compare a round trip's status beat with the read chain model on the same samples
  task automatic check_rt_status(input string name, input logic [TAG_W-1:0] tag, input int status,
                                 input logic [DATA_W-1:0] word);
    string result_path;
    model_gate_t gates[$];
    model_gate_t expected;
    longint lead;

    if (rt.played_tag != tag || rt.played_pair) begin
      h.note($sformatf("model: status of %s not checked, its gate was not played alone", name));
      return;
    end

    // A single gate cannot carry the adapted state of earlier gates into the model
    if (adapt_ctrl[1:0] != 2'b00) begin
      h.note($sformatf("model: status of %s not checked, ADAPT_CTRL is 0x%0x", name, adapt_ctrl));
      return;
    end

    // Word 0 of the file reached the pins played_first cycles before the gate rose
    lead = read_rise_cycle - longint'(rt.played_first) - reset_cycle;
    if (lead < 0) h.fail($sformatf("model: %s started %0d cycles before reset rose", name, -lead));
    result_path = {rt.outdir, "/", name, ".model"};
    rt.run_read_chain(rt.played_name, rt.played_first, rt.played_last, rt.played_set, tag,
                      $sformatf("--reset-lead %0d", lead), result_path);
    read_model_gates(result_path, gates);
    if (gates.size() != 1)
      h.fail($sformatf("model gives %0d gate lines for %s in %s", gates.size(), name, result_path));
    expected = gates[0];

    if (int'(word[19:16]) != expected.status || int'(word[31:24]) != expected.iterations ||
        int'(word[23:21]) != expected.globals || int'(word[47:32]) != expected.corrected ||
        (expected.energy_known && int'(word[63:48]) != expected.energy)) begin
      h.fail($sformatf(
             "model: %s status beat status %0d iterations %0d globals %0d corrected %0d energy %0d, model %0d %0d %0d %0d %0d (energy known %0d)",
             name, word[19:16], word[31:24], word[23:21], word[47:32], word[63:48], expected.status,
             expected.iterations, expected.globals, expected.corrected, expected.energy,
             expected.energy_known));
    end
    h.note($sformatf("model: %s status beat equals the model (iterations %0d, corrected %0d, energy %0d%s)",
                     name, expected.iterations, expected.corrected, expected.energy,
                     expected.energy_known ? "" : ", not compared"));
  endtask

  // Adapted rows that the model writes back, by the gate that wrote them
  localparam logic [APB_ADDR_W-1:0] WORKING = 16'h4000;

  typedef struct {
    int gate;
    int set;
    int row;
    logic [127:0] value;
  } writeback_t;

  writeback_t writebacks[$];
  logic [127:0] working[16][32];
  localparam int ADAPTIVE_ROWS[14] = '{4, 5, 6, 7, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21};

  // Take the write-back lines of expect.txt, and start the working copy from the programmed rows
  task automatic load_writebacks();
    int fd;
    string line;
    writeback_t entry;
    writebacks = {};
    fd = $fopen({model_dir, "/expect.txt"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/expect.txt", model_dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 3 || line.substr(0, 2) != "wb ") continue;
      if ($sscanf(line, "wb %d %d %d %h", entry.gate, entry.set, entry.row, entry.value) != 4)
        h.fail($sformatf("unparsed write-back line: %s", line));
      writebacks.push_back(entry);
    end
    $fclose(fd);
    foreach (working[set, row]) working[set][row] = rt.zone_image[set][row];
    h.note($sformatf("model: %0d write-back rows expected", writebacks.size()));
  endtask

  // Apply the write-backs of one gate to the expected working copy
  function automatic int apply_writebacks(input int gate);
    int count = 0;
    foreach (writebacks[i]) begin
      if (writebacks[i].gate == gate) begin
        working[writebacks[i].set][writebacks[i].row] = writebacks[i].value;
        count++;
      end
    end
    return count;
  endfunction

  // Read one row of the working copy
  task automatic read_working(input int set, input int row, output logic [127:0] value);
    logic [31:0] word;
    for (int w = 0; w < 4; w++) begin
      h.read_ok(WORKING + APB_ADDR_W'(16'h200 * set + 16'h10 * row + 4 * w), word);
      value[32*w+:32] = word;
    end
  endtask

  // Compare every adaptive row of a set's working copy with the expected one
  task automatic check_working(input string name, input int set, inout int mismatches);
    logic [127:0] value;
    foreach (ADAPTIVE_ROWS[i]) begin
      read_working(set, ADAPTIVE_ROWS[i], value);
      if (value !== working[set][ADAPTIVE_ROWS[i]]) begin
        mismatches++;
        h.note($sformatf("%s: MISMATCH set %0d working row %0d is 0x%032x, model 0x%032x", name,
                         set, ADAPTIVE_ROWS[i], value, working[set][ADAPTIVE_ROWS[i]]));
      end
    end
  endtask

  // Read the force-end counter
  task automatic read_forced();
    logic [31:0] value;
    h.read_ok(FORCED, value);
    forced_count = int'(value[15:0]);
  endtask

endmodule

