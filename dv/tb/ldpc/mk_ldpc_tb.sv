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

  typedef logic [Z*APP_W-1:0] app_word_t;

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
  logic resume = 1'b0;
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
  logic app_re = 1'b0;
  logic [COL_W-1:0] app_column = '0;
  logic app_valid;
  app_word_t app_data;
  logic app_we = 1'b0;
  logic [COL_W-1:0] app_wcolumn = '0;
  app_word_t app_wdata = '0;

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
      .i_resume     (resume),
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
      .o_hd_data    (hd_data),
      .i_app_re     (app_re),
      .i_app_column (app_column),
      .o_app_valid  (app_valid),
      .o_app_data   (app_data),
      .i_app_we     (app_we),
      .i_app_wcolumn(app_wcolumn),
      .i_app_wdata  (app_wdata)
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
  int resume_test = 0;
  int replay_test = 0;
  int model_check = 1;
  int normal_cases;
  int aborted_cases;
  int resumed_cases;
  int replayed_cases;
  int early_cases;
  int stuck_cases;
  int stuck_test = 0;
  int resume_misuse = 0;
  int model_failures;
  int check_failures;
  longint unsigned cycles_total;
  longint unsigned iterations_total;
  int few_iterations;
  int many_iterations;
  longint unsigned few_cycles;
  longint unsigned many_cycles;
  longint unsigned converged_cycles;
  int converged_iterations;
  int converged_count;
  int unsigned seed_state = 32'd7;

  // Code as loaded, in list order
  int code_column[NNZ_MAX];
  int code_shift[NNZ_MAX];
  int code_value[NNZ_MAX];
  int layer_start[MB_MAX+1];

  // Reference decoder state, written from the specification
  int ref_llr[NB_MAX*Z];
  int ref_app[NB_MAX*Z];
  int ref_n1[MB_MAX][Z];
  int ref_n2[MB_MAX][Z];
  int ref_index[MB_MAX][Z];
  bit ref_total[MB_MAX][Z];
  bit ref_sign[NNZ_MAX][Z];
  bit ref_kept[MB_MAX];

  // Decisions and APP values read from the decoder
  bit rtl_decision[NB_MAX*Z];
  int rtl_app[NB_MAX*Z];

  // Return the upper half of the state, because the low bits of this
  // generator repeat with short periods
  function automatic int unsigned next_random();
    seed_state = seed_state * 32'd1664525 + 32'd1013904223;
    return seed_state >> 16;
  endfunction

  function automatic bit is_shortened(int bit_index);
    return bit_index >= INFO_BITS && bit_index < (nb - mb) * Z;
  endfunction

  function automatic int saturate(int value);
    if (value > APP_MAX) return APP_MAX;
    if (value < -APP_MAX) return -APP_MAX;
    return value;
  endfunction

  // Run layers as the specification orders them
  task automatic ref_decode(input int limit, input bit keep, output int ref_iterations,
                            output bit ref_converged);
    int streak;
    if (limit == 0) limit = 1;
    if (!keep) begin
      foreach (ref_kept[r]) ref_kept[r] = 1'b0;
    end
    streak = 0;
    ref_iterations = 0;
    ref_converged = 1'b0;
    for (int iteration = 1; iteration <= limit; iteration++) begin
      for (int r = 0; r < mb; r++) begin
        int first = layer_start[r];
        int degree = layer_start[r+1] - first;
        bit satisfied = 1'b1;
        bit flipped = 1'b0;
        for (int i = 0; i < Z; i++) begin
          int bits[DEG_MAX];
          int q[DEG_MAX];
          bit hard[DEG_MAX];
          bit sign[DEG_MAX];
          int min1 = MAG_MAX;
          int min2 = MAG_MAX;
          int index = 0;
          bit total = 1'b0;
          bit parity = 1'b0;
          int n1;
          int n2;
          for (int k = 0; k < degree; k++) begin
            int old = 0;
            int magnitude;
            bits[k] = code_column[first+k] * Z + ((i + code_shift[first+k]) % Z);
            hard[k] = ref_app[bits[k]] < 0;
            if (ref_kept[r]) begin
              magnitude = (k == ref_index[r][i]) ? ref_n2[r][i] : ref_n1[r][i];
              old = (ref_total[r][i] ^ ref_sign[first+k][i]) ? -magnitude : magnitude;
            end
            q[k] = ref_app[bits[k]] - old;
            sign[k] = q[k] < 0;
            magnitude = sign[k] ? -q[k] : q[k];
            if (magnitude > MAG_MAX) magnitude = MAG_MAX;
            if (magnitude < min1) begin
              min2  = min1;
              min1  = magnitude;
              index = k;
            end else if (magnitude < min2) begin
              min2 = magnitude;
            end
            total ^= sign[k];
          end
          n1 = (3 * min1 + 2) / 4;
          n2 = (3 * min2 + 2) / 4;
          for (int k = 0; k < degree; k++) begin
            int magnitude = (k == index) ? n2 : n1;
            int message = (total ^ sign[k]) ? -magnitude : magnitude;
            int updated = saturate(q[k] + message);
            if ((updated < 0) != hard[k]) flipped = 1'b1;
            parity ^= (updated < 0);
            ref_app[bits[k]] = is_shortened(bits[k]) ? APP_MAX : updated;
            ref_sign[first+k][i] = sign[k];
          end
          if (parity) satisfied = 1'b0;
          ref_n1[r][i] = n1;
          ref_n2[r][i] = n2;
          ref_index[r][i] = index;
          ref_total[r][i] = total;
        end
        ref_kept[r] = 1'b1;

        // Apply the stop rule after every layer
        if (!satisfied) streak = 0;
        else if (flipped) streak = 1;
        else streak++;
        if (streak == mb) begin
          ref_iterations = iteration;
          ref_converged  = 1'b1;
          return;
        end
      end
      ref_iterations = iteration;
    end
  endtask

  // Read the next keyword, skipping comment lines
  string pending_keyword = "";

  function automatic int read_keyword();
    string rest;
    if (pending_keyword != "") begin
      keyword = pending_keyword;
      pending_keyword = "";
      return 1;
    end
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
    int layer;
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
    layer = 0;
    layer_start[0] = 0;
    for (int i = 0; i < blocks; i++) begin
      expect_keyword("e");
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "ldpc: bad entry %0d", i);
      code_value[i]  = value;
      code_column[i] = value & 'hff;
      code_shift[i]  = (value >> 8) & 'hff;
      if (((value >> 16) & 1) != 0) begin
        layer++;
        layer_start[layer] = i + 1;
      end
      @(negedge clk);
      code_we = 1'b1;
      code_addr = NNZ_W'(i);
      code_entry = ENTRY_W'(value);
    end
    @(negedge clk);
    code_we = 1'b0;
    if (layer != mb) $fatal(1, "ldpc: %0d layer ends for %0d layers", layer, mb);
  endtask

  // Read every column through the APP port, one column every three cycles
  task automatic read_app();
    for (int c = 0; c < nb; c++) begin
      @(negedge clk);
      app_re = 1'b1;
      app_column = COL_W'(c);
      @(negedge clk);
      app_re = 1'b0;
      @(negedge clk);
      if (!app_valid) $fatal(1, "ldpc: no APP answer for column %0d", c);
      for (int i = 0; i < Z; i++) begin
        rtl_app[c*Z+i] = int'($signed(app_data[i*APP_W+:APP_W]));
      end
    end
  endtask

  // Read every column through the hard-decision port
  task automatic read_decisions();
    for (int c = 0; c < nb; c++) begin
      @(negedge clk);
      hd_re = 1'b1;
      hd_column = COL_W'(c);
      @(negedge clk);
      hd_re = 1'b0;
      @(negedge clk);
      if (!hd_valid) $fatal(1, "ldpc: no hard-decision answer for column %0d", c);
      for (int i = 0; i < Z; i++) rtl_decision[c*Z+i] = hd_data[i];
    end
  endtask

  // Count the odd checks of the decisions read from the decoder
  function automatic int odd_checks();
    int odd = 0;
    for (int r = 0; r < mb; r++) begin
      for (int i = 0; i < Z; i++) begin
        bit parity = 1'b0;
        for (int b = layer_start[r]; b < layer_start[r+1]; b++) begin
          parity ^= rtl_decision[code_column[b]*Z+((i+code_shift[b])%Z)];
        end
        odd += int'(parity);
      end
    end
    return odd;
  endfunction

  // Compare the decoder with the reference and check the stop
  task automatic check_decode(input string label, input int ref_iterations,
                              input bit ref_converged);
    int app_errors = 0;
    int decision_errors = 0;
    int odd;
    read_app();
    read_decisions();
    for (int j = 0; j < nb * Z; j++) begin
      if (rtl_app[j] != ref_app[j]) app_errors++;
      if (rtl_decision[j] != (rtl_app[j] < 0)) decision_errors++;
    end
    odd = odd_checks();
    if (app_errors != 0 || decision_errors != 0 || int'(iterations) != ref_iterations ||
        converged != ref_converged || (converged && odd != 0)) begin
      $display("ldpc: FAIL %s: %0d APP values differ from the reference, %0d decisions from the APP signs, rtl %0d iterations converged %0d, reference %0d %0d, %0d odd checks",
               label, app_errors, decision_errors, iterations, converged, ref_iterations,
               ref_converged, odd);
      check_failures++;
    end else begin
      $display("ldpc: %s matches the reference, %0d iterations, converged %0d, %0d odd checks",
               label, ref_iterations, ref_converged, odd);
    end
  endtask

  // Compare d and optional v lines with what the decoder holds
  task automatic check_model_lines(input int index);
    logic [Z-1:0] expect_hd;
    app_word_t expect_app;
    for (int c = 0; c < nb - mb; c++) begin
      expect_keyword("d");
      if ($fscanf(fd, "%h", expect_hd) != 1) $fatal(1, "ldpc: bad decision line");
      for (int i = 0; i < Z; i++) begin
        if (rtl_decision[c*Z+i] != expect_hd[i]) begin
          if (model_check != 0) begin
            $display("ldpc: FAIL case %0d column %0d lane %0d decision differs from the model",
                     index, c, i);
            model_failures++;
          end
          break;
        end
      end
    end
    if (read_keyword() != 1) $fatal(1, "ldpc: vector file %s ends inside a case", path);
    if (keyword == "v") begin
      for (int c = 0; c < nb; c++) begin
        if (c != 0) expect_keyword("v");
        if ($fscanf(fd, "%h", expect_app) != 1) $fatal(1, "ldpc: bad APP line");
        for (int i = 0; i < Z; i++) begin
          if (rtl_app[c*Z+i] != int'($signed(expect_app[i*APP_W+:APP_W]))) begin
            if (model_check != 0) begin
              $display("ldpc: FAIL case %0d column %0d lane %0d APP differs from the model", index,
                       c, i);
              model_failures++;
            end
            break;
          end
        end
      end
      expect_keyword("r");
    end else if (keyword != "r") begin
      $fatal(1, "ldpc: vector file %s: expected 'v' or 'r', found '%s'", path, keyword);
    end
  endtask

  task automatic check_model_result(input int index, input int limit, input longint unsigned cycles);
    int expect_iterations;
    int expect_converged;
    int expect_cycles;
    if ($fscanf(fd, "%d %d %d", expect_iterations, expect_converged, expect_cycles) != 3) begin
      $fatal(1, "ldpc: bad result line");
    end
    if (model_check == 0) begin
      $display("ldpc: case %0d limit %0d: %0d iterations, converged %0d, %0d cycles", index, limit,
               iterations, converged, cycles);
    end else if (int'(iterations) != expect_iterations || int'(converged) != expect_converged ||
        cycles != longint'(expect_cycles)) begin
      $display("ldpc: FAIL case %0d rtl %0d iterations converged %0d cycles %0d, model %0d %0d %0d",
               index, iterations, converged, cycles, expect_iterations, expect_converged,
               expect_cycles);
      model_failures++;
    end else begin
      $display("ldpc: case %0d limit %0d: %0d iterations, converged %0d, %0d cycles as the model",
               index, limit, expect_iterations, expect_converged, expect_cycles);
    end
  endtask

  // Start a decode and wait for its end
  task automatic run_decode(input int limit, input bit keep, output longint unsigned cycles);
    longint unsigned start_cycle;
    start = 1'b1;
    resume = keep;
    iter_limit = ITER_W'(limit);
    start_cycle = cycle;
    @(negedge clk);
    start  = 1'b0;
    resume = 1'b0;
    while (!done) @(negedge clk);
    cycles = cycle - start_cycle;
  endtask

  // Write APP columns through the port, one per cycle
  task automatic write_app(input int values[NB_MAX*Z]);
    @(negedge clk);
    for (int c = 0; c < nb; c++) begin
      app_we = 1'b1;
      app_wcolumn = COL_W'(c);
      for (int i = 0; i < Z; i++) app_wdata[i*APP_W+:APP_W] = APP_W'(values[c*Z+i]);
      @(negedge clk);
    end
    app_we = 1'b0;
  endtask

  // Continue the decode with changed channel values and kept messages
  task automatic resume_with_new_channel(input int index);
    int values[NB_MAX*Z];
    int ref_iterations;
    bit ref_converged;
    longint unsigned cycles;
    int limit;
    for (int j = 0; j < nb * Z; j++) begin
      int change = int'(next_random() % 9) - 4;
      int fresh = ref_llr[j] + change;
      if (fresh > 31) fresh = 31;
      if (fresh < -31) fresh = -31;
      values[j] = is_shortened(j) ? APP_MAX : saturate(rtl_app[j] - ref_llr[j] + fresh);
      ref_app[j] = values[j];
      ref_llr[j] = fresh;
    end
    limit = 1 + int'(next_random() % 4);
    write_app(values);
    run_decode(limit, 1'b1, cycles);
    ref_decode(limit, 1'b1, ref_iterations, ref_converged);
    check_decode($sformatf("case %0d resume limit %0d (%0d cycles)", index, limit, cycles),
                 ref_iterations, ref_converged);
    resumed_cases++;
  endtask

  // Decode noisy channel values of a codeword the testbench has checked
  task automatic replay_codeword(input int index);
    bit word[NB_MAX*Z];
    int ref_iterations;
    bit ref_converged;
    longint unsigned cycles;
    int wrong = 0;
    for (int j = 0; j < nb * Z; j++) word[j] = rtl_decision[j];
    @(negedge clk);
    for (int c = 0; c < nb; c++) begin
      load_valid  = 1'b1;
      load_column = COL_W'(c);
      for (int i = 0; i < Z; i++) begin
        int magnitude = 4 + int'(next_random() % 28);
        int value = word[c*Z+i] ? -magnitude : magnitude;
        // Flip one value in 64 to a weak wrong sign
        if (next_random() % 64 == 0) value = word[c*Z+i] ? 2 : -2;
        load_llr[i*LLR_W+:LLR_W] = LLR_W'(value);
        ref_llr[c*Z+i] = value;
        ref_app[c*Z+i] = is_shortened(c * Z + i) ? APP_MAX : value;
      end
      @(negedge clk);
    end
    load_valid = 1'b0;
    run_decode(20, 1'b0, cycles);
    ref_decode(20, 1'b0, ref_iterations, ref_converged);
    check_decode($sformatf("case %0d replay (%0d cycles)", index, cycles), ref_iterations,
                 ref_converged);
    for (int j = 0; j < nb * Z; j++) wrong += int'(rtl_decision[j] != word[j]);
    if (!converged || wrong != 0) begin
      $display("ldpc: FAIL case %0d replay: converged %0d, %0d bits differ from the codeword",
               index, converged, wrong);
      check_failures++;
    end
    replayed_cases++;
  endtask

  // Write column 0 and read it back one and two cycles later, which must
  // return the old and the new values
  task automatic check_port_timing();
    app_word_t old_word;
    app_word_t new_word;
    app_word_t seen_old;
    app_word_t seen_new;
    @(negedge clk);
    app_re = 1'b1;
    app_column = '0;
    @(negedge clk);
    app_re = 1'b0;
    @(negedge clk);
    old_word = app_data;
    for (int i = 0; i < Z; i++) begin
      new_word[i*APP_W+:APP_W] = is_shortened(i) ? APP_W'(APP_MAX) : APP_W'(int'(next_random() % 255) - 127);
    end
    app_we = 1'b1;
    app_wcolumn = '0;
    app_wdata = new_word;
    @(negedge clk);
    app_we = 1'b0;
    app_re = 1'b1;
    @(negedge clk);
    @(negedge clk);
    app_re = 1'b0;
    seen_old = app_data;
    if (!app_valid) $fatal(1, "ldpc: no APP answer in the port timing check");
    @(negedge clk);
    seen_new = app_data;
    if (!app_valid) $fatal(1, "ldpc: no APP answer in the port timing check");
    if (seen_old !== old_word || seen_new !== new_word) begin
      $display("ldpc: FAIL APP port: a read one cycle after a write must return the old values and a read two cycles after it the new ones");
      check_failures++;
    end else begin
      $display("ldpc: APP port returns the old column one cycle after a write and the new one two cycles after it");
    end
  endtask

  // Decode a word written at full confidence, either the zero codeword or
  // the zero codeword with one bit held wrong, which no check can flip
  task automatic stuck_word(input bit wrong);
    int values[NB_MAX*Z];
    int ref_iterations;
    bit ref_converged;
    longint unsigned cycles;
    int position;
    string name;
    name = wrong ? "stuck" : "zero";
    position = int'(next_random() % ((nb - mb) * Z));
    if (is_shortened(position)) position = position % INFO_BITS;
    for (int j = 0; j < nb * Z; j++) begin
      values[j] = (wrong && j == position) ? -APP_MAX : APP_MAX;
      ref_app[j] = values[j];
    end
    write_app(values);
    run_decode(3, 1'b0, cycles);
    ref_decode(3, 1'b0, ref_iterations, ref_converged);
    check_decode($sformatf("%s word (%0d cycles)", name, cycles), ref_iterations, ref_converged);
    if (wrong ? (converged || int'(iterations) != 3) : (!converged || int'(iterations) != 1)) begin
      $display("ldpc: FAIL %s word: %0d iterations, converged %0d", name, iterations, converged);
      check_failures++;
    end
    stuck_cases++;
  endtask

  // Drive three resumes that break the resume rule and one legal resume. The decoder does not
  // check the rule itself, so only a_resume_after_done sees them, and the make target requires it
  // to fail after exactly the three illegal starts printed here.
  task automatic misuse_resume();
    longint unsigned cycles;
    @(negedge clk);
    for (int c = 0; c < nb; c++) begin
      load_valid = 1'b1;
      load_column = COL_W'(c);
      load_llr = '0;
      @(negedge clk);
    end
    load_valid = 1'b0;

    // Resume after reset and a code load, with no decode yet
    $display("ldpc: illegal resume at %0t after reset and a code load", $time);
    run_decode(1, 1'b1, cycles);
    repeat (4) @(negedge clk);

    // Resume right after a decode that ended with done
    $display("ldpc: legal resume at %0t after done", $time);
    run_decode(1, 1'b1, cycles);
    repeat (4) @(negedge clk);

    // Resume after an abort
    start = 1'b1;
    iter_limit = ITER_W'(8);
    @(negedge clk);
    start = 1'b0;
    repeat (20) @(negedge clk);
    if (done || abort_done) $fatal(1, "ldpc: misuse decode ended before its abort");
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    while (!abort_done) @(negedge clk);
    repeat (4) @(negedge clk);
    $display("ldpc: illegal resume at %0t after an abort", $time);
    run_decode(1, 1'b1, cycles);
    repeat (4) @(negedge clk);

    // Resume after a code write that follows a done
    run_decode(1, 1'b0, cycles);
    repeat (4) @(negedge clk);
    code_we = 1'b1;
    code_addr = '0;
    code_entry = ENTRY_W'(code_value[0]);
    @(negedge clk);
    code_we = 1'b0;
    repeat (4) @(negedge clk);
    $display("ldpc: illegal resume at %0t after a code write", $time);
    run_decode(1, 1'b1, cycles);
    repeat (4) @(negedge clk);
    $display("ldpc: resume misuse: 3 illegal and 1 legal resumes driven");
  endtask

  // Run one case and compare it with the model and the reference
  task automatic run_case(output bit more);
    int index;
    int limit;
    int abort_at;
    int expect_cycles;
    int ref_iterations;
    bit ref_converged;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    logic [Z*LLR_W-1:0] llr[NB_MAX];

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
      for (int i = 0; i < Z; i++) begin
        ref_llr[c*Z+i] = int'($signed(llr[c][i*LLR_W+:LLR_W]));
        ref_app[c*Z+i] = is_shortened(c * Z + i) ? APP_MAX : ref_llr[c*Z+i];
      end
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
      while (cycle < start_cycle + longint'(abort_at) && !done) @(negedge clk);
      if (done) begin
        expect_keyword("a");
        if ($fscanf(fd, "%d", expect_cycles) != 1) $fatal(1, "ldpc: bad abort line");
        $display("ldpc: FAIL case %0d ended after %0d cycles, before its abort cycle %0d", index,
                 cycle - start_cycle, abort_at);
        model_failures++;
        early_cases++;
        last_progress = cycle;
        cases++;
        file_cases++;
        more = 1'b1;
        return;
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
      if (model_check != 0 && end_cycle - start_cycle != longint'(expect_cycles)) begin
        $display("ldpc: FAIL case %0d abort-done after %0d cycles, model %0d", index,
                 end_cycle - start_cycle, expect_cycles);
        model_failures++;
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
    ref_decode(limit, 1'b0, ref_iterations, ref_converged);
    check_decode($sformatf("case %0d", index), ref_iterations, ref_converged);
    check_model_lines(index);
    check_model_result(index, limit, end_cycle - start_cycle);

    // Compare converged decodes only, which all end the same way
    if (converged && (few_iterations == 0 || int'(iterations) < few_iterations)) begin
      few_iterations = int'(iterations);
      few_cycles = end_cycle - start_cycle;
    end
    if (converged && int'(iterations) > many_iterations) begin
      many_iterations = int'(iterations);
      many_cycles = end_cycle - start_cycle;
    end
    if (converged) begin
      converged_cycles += end_cycle - start_cycle;
      converged_iterations += int'(iterations);
      converged_count++;
    end
    cycles_total += end_cycle - start_cycle;
    iterations_total += longint'(iterations);

    // Resume cases of the vector file
    while (1) begin
      longint unsigned cycles;
      app_word_t values;
      int pvalues[NB_MAX*Z];
      if (read_keyword() != 1) $fatal(1, "ldpc: vector file %s ends without 'end'", path);
      if (keyword != "resume") break;
      if ($fscanf(fd, "%d", limit) != 1) $fatal(1, "ldpc: bad resume line");
      for (int c = 0; c < nb; c++) begin
        expect_keyword("p");
        if ($fscanf(fd, "%h", values) != 1) $fatal(1, "ldpc: bad APP line");
        for (int i = 0; i < Z; i++) begin
          pvalues[c*Z+i] = int'($signed(values[i*APP_W+:APP_W]));
          ref_app[c*Z+i] = is_shortened(c * Z + i) ? APP_MAX : pvalues[c*Z+i];
        end
      end
      write_app(pvalues);
      run_decode(limit, 1'b1, cycles);
      ref_decode(limit, 1'b1, ref_iterations, ref_converged);
      check_decode($sformatf("case %0d model resume", index), ref_iterations, ref_converged);
      check_model_lines(index);
      check_model_result(index, limit, cycles);
      resumed_cases++;
    end
    // Push back the keyword that ended the resume list
    pending_keyword = keyword;

    // Self-checked resume and codeword replay
    if (resume_test != 0) resume_with_new_channel(index);
    if (replay_test != 0 && converged && odd_checks() == 0) replay_codeword(index);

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
    void'($value$plusargs("resume_test=%d", resume_test));
    void'($value$plusargs("replay_test=%d", replay_test));
    void'($value$plusargs("model_check=%d", model_check));
    void'($value$plusargs("stuck_test=%d", stuck_test));
    void'($value$plusargs("resume_misuse=%d", resume_misuse));
    if (model_check == 0) begin
      $display("ldpc: model lines are read but not compared, the reference decoder checks values");
    end

    cases = 0;
    normal_cases = 0;
    aborted_cases = 0;
    resumed_cases = 0;
    replayed_cases = 0;
    early_cases = 0;
    stuck_cases = 0;
    model_failures = 0;
    check_failures = 0;
    cycles_total = 0;
    iterations_total = 0;

    // Reset, then run every file
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // Drive only the misuse sequence on the first file's code
    if (resume_misuse != 0) begin
      path = files[0];
      fd   = $fopen(path, "r");
      if (fd == 0) $fatal(1, "ldpc: cannot open vector file %s", path);
      @(negedge clk);
      load_code();
      $fclose(fd);
      misuse_resume();
      $finish;
    end else begin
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
        converged_cycles = 0;
        converged_iterations = 0;
        converged_count = 0;
        more = 1'b1;
        while (more) run_case(more);
        $fclose(fd);
        if (stuck_test != 0) begin
          check_port_timing();
          stuck_word(1'b0);
          stuck_word(1'b1);
        end

        // Report the cost of one more iteration and of a converged decode
        if (many_iterations > few_iterations) begin
          $display("ldpc: %s: %0d cycles per iteration (%0d iterations in %0d cycles, %0d in %0d)",
                   path, (many_cycles - few_cycles) / longint'(many_iterations - few_iterations),
                   many_iterations, many_cycles, few_iterations, few_cycles);
        end
        if (converged_count != 0) begin
          $display("ldpc: %s: %0d converged decodes, mean %0.1f cycles and %0.2f iterations",
                   path, converged_count, real'(converged_cycles) / real'(converged_count),
                   real'(converged_iterations) / real'(converged_count));
        end
      end

      if (cases == 0) $fatal(1, "ldpc: no cases in %s", path);
      repeat (4) @(negedge clk);
      if (done_pulses != normal_cases + resumed_cases + replayed_cases + early_cases + stuck_cases ||
          abort_pulses != aborted_cases) begin
        $fatal(1, "ldpc: %0d done and %0d abort-done pulses for %0d and %0d decodes", done_pulses,
               abort_pulses,
               normal_cases + resumed_cases + replayed_cases + early_cases + stuck_cases,
               aborted_cases);
      end
      $display("ldpc: %0d cases, %0d resumed, %0d replayed, %0d full-confidence words, %0d iterations in %0d cycles",
               cases, resumed_cases, replayed_cases, stuck_cases, iterations_total, cycles_total);
      if (model_failures != 0 || check_failures != 0) begin
        $fatal(1, "ldpc: %0d mismatches with the model, %0d failed checks", model_failures,
               check_failures);
      end
      $display("ldpc: PASS");
      $finish;
    end
  end

endmodule
