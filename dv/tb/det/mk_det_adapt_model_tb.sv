// Detector adaptation against the reference model

module mk_det_adapt_model_tb;
  import mk_pkg::*;
  import mk_det_pkg::*;

  localparam int MAX_CYCLES = 60000;
  localparam int MAX_MARKS = 32;
  localparam int ROWS_W = ZROW_DET_ROWS * ZROW_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zrow_t zrow;
  logic zrow_work;
  logic gate_mark;
  logic adapt;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] rows;
  logic [ZROW_W-1:0] target;
  logic line_valid;
  logic line_start;
  logic [LANES-1:0][EQ_W-1:0] line_y;
  logic [LANES-1:0] line_erase;
  logic det_valid;
  logic det_start;
  logic det_stop;
  logic [LANES-1:0][LLR_W-1:0] det_llr;
  logic [RECORD_W-1:0] record;
  logic wb_valid;
  logic [SET_W-1:0] wb_set;
  logic [ZROW_IDX_W-1:0] wb_row;
  logic [ZROW_W-1:0] wb_data;
  logic cap_valid;
  logic [RECORD_W-1:0] cap_record;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] cap_rows;

  mk_det_adapt dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_zrow      (zrow),
      .i_zrow_work (zrow_work),
      .i_gate_mark (gate_mark),
      .i_adapt     (adapt),
      .i_rows      (rows),
      .i_target    (target),
      .i_line_valid(line_valid),
      .i_line_start(line_start),
      .i_line_y    (line_y),
      .i_line_erase(line_erase),
      .i_det_valid (det_valid),
      .i_det_start (det_start),
      .i_det_stop  (det_stop),
      .i_det_llr   (det_llr),
      .i_record    (record),
      .o_wb_valid  (wb_valid),
      .i_wb_ready  (1'b1),
      .o_wb_set    (wb_set),
      .o_wb_row    (wb_row),
      .o_wb_data   (wb_data),
      .o_cap_valid (cap_valid),
      .o_cap_record(cap_record),
      .o_cap_rows  (cap_rows)
  );

  always #1 clk = ~clk;

  // Stimulus per cycle
  typedef struct packed {
    logic z;
    logic [SET_W-1:0] z_set;
    logic [ZROW_IDX_W-1:0] z_index;
    logic z_work;
    logic [ZROW_W-1:0] z_data;
    logic m;
    logic [4:0] m_index;
    logic adapt;
    logic l;
    logic l_start;
    logic [63:0] l_y;
    logic [7:0] l_erase;
    logic d;
    logic d_start;
    logic d_stop;
    logic [RECORD_W-1:0] d_record;
    logic [47:0] d_llr;
  } stim_t;
  stim_t stim[MAX_CYCLES];
  logic [ROWS_W-1:0] mark_rows[MAX_MARKS];
  logic [ZROW_W-1:0] mark_target[MAX_MARKS];
  int cycles;
  int marks;

  // Model outputs
  typedef struct {
    int cycle;
    int record;
    logic [ROWS_W-1:0] rows;
  } cap_t;
  cap_t caps[$];
  typedef struct {
    int set;
    int row;
    logic [ZROW_W-1:0] data;
  } wb_t;
  wb_t wbs[$];

  int cycle = -8;
  int errors;
  int checks;
  int cap_index;
  int wb_index;
  int held_mark;

  task automatic check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("mk_det_adapt_model_tb: FAIL %s", text);
    end
  endtask

  // Read the stimulus events and the model's captures and write-back rows
  task automatic load_case(input string dir);
    int fd;
    string line;
    string key;
    int c;
    int n;
    int adapt_level;
    int adapt_from;
    fd = $fopen({dir, "/det_adapt_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_det_adapt_model_tb: cannot open %s/det_adapt_stim.txt", dir);
    cycles = 0;
    marks = 0;
    adapt_level = 0;
    adapt_from = 0;
    for (int i = 0; i < MAX_CYCLES; i++) stim[i] = '0;
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s %d", key, c) != 2)
        $fatal(1, "mk_det_adapt_model_tb: bad line: %s", line);
      if (key == "cycles") begin
        cycles = c;
        if (cycles > MAX_CYCLES) $fatal(1, "mk_det_adapt_model_tb: run too long");
        continue;
      end
      if (c < 0 || c >= MAX_CYCLES) $fatal(1, "mk_det_adapt_model_tb: cycle %0d out of range", c);
      if (key == "z") begin
        int set, index, work;
        logic [ZROW_W-1:0] data;
        n = $sscanf(line, "z %d %d %d %d %h", c, set, index, work, data);
        if (n != 5) $fatal(1, "mk_det_adapt_model_tb: bad z line: %s", line);
        stim[c].z = 1'b1;
        stim[c].z_set = SET_W'(set);
        stim[c].z_index = ZROW_IDX_W'(index);
        stim[c].z_work = 1'(work);
        stim[c].z_data = data;
      end else if (key == "m") begin
        if (marks >= MAX_MARKS) $fatal(1, "mk_det_adapt_model_tb: too many gates");
        n = $sscanf(line, "m %d %h %h", c, mark_rows[marks], mark_target[marks]);
        if (n != 3) $fatal(1, "mk_det_adapt_model_tb: bad m line: %s", line);
        stim[c].m = 1'b1;
        stim[c].m_index = 5'(marks);
        marks++;
      end else if (key == "a") begin
        int level;
        n = $sscanf(line, "a %d %d", c, level);
        if (n != 2) $fatal(1, "mk_det_adapt_model_tb: bad a line: %s", line);
        for (int i = adapt_from; i < c; i++) stim[i].adapt = 1'(adapt_level);
        adapt_level = level;
        adapt_from  = c;
      end else if (key == "l") begin
        int start;
        logic [63:0] y;
        logic [7:0] erase;
        n = $sscanf(line, "l %d %d %h %h", c, start, y, erase);
        if (n != 4) $fatal(1, "mk_det_adapt_model_tb: bad l line: %s", line);
        stim[c].l = 1'b1;
        stim[c].l_start = 1'(start);
        stim[c].l_y = y;
        stim[c].l_erase = erase;
      end else if (key == "d") begin
        int start, stop, rec;
        logic [47:0] llr;
        n = $sscanf(line, "d %d %d %d %d %h", c, start, stop, rec, llr);
        if (n != 5) $fatal(1, "mk_det_adapt_model_tb: bad d line: %s", line);
        stim[c].d = 1'b1;
        stim[c].d_start = 1'(start);
        stim[c].d_stop = 1'(stop);
        stim[c].d_record = RECORD_W'(rec);
        stim[c].d_llr = llr;
      end else begin
        $fatal(1, "mk_det_adapt_model_tb: unknown line: %s", line);
      end
    end
    for (int i = adapt_from; i < MAX_CYCLES; i++) stim[i].adapt = 1'(adapt_level);
    $fclose(fd);

    fd = $fopen({dir, "/det_adapt_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_det_adapt_model_tb: cannot open %s/det_adapt_expect.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "cap") begin
        cap_t cp;
        n = $sscanf(line, "cap %d %d %h", cp.cycle, cp.record, cp.rows);
        if (n != 3) $fatal(1, "mk_det_adapt_model_tb: bad cap line: %s", line);
        caps.push_back(cp);
      end else if (key == "wb") begin
        wb_t w;
        n = $sscanf(line, "wb %d %d %h", w.set, w.row, w.data);
        if (n != 3) $fatal(1, "mk_det_adapt_model_tb: bad wb line: %s", line);
        wbs.push_back(w);
      end else if (key != "end") begin
        $fatal(1, "mk_det_adapt_model_tb: unknown line: %s", line);
      end
    end
    $fclose(fd);
    if (cycles == 0 || caps.size() == 0) $fatal(1, "mk_det_adapt_model_tb: empty case");
    $display("mk_det_adapt_model_tb: %0d cycles, %0d gates, %0d captures, %0d write-back rows",
             cycles, marks, caps.size(), wbs.size());
  endtask

  // Drive the stimulus, holding the gate's rows from its mark on
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 0 && cycle < cycles && stim[cycle].m) held_mark <= int'(stim[cycle].m_index);
  end

  always_comb begin
    stim_t now;
    now = (cycle >= 0 && cycle < cycles) ? stim[cycle] : '0;
    zrow = '{valid: now.z, set: now.z_set, index: now.z_index, data: now.z_data};
    zrow_work = now.z_work;
    gate_mark = now.m;
    adapt = now.adapt;
    rows = (now.m) ? mark_rows[now.m_index] : ((held_mark >= 0) ? mark_rows[held_mark] : '0);
    target = (now.m) ? mark_target[now.m_index] : ((held_mark >= 0) ? mark_target[held_mark] : '0);
    line_valid = now.l;
    line_start = now.l_start;
    line_y = now.l_y;
    line_erase = now.l_erase;
    det_valid = now.d;
    det_start = now.d_start;
    det_stop = now.d_stop;
    det_llr = now.d_llr;
    record = now.d_record;
  end

  // Compare captures and write-back rows in order
  logic [ROWS_W-1:0] cap_flat;
  assign cap_flat = cap_rows;

  always @(posedge clk) begin
    if (rst_n && cap_valid) begin
      if (cap_index >= caps.size()) begin
        check(1'b0, $sformatf("extra capture at cycle %0d", cycle));
      end else begin
        cap_t cp;
        cp = caps[cap_index];
        check(cycle == cp.cycle, $sformatf(
              "capture %0d at cycle %0d, model %0d", cap_index, cycle, cp.cycle));
        check(int'(cap_record) == cp.record, $sformatf(
              "capture %0d record %0d, model %0d", cap_index, cap_record, cp.record));
        for (int c = 0; c < 32; c++) begin
          logic [39:0] seen;
          logic [39:0] model;
          seen  = 40'(cap_flat >> (40 * c));
          model = 40'(cp.rows >> (40 * c));
          check(seen == model, $sformatf(
                "capture %0d condition %0d is %h, model %h", cap_index, c, seen, model));
        end
        $display("mk_det_adapt_model_tb: capture %0d record %0d at cycle %0d", cap_index,
                 cap_record, cycle);
      end
      cap_index <= cap_index + 1;
    end
    if (rst_n && wb_valid) begin
      if (wb_index >= wbs.size()) begin
        check(1'b0, $sformatf("extra write-back set %0d row %0d at cycle %0d", wb_set, wb_row, cycle
              ));
      end else begin
        wb_t w;
        w = wbs[wb_index];
        check(int'(wb_set) == w.set && int'(wb_row) == w.row && wb_data == w.data, $sformatf(
              "write-back %0d set %0d row %0d data %h, model %0d %0d %h",
              wb_index,
              wb_set,
              wb_row,
              wb_data,
              w.set,
              w.row,
              w.data
              ));
      end
      wb_index <= wb_index + 1;
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    held_mark = -1;
    load_case(dir);
    errors = 0;
    checks = 0;
    cap_index = 0;
    wb_index = 0;

    // Leave reset just before cycle 0
    wait (cycle == -1);
    #0.1 rst_n = 1'b1;
    wait (cycle >= cycles + 50);
    @(posedge clk);

    check(cap_index == caps.size(), $sformatf("%0d captures, model %0d", cap_index, caps.size()));
    check(wb_index == wbs.size(), $sformatf("%0d write-back rows, model %0d", wb_index, wbs.size()
          ));
    if (errors == 0 && checks > 0) begin
      $display("mk_det_adapt_model_tb: PASS, %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "mk_det_adapt_model_tb: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
