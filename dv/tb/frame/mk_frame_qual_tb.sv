// Framing preamble qualification testbench

module mk_frame_qual_tb;
  import mk_pkg::*;
  import mk_frame_pkg::*;

  // A 4-bit SM1 that the clean 2T preamble holds every four bits, searched from position 0
  localparam int SM1_LEN = 4;
  localparam logic [31:0] SM1 = 32'h0000_0003;
  localparam int SYNC_LEN = 4000;
  localparam int DIRECTED = 15;
  localparam int RANDOM = 60;
  localparam int GATES = DIRECTED + RANDOM;
  localparam int MAX_BEATS = 48;
  localparam int MAX_BITS = MAX_BEATS * LANES;
  localparam int LATENCY = 5;
  localparam int WATCHDOG = 20000;

  typedef struct {
    string name;
    int breaks_allowed;
    int ext;
    int beats;
    int idle_before;
    int gaps;
    logic brk[MAX_BITS];
    // Expected results
    int qual_beat;
    int sync_pos;
    logic first_beat;
  } gate_t;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          i_valid = 1'b0;
  logic  [   LANES-1:0][ EQ_W-1:0]               i_y = '0;
  logic  [   LANES-1:0]                          i_bits = '0;
  logic  [   LANES-1:0]                          i_erase = '0;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] i_x = '0;
  mark_t                                         i_mark = '0;
  zrow_t                                         i_zrow = '0;
  logic                                          o_valid;
  logic                                          o_first;
  logic                                          o_last;
  logic  [   LANES-1:0][ EQ_W-1:0]               o_y;
  logic  [   LANES-1:0]                          o_erase;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] o_x;
  logic                                          o_sync;
  logic                                          o_nosync;
  logic                                          o_trunc;
  logic                                          o_done;
  logic  [   TAG_W-1:0]                          o_tag;
  logic  [RECORD_W-1:0]                          o_record;

  mk_frame #(
      .READERS(1)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (i_valid),
      .i_y      (i_y),
      .i_bits   (i_bits),
      .i_erase  (i_erase),
      .i_x      (i_x),
      .i_mark   (i_mark),
      .i_zrow   (i_zrow),
      .i_code_mb(LAYER_W'(17)),
      .o_valid  (o_valid),
      .o_first  (o_first),
      .o_last   (o_last),
      .o_y      (o_y),
      .o_erase  (o_erase),
      .o_x      (o_x),
      .o_sync   (o_sync),
      .o_nosync (o_nosync),
      .o_trunc  (o_trunc),
      .o_done   (o_done),
      .o_tag    (o_tag),
      .o_record (o_record)
  );

  always #1 clk = ~clk;

  gate_t gates[GATES];
  logic bits[GATES][MAX_BITS];
  logic [LANES-1:0] idle_bits[GATES][3];
  int start_cycle[GATES][MAX_BEATS];
  int cycle = 0;
  int errors = 0;
  int unsigned seed = 32'd7301;

  // Results seen at the outputs
  int seen_sync[GATES];
  int seen_sync_cycle[GATES];
  int seen_nosync[GATES];
  int seen_nosync_cycle[GATES];
  int seen_trunc[GATES];
  int seen_first[GATES];
  int seen_first_y[GATES];
  int seen_beats[GATES];
  int open_gate = -1;

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(int g);
    return TAG_W'(16'h4000 + g);
  endfunction

  // Fill a directed gate from its list of break positions
  task automatic directed(int g, string name, int breaks_allowed, int ext, int beats,
                          int idle_before, int gaps, int list[$]);
    gates[g].name = name;
    gates[g].breaks_allowed = breaks_allowed;
    gates[g].ext = ext;
    gates[g].beats = beats;
    gates[g].idle_before = idle_before;
    gates[g].gaps = gaps;
    for (int p = 0; p < MAX_BITS; p++) gates[g].brk[p] = 1'b0;
    foreach (list[i]) gates[g].brk[list[i]] = 1'b1;
  endtask

  // Draw a gate with random fields, a random break density and random gaps
  task automatic random_gate(int g);
    int density;
    int burst_end;
    gates[g].name = "random";
    gates[g].breaks_allowed = (next_random() % 4 == 0) ? next_random() % 16 : next_random() % 5;
    gates[g].ext = next_random() % 32;
    gates[g].beats = 24 + next_random() % (MAX_BEATS - 24);
    gates[g].idle_before = (next_random() % 3 == 0) ? next_random() % 3 : 0;
    gates[g].gaps = (next_random() % 4 == 0) ? 1 : 0;
    density = 2 + next_random() % 30;
    burst_end = next_random() % (gates[g].beats * LANES);
    for (int p = 0; p < MAX_BITS; p++) begin
      gates[g].brk[p] = (p < burst_end) ? (next_random() % density == 0) :
          (next_random() % 64 == 0);
    end
  endtask

  // Breaks in the window of w bits ending at p
  function automatic int window_breaks(int g, int p, int w);
    int count = 0;
    for (int q = p - w + 1; q <= p; q++) if (gates[g].brk[q]) count++;
    return count;
  endfunction

  // Expected first qualified beat under the window rule, or -1
  function automatic int qualified_beat(int g);
    int w;
    w = QUAL_BITS + gates[g].ext;
    for (int p = w - 1; p < (gates[g].beats - 1) * LANES; p++)
    if (window_breaks(g, p, w) <= gates[g].breaks_allowed) return p / LANES + 1;
    return -1;
  endfunction

  // Expected first qualified beat under a run of 32 bits with no break, or -1
  function automatic int run_beat(int g);
    int run = 0;
    for (int p = 0; p < (gates[g].beats - 1) * LANES; p++) begin
      run = gates[g].brk[p] ? 0 : run + 1;
      if (run >= QUAL_BITS) return p / LANES + 1;
    end
    return -1;
  endfunction

  // Whether SM1 ends at some position of beat b
  function automatic logic match_in_beat(int g, int b);
    for (int p = b * LANES; p < b * LANES + LANES; p++) begin
      logic match = p >= SM1_LEN - 1;
      for (int i = 0; i < SM1_LEN; i++) if (p >= SM1_LEN - 1 && bits[g][p-SM1_LEN+1+i] != SM1[i]) match = 1'b0;
      if (match) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected SM1 match position, searched from the qualified beat up to the stop beat
  function automatic int sync_position(int g, int from_beat);
    if (from_beat < 0) return -1;
    for (int p = from_beat * LANES; p < (gates[g].beats - 1) * LANES; p++) begin
      logic match = 1'b1;
      for (int i = 0; i < SM1_LEN; i++) if (bits[g][p-SM1_LEN+1+i] != SM1[i]) match = 1'b0;
      if (p >= SM1_LEN - 1 && match) return p;
    end
    return -1;
  endfunction

  // Turn the break list into bits, each one equal to or unlike the bit two before
  task automatic make_bits(int g, logic before2, logic before1);
    for (int p = 0; p < gates[g].beats * LANES; p++) begin
      logic earlier;
      earlier = (p == 0) ? before2 : (p == 1) ? before1 : bits[g][p-2];
      if (p >= (gates[g].beats - 1) * LANES) bits[g][p] = 1'(next_random() % 2);
      else bits[g][p] = gates[g].brk[p] ? earlier : !earlier;
    end
  endtask

  function automatic logic [ZROW_W-1:0] frame_row();
    logic [ZROW_W-1:0] row = '0;
    row[21:16] = SM1_LEN;
    row[63:32] = SM1;
    return row;
  endfunction

  function automatic logic [ZROW_W-1:0] marks_row(int g);
    logic [ZROW_W-1:0] row = '0;
    row[5:0] = 6'd8;
    row[95:80] = SYNC_LEN;
    row[115:112] = 4'(gates[g].breaks_allowed);
    row[124:120] = 5'(gates[g].ext);
    return row;
  endfunction

  task automatic write_row(int index, logic [ZROW_W-1:0] data);
    i_zrow <= '{valid: 1'b1, set: 4'd3, index: ZROW_IDX_W'(index), data: data};
  endtask

  // Present one beat, with the rows of the next gate on beats 1 and 2
  task automatic present(int g, int b, logic [LANES-1:0] beat_bits);
    mark_t mark;
    mark = '{
        start: b == 0,
        stop: b == gates[g].beats - 1,
        prior_stop: 1'b0,
        set: 4'd3,
        tag: tag_of(g),
        record: 5'(g)
    };
    i_valid <= 1'b1;
    i_mark  <= (b == 0 || b == gates[g].beats - 1) ? mark : '0;
    i_bits  <= beat_bits;
    for (int l = 0; l < LANES; l++) i_y[l] <= EQ_W'(LANES * b + l);
    if (b == 1 && g + 1 < GATES) write_row(ZROW_MARKS, marks_row(g + 1));
    else i_zrow <= '0;
    start_cycle[g][b] = cycle;
    @(posedge clk);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Collect events and codeword beats per gate, sampled at the edge that ends their cycle
  always @(posedge clk) begin
    if (rst_n) begin
      int g;
      g = int'(o_tag) - 16'h4000;
      if ((o_sync || o_nosync || o_trunc) && (g < 0 || g >= GATES)) begin
        $display("mk_frame_qual_tb: event with unknown tag %h", o_tag);
        errors++;
      end else begin
        if (o_sync) begin
          seen_sync[g]++;
          seen_sync_cycle[g] = cycle - 1;
          open_gate = g;
        end
        if (o_nosync) begin
          seen_nosync[g]++;
          seen_nosync_cycle[g] = cycle - 1;
        end
        if (o_trunc) begin
          seen_trunc[g]++;
          open_gate = -1;
        end
      end
      if (o_valid && open_gate >= 0 && !o_trunc) begin
        if (o_first) begin
          seen_first[open_gate]++;
          seen_first_y[open_gate] = int'(o_y[0]);
          seen_beats[open_gate] = 0;
        end
        for (int l = 0; l < LANES; l++) begin
          if (o_y[l] != EQ_W'(seen_first_y[open_gate] + LANES * seen_beats[open_gate] + l)) begin
            $display("mk_frame_qual_tb: gate %0d codeword beat %0d lane %0d is %0d", open_gate,
                     seen_beats[open_gate], l, o_y[l]);
            errors++;
          end
        end
        seen_beats[open_gate]++;
      end
    end
  end

  // Compare one gate's events with the expected ones
  task automatic check_gate(int g);
    int stop_cycle;
    string what;
    stop_cycle = start_cycle[g][gates[g].beats-1];
    what = $sformatf("gate %0d (%s, %0d breaks in %0d bits)", g, gates[g].name,
                     gates[g].breaks_allowed, QUAL_BITS + gates[g].ext);
    if (gates[g].sync_pos >= 0) begin
      int match_beat;
      match_beat = gates[g].sync_pos / LANES;
      if (seen_sync[g] != 1 || seen_nosync[g] != 0 || seen_trunc[g] != 1) begin
        $display("mk_frame_qual_tb: %s: %0d sync, %0d no-sync, %0d trunc events", what,
                 seen_sync[g], seen_nosync[g], seen_trunc[g]);
        errors++;
      end else if (seen_sync_cycle[g] != start_cycle[g][match_beat] + LATENCY) begin
        $display("mk_frame_qual_tb: %s: sync %0d cycles after beat %0d, expected %0d", what,
                 seen_sync_cycle[g] - start_cycle[g][match_beat], match_beat, LATENCY);
        errors++;
      end
      if (gates[g].first_beat && (seen_first[g] != 1 ||
          seen_first_y[g] != (gates[g].sync_pos + 1) % (1 << EQ_W))) begin
        $display("mk_frame_qual_tb: %s: %0d first beats from %0d, expected one from %0d", what,
                 seen_first[g], seen_first_y[g], gates[g].sync_pos + 1);
        errors++;
      end
    end else begin
      if (seen_sync[g] != 0 || seen_nosync[g] != 1 || seen_trunc[g] != 0) begin
        $display("mk_frame_qual_tb: %s: %0d sync, %0d no-sync, %0d trunc events, expected no sync",
                 what, seen_sync[g], seen_nosync[g], seen_trunc[g]);
        errors++;
      end else if (seen_nosync_cycle[g] != stop_cycle + LATENCY) begin
        $display("mk_frame_qual_tb: %s: no sync %0d cycles after the stop beat", what,
                 seen_nosync_cycle[g] - stop_cycle);
        errors++;
      end
    end
  endtask

  initial begin
    int q[$];
    logic before2;
    logic before1;
    int sharp;

    // Build the directed gates
    directed(0, "first gate after reset, no break", 0, 0, 20, 0, 0, q);
    q = '{31, 70};
    directed(1, "default fields, run restarts", 0, 0, 24, 0, 0, q);
    q = '{7};
    directed(2, "one break, tolerance 2", 2, 0, 20, 0, 0, q);
    q = '{7, 20};
    directed(3, "two breaks, tolerance 2", 2, 0, 20, 0, 0, q);
    q = '{7, 20, 29};
    directed(4, "three breaks, tolerance 2", 2, 0, 20, 0, 0, q);
    q = '{0, 31};
    directed(5, "breaks on both edges of the first window", 2, 0, 20, 0, 0, q);
    q = '{0, 15, 31};
    directed(6, "edge breaks above the tolerance", 2, 0, 20, 0, 0, q);
    q = '{4, 28, 36, 43, 58, 66, 69, 71, 84};
    directed(7, "breaks leaving the window, tolerance 1", 1, 0, 28, 0, 0, q);
    q = '{2, 22, 25, 34, 39, 48, 61};
    directed(8, "breaks leaving the window, tolerance 2", 2, 0, 24, 0, 0, q);
    q = '{2, 35, 39, 44, 47, 51, 68, 71};
    directed(9, "recommended 48-bit window", 4, 16, 24, 0, 0, q);
    q = '{5, 13, 21, 50};
    directed(10, "zone switch, tolerance 3", 3, 0, 24, 0, 0, q);
    directed(11, "zone switch, same breaks, default fields", 0, 0, 24, 0, 0, q);
    q.delete();
    for (int p = 3; p < 300; p += 16) q.push_back(p);
    directed(12, "never qualified", 1, 8, 40, 1, 0, q);
    q.delete();
    for (int p = 0; p < 100; p += 7) q.push_back(p);
    directed(13, "widest window, largest tolerance", 15, 31, 30, 2, 0, q);
    q = '{1, 9, 30, 44};
    directed(14, "gaps between beats", 2, 4, 24, 0, 1, q);
    for (int g = DIRECTED; g < GATES; g++) random_gate(g);

    // Lay out the bits and the expected results
    before2 = 1'b0;
    before1 = 1'b0;
    for (int g = 0; g < GATES; g++) begin
      for (int i = 0; i < gates[g].idle_before; i++) begin
        idle_bits[g][i] = LANES'(next_random());
        before2 = idle_bits[g][i][LANES-2];
        before1 = idle_bits[g][i][LANES-1];
      end
      make_bits(g, before2, before1);
      before2 = bits[g][gates[g].beats*LANES-2];
      before1 = bits[g][gates[g].beats*LANES-1];
      gates[g].qual_beat = qualified_beat(g);
      gates[g].sync_pos = sync_position(g, gates[g].qual_beat);
      gates[g].first_beat = gates[g].sync_pos >= 0
          && (gates[g].sync_pos + LANES) / LANES < gates[g].beats - 1;
      if (gates[g].breaks_allowed == 0 && gates[g].ext == 0 && run_beat(g) != gates[g].qual_beat)
        $fatal(1, "mk_frame_qual_tb: gate %0d, window rule differs from the run rule", g);
      $display("mk_frame_qual_tb: gate %0d (%s): %0d breaks in %0d bits, qualified from beat %0d, sync at %0d",
               g, gates[g].name, gates[g].breaks_allowed, QUAL_BITS + gates[g].ext,
               gates[g].qual_beat, gates[g].sync_pos);
    end

    // Check that the directed gates show their cases
    sharp = 1;
    if (gates[0].qual_beat != 4 || gates[1].qual_beat != 8 || gates[2].qual_beat != 4) sharp = 0;
    if (gates[3].qual_beat != 4 || gates[4].qual_beat != 5 || gates[5].qual_beat != 4) sharp = 0;
    if (gates[6].qual_beat != 5 || gates[7].qual_beat != 13 || gates[8].qual_beat != 9) sharp = 0;
    if (gates[9].qual_beat != 7 || gates[10].qual_beat == gates[11].qual_beat) sharp = 0;
    if (gates[12].qual_beat != -1 || gates[12].sync_pos != -1) sharp = 0;
    for (int g = 0; g < DIRECTED; g++) begin
      if (g != 12 && (gates[g].sync_pos / LANES != gates[g].qual_beat || !gates[g].first_beat
          || !match_in_beat(g, gates[g].qual_beat - 1))) begin
        $display("mk_frame_qual_tb: gate %0d does not pin its qualified beat", g);
        sharp = 0;
      end
    end
    if (!sharp) $fatal(1, "mk_frame_qual_tb: a directed gate does not show its case");

    // Load the first gate's rows, then leave reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    write_row(ZROW_FRAME, frame_row());
    @(posedge clk);
    write_row(ZROW_MARKS, marks_row(0));
    @(posedge clk);
    i_zrow <= '0;
    @(posedge clk);

    // Send the gates, back to back unless a gate asks for idle beats before it
    for (int g = 0; g < GATES; g++) begin
      for (int i = 0; i < gates[g].idle_before; i++) begin
        i_valid <= 1'b1;
        i_mark  <= '0;
        i_bits  <= idle_bits[g][i];
        i_zrow  <= '0;
        @(posedge clk);
      end
      for (int b = 0; b < gates[g].beats; b++) begin
        logic [LANES-1:0] beat_bits;
        for (int l = 0; l < LANES; l++) beat_bits[l] = bits[g][LANES*b+l];
        present(g, b, beat_bits);
        if (gates[g].gaps > 0 && b % 3 == 1) begin
          i_valid <= 1'b0;
          i_mark  <= '0;
          i_zrow  <= '0;
          repeat (gates[g].gaps) @(posedge clk);
        end
      end
    end
    i_valid <= 1'b0;
    i_mark  <= '0;
    i_zrow  <= '0;
    repeat (20) @(posedge clk);

    // Compare every gate
    for (int g = 0; g < GATES; g++) check_gate(g);
    $display("mk_frame_qual_tb: %0d gates, %0d directed, %0d errors", GATES, DIRECTED, errors);
    if (errors != 0) $fatal(1, "mk_frame_qual_tb: FAIL");
    $display("mk_frame_qual_tb: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_frame_qual_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
