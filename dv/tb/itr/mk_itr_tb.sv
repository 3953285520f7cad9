// Timing recovery testbench

module mk_itr_tb;
  import mk_pkg::*;
  import mk_itr_pkg::*;

  parameter int READERS = 1;

  localparam real TARGET = 0.04;
  localparam int MAX_GATES = 2;
  localparam int MAX_BITS = 40960;
  localparam int MAX_CYCLES = 5600;
  localparam int QUIET_LIMIT = 16;
  localparam real PI = 3.14159265358979;

  // Readers see the same bits with independent noise, so their baud samples
  // must agree far better than a one-bit slip would allow
  localparam real READER_LIMIT = 0.25;

  // The RTL table rounds each of six coefficients to 1/256, so its baud
  // samples may differ from the defining formula by up to 2 LSBs
  localparam int BAUD_TOLERANCE = 2;
  localparam logic [7:0] ASPERITY_SAMPLE = 8'h7C;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_data;
  logic [READERS-1:0][LANES-1:0] i_erase;
  mark_t i_mark;
  zrow_t i_zrow;
  logic o_valid;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_data;
  logic [READERS-1:0][LANES-1:0] o_erase;
  mark_t o_mark;
  logic [2:0] o_start_lane;
  logic [2:0] o_stop_lane;

  mk_itr #(
      .READERS(READERS)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data      (i_data),
      .i_erase     (i_erase),
      .i_mark      (i_mark),
      .i_zrow      (i_zrow),
      .o_valid     (o_valid),
      .o_data      (o_data),
      .o_erase     (o_erase),
      .o_mark      (o_mark),
      .o_start_lane(o_start_lane),
      .o_stop_lane (o_stop_lane)
  );

  always #1 i_clk = ~i_clk;

  // Test case
  string case_name;
  logic [31:0] erase_seed = 32'h1d2c_3b4a;
  logic [63:0] samples[MAX_CYCLES][2];
  logic [7:0] erasures[MAX_CYCLES][2];
  real centre[MAX_GATES][MAX_BITS];
  int bits[MAX_GATES];
  real period[MAX_GATES];
  logic [127:0] zone_row[MAX_GATES];
  int gate_cycle[MAX_GATES];
  int stop_cycle[MAX_GATES];
  int gates;
  int cycles;
  int first_bit;
  int span;
  bit clean;
  int erase_head;

  // Gate measurement
  int gate;
  int window;
  bit measuring;
  real square;
  real square_all;
  int instants;
  int slip_lead;
  int slips;
  real peak;
  int measured;
  int measured_all;
  int level_min;
  int level_max;
  int step_bit;
  real reader_diff;
  real reader_power;

  // Stream checks
  int cycle;
  longint instants_total;
  longint instants_before_gate;
  longint instants_before_stop;
  longint beats;
  longint fed_total;
  int start_marks;
  int stop_marks;
  int quiet;
  int failures;

  // Baud samples expected from the independent interpolator
  int expected0[$];
  int expected1[$];
  bit erased0[$];
  bit erased1[$];
  int erase_errors;
  int erased_count;
  bit comparing;

  // Window laid in the previous cycle, placed once the loop's offset is known
  bit laid_valid;
  int laid_count;
  longint laid_pos[LANES];
  int laid_word;
  int laid_gate;
  int laid_window;
  bit laid_comparing;
  bit laid_measuring;
  longint laid_phase;
  int compared;
  int mismatches;
  int largest;

  // Results
  string result_names[$];

  // Figures per point when the list names one for each case
  bit points;
  string point;
  real point_square[string];
  int point_count[string];
  real point_worst[string];
  int point_gates[string];
  int point_over[string];
  real result_rms[$];

  task automatic fail(input string text);
    $display("mk_itr_tb: FAIL %s", text);
    failures++;
  endtask

  // Read the generated files, skipping comment lines
  task automatic load_case();
    int fd;
    string line;
    int n;
    int g;
    logic [63:0] word0;
    logic [63:0] word1;

    fd = $fopen({case_name, ".samples"}, "r");
    if (fd == 0) $fatal(1, "mk_itr_tb: cannot open %s.samples", case_name);
    cycles = 0;
    gates  = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") begin
        if ($sscanf(
                line, "# cycles %d readers %d gate %d stop %d", n, n, gate_cycle[0], stop_cycle[0]
            ) == 4)
          gates = 1;
        if (gates < MAX_GATES && $sscanf(
                line, "# next gate %d stop %d", gate_cycle[gates], stop_cycle[gates]
            ) == 2)
          gates++;
        continue;
      end
      if (cycles >= MAX_CYCLES) $fatal(1, "mk_itr_tb: case longer than %0d cycles", MAX_CYCLES);
      word0 = '0;
      word1 = '0;
      if (READERS > 1) n = $sscanf(line, "%h %h", word0, word1);
      else n = $sscanf(line, "%h", word0);
      if (n < READERS) $fatal(1, "mk_itr_tb: short sample line %0d", cycles);
      samples[cycles][0] = word0;
      samples[cycles][1] = word1;

      // Flag about one sample in 32 as erased, from a fixed generator
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < LANES; l++) begin
          erase_seed = erase_seed * 32'd1664525 + 32'd1013904223;
          erasures[cycles][r][l] = (erase_seed[31:27] == 5'd0) && !clean;
        end
      end
      cycles++;
    end
    $fclose(fd);
    if (gates == 0) $fatal(1, "mk_itr_tb: no gate line in %s.samples", case_name);

    // Saturate and flag the first samples of every gate, as an asperity would
    for (g = 0; g < gates; g++) begin
      for (int i = 0; i < erase_head; i++) begin
        int cycle;
        cycle = gate_cycle[g] + i / LANES;
        for (int r = 0; r < 2; r++) begin
          samples[cycle][r][8*(i%LANES)+:8] = ASPERITY_SAMPLE;
          erasures[cycle][r][i%LANES] = 1'b1;
        end
      end
    end

    for (g = 0; g < gates; g++) begin
      fd = $fopen({case_name, g == 0 ? ".truth" : $sformatf(".truth%0d", g + 1)}, "r");
      if (fd == 0) $fatal(1, "mk_itr_tb: cannot open the truth of gate %0d", g);
      bits[g] = 0;
      while ($fgets(
          line, fd
      )) begin
        if (line.substr(0, 0) == "#") begin
          void'($sscanf(line, "# bits %d period %f", n, period[g]));
          continue;
        end
        if (bits[g] >= MAX_BITS) break;
        void'($sscanf(line, "%f", centre[g][bits[g]]));
        bits[g]++;
      end
      $fclose(fd);
    end

    fd = $fopen({case_name, ".zone"}, "r");
    if (fd == 0) $fatal(1, "mk_itr_tb: cannot open %s.zone", case_name);
    g = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) != "#" && g < MAX_GATES && $sscanf(line, "%h", zone_row[g]) == 1) g++;
    end
    $fclose(fd);
    if (g != gates) $fatal(1, "mk_itr_tb: %0d zone rows for %0d gates", g, gates);
    $display("mk_itr_tb: case %s, %0d cycles, %0d gate(s) from cycle %0d", case_name, cycles,
             gates, gate_cycle[0]);
  endtask

  // Interpolator coefficient from its defining formula, not the RTL table
  function automatic real interp_coef(input real frac, input int tap);
    real sum;
    real value;
    sum   = 0.0;
    value = 0.0;
    for (int i = 0; i < 6; i++) begin
      real d;
      real w;
      d = real'(i - 2) - frac;
      w = (d > -1.0e-9 && d < 1.0e-9) ? 1.0 : $sin(PI * d) / (PI * d);
      w = w * 0.5 * (1.0 + $cos(PI * d / 3.0));
      sum += w;
      if (i == tap) value = w;
    end
    return value / sum;
  endfunction

  // Conditioned sample at an index from the case's first word
  function automatic int sample_at(input int reader, input longint index);
    longint word;
    int lane;
    word = index >>> 3;
    lane = int'(index & 7);
    if (word < 0 || word >= cycles) return 0;
    return int'($signed(samples[word][reader][8*lane+:8]));
  endfunction

  // Baud sample at a position in a word, reader delay applied
  function automatic int baud_at(input int reader, input int word, input longint position,
                                 input logic [127:0] row);
    longint where;
    longint base;
    int phase;
    real sum;
    int y;
    where = position + 65536;
    if (reader == 1) where += longint'($signed(row[88:81])) * 131072;
    base  = where >>> FRAC_W;
    phase = int'((where >>> 17) & 31);
    sum   = 0.0;
    for (int t = 0; t < 6; t++)
    sum += real'(sample_at(
        reader, 8 * longint'(word) + base - 2 + t
    )) * interp_coef(
        real'(phase) / 32.0, t
    );
    y = $rtoi($floor(sum + 0.5));
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    return y;
  endfunction

  // Erasure flag of a baud sample, from the two samples around it
  function automatic bit erase_at(input int reader, input int word, input longint position,
                                  input logic [127:0] row);
    longint where;
    longint base;
    longint index;
    bit flag;
    where = position + 65536;
    if (reader == 1) where += longint'($signed(row[88:81])) * 131072;
    base = where >>> FRAC_W;
    flag = 1'b0;
    for (int t = 0; t < 2; t++) begin
      index = 8 * longint'(word) + base + t;
      if (index >= 0 && (index >>> 3) < cycles) flag |= erasures[index>>>3][reader][index&7];
    end
    return flag;
  endfunction

  // Start measuring a gate
  task automatic open_gate();
    square = 0.0;
    square_all = 0.0;
    instants = 0;
    slips = -1;
    peak = 0.0;
    measured = 0;
    measured_all = 0;
    level_min = 1000;
    level_max = -1;
    step_bit = -1;
    reader_diff = 0.0;
    reader_power = 0.0;
    window = 0;
  endtask

  // Report and check the gate just measured
  task automatic close_gate();
    real   rms;
    string name;
    rms  = (measured > 0) ? $sqrt(square / measured) : 1.0;
    name = (gates > 1) ? $sformatf("%s gate %0d", case_name, gate + 1) : case_name;
    $display("mk_itr_tb: %s step at bit %0d, elastic level %0d to %0d", name, step_bit, level_min,
             level_max);
    $display(
        "mk_itr_tb: %s rms %.2f%% over bits %0d to %0d (%0d instants), peak %.2f%%, whole gate %.2f%%, slips %0d",
        name, 100.0 * rms, first_bit, first_bit + span - 1, measured, 100.0 * peak, 100.0 * $sqrt
        (square_all / (measured_all > 0 ? measured_all : 1)), (slips < 0) ? 0 : slips);
    if (measured < span / 2) fail($sformatf("only %0d instants measured in %s", measured, name));
    if (points) begin
      if (!point_square.exists(point)) begin
        point_square[point] = 0.0;
        point_count[point]  = 0;
        point_worst[point]  = 0.0;
        point_gates[point]  = 0;
        point_over[point]   = 0;
      end
      point_square[point] += square;
      point_count[point] += measured;
      point_gates[point]++;
      if (rms > point_worst[point]) point_worst[point] = rms;
      if (rms >= TARGET) point_over[point]++;
    end
    if (rms >= TARGET) begin
      fail($sformatf("rms timing error above %.0f%% in %s", 100.0 * TARGET, name));
    end
    if (READERS > 1) begin
      $display("mk_itr_tb: reader 1 differs from reader 0 by %.1f%% of its power",
               100.0 * reader_diff / (reader_power > 0.0 ? reader_power : 1.0));
      if (reader_power == 0.0 || reader_diff > READER_LIMIT * reader_power)
        fail("reader 1 does not follow reader 0");
    end
    result_names.push_back(name);
    result_rms.push_back(rms);
  endtask

  // Place the previous window's instants, which take the loop's phase register
  // of the cycle they were laid in and of the cycle after
  task automatic place_laid();
    longint offset;
    if (!laid_valid) return;
    offset = laid_phase + longint'(dut.loop_phase);

    // Queue the expected baud samples from the first gate on
    if (laid_comparing) begin
      for (int j = 0; j < laid_count; j++) begin
        longint position;
        position = laid_pos[j] + offset;
        expected0.push_back(baud_at(0, laid_word, position, zone_row[laid_gate]));
        erased0.push_back(erase_at(0, laid_word, position, zone_row[laid_gate]));
        erased1.push_back((READERS > 1) ? erase_at(1, laid_word, position, zone_row[laid_gate]
                          ) : 1'b0);
        expected1.push_back((READERS > 1) ? baud_at(1, laid_word, position, zone_row[laid_gate]
                            ) : 0);
      end
    end

    // Score each instant against the nearest true bit centre
    if (laid_measuring) begin
      for (int j = 0; j < laid_count; j++) begin
        real t;
        real err;
        int  k;
        t = 8.0 * laid_window + real'(laid_pos[j] + offset) / real'(1 << FRAC_W);
        k = $rtoi((t - centre[laid_gate][0]) / period[laid_gate] + 0.5 + 1000.0) - 1000;
        if (k >= 0 && k < bits[laid_gate]) begin
          err = (t - centre[laid_gate][k]) / period[laid_gate];
          if (k >= first_bit) begin
            square_all += err * err;
            measured_all++;
          end
          if (k >= first_bit && k < first_bit + span) begin
            // Count a slip where the instant's index less its centre's changes
            if (slips < 0) slips = 0;
            else if (instants - k != slip_lead) slips++;
            slip_lead = instants - k;
            square += err * err;
            measured++;
            if (err > peak) peak = err;
            if (-err > peak) peak = -err;
          end
        end
        instants++;
      end
    end
  endtask

  // Follow the gates at the NCO and keep the window laid in this cycle
  task automatic score_instants();
    int count;
    int word;
    count = int'(dut.count);
    word  = cycle - LINE_DEPTH - 3;
    place_laid();

    // Check the delay line against the case
    if (word >= 0 && dut.window_r[0].data0 != samples[word][0])
      fail($sformatf("window of cycle %0d is not word %0d", cycle, word));

    // Follow the gates at the NCO
    if (dut.window_r[0].stop) begin
      measuring = 1'b0;
      instants_before_stop = instants_total;
    end
    if (dut.window_r[0].start) begin
      if (gate >= 0) close_gate();
      gate++;
      if (gate >= gates) $fatal(1, "mk_itr_tb: more gates at the NCO than in the case");
      open_gate();
      measuring = 1'b1;
      comparing = 1'b1;
      instants_before_gate = instants_total;
    end
    if (dut.est_step_valid && step_bit < 0) step_bit = int'(dut.bit_index);

    laid_valid = 1'b1;
    laid_count = count;
    for (int j = 0; j < LANES; j++) laid_pos[j] = longint'(dut.pos[j]);
    laid_word = word;
    laid_gate = gate;
    laid_window = window;
    laid_comparing = comparing;
    laid_measuring = measuring;
    laid_phase = longint'(dut.loop_phase);

    if (measuring) begin
      if ($test$plusargs("trace") && window % 4 == 0)
        $display(
            "mk_itr_tb: window %0d bit %0d freq %0d phase %0d error %0d count %0d",
            window,
            dut.bit_index,
            dut.loop_freq,
            dut.loop_phase,
            dut.u_track.error_r,
            count
        );
      window++;
    end
    instants_total += count;
  endtask

  // Check beats, markers and the samples held
  task automatic check_beats();
    int level;
    level = int'(dut.elastic_level);
    if (measuring && window > 4) begin
      if (level < level_min) level_min = level;
      if (level > level_max) level_max = level;
    end

    // Conserve every baud sample through the elastic buffer
    if (o_valid) beats++;
    if (longint'(level) + 8 * beats != fed_total)
      fail($sformatf("elastic holds %0d after %0d in and %0d beats", level, fed_total, beats));
    fed_total += longint'(dut.side_count_r[3]);

    if (!o_valid) begin
      quiet++;
      if (cycle > 60 && quiet > QUIET_LIMIT) $fatal(1, "mk_itr_tb: no beat for %0d cycles", quiet);
      return;
    end
    quiet = 0;

    // Check the markers
    if (o_mark.start) begin
      start_marks++;
      if (longint'(o_start_lane) != (instants_before_gate % 8))
        fail($sformatf("start lane %0d, expected %0d", o_start_lane, instants_before_gate % 8));
      if (o_mark.tag != 16'h5a3c + 16'(gate) || o_mark.set != 4'd3 + 4'(gate) ||
          o_mark.record != RECORD_W'(5 + gate))
        fail("start marker set, tag or record");
    end
    if (o_mark.stop) begin
      stop_marks++;
      if (longint'(o_stop_lane) != (instants_before_stop % 8))
        fail($sformatf("stop lane %0d, expected %0d", o_stop_lane, instants_before_stop % 8));
    end

    // Compare each baud sample with the independent interpolator
    if (o_mark.start || compared > 0) begin
      for (int j = (compared == 0) ? int'(o_start_lane) : 0; j < LANES; j++) begin
        int want[2];
        bit flag[2];
        if (expected0.size() == 0) begin
          fail("beat sample with nothing expected");
          break;
        end
        want[0] = expected0.pop_front();
        want[1] = expected1.pop_front();
        flag[0] = erased0.pop_front();
        flag[1] = erased1.pop_front();
        for (int r = 0; r < READERS; r++) begin
          int got;
          got = int'($signed(o_data[r][j]));
          if (o_erase[r][j]) erased_count++;
          if (o_erase[r][j] != flag[r]) begin
            erase_errors++;
            if (erase_errors <= 5)
              $display(
                  "mk_itr_tb: reader %0d baud sample %0d erasure %0b, expected %0b",
                  r,
                  compared,
                  o_erase[r][j],
                  flag[r]
              );
          end
          if (got - want[r] > largest) largest = got - want[r];
          if (want[r] - got > largest) largest = want[r] - got;
          if (got - want[r] > BAUD_TOLERANCE || want[r] - got > BAUD_TOLERANCE) begin
            mismatches++;
            if (mismatches <= 5)
              $display(
                  "mk_itr_tb: reader %0d baud sample %0d is %0d, expected %0d",
                  r,
                  compared,
                  got,
                  want[r]
              );
          end
        end
        compared++;
      end
    end

    // Compare the readers inside the gate
    if (READERS > 1 && measuring && window > 40) begin
      for (int j = 0; j < LANES; j++) begin
        real a;
        real b;
        a = real'($signed(o_data[0][j]));
        b = real'($signed(o_data[READERS-1][j]));
        reader_diff += (a - b) * (a - b);
        reader_power += a * a;
      end
    end
  endtask

  // Run one generated case from reset, or abandon it at a cycle
  task automatic run_case(input string name, input bit first_case, input int limit);
    case_name = name;
    load_case();
    open_gate();
    gate = -1;
    measuring = 1'b0;
    comparing = 1'b0;
    laid_valid = 1'b0;
    instants_total = 0;
    instants_before_gate = 0;
    instants_before_stop = 0;
    beats = 0;
    fed_total = 0;
    start_marks = 0;
    stop_marks = 0;
    quiet = 0;
    expected0.delete();
    expected1.delete();
    erased0.delete();
    erased1.delete();
    erase_errors = 0;
    erased_count = 0;
    compared = 0;
    mismatches = 0;
    largest = 0;

    // Reset in mid-traffic, except before the first case
    @(negedge i_clk);
    i_rst_n <= 1'b0;
    i_mark  <= '0;
    i_zrow  <= '0;
    repeat (first_case ? 4 : 3) @(negedge i_clk);
    i_rst_n <= 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle == limit) begin
        $display("mk_itr_tb: abandoning %s at cycle %0d inside the gate", name, cycle);
        return;
      end
      if (cycle != 0) @(negedge i_clk);

      // Broadcast each gate's rows, row 0 first, ahead of its first word
      i_zrow <= '0;
      for (int g = 0; g < gates; g++) begin
        int from;
        from = (gate_cycle[g] > 40) ? gate_cycle[g] - 40 : 0;
        if (cycle >= from && cycle < from + ZROWS) begin
          i_zrow.valid <= 1'b1;
          i_zrow.set   <= 4'd3 + 4'(g);
          i_zrow.index <= ZROW_IDX_W'(cycle - from);
          i_zrow.data  <= (cycle == from) ? zone_row[g] : {4{32'hdead_beef}};
        end
      end

      // Drive the word and its markers
      for (int r = 0; r < READERS; r++) begin
        i_data[r]  <= samples[cycle][r];
        i_erase[r] <= erasures[cycle][r];
      end
      i_mark <= '0;
      for (int g = 0; g < gates; g++) begin
        if (cycle == gate_cycle[g]) begin
          i_mark.start <= 1'b1;
          i_mark.set <= 4'd3 + 4'(g);
          i_mark.tag <= 16'h5a3c + 16'(g);
          i_mark.record <= RECORD_W'(5 + g);
        end
        if (cycle == stop_cycle[g]) i_mark.stop <= 1'b1;
      end

      @(posedge i_clk);
      #0.1;
      score_instants();
      check_beats();
      if (cycle % 1000 == 0)
        $display("mk_itr_tb: cycle %0d, beats %0d, level %0d", cycle, beats, dut.elastic_level);
    end

    // Close the case
    if (gate >= 0) close_gate();
    if (gate != gates - 1) fail($sformatf("%0d of %0d gates reached the NCO", gate + 1, gates));
    if (start_marks != gates) fail($sformatf("%0d start markers", start_marks));
    if (stop_marks != gates) fail($sformatf("%0d stop markers", stop_marks));
    $display("mk_itr_tb: %0d baud samples compared, largest difference %0d, %0d above %0d",
             compared, largest, mismatches, BAUD_TOLERANCE);
    if (mismatches != 0 || compared < span) fail("baud samples differ from the interpolator");
    $display("mk_itr_tb: %0d erased baud samples, %0d erasure flags wrong", erased_count,
             erase_errors);
    if (erase_errors != 0 || (erased_count == 0 && !clean))
      fail("erasure flags do not follow their samples");
  endtask

  initial begin
    string list;
    string line;
    int fd;
    int index;
    int abort;

    if (!$value$plusargs("first=%d", first_bit)) first_bit = 96;
    if (!$value$plusargs("span=%d", span)) span = 1024;
    if (!$value$plusargs("abort=%d", abort)) abort = 0;
    points = $test$plusargs("points");

    // Keep every erasure flag clear when asked, as in the acquisition target's channel
    clean  = $test$plusargs("clean");
    if (clean) $display("mk_itr_tb: erasure flags off");
    if (!$value$plusargs("erase_head=%d", erase_head)) erase_head = 0;
    if (erase_head > 0)
      $display("mk_itr_tb: first %0d samples of every gate saturated and erased", erase_head);
    failures = 0;
    i_data = '0;
    i_erase = '0;
    i_mark = '0;
    i_zrow = '0;

    // Run the listed cases, or the single case
    index = 0;
    if ($value$plusargs("list=%s", list)) begin
      fd = $fopen(list, "r");
      if (fd == 0) $fatal(1, "mk_itr_tb: cannot open %s", list);
      while ($fgets(
          line, fd
      )) begin
        string name;
        if (line.substr(0, 0) == "#" || $sscanf(line, "%s", name) != 1) continue;
        if ($sscanf(line, "%s %s", name, point) != 2) point = name;

        // Abandon the first case inside its gate to reset under traffic
        if (index == 0 && abort > 0) run_case(name, 1'b1, abort);
        run_case(name, index == 0 && abort == 0, 1 << 30);
        index++;
      end
      $fclose(fd);
    end else if ($value$plusargs("case=%s", case_name)) begin
      run_case(case_name, 1'b1, 1 << 30);
      index++;
    end
    if (index == 0) $fatal(1, "mk_itr_tb: no case given (+case=<prefix> or +list=<file>)");

    // Report every gate
    foreach (result_names[i]) begin
      string verdict;
      verdict = (result_rms[i] < TARGET) ? "pass" : "FAIL";
      $display("mk_itr_tb: result %s rms %.2f%% %s", result_names[i], 100.0 * result_rms[i],
               verdict);
    end

    // Summarize each point by its worst gate, with the pooled rms for reference
    foreach (point_square[key]) begin
      real rms;
      rms = $sqrt(point_square[key] / (point_count[key] > 0 ? point_count[key] : 1));
      $display(
          "mk_itr_tb: point %s worst gate %.2f%%, %0d of %0d gates over %.0f%%, pooled %.2f%% %s",
          key, 100.0 * point_worst[key], point_over[key], point_gates[key], 100.0 * TARGET,
          100.0 * rms, (point_over[key] == 0) ? "pass" : "FAIL");
    end
    if (failures != 0) $fatal(1, "mk_itr_tb: %0d check(s) failed", failures);
    $display("mk_itr_tb: PASS");
    $finish;
  end

  // Fail a hung run
  initial begin
    #(2 * 16 * MAX_CYCLES * 2);
    $fatal(1, "mk_itr_tb: watchdog expired");
  end

endmodule
