// Servo demodulator testbench

module mk_servo_tb;
  import mk_pkg::*;
  import mk_servo_pkg::*;

  localparam int MAX_CYCLES = 20000;
  localparam int MAX_FRAMES = 64;

  // Position error tolerance in units of (A - B) / (A + B), fixed before the first run
  localparam real PES_TOLERANCE = 0.03;

  // Spec frame timing: push latency after the frame's last word
  localparam int PUSH_LATENCY = RESULT_WORDS;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic signed [LANES-1:0][SAMPLE_W-1:0] i_x;
  logic i_start;
  logic i_stop;
  logic [SET_W-1:0] i_set;
  logic [TAG_W-1:0] i_tag;
  zrow_t i_zrow;
  logic o_ss_tvalid;
  logic i_ss_tready;
  logic [SERVO_W-1:0] o_ss_tdata;
  logic o_ss_tlast;
  logic [SERVO_COUNT_W-1:0] o_drop_count;
  logic [SERVO_COUNT_W-1:0] o_miss_count;
  logic [SERVO_COUNT_W-1:0] o_trunc_count;

  mk_servo #(
      .GATE_LAG (0),
      .STAMP_LAG(0),
      .FRAMES   (2)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_x          (i_x),
      .i_start      (i_start),
      .i_stop       (i_stop),
      .i_set        (i_set),
      .i_tag        (i_tag),
      .i_zrow       (i_zrow),
      .o_ss_tvalid  (o_ss_tvalid),
      .i_ss_tready  (i_ss_tready),
      .o_ss_tdata   (o_ss_tdata),
      .o_ss_tlast   (o_ss_tlast),
      .o_drop_count (o_drop_count),
      .o_miss_count (o_miss_count),
      .o_trunc_count(o_trunc_count)
  );

  always #1 i_clk = ~i_clk;

  // Case contents
  string case_name;
  logic [63:0] samples[MAX_CYCLES];
  int cycles;
  logic [127:0] rows[2];
  int frames;
  int gate_at[MAX_FRAMES];
  int stop_at[MAX_FRAMES];
  string kind[MAX_FRAMES];
  int track[MAX_FRAMES];
  int sector[MAX_FRAMES];
  int mark_word[MAX_FRAMES];
  real pes_true[MAX_FRAMES];
  real qpes_true[MAX_FRAMES];
  int slicer_wrong[MAX_FRAMES];
  int spiked[MAX_FRAMES];
  real pes_dft[MAX_FRAMES];
  real qpes_dft[MAX_FRAMES];

  // Run options
  int last_offset;
  string ready_mode;
  int hold_until;
  int reset_at;
  int rise_at;

  // Received frames
  logic [SERVO_W-1:0] words[MAX_FRAMES][FRAME_WORDS];
  int first_word_at[MAX_FRAMES];
  int received;
  int word_index;
  int cycle = -4;
  int errors;
  int checks;

  task automatic fail(input string text);
    errors++;
    $display("mk_servo_tb: FAIL %s", text);
  endtask

  task automatic check(input bit ok, input string text);
    checks++;
    if (!ok) fail(text);
  endtask

  // Read samples, truth and zone rows written by the generator
  task automatic load_case();
    int fd;
    string line;
    int n;
    logic [63:0] word;
    fd = $fopen({case_name, ".samples"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_tb: cannot open %s.samples", case_name);
    cycles = 0;
    while ($fgets(line, fd)) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "mk_servo_tb: bad sample line %0d", cycles);
      if (cycles >= MAX_CYCLES) $fatal(1, "mk_servo_tb: case longer than %0d cycles", MAX_CYCLES);
      samples[cycles] = word;
      cycles++;
    end
    $fclose(fd);

    fd = $fopen({case_name, ".truth"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_tb: cannot open %s.truth", case_name);
    frames = 0;
    while ($fgets(line, fd)) begin
      int f;
      string k;
      if (line.substr(0, 0) == "#") continue;
      if (frames >= MAX_FRAMES) $fatal(1, "mk_servo_tb: more than %0d frames", MAX_FRAMES);
      n = $sscanf(line, "%d %d %d %s %d %d %d %f %f %d %d %f %f", f, gate_at[frames],
                  stop_at[frames], k, track[frames], sector[frames], mark_word[frames],
                  pes_true[frames], qpes_true[frames], spiked[frames], slicer_wrong[frames],
                  pes_dft[frames], qpes_dft[frames]);
      if (n != 13) $fatal(1, "mk_servo_tb: bad truth line: %s", line);
      kind[frames] = k;
      frames++;
    end
    $fclose(fd);
    if (frames == 0) $fatal(1, "mk_servo_tb: no frame in %s.truth", case_name);

    fd = $fopen({case_name, ".zone"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_tb: cannot open %s.zone", case_name);
    n = 0;
    while ($fgets(line, fd)) begin
      if (line.substr(0, 0) == "#") continue;
      if (n < 2 && $sscanf(line, "%h", rows[n]) == 1) n++;
    end
    $fclose(fd);
    if (n != 2) $fatal(1, "mk_servo_tb: %s.zone needs two rows", case_name);

    // Find the frame's last word after the mark from the burst windows of row 29
    last_offset = 49;
    for (int x = 0; x < 4; x++) begin
      int window_end;
      window_end = int'(rows[1][16*x+:10]) + int'(rows[1][64+:8]) - 1;
      if (window_end > last_offset) last_offset = window_end;
    end
    $display("mk_servo_tb: case %s, %0d cycles, %0d gates, last word %0d after the mark", case_name,
             cycles, frames, last_offset);
  endtask

  // Drive samples, gates and zone rows from the case, cycle 0 being the reset rise
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  always_comb begin
    i_x = (cycle >= 0 && cycle < cycles) ? samples[cycle] : '0;
    i_start = 1'b0;
    i_stop = 1'b0;
    i_set = '0;
    i_tag = '0;
    i_zrow = '0;
    for (int f = 0; f < frames; f++) begin
      if (cycle == gate_at[f]) begin
        i_start = 1'b1;
        i_set = SET_W'(f);
        i_tag = TAG_W'(16'h5000 + f);
      end
      if (cycle == stop_at[f]) begin
        i_stop = 1'b1;
      end
      if (cycle == gate_at[f] + 19 || cycle == gate_at[f] + 20) begin
        i_zrow.valid = 1'b1;
        i_zrow.set = SET_W'(f);
        i_zrow.index = (cycle == gate_at[f] + 19) ? ZROW_IDX_W'(ZROW_SERVO) : ZROW_IDX_W'(ZROW_SERVO + 1);
        i_zrow.data = (cycle == gate_at[f] + 19) ? rows[0] : rows[1];
      end
    end
  end

  // Apply backpressure as asked
  always_ff @(posedge i_clk) begin
    if (ready_mode == "random") i_ss_tready <= ($urandom % 3) != 0;
    else if (ready_mode == "hold") i_ss_tready <= (cycle + 1 >= hold_until);
    else i_ss_tready <= 1'b1;
  end

  // Collect frames and check the stream rules
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index <= 0;
      // Reset acts from the cycle after it is first sampled
      if (o_ss_tvalid && cycle > -4 && cycle != reset_at) fail($sformatf("o_ss_tvalid high in reset at cycle %0d", cycle));
    end else if (o_ss_tvalid && i_ss_tready) begin
      if (received >= MAX_FRAMES) $fatal(1, "mk_servo_tb: too many frames");
      words[received][word_index] <= o_ss_tdata;
      if (word_index == 0) first_word_at[received] <= cycle;
      if (o_ss_tlast != (word_index == FRAME_WORDS - 1)) begin
        fail($sformatf("TLAST %0d on word %0d of frame %0d", o_ss_tlast, word_index, received));
      end
      if (word_index == FRAME_WORDS - 1) begin
        word_index <= 0;
        received <= received + 1;
        $display("mk_servo_tb: frame %0d out at cycle %0d", received, cycle);
      end else begin
        word_index <= word_index + 1;
      end
    end
  end

  // Spec time at which a frame is offered to the FIFO
  function automatic int push_at(input int f);
    return gate_at[f] + mark_word[f] + last_offset + PUSH_LATENCY;
  endfunction

  // A gate whose frame was not out before a mid-run reset is lost and not counted
  function automatic bit lost(input int f);
    return reset_at >= 0 && gate_at[f] <= rise_at && push_at(f) + FRAME_WORDS + 2 >= reset_at;
  endfunction

  // Predict which frames leave, from the spec's push time, the hold and the reset
  function automatic bit expect_out(input int f, input int first_held, input int last_held);
    if (kind[f] != "frame" || lost(f)) return 1'b0;
    return !(f >= first_held + 2 && f <= last_held);
  endfunction

  // Stamps count from the last reset rise
  function automatic int stamp_of(input int f);
    return gate_at[f] + mark_word[f] - ((reset_at >= 0 && gate_at[f] > rise_at) ? rise_at : 0);
  endfunction

  initial begin
    int first_held;
    int last_held;
    int expected[$];
    int misses;
    int truncs;
    int drops;

    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "mk_servo_tb: no +case=<prefix>");
    if (!$value$plusargs("ready=%s", ready_mode)) ready_mode = "always";
    if (!$value$plusargs("hold=%d", hold_until)) hold_until = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    rise_at = reset_at + 3;
    load_case();

    // Keep the reset clear of ambiguous instants
    if (reset_at >= 0) begin
      for (int f = 0; f < frames; f++) begin
        if (gate_at[f] >= reset_at && gate_at[f] <= rise_at) begin
          $fatal(1, "mk_servo_tb: gate %0d starts inside the reset", f);
        end
        if (push_at(f) + FRAME_WORDS + 2 >= reset_at - 12 && push_at(f) + FRAME_WORDS + 2 < reset_at) begin
          $fatal(1, "mk_servo_tb: reset too close to the end of frame %0d", f);
        end
      end
      $display("mk_servo_tb: reset in cycles %0d to %0d, rising in cycle %0d", reset_at,
               rise_at - 1, rise_at);
    end

    // Work out the frames a hold keeps back, with margin on both sides
    first_held = frames;
    last_held = -1;
    if (ready_mode == "hold") begin
      for (int f = 0; f < frames; f++) begin
        int push;
        push = push_at(f);
        if (kind[f] != "frame") continue;
        if (push < hold_until) begin
          if (first_held == frames) first_held = f;
          last_held = f;
          if (push + 40 > hold_until && f > first_held + 1) begin
            $fatal(1, "mk_servo_tb: hold ends too close to frame %0d", f);
          end
        end else if (push < hold_until + 40) begin
          $fatal(1, "mk_servo_tb: hold ends too close to frame %0d", f);
        end
      end
      $display("mk_servo_tb: stream held until cycle %0d, frames %0d to %0d offered meanwhile",
               hold_until, first_held, last_held);
    end

    misses = 0;
    truncs = 0;
    drops = 0;
    for (int f = 0; f < frames; f++) begin
      if (expect_out(f, first_held, last_held)) expected.push_back(f);
      else if (reset_at >= 0 && gate_at[f] <= rise_at) continue;
      else if (kind[f] == "nomark") misses++;
      else if (kind[f] == "short") truncs++;
      else drops++;
    end

    // Reset from a random state, then run the case
    received = 0;
    errors = 0;
    checks = 0;
    i_rst_n = 1'b0;
    wait (cycle == 0);
    #0.1 i_rst_n = 1'b1;

    // Reset again in mid-traffic when asked
    if (reset_at >= 0) begin
      wait (cycle == reset_at);
      #0.1 i_rst_n = 1'b0;
      wait (cycle == rise_at);
      #0.1 i_rst_n = 1'b1;
    end
    wait (cycle >= cycles + 200);
    @(posedge i_clk);

    // Compare each frame with the generator's values
    check(received == expected.size(),
          $sformatf("%0d frames out, %0d expected", received, expected.size()));
    for (int r = 0; r < received && r < expected.size(); r++) begin
      int f;
      real pes;
      real qpes;
      f = expected[r];
      pes = real'($signed(words[r][5][15:0])) / 16384.0;
      qpes = real'($signed(words[r][5][31:16])) / 16384.0;
      $display(
          "mk_servo_tb: frame %0d gate %0d track %0d/%0d sector %0d/%0d stamp %0d/%0d pes %.4f/%.4f qpes %.4f/%.4f",
          r, f, words[r][2][15:0], track[f], words[r][2][23:16], sector[f], words[r][1],
          stamp_of(f), pes, pes_true[f], qpes, qpes_true[f]);

      // Report an exact DFT of the same samples beside the true offset, not checked
      $display("mk_servo_tb: frame %0d exact DFT of the samples gives pes %.4f qpes %.4f", r,
               pes_dft[f], qpes_dft[f]);
      check(words[r][0] == {12'd0, 4'(f), 16'h5000 + 16'(f)}, $sformatf("gate %0d header %h", f,
                                                                       words[r][0]));
      check(words[r][1] == 32'(stamp_of(f)), $sformatf("gate %0d stamp", f));

      // An idle stream shows the first word two cycles after the frame is offered
      if (ready_mode == "always") begin
        check(first_word_at[r] == push_at(f) + 2, $sformatf(
              "gate %0d first word at cycle %0d, expected %0d", f, first_word_at[r], push_at(f) + 2
              ));
      end
      check(words[r][2] == {8'd0, 8'(sector[f]), 16'(track[f])}, $sformatf(
            "gate %0d track and sector", f));
      check(pes - pes_true[f] <= PES_TOLERANCE && pes_true[f] - pes <= PES_TOLERANCE,
            $sformatf("gate %0d PES %.4f against %.4f", f, pes, pes_true[f]));
      check(qpes - qpes_true[f] <= PES_TOLERANCE && qpes_true[f] - qpes <= PES_TOLERANCE,
            $sformatf("gate %0d QPES %.4f against %.4f", f, qpes, qpes_true[f]));
    end

    // Injected spikes must defeat a plain slicer, or the case proves nothing
    for (int f = 0; f < frames; f++) begin
      if (spiked[f] == 0) continue;
      check(slicer_wrong[f] == spiked[f], $sformatf(
            "gate %0d: %0d of %0d spikes defeat a slicer", f, slicer_wrong[f], spiked[f]));
    end

    // Check the counters
    check(o_miss_count == SERVO_COUNT_W'(misses), $sformatf(
          "miss count %0d, expected %0d", o_miss_count, misses));
    check(o_trunc_count == SERVO_COUNT_W'(truncs), $sformatf(
          "truncated count %0d, expected %0d", o_trunc_count, truncs));
    check(o_drop_count == SERVO_COUNT_W'(drops), $sformatf(
          "drop count %0d, expected %0d", o_drop_count, drops));

    if (errors == 0 && checks > 0) begin
      $display("mk_servo_tb: PASS %s, %0d checks, %0d frames", case_name, checks, received);
      $finish;
    end else begin
      $fatal(1, "mk_servo_tb: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
