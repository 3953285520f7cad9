// Decoding engine testbench

module mk_engine_tb
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::status_e;
  import mk_pkg::ST_OK, mk_pkg::ST_ITER;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256,
    parameter int REC_W = 4,
    parameter int WATCHDOG = 200000
);

  localparam int INFO_WORDS = 129;
  localparam int LLR_WORDS = 152;
  localparam int NB_MAX = 152;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic code_we = 1'b0;
  logic [NNZ_W-1:0] code_addr = '0;
  logic [ENTRY_W-1:0] code_entry = '0;
  logic [LAYER_W-1:0] code_mb = '0;
  logic [COL_W-1:0] code_nb = '0;
  logic dispatch_valid = 1'b0;
  logic [REC_W-1:0] dispatch_record = '0;
  logic dispatch_gen = 1'b0;
  logic [ITER_W-1:0] dispatch_limit = '0;
  logic global_start;
  logic [2:0] done_globals;
  logic prd_valid;
  logic [2:0] prd_addr;
  logic [255:0] prd_data;
  logic srd_valid;
  logic [12:0] srd_addr;
  logic abort = 1'b0;
  logic abort_done;
  logic busy;
  logic done;
  logic [REC_W-1:0] done_record;
  logic done_gen;
  status_e done_status;
  logic [ITER_W-1:0] done_iterations;
  logic [15:0] done_cycles;
  logic rd_valid;
  logic [7:0] rd_addr;
  logic [Z*LLR_W-1:0] rd_data;
  logic wr_valid;
  logic [REC_W-1:0] wr_record;
  logic [7:0] wr_addr;
  logic [Z-1:0] wr_data;

  mk_engine #(
      .Z    (Z),
      .REC_W(REC_W)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_code_we        (code_we),
      .i_code_addr      (code_addr),
      .i_code_entry     (code_entry),
      .i_code_mb        (code_mb),
      .i_code_nb        (code_nb),
      .i_dispatch_valid (dispatch_valid),
      .i_dispatch_record(dispatch_record),
      .i_dispatch_gen   (dispatch_gen),
      .i_dispatch_from_samples(1'b0),
      .i_abort          (abort),
      .o_abort_done     (abort_done),
      .o_busy           (busy),
      .i_global_ok      (1'b0),
      .o_global_start   (global_start),
      .o_done           (done),
      .o_done_record    (done_record),
      .o_done_gen       (done_gen),
      .o_done_status    (done_status),
      .o_done_iterations(done_iterations),
      .o_done_globals   (done_globals),
      .o_done_cycles    (done_cycles),
      .o_prd_valid      (prd_valid),
      .o_prd_addr       (prd_addr),
      .i_prd_data       (prd_data),
      .o_rd_valid       (rd_valid),
      .o_rd_addr        (rd_addr),
      .i_rd_data        (rd_data),
      .o_srd_valid      (srd_valid),
      .o_srd_addr       (srd_addr),
      .i_srd_data       ('0),
      .o_wr_valid       (wr_valid),
      .o_wr_record      (wr_record),
      .o_wr_addr        (wr_addr),
      .o_wr_data        (wr_data)
  );

  always #1 clk = ~clk;

  // Slot buffer model with a two-cycle read
  logic [Z*LLR_W-1:0] slot_llr[LLR_WORDS];
  logic [Z-1:0] slot_bits[INFO_WORDS];
  logic [Z*LLR_W-1:0] rd_pipe[2];
  logic [255:0] prd_pipe[2];
  int writes;
  int writes_after_abort;
  logic aborted = 1'b0;

  always @(posedge clk) begin
    rd_pipe[0] <= rd_valid ? slot_llr[rd_addr] : 'x;
    rd_pipe[1] <= rd_pipe[0];
    prd_pipe[0] <= prd_valid ? (prd_addr == '0 ? 256'(dispatch_limit) << 16 : '0) : 'x;
    prd_pipe[1] <= prd_pipe[0];
    if (rst_n && (srd_valid || global_start)) $fatal(1, "engine: global iteration without credit");
    if (rst_n && wr_valid) begin
      if (wr_record != dispatch_record) $fatal(1, "engine: write with record %0d", wr_record);
      slot_bits[wr_addr] <= wr_data;
      writes <= writes + 1;
      if (aborted) writes_after_abort <= writes_after_abort + 1;
    end
  end

  assign rd_data = rd_pipe[1];
  assign prd_data = prd_pipe[1];

  // Watchdog
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(WATCHDOG))
      $fatal(1, "engine: watchdog at cycle %0d", cycle);
  end

  int fd;
  string path;
  string keyword;
  int mb;
  int nb;
  int failures;
  int cases;

  function automatic int read_keyword();
    string rest;
    forever begin
      if ($fscanf(fd, "%s", keyword) != 1) return 0;
      if (keyword.len() == 0 || keyword[0] != "#") return 1;
      void'($fgets(rest, fd));
    end
  endfunction

  task automatic expect_keyword(input string want);
    if (read_keyword() != 1 || keyword != want)
      $fatal(1, "engine: expected '%s', found '%s'", want, keyword);
  endtask

  // Run every case of one vector file through the engine
  task automatic run_file();
    int z_file;
    int info_bits;
    int blocks;
    int value;
    int k_columns;
    logic [Z*LLR_W-1:0] llr[NB_MAX];
    logic [Z-1:0] expect_hd[NB_MAX];

    expect_keyword("code");
    void'($fscanf(fd, "%d %d %d %d %d", z_file, mb, nb, info_bits, blocks));
    if (z_file != Z) $fatal(1, "engine: vectors for Z = %0d", z_file);
    code_mb   = LAYER_W'(mb);
    code_nb   = COL_W'(nb);
    k_columns = nb - mb;
    for (int i = 0; i < blocks; i++) begin
      expect_keyword("e");
      void'($fscanf(fd, "%h", value));
      code_we = 1'b1;
      code_addr = NNZ_W'(i);
      code_entry = ENTRY_W'(value);
      @(negedge clk);
    end
    code_we = 1'b0;
    $display("engine: code %0d x %0d loaded from %s", mb, nb, path);

    forever begin
      int index;
      int limit;
      int abort_at;
      int iterations;
      int converged;
      int cycles;
      longint unsigned dispatch_cycle;

      // Skip the decoder-only lines: APP values and resumed decodes
      if (read_keyword() != 1) $fatal(1, "engine: file ends without 'end'");
      while (keyword != "case" && keyword != "end") begin
        string rest;
        void'($fgets(rest, fd));
        if (read_keyword() != 1) $fatal(1, "engine: file ends without 'end'");
      end
      if (keyword == "end") break;
      void'($fscanf(fd, "%d %d %d", index, limit, abort_at));
      for (int c = 0; c < nb; c++) begin
        expect_keyword("l");
        void'($fscanf(fd, "%h", llr[c]));
      end

      // Place the columns as the slot store does
      for (int w = 0; w < INFO_WORDS + mb; w++) begin
        slot_llr[w] = (w < INFO_WORDS) ? llr[w] : llr[k_columns+w-INFO_WORDS];
      end
      for (int w = 0; w < INFO_WORDS; w++) slot_bits[w] = 'x;
      writes = 0;
      writes_after_abort = 0;
      aborted = 1'b0;

      // Dispatch
      dispatch_valid = 1'b1;
      dispatch_record = REC_W'(index);
      dispatch_gen = ~dispatch_gen;
      dispatch_limit = ITER_W'(limit);
      dispatch_cycle = cycle;
      @(negedge clk);
      dispatch_valid = 1'b0;

      if (abort_at != 0) begin
        expect_keyword("a");
        void'($fscanf(fd, "%d", cycles));
        // Abort at the same point of the decode as the model's case
        while (cycle < dispatch_cycle + longint'(abort_at) + longint'(INFO_WORDS + mb + 3)) begin
          if (done) $fatal(1, "engine: case %0d done before its abort", index);
          @(negedge clk);
        end
        abort   = 1'b1;
        aborted = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        while (!abort_done) begin
          if (done) $fatal(1, "engine: case %0d done after its abort", index);
          @(negedge clk);
        end
        if (writes_after_abort != 0) begin
          $display("engine: FAIL case %0d wrote %0d words after the abort", index,
                   writes_after_abort);
          failures++;
        end
        $display("engine: case %0d aborted, abort-done %0d cycles after the dispatch", index,
                 cycle - dispatch_cycle);
      end else begin
        for (int c = 0; c < k_columns; c++) begin
          expect_keyword("d");
          void'($fscanf(fd, "%h", expect_hd[c]));
        end
        if (read_keyword() != 1) $fatal(1, "engine: file ends early");
        while (keyword == "v") begin
          string rest;
          void'($fgets(rest, fd));
          if (read_keyword() != 1) $fatal(1, "engine: file ends early");
        end
        if (keyword != "r") $fatal(1, "engine: expected 'r', found '%s'", keyword);
        void'($fscanf(fd, "%d %d %d", iterations, converged, cycles));
        while (!done) @(negedge clk);
        if (done_record != REC_W'(index) || done_gen != dispatch_gen ||
            int'(done_iterations) != iterations ||
            done_status != (converged != 0 ? ST_OK : ST_ITER) || writes != INFO_WORDS ||
            done_globals != '0 ||
            int'(done_cycles) != nb + 136 + cycles) begin
          $display(
              "engine: FAIL case %0d record %0d gen %0d iterations %0d status %0d writes %0d cycles %0d",
              index, done_record, done_gen, done_iterations, done_status, writes, done_cycles);
          failures++;
        end
        for (int w = 0; w < INFO_WORDS; w++) begin
          if (slot_bits[w] !== expect_hd[w]) begin
            $display("engine: FAIL case %0d decoded word %0d differs", index, w);
            failures++;
          end
        end
        $display("engine: case %0d: %0d iterations, status %0d, %0d cycles from dispatch to done",
                 index, done_iterations, done_status, done_cycles);
      end
      last_progress = cycle;
      cases++;
      @(negedge clk);
    end

    // Abort an idle engine
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (8) begin
      if (abort_done) break;
      @(negedge clk);
    end
    if (!abort_done) $fatal(1, "engine: no abort-done for an abort while idle");
    @(negedge clk);
  endtask

  initial begin
    string files[$];
    string name;
    if ($value$plusargs("vectors=%s", name)) files.push_back(name);
    if ($value$plusargs("vectors2=%s", name)) files.push_back(name);
    if (files.size() == 0) $fatal(1, "engine: no +vectors=<file> given");
    failures = 0;
    cases = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    foreach (files[f]) begin
      path = files[f];
      fd   = $fopen(path, "r");
      if (fd == 0) $fatal(1, "engine: cannot open %s", path);
      run_file();
      $fclose(fd);
    end
    if (cases == 0) $fatal(1, "engine: no cases");
    if (failures != 0) $fatal(1, "engine: %0d mismatches", failures);
    $display("engine: %0d cases, PASS", cases);
    $finish;
  end

endmodule
