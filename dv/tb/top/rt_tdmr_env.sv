// Two-reader round-trip environment

module rt_tdmr_env #(
    parameter int READERS = 1
);
  import mk_pkg::*;

  typedef logic [READERS-1:0][LANES-1:0][ADC_W-1:0] adc_word_t;

  localparam logic [APB_ADDR_W-1:0] ZONE_BASE = 16'h2000;

  `include "rt_record.svh"

  // Gates of the last file played, for the model check
  string played_name = "";
  int played_count = 0;
  int played_first[2];
  int played_last[2];
  int played_set[2];
  logic [TAG_W-1:0] played_tag[2];
  longint played_lead = 0;
  longint played_servo_rise = 0;
  int model_checks = 0;

  // Channel options of both readers, from +tdmr_channel with commas for spaces
  string channel = "";

  // Require the two-reader build and take the channel options
  task automatic start();
    string text;
    if (READERS != 2) h.fail($sformatf("this test needs READERS = 2, the build has %0d", READERS));
    if (!$value$plusargs("tdmr_channel=%s", text))
      h.fail("missing +tdmr_channel=<generator options>");
    channel = "";
    for (int i = 0; i < text.len(); i++)
      channel = {channel, (text[i] == ",") ? " " : string'(text[i])};
    h.note($sformatf("tdmr: two readers, channel options '%s'", channel));
  endtask

  // Render the sector written as bits (name if empty) for both readers
  task automatic render(input string name, input string args, input string bits = "");
    rt.render(name, $sformatf(
              "--bits-file %s/%s.bits --readers 2 %s %s",
              rt.outdir,
              (bits == "") ? name : bits,
              channel,
              args
              ));
  endtask

  // Program a set on the joint fit and a set on reader 0 alone (+eq_alone), whose reader 1
  // taps must be zero
  task automatic program_pair(input int set_both, input int set_alone, input real ratio,
                              input logic [15:0] seed);
    string both_rows;
    string alone_rows;
    if (!$value$plusargs("eq_alone=%s", alone_rows)) h.fail("missing +eq_alone=<zone rows file>");
    both_rows = rt.eq_rows;
    rt.program_set(set_both, ratio, seed);
    rt.eq_rows = alone_rows;
    rt.program_set(set_alone, ratio, seed);
    rt.eq_rows = both_rows;
    for (int row = 5; row <= 6; row++) begin
      for (int bit_index = (row == 5) ? 64 : 0; bit_index < 128; bit_index++) begin
        if (rt.zone_image[set_alone][row][bit_index] !== 1'b0) begin
          h.fail($sformatf(
                 "reader 1 tap bit %0d of row %0d is set in the reader 0 rows", bit_index, row));
        end
      end
    end
  endtask

  // Write one sector on the joint set, render it with the channel seed and ratio of the run
  // (+tdmr_seed, +tdmr_ratio) and give both sets its READER_DELAY
  task automatic write_pair(input string name, input int set_both, input int set_alone,
                            input logic [15:0] scrambler, input logic [63:0] payload_seed,
                            input logic [TAG_W-1:0] tag, output logic [DATA_W-1:0] data[$]);
    int  seed;
    real ratio;
    if (!$value$plusargs("tdmr_seed=%d", seed)) h.fail("missing +tdmr_seed=<channel seed>");
    if (!$value$plusargs("tdmr_ratio=%f", ratio)) h.fail("missing +tdmr_ratio=<samples per bit>");
    program_pair(set_both, set_alone, ratio, scrambler);
    rt.load("code_23x152");
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, set_both, tag, data);
    render(name, $sformatf("--ratio %0.4f --reader-delay 1.25 --seed %0d --tail 200", ratio, seed));
    program_delay(set_both, name);
    program_delay(set_alone, name);
  endtask

  // Write row 0 of a set from row index of the generator's zone file, which adds READER_DELAY
  // to the timing recovery row that the round-trip environment programs
  task automatic program_delay(input int set, input string name, input int index = 0);
    int fd;
    string line;
    logic [127:0] row;
    int rows;
    fd = $fopen({rt.outdir, "/", name, ".zone"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/%s.zone", rt.outdir, name));
    rows = 0;
    while (rows <= index && $fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h", row) != 1) h.fail($sformatf("unparsed zone line: %s", line));
      rows++;
    end
    $fclose(fd);
    if (rows <= index) h.fail($sformatf("%s.zone holds no row %0d", name, index));

    // The generator's row must agree with the programmed one outside READER_DELAY
    if (!rt.zone_written[set][ZROW_ITR] || (rt.zone_image[set][ZROW_ITR][80:0] !== row[80:0])) begin
      h.fail($sformatf(
             "zone row 0 of %s (0x%032h) differs from set %0d's row 0 (0x%032h)",
             name,
             row,
             set,
             rt.zone_image[set][ZROW_ITR]
             ));
    end
    rt.zone_write(set, ZROW_ITR, row);
    h.note($sformatf("tdmr: set %0d READER_DELAY 0x%02h from %s.zone", set, row[88:81], name));
  endtask

  // Read <name>.samples into words, one word per reader and cycle, with its gate lines
  task automatic load_words(input string name, output adc_word_t words[$], output int gate,
                            output int stop, output int next_gate, output int next_stop);
    int fd;
    string line;
    int cycles;
    int readers;
    logic [63:0] lanes[2];
    logic [7:0] sample;
    adc_word_t adc;

    words = {};
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/%s.samples", rt.outdir, name));
    gate = -1;
    stop = -1;
    next_gate = -1;
    next_stop = -1;
    readers = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0) continue;
      if (line[0] == "#") begin
        void'($sscanf(line, "# cycles %d readers %d gate %d stop %d", cycles, readers, gate, stop));
        void'($sscanf(line, "# next gate %d stop %d", next_gate, next_stop));
        continue;
      end
      if (readers != READERS)
        h.fail($sformatf("%s has %0d readers, the build %0d", name, readers, READERS));
      if ((READERS == 2) ? ($sscanf(
              line, "%h %h", lanes[0], lanes[1]
          ) != 2) : ($sscanf(
              line, "%h", lanes[0]
          ) != 1)) begin
        h.fail($sformatf("unparsed sample line: %s", line));
      end

      // Take the conditioned-scale bytes back to 6-bit ADC codes
      for (int r = 0; r < READERS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          sample = lanes[r][8*l+:8];
          if (sample[1:0] != 2'b00) h.fail($sformatf("sample 0x%02x is not an ADC code", sample));
          adc[r][l] = sample[7:2];
        end
      end
      words.push_back(adc);
    end
    $fclose(fd);
    if (gate < 0) h.fail($sformatf("%s has no gate line", name));
    if (words.size() != cycles)
      h.fail($sformatf("%s holds %0d words, header says %0d", name, words.size(), cycles));
  endtask

  // Queue <name>.samples at the pins, word 0 on the next rising edge, without a gate
  task automatic queue_words(input string name, output int gate, output int count);
    adc_word_t words[$];
    int stop;
    int next_gate;
    int next_stop;
    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail($sformatf("ADC queue was not empty before %s", name));
    load_words(name, words, gate, stop, next_gate, next_stop);
    foreach (words[i]) h.adc_words.push_back(words[i]);
    count = words.size();
  endtask

  // Write words as <name>.samples in the generator's format, so that the model reads them
  task automatic save_words(input string name, input adc_word_t words[$], input int gate,
                            input int stop, input int next_gate, input int next_stop,
                            input string origin);
    int fd;
    logic [63:0] lanes[2];
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/%s.samples", rt.outdir, name));
    $fdisplay(fd, "# %s", origin);
    $fdisplay(fd, "# cycles %0d readers %0d gate %0d stop %0d", words.size(), READERS, gate, stop);
    if (next_gate >= 0) $fdisplay(fd, "# next gate %0d stop %0d", next_gate, next_stop);
    foreach (words[i]) begin
      lanes = '{default: '0};
      for (int r = 0; r < READERS; r++) begin
        for (int l = 0; l < LANES; l++) lanes[r][8*l+:8] = {words[i][r][l], 2'b00};
      end
      if (READERS == 2) $fdisplay(fd, "%016h %016h", lanes[0], lanes[1]);
      else $fdisplay(fd, "%016h", lanes[0]);
    end
    $fclose(fd);
  endtask

  // Copy the first count words of <name>.samples to <head>.samples, returning its gate word
  task automatic save_head(input string name, input string head, input int count, output int gate);
    adc_word_t words[$];
    int stop;
    int next_gate;
    int next_stop;
    load_words(name, words, gate, stop, next_gate, next_stop);
    if (count > words.size()) h.fail($sformatf("%s holds fewer than %0d words", name, count));
    words = words[0:count-1];
    save_words(head, words, gate, count - 1, -1, -1, $sformatf(
               "first %0d words of %s.samples", count, name));
  endtask

  // Copy <name>.samples to <spliced>.samples with reader r's words from word first on replaced
  // by inserts[r]
  task automatic splice(input string name, input string spliced, input int first,
                        input logic [LANES-1:0][ADC_W-1:0] inserts[2][$]);
    adc_word_t words[$];
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    load_words(name, words, gate, stop, next_gate, next_stop);
    for (int r = 0; r < READERS; r++) begin
      if (first + inserts[r].size() > words.size())
        h.fail($sformatf("words spliced into %s run past its end", name));
      foreach (inserts[r][i]) words[first+i][r] = inserts[r][i];
    end
    save_words(spliced, words, gate, stop, next_gate, next_stop, $sformatf(
               "%s.samples with words from %0d on replaced", name, first));
  endtask

  // Play <name>.samples, one word per reader and cycle, with a read gate from its gate word to
  // the end of the written bits plus tail_words, and optionally a second gate on next_set. A
  // servo gate over words servo_first to servo_last on servo_set goes between them when
  // servo_first is not negative.
  task automatic play(input string name, input int set, input logic [TAG_W-1:0] tag,
                      input int tail_words = 24, input logic [TAG_W-1:0] next_tag = '0,
                      input bit next = 1'b0, input int next_set = -1, input int servo_first = -1,
                      input int servo_last = -1, input int servo_set = 0,
                      input logic [TAG_W-1:0] servo_tag = '0);
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    int length;
    int edges;
    adc_word_t words[$];

    // Fill the queue at a falling edge, so the harness takes word 0 at the next rising edge
    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before a sample file");
    load_words(name, words, gate, stop, next_gate, next_stop);
    if (next && next_gate < 0) h.fail($sformatf("%s has no second gate", name));
    length = stop - gate + tail_words;
    if (gate + length > words.size()) h.fail($sformatf("gate of %s runs past its samples", name));
    if (next && gate + length >= next_gate) h.fail($sformatf("gates of %s overlap", name));
    if (servo_first >= 0 && (servo_first <= gate + length || servo_last < servo_first ||
                             (next && servo_last + 1 >= next_gate)))
      h.fail($sformatf("servo gate of %s does not fit between its read gates", name));

    // Word i is driven in the cycle of rising edge i + 1 from here
    foreach (words[i]) h.adc_words.push_back(words[i]);
    edges = 0;
    gate_words_of(gate, gate + length - 1, set, tag, words[gate], edges);

    // Word 0 reached the pins this many cycles after reset rose, as the model takes it
    played_lead = h.last_rise_cycle - longint'(gate) - model.reset_cycle;
    played_name = name;
    played_count = 1;
    played_first[0] = gate;
    played_last[0] = gate + length - 1;
    played_set[0] = set;
    played_tag[0] = tag;
    h.note($sformatf(
           "tdmr: read gate tag 0x%04x over %s words %0d to %0d", tag, name, gate, gate + length - 1
           ));
    if (servo_first >= 0) begin
      gate_words_of(servo_first, servo_last, servo_set, servo_tag, words[servo_first], edges,
                    h.GATE_SERVO);
      played_servo_rise = h.last_rise_cycle;
      h.note($sformatf(
             "tdmr: servo gate tag 0x%04x over %s words %0d to %0d",
             servo_tag,
             name,
             servo_first,
             servo_last
             ));
    end
    if (next) begin
      length = next_stop - next_gate + tail_words;
      if (next_gate + length > words.size())
        h.fail($sformatf("second gate of %s runs past its samples", name));
      played_count = 2;
      played_first[1] = next_gate;
      played_last[1] = next_gate + length - 1;
      played_set[1] = (next_set < 0) ? set : next_set;
      played_tag[1] = next_tag;
      gate_words_of(next_gate, next_gate + length - 1, played_set[1], next_tag, words[next_gate],
                    edges);
      h.note($sformatf(
             "tdmr: read gate tag 0x%04x over %s words %0d to %0d",
             next_tag,
             name,
             next_gate,
             next_gate + length - 1
             ));
    end

    // Let the rest of the file drain
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Raise a gate with word first and lower it after word last, counting rising edges
  task automatic gate_words_of(input int first, input int last, input int set,
                               input logic [TAG_W-1:0] tag, input adc_word_t word, inout int edges,
                               input mk_tb_pkg::gate_kind_e kind = h.GATE_READ);
    repeat (first - edges) @(posedge h.clk);
    fork
      begin
        @(posedge h.clk);
        @(negedge h.clk);
        if (h.adc_data !== word ||
            (kind == h.GATE_READ && !h.rd_gate) || (kind == h.GATE_SERVO && !h.sv_gate)) begin
          h.fail($sformatf(
                 "%s gate edge missed its first ADC word, word 0x%024x expected 0x%024x",
                 kind.name(),
                 h.adc_data,
                 word
                 ));
        end
      end
    join_none
    h.gate_rise(kind, 4'(set), tag);
    edges = first + 2;
    repeat (last + 1 - edges) @(posedge h.clk);
    h.gate_fall(kind);
    edges = last + 2;
  endtask

  // Drive the read gate high from the next rising edge for exactly cycles cycles, returning at
  // the edge that lowers it
  task automatic gate_exact(input int set, input logic [TAG_W-1:0] tag, input int cycles);
    @(posedge h.clk);
    h.gate_drive(h.GATE_READ, 1'b1);
    h.gate_set <= SET_W'(set);
    h.gate_tag <= tag;
    @(negedge h.clk);
    h.last_rise_cycle = h.cycle;
    for (int c = 0; c < cycles; c++) begin
      @(posedge h.clk);
      h.gate_set <= ~SET_W'(set);
      h.gate_tag <= ~tag;
      if (c == cycles - 1) h.gate_drive(h.GATE_READ, 1'b0);
    end
  endtask

  // Play <name>.samples with a read gate of exactly cycles cycles from offset words after its
  // gate word, which gate_words_of cannot make shorter than two cycles
  task automatic play_exact(input string name, input int set, input logic [TAG_W-1:0] tag,
                            input int cycles, output int gate, input int offset = 0);
    int stop;
    int next_gate;
    int next_stop;
    adc_word_t words[$];

    // Fill the queue at a falling edge, so the harness takes word 0 at the next rising edge
    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before a sample file");
    load_words(name, words, gate, stop, next_gate, next_stop);
    gate += offset;
    if (gate + cycles > words.size()) h.fail($sformatf("gate of %s runs past its samples", name));
    foreach (words[i]) h.adc_words.push_back(words[i]);

    // Word i is driven in the cycle of rising edge i + 1 from here
    repeat (gate) @(posedge h.clk);
    fork
      begin
        @(posedge h.clk);
        @(negedge h.clk);
        if (h.rd_gate !== 1'b1 || h.adc_data !== words[gate])
          h.fail($sformatf("read gate of %s missed its first ADC word", name));
      end
    join_none
    gate_exact(set, tag, cycles);

    // The gate for the model check
    played_lead = h.last_rise_cycle - longint'(gate) - model.reset_cycle;
    played_name = name;
    played_count = 1;
    played_first[0] = gate;
    played_last[0] = gate + cycles - 1;
    played_set[0] = set;
    played_tag[0] = tag;
    rt.played_name = name;
    rt.played_first = gate;
    rt.played_last = gate + cycles - 1;
    rt.played_set = set;
    rt.played_tag = tag;
    rt.played_pair = 1'b0;
    h.note($sformatf(
           "rt: read gate tag 0x%04x over %s words %0d to %0d", tag, name, gate, gate + cycles - 1
           ));

    // Let the rest of the file drain
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Run the read chain model on every gate of the file played last and compare the status beat
  // of gate index with it, returning the model's status code
  task automatic check_model(input string name, input int index, input logic [DATA_W-1:0] word,
                             input int readers, output int status);
    string bin;
    string rows_path;
    string result_path;
    string command;
    string gates;
    string line;
    int fd;
    int code;
    int gate;
    logic [15:0] model_tag;
    int iterations;
    int globals;
    int corrected;
    int energy;
    int energy_known;
    bit found;
    bit set_listed[16];
    string energy_note;

    if (played_name != name || index >= played_count) begin
      h.fail($sformatf(
             "tdmr: model check of %s gate %0d, but the file played last is %s",
             name,
             index,
             played_name
             ));
    end
    if (played_lead < 0) begin
      h.fail($sformatf(
             "tdmr: model check of %s, whose words began %0d cycles before reset rose",
             name,
             -played_lead
             ));
    end
    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");

    // Rows of the played sets as written
    rows_path = $sformatf("%s/%s_%0d.rows", rt.outdir, name, index);
    result_path = $sformatf("%s/%s_%0d_r%0d.model", rt.outdir, name, index, readers);
    fd = $fopen(rows_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", rows_path));
    set_listed = '{default: 1'b0};
    gates = "";
    for (int g = 0; g < played_count; g++) begin
      gates = {
        gates,
        $sformatf(
            " --gate %0d %0d %0d 0x%04x",
            played_first[g],
            played_last[g],
            played_set[g],
            played_tag[g]
        )
      };
      if (set_listed[played_set[g]]) continue;
      set_listed[played_set[g]] = 1'b1;
      for (int row = 0; row < 32; row++) begin
        if (rt.zone_written[played_set[g]][row]) begin
          $fdisplay(fd, "%0d %0d %032h", played_set[g], row, rt.zone_image[played_set[g]][row]);
        end
      end
    end
    $fclose(fd);

    command = $sformatf(
        "%s/read_chain --readers %0d --code %s/dv/tests/cases/codes %s --rows %s --samples %s/%s.samples%s --reset-lead %0d > %s",
        bin,
        readers,
        rt.root,
        rt.code_name,
        rows_path,
        rt.outdir,
        name,
        gates,
        played_lead,
        result_path
    );
    h.note($sformatf("tdmr: %s", command));
    code = $system(command);
    if (code != 0) h.fail($sformatf("read chain model failed for %s, exit %0d", name, code));

    fd = $fopen(result_path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", result_path));
    found = 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 5 || line.substr(0, 4) != "gate ") continue;
      code = $sscanf(
          line,
          "gate %d tag 0x%h status %d iterations %d globals %d corrected %d energy %d energy_known %d",
          gate,
          model_tag,
          status,
          iterations,
          globals,
          corrected,
          energy,
          energy_known
      );
      if (code != 8) h.fail($sformatf("unparsed model line in %s: %s", result_path, line));
      if (gate == index) begin
        found = 1'b1;
        break;
      end
    end
    $fclose(fd);
    if (!found)
      h.fail($sformatf("no model line for gate %0d of %s in %s", index, name, result_path));
    if (model_tag != played_tag[index]) begin
      h.fail($sformatf("model line of %s gate %0d has tag 0x%04x", name, index, model_tag));
    end

    if (int'(word[15:0]) != int'(played_tag[index]) || int'(word[19:16]) != status ||
        int'(word[31:24]) != iterations || int'(word[23:21]) != globals ||
        int'(word[47:32]) != corrected || (energy_known != 0 && int'(word[63:48]) != energy)) begin
      h.fail($sformatf(
             "tdmr: %s gate %0d status beat tag 0x%04x status %0d iterations %0d globals %0d corrected %0d energy %0d, %0d-reader model %0d %0d %0d %0d %0d (energy known %0d)",
             name,
             index,
             word[15:0],
             word[19:16],
             word[31:24],
             word[23:21],
             word[47:32],
             word[63:48],
             readers,
             status,
             iterations,
             globals,
             corrected,
             energy,
             energy_known
             ));
    end
    model_checks++;
    energy_note = (energy_known != 0) ? string'("") : string'(" not compared");
    h.note($sformatf(
           "tdmr: %s gate %0d status beat equals the %0d-reader model (status %0d, iterations %0d, globals %0d, corrected %0d, energy %0d%s)",
           name,
           index,
           readers,
           status,
           iterations,
           globals,
           corrected,
           energy,
           energy_note
           ));
  endtask

  // Erased-bit count of gate index in the result of the last check_model of name
  task automatic model_erase(input string name, input int index, input int readers,
                             output int count);
    string result_path;
    string line;
    int fd;
    int gate;
    logic [15:0] model_tag;
    result_path = $sformatf("%s/%s_%0d_r%0d.model", rt.outdir, name, index, readers);
    fd = $fopen(result_path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", result_path));
    count = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 11 || line.substr(0, 10) != "erase gate ") continue;
      if ($sscanf(line, "erase gate %d tag 0x%h count %d", gate, model_tag, count) != 3)
        h.fail($sformatf("unparsed model line in %s: %s", result_path, line));
      if (gate == index) break;
      count = -1;
    end
    $fclose(fd);
    if (count < 0)
      h.fail($sformatf("no erasure entry for gate %0d of %s in %s", index, name, result_path));
  endtask

  // Run of back-to-back gates in one file, each a rendered sector: words, gates and payloads
  adc_word_t run_words[$];
  int run_first[$];
  int run_last[$];
  logic [DATA_W-1:0] run_payload[$];

  // Append <name>.samples to the run with a read gate over its written bits plus tail_words
  task automatic run_append(input string name, input int set, input logic [TAG_W-1:0] tag,
                            input logic [DATA_W-1:0] data[$], input int tail_words = 24);
    adc_word_t words[$];
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    int base;
    load_words(name, words, gate, stop, next_gate, next_stop);
    if (stop + tail_words > words.size())
      h.fail($sformatf("gate of %s runs past its samples", name));
    base = run_words.size();
    foreach (words[i]) run_words.push_back(words[i]);
    run_first.push_back(base + gate);
    run_last.push_back(base + stop + tail_words - 1);
    foreach (data[k]) run_payload.push_back(data[k]);
    h.note($sformatf(
           "tdmr: %s appended to the run as words %0d to %0d, gate %0d to %0d",
           name,
           base,
           run_words.size() - 1,
           base + gate,
           base + stop + tail_words - 1
           ));
  endtask

  // Write the run for the model (run.samples, run.gates, run.payload and the rows of set), run
  // read_chain on it with word 0 lead cycles after reset, and load the result into model
  task automatic run_model(input int set, input logic [TAG_W-1:0] first_tag, input longint lead,
                           input string options);
    string bin;
    string command;
    int fd;
    int code;
    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");
    save_words("run", run_words, run_first[0], run_last[0], -1, -1,
               "back-to-back sectors of a two-reader test, one generator file each");
    fd = $fopen({rt.outdir, "/run.gates"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/run.gates", rt.outdir));
    $fdisplay(fd, "# first last set tag");
    foreach (run_first[i])
      $fdisplay(fd, "%0d %0d %0d 0x%04x", run_first[i], run_last[i], set, first_tag + TAG_W'(i));
    $fclose(fd);
    fd = $fopen({rt.outdir, "/run.payload"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/run.payload", rt.outdir));
    $fdisplay(fd, "# %0d data words per sector in gate order", DATA_BEATS);
    foreach (run_payload[k]) $fdisplay(fd, "%016h", run_payload[k]);
    $fclose(fd);
    fd = $fopen({rt.outdir, "/run.rows"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/run.rows", rt.outdir));
    for (int row = 0; row < 32; row++) begin
      if (rt.zone_written[set][row])
        $fdisplay(fd, "%0d %0d %032h", set, row, rt.zone_image[set][row]);
    end
    $fclose(fd);

    command = $sformatf(
        "%s/read_chain --readers %0d --code %s/dv/tests/cases/codes %s --rows %s/run.rows --samples %s/run.samples --gates %s/run.gates --reset-lead %0d %s > %s/expect.txt",
        bin,
        READERS,
        rt.root,
        rt.code_name,
        rt.outdir,
        rt.outdir,
        rt.outdir,
        lead,
        options,
        rt.outdir
    );
    h.note($sformatf("tdmr: %s", command));
    code = $system(command);
    if (code != 0) h.fail($sformatf("read chain model failed on the run, exit %0d", code));
    model.load_run(rt.outdir);
  endtask

  // Play the run with word 0 at the pins lead cycles after reset, a read gate over each sector
  task automatic play_run(input longint lead, input int set);
    int edges;
    if (h.cycle >= model.reset_cycle + lead)
      h.fail($sformatf(
             "tdmr: the run should start %0d cycles after reset, it is %0d already",
             lead,
             h.cycle - model.reset_cycle
             ));
    while (h.cycle < model.reset_cycle + lead - 1) @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before the run");
    foreach (run_words[i]) h.adc_words.push_back(run_words[i]);
    h.note($sformatf(
           "tdmr: %0d words of two readers queued, word 0 at the pins %0d cycles after reset",
           run_words.size(),
           lead
           ));
    edges = 0;
    foreach (run_first[i]) begin
      gate_words_of(run_first[i], run_last[i], set, model.sectors[i].tag, run_words[run_first[i]],
                    edges);
    end
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Take the next record whatever its data, requiring 512 data beats or none and the status beat
  // flags, and count the data beats that differ from data
  task automatic take_record(input string name, input logic [DATA_W-1:0] data[$],
                             output logic [DATA_W-1:0] word, output int differ,
                             input int limit = 200000);
    int end_index;
    int beats;
    find_record(name, rt.rs_taken, limit, end_index);
    beats = end_index - rt.rs_taken;
    if (beats != 0 && beats != data.size()) begin
      h.fail($sformatf("record %s has %0d data beats", name, beats));
    end
    word   = h.rs_log[end_index].data;
    differ = 0;
    for (int k = 0; k < beats; k++) differ += (h.rs_log[rt.rs_taken+k].data !== data[k]);
    rt.rs_taken = end_index + 1;
    rt.last_status = word;
    h.note($sformatf(
           "tdmr: record %s tag 0x%04x status %0d, %0d data beats, %0d differ from the payload",
           name,
           word[15:0],
           word[19:16],
           beats,
           differ
           ));
  endtask

endmodule
