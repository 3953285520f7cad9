// Framing one-beat gates testbench

module mk_frame_short_tb;
  import mk_pkg::*;
  import mk_frame_pkg::*;

  // Sector format, in bit positions from the start beat
  localparam int SM1_LEN = 16;
  localparam logic [31:0] SM1 = 32'h0000_9d2b;
  localparam int SYNC_START = 64;
  localparam int SYNC_LEN = 64;
  localparam int SYNC_MARGIN = 16;
  localparam int MARK_END = 100;
  localparam int CODE_MB = 17;
  localparam int CODEWORD_BEATS = 4100 + 32 * CODE_MB + 1;
  localparam int LATENCY = 5;
  localparam int WATCHDOG = 20000;

  // Gate kinds: one beat with both markers, preamble only, sector truncated, sector whole
  typedef enum int {
    ONE,
    HUNT,
    TRUNC,
    WHOLE
  } kind_e;

  // Beats of the gate before its stop beat
  localparam int HUNT_BEATS = 10;
  localparam int TRUNC_BEATS = 40;
  localparam int WHOLE_BEATS = (MARK_END + 1 + LANES * CODEWORD_BEATS) / LANES + 2;

  // Expected event or codeword beat, by input beat and cycles after it
  typedef struct {
    int beat;
    int delay;
    int kind;
    logic [TAG_W-1:0] tag;
    logic [RECORD_W-1:0] record;
  } event_t;

  typedef struct {
    int beat;
    int delay;
    bit first;
    bit last;
    bit closing;
    int position;
  } cw_t;

  typedef struct {
    logic [LANES-1:0] bits;
    logic [LANES-1:0][EQ_W-1:0] y;
    mark_t mark;
    int gap_after;
  } beat_t;

  localparam int EVENT_SYNC = 1;
  localparam int EVENT_NOSYNC = 2;
  localparam int EVENT_TRUNC = 3;
  localparam int EVENT_DONE = 4;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          i_valid = 1'b0;
  logic  [   LANES-1:0][ EQ_W-1:0]               i_y = '0;
  logic  [   LANES-1:0]                          i_bits = '0;
  logic  [   LANES-1:0]                          i_erase = '0;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] i_x = '0;
  mark_t                                         i_mark = '0;
  zrow_t                                         i_zrow = '0;
  logic                                          o_valid;
  logic                                          o_first;
  logic                                          o_last;
  logic  [   LANES-1:0][ EQ_W-1:0]               o_y;
  logic  [   LANES-1:0]                          o_erase;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] o_x;
  logic                                          o_sync;
  logic                                          o_nosync;
  logic                                          o_trunc;
  logic                                          o_done;
  logic  [   TAG_W-1:0]                          o_tag;
  logic  [RECORD_W-1:0]                          o_record;

  mk_frame #(
      .READERS(1)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (i_valid),
      .i_y      (i_y),
      .i_bits   (i_bits),
      .i_erase  (i_erase),
      .i_x      (i_x),
      .i_mark   (i_mark),
      .i_zrow   (i_zrow),
      .i_code_mb(LAYER_W'(CODE_MB)),
      .o_valid  (o_valid),
      .o_first  (o_first),
      .o_last   (o_last),
      .o_y      (o_y),
      .o_erase  (o_erase),
      .o_x      (o_x),
      .o_sync   (o_sync),
      .o_nosync (o_nosync),
      .o_trunc  (o_trunc),
      .o_done   (o_done),
      .o_tag    (o_tag),
      .o_record (o_record)
  );

  always #1 clk = ~clk;

  beat_t beats[$];
  event_t expected_events[$];
  cw_t expected_beats[$];
  int start_cycle[$];
  int cycle = 0;
  int errors = 0;
  int unsigned seed = 32'd6101;

  // Events and codeword beats as seen, with their cycles
  int seen_event_cycle[$];
  int seen_event_kind[$];
  logic [TAG_W-1:0] seen_event_tag[$];
  logic [RECORD_W-1:0] seen_event_record[$];
  int seen_beat_cycle[$];
  bit seen_beat_first[$];
  bit seen_beat_last[$];
  logic [LANES-1:0][EQ_W-1:0] seen_beat_y[$];

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  // Sector bits: 2T preamble, SM1 ending at MARK_END, random data
  function automatic bit sector_bit(int p, ref bit data[]);
    if (p > MARK_END) return data[p-MARK_END-1];
    if (p > MARK_END - SM1_LEN) return SM1[p-MARK_END+SM1_LEN-1];
    return (p % 4) < 2;
  endfunction

  // Mismatches of SM1 ending at position p of a sector gate
  function automatic int misses(int p, ref bit data[]);
    int count = 0;
    for (int i = 0; i < SM1_LEN; i++) if (sector_bit(p - SM1_LEN + 1 + i, data) != SM1[i]) count++;
    return count;
  endfunction

  function automatic void idle(int count);
    beat_t beat;
    for (int i = 0; i < count; i++) begin
      beat = '{bits: '0, y: '0, mark: '0, gap_after: 0};
      beats.push_back(beat);
    end
  endfunction

  // Append one gate and its expected outputs, with gap_after idle cycles after its one-beat form
  function automatic void add_gate(kind_e kind, logic [TAG_W-1:0] tag, logic [RECORD_W-1:0] record,
                                   int gap_before = 0, int gap_after = 0);
    int length;
    int first;
    int stop;
    beat_t beat;
    bit data[];
    length = (kind == ONE) ? 0 : (kind == HUNT) ? HUNT_BEATS : (kind == TRUNC) ? TRUNC_BEATS :
        WHOLE_BEATS;
    data = new[LANES * length + 1];
    foreach (data[i]) data[i] = next_random() % 2;
    if (gap_before > 0 && beats.size() > 0) beats[beats.size()-1].gap_after = gap_before;
    first = beats.size();

    // Gate beats, then the stop beat, which the one-beat gate shares with its start
    for (int b = 0; b <= length; b++) begin
      beat.mark = '0;
      if (b == 0)
        beat.mark = '{
            start: 1'b1,
            stop: 1'b0,
            prior_stop: 1'b0,
            set: 4'd6,
            tag: tag,
            record: record
        };
      if (b == length) beat.mark.stop = 1'b1;
      beat.gap_after = (b == length) ? gap_after : 0;
      for (int l = 0; l < LANES; l++) begin
        beat.bits[l] = (kind == ONE || kind == HUNT) && LANES * b + l > MARK_END - SM1_LEN ?
            1'(next_random() % 2) : 1'(sector_bit(LANES * b + l, data));
        beat.y[l] = EQ_W'(LANES * b + l);
      end
      beats.push_back(beat);
    end
    stop = first + length;

    // Stimulus check: one mark in the window for a sector, none in the preamble alone
    for (int p = SYNC_START; p < SYNC_START + SYNC_LEN && p < LANES * length; p++) begin
      int count;
      count = misses(p, data);
      if ((kind == TRUNC || kind == WHOLE) && ((p == MARK_END) != (count == 0)))
        $fatal(1, "mk_frame_short_tb: SM1 has %0d errors at position %0d", count, p);
      if (kind == HUNT && p <= MARK_END - SM1_LEN && count == 0)
        $fatal(1, "mk_frame_short_tb: SM1 matches the preamble at %0d", p);
    end

    // Expected events and codeword beats
    if (kind == ONE || kind == HUNT) begin
      expected_events.push_back('{stop, LATENCY, EVENT_NOSYNC, tag, record});
    end else begin
      expected_events.push_back('{first + MARK_END / LANES, LATENCY, EVENT_SYNC, tag, record});
      for (int k = 0; k < CODEWORD_BEATS; k++) begin
        int end_beat;
        end_beat = first + (MARK_END + 1 + LANES * k + LANES - 1) / LANES;
        if (end_beat >= stop) break;
        expected_beats.push_back('{end_beat, LATENCY, k == 0, k == CODEWORD_BEATS - 1, 1'b0,
                                 MARK_END + 1 + LANES * k});
        if (k == CODEWORD_BEATS - 1)
          expected_events.push_back('{end_beat, LATENCY, EVENT_DONE, tag, record});
      end
      if (kind == TRUNC) begin
        expected_events.push_back('{stop, LATENCY, EVENT_TRUNC, tag, record});
        expected_beats.push_back('{stop, LATENCY + 1, 1'b0, 1'b1, 1'b1, 0});
      end
    end
  endfunction

  // Build the run
  function automatic void build_run();
    idle(6);

    // A one-beat gate alone
    add_gate(ONE, 16'h6101, 5'd1);
    idle(3);

    // A whole sector, then a one-beat gate on the beat after its stop beat
    add_gate(WHOLE, 16'h6102, 5'd2);
    add_gate(ONE, 16'h6103, 5'd3);
    idle(2);

    // A gate that ends while hunting, then a one-beat gate and a sector right after it
    add_gate(HUNT, 16'h6104, 5'd4);
    add_gate(ONE, 16'h6105, 5'd5);
    add_gate(TRUNC, 16'h6106, 5'd6);
    idle(2);

    // Two one-beat gates in a row between invalid cycles, then a sector one beat later
    add_gate(ONE, 16'h6107, 5'd7, 3, 0);
    add_gate(ONE, 16'h6108, 5'd8, 0, 3);
    add_gate(TRUNC, 16'h6109, 5'd9);
    idle(4);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Collect events and codeword beats, sampled at the edge that ends their cycle
  always @(posedge clk) begin
    if (rst_n) begin
      int kinds;
      kinds = int'(o_sync) + int'(o_nosync) + int'(o_trunc) + int'(o_done);
      if (kinds > 1) begin
        $display("mk_frame_short_tb: %0d events in cycle %0d", kinds, cycle - 1);
        errors++;
      end
      if (kinds != 0) begin
        seen_event_cycle.push_back(cycle - 1);
        seen_event_kind.push_back(
            o_sync ? EVENT_SYNC : o_nosync ? EVENT_NOSYNC : o_trunc ? EVENT_TRUNC : EVENT_DONE);
        seen_event_tag.push_back(o_tag);
        seen_event_record.push_back(o_record);
      end
      if (o_valid) begin
        seen_beat_cycle.push_back(cycle - 1);
        seen_beat_first.push_back(o_first);
        seen_beat_last.push_back(o_last);
        seen_beat_y.push_back(o_y);
      end
    end
  end

  // Compare the events in order and in their cycles
  task automatic check_events();
    int count;
    count = expected_events.size();
    if (seen_event_cycle.size() != count) begin
      $display("mk_frame_short_tb: %0d events seen, %0d expected", seen_event_cycle.size(), count);
      errors++;
    end
    if (seen_event_cycle.size() < count) count = seen_event_cycle.size();
    for (int e = 0; e < count; e++) begin
      event_t want;
      int want_cycle;
      want = expected_events[e];
      want_cycle = start_cycle[want.beat] + want.delay;
      if (seen_event_cycle[e] != want_cycle || seen_event_kind[e] != want.kind ||
          seen_event_tag[e] !== want.tag || seen_event_record[e] !== want.record) begin
        $display(
            "mk_frame_short_tb: event %0d is kind %0d tag %h record %0d in cycle %0d, expected kind %0d tag %h record %0d in cycle %0d",
            e, seen_event_kind[e], seen_event_tag[e], seen_event_record[e], seen_event_cycle[e],
            want.kind, want.tag, want.record, want_cycle);
        errors++;
      end
    end
  endtask

  // Compare the codeword beats in order and in their cycles
  task automatic check_beats();
    int count;
    count = expected_beats.size();
    if (seen_beat_cycle.size() != count) begin
      $display("mk_frame_short_tb: %0d codeword beats seen, %0d expected", seen_beat_cycle.size(),
               count);
      errors++;
    end
    if (seen_beat_cycle.size() < count) count = seen_beat_cycle.size();
    for (int k = 0; k < count; k++) begin
      cw_t want;
      int  want_cycle;
      bit  lanes_ok;
      want = expected_beats[k];
      want_cycle = start_cycle[want.beat] + want.delay;
      lanes_ok = 1'b1;
      for (int l = 0; l < LANES && !want.closing; l++)
      if (seen_beat_y[k][l] !== EQ_W'(want.position + l)) lanes_ok = 1'b0;
      if (seen_beat_cycle[k] != want_cycle || seen_beat_first[k] != want.first ||
          seen_beat_last[k] != want.last || !lanes_ok) begin
        if (errors < 20)
          $display(
              "mk_frame_short_tb: codeword beat %0d in cycle %0d first %0b last %0b y0 %0d, expected cycle %0d first %0b last %0b y0 %0d",
              k,
              seen_beat_cycle[k],
              seen_beat_first[k],
              seen_beat_last[k],
              seen_beat_y[k][0],
              want_cycle,
              want.first,
              want.last,
              EQ_W'(want.position)
          );
        errors++;
      end
    end
  endtask

  initial begin
    logic [ZROW_W-1:0] frame_row;
    logic [ZROW_W-1:0] marks_row;
    int one_beat_gates;
    build_run();
    one_beat_gates = 0;
    foreach (beats[b]) one_beat_gates += int'(beats[b].mark.start && beats[b].mark.stop);
    $display(
        "mk_frame_short_tb: %0d beats, %0d one-beat gates, %0d events and %0d codeword beats expected",
        beats.size(), one_beat_gates, expected_events.size(), expected_beats.size());

    // Load the frame and mark rows
    frame_row = '0;
    frame_row[21:16] = SM1_LEN;
    frame_row[63:32] = SM1;
    marks_row = '0;
    marks_row[5:0] = 6'd8;
    marks_row[79:64] = SYNC_START;
    marks_row[95:80] = SYNC_LEN;
    marks_row[103:96] = SYNC_MARGIN;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    i_zrow <= '{valid: 1'b1, set: 4'd6, index: ZROW_IDX_W'(ZROW_FRAME), data: frame_row};
    @(posedge clk);
    i_zrow <= '{valid: 1'b1, set: 4'd6, index: ZROW_IDX_W'(ZROW_MARKS), data: marks_row};
    @(posedge clk);
    i_zrow <= '0;
    @(posedge clk);

    // Present every beat, with its idle cycles after it
    foreach (beats[b]) begin
      i_valid <= 1'b1;
      i_bits  <= beats[b].bits;
      i_y     <= beats[b].y;
      i_mark  <= beats[b].mark;
      start_cycle.push_back(cycle);
      @(posedge clk);
      if (beats[b].gap_after > 0) begin
        i_valid <= 1'b0;
        i_mark  <= '0;
        repeat (beats[b].gap_after) @(posedge clk);
      end
    end
    i_valid <= 1'b0;
    i_mark  <= '0;
    repeat (20) @(posedge clk);

    check_events();
    check_beats();
    $display("mk_frame_short_tb: %0d events and %0d codeword beats seen", seen_event_cycle.size(),
             seen_beat_cycle.size());
    if (errors != 0) $fatal(1, "mk_frame_short_tb: FAIL %0d mismatches", errors);
    $display("mk_frame_short_tb: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_frame_short_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
