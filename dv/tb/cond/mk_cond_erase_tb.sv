// Erasure detector testbench

// Expected flags come from the placement of each injected event and the extension rule, never from
// the unit. Data words sum to zero, so the loops only move when an event reaches them.
module mk_cond_erase_tb;

  import mk_pkg::*;

  localparam int LATENCY = 7;
  localparam int WORDS = 1500;
  localparam int AMPLITUDE = 10;
  localparam int HEIGHT = 15;
  localparam int FADED = 1;

  typedef enum int {
    NONE,
    ASPERITY,
    DROPOUT
  } event_e;

  typedef struct {
    event_e kind;
    int     first;
    int     words;
    int     count;
    string  name;
  } event_t;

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

  // Row fields of both gate settings
  localparam int TA_THRESHOLD = 30;
  localparam int DROP_THRESHOLD = 128;
  localparam int TA_COUNT = 1;
  localparam int DROP_COUNT = 2;
  localparam int PRE = 2;
  localparam int POST = 5;
  localparam int TARGET = 40;

  event_t events[$];
  bit expect_flag[WORDS + 64];
  event_e kind_of[WORDS + 64];
  int gate_word[$];
  bit gate_detect[$];
  int errors = 0;
  int checked = 0;
  int flagged = 0;

  function automatic logic [ZROW_W-1:0] cond_row(bit detect);
    logic [ZROW_W-1:0] row;
    row = '0;
    row[3:0] = 4'd4;
    row[4] = 1'b1;
    row[23:16] = 8'd64;
    row[30:24] = 7'(TARGET);
    row[35:32] = 4'd8;
    row[36] = 1'b1;
    row[47:40] = 8'(TA_THRESHOLD);
    row[55:48] = 8'(DROP_THRESHOLD);
    row[56] = detect;
    row[57] = detect;
    row[59:58] = 2'(TA_COUNT);
    row[61:60] = 2'(DROP_COUNT);
    row[63:62] = 2'(PRE);
    row[71:64] = 8'(POST);
    return row;
  endfunction

  // Place one event and mark the words it must flag
  task automatic place(event_e kind, int first, int words, string name, bit detect);
    event_t e;
    int count;
    int lead;
    int last;
    count = (kind == ASPERITY) ? TA_COUNT + 1 : DROP_COUNT + 1;
    lead = (PRE + count > 4) ? 4 - count : PRE;
    e = '{kind: kind, first: first, words: words, count: count, name: name};
    events.push_back(e);
    for (int w = first; w < first + words; w++) begin
      kind_of[w] = kind;
    end
    if (!detect || words < count) return;
    last = first + words - 1 + POST;
    for (int w = first - lead; w <= last; w++) begin
      expect_flag[w] = 1'b1;
    end
  endtask

  // Build one word of lane data for the word index
  function automatic logic [LANES-1:0][ADC_W-1:0] word_of(int index);
    logic [LANES-1:0][ADC_W-1:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      int level;
      level = ((lane + index) % 2 == 0) ? AMPLITUDE : -AMPLITUDE;
      if (kind_of[index] == ASPERITY) level = level + HEIGHT;
      if (kind_of[index] == DROPOUT) level = (level > 0) ? FADED : -FADED;
      word[lane] = ADC_W'(level);
    end
    return word;
  endfunction

  function automatic bit detect_at(int index);
    bit detect;
    detect = 1'b0;
    for (int g = 0; g < gate_word.size(); g++) begin
      if (gate_word[g] <= index) detect = gate_detect[g];
    end
    return detect;
  endfunction

  // Compare the flags of every output word
  int out_index = -1;
  int in_index = -1;
  always @(negedge clk) begin
    if (rst_n && out_index >= 0 && out_index < WORDS) begin
      checked++;
      if (out_erase != {LANES{out_erase[0]}}) begin
        errors++;
        $display("cond_erase: word %0d: flags differ across lanes (%b)", out_index, out_erase);
      end
      if (out_erase[0]) flagged++;
      if (out_erase[0] != expect_flag[out_index]) begin
        errors++;
        if (errors <= 20)
          $display(
              "cond_erase: word %0d: flag %0d, expected %0d",
              out_index,
              out_erase[0],
              expect_flag[out_index]
          );
      end
    end
  end

  // Sample the loop state at a word boundary
  task automatic loops_at(int index, output logic signed [13:0] b, output logic [15:0] g);
    wait (in_index == index);
    @(negedge clk);
    b = u_cond.b_r;
    g = u_cond.g_r;
  endtask

  // Check that each loop held or moved across an event
  task automatic check_event_loops(int first, int words, bit detect, string name);
    logic signed [13:0] b_before, b_after;
    logic [15:0] g_before, g_after;
    int last;
    last = first + words - 1 + POST + LATENCY + 4;
    loops_at(first - 8, b_before, g_before);
    loops_at(last, b_after, g_after);
    $display("cond_erase: %s: baseline %0d -> %0d, gain %0d -> %0d", name, b_before, b_after,
             g_before, g_after);
    if (detect && (b_after != b_before || g_after != g_before)) begin
      errors++;
      $display("cond_erase: %s: loops moved while the event was flagged", name);
    end
    if (!detect && b_after == b_before && g_after == g_before) begin
      errors++;
      $display("cond_erase: %s: loops did not move with the detectors off", name);
    end
  endtask

  initial begin
    adc = '0;
    in_mark = '0;
    zrow = '0;
    for (int w = 0; w < WORDS + 64; w++) begin
      expect_flag[w] = 1'b0;
      kind_of[w] = NONE;
    end

    // Lay out gates and events
    gate_word.push_back(20);
    gate_detect.push_back(1'b1);
    gate_word.push_back(920);
    gate_detect.push_back(1'b1);
    gate_word.push_back(1100);
    gate_detect.push_back(1'b0);
    place(ASPERITY, 300, 20, "asperity", 1'b1);
    place(DROPOUT, 500, 30, "drop-out with its lead cut", 1'b1);
    place(ASPERITY, 700, 1, "one-word asperity", 1'b1);
    place(DROPOUT, 800, 2, "two-word drop-out", 1'b1);
    place(ASPERITY, 900, 40, "asperity across a gate start", 1'b1);
    place(ASPERITY, 1200, 20, "asperity, detectors off", 1'b0);
    place(DROPOUT, 1300, 30, "drop-out, detectors off", 1'b0);

    // Release reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("cond_erase: %0d words, %0d events", WORDS, events.size());

    fork
      // Drive the words, gate markers and rows
      begin
        for (int w = 0; w < WORDS + LATENCY + 4; w++) begin
          @(posedge clk);
          in_index <= w;
          adc <= (w < WORDS) ? word_of(w) : '0;
          in_mark <= '0;
          zrow <= '0;
          for (int g = 0; g < gate_word.size(); g++) begin
            if (w == gate_word[g] - 4) begin
              zrow <= '{
                  valid: 1'b1,
                  set: '0,
                  index: ZROW_IDX_W'(ZROW_COND),
                  data: cond_row(gate_detect[g])
              };
            end
            if (w == gate_word[g]) begin
              in_mark <= '{
                  start: 1'b1,
                  stop: 1'b0,
                  prior_stop: 1'b0,
                  set: '0,
                  tag: TAG_W'(g),
                  record: '0
              };
              $display("cond_erase: gate %0d starts at word %0d, detectors %s", g, w,
                       gate_detect[g] ? "on" : "off");
            end
          end
        end
      end

      // Follow the output word index
      begin
        @(posedge clk);
        repeat (LATENCY) @(posedge clk);
        for (int w = 0; w < WORDS; w++) begin
          out_index <= w;
          @(posedge clk);
        end
        out_index <= WORDS;
      end

      // Measure the loops around the events that sit inside one gate
      begin
        check_event_loops(300, 20, 1'b1, "asperity");
        check_event_loops(500, 30, 1'b1, "drop-out");
        check_event_loops(1200, 20, 1'b0, "asperity, detectors off");
        check_event_loops(1300, 30, 1'b0, "drop-out, detectors off");
      end
    join

    // Report the words that each event flagged
    foreach (events[i]) begin
      int seen;
      seen = 0;
      for (int w = events[i].first - 4; w < events[i].first + events[i].words + POST + 4; w++) begin
        if (expect_flag[w]) seen++;
      end
      $display("cond_erase: %s at word %0d, %0d words, %0d flagged words expected", events[i].name,
               events[i].first, events[i].words, seen);
    end
    $display("cond_erase: %0d words compared, %0d flagged, %0d errors", checked, flagged, errors);
    if (checked != WORDS || flagged == 0 || errors != 0) begin
      $fatal(1, "cond_erase: FAIL");
    end
    $display("cond_erase: PASS");
    $finish;
  end

endmodule
