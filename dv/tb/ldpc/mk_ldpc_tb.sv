// LDPC decoder testbench

module mk_ldpc_tb
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::PAYLOAD_BITS;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256,
    parameter int NB_MAX = 152,
    parameter int MB_MAX = 24,
    parameter int NNZ_MAX = 768,
    parameter int DEG_MAX = 64,
    parameter int INFO_BITS = PAYLOAD_BITS,
    parameter int WATCHDOG = 200000
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic code_we = 1'b0;
  logic [NNZ_W-1:0] code_addr = '0;
  logic [ENTRY_W-1:0] code_entry = '0;
  logic [LAYER_W-1:0] code_mb = '0;
  logic [COL_W-1:0] code_nb = '0;
  logic load_valid = 1'b0;
  logic [COL_W-1:0] load_column = '0;
  logic [Z*LLR_W-1:0] load_llr = '0;
  logic start = 1'b0;
  logic [ITER_W-1:0] iter_limit = '0;
  logic abort = 1'b0;
  logic busy;
  logic done;
  logic converged;
  logic [ITER_W-1:0] iterations;
  logic abort_done;
  logic hd_re = 1'b0;
  logic [COL_W-1:0] hd_column = '0;
  logic hd_valid;
  logic [Z-1:0] hd_data;

  mk_ldpc #(
      .Z        (Z),
      .NB_MAX   (NB_MAX),
      .MB_MAX   (MB_MAX),
      .NNZ_MAX  (NNZ_MAX),
      .DEG_MAX  (DEG_MAX),
      .INFO_BITS(INFO_BITS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_code_we    (code_we),
      .i_code_addr  (code_addr),
      .i_code_entry (code_entry),
      .i_code_mb    (code_mb),
      .i_code_nb    (code_nb),
      .i_load_valid (load_valid),
      .i_load_column(load_column),
      .i_load_llr   (load_llr),
      .i_start      (start),
      .i_iter_limit (iter_limit),
      .i_abort      (abort),
      .o_busy       (busy),
      .o_done       (done),
      .o_converged  (converged),
      .o_iterations (iterations),
      .o_abort_done (abort_done),
      .i_hd_re      (hd_re),
      .i_hd_column  (hd_column),
      .o_hd_valid   (hd_valid),
      .o_hd_data    (hd_data)
  );

  always #1 clk = ~clk;

  // Cycle counter and watchdog
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(WATCHDOG)) begin
      $fatal(1, "ldpc: watchdog, no progress for %0d cycles at cycle %0d", WATCHDOG, cycle);
    end
  end

  // Count completion pulses
  int done_pulses = 0;
  int abort_pulses = 0;
  always @(posedge clk) begin
    if (rst_n && done) done_pulses <= done_pulses + 1;
    if (rst_n && abort_done) abort_pulses <= abort_pulses + 1;
  end

  int fd;
  string path;
  string keyword;
  int z_file;
  int mb;
  int nb;
  int info_bits;
  int blocks;
  int cases;
  int file_cases;
  int reset_case = -1;
  int reset_cycle = 0;
  int normal_cases;
  int aborted_cases;
  int failures;
  longint unsigned cycles_total;
  longint unsigned iterations_total;
  int few_iterations;
  int many_iterations;
  longint unsigned few_cycles;
  longint unsigned many_cycles;

  // Read the next keyword, skipping comment lines
  function automatic int read_keyword();
    string rest;
    forever begin
      if ($fscanf(fd, "%s", keyword) != 1) return 0;
      if (keyword.len() == 0 || keyword[0] != "#") return 1;
      void'($fgets(rest, fd));
    end
  endfunction

  task automatic expect_keyword(input string want);
    if (read_keyword() != 1 || keyword != want) begin
      $fatal(1, "ldpc: vector file %s: expected '%s', found '%s'", path, want, keyword);
    end
  endtask

  task automatic load_code();
    int value;
    expect_keyword("code");
    if ($fscanf(fd, "%d %d %d %d %d", z_file, mb, nb, info_bits, blocks) != 5) begin
      $fatal(1, "ldpc: bad code line in %s", path);
    end
    if (z_file != Z || info_bits != INFO_BITS || nb > NB_MAX || mb > MB_MAX || blocks > NNZ_MAX) begin
      $fatal(1, "ldpc: code Z=%0d INFO_BITS=%0d NB=%0d MB=%0d blocks=%0d does not fit this build",
             z_file, info_bits, nb, mb, blocks);
    end
    $display("ldpc: code %0d x %0d, Z = %0d, %0d blocks", mb, nb, Z, blocks);
    code_mb = LAYER_W'(mb);
    code_nb = COL_W'(nb);
    for (int i = 0; i < blocks; i++) begin
      expect_keyword("e");
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "ldpc: bad entry %0d", i);
      @(negedge clk);
      code_we = 1'b1;
      code_addr = NNZ_W'(i);
      code_entry = ENTRY_W'(value);
    end
    @(negedge clk);
    code_we = 1'b0;
  endtask

  // Run one case and compare it with the model
  task automatic run_case(output bit more);
    int index;
    int limit;
    int abort_at;
    int expect_iterations;
    int expect_converged;
    int expect_cycles;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    logic [Z*LLR_W-1:0] llr[NB_MAX];
    logic [Z-1:0] expect_hd;
    int k_columns;

    if (read_keyword() != 1) $fatal(1, "ldpc: vector file %s ends without 'end'", path);
    if (keyword == "end") begin
      int count;
      void'($fscanf(fd, "%d", count));
      if (count != file_cases)
        $fatal(1, "ldpc: file lists %0d cases, %0d were run", count, file_cases);
      more = 1'b0;
      return;
    end
    if (keyword != "case") $fatal(1, "ldpc: expected 'case', found '%s'", keyword);
    if ($fscanf(fd, "%d %d %d", index, limit, abort_at) != 3) $fatal(1, "ldpc: bad case line");
    for (int c = 0; c < nb; c++) begin
      expect_keyword("l");
      if ($fscanf(fd, "%h", llr[c]) != 1)
        $fatal(1, "ldpc: bad LLR line, case %0d column %0d", index, c);
    end

    // Load the columns and start, and after a reset in mid-decode load again
    // in the first cycle after the reset
    @(negedge clk);
    for (int attempt = 0; attempt < 2; attempt++) begin
      for (int c = 0; c < nb; c++) begin
        load_valid = 1'b1;
        load_column = COL_W'(c);
        load_llr = llr[c];
        @(negedge clk);
      end
      load_valid = 1'b0;
      start = 1'b1;
      iter_limit = ITER_W'(limit);
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
      if (attempt != 0 || cases != reset_case) break;
      while (cycle < start_cycle + longint'(reset_cycle)) begin
        if (done || abort_done) $fatal(1, "ldpc: case %0d ended before its reset cycle", index);
        @(negedge clk);
      end
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      $display("ldpc: reset in cycle %0d of case %0d, the case restarts", reset_cycle, index);
    end

    // Abort in the requested cycle
    if (abort_at != 0) begin
      while (cycle < start_cycle + longint'(abort_at)) begin
        if (done) $fatal(1, "ldpc: case %0d ended before its abort cycle", index);
        @(negedge clk);
      end
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      while (!abort_done) begin
        if (done) $fatal(1, "ldpc: case %0d raised done after its abort", index);
        @(negedge clk);
      end
      end_cycle = cycle;
      expect_keyword("a");
      if ($fscanf(fd, "%d", expect_cycles) != 1) $fatal(1, "ldpc: bad abort line");
      if (end_cycle - start_cycle != longint'(expect_cycles)) begin
        $display("ldpc: FAIL case %0d abort-done after %0d cycles, model %0d", index,
                 end_cycle - start_cycle, expect_cycles);
        failures++;
      end else begin
        $display("ldpc: case %0d aborted at %0d, abort-done after %0d cycles", index, abort_at,
                 expect_cycles);
      end
      last_progress = cycle;
      cases++;
      file_cases++;
      aborted_cases++;
      more = 1'b1;
      return;
    end

    while (!done) @(negedge clk);
    end_cycle = cycle;
    k_columns = nb - mb;
    expect_keyword("d");
    for (int c = 0; c < k_columns; c++) begin
      if (c != 0) expect_keyword("d");
      if ($fscanf(fd, "%h", expect_hd) != 1) $fatal(1, "ldpc: bad decision line");
      @(negedge clk);
      hd_re = 1'b1;
      hd_column = COL_W'(c);
      @(negedge clk);
      hd_re = 1'b0;
      @(negedge clk);
      if (!hd_valid) $fatal(1, "ldpc: no hard-decision answer for column %0d", c);
      if (hd_data !== expect_hd) begin
        $display("ldpc: FAIL case %0d column %0d decisions differ\n  rtl   %h\n  model %h", index,
                 c, hd_data, expect_hd);
        failures++;
      end
    end
    expect_keyword("r");
    if ($fscanf(fd, "%d %d %d", expect_iterations, expect_converged, expect_cycles) != 3) begin
      $fatal(1, "ldpc: bad result line");
    end
    if (int'(iterations) != expect_iterations || int'(converged) != expect_converged ||
        end_cycle - start_cycle != longint'(expect_cycles)) begin
      $display("ldpc: FAIL case %0d rtl %0d iterations converged %0d cycles %0d, model %0d %0d %0d",
               index, iterations, converged, end_cycle - start_cycle, expect_iterations,
               expect_converged, expect_cycles);
      failures++;
    end else begin
      $display(
          "ldpc: case %0d limit %0d: %0d iterations, converged %0d, %0d cycles (%0d per iteration)",
          index, limit, expect_iterations, expect_converged, expect_cycles,
          expect_cycles / expect_iterations);
    end
    // Compare converged decodes only, which all end the same way
    if (converged && (few_iterations == 0 || int'(iterations) < few_iterations)) begin
      few_iterations = int'(iterations);
      few_cycles = end_cycle - start_cycle;
    end
    if (converged && int'(iterations) > many_iterations) begin
      many_iterations = int'(iterations);
      many_cycles = end_cycle - start_cycle;
    end
    cycles_total += end_cycle - start_cycle;
    iterations_total += longint'(iterations);
    last_progress = cycle;
    cases++;
    file_cases++;
    normal_cases++;
    more = 1'b1;
  endtask

  initial begin
    bit more;
    string files[$];
    string name;
    if ($value$plusargs("vectors=%s", name)) files.push_back(name);
    if ($value$plusargs("vectors2=%s", name)) files.push_back(name);
    if ($value$plusargs("vectors3=%s", name)) files.push_back(name);
    if ($value$plusargs("vectors4=%s", name)) files.push_back(name);
    if (files.size() == 0) $fatal(1, "ldpc: no +vectors=<file> given");
    void'($value$plusargs("reset_case=%d", reset_case));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));

    cases = 0;
    normal_cases = 0;
    aborted_cases = 0;
    failures = 0;
    cycles_total = 0;
    iterations_total = 0;

    // Reset, then run every file
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    foreach (files[f]) begin
      path = files[f];
      fd   = $fopen(path, "r");
      if (fd == 0) $fatal(1, "ldpc: cannot open vector file %s", path);
      $display("ldpc: vectors from %s", path);
      @(negedge clk);
      load_code();
      file_cases = 0;
      few_iterations = 0;
      many_iterations = 0;
      more = 1'b1;
      while (more) run_case(more);
      $fclose(fd);

      // Report the cost of one more iteration for this code and order
      if (many_iterations > few_iterations) begin
        $display("ldpc: %s: %0d cycles per iteration (%0d iterations in %0d cycles, %0d in %0d)",
                 path, (many_cycles - few_cycles) / longint'(many_iterations - few_iterations),
                 many_iterations, many_cycles, few_iterations, few_cycles);
      end
    end

    if (cases == 0) $fatal(1, "ldpc: no cases in %s", path);
    repeat (4) @(negedge clk);
    if (done_pulses != normal_cases || abort_pulses != aborted_cases) begin
      $fatal(1, "ldpc: %0d done and %0d abort-done pulses for %0d and %0d cases", done_pulses,
             abort_pulses, normal_cases, aborted_cases);
    end
    $display("ldpc: %0d cases, %0d iterations in %0d cycles", cases, iterations_total,
             cycles_total);
    if (failures != 0) $fatal(1, "ldpc: %0d mismatches", failures);
    $display("ldpc: PASS");
    $finish;
  end

endmodule
