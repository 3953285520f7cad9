// Two-reader round-trip environment

module rt_tdmr_env #(
    parameter int READERS = 1
);
  import mk_pkg::*;

  typedef logic [READERS-1:0][LANES-1:0][ADC_W-1:0] adc_word_t;

  localparam logic [APB_ADDR_W-1:0] ZONE_BASE = 16'h2000;

  // Gates of the last file played, for the model check
  string played_name = "";
  int played_count = 0;
  int played_first[2];
  int played_last[2];
  int played_set[2];
  logic [TAG_W-1:0] played_tag[2];
  longint played_lead = 0;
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

  // Render a written sector for both readers
  task automatic render(input string name, input string args);
    rt.render(name, $sformatf(
              "--bits-file %s/%s.bits --readers 2 %s %s", rt.outdir, name, channel, args));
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

  // Play <name>.samples, one word per reader and cycle, with a read gate from its gate word to
  // the end of the written bits plus tail_words, and optionally a second gate on next_set
  task automatic play(input string name, input int set, input logic [TAG_W-1:0] tag,
                      input int tail_words = 24, input logic [TAG_W-1:0] next_tag = '0,
                      input bit next = 1'b0, input int next_set = -1);
    int fd;
    string line;
    int cycles;
    int readers;
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    int length;
    int edges;
    int count;
    logic [63:0] lanes[2];
    logic [7:0] sample;
    adc_word_t adc;
    adc_word_t words[$];

    // Fill the queue at a falling edge, so the harness takes word 0 at the next rising edge
    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before a sample file");
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/%s.samples", rt.outdir, name));
    gate = -1;
    next_gate = -1;
    readers = 0;
    count = 0;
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
      if ($sscanf(line, "%h %h", lanes[0], lanes[1]) != READERS) begin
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
      count++;
    end
    $fclose(fd);
    if (gate < 0) h.fail($sformatf("%s has no gate line", name));
    if (count != cycles)
      h.fail($sformatf("%s holds %0d words, header says %0d", name, count, cycles));
    if (next && next_gate < 0) h.fail($sformatf("%s has no second gate", name));
    length = stop - gate + tail_words;
    if (gate + length > cycles) h.fail($sformatf("gate of %s runs past its samples", name));
    if (next && gate + length >= next_gate) h.fail($sformatf("gates of %s overlap", name));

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
    if (next) begin
      length = next_stop - next_gate + tail_words;
      if (next_gate + length > cycles)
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

  // Raise the read gate with word first and lower it after word last, counting rising edges
  task automatic gate_words_of(input int first, input int last, input int set,
                               input logic [TAG_W-1:0] tag, input adc_word_t word, inout int edges);
    repeat (first - edges) @(posedge h.clk);
    fork
      begin
        @(posedge h.clk);
        @(negedge h.clk);
        if (!h.rd_gate || h.adc_data !== word) begin
          h.fail($sformatf(
                 "read gate edge missed its first ADC word, gate %0b word 0x%024x expected 0x%024x",
                 h.rd_gate,
                 h.adc_data,
                 word
                 ));
        end
      end
    join_none
    h.gate_rise(h.GATE_READ, 4'(set), tag);
    edges = first + 2;
    repeat (last + 1 - edges) @(posedge h.clk);
    h.gate_fall(h.GATE_READ);
    edges = last + 2;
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

  // Take the next record whatever its data, requiring 512 data beats or none and the status beat
  // flags, and count the data beats that differ from data
  task automatic take_record(input string name, input logic [DATA_W-1:0] data[$],
                             output logic [DATA_W-1:0] word, output int differ,
                             input int limit = 200000);
    int waited;
    int end_index;
    int beats;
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
    beats = end_index - rt.rs_taken;
    if (beats != 0 && beats != data.size()) begin
      h.fail($sformatf("record %s has %0d data beats", name, beats));
    end
    word = h.rs_log[end_index].data;
    if (!(h.rs_log[end_index].user && h.rs_log[end_index].last)) begin
      h.fail($sformatf(
             "record %s status beat has TUSER %0b TLAST %0b",
             name,
             h.rs_log[end_index].user,
             h.rs_log[end_index].last
             ));
    end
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
