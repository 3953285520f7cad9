// Equalizer one-beat gate testbench

module mk_eq_gate_tb;
  import mk_pkg::*;
  import mk_eq_pkg::*;

  localparam int GAP_BEATS = 80;
  localparam int MAX_BEATS = 2000;
  localparam int CAPTURE_BEATS = 4;
  localparam int WATCHDOG = 20000;
  localparam int X_RANGE = 40;
  localparam logic [15:0] RESERVED = 16'ha5c3;

  typedef struct {
    int set;
    int work;
    int adapt;
    int taps[TAPS];
    int g1;
    int g2;
    eq_ctrl_t ctrl;
  } rows_t;

  typedef struct {
    int seen;
    int beat;
    int taps[TAPS];
    int g1;
    int g2;
    logic [SET_W-1:0] set;
  } cap_t;

  typedef struct {
    logic [SET_W-1:0] set;
    logic [ZROW_IDX_W-1:0] row;
    logic [ZROW_W-1:0] data;
  } wb_t;

  // Output beats whose taps and target follow from the rules alone
  typedef struct {
    int first;
    int last;
    int taps[TAPS];
    int g1;
    int g2;
  } span_t;

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic                                            i_valid = 1'b0;
  logic  [           0:0][LANES-1:0][SAMPLE_W-1:0] i_x = '0;
  mark_t                                           i_mark = '0;
  zrow_t                                           i_zrow = '0;
  logic                                            i_zrow_work = 1'b0;
  logic                                            i_adapt = 1'b0;
  logic                                            wb_ready = 1'b1;
  logic                                            o_valid;
  logic  [     LANES-1:0][ EQ_W-1:0]               o_y;
  logic  [     LANES-1:0]                          o_bits;
  logic  [     LANES-1:0]                          o_erase;
  logic  [           0:0][LANES-1:0][SAMPLE_W-1:0] o_x;
  mark_t                                           o_mark;
  logic                                            o_energy_valid;
  logic  [          15:0]                          o_energy;
  logic  [     TAG_W-1:0]                          o_energy_tag;
  logic  [  RECORD_W-1:0]                          o_energy_record;
  logic                                            o_wb_valid;
  logic  [     SET_W-1:0]                          o_wb_set;
  logic  [ZROW_IDX_W-1:0]                          o_wb_row;
  logic  [    ZROW_W-1:0]                          o_wb_data;
  logic                                            o_cap_valid;
  logic  [  RECORD_W-1:0]                          o_cap_record;
  logic  [     SET_W-1:0]                          o_cap_set;
  logic  [           0:0][ TAPS-1:0][   TAP_W-1:0] o_cap_taps;
  logic  [  TARGET_W-1:0]                          o_cap_g1;
  logic  [  TARGET_W-1:0]                          o_cap_g2;

  mk_eq #(
      .READERS(1)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (i_valid),
      .i_x             (i_x),
      .i_erase         ('0),
      .i_mark          (i_mark),
      .i_zrow          (i_zrow),
      .i_zrow_work     (i_zrow_work),
      .i_adapt         (i_adapt),
      .o_valid         (o_valid),
      .o_y             (o_y),
      .o_bits          (o_bits),
      .o_erase         (o_erase),
      .o_x             (o_x),
      .o_mark          (o_mark),
      .o_energy_valid  (o_energy_valid),
      .o_energy        (o_energy),
      .o_energy_tag    (o_energy_tag),
      .o_energy_record (o_energy_record),
      .o_wb_valid      (o_wb_valid),
      .i_wb_ready      (wb_ready),
      .o_wb_set        (o_wb_set),
      .o_wb_row        (o_wb_row),
      .o_wb_data       (o_wb_data),
      .i_cap_req       (1'b0),
      .i_cap_req_record('0),
      .o_cap_valid     (o_cap_valid),
      .o_cap_record    (o_cap_record),
      .o_cap_set       (o_cap_set),
      .o_cap_taps      (o_cap_taps),
      .o_cap_g1        (o_cap_g1),
      .o_cap_g2        (o_cap_g2)
  );

  always #1 clk = ~clk;

  int xs[MAX_BEATS][LANES];
  int sent = 0;
  int received = 0;
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int unsigned seed = 32'd2024;
  int unsigned ready_seed = 32'd77;
  cap_t caps[1<<RECORD_W];
  wb_t wbs[$];
  span_t spans[$];
  logic [1:0] history = '0;

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("mk_eq_gate_tb: ERROR %s", what);
    end
  endfunction

  // Pack taps, target and control into rows 4 to 8, with fixed bits where no field of one reader
  // lies
  function automatic void pack(rows_t r, output logic [ZROW_W-1:0] rows[5]);
    logic [3*ZROW_W-1:0] fir;
    fir = {(3 * ZROW_W / 16) {RESERVED}};
    for (int j = 0; j < TAPS; j++) fir[TAP_W*j+:TAP_W] = TAP_W'(r.taps[j]);
    rows[0] = fir[ZROW_W-1:0];
    rows[1] = fir[2*ZROW_W-1:ZROW_W];
    rows[2] = fir[3*ZROW_W-1:2*ZROW_W];
    rows[3] = {{(ZROW_W / 16 - 1) {RESERVED}}, TARGET_W'(r.g2), TARGET_W'(r.g1)};
    rows[4] = ZROW_W'(r.ctrl);
  endfunction

  // Drive an idle cycle
  task automatic idle();
    i_valid <= 1'b0;
    i_mark  <= '0;
    @(posedge clk);
    cycle++;
  endtask

  // Send one beat of random samples after a random gap
  task automatic beat(mark_t mark);
    while (next_random() % 4 == 0) idle();
    i_valid <= 1'b1;
    i_mark  <= mark;
    for (int l = 0; l < LANES; l++) begin
      xs[sent][l] = int'(next_random() % (2 * X_RANGE + 1)) - X_RANGE;
      i_x[0][l] <= SAMPLE_W'(xs[sent][l]);
    end
    @(posedge clk);
    cycle++;
    sent++;
  endtask

  // Broadcast rows 4 to 8 of a gate, the adaptive rows with its copy flag
  task automatic send_rows(rows_t r);
    logic [ZROW_W-1:0] rows[5];
    pack(r, rows);
    i_adapt <= 1'(r.adapt);
    for (int k = 0; k < 5; k++) begin
      i_valid <= 1'b0;
      i_mark <= '0;
      i_zrow.valid <= 1'b1;
      i_zrow.set <= SET_W'(r.set);
      i_zrow.index <= ZROW_IDX_W'(ZROW_FIR + k);
      i_zrow.data <= rows[k];
      i_zrow_work <= (k < 4) ? 1'(r.work) : 1'b0;
      @(posedge clk);
      cycle++;
    end
    i_zrow <= '0;
    i_zrow_work <= 1'b0;
    @(posedge clk);
    cycle++;
  endtask

  function automatic mark_t gate_mark(int record, int set, bit start, bit stop);
    mark_t m;
    m.start = start;
    m.stop = stop;
    m.set = SET_W'(set);
    m.tag = TAG_W'(16'h6700 + record);
    m.record = RECORD_W'(record);
    return m;
  endfunction

  function automatic void add_span(int first, int last, rows_t r);
    span_t s;
    s.first = first;
    s.last = last;
    s.taps = r.taps;
    s.g1 = r.g1;
    s.g2 = r.g2;
    spans.push_back(s);
  endfunction

  // Input sample n, zero before the first beat
  function automatic int x_at(int n);
    return (n < 0) ? 0 : xs[n/LANES][n%LANES];
  endfunction

  // Check an output beat against the FIR formula and the slicer rule
  function automatic void check_beat(int m, span_t s);
    logic [1:0] h;
    h = history;
    for (int l = 0; l < LANES; l++) begin
      longint sum;
      int y;
      int level;
      int a1;
      int a2;
      sum = 0;
      for (int j = 0; j < TAPS; j++) sum += longint'(s.taps[j]) * x_at(LANES * m + l + 8 - j);
      y = int'((sum + 128) >>> 8);
      y = (y > 127) ? 127 : ((y < -128) ? -128 : y);
      check(int'($signed(o_y[l])) == y, $sformatf(
            "beat %0d lane %0d y %0d, expected %0d", m, l, int'($signed(o_y[l])), y));
      a1 = h[0] ? 1 : -1;
      a2 = h[1] ? 1 : -1;
      level = s.g1 * a1 + s.g2 * a2;
      check(o_bits[l] == (4 * int'($signed(o_y[l])) >= level), $sformatf(
            "beat %0d lane %0d decision against the target %0d %0d", m, l, s.g1, s.g2));
      h = {h[0], o_bits[l]};
    end
  endfunction

  // Check output beats, and log captures and write-back rows
  always @(posedge clk) begin
    if (rst_n && o_valid) begin
      foreach (spans[i]) begin
        if (received >= spans[i].first && received < spans[i].last) check_beat(received, spans[i]);
      end
      history  <= {o_bits[LANES-2], o_bits[LANES-1]};
      received <= received + 1;
    end
    if (rst_n && o_cap_valid) begin
      cap_t c;
      c.seen = caps[o_cap_record].seen + 1;
      c.beat = sent;
      for (int j = 0; j < TAPS; j++) c.taps[j] = int'($signed(o_cap_taps[0][j]));
      c.g1 = int'($signed(o_cap_g1));
      c.g2 = int'($signed(o_cap_g2));
      c.set = o_cap_set;
      caps[o_cap_record] = c;
      $display("mk_eq_gate_tb: capture of record %0d, set %0d, at input beat %0d", o_cap_record,
               o_cap_set, sent);
    end
    if (rst_n && o_wb_valid && wb_ready) begin
      wbs.push_back('{set: o_wb_set, row: o_wb_row, data: o_wb_data});
    end
  end

  // Take write-back rows in about half of the cycles
  always @(posedge clk) begin
    ready_seed <= ready_seed * 32'd1103515245 + 32'd12345;
    wb_ready   <= ready_seed[16];
  end

  // Check a capture against expected values
  function automatic void check_capture(int record, rows_t r, int start, string what);
    cap_t c;
    c = caps[record];
    check(c.seen == 1, $sformatf("%s presented %0d captures, not one", what, c.seen));
    check(c.set == SET_W'(r.set), $sformatf("%s captured set %0d", what, c.set));
    check(c.taps == r.taps && c.g1 == r.g1 && c.g2 == r.g2, $sformatf(
          "%s captured values differ from the values it must end with", what));
    if (start >= 0) begin
      check(c.beat <= start + CAPTURE_BEATS, $sformatf(
            "%s closed at input beat %0d, its start beat is %0d", what, c.beat, start));
    end
  endfunction

  // Check four write-back rows from the head of the log
  function automatic void check_wb(rows_t r, string what);
    logic [ZROW_W-1:0] rows[5];
    pack(r, rows);
    for (int k = 0; k < 4; k++) begin
      wb_t w;
      if (wbs.size() == 0) begin
        check(1'b0, $sformatf("%s wrote back %0d rows, not 4", what, k));
        return;
      end
      w = wbs.pop_front();
      check(w.set == SET_W'(r.set) && w.row == ZROW_IDX_W'(ZROW_FIR + k) && w.data == rows[k],
            $sformatf("%s write-back row %0d of set %0d differs", what, w.row, w.set));
    end
  endfunction

  // Rows of the gates
  function automatic rows_t make_rows(int set, int work, int adapt, int centre, int side, int g1,
                                      int g2, bit freeze);
    rows_t r;
    r.set   = set;
    r.work  = work;
    r.adapt = adapt;
    for (int j = 0; j < TAPS; j++) r.taps[j] = 0;
    r.taps[TAPS/2] = centre;
    r.taps[TAPS/2-1] = side;
    r.taps[TAPS/2+1] = -side / 2;
    r.g1 = g1;
    r.g2 = g2;
    r.ctrl = '0;
    r.ctrl.mu_fir = 4'd11;
    r.ctrl.mu_target = 4'd10;
    r.ctrl.freeze_fir = freeze;
    r.ctrl.freeze_target = freeze;
    r.ctrl.g1_limit = '1;
    r.ctrl.g2_limit = '1;
    return r;
  endfunction

  initial begin
    rows_t frozen, kept, loaded, adapting, single, same;
    int start[6];

    // Set 2 frozen, then its working copy with other taps, which the unit must not load
    frozen = make_rows(2, 0, 1, 100, 20, 20, 5, 1'b1);
    kept = make_rows(2, 1, 1, 50, -30, -10, 9, 1'b0);
    loaded = make_rows(5, 0, 1, 140, 30, 10, -6, 1'b1);
    adapting = make_rows(6, 0, 1, 64, 0, 0, 0, 1'b0);
    single = make_rows(7, 0, 1, 120, -25, 30, 8, 1'b0);
    same = make_rows(7, 1, 0, 70, 10, -20, 3, 1'b0);

    foreach (caps[i]) caps[i].seen = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int b = 0; b < 20; b++) beat('0);

    // Gate 0 on set 2, frozen
    send_rows(frozen);
    start[0] = sent;
    beat(gate_mark(0, 2, 1'b1, 1'b0));
    for (int b = 1; b < 100; b++) beat('0);
    beat(gate_mark(0, 2, 1'b0, 1'b1));
    for (int b = 0; b < GAP_BEATS; b++) beat('0);
    $display("mk_eq_gate_tb: gate 0 sent, cycle %0d", cycle);

    // Gate 1 on set 2 from the working copy, one beat with both markers
    send_rows(kept);
    start[1] = sent;
    beat(gate_mark(1, 2, 1'b1, 1'b1));
    for (int b = 0; b < GAP_BEATS; b++) beat('0);
    $display("mk_eq_gate_tb: gate 1 sent, one beat, cycle %0d", cycle);

    // Gate 2 on set 5, loaded
    send_rows(loaded);
    start[2] = sent;
    beat(gate_mark(2, 5, 1'b1, 1'b0));
    for (int b = 1; b < 100; b++) beat('0);
    beat(gate_mark(2, 5, 1'b0, 1'b1));
    for (int b = 0; b < GAP_BEATS; b++) beat('0);
    $display("mk_eq_gate_tb: gate 2 sent, cycle %0d", cycle);

    // Gate 3 on set 6 adapts and is still open when the one-beat gate 4 on set 7 starts
    send_rows(adapting);
    start[3] = sent;
    beat(gate_mark(3, 6, 1'b1, 1'b0));
    for (int b = 1; b < 150; b++) begin
      if (b == 120) send_rows(single);
      beat('0);
    end
    start[4] = sent;
    beat(gate_mark(4, 7, 1'b1, 1'b1));
    for (int b = 0; b < GAP_BEATS; b++) beat('0);
    $display("mk_eq_gate_tb: gates 3 and 4 sent, cycle %0d", cycle);

    // Gate 5 on set 7 from the working copy, without adaptation
    send_rows(same);
    start[5] = sent;
    beat(gate_mark(5, 7, 1'b1, 1'b0));
    for (int b = 1; b < 100; b++) beat('0);
    beat(gate_mark(5, 7, 1'b0, 1'b1));
    for (int b = 0; b < 20; b++) beat('0);
    repeat (60) idle();
    $display("mk_eq_gate_tb: gate 5 sent, %0d beats, %0d cycles", sent, cycle);

    // Compare the output beats again, now that every span is known
    check(received == sent - 1, $sformatf("%0d output beats for %0d input beats", received, sent));

    // Gate 0 ends with its frozen values and writes them back
    check_capture(0, frozen, -1, "gate 0");
    check_wb(frozen, "gate 0");

    // Gate 1 keeps the live values, closes at once and writes them back with gate 0's rows
    check_capture(1, frozen, start[1], "gate 1");
    check_wb(frozen, "gate 1");

    // Gate 2 loads set 5
    check_capture(2, loaded, -1, "gate 2");
    check_wb(loaded, "gate 2");

    // Gate 3 adapted, and its rows go out before those of gate 4
    begin
      rows_t adapted;
      adapted = adapting;
      adapted.taps = caps[3].taps;
      adapted.g1 = caps[3].g1;
      adapted.g2 = caps[3].g2;
      check(!(caps[3].taps == adapting.taps), "gate 3 did not adapt, so no update could be seen");
      check_capture(3, adapted, -1, "gate 3");
      check_wb(adapted, "gate 3");
    end

    // Gate 4 closes at once with its loaded values
    check_capture(4, single, start[4], "gate 4");
    check_wb(single, "gate 4");

    // Gate 5 keeps gate 4's values and writes nothing back
    check_capture(5, single, -1, "gate 5");
    check(wbs.size() == 0, $sformatf("%0d write-back rows more than expected", wbs.size()));

    $display("mk_eq_gate_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "mk_eq_gate_tb: FAIL");
    $display("mk_eq_gate_tb: PASS");
    $finish;
  end

  // Declare the spans before their beats leave, from the gate plan alone
  initial begin
    rows_t frozen, loaded, single;
    frozen = make_rows(2, 0, 1, 100, 20, 20, 5, 1'b1);
    loaded = make_rows(5, 0, 1, 140, 30, 10, -6, 1'b1);
    single = make_rows(7, 0, 1, 120, -25, 30, 8, 1'b0);
    wait (sent > 20);
    // Gate 0 to gate 2's start with set 2, which gate 1 neither reloads nor updates
    add_span(20, MAX_BEATS, frozen);
    wait (i_mark.start && i_mark.record == 2);
    spans[0].last = sent;
    add_span(sent, MAX_BEATS, loaded);
    wait (i_mark.start && i_mark.record == 3);
    spans[1].last = sent;
    // Gate 4's start to the end with set 7, which gate 5 keeps
    wait (i_mark.start && i_mark.record == 4);
    add_span(sent, MAX_BEATS, single);
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_eq_gate_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
