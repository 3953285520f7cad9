// Soft detector testbench

module mk_det_tb;

  import mk_pkg::*;
  import mk_det_pkg::*;

  localparam int PARAM_W = $bits(det_param_t);
  localparam int WATCHDOG = 2_000_000;

  // Ideal-channel run
  localparam int IDEAL_SECTORS = 12;
  localparam int IDEAL_SEED = 32'h0de7_0001;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;

  logic                              in_valid;
  logic                              in_start;
  logic                              in_stop;
  logic       [LANES-1:0][ EQ_W-1:0] in_y;
  logic       [LANES-1:0]            in_erase;
  logic       [LANES-1:0][LLR_W-1:0] in_apriori;
  det_param_t                        in_param;

  logic                              out_valid;
  logic                              out_start;
  logic                              out_stop;
  logic       [LANES-1:0][LLR_W-1:0] out_llr;

  mk_det u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_start  (in_start),
      .i_stop   (in_stop),
      .i_y      (in_y),
      .i_erase  (in_erase),
      .i_apriori(in_apriori),
      .i_param  (in_param),
      .o_valid  (out_valid),
      .o_start  (out_start),
      .o_stop   (out_stop),
      .o_llr    (out_llr)
  );

  always #1 clk = ~clk;

  // Edge counter and watchdog
  longint unsigned edges = 0;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG) begin
      $fatal(1, "det: watchdog, no end after %0d cycles", WATCHDOG);
    end
  end

  // Expected output beats, and the edges that sampled the input beats
  typedef struct {
    logic                        start;
    logic                        stop;
    logic [LANES-1:0][LLR_W-1:0] llr;
    logic [LANES-1:0]            check_lane;
    logic [LANES-1:0]            zero_lane;
    logic [LANES-1:0]            one_lane;
  } expect_t;

  expect_t expected[$];
  longint unsigned sampled_edges[$];
  int mismatches = 0;
  int compared = 0;
  bit traffic = 1'b0;
  string case_name = "";

  // Generator state
  int unsigned seed_state;

  function automatic int unsigned next_random();
    seed_state = seed_state * 32'd1664525 + 32'd1013904223;
    return seed_state;
  endfunction

  // Drive one slot and note its sampling edge
  task automatic drive_slot(logic valid, logic start, logic stop, logic [LANES-1:0] erase,
                            logic [LANES-1:0][EQ_W-1:0] y, logic [LANES-1:0][LLR_W-1:0] apriori);
    in_valid <= valid;
    in_start <= start;
    in_stop <= stop;
    in_erase <= erase;
    in_y <= y;
    in_apriori <= apriori;
    @(posedge clk);
    if (valid) begin
      sampled_edges.push_back(edges);
    end
  endtask

  // Random parameters for slots that must not sample them
  function automatic det_param_t random_param();
    logic [PARAM_W-1:0] bits;
    for (int i = 0; i < PARAM_W; i += 32) begin
      bits[i+:32] = next_random();
    end
    return det_param_t'(bits);
  endfunction

  // Random beat fields
  function automatic logic [LANES-1:0][EQ_W-1:0] random_y();
    return {next_random(), next_random()};
  endfunction

  function automatic logic [LANES-1:0][LLR_W-1:0] random_apriori();
    return {next_random(), next_random()};
  endfunction

  // Reset with traffic before it, whose outputs may be leaving, and a beat in the edge where
  // reset ends, which the detector must ignore
  task automatic reset_under_traffic(int traffic_slots);
    rst_n <= 1'b1;
    traffic = 1'b1;
    for (int t = 0; t < traffic_slots; t++) begin
      in_param <= random_param();
      drive_slot(next_random() % 8 != 0, t == 0 || next_random() % 64 == 0, next_random() % 64 == 0,
                 8'(next_random()), random_y(), random_apriori());
    end
    rst_n <= 1'b0;
    for (int t = 0; t < 3 + int'(next_random() % 4); t++) begin
      drive_slot(1'b1, 1'b1, 1'b0, '0, random_y(), random_apriori());
    end
    rst_n <= 1'b1;
    in_param <= random_param();
    in_valid <= 1'b1;
    in_start <= 1'b1;
    @(posedge clk);
    traffic = 1'b0;
    sampled_edges.delete();
  endtask

  // Compare every output beat, leaving out the traffic before a reset. The outputs registered
  // at one edge are seen here at the next.
  always @(posedge clk) begin
    if (!traffic && rst_n && out_valid) begin
      expect_t e;
      longint unsigned sample_edge;
      if (expected.size() == 0 || sampled_edges.size() == 0) begin
        $fatal(1, "det: %s unexpected output beat at edge %0d", case_name, edges);
      end
      e = expected.pop_front();
      sample_edge = sampled_edges.pop_front();
      if (edges - 1 - sample_edge != LATENCY) begin
        $fatal(1, "det: %s latency %0d, expected %0d", case_name, edges - 1 - sample_edge, LATENCY);
      end
      if (out_start !== e.start || out_stop !== e.stop) begin
        $fatal(1, "det: %s markers %b%b, expected %b%b at output beat %0d", case_name, out_start,
               out_stop, e.start, e.stop, compared);
      end
      for (int l = 0; l < LANES; l++) begin
        logic signed [LLR_W-1:0] value;
        value = signed'(out_llr[l]);
        if (e.check_lane[l] && out_llr[l] !== e.llr[l]) begin
          $display("det: %s beat %0d lane %0d llr %0d, expected %0d", case_name, compared, l,
                   value, signed'(e.llr[l]));
          mismatches++;
        end
        if (e.zero_lane[l] && value <= 0) begin
          $display("det: %s beat %0d lane %0d llr %0d, bit 0 expected", case_name, compared, l,
                   value);
          mismatches++;
        end
        if (e.one_lane[l] && value >= 0) begin
          $display("det: %s beat %0d lane %0d llr %0d, bit 1 expected", case_name, compared, l,
                   value);
          mismatches++;
        end
        if (value == -32) begin
          $display("det: %s beat %0d lane %0d llr -32 outside the range", case_name, compared, l);
          mismatches++;
        end
      end
      if (mismatches > 20) begin
        $fatal(1, "det: %s too many mismatches", case_name);
      end
      compared++;
    end else if (!traffic && rst_n && (out_start || out_stop || out_llr != '0)) begin
      $fatal(1, "det: %s outputs not zero while o_valid is low at edge %0d", case_name, edges);
    end
  end

  // Run idle slots until every expected beat has left
  task automatic drain();
    for (int t = 0; t < LATENCY + 8; t++) begin
      in_param <= random_param();
      drive_slot(1'b0, next_random() % 2 == 0, next_random() % 2 == 0, 8'(next_random()),
                 random_y(), random_apriori());
    end
    if (expected.size() != 0) begin
      $fatal(1, "det: %s %0d output beats missing", case_name, expected.size());
    end
  endtask

  // Open a vector file and skip to its next data line
  function automatic int next_line(int fd, output string line);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() > 0 && line.getc(0) != "#" && line.getc(0) != "\n") begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int open_file(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "det: cannot open %s", path);
    end
    return fd;
  endfunction

  // Run one model case
  task automatic run_case(string dir, string name);
    int fd_in;
    int fd_par;
    int fd_out;
    string line;
    int slots = 0;
    int starts = 0;
    case_name = name;
    fd_in = open_file({dir, "/", name, ".in"});
    fd_par = open_file({dir, "/", name, ".par"});
    fd_out = open_file({dir, "/", name, ".out"});

    // Load the expected beats
    while (next_line(
        fd_out, line
    )) begin
      expect_t e;
      logic [3:0] start;
      logic [3:0] stop;
      logic [LANES*LLR_W-1:0] llr;
      if ($sscanf(line, "%h %h %h", start, stop, llr) != 3) begin
        $fatal(1, "det: %s unparsed output line: %s", name, line);
      end
      e.start = start[0];
      e.stop = stop[0];
      e.llr = llr;
      e.check_lane = '1;
      e.zero_lane = '0;
      e.one_lane = '0;
      expected.push_back(e);
    end
    $fclose(fd_out);
    $display("det: case %s, %0d output beats expected", name, expected.size());

    reset_under_traffic(int'(next_random() % 300));
    in_param <= random_param();
    while (next_line(
        fd_in, line
    )) begin
      logic [3:0] valid;
      logic [3:0] start;
      logic [3:0] stop;
      logic [LANES-1:0] erase;
      logic [LANES*EQ_W-1:0] y;
      logic [LANES*LLR_W-1:0] apriori;
      if ($sscanf(line, "%h %h %h %h %h %h", valid, start, stop, erase, y, apriori) != 6) begin
        $fatal(1, "det: %s unparsed input line %0d: %s", name, slots, line);
      end
      if (valid[0] && start[0]) begin
        string param_line;
        logic [PARAM_W-1:0] param;
        if (!next_line(fd_par, param_line) || $sscanf(param_line, "%h", param) != 1) begin
          $fatal(1, "det: %s no parameter line for start beat %0d", name, starts);
        end
        in_param <= det_param_t'(param);
        starts++;
      end else begin
        in_param <= random_param();
      end
      drive_slot(valid[0], start[0], stop[0], erase, y, apriori);
      slots++;
      if (slots % 1000 == 0) begin
        $display("det: %s slot %0d, %0d beats compared", name, slots, compared);
      end
    end
    $fclose(fd_in);
    $fclose(fd_par);
    if (slots == 0) begin
      $fatal(1, "det: %s has no input slots", name);
    end
    drain();
    $display("det: case %s done, %0d slots, %0d sectors", name, slots, starts);
  endtask

  // Noiseless sectors on a target with integer levels, checked by bit decisions
  task automatic run_ideal();
    det_param_t param;
    logic [3:0] history;
    case_name = "ideal";
    reset_under_traffic(211);
    for (int sector = 0; sector < IDEAL_SECTORS; sector++) begin
      int beats;
      beats = 2 + int'(next_random() % 200);
      param = random_param();
      param.g1 = 8'(4 * (int'(next_random() % 9) - 4));
      param.g2 = 8'(4 * (int'(next_random() % 5) - 2));
      param.head_known = sector % 2 == 0;
      param.pad_known = sector % 3 != 1;
      for (int c = 0; c < CONDS; c++) begin
        param.cond[c].p1 = '0;
        param.cond[c].p2 = '0;
        param.cond[c].p3 = '0;
        param.cond[c].bias = '0;
        param.cond[c].weight = 8'(32 + next_random() % 64);
        param.cond[c].offset = 5'(next_random() % 4);
      end
      history = param.head;
      $display("det: ideal sector %0d, %0d beats, g1 %0d g2 %0d", sector, beats,
               int'(signed'(param.g1)), int'(signed'(param.g2)));
      for (int beat = 0; beat < beats; beat++) begin
        logic [LANES-1:0] bits;
        logic [LANES-1:0][EQ_W-1:0] y;
        logic [LANES-1:0] erase;
        logic [LANES-1:0][LLR_W-1:0] apriori;
        expect_t e;
        logic stop;
        stop  = beat == beats - 1;
        bits  = stop ? param.pad : 8'(next_random());
        erase = (next_random() % 4 == 0) ? 8'(1 << (next_random() % 8)) : '0;
        for (int l = 0; l < LANES; l++) begin
          int level;
          level = (bits[l] ? 64 : -64) + (history[0] ? 1 : -1) * signed'(param.g1) +
              (history[1] ? 1 : -1) * signed'(param.g2);
          y[l] = EQ_W'(level / 4);
          history = {history[2:0], bits[l]};

          // Give half the bits an a priori LLR that agrees with them
          apriori[l] = '0;
          if (next_random() % 2 == 0) begin
            apriori[l] = LLR_W'(1 + next_random() % LLR_MAX);
            apriori[l] = bits[l] ? -apriori[l] : apriori[l];
          end
        end
        e.start = beat == 0;
        e.stop = stop;
        e.llr = '0;
        e.check_lane = '0;
        e.zero_lane = '0;
        e.one_lane = '0;
        for (int l = 0; l < LANES; l++) begin
          if (erase[l] || (stop && param.pad_known)) begin
            e.check_lane[l] = 1'b1;
          end else if (bits[l]) begin
            e.one_lane[l] = 1'b1;
          end else begin
            e.zero_lane[l] = 1'b1;
          end
        end
        expected.push_back(e);
        in_param <= (beat == 0) ? param : random_param();
        drive_slot(1'b1, beat == 0, stop, erase, y, apriori);
        if (next_random() % 5 == 0) begin
          for (int gap = 0; gap <= int'(next_random() % 3); gap++) begin
            in_param <= random_param();
            drive_slot(1'b0, 1'b1, 1'b1, 8'(next_random()), random_y(), random_apriori());
          end
        end
      end
    end
    drain();
    $display("det: ideal done, %0d beats compared", compared);
  endtask

  initial begin
    string dir;
    string mode;
    int fd;
    string name;
    seed_state = IDEAL_SEED;
    in_valid = 1'b0;
    in_start = 1'b0;
    in_stop = 1'b0;
    in_y = '0;
    in_erase = '0;
    in_apriori = '0;
    in_param = '0;
    repeat (4) @(posedge clk);
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "model";
    end
    if (mode == "ideal") begin
      run_ideal();
    end else begin
      int cases = 0;
      if (!$value$plusargs("vectors=%s", dir)) begin
        $fatal(1, "det: no +vectors folder given");
      end
      fd = open_file({dir, "/cases.txt"});
      while (next_line(
          fd, name
      )) begin
        while (name.len() > 0 && (name.getc(
            name.len() - 1
        ) == "\n" || name.getc(
            name.len() - 1
        ) == "\r" || name.getc(
            name.len() - 1
        ) == " ")) begin
          name = name.substr(0, name.len() - 2);
        end
        run_case(dir, name);
        cases++;
      end
      $fclose(fd);
      if (cases == 0) begin
        $fatal(1, "det: %s/cases.txt lists no case", dir);
      end
    end
    if (mismatches != 0 || compared == 0) begin
      $fatal(1, "det: FAIL, %0d mismatches in %0d beats", mismatches, compared);
    end
    $display("det: PASS, %0d beats compared", compared);
    $finish;
  end

endmodule
