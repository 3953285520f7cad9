// Engine global iteration testbench

module mk_engine_gi_tb
  import mk_pkg::*;
  import mk_ldpc_pkg::ENTRY_W, mk_ldpc_pkg::ITER_W;
  import mk_slot_pkg::area_t;
  import mk_engine_pkg::PASS_BEATS_MAX, mk_engine_pkg::PAYLOAD_BEATS;
#(
    parameter int READERS = 1,
    parameter int REC_W = 4,
    parameter int WATCHDOG = 400000
);

  localparam int Z = 256;
  localparam int INFO_WORDS = 129;
  localparam int LLR_WORDS = 152;
  localparam int NB_MAX = 152;
  localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES;
  localparam int SAMPLE_ADDR_W = $clog2(PASS_BEATS_MAX);

  // Engine states that the abort cases wait for
  localparam int STATE_PASS = 5;
  localparam int STATE_WRITE = 6;

  // Case kinds
  typedef enum int {
    FIRST_GOOD,
    FIRST_GARBAGE
  } first_e;

  typedef enum int {
    ABORT_NONE,
    ABORT_AREA,
    ABORT_LOAD,
    ABORT_DECODE,
    ABORT_PASS_START,
    ABORT_PASS_MIDDLE,
    ABORT_PASS_END,
    ABORT_WRITE
  } abort_e;

  typedef struct {
    string name;
    int seed;
    first_e first;
    int from_samples;
    int sigma;
    int iter_limit;
    int global_limit;
    int global_ok;
    int erase_mode;
    int erase_start;
    int erase_length;
    int flag_start;
    int flag_length;
    abort_e abort_phase;
    int min_globals;
    int must_converge;
  } case_t;

  import "DPI-C" function int eng_code_load(input string path, output int mb, output int nb);
  import "DPI-C" function int eng_codeword(input int seed);
  import "DPI-C" function int eng_bit(input int j);
  import "DPI-C" function int eng_gauss(input int sigma_tenths);
  import "DPI-C" function int eng_uniform(input int low, input int high);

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
  logic dispatch_from_samples = 1'b0;
  logic abort = 1'b0;
  logic abort_done;
  logic busy;
  logic global_ok = 1'b0;
  logic global_start;
  logic done;
  logic [REC_W-1:0] done_record;
  logic done_gen;
  status_e done_status;
  logic [ITER_W-1:0] done_iterations;
  logic [2:0] done_globals;
  logic [15:0] done_cycles;
  logic prd_valid;
  logic [2:0] prd_addr;
  logic [255:0] prd_data;
  logic rd_valid;
  logic [7:0] rd_addr;
  logic [Z*LLR_W-1:0] rd_data;
  logic srd_valid;
  logic [SAMPLE_ADDR_W-1:0] srd_addr;
  logic [SAMPLE_WORD_W-1:0] srd_data;
  logic wr_valid;
  logic [REC_W-1:0] wr_record;
  logic [7:0] wr_addr;
  logic [Z-1:0] wr_data;

  mk_engine #(
      .READERS(READERS),
      .Z      (Z),
      .REC_W  (REC_W)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_code_we              (code_we),
      .i_code_addr            (code_addr),
      .i_code_entry           (code_entry),
      .i_code_mb              (code_mb),
      .i_code_nb              (code_nb),
      .i_dispatch_valid       (dispatch_valid),
      .i_dispatch_record      (dispatch_record),
      .i_dispatch_gen         (dispatch_gen),
      .i_dispatch_from_samples(dispatch_from_samples),
      .i_abort                (abort),
      .o_abort_done           (abort_done),
      .o_busy                 (busy),
      .i_global_ok            (global_ok),
      .o_global_start         (global_start),
      .o_done                 (done),
      .o_done_record          (done_record),
      .o_done_gen             (done_gen),
      .o_done_status          (done_status),
      .o_done_iterations      (done_iterations),
      .o_done_globals         (done_globals),
      .o_done_cycles          (done_cycles),
      .o_prd_valid            (prd_valid),
      .o_prd_addr             (prd_addr),
      .i_prd_data             (prd_data),
      .o_rd_valid             (rd_valid),
      .o_rd_addr              (rd_addr),
      .i_rd_data              (rd_data),
      .o_srd_valid            (srd_valid),
      .o_srd_addr             (srd_addr),
      .i_srd_data             (srd_data),
      .o_wr_valid             (wr_valid),
      .o_wr_record            (wr_record),
      .o_wr_addr              (wr_addr),
      .o_wr_data              (wr_data)
  );

  always #1 clk = ~clk;

  // Slot buffer model with two-cycle reads
  logic [255:0] slot_area[8];
  logic [Z*LLR_W-1:0] slot_llr[LLR_WORDS];
  logic [SAMPLE_WORD_W-1:0] slot_samples[PASS_BEATS_MAX];
  logic [Z-1:0] slot_bits[INFO_WORDS];
  logic [255:0] prd_pipe[2];
  logic [Z*LLR_W-1:0] rd_pipe[2];
  logic [SAMPLE_WORD_W-1:0] srd_pipe[2];
  int writes;
  int writes_after_abort;
  int srd_next;
  int srd_errors;
  logic aborted = 1'b0;

  always @(posedge clk) begin
    prd_pipe[0] <= prd_valid ? slot_area[prd_addr] : 'x;
    prd_pipe[1] <= prd_pipe[0];
    rd_pipe[0]  <= rd_valid ? slot_llr[rd_addr] : 'x;
    rd_pipe[1]  <= rd_pipe[0];
    srd_pipe[0] <= srd_valid ? slot_samples[srd_addr] : 'x;
    srd_pipe[1] <= srd_pipe[0];
    if (rst_n && srd_valid) begin
      if (srd_addr != '0 && int'(srd_addr) != srd_next) srd_errors <= srd_errors + 1;
      srd_next <= int'(srd_addr) + 1;
    end
    if (rst_n && wr_valid) begin
      if (wr_record != dispatch_record) $fatal(1, "engine_gi: write with record %0d", wr_record);
      slot_bits[wr_addr] <= wr_data;
      writes <= writes + 1;
      if (aborted) writes_after_abort <= writes_after_abort + 1;
    end
  end

  assign prd_data = prd_pipe[1];
  assign rd_data  = rd_pipe[1];
  assign srd_data = srd_pipe[1];

  // Cycle count and event log of the current case
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  longint unsigned dispatch_cycle;
  longint unsigned start_cycles[$];
  int start_resume[$];
  longint unsigned ldpc_done_cycles[$];
  int ldpc_done_converged[$];
  int ldpc_done_iterations[$];
  longint unsigned global_cycles[$];
  longint unsigned ldpc_abort_cycle;
  longint unsigned abort_done_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > longint'(WATCHDOG))
      $fatal(1, "engine_gi: watchdog at cycle %0d", cycle);
    if (rst_n) begin
      if (u_dut.ldpc_start) begin
        start_cycles.push_back(cycle);
        start_resume.push_back(int'(u_dut.ldpc_resume));
      end
      if (u_dut.ldpc_done) begin
        ldpc_done_cycles.push_back(cycle);
        ldpc_done_converged.push_back(int'(u_dut.ldpc_converged));
        ldpc_done_iterations.push_back(int'(u_dut.ldpc_iterations));
      end
      if (global_start) global_cycles.push_back(cycle);
      if (u_dut.ldpc_abort_done) ldpc_abort_cycle <= cycle;
    end
  end

  // Channel LLRs that a pass writes, kept per codeword bit
  int channel_zero[NB_MAX*Z];
  int channel_seen[NB_MAX*Z];
  always @(posedge clk) begin
    if (rst_n && u_dut.upd_ch_we) begin
      for (int i = 0; i < Z; i++) begin
        int j;
        j = int'(u_dut.upd_ch_column) * Z + i;
        channel_seen[j] <= channel_seen[j] + 1;
        if (u_dut.upd_ch_data[i] == '0) channel_zero[j] <= channel_zero[j] + 1;
      end
    end
  end

  int mb;
  int nb;
  int failures = 0;
  int cases = 0;
  int k_columns;
  int beats;
  int codeword[NB_MAX*Z];
  logic [NNZ_W-1:0] entries[NNZ_MAX];
  int entry_count;

  // Load one code into the engine and the model
  task automatic load_code(input string path);
    int fd;
    string line;
    if (eng_code_load(path, mb, nb) != 0) $fatal(1, "engine_gi: model rejects %s", path);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "engine_gi: cannot open %s", path);
    entry_count = 0;
    while (!$feof(fd)) begin
      int value;
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "/" || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      code_we = 1'b1;
      code_addr = NNZ_W'(entry_count);
      code_entry = ENTRY_W'(value);
      entry_count++;
      @(negedge clk);
    end
    code_we = 1'b0;
    $fclose(fd);
    code_mb = LAYER_W'(mb);
    code_nb = COL_W'(nb);
    k_columns = nb - mb;
    beats = PAYLOAD_BEATS + 32 * mb + 1;
    $display("engine_gi: code %0d x %0d loaded from %s, %0d entries", mb, nb, path, entry_count);
  endtask

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Transmitted bit t of the sector, head bits before it and pad bits after
  function automatic int sector_bit(input int t);
    if (t < 0) return (t == -1 || t == -3) ? 1 : 0;
    if (t < PAYLOAD_BITS) return codeword[t];
    if (t < PAYLOAD_BITS + 256 * mb) return codeword[t + k_columns * 256 - PAYLOAD_BITS];
    return (t % 2);
  endfunction

  // Build the slot contents and the area of one case, a negative window start counting from
  // the first parity bit
  int window_start;
  task automatic build_sector(input case_t c);
    area_t area;
    int symbol[3];
    window_start = c.erase_start < 0 ? k_columns * 256 + c.erase_start : c.erase_start;
    if (eng_codeword(c.seed) != 0) $fatal(1, "engine_gi: model encoder failed");
    for (int j = 0; j < nb * Z; j++) codeword[j] = eng_bit(j);

    // Samples on the target [1, 0.5, 0.125] with an identity FIR
    for (int b = 0; b < beats; b++) begin
      logic [SAMPLE_WORD_W-1:0] word;
      word = '0;
      for (int l = 0; l < LANES; l++) begin
        int t;
        int y;
        t = 8 * b + l;
        for (int d = 0; d < 3; d++) symbol[d] = 2 * sector_bit(t - d) - 1;
        y = 16 * symbol[0] + 8 * symbol[1] + 2 * symbol[2] + eng_gauss(c.sigma);
        for (int r = 0; r < READERS; r++) begin
          word[SAMPLE_W*(LANES*r+l)+:SAMPLE_W] = SAMPLE_W'(clamp(y, -128, 127));
        end
        if (t >= c.flag_start && t < c.flag_start + c.flag_length) word[READERS*LANES*SAMPLE_W+l] = 1'b1;
      end
      slot_samples[b] = word;
    end

    // First-pass LLRs as the slot store places them
    for (int w = 0; w < INFO_WORDS + mb; w++) begin
      int column;
      column = (w < INFO_WORDS) ? w : k_columns + w - INFO_WORDS;
      for (int i = 0; i < Z; i++) begin
        int j;
        int llr;
        j = column * Z + i;
        if (w == INFO_WORDS - 1 && i >= PAYLOAD_BITS % Z) begin
          llr = 31;
        end else if (c.first == FIRST_GOOD) begin
          llr = clamp((codeword[j] ? -12 : 12) + eng_gauss(45), -31, 31);
        end else begin
          llr = eng_uniform(-3, 3);
        end
        slot_llr[w][LLR_W*i+:LLR_W] = LLR_W'(llr);
      end
    end

    // Area with identity taps and equal noise conditions
    area = '0;
    area.seed = 16'hace1;
    area.iteration_limit = 8'(c.iter_limit);
    area.global_limit = 3'(c.global_limit);
    area.tag = 16'(c.seed);
    area.erase_mode = 2'(c.erase_mode);
    area.erase_start = 16'(window_start);
    area.erase_length = 16'(c.erase_length);
    area.g1 = 8'd32;
    area.g2 = 8'd8;
    area.head_known = 1'b1;
    area.pad_known = 1'b1;
    for (int h = 0; h < 4; h++) area.head[h] = 1'(sector_bit(-1 - h));
    for (int l = 0; l < 8; l++) area.pad[l] = 1'(sector_bit(PAYLOAD_BITS + 256 * mb + l));
    for (int r = 0; r < 2; r++) area.taps[r][8] = (r < READERS) ? 12'(256 / READERS) : '0;
    for (int k = 0; k < 32; k++) begin
      area.cond[k].weight = 8'(clamp(16384 / (16 * c.sigma * c.sigma / 100 + 1), 1, 255));
    end
    for (int w = 0; w < 8; w++) slot_area[w] = area[256*w+:256];
    for (int w = 0; w < INFO_WORDS; w++) slot_bits[w] = 'x;
    for (int j = 0; j < NB_MAX * Z; j++) begin
      channel_zero[j] = 0;
      channel_seen[j] = 0;
    end
  endtask

  // Wait for the phase of a case's abort and abort there
  task automatic abort_in_phase(input abort_e phase);
    case (phase)
      ABORT_AREA: repeat (2) @(negedge clk);
      ABORT_LOAD: repeat (60) @(negedge clk);
      ABORT_DECODE: begin
        while (start_cycles.size() == 0) @(negedge clk);
        repeat (50) @(negedge clk);
      end
      ABORT_PASS_START, ABORT_PASS_MIDDLE, ABORT_PASS_END: begin
        int wait_cycles;
        while (global_cycles.size() == 0 && int'(u_dut.state_r) != STATE_PASS) begin
          if (done) $fatal(1, "engine_gi: no pass before done");
          @(negedge clk);
        end
        wait_cycles = phase == ABORT_PASS_START ? 3 : (phase == ABORT_PASS_MIDDLE ? 1500 : beats + 120);
        repeat (wait_cycles) @(negedge clk);
      end
      ABORT_WRITE: begin
        while (int'(u_dut.state_r) != STATE_WRITE) @(negedge clk);
        repeat (20) @(negedge clk);
      end
      default: ;
    endcase
    if (done) $fatal(1, "engine_gi: done before the abort");
    abort = 1'b1;
    aborted = 1'b1;
  endtask

  // Run one case and check it against the rules that need no model
  task automatic run_case(input case_t c, input int index);
    longint unsigned abort_cycle;
    int decoder_busy_at_abort;
    int errors;
    int bad;

    build_sector(c);
    writes = 0;
    writes_after_abort = 0;
    srd_errors = 0;
    aborted = 1'b0;
    start_cycles.delete();
    start_resume.delete();
    ldpc_done_cycles.delete();
    ldpc_done_converged.delete();
    ldpc_done_iterations.delete();
    global_cycles.delete();
    global_ok = c.global_ok != 0;

    // Dispatch
    dispatch_valid = 1'b1;
    dispatch_record = REC_W'(index);
    dispatch_gen = ~dispatch_gen;
    dispatch_from_samples = c.from_samples != 0;
    dispatch_cycle = cycle;
    @(negedge clk);
    dispatch_valid = 1'b0;
    dispatch_from_samples = 1'b0;
    srd_next = 0;
    bad = 0;

    if (c.abort_phase != ABORT_NONE) begin
      abort_in_phase(c.abort_phase);
      abort_cycle = cycle;
      decoder_busy_at_abort = int'(u_dut.ldpc_busy);
      @(negedge clk);
      abort = 1'b0;
      while (!abort_done) begin
        if (done) $fatal(1, "engine_gi: %s done after its abort", c.name);
        @(negedge clk);
      end
      abort_done_cycle = cycle;
      if (writes_after_abort != 0) begin
        $display("engine_gi: FAIL %s wrote %0d words after the abort", c.name, writes_after_abort);
        bad++;
      end
      if (abort_done_cycle != ldpc_abort_cycle + 2) begin
        $display("engine_gi: FAIL %s abort-done %0d cycles after the decoder's", c.name,
                 abort_done_cycle - ldpc_abort_cycle);
        bad++;
      end
      if (!decoder_busy_at_abort && abort_done_cycle != abort_cycle + 4) begin
        $display("engine_gi: FAIL %s abort-done %0d cycles after an abort outside decoding",
                 c.name, abort_done_cycle - abort_cycle);
        bad++;
      end
      $display("engine_gi: %s aborted in phase %s, abort-done %0d cycles after the abort", c.name,
               c.abort_phase.name(), abort_done_cycle - abort_cycle);
    end else begin
      while (!done) @(negedge clk);

      // Decoded words against the encoded codeword
      errors = 0;
      for (int w = 0; w < INFO_WORDS; w++) begin
        for (int i = 0; i < Z; i++) begin
          if (w * Z + i < PAYLOAD_BITS && slot_bits[w][i] !== 1'(codeword[w*Z+i])) errors++;
        end
      end

      // Sequence rules of the specification
      if (done_record != REC_W'(index) || done_gen != dispatch_gen || writes != INFO_WORDS) begin
        $display("engine_gi: FAIL %s record %0d gen %0d writes %0d", c.name, done_record, done_gen,
                 writes);
        bad++;
      end
      if (ldpc_done_cycles.size() != start_cycles.size() ||
          global_cycles.size() + 1 != start_cycles.size() ||
          int'(done_globals) != global_cycles.size()) begin
        $display("engine_gi: FAIL %s starts %0d dones %0d global starts %0d reported %0d", c.name,
                 start_cycles.size(), ldpc_done_cycles.size(), global_cycles.size(), done_globals);
        bad++;
      end else begin
        longint unsigned first_start;
        longint unsigned expect_cycles;
        int iteration_sum;
        first_start = dispatch_cycle + longint'(c.from_samples != 0 ? beats + 144 : nb + 3);
        if (start_cycles[0] != first_start || start_resume[0] != 0) begin
          $display("engine_gi: FAIL %s first decoder start at %0d, expected %0d", c.name,
                   start_cycles[0] - dispatch_cycle, first_start - dispatch_cycle);
          bad++;
        end
        iteration_sum = 0;
        expect_cycles = (c.from_samples != 0) ? beats + 277 : nb + 136;
        foreach (ldpc_done_cycles[r]) begin
          int more;
          iteration_sum += ldpc_done_iterations[r];
          expect_cycles += ldpc_done_cycles[r] - start_cycles[r];
          more = r + 1 < ldpc_done_cycles.size();
          if (more) begin
            expect_cycles += beats + 136;
            if (ldpc_done_converged[r] != 0 || global_cycles[r] != ldpc_done_cycles[r] + 1 ||
                start_cycles[r+1] != global_cycles[r] + longint'(beats + 135) || start_resume[r+1] != 1) begin
              $display("engine_gi: FAIL %s global iteration %0d out of sequence", c.name, r + 1);
              bad++;
            end
          end else if (ldpc_done_converged[r] == 0 && c.global_ok != 0 && r < c.global_limit) begin
            $display("engine_gi: FAIL %s wrote back with global iterations left", c.name);
            bad++;
          end
        end
        if (int'(done_cycles) != int'(expect_cycles) ||
            int'(done_iterations) != (iteration_sum > 255 ? 255 : iteration_sum)) begin
          $display("engine_gi: FAIL %s cycles %0d expected %0d, iterations %0d expected %0d",
                   c.name, done_cycles, expect_cycles, done_iterations, iteration_sum);
          bad++;
        end
        if ((done_status == ST_OK) != (ldpc_done_converged[ldpc_done_converged.size()-1] != 0)) begin
          $display("engine_gi: FAIL %s status %0d", c.name, done_status);
          bad++;
        end
      end

      // Scenario outcome
      if (done_status == ST_OK && errors != 0) begin
        $display("engine_gi: FAIL %s converged with %0d payload errors", c.name, errors);
        bad++;
      end
      if (c.must_converge != 0 && (done_status != ST_OK || errors != 0)) begin
        $display("engine_gi: FAIL %s did not decode the codeword, %0d errors", c.name, errors);
        bad++;
      end
      if (int'(done_globals) < c.min_globals) begin
        $display("engine_gi: FAIL %s ran %0d global iterations, at least %0d expected", c.name,
                 done_globals, c.min_globals);
        bad++;
      end
      if (c.first == FIRST_GARBAGE && c.from_samples == 0 && ldpc_done_converged[0] != 0) begin
        $display("engine_gi: FAIL %s converged on garbage first-pass LLRs", c.name);
        bad++;
      end
      if (c.global_ok == 0 && global_cycles.size() != 0) begin
        $display("engine_gi: FAIL %s ran a global iteration without credit", c.name);
        bad++;
      end
      if (srd_errors != 0) begin
        $display("engine_gi: FAIL %s sample reads out of order", c.name);
        bad++;
      end

      // Erasure modes, seen on the channel LLRs of the passes
      if (done_globals != 0 || c.from_samples != 0) begin
        int zero_inside;
        int seen_inside;
        int zero_flags;
        int seen_flags;
        zero_inside = 0;
        seen_inside = 0;
        zero_flags = 0;
        seen_flags = 0;
        for (int t = 0; t < PAYLOAD_BITS + 256 * mb; t++) begin
          int j;
          j = t < PAYLOAD_BITS ? t : t + k_columns * 256 - PAYLOAD_BITS;
          if (channel_seen[j] == 0) begin
            bad++;
            if (bad < 4) $display("engine_gi: FAIL %s bit %0d never written by a pass", c.name, j);
          end
          if (c.erase_mode == 2 && j >= window_start && j < window_start + c.erase_length) begin
            seen_inside += channel_seen[j];
            zero_inside += channel_zero[j];
          end else if (c.erase_mode != 0 && t % 8 == 7) begin
            int beat_zero;
            beat_zero = 1;
            for (int l = 0; l < 8; l++) begin
              int jl;
              jl = (t - l) < PAYLOAD_BITS ? t - l : t - l + k_columns * 256 - PAYLOAD_BITS;
              if (channel_zero[jl] != channel_seen[jl] ||
                  (jl >= window_start && jl < window_start + c.erase_length))
                beat_zero = 0;
            end
            if (beat_zero != 0) begin
              bad++;
              if (bad < 4) $display("engine_gi: FAIL %s beat of bit %0d erased outside the window", c.name, j);
            end
          end
          if (t >= c.flag_start && t < c.flag_start + c.flag_length) begin
            seen_flags += channel_seen[j];
            zero_flags += channel_zero[j];
          end
        end
        if (zero_inside != seen_inside) begin
          $display("engine_gi: FAIL %s forced window has %0d of %0d LLRs not zero", c.name,
                   seen_inside - zero_inside, seen_inside);
          bad++;
        end
        if (c.flag_length != 0 && c.erase_mode == 0 && zero_flags != seen_flags) begin
          $display("engine_gi: FAIL %s flagged bits have %0d of %0d LLRs not zero", c.name,
                   seen_flags - zero_flags, seen_flags);
          bad++;
        end
        if (c.flag_length != 0 && c.erase_mode != 0 && zero_flags * 4 > seen_flags) begin
          $display("engine_gi: FAIL %s flags not ignored, %0d of %0d LLRs zero", c.name, zero_flags,
                   seen_flags);
          bad++;
        end
      end
      $display("engine_gi: %s: status %0d, %0d global, %0d iterations, %0d cycles, %0d payload errors",
               c.name, done_status, done_globals, done_iterations, done_cycles, errors);
    end
    failures += bad;
    last_progress = cycle;
    cases++;
  endtask

  // Read the next keyword, skipping comment lines
  int vfd;
  string keyword;
  function automatic int next_keyword();
    string rest;
    forever begin
      if ($fscanf(vfd, "%s", keyword) != 1) return 0;
      if (keyword.len() != 0 && keyword[0] != "#") return 1;
      void'($fgets(rest, vfd));
    end
  endfunction

  task automatic expect_keyword(input string want);
    if (next_keyword() != 1 || keyword != want)
      $fatal(1, "engine_gi: expected '%s', found '%s'", want, keyword);
  endtask

  // Run the model's engine vectors: slot contents in, engine results out
  task automatic run_vectors(input string path);
    int z_file;
    int info_bits;
    int blocks;
    int value;
    vfd = $fopen(path, "r");
    if (vfd == 0) $fatal(1, "engine_gi: cannot open %s", path);
    expect_keyword("code");
    void'($fscanf(vfd, "%d %d %d %d %d", z_file, mb, nb, info_bits, blocks));
    if (z_file != Z || info_bits != PAYLOAD_BITS) $fatal(1, "engine_gi: vectors for another shape");
    for (int i = 0; i < blocks; i++) begin
      expect_keyword("e");
      void'($fscanf(vfd, "%h", value));
      code_we = 1'b1;
      code_addr = NNZ_W'(i);
      code_entry = ENTRY_W'(value);
      @(negedge clk);
    end
    code_we = 1'b0;
    code_mb = LAYER_W'(mb);
    code_nb = COL_W'(nb);
    k_columns = nb - mb;
    beats = PAYLOAD_BEATS + 32 * mb + 1;
    $display("engine_gi: model vectors for %0d x %0d from %s", mb, nb, path);

    forever begin
      int index;
      int from_samples;
      int grant;
      int abort_offset;
      int status;
      int iterations;
      int globals;
      int expect_cycles;
      int bad;
      logic [Z-1:0] expect_bits[INFO_WORDS];

      if (next_keyword() != 1) $fatal(1, "engine_gi: vector file ends without 'end'");
      if (keyword == "end") break;
      if (keyword != "case") $fatal(1, "engine_gi: expected 'case', found '%s'", keyword);
      void'($fscanf(vfd, "%d %d %d %d", index, from_samples, grant, abort_offset));
      for (int w = 0; w < 8; w++) begin
        expect_keyword("a");
        void'($fscanf(vfd, "%h", slot_area[w]));
      end
      for (int w = 0; w < INFO_WORDS + mb; w++) begin
        expect_keyword("l");
        void'($fscanf(vfd, "%h", slot_llr[w]));
      end
      for (int b = 0; b < beats; b++) begin
        logic [71:0] word;
        expect_keyword("s");
        void'($fscanf(vfd, "%h", word));
        slot_samples[b] = '0;
        // Give further readers noise, which their zero taps must remove
        slot_samples[b][63:0] = word[63:0];
        for (int r = 1; r < READERS; r++) begin
          for (int l = 0; l < LANES; l++) slot_samples[b][64*r+8*l+:8] = 8'(eng_uniform(-128, 127));
        end
        slot_samples[b][READERS*64+:8] = word[71:64];
      end
      for (int w = 0; w < INFO_WORDS; w++) slot_bits[w] = 'x;
      writes = 0;
      writes_after_abort = 0;
      aborted = 1'b0;
      global_cycles.delete();
      bad = 0;

      // Dispatch, granting the first GRANT global iterations
      dispatch_valid = 1'b1;
      dispatch_record = REC_W'(index);
      dispatch_gen = ~dispatch_gen;
      dispatch_from_samples = from_samples != 0;
      global_ok = grant > 0;
      dispatch_cycle = cycle;
      @(negedge clk);
      dispatch_valid = 1'b0;
      dispatch_from_samples = 1'b0;

      if (abort_offset != 0) begin
        expect_keyword("x");
        void'($fscanf(vfd, "%d", expect_cycles));
        while (cycle < dispatch_cycle + longint'(abort_offset)) begin
          if (done) $fatal(1, "engine_gi: vector case %0d done before its abort", index);
          @(negedge clk);
        end
        abort = 1'b1;
        aborted = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        while (!abort_done) @(negedge clk);
        if (cycle - dispatch_cycle != longint'(expect_cycles) || writes_after_abort != 0) begin
          $display("engine_gi: FAIL vector case %0d abort-done at %0d, model %0d, %0d late writes",
                   index, cycle - dispatch_cycle, expect_cycles, writes_after_abort);
          bad++;
        end
        $display("engine_gi: vector case %0d aborted, abort-done %0d cycles after the dispatch",
                 index, cycle - dispatch_cycle);
      end else begin
        for (int w = 0; w < INFO_WORDS; w++) begin
          expect_keyword("d");
          void'($fscanf(vfd, "%h", expect_bits[w]));
        end
        expect_keyword("r");
        void'($fscanf(vfd, "%d %d %d %d", status, iterations, globals, expect_cycles));
        while (!done) begin
          global_ok = global_cycles.size() < grant;
          @(negedge clk);
        end
        if (int'(done_status) != status || int'(done_iterations) != iterations ||
            int'(done_globals) != globals || int'(done_cycles) != expect_cycles ||
            done_record != REC_W'(index) || done_gen != dispatch_gen || writes != INFO_WORDS) begin
          $display("engine_gi: FAIL vector case %0d status %0d/%0d iterations %0d/%0d globals %0d/%0d cycles %0d/%0d",
                   index, done_status, status, done_iterations, iterations, done_globals, globals,
                   done_cycles, expect_cycles);
          bad++;
        end
        for (int w = 0; w < INFO_WORDS; w++) begin
          if (slot_bits[w] !== expect_bits[w]) begin
            if (bad < 4) $display("engine_gi: FAIL vector case %0d decoded word %0d differs", index, w);
            bad++;
          end
        end
        $display("engine_gi: vector case %0d: status %0d, %0d iterations, %0d global, %0d cycles",
                 index, done_status, done_iterations, done_globals, done_cycles);
      end
      failures += bad;
      last_progress = cycle;
      cases++;
      @(negedge clk);
    end
    $fclose(vfd);
  endtask

  case_t list[$];

  // Add one case to the list
  function automatic void add(input string name, input int seed, input first_e first,
                              input int from_samples, input int sigma, input int iter_limit,
                              input int global_limit, input int ok, input abort_e phase,
                              input int min_globals, input int must_converge);
    case_t c;
    c.name = name;
    c.seed = seed;
    c.first = first;
    c.from_samples = from_samples;
    c.sigma = sigma;
    c.iter_limit = iter_limit;
    c.global_limit = global_limit;
    c.global_ok = ok;
    c.erase_mode = 0;
    c.erase_start = 0;
    c.erase_length = 0;
    c.flag_start = 0;
    c.flag_length = 0;
    c.abort_phase = phase;
    c.min_globals = min_globals;
    c.must_converge = must_converge;
    list.push_back(c);
  endfunction

  initial begin
    string codes[$];
    string name;
    string vector_path;
    int vector_cases;
    if ($value$plusargs("code=%s", name)) codes.push_back(name);
    if ($value$plusargs("code2=%s", name)) codes.push_back(name);
    if (codes.size() == 0) $fatal(1, "engine_gi: no +code=<file> given");
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "engine_gi: no +vectors=<file> given");

    // Sectors that decode, then aborts each followed at once by a clean sector
    add("first_pass", 11, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_NONE, 0, 1);
    add("one_global", 12, FIRST_GARBAGE, 0, 40, 20, 3, 1, ABORT_NONE, 1, 1);
    add("two_global", 13, FIRST_GARBAGE, 0, 55, 1, 7, 1, ABORT_NONE, 2, 1);
    add("no_credit", 14, FIRST_GARBAGE, 0, 40, 4, 3, 0, ABORT_NONE, 0, 0);
    add("limit_reached", 15, FIRST_GARBAGE, 0, 90, 1, 2, 1, ABORT_NONE, 2, 0);
    add("from_samples", 16, FIRST_GARBAGE, 1, 40, 20, 0, 1, ABORT_NONE, 0, 1);
    add("abort_area", 17, FIRST_GOOD, 1, 40, 20, 3, 1, ABORT_AREA, 0, 0);
    add("after_abort_area", 18, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_NONE, 0, 1);
    add("abort_load", 19, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_LOAD, 0, 0);
    add("after_abort_load", 20, FIRST_GARBAGE, 1, 40, 20, 3, 1, ABORT_NONE, 0, 1);
    add("abort_decode", 21, FIRST_GARBAGE, 0, 40, 20, 3, 1, ABORT_DECODE, 0, 0);
    add("after_abort_decode", 22, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_NONE, 0, 1);
    add("abort_pass_start", 23, FIRST_GARBAGE, 0, 40, 4, 3, 1, ABORT_PASS_START, 0, 0);
    add("after_abort_pass_start", 24, FIRST_GARBAGE, 0, 40, 20, 3, 1, ABORT_NONE, 1, 1);
    add("abort_pass_middle", 25, FIRST_GARBAGE, 0, 40, 4, 3, 1, ABORT_PASS_MIDDLE, 0, 0);
    add("after_abort_pass_middle", 26, FIRST_GARBAGE, 1, 40, 20, 3, 1, ABORT_NONE, 0, 1);
    add("abort_pass_end", 27, FIRST_GARBAGE, 0, 40, 4, 3, 1, ABORT_PASS_END, 0, 0);
    add("after_abort_pass_end", 28, FIRST_GARBAGE, 0, 40, 20, 3, 1, ABORT_NONE, 1, 1);
    add("abort_write", 29, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_WRITE, 0, 0);
    add("after_abort_write", 30, FIRST_GOOD, 0, 40, 20, 3, 1, ABORT_NONE, 0, 1);

    // Erasure modes on dispatches from samples
    add("flags_normal", 31, FIRST_GARBAGE, 1, 30, 20, 0, 1, ABORT_NONE, 0, 1);
    list[$].flag_start = 20000;
    list[$].flag_length = 120;
    add("flags_ignored", 32, FIRST_GARBAGE, 1, 30, 20, 0, 1, ABORT_NONE, 0, 1);
    list[$].flag_start = 20000;
    list[$].flag_length = 120;
    list[$].erase_mode = 1;
    add("forced_window", 33, FIRST_GARBAGE, 1, 30, 20, 0, 1, ABORT_NONE, 0, 1);
    list[$].flag_start = 1000;
    list[$].flag_length = 64;
    list[$].erase_mode = 2;
    list[$].erase_start = 32700;
    list[$].erase_length = 600;
    add("forced_window_parity", 34, FIRST_GARBAGE, 1, 30, 20, 0, 1, ABORT_NONE, 0, 1);
    list[$].erase_mode = 2;
    list[$].erase_start = -8;
    list[$].erase_length = 24;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Model vectors first, then the cases checked against the encoder
    run_vectors(vector_path);
    vector_cases = cases;
    if (vector_cases == 0) $fatal(1, "engine_gi: no vector cases");
    foreach (codes[f]) begin
      load_code(codes[f]);
      foreach (list[i]) begin
        $display("engine_gi: case %s on %0d x %0d", list[i].name, mb, nb);
        run_case(list[i], i);
      end
    end
    if (cases == vector_cases) $fatal(1, "engine_gi: no encoder cases");
    if (failures != 0) $fatal(1, "engine_gi: %0d mismatches", failures);
    $display("engine_gi: %0d model vector cases and %0d encoder cases, PASS", vector_cases,
             cases - vector_cases);
    $finish;
  end

endmodule
