// Servo stream against the reference model

module mk_servo_model_tb;
  import mk_pkg::*;
  import mk_servo_pkg::*;

  localparam int MAX_CYCLES = 20000;
  localparam int MAX_GATES = 64;
  localparam int DRAIN_CYCLES = 400;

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
  string ready_mode;
  int hold_until;
  logic [63:0] samples[MAX_CYCLES];
  int cycles;
  logic [127:0] rows[2];
  int gates;
  int gate_start[MAX_GATES];
  int gate_stop[MAX_GATES];
  int gate_set[MAX_GATES];
  int gate_tag[MAX_GATES];

  // Model stream
  int expected;
  int expect_gate[MAX_GATES];
  int expect_first[MAX_GATES];
  logic [SERVO_W-1:0] expect_word[MAX_GATES][FRAME_WORDS];
  int expect_drops;
  int expect_misses;
  int expect_truncs;

  // Received stream
  int received;
  int word_index;
  int cycle = -4;
  int errors;
  int checks;

  task automatic check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      $display("mk_servo_model_tb: FAIL %s", text);
    end
  endtask

  // Read samples, zone rows and the model's stream
  task automatic load_case();
    int fd;
    string line;
    string key;
    logic [63:0] word;
    int n;
    fd = $fopen({case_name, ".samples"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_model_tb: cannot open %s.samples", case_name);
    cycles = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h", word) != 1)
        $fatal(1, "mk_servo_model_tb: bad sample line %0d", cycles);
      if (cycles >= MAX_CYCLES)
        $fatal(1, "mk_servo_model_tb: case longer than %0d cycles", MAX_CYCLES);
      samples[cycles] = word;
      cycles++;
    end
    $fclose(fd);

    fd = $fopen({case_name, ".zone"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_model_tb: cannot open %s.zone", case_name);
    n = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if (n < 2 && $sscanf(line, "%h", rows[n]) == 1) n++;
    end
    $fclose(fd);
    if (n != 2) $fatal(1, "mk_servo_model_tb: %s.zone needs two rows", case_name);

    fd = $fopen({case_name, ".expect"}, "r");
    if (fd == 0) $fatal(1, "mk_servo_model_tb: cannot open %s.expect", case_name);
    gates = 0;
    expected = 0;
    expect_drops = -1;
    while ($fgets(
        line, fd
    )) begin
      int index;
      int kind;
      int mark;
      int phase;
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "gate") begin
        if (gates >= MAX_GATES) $fatal(1, "mk_servo_model_tb: more than %0d gates", MAX_GATES);
        n = $sscanf(
            line,
            "gate %d %d %d %d %d %d %d %d",
            index,
            gate_start[gates],
            gate_stop[gates],
            gate_set[gates],
            gate_tag[gates],
            kind,
            mark,
            phase
        );
        if (n != 8 || index != gates) $fatal(1, "mk_servo_model_tb: bad gate line: %s", line);
        gates++;
      end else if (key == "frame") begin
        n = $sscanf(
            line,
            "frame %d %d %h %h %h %h %h %h",
            expect_gate[expected],
            expect_first[expected],
            expect_word[expected][0],
            expect_word[expected][1],
            expect_word[expected][2],
            expect_word[expected][3],
            expect_word[expected][4],
            expect_word[expected][5]
        );
        if (n != 8) $fatal(1, "mk_servo_model_tb: bad frame line: %s", line);
        expected++;
      end else if (key == "count") begin
        n = $sscanf(line, "count %d %d %d", expect_drops, expect_misses, expect_truncs);
        if (n != 3) $fatal(1, "mk_servo_model_tb: bad count line: %s", line);
      end else if (key != "end") begin
        $fatal(1, "mk_servo_model_tb: unknown line: %s", line);
      end
    end
    $fclose(fd);
    if (gates == 0 || expect_drops < 0)
      $fatal(1, "mk_servo_model_tb: %s.expect incomplete", case_name);
    $display("mk_servo_model_tb: case %s, %0d cycles, %0d gates, %0d frames expected, ready %s",
             case_name, cycles, gates, expected, ready_mode);
  endtask

  // Drive samples, gates and zone rows, cycle 0 being the reset rise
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
    for (int f = 0; f < gates; f++) begin
      if (cycle == gate_start[f]) begin
        i_start = 1'b1;
        i_set   = SET_W'(gate_set[f]);
        i_tag   = TAG_W'(gate_tag[f]);
      end
      if (cycle == gate_stop[f]) i_stop = 1'b1;

      // Broadcast rows 28 and 29 at words 19 and 20
      if (cycle == gate_start[f] + 19 || cycle == gate_start[f] + 20) begin
        i_zrow.valid = 1'b1;
        i_zrow.set = SET_W'(gate_set[f]);
        i_zrow.index = (cycle == gate_start[f] + 19) ? ZROW_IDX_W'(ZROW_SERVO) : ZROW_IDX_W'(ZROW_SERVO + 1);
        i_zrow.data = (cycle == gate_start[f] + 19) ? rows[0] : rows[1];
      end
    end
  end

  // Apply backpressure
  always_ff @(posedge i_clk) begin
    if (ready_mode == "random") i_ss_tready <= ($urandom % 3) != 0;
    else if (ready_mode == "hold") i_ss_tready <= (cycle + 1 >= hold_until);
    else i_ss_tready <= 1'b1;
  end

  // Compare every accepted word with the model
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index <= 0;
    end else if (o_ss_tvalid && i_ss_tready) begin
      if (received >= expected) begin
        check(1'b0, $sformatf(
              "word %h at cycle %0d beyond the %0d expected frames", o_ss_tdata, cycle, expected));
      end else begin
        check(o_ss_tdata == expect_word[received][word_index], $sformatf(
              "gate %0d word %0d is %h, model %h",
              expect_gate[received],
              word_index,
              o_ss_tdata,
              expect_word[received][word_index]
              ));
        if (word_index == 0 && expect_first[received] >= 0) begin
          check(cycle == expect_first[received], $sformatf(
                "gate %0d first word at cycle %0d, model %0d",
                expect_gate[received],
                cycle,
                expect_first[received]
                ));
        end
      end
      check(o_ss_tlast == (word_index == FRAME_WORDS - 1), $sformatf(
            "TLAST %0d on word %0d of frame %0d", o_ss_tlast, word_index, received));
      if (word_index == FRAME_WORDS - 1) begin
        $display("mk_servo_model_tb: frame %0d out at cycle %0d", received, cycle);
        word_index <= 0;
        received   <= received + 1;
      end else begin
        word_index <= word_index + 1;
      end
    end
  end

  // Hold the output while it is stalled
  logic [SERVO_W-1:0] stalled_data;
  logic stalled_last;
  logic stalled;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled <= 1'b0;
    end else begin
      if (stalled) begin
        check(o_ss_tvalid && o_ss_tdata == stalled_data && o_ss_tlast == stalled_last, $sformatf(
              "stalled word changed at cycle %0d", cycle));
      end
      stalled <= o_ss_tvalid && !i_ss_tready;
      stalled_data <= o_ss_tdata;
      stalled_last <= o_ss_tlast;
    end
  end

  initial begin
    int last_gate_end;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "mk_servo_model_tb: no +case=<prefix>");
    if (!$value$plusargs("ready=%s", ready_mode)) ready_mode = "always";
    if (!$value$plusargs("hold=%d", hold_until)) hold_until = 0;
    load_case();
    received = 0;
    errors   = 0;
    checks   = 0;

    // Leave reset at cycle 0
    i_rst_n  = 1'b0;
    wait (cycle == 0);
    #0.1 i_rst_n = 1'b1;
    last_gate_end = gate_stop[gates-1];
    if (cycles > last_gate_end) last_gate_end = cycles;
    if (hold_until > last_gate_end) last_gate_end = hold_until;
    wait (cycle >= last_gate_end + DRAIN_CYCLES);
    @(posedge i_clk);

    // Check frame count and counters
    check(received == expected, $sformatf("%0d frames out, model %0d", received, expected));
    check(o_drop_count == SERVO_COUNT_W'(expect_drops), $sformatf(
          "drop count %0d, model %0d", o_drop_count, expect_drops));
    check(o_miss_count == SERVO_COUNT_W'(expect_misses), $sformatf(
          "miss count %0d, model %0d", o_miss_count, expect_misses));
    check(o_trunc_count == SERVO_COUNT_W'(expect_truncs), $sformatf(
          "truncated count %0d, model %0d", o_trunc_count, expect_truncs));

    if (errors == 0 && checks > 0 && expected > 0) begin
      $display("mk_servo_model_tb: PASS %s, %0d checks, %0d frames", case_name, checks, received);
      $finish;
    end else begin
      $fatal(1, "mk_servo_model_tb: %0d of %0d checks failed, %0d frames expected", errors, checks,
             expected);
    end
  end

endmodule
