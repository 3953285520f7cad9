// Read gates of one cycle

module rt_gate_short_tb;
  import mk_pkg::*;

  // Run only when selected, as the pair, sector or gap case of either build
  localparam int CASES = 6;
  localparam string CASE_NAMES[CASES] = '{
      "rt_gate_short_pair",
      "rt_gate_short_sector",
      "rt_gate_short_gap",
      "rt_tdmr_gate_short_pair",
      "rt_tdmr_gate_short_sector",
      "rt_tdmr_gate_short_gap"
  };
  bit active = 1'b0;
  bit pair_case = 1'b0;
  bit gap_case = 1'b0;
  string name = "";
  initial begin
    bit selected[CASES];
    foreach (CASE_NAMES[i]) begin
      selected[i] = h.selected(CASE_NAMES[i]);
      if (selected[i]) name = CASE_NAMES[i];
    end
    active = (name != "");
    pair_case = selected[0] || selected[3];
    gap_case = selected[2] || selected[5];
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [31:0] GATE_ERRORS = 32'h7;

  // Pair case: set 0 at 1.02 and set 1 at 2.4, both with a wide window on silence
  localparam int SET_SLOW = 0;
  localparam int SET_FAST = 1;
  localparam int WIDE_START = 300;
  localparam int WIDE_LEN = 300;
  localparam int LONG_CYCLES = 86;
  localparam int SHORT_AFTER = 8;
  localparam int REPEAT_AFTER = 70;
  localparam int PAIR_LEAD_WORDS = 200;
  localparam int PAIR_TAIL_WORDS = 600;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;

  // Sector case: one set per ratio, each sector read whole first and then by one-cycle gates
  localparam int SET_R200 = 4;
  localparam int SET_R240 = 5;
  localparam logic [63:0] SEED_PAYLOAD_R200 = 64'h5107_0001_0200_0001;
  localparam logic [63:0] SEED_PAYLOAD_R240 = 64'h5107_0002_0240_0001;
  localparam int SEED_CHANNEL_R200 = 5171;
  localparam int SEED_CHANNEL_R240 = 5172;

  // A one-cycle gate starts at zero phase on lane 0 of its word, which at 2.0 and 2.4 yields four
  // baud samples, so its stop shares the start's beat when the start lies in lanes 0 to 3. The
  // first start lane is not known at the pins. These gates take no correction and track no
  // sample, so between two of them the NCO runs at the nominal RATIO and the next start lies
  // ceil(8 * SHORT_SPACING / RATIO) samples on: 4,004 at 2.0 (4 lanes on) and 3,337 at 2.4
  // (1 lane on). Eight gates therefore take two opposite lanes at 2.0 and all eight at 2.4, and
  // some gate shares its beat at each ratio whatever the first lane. check_lanes recomputes this
  // from the rising edges seen.
  localparam int SHORT_GATES = 8;
  localparam int SHORT_SPACING = 1001;
  localparam int HEAD_WORDS = 300;

  // Gap case: set 1 at 2.4 on silence, gate A and gate B of GAP_HIGH cycles each with one or two
  // low cycles between them, and a pair every GAP_PERIOD cycles. A and B are long enough to take
  // their combined correction, whose step on silence the testbench does not work out, so the
  // lanes of A's stop and B's start are not predicted here. The start beats with prior_stop are
  // counted at the framing input instead, and at least one is required.
  localparam int GAP_HIGH = 63;
  localparam int GAP_PAIRS = 8;
  localparam int GAP_PERIOD = 1065;

  // Every read gate seen at the pins: rising cycle and length in cycles
  longint pulse_rise[$];
  int pulse_length[$];
  longint open_rise = -1;

  always @(negedge h.clk iff active) begin
    if (h.rd_gate === 1'b1 && open_rise < 0) open_rise = h.cycle;
    if (h.rd_gate !== 1'b1 && open_rise >= 0) begin
      pulse_rise.push_back(open_rise);
      pulse_length.push_back(int'(h.cycle - open_rise));
      open_rise = -1;
    end
  end

  logic [DATA_W-1:0] none[$];

  // Count start beats at the framing input that also carry a stop
  int own_stops = 0;
  int prior_stops = 0;
  always @(posedge h.clk iff active) begin
    if (h.dut.u_read.u_line.u_frame.i_valid === 1'b1 &&
        h.dut.u_read.u_line.u_frame.i_mark.start === 1'b1) begin
      own_stops += int'(h.dut.u_read.u_line.u_frame.i_mark.stop === 1'b1);
      prior_stops += int'(h.dut.u_read.u_line.u_frame.i_mark.prior_stop === 1'b1);
    end
  end

  // Require the gates seen at the pins to have the given lengths and spacings, where a negative
  // entry takes any value
  task automatic check_pulses(input int lengths[$], input int spacings[$]);
    if (pulse_length.size() != lengths.size())
      h.fail($sformatf(
             "%0d read gates seen at the pins, expected %0d", pulse_length.size(), lengths.size()));
    foreach (lengths[i]) begin
      if (lengths[i] >= 0 && pulse_length[i] != lengths[i])
        h.fail($sformatf(
               "read gate %0d was high for %0d cycles, expected %0d", i, pulse_length[i], lengths[i]
               ));
      if (i > 0 && spacings[i-1] >= 0 && pulse_rise[i] - pulse_rise[i-1] != spacings[i-1])
        h.fail($sformatf(
               "read gate %0d rose %0d cycles after the one before, expected %0d",
               i,
               pulse_rise[i] - pulse_rise[i-1],
               spacings[i-1]
               ));
    end
    h.read_expect(ERRORS, 32'h0, GATE_ERRORS);
    h.note($sformatf(
           "%s: %0d read gates at the pins as intended, no gate error", name, lengths.size()));
  endtask

  // Baud samples that the NCO lays over words words from a zero-phase start at the set's RATIO
  function automatic longint baud_samples(input int set, input longint words);
    longint ratio_q;
    ratio_q = longint'(rt.zone_image[set][ZROW_ITR][23:0]);
    return (8 * words * 64'd4194304 + ratio_q - 1) / ratio_q;
  endfunction

  // Require that, whatever lane the first start takes, samples lows[i] and highs[i] (counted from
  // that start) fall into one beat for some i
  function automatic void check_lanes(input string what, input longint lows[$],
                                      input longint highs[$]);
    string counts;
    int shared;
    counts = "";
    for (int lane = 0; lane < LANES; lane++) begin
      shared = 0;
      foreach (lows[i]) shared += int'((lane + lows[i]) / LANES == (lane + highs[i]) / LANES);
      if (shared == 0)
        h.fail($sformatf(
               "%s: %s shares no beat if the first start lies in lane %0d", name, what, lane));
      counts = {counts, $sformatf(" %0d", shared)};
    end
    h.note($sformatf(
           "%s: %s share a beat in%s of %0d gates for first lanes 0 to 7",
           name,
           what,
           counts,
           lows.size()
           ));
  endfunction

  // Open the sync window at WIDE_START for WIDE_LEN bits
  task automatic widen_window(input int set);
    logic [127:0] row;
    row = rt.zone_image[set][ZROW_MARKS];
    row[79:64] = 16'(WIDE_START);
    row[95:80] = 16'(WIDE_LEN);
    rt.zone_write(set, ZROW_MARKS, row);
  endtask

  // Run the read chain model on silence with the pair case's gates and require NOSYNC for each
  task automatic check_pair_model(input int firsts[$], input int lasts[$], input int sets[$],
                                  input logic [TAG_W-1:0] tags[$], input longint lead);
    string bin;
    string path;
    string command;
    string gates;
    string line;
    int fd;
    int code;
    int gate;
    int status;
    int seen;
    logic [15:0] model_tag;
    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");

    // Silence as sample words, and the rows of both sets
    fd = $fopen({rt.outdir, "/silence.samples"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/silence.samples", rt.outdir));
    $fdisplay(fd, "# silence on every reader");
    $fdisplay(fd, "# cycles %0d readers %0d gate %0d stop %0d",
              lasts[lasts.size()-1] + 1 + PAIR_TAIL_WORDS, h.READERS, firsts[0], lasts[0] + 1);
    for (int i = 0; i < lasts[lasts.size()-1] + 1 + PAIR_TAIL_WORDS; i++) begin
      if (h.READERS == 2) $fdisplay(fd, "%016h %016h", 64'h0, 64'h0);
      else $fdisplay(fd, "%016h", 64'h0);
    end
    $fclose(fd);
    fd = $fopen({rt.outdir, "/silence.rows"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/silence.rows", rt.outdir));
    for (int set = SET_SLOW; set <= SET_FAST; set++) begin
      for (int row = 0; row < 32; row++) begin
        if (rt.zone_written[set][row])
          $fdisplay(fd, "%0d %0d %032h", set, row, rt.zone_image[set][row]);
      end
    end
    $fclose(fd);

    gates = "";
    foreach (firsts[g])
      gates = {
        gates, $sformatf(" --gate %0d %0d %0d 0x%04x", firsts[g], lasts[g], sets[g], tags[g])
      };
    path = {rt.outdir, "/silence.model"};
    command = $sformatf(
        "%s/read_chain --readers %0d --code %s/dv/tests/cases/codes %s --rows %s/silence.rows --samples %s/silence.samples%s --reset-lead %0d > %s",
        bin,
        h.READERS,
        rt.root,
        rt.code_name,
        rt.outdir,
        rt.outdir,
        gates,
        lead,
        path
    );
    h.note($sformatf("%s: %s", name, command));
    code = $system(command);
    if (code != 0) h.fail($sformatf("read chain model failed on silence, exit %0d", code));

    // Take the gate lines
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    seen = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 5 || line.substr(0, 4) != "gate ") continue;
      if ($sscanf(line, "gate %d tag 0x%h status %d", gate, model_tag, status) != 3)
        h.fail($sformatf("unparsed model line in %s: %s", path, line));
      if (gate != seen || model_tag != tags[seen] || status != rt.STATUS_NOSYNC)
        h.fail($sformatf(
               "model gate line %0d is '%s', expected tag 0x%04x status %0d",
               seen,
               line,
               tags[seen],
               rt.STATUS_NOSYNC
               ));
      seen++;
    end
    $fclose(fd);
    if (seen != firsts.size())
      h.fail($sformatf("model gives %0d gate lines for %0d gates", seen, firsts.size()));
    h.note($sformatf("%s: the model gives NOSYNC for all %0d gates", name, seen));
  endtask

  // Long gate on set 0 while silent, then a one-cycle gate on set 1, twice over
  task automatic run_pair();
    logic [TAG_W-1:0] tags[$];
    int sets[$];
    int firsts[$];
    int lasts[$];
    int lengths[$];
    int spacings[$];
    longint first_rise;

    rt.program_set(SET_SLOW, 1.02, SCRAMBLER);
    rt.program_set(SET_FAST, 2.4, SCRAMBLER);
    widen_window(SET_SLOW);
    widen_window(SET_FAST);
    rt.load("code_23x152");
    h.wait_cycles(100);

    tags = {16'h5A01, 16'h5A02, 16'h5A03, 16'h5A04};
    sets = {SET_SLOW, SET_FAST, SET_SLOW, SET_FAST};
    lengths = {LONG_CYCLES, 1, LONG_CYCLES, 1};
    spacings = {LONG_CYCLES + SHORT_AFTER, REPEAT_AFTER, LONG_CYCLES + SHORT_AFTER};

    // Gates at t, t + 94, t + 164 and t + 258
    for (int g = 0; g < 4; g++) begin
      td.gate_exact(sets[g], tags[g], lengths[g]);
      if (g == 0) first_rise = h.last_rise_cycle;
      h.note($sformatf(
             "%s: read gate tag 0x%04x on set %0d, %0d cycles from cycle %0d",
             name,
             tags[g],
             sets[g],
             lengths[g],
             h.last_rise_cycle
             ));
      firsts.push_back(PAIR_LEAD_WORDS + int'(h.last_rise_cycle - first_rise));
      lasts.push_back(firsts[g] + lengths[g] - 1);
      if (g < 3) repeat (spacings[g] - lengths[g] - 1) @(posedge h.clk);
    end

    h.wait_cycles(2);
    check_pulses(lengths, spacings);
    check_pair_model(firsts, lasts, sets, tags, first_rise - PAIR_LEAD_WORDS - model.reset_cycle);

    // Four status-only NOSYNC records in gate order
    foreach (tags[g]) begin
      rt.expect_record($sformatf("gate%0d", g), tags[g], rt.STATUS_NOSYNC, none, 20000);
    end
    rt.expect_quiet(2000);
  endtask

  // Require the read chain model to give status for a gate of the file played last
  task automatic model_expect(input string file, input string suffix, input int first,
                              input int last, input int set, input logic [TAG_W-1:0] tag,
                              input int expected);
    string path;
    string line;
    int fd;
    int index;
    int status;
    logic [15:0] model_tag;
    path = {rt.outdir, "/", file, suffix, ".model"};
    rt.run_read_chain(file, first, last, set, tag, $sformatf(
                      "--readers %0d --reset-lead %0d", h.READERS, td.played_lead), path);
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    status = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 5 || line.substr(0, 4) != "gate ") continue;
      if ($sscanf(line, "gate %d tag 0x%h status %d", index, model_tag, status) != 3)
        h.fail($sformatf("unparsed model line in %s: %s", path, line));
    end
    $fclose(fd);
    if (status != expected)
      h.fail($sformatf(
             "model gives status %0d for %s%s, expected %0d", status, file, suffix, expected));
    h.note($sformatf("%s: the model gives status %0d for %s%s", name, status, file, suffix));
  endtask

  // One sector at a ratio: the whole gate must sync, and a one-cycle gate over it must not
  task automatic run_sector(input string file, input int set, input real ratio,
                            input logic [63:0] payload_seed, input int channel_seed,
                            input logic [TAG_W-1:0] tag_base);
    logic [DATA_W-1:0] data[$];
    int gate;
    int status;
    longint first_call;
    longint rises[$];
    longint lows[$];
    longint highs[$];
    longint start;

    start = 0;
    rt.make_payload(payload_seed, data);
    rt.write_sector(file, set, tag_base, data);
    if (h.READERS == 2) begin
      td.render(file, $sformatf(
                "--ratio %0.4f --reader-delay 1.25 --seed %0d --tail 200", ratio, channel_seed));
      td.program_delay(set, file);
    end else begin
      rt.render(file, $sformatf(
                "--bits-file %s/%s.bits --ratio %0.4f --seed %0d --tail 200",
                rt.outdir,
                file,
                ratio,
                channel_seed
                ));
    end

    // Control: the gate over the whole sector finds the mark in the window
    if (h.READERS == 2) begin
      td.play(file, set, tag_base + 1);
      model_expect(file, "_whole", td.played_first[0], td.played_last[0], set, tag_base + 1,
                   rt.STATUS_OK);
      rt.expect_record({file, "_whole"}, tag_base + 1, rt.STATUS_OK, data);
    end else begin
      rt.play(file, set, tag_base + 1, 0);
      rt.expect_record({file, "_whole"}, tag_base + 1, rt.STATUS_OK, data);
    end

    // Keep the head of the file, so that each one-cycle gate plays only its first words
    td.save_head(file, {file, "_head"}, HEAD_WORDS, gate);
    if (gate + SHORT_GATES + 100 > HEAD_WORDS)
      h.fail($sformatf("%s: gate word %0d leaves too short a head", file, gate));

    // One-cycle gates at the start of the preamble, each a word later in the file than the one
    // before and SHORT_SPACING cycles after it
    h.wait_cycles(100);
    for (int k = 0; k < SHORT_GATES; k++) begin
      @(negedge h.clk);
      if (k == 0) begin
        first_call = h.cycle;
      end else begin
        if (h.cycle > first_call + k * (SHORT_SPACING - 1))
          h.fail($sformatf("%s: one-cycle gate %0d is late for its spacing", name, k));
        while (h.cycle < first_call + k * (SHORT_SPACING - 1)) @(negedge h.clk);
      end
      td.play_exact({file, "_head"}, set, tag_base + 2 + TAG_W'(k), 1, gate, k);
      rises.push_back(h.last_rise_cycle);
      h.note($sformatf("%s: one-cycle read gate on %s word %0d", name, file, gate));
      if (k > 0) begin
        if (rises[k] - rises[k-1] != SHORT_SPACING)
          h.fail($sformatf(
                 "%s: one-cycle gate %0d rose %0d cycles after the one before",
                 name,
                 k,
                 rises[k] - rises[k-1]
                 ));
        start += baud_samples(set, rises[k] - rises[k-1]);
      end
      lows.push_back(start);
      highs.push_back(start + baud_samples(set, 1));

      model_expect({file, "_head"}, $sformatf("_one%0d", k), gate, gate, set,
                   tag_base + 2 + TAG_W'(k), rt.STATUS_NOSYNC);
      rt.expect_record($sformatf("%s_one%0d", file, k), tag_base + 2 + TAG_W'(k), rt.STATUS_NOSYNC,
                       none, 20000);
      if (h.READERS == 2) td.check_model({file, "_head"}, 0, rt.last_status, 2, status);
    end
    check_lanes($sformatf("start and stop of the one-cycle gates at %0.1f", ratio), lows, highs);
    h.note($sformatf(
           "%s: so far %0d start beats at the framing input carry their own stop", name, own_stops
           ));
    rt.expect_quiet(2000);
  endtask

  // Pairs of gates on silence whose low gap is one or two cycles
  task automatic run_gap();
    logic [TAG_W-1:0] tags[$];
    int sets[$];
    int firsts[$];
    int lasts[$];
    int lengths[$];
    int spacings[$];
    longint rises[$];
    longint first_rise;
    int gap;

    rt.program_set(SET_FAST, 2.4, SCRAMBLER);
    widen_window(SET_FAST);
    rt.load("code_23x152");
    h.wait_cycles(100);

    for (int pair = 0; pair < 2 * GAP_PAIRS; pair++) begin
      gap = (pair < GAP_PAIRS) ? 1 : 2;

      // Raise A GAP_PERIOD cycles after the previous A
      @(negedge h.clk);
      if (pair > 0) begin
        if (h.cycle > rises[2*pair-2] + GAP_PERIOD - 1)
          h.fail($sformatf("%s: pair %0d is late for its spacing", name, pair));
        while (h.cycle < rises[2*pair-2] + GAP_PERIOD - 1) @(negedge h.clk);
      end
      tags.push_back(16'h5C00 + 16'(2 * pair));
      tags.push_back(16'h5C01 + 16'(2 * pair));
      td.gate_exact(SET_FAST, tags[2*pair], GAP_HIGH);
      rises.push_back(h.last_rise_cycle);
      if (gap == 2) @(posedge h.clk);
      td.gate_exact(SET_FAST, tags[2*pair+1], GAP_HIGH);
      rises.push_back(h.last_rise_cycle);
      h.note($sformatf(
             "%s: gates 0x%04x and 0x%04x of %0d cycles from cycle %0d, %0d low cycle(s) between",
             name,
             tags[2*pair],
             tags[2*pair+1],
             GAP_HIGH,
             rises[2*pair],
             gap
             ));

      // One NOSYNC record per gate, in gate order
      rt.expect_record($sformatf("pair%0d_a", pair), tags[2*pair], rt.STATUS_NOSYNC, none, 20000);
      rt.expect_record($sformatf("pair%0d_b", pair), tags[2*pair+1], rt.STATUS_NOSYNC, none, 20000);
    end
    h.note($sformatf("%s: %0d start beats at the framing input carry prior_stop", name, prior_stops
           ));
    if (prior_stops == 0) h.fail($sformatf("%s: no stop shared a beat with the next start", name));

    // Gates as driven, and the model on silence with the same gates
    first_rise = rises[0];
    foreach (rises[g]) begin
      sets.push_back(SET_FAST);
      lengths.push_back(GAP_HIGH);
      firsts.push_back(PAIR_LEAD_WORDS + int'(rises[g] - first_rise));
      lasts.push_back(firsts[g] + GAP_HIGH - 1);
      if (g > 0) spacings.push_back(int'(rises[g] - rises[g-1]));
    end
    check_pulses(lengths, spacings);
    check_pair_model(firsts, lasts, sets, tags, first_rise - PAIR_LEAD_WORDS - model.reset_cycle);
    rt.expect_quiet(2000);
  endtask

  initial begin
    int lengths [$];
    int spacings[$];
    wait (active);
    if (h.READERS == 2) td.start();
    else if (name.substr(0, 7) == "rt_tdmr_")
      h.fail($sformatf("%s needs the two-reader build", name));
    h.watchdog_limit = (pair_case || gap_case) ? 100000 : 300000;
    h.reset(8);

    if (pair_case) begin
      run_pair();
    end else if (gap_case) begin
      run_gap();
    end else begin
      rt.program_set(SET_R200, 2.0, SCRAMBLER);
      rt.program_set(SET_R240, 2.4, SCRAMBLER);
      rt.load("code_23x152");
      run_sector("r200", SET_R200, 2.0, SEED_PAYLOAD_R200, SEED_CHANNEL_R200, 16'h5B00);
      run_sector("r240", SET_R240, 2.4, SEED_PAYLOAD_R240, SEED_CHANNEL_R240, 16'h5B10);

      // Whole gate, then the one-cycle gates, at each ratio
      for (int ratio = 0; ratio < 2; ratio++) begin
        lengths.push_back(-1);
        if (ratio > 0) spacings.push_back(-1);
        spacings.push_back(-1);
        for (int k = 0; k < SHORT_GATES; k++) begin
          lengths.push_back(1);
          if (k > 0) spacings.push_back(SHORT_SPACING);
        end
      end
      check_pulses(lengths, spacings);
    end

    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rt_gate_short_tb test_rt_gate_short ();
