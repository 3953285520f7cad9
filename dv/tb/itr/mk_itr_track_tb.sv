// Tracking path testbench

module mk_itr_track_tb;
  import mk_pkg::*;
  import mk_itr_pkg::*;

  localparam int CYCLES = 40000;
  localparam int RESET_AT = 17000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam longint FREQ_GUARD = 64'sd1 <<< 18;

  logic                                                   i_clk = 1'b0;
  logic                                                   i_rst_n = 1'b0;
  logic        [            1:0][LANES-1:0][SAMPLE_W-1:0] i_data = '0;
  logic                                                   i_both = 1'b0;
  logic        [OUT_COUNT_W-1:0]                          i_count = '0;
  logic        [      LANES-1:0]                          i_track = '0;
  logic signed [            7:0]                          i_tap = '0;
  logic                                                   i_threshold_load = 1'b0;
  logic        [            7:0]                          i_threshold = '0;
  logic        [   WEIGHT_W-1:0]                          i_weight0 = '0;
  logic        [   WEIGHT_W-1:0]                          i_weight1 = '0;
  logic        [     GAIN_W-1:0]                          i_kp = 5'd12;
  logic        [     GAIN_W-1:0]                          i_ki = 5'd24;
  logic        [GAIN_FRAC_W-1:0]                          i_kp_frac = '0;
  logic        [GAIN_FRAC_W-1:0]                          i_ki_frac = '0;
  logic                                                   i_acquire = 1'b0;
  logic        [     GAIN_W-1:0]                          i_kp_acq = 5'd10;
  logic        [     GAIN_W-1:0]                          i_ki_acq = 5'd20;
  logic        [GAIN_FRAC_W-1:0]                          i_kp_acq_frac = '0;
  logic        [GAIN_FRAC_W-1:0]                          i_ki_acq_frac = '0;
  logic                                                   i_clear = 1'b0;
  logic                                                   i_load = 1'b0;
  logic signed [     FREQ_W-1:0]                          i_load_value = '0;
  logic signed [     FREQ_W-1:0]                          o_freq;
  logic signed [       MU_W-1:0]                          o_phase;

  mk_itr_track #(
      .READERS(2)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_data          (i_data),
      .i_count         (i_count),
      .i_track         (i_track),
      .i_both          (i_both),
      .i_tap           (i_tap),
      .i_threshold_load(i_threshold_load),
      .i_threshold     (i_threshold),
      .i_weight0       (i_weight0),
      .i_weight1       (i_weight1),
      .i_kp            (i_kp),
      .i_kp_frac       (i_kp_frac),
      .i_ki            (i_ki),
      .i_ki_frac       (i_ki_frac),
      .i_acquire       (i_acquire),
      .i_kp_acq        (i_kp_acq),
      .i_kp_acq_frac   (i_kp_acq_frac),
      .i_ki_acq        (i_ki_acq),
      .i_ki_acq_frac   (i_ki_acq_frac),
      .i_clear         (i_clear),
      .i_load          (i_load),
      .i_load_value    (i_load_value),
      .o_freq          (o_freq),
      .o_phase         (o_phase)
  );

  always #1 i_clk = !i_clk;

  // Model of the loop, one sample stream across windows
  typedef struct {
    longint z;
    int d;
    bit tracked;
  } centre_t;

  longint hist_x[2][2];
  bit hist_t[2];
  centre_t pending[2][$];
  centre_t last[2];
  int both_cycles = 0;
  int combined_cycles = 0;
  longint error_m;
  longint freq_m;
  longint phase_m;
  int threshold_m;
  bit acquire_pending;
  bit acquire_error;
  int acquire_phases = 0;
  int acquire_freqs = 0;

  int cycle = 0;
  int checked = 0;
  int errors = 0;
  int counted_terms = 0;
  int busy_cycles = 0;
  int lane0_terms = 0;
  int clears = 0;
  int loads = 0;
  bit seen_reset = 1'b0;
  int unsigned seed = 32'd20261220;

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  function automatic longint wrap(longint value, int width);
    longint mask;
    mask  = (64'sd1 <<< width) - 1;
    value = value & mask;
    if (value >= (64'sd1 <<< (width - 1))) value = value - (64'sd1 <<< width);
    return value;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint high;
    high = (64'sd1 <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint gain_step(longint error, int shift, int fraction);
    longint wide;
    longint round;
    wide  = (error * (4 + fraction)) <<< FRAC_W;
    round = 64'sd1 <<< (shift + 1);
    return (wide + round) >>> (shift + 2);
  endfunction

  // Combined stream of the short path when the zone sets a weight
  function automatic bit combining();
    return i_both && (i_weight0 != 0 || i_weight1 != 0);
  endfunction

  function automatic longint weighted(longint x0, longint x1);
    longint w0;
    longint w1;
    w0 = (i_weight0 > 4) ? 4 : longint'(i_weight0);
    w1 = (i_weight1 > 4) ? 4 : longint'(i_weight1);
    return (w0 * x0 + w1 * x1 + 2) >>> 2;
  endfunction

  function automatic int slice(longint z, int threshold);
    if (z > threshold) return 1;
    if (z < -threshold) return -1;
    return 0;
  endfunction

  // Step the model on one clock edge, last stage first
  task automatic model_edge();
    centre_t fresh[2][$];
    longint  sum;

    // Slice, form the Mueller-Muller terms and scale the phase at once
    sum = 0;
    if (!i_rst_n) begin
      last[0].tracked = 1'b0;
      last[1].tracked = 1'b0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        for (int k = 0; k < pending[r].size(); k++) begin
          centre_t previous;
          pending[r][k].d = slice(pending[r][k].z, threshold_m);
          previous = (k == 0) ? last[r] : pending[r][k-1];
          if (pending[r][k].tracked && previous.tracked && (r == 0 || (i_both && !combining()))) begin
            sum += pending[r][k].z * previous.d - previous.z * pending[r][k].d;
            counted_terms++;
            if (k == 0) lane0_terms++;
          end
        end
        if (pending[r].size() != 0) last[r] = pending[r][pending[r].size()-1];
      end
      if (i_both) both_cycles++;
      if (combining()) combined_cycles++;
      sum = wrap(sum, ERROR_W);
    end

    // Integrate the registered error a cycle later
    if (!i_rst_n || i_clear) begin
      freq_m  = 0;
      phase_m = 0;
      error_m = 0;
    end else begin
      if (acquire_pending) begin
        phase_m = saturate(gain_step(sum, int'(i_kp_acq), int'(i_kp_acq_frac)), $bits(o_phase));
        if (sum != 0) acquire_phases++;
      end else begin
        phase_m = saturate(gain_step(sum, int'(i_kp), int'(i_kp_frac)), $bits(o_phase));
      end
      if (i_load) freq_m = i_load_value;
      else if (acquire_error) begin
        freq_m = saturate(freq_m + gain_step(error_m, int'(i_ki_acq), int'(i_ki_acq_frac)), FREQ_W);
        if (error_m != 0) acquire_freqs++;
      end else begin
        freq_m = saturate(freq_m + gain_step(error_m, int'(i_ki), int'(i_ki_frac)), FREQ_W);
      end
      error_m = sum;
    end

    // Carry each window's acquisition flag to its error and to the registered error
    if (!i_rst_n) begin
      acquire_error   = 1'b0;
      acquire_pending = 1'b0;
    end else begin
      acquire_error   = acquire_pending;
      acquire_pending = i_acquire;
    end

    // Load the slicer threshold after this edge's decisions
    if (!i_rst_n) threshold_m = 0;
    else if (i_threshold_load) threshold_m = int'(i_threshold);

    // Filter each new sample's predecessor
    for (int r = 0; r < 2; r++) fresh[r].delete();
    if (!i_rst_n) begin
      hist_t = '{1'b0, 1'b0};
    end else begin
      for (int j = 0; j < int'(i_count); j++) begin
        for (int r = 0; r < 2; r++) begin
          centre_t c;
          longint  x;
          x = longint'($signed(i_data[r][j]));
          if (r == 0 && combining()) x = weighted(x, longint'($signed(i_data[1][j])));
          c.z = hist_x[r][1] + ((longint'(i_tap) * (hist_x[r][0] + x) + 32) >>> 6);
          c.d = 0;
          c.tracked = hist_t[0] && hist_t[1] && i_track[j];
          fresh[r].push_back(c);
          hist_x[r][0] = hist_x[r][1];
          hist_x[r][1] = x;
        end
        hist_t[0] = hist_t[1];
        hist_t[1] = i_track[j];
      end
    end
    pending[0] = fresh[0];
    pending[1] = fresh[1];
  endtask

  // Draw the next cycle's inputs
  task automatic drive();
    int unsigned r;
    bit in_reset;
    in_reset = (cycle < 3) || (cycle >= RESET_AT && cycle < RESET_AT + 2);
    i_rst_n <= !in_reset;

    // Window count and samples, none counted in reset
    r = next_random() % 100;
    if (in_reset || r < 3) i_count <= '0;
    else if (r < 6) i_count <= OUT_COUNT_W'(1);
    else if (r < 50) i_count <= OUT_COUNT_W'(LANES);
    else i_count <= OUT_COUNT_W'(2 + next_random() % (LANES - 2));
    for (int r = 0; r < 2; r++) begin
      for (int j = 0; j < LANES; j++) i_data[r][j] <= SAMPLE_W'(next_random());
    end
    if (next_random() % 100 < 80) i_track <= '1;
    else i_track <= LANES'(next_random());

    // Zone fields, each changed on its own schedule
    if (cycle % 211 == 0) i_tap <= 8'(next_random());
    if (cycle % 157 == 0) i_threshold <= 8'(next_random() % 120);
    i_threshold_load <= (cycle % 157 == 7);
    if (cycle % 331 == 0) i_both <= next_random() % 2 == 0;
    if (cycle % 241 == 0) begin
      if (next_random() % 2 == 0) begin
        i_weight0 <= '0;
        i_weight1 <= '0;
      end else begin
        i_weight0 <= WEIGHT_W'(next_random());
        i_weight1 <= WEIGHT_W'(next_random());
      end
    end
    if (cycle % 293 == 0) begin
      i_kp <= GAIN_W'(11 + next_random() % 4);
      i_ki <= GAIN_W'(18 + next_random() % 9);
      i_kp_frac <= GAIN_FRAC_W'(next_random());
      i_ki_frac <= GAIN_FRAC_W'(next_random());
    end
    if (cycle % 173 == 0) begin
      i_kp_acq <= GAIN_W'(9 + next_random() % 4);
      i_ki_acq <= GAIN_W'(16 + next_random() % 9);
      i_kp_acq_frac <= GAIN_FRAC_W'(next_random());
      i_ki_acq_frac <= GAIN_FRAC_W'(next_random());
    end

    // Acquisition flag in runs, as after a step, with single windows between
    if (next_random() % 100 < 4) i_acquire <= !i_acquire;
    else if (next_random() % 100 < 3) i_acquire <= next_random() % 2 == 0;

    // Clear or load the integrator, and clear it before it nears the range limit
    r = next_random() % 1000;
    i_clear <= (r < 2) || freq_m > FREQ_GUARD || freq_m < -FREQ_GUARD;
    i_load <= (r >= 2 && r < 5);
    i_load_value <= FREQ_W'(longint'(next_random() % (2 ** 19)) - (2 ** 18));
  endtask

  initial begin
    hist_x = '{'{0, 0}, '{0, 0}};
    hist_t = '{1'b0, 1'b0};
    last[0] = '{z: 0, d: 0, tracked: 1'b0};
    last[1] = '{z: 0, d: 0, tracked: 1'b0};
    error_m = 0;
    freq_m = 0;
    phase_m = 0;
    threshold_m = 0;
    acquire_pending = 1'b0;
    acquire_error = 1'b0;
    $display("mk_itr_track_tb: %0d cycles, reset again at cycle %0d", CYCLES, RESET_AT);
    drive();

    while (cycle < CYCLES) begin
      @(posedge i_clk);
      if (!i_rst_n) seen_reset = 1'b1;
      if (i_clear) clears++;
      if (i_load) loads++;
      model_edge();
      cycle++;
      drive();

      // Compare the registered outputs after the edge
      #0.5;
      if (seen_reset) begin
        checked++;
        if (error_m != 0) busy_cycles++;
        if (longint'(o_freq) != freq_m || longint'(o_phase) != phase_m) begin
          errors++;
          if (errors <= 10)
            $display(
                "mk_itr_track_tb: cycle %0d freq %0d phase %0d, expected %0d and %0d",
                cycle,
                o_freq,
                o_phase,
                freq_m,
                phase_m
            );
        end
      end
      if (cycle % 10000 == 0)
        $display(
            "mk_itr_track_tb: cycle %0d, %0d terms counted, %0d mismatches",
            cycle,
            counted_terms,
            errors
        );
    end

    $display(
        "mk_itr_track_tb: %0d cycles compared, %0d with an error, %0d terms (%0d across windows), %0d clears, %0d loads",
        checked, busy_cycles, counted_terms, lane0_terms, clears, loads);
    if (errors != 0) $fatal(1, "mk_itr_track_tb: FAIL %0d cycles differ from the model", errors);
    $display("mk_itr_track_tb: %0d cycles summed both readers, %0d of them combined", both_cycles,
             combined_cycles);
    $display("mk_itr_track_tb: %0d phase and %0d frequency updates with the acquisition gains",
             acquire_phases, acquire_freqs);
    if (checked < CYCLES - 10 || busy_cycles < CYCLES / 2 || lane0_terms < CYCLES / 4 || loads == 0 ||
        both_cycles < CYCLES / 4 || both_cycles > 3 * CYCLES / 4 || combined_cycles < CYCLES / 10 ||
        combined_cycles > both_cycles - CYCLES / 10 || acquire_phases < CYCLES / 4 ||
        acquire_phases > 3 * CYCLES / 4 || acquire_freqs < CYCLES / 4)
      $fatal(1, "mk_itr_track_tb: FAIL stimulus too weak to judge the loop");
    $display("mk_itr_track_tb: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge i_clk);
    $fatal(1, "mk_itr_track_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
