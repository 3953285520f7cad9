// Conditioning testbench

// This bench stands in for the top-level front-end tests until the read path runs at the top
// level. It drives mk_cond with the ADC words of front_vectors and compares every conditioned
// word and marker with the model. With +erase_model it also compares every erasure flag with
// cond_flags.txt, otherwise it expects no flag.
module mk_front_cond_tb;

  import mk_pkg::*;

  localparam int DRAIN = 16;

  typedef struct {
    logic              row_valid;
    logic [SET_W-1:0]  row_set;
    int                row_index;
    logic [ZROW_W-1:0] row_data;
    logic [47:0]       adc;
    logic              reset;
    mark_t             mark;
  } stim_t;

  typedef struct {
    int          cycle;
    logic [63:0] z;
    mark_t       mark;
  } word_expect_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;

  logic  [LANES-1:0][   ADC_W-1:0] adc;
  mark_t                           in_mark;
  zrow_t                           zrow;
  logic  [LANES-1:0][SAMPLE_W-1:0] out_x;
  logic  [LANES-1:0]               out_erase;
  mark_t                           out_mark;

  mk_cond u_cond (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_adc  (adc),
      .i_mark (in_mark),
      .i_zrow (zrow),
      .o_x    (out_x),
      .o_erase(out_erase),
      .o_mark (out_mark)
  );

  always #1 clk = ~clk;

  stim_t stim[$];
  word_expect_t expected[$];
  string vectors = ".";
  int report_limit = 20;
  int cycle = 0;
  int expected_words = 0;
  int checked = 0;
  int word_errors = 0;
  int mark_errors = 0;
  int erase_errors = 0;
  int gate_errors = 0;
  int gate_words = 0;
  bit erase_model = 1'b0;
  int expected_flag[int];
  int flags_checked = 0;
  int flags_set = 0;
  int flags_unknown = 0;
  int gate_flags = 0;
  logic [TAG_W-1:0] gate_tag = '0;

  // Cycle watchdog
  longint unsigned edges = 0;
  longint unsigned watchdog = 0;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (watchdog != 0 && edges > watchdog) begin
      $fatal(1, "front_cond: watchdog, no end after %0d cycles", watchdog);
    end
  end

  function automatic int open_vectors(string name);
    int fd;
    string header;
    fd = $fopen({vectors, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "front_cond: cannot open %s/%s", vectors, name);
    end
    void'($fgets(header, fd));
    return fd;
  endfunction

  // Read the stimulus and the expected words
  task automatic load_vectors();
    int fd;
    stim_t s;
    word_expect_t e;
    int start, stop, set, tag, record, row_valid, reset;

    fd = open_vectors("cond_stim.txt");
    while ($fscanf(
        fd,
        "%d %h %d %h %h %d %d %h %h %d %d\n",
        row_valid,
        s.row_set,
        s.row_index,
        s.row_data,
        s.adc,
        start,
        stop,
        set,
        tag,
        record,
        reset
    ) == 11) begin
      s.row_valid = row_valid[0];
      s.reset = reset[0];
      s.mark = '{
          start: start[0],
          stop: stop[0],
          prior_stop: 1'b0,
          set: set[SET_W-1:0],
          tag: tag[TAG_W-1:0],
          record: record[RECORD_W-1:0]
      };
      stim.push_back(s);
    end
    $fclose(fd);

    fd = open_vectors("cond_out.txt");
    while ($fscanf(
        fd, "%d %h %d %d %h %h %d\n", e.cycle, e.z, start, stop, set, tag, record
    ) == 7) begin
      e.mark = '{
          start: start[0],
          stop: stop[0],
          prior_stop: 1'b0,
          set: set[SET_W-1:0],
          tag: tag[TAG_W-1:0],
          record: record[RECORD_W-1:0]
      };
      expected.push_back(e);
    end
    $fclose(fd);

    // Read the model's erasure flag of every output cycle
    if (erase_model) begin
      int flag_cycle, flag;
      fd = open_vectors("cond_flags.txt");
      while ($fscanf(
          fd, "%d %d\n", flag_cycle, flag
      ) == 2) begin
        expected_flag[flag_cycle] = flag;
      end
      $fclose(fd);
      $display("front_cond: %0d erasure flags from the model", expected_flag.num());
      if (expected_flag.num() == 0) begin
        $fatal(1, "front_cond: empty flag file");
      end
    end

    $display("front_cond: %0d cycles of stimulus, %0d expected words", stim.size(),
             expected.size());
    expected_words = expected.size();
    if (stim.size() == 0 || expected_words == 0) begin
      $fatal(1, "front_cond: empty vector file");
    end
  endtask

  // Drive the inputs of one cycle, idle past the end of the stimulus
  task automatic drive(int index);
    stim_t s;
    s = '{default: '0};
    if (index < stim.size()) begin
      s = stim[index];
    end
    zrow <= '{
        valid: s.row_valid,
        set: s.row_set,
        index: s.row_index[ZROW_IDX_W-1:0],
        data: s.row_data
    };
    rst_n <= !s.reset;
    adc <= s.adc;
    in_mark <= s.mark;
  endtask

  function automatic bit mark_equal(mark_t seen, mark_t expected_mark);
    if (seen.start != expected_mark.start || seen.stop != expected_mark.stop) return 1'b0;
    if (!(expected_mark.start || expected_mark.stop)) return 1'b1;
    return seen.set == expected_mark.set && seen.tag == expected_mark.tag &&
        seen.record == expected_mark.record;
  endfunction

  // Report the words since the previous start marker
  task automatic report_gate();
    $display("front_cond: cycle %0d: %0d words under tag %h, %0d flagged, %0d of them wrong",
             cycle, gate_words, gate_tag, gate_flags, gate_errors);
    gate_words  = 0;
    gate_errors = 0;
    gate_flags  = 0;
  endtask

  // Compare the word of the cycle that just ended
  task automatic check_cycle();
    word_expect_t e;
    if (expected.size() == 0 || expected[0].cycle != cycle) return;
    e = expected.pop_front();
    checked++;
    if (out_mark.start) begin
      report_gate();
      gate_tag = out_mark.tag;
    end
    gate_words++;
    if (out_x != e.z) begin
      gate_errors++;
      word_errors++;
      if (word_errors <= report_limit)
        $display("front_cond: cycle %0d: word %h, expected %h", cycle, out_x, e.z);
    end
    if (!mark_equal(out_mark, e.mark)) begin
      mark_errors++;
      if (mark_errors <= report_limit)
        $display("front_cond: cycle %0d: marker %p, expected %p", cycle, out_mark, e.mark);
    end
    if (out_erase != '0) gate_flags++;

    // Compare the flags with the model, or expect none with the detectors off
    if (erase_model) begin
      int flag;
      if (!expected_flag.exists(cycle)) begin
        $fatal(1, "front_cond: cycle %0d: no model flag for an expected word", cycle);
      end
      flag = expected_flag[cycle];
      if (flag < 0) begin
        flags_unknown++;
      end else begin
        flags_checked++;
        flags_set += flag;
        if (out_erase != {LANES{flag[0]}}) begin
          erase_errors++;
          gate_errors++;
          if (erase_errors <= report_limit)
            $display(
                "front_cond: cycle %0d: erasure flags %b, expected %0d", cycle, out_erase, flag
            );
        end
      end
    end else if (out_erase != '0) begin
      erase_errors++;
      if (erase_errors <= report_limit)
        $display("front_cond: cycle %0d: erasure flags %b, expected none", cycle, out_erase);
    end
  endtask

  initial begin
    int total;
    void'($value$plusargs("vectors=%s", vectors));
    void'($value$plusargs("report_limit=%d", report_limit));
    erase_model = $test$plusargs("erase_model");
    load_vectors();
    total = stim.size() + DRAIN;
    watchdog = longint'(total) + 100;

    // Hold reset with idle inputs
    rst_n = 1'b0;
    zrow = '0;
    in_mark = '0;
    adc = '0;
    repeat (8) @(posedge clk);

    // Run the stimulus, checking the outputs of each cycle at its closing edge
    drive(0);
    for (cycle = 0; cycle < total; cycle++) begin
      @(posedge clk);
      check_cycle();
      if (cycle < stim.size() && stim[cycle].reset && (cycle == 0 || !stim[cycle-1].reset)) begin
        $display("front_cond: cycle %0d: reset in mid-traffic", cycle);
      end
      drive(cycle + 1);
    end

    report_gate();
    $display("front_cond: %0d words compared, errors: words %0d, markers %0d, erasure flags %0d",
             checked, word_errors, mark_errors, erase_errors);
    if (erase_model) begin
      $display("front_cond: %0d flags compared with the model, %0d of them set, %0d unknown",
               flags_checked, flags_set, flags_unknown);
    end
    if (checked != expected_words || word_errors + mark_errors + erase_errors != 0) begin
      $fatal(1, "front_cond: FAIL");
    end

    // Fail a flag comparison that saw no set or no clear flag
    if (erase_model && (flags_set == 0 || flags_set == flags_checked)) begin
      $fatal(1, "front_cond: FAIL, the model flags are all equal");
    end
    $display("front_cond: PASS");
    $finish;
  end

endmodule
