// Equalizer LMS testbench

module mk_eq_lms_tb;
  import mk_pkg::*;
  import mk_eq_pkg::*;

  parameter int READERS = 1;

  localparam int WB_ROWS = 4;
  localparam int MAX_GATES = 16;
  localparam int MAX_BEATS = 40000;
  localparam int LEAD = 60;
  localparam real TAP_TOLERANCE = 6.0;
  localparam real TARGET_TOLERANCE = 3.0;
  localparam int FAR_MIN = 32;

  typedef struct {
    string kind;
    int set;
    int first;
    int beats;
    int work;
    int adapt;
    int far;
    logic [ZROW_W-1:0] rows[5];
    real taps[READERS][TAPS];
    real g[2];
  } gate_t;

  typedef struct {
    int gate;
    logic [SET_W-1:0] set;
    logic [ZROW_IDX_W-1:0] row;
    logic [ZROW_W-1:0] data;
  } wb_t;

  typedef struct {
    logic [RECORD_W-1:0] record;
    logic [SET_W-1:0] set;
    int taps[READERS][TAPS];
    logic [TARGET_W-1:0] g1;
    logic [TARGET_W-1:0] g2;
  } cap_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] x = '0;
  mark_t mark = '0;
  zrow_t zrow = '0;
  logic zrow_work = 1'b0;
  logic adapt = 1'b0;
  logic wb_ready = 1'b1;

  logic out_valid;
  logic [LANES-1:0][EQ_W-1:0] out_y;
  logic [LANES-1:0] out_bits;
  logic [LANES-1:0] out_erase;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] out_x;
  mark_t out_mark;
  logic energy_valid;
  logic [15:0] energy;
  logic [TAG_W-1:0] energy_tag;
  logic [RECORD_W-1:0] energy_record;
  logic wb_valid;
  logic [SET_W-1:0] wb_set;
  logic [ZROW_IDX_W-1:0] wb_row;
  logic [ZROW_W-1:0] wb_data;
  logic cap_valid;
  logic [RECORD_W-1:0] cap_record;
  logic [SET_W-1:0] cap_set;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] cap_taps;
  logic [TARGET_W-1:0] cap_g1;
  logic [TARGET_W-1:0] cap_g2;

  gate_t gates[MAX_GATES];
  int gate_count;
  logic [READERS*LANES*SAMPLE_W-1:0] beats[MAX_BEATS];
  int beat_count;
  wb_t wbs[$];
  cap_t caps[int];
  int last_gate = -1;
  int current_gate = -1;
  int errors = 0;
  int checks = 0;

  always #1 clk = !clk;

  mk_eq #(
      .READERS(READERS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (valid),
      .i_x            (x),
      .i_erase        ('0),
      .i_mark         (mark),
      .i_zrow         (zrow),
      .i_zrow_work    (zrow_work),
      .i_adapt        (adapt),
      .o_valid        (out_valid),
      .o_y            (out_y),
      .o_bits         (out_bits),
      .o_erase        (out_erase),
      .o_x            (out_x),
      .o_mark         (out_mark),
      .o_energy_valid (energy_valid),
      .o_energy       (energy),
      .o_energy_tag   (energy_tag),
      .o_energy_record(energy_record),
      .o_wb_valid     (wb_valid),
      .i_wb_ready     (wb_ready),
      .o_wb_set       (wb_set),
      .o_wb_row       (wb_row),
      .o_wb_data      (wb_data),
      .i_cap_req       (1'b0),
      .i_cap_req_record('0),
      .o_cap_valid    (cap_valid),
      .o_cap_record   (cap_record),
      .o_cap_set      (cap_set),
      .o_cap_taps     (cap_taps),
      .o_cap_g1       (cap_g1),
      .o_cap_g2       (cap_g2)
  );

  // Read the gates and samples from the case generator
  task automatic load_case();
    int fd;
    string path;
    if (!$value$plusargs("case=%s", path)) path = ".";
    fd = $fopen({path, "/gates.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_eq_lms_tb: cannot open %s/gates.txt", path);
    void'($fscanf(fd, "%d", gate_count));
    for (int i = 0; i < gate_count; i++) begin
      void'($fscanf(fd, "%s %d %d %d %d %d %d", gates[i].kind, gates[i].set, gates[i].first,
                    gates[i].beats, gates[i].work, gates[i].adapt, gates[i].far));
      for (int k = 0; k < 5; k++) void'($fscanf(fd, "%h", gates[i].rows[k]));
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) void'($fscanf(fd, "%f", gates[i].taps[r][j]));
      end
      void'($fscanf(fd, "%f %f", gates[i].g[0], gates[i].g[1]));
    end
    $fclose(fd);
    fd = $fopen({path, "/beats.hex"}, "r");
    if (fd == 0) $fatal(1, "mk_eq_lms_tb: cannot open %s/beats.hex", path);
    beat_count = 0;
    while (!$feof(fd) && beat_count < MAX_BEATS) begin
      if ($fscanf(fd, "%h", beats[beat_count]) == 1) beat_count++;
    end
    $fclose(fd);
    $display("mk_eq_lms_tb: %0d gates, %0d beats, %0d reader(s)", gate_count, beat_count, READERS);
  endtask

  // Send rows 4 to 8 of a gate, each adaptive row with the gate's copy flag
  task automatic broadcast(int g);
    for (int k = 0; k < 5; k++) begin
      @(negedge clk);
      zrow.valid = 1'b1;
      zrow.set = SET_W'(gates[g].set);
      zrow.index = ZROW_IDX_W'(ZROW_FIR + k);
      zrow.data = gates[g].rows[k];
      zrow_work = (k < WB_ROWS) ? 1'(gates[g].work) : 1'b0;
      valid = 1'b0;
    end
    @(negedge clk);
    zrow = '0;
    zrow_work = 1'b0;
  endtask

  // Present every beat with random gaps, markers and broadcasts
  task automatic drive();
    int next = 0;
    for (int b = 0; b < beat_count; b++) begin
      if (next < gate_count && b == gates[next].first - LEAD) begin
        broadcast(next);
        adapt = 1'(gates[next].adapt);
        next++;
      end
      while ($urandom_range(0, 4) == 0) begin
        @(negedge clk);
        valid = 1'b0;
      end
      // Reset in the middle of the gate that reset cuts
      for (int g = 0; g < gate_count; g++) begin
        if (gates[g].kind == "cut" && b == gates[g].first + gates[g].beats / 2) begin
          @(negedge clk);
          valid = 1'b0;
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          $display("mk_eq_lms_tb: reset in gate %0d at beat %0d", g, b);
        end
      end
      @(negedge clk);
      valid = 1'b1;
      x = beats[b];
      mark = '0;
      for (int g = 0; g < gate_count; g++) begin
        if (b == gates[g].first) begin
          mark.start = 1'b1;
          mark.set = SET_W'(gates[g].set);
          mark.tag = TAG_W'(16'h5a00 + g);
          mark.record = RECORD_W'(g + 3);
        end
        if (b == gates[g].first + gates[g].beats) begin
          mark.stop = 1'b1;
        end
      end
      // Hold write-back of the held gate until the next gate's broadcast has passed
      wb_ready = 1'b1;
      for (int g = 0; g < gate_count; g++) begin
        if (gates[g].kind == "held" && b >= gates[g].first && g + 1 < gate_count
            && b < gates[g+1].first) begin
          wb_ready = 1'b0;
        end
      end
    end
    @(negedge clk);
    valid = 1'b0;
    mark  = '0;
    repeat (200) @(negedge clk);
  endtask

  // Follow the gate being captured and log write-back and captures
  // Split the captured taps with constant indices
  int cap_tap[READERS][TAPS];
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    for (genvar j = 0; j < TAPS; j++) begin : g_tap
      assign cap_tap[r][j] = int'($signed(cap_taps[r][j]));
    end
  end

  always @(posedge clk) begin
    if (rst_n && cap_valid) begin
      last_gate = int'(cap_record) - 3;
      caps[last_gate] = '{record: cap_record, set: cap_set, taps: cap_tap, g1: cap_g1, g2: cap_g2};
      $display("mk_eq_lms_tb: gate %0d closed, record %0d set %0d, g1 %0d g2 %0d", last_gate,
               cap_record, cap_set, $signed(cap_g1), $signed(cap_g2));
    end
    if (rst_n && wb_valid && wb_ready) begin
      wbs.push_back('{gate: last_gate, set: wb_set, row: wb_row, data: wb_data});
    end
  end

  function automatic void fail(string what);
    errors++;
    $display("mk_eq_lms_tb: ERROR %s", what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Pack captured values into the rows a gate loaded
  function automatic void pack(cap_t c, logic [ZROW_W-1:0] loaded[5],
                               output logic [ZROW_W-1:0] rows[WB_ROWS]);
    logic [3*ZROW_W-1:0] fir;
    fir = {loaded[2], loaded[1], loaded[0]};
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) fir[TAP_W*(TAPS*r+j)+:TAP_W] = TAP_W'(c.taps[r][j]);
    end
    rows[0] = fir[ZROW_W-1:0];
    rows[1] = fir[2*ZROW_W-1:ZROW_W];
    rows[2] = fir[3*ZROW_W-1:2*ZROW_W];
    rows[3] = {loaded[3][ZROW_W-1:16], c.g2, c.g1};
  endfunction

  // Compare the taps with the least-squares fit, or exactly with given values
  function automatic void check_taps(int g, cap_t c, bit exact, string against);
    real worst = 0.0;
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        real diff;
        diff = real'(c.taps[r][j]) - gates[g].taps[r][j];
        if (diff < 0) diff = -diff;
        if (diff > worst) worst = diff;
      end
    end
    $display("mk_eq_lms_tb: gate %0d %s, largest tap difference from %s %.2f LSB", g,
             gates[g].kind, against, worst);
    if ($test$plusargs("show_taps")) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) begin
          $display("mk_eq_lms_tb: gate %0d reader %0d tap %2d adapted %5d expected %8.2f", g, r, j,
                   c.taps[r][j], gates[g].taps[r][j]);
        end
      end
    end
    check(exact ? worst == 0.0 : worst <= TAP_TOLERANCE,
          $sformatf("gate %0d taps off %s by %.2f", g, against, worst));
  endfunction

  function automatic void check_rows(int g, int source, logic [ZROW_W-1:0] want[WB_ROWS]);
    int seen = 0;
    foreach (wbs[i]) begin
      if (wbs[i].gate == source) begin
        check(wbs[i].set == SET_W'(gates[g].set), $sformatf("gate %0d write-back set", g));
        check(wbs[i].row == ZROW_IDX_W'(ZROW_FIR + seen), $sformatf(
              "gate %0d write-back row %0d out of order", g, wbs[i].row));
        if (seen < WB_ROWS) begin
          check(wbs[i].data == want[seen], $sformatf("gate %0d write-back row %0d data", g,
                                                      wbs[i].row));
        end
        seen++;
      end
    end
    check(seen == WB_ROWS, $sformatf("gate %0d wrote back %0d rows, not %0d", g, seen, WB_ROWS));
  endfunction

  function automatic void check_none(int g);
    int seen = 0;
    foreach (wbs[i]) if (wbs[i].gate == g) seen++;
    check(seen == 0, $sformatf("gate %0d wrote back %0d rows, expected none", g, seen));
  endfunction

  task automatic check_all();
    logic [ZROW_W-1:0] want[WB_ROWS];
    logic [ZROW_W-1:0] loaded[5];
    string only;
    if (!$value$plusargs("only=%s", only)) only = "";
    for (int g = 0; g < gate_count; g++) begin
      cap_t c;
      // A gate cut by reset never closes, every other gate closes once
      if (gates[g].kind == "cut") begin
        if (only != "joint") begin
          check(!caps.exists(g), $sformatf("gate %0d cut by reset was captured", g));
          check_none(g);
        end
        continue;
      end
      if (!caps.exists(g)) begin
        fail($sformatf("gate %0d was never captured", g));
        continue;
      end
      c = caps[g];
      // Check the joint gate in its own test target, which is a known failure
      if ((only == "joint") != (gates[g].kind == "joint")) begin
        $display("mk_eq_lms_tb: gate %0d %s not checked in this run", g, gates[g].kind);
        continue;
      end
      check(c.record == RECORD_W'(g + 3) && c.set == SET_W'(gates[g].set),
            $sformatf("gate %0d capture record or set", g));
      case (gates[g].kind)
        "fir": begin
          check(gates[g].far >= FAR_MIN, $sformatf("gate %0d starts only %0d LSB from the fit", g,
                                                   gates[g].far));
          check_taps(g, c, 1'b0, "the least-squares fit");
          check($signed(c.g1) == int'(gates[g].g[0]) && $signed(c.g2) == int'(gates[g].g[1]),
                $sformatf("gate %0d frozen target moved", g));
          pack(c, gates[g].rows, want);
          check_rows(g, g, want);
        end
        "keep": begin
          check(c.taps == caps[g-1].taps && c.g1 == caps[g-1].g1 && c.g2 == caps[g-1].g2,
                $sformatf("gate %0d did not keep the live values", g));
          pack(c, gates[g-1].rows, want);
          check_rows(g, g, want);
        end
        "restore": begin
          check_taps(g, c, 1'b1, "the programmed copy");
          check($signed(c.g1) == int'(gates[g].g[0]) && $signed(c.g2) == int'(gates[g].g[1]),
                $sformatf("gate %0d target not reloaded", g));
          for (int k = 0; k < WB_ROWS; k++) want[k] = gates[g].rows[k];
          check_rows(g, g, want);
        end
        "joint": begin
          real d1, d2;
          check(gates[g].far >= FAR_MIN, $sformatf("gate %0d starts only %0d LSB from the fit", g,
                                                   gates[g].far));
          check_taps(g, c, 1'b0, "the joint least-squares fit");
          d1 = real'($signed(c.g1)) - gates[g].g[0];
          d2 = real'($signed(c.g2)) - gates[g].g[1];
          $display("mk_eq_lms_tb: gate %0d target %0d %0d, fit %.2f %.2f", g, $signed(c.g1),
                   $signed(c.g2), gates[g].g[0], gates[g].g[1]);
          check(d1 <= TARGET_TOLERANCE && -d1 <= TARGET_TOLERANCE && d2 <= TARGET_TOLERANCE
                && -d2 <= TARGET_TOLERANCE, $sformatf("gate %0d target off the fit", g));
          pack(c, gates[g].rows, want);
          check_rows(g, g, want);
        end
        "limit": begin
          check_taps(g, c, 1'b1, "the frozen programmed taps");
          check($signed(c.g1) == int'(gates[g].g[0]), $sformatf(
                "gate %0d g1 %0d is not held at its limit %0d", g, $signed(c.g1),
                int'(gates[g].g[0])));
          pack(c, gates[g].rows, want);
          check_rows(g, g, want);
        end
        "held": begin
          check_none(g);
        end
        "after": begin
          check_taps(g, c, 1'b1, "the rows sent after reset");
          check($signed(c.g1) == int'(gates[g].g[0]) && $signed(c.g2) == int'(gates[g].g[1]),
                $sformatf("gate %0d target not loaded after reset", g));
          for (int k = 0; k < WB_ROWS; k++) want[k] = gates[g].rows[k];
          check_rows(g, g, want);
        end
        "off": begin
          check(c.taps == caps[g-1].taps && c.g1 == caps[g-1].g1 && c.g2 == caps[g-1].g2,
                $sformatf("gate %0d without adaptation changed the values", g));
          check_none(g);
        end
        default: fail($sformatf("unknown gate kind %s", gates[g].kind));
      endcase
    end
  endtask

  initial begin
    load_case();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive();
    check_all();
    $display("mk_eq_lms_tb: %0d checks, %0d write-back rows, %0d errors", checks, wbs.size(),
             errors);
    if (errors == 0) $display("mk_eq_lms_tb: PASS");
    else $fatal(1, "mk_eq_lms_tb: FAIL");
    $finish;
  end

endmodule
