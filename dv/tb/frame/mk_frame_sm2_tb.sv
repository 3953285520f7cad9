// Framing SM2 replacement testbench

module mk_frame_sm2_tb;
  import mk_pkg::*;
  import mk_frame_pkg::*;

  // Mark layout of the gate, in bit positions from the start beat
  localparam int SM1_LEN = 16;
  localparam int SM2_LEN = 16;
  localparam int GAP_LEN = 8;
  localparam int SYNC_START = 80;
  localparam int SYNC_LEN = 64;
  localparam int SYNC_MARGIN = 24;
  localparam int SM1_TOL = 0;
  localparam int SM2_TOL = 2;
  localparam int FALSE_END = 120;
  localparam int TRUE_END = 136;
  localparam int GATE_BEATS = 64;
  localparam int BITS = GATE_BEATS * LANES;
  localparam logic [31:0] SM1 = 32'h0000_9d2b;
  localparam logic [31:0] SM2 = 32'h0000_e641;
  localparam int WATCHDOG = 2000;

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

  logic bits[BITS];
  int firsts = 0;
  int last_first_y = -1;
  int beats_after = 0;
  int errors = 0;
  int syncs = 0;
  int unsigned seed = 32'd5020;

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  // Mismatches of a mark ending at position p
  function automatic int misses(logic [31:0] pattern, int length, int p);
    int count = 0;
    for (int i = 0; i < length; i++) if (bits[p-length+1+i] != pattern[i]) count++;
    return count;
  endfunction

  // Build the gate: preamble, a false SM2 with one error, the true SM2, then random bits
  task automatic build_bits();
    for (int p = 0; p < BITS; p++) bits[p] = (p % 4) < 2;
    for (int i = 0; i < SM2_LEN; i++) begin
      bits[FALSE_END-SM2_LEN+1+i] = SM2[i];
      bits[TRUE_END-SM2_LEN+1+i]  = SM2[i];
    end
    bits[FALSE_END-5] = !bits[FALSE_END-5];
    for (int p = TRUE_END + 1; p < BITS; p++) bits[p] = next_random() % 2;
  endtask

  // Check that the stimulus holds exactly the two intended matches before the true mark
  task automatic check_bits();
    for (int p = SYNC_START; p < SYNC_START + SYNC_LEN; p++)
      if (misses(SM1, SM1_LEN, p) <= SM1_TOL) $fatal(1, "mk_frame_sm2_tb: SM1 matches at %0d", p);
    for (int p = SYNC_START + GAP_LEN + SM2_LEN; p <= TRUE_END; p++) begin
      int m;
      m = misses(SM2, SM2_LEN, p);
      if (p == FALSE_END && m != 1) $fatal(1, "mk_frame_sm2_tb: false SM2 has %0d errors", m);
      if (p == TRUE_END && m != 0) $fatal(1, "mk_frame_sm2_tb: true SM2 has %0d errors", m);
      if (p != FALSE_END && p != TRUE_END && m <= SM2_TOL)
        $fatal(1, "mk_frame_sm2_tb: stray SM2 match at %0d", p);
    end
    if (TRUE_END > FALSE_END + SYNC_MARGIN + SM2_LEN)
      $fatal(1, "mk_frame_sm2_tb: true SM2 lies beyond the tentative span");
  endtask

  // Watch the codeword beats, each lane carrying its position in y
  always @(posedge clk) begin
    if (rst_n && o_sync) syncs++;
    if (rst_n && o_valid) begin
      if (o_first) begin
        firsts++;
        last_first_y = int'(o_y[0]);
        beats_after  = 0;
        $display("mk_frame_sm2_tb: first codeword beat starts at position %0d", o_y[0]);
      end
      // Compare beats whose bits all precede the stop beat
      if (last_first_y >= 0) begin
        if (last_first_y + LANES * beats_after + LANES <= LANES * (GATE_BEATS - 1)) begin
          for (int l = 0; l < LANES; l++)
          if (o_y[l] != EQ_W'(last_first_y + LANES * beats_after + l)) errors++;
        end else begin
          $display("mk_frame_sm2_tb: beat %0d reaches the stop beat, unchecked", beats_after);
        end
        beats_after++;
      end
    end
  end

  initial begin
    logic [ZROW_W-1:0] frame_row;
    logic [ZROW_W-1:0] marks_row;
    build_bits();
    check_bits();
    $display("mk_frame_sm2_tb: false SM2 ends at %0d with 1 error, true SM2 at %0d", FALSE_END,
             TRUE_END);

    // Load the frame and mark rows
    frame_row = '0;
    frame_row[21:16] = SM1_LEN;
    frame_row[31:24] = GAP_LEN;
    frame_row[63:32] = SM1;
    marks_row = '0;
    marks_row[5:0] = SM2_LEN;
    marks_row[7] = 1'b1;
    marks_row[63:32] = SM2;
    marks_row[79:64] = SYNC_START;
    marks_row[95:80] = SYNC_LEN;
    marks_row[103:96] = SYNC_MARGIN;
    marks_row[107:104] = SM1_TOL;
    marks_row[111:108] = SM2_TOL;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    i_zrow <= '{valid: 1'b1, set: 4'd6, index: ZROW_IDX_W'(ZROW_FRAME), data: frame_row};
    @(posedge clk);
    i_zrow <= '{valid: 1'b1, set: 4'd6, index: ZROW_IDX_W'(ZROW_MARKS), data: marks_row};
    @(posedge clk);
    i_zrow <= '0;
    @(posedge clk);

    // Send the gate, one beat per cycle
    for (int b = 0; b < GATE_BEATS; b++) begin
      mark_t mark;
      mark = '{
          start: b == 0,
          stop: b == GATE_BEATS - 1,
          prior_stop: 1'b0,
          set: 4'd6,
          tag: 16'h5a2e,
          record: 5'd9
      };
      i_valid <= 1'b1;
      i_mark  <= (b == 0 || b == GATE_BEATS - 1) ? mark : '0;
      for (int l = 0; l < LANES; l++) begin
        i_bits[l] <= bits[LANES*b+l];
        i_y[l] <= EQ_W'(LANES * b + l);
      end
      @(posedge clk);
    end
    i_valid <= 1'b0;
    i_mark  <= '0;
    repeat (40) @(posedge clk);

    $display(
        "mk_frame_sm2_tb: %0d sync reports, %0d first beats, last from %0d, %0d beats after it",
        syncs, firsts, last_first_y, beats_after);
    if (syncs == 0 || last_first_y != TRUE_END + 1 || beats_after < 4 || errors != 0)
      $fatal(
          1,
          "mk_frame_sm2_tb: FAIL codeword not aligned to the better SM2 (%0d lane errors)",
          errors
      );
    $display("mk_frame_sm2_tb: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_frame_sm2_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
