// Framing candidate replacement testbench

module mk_frame_replace_tb;
  import mk_pkg::*;
  import mk_frame_pkg::*;

  // Sector format of the two zone sets, in bit positions from the start beat
  localparam int SM1_SET = 6;
  localparam int SM2_SET = 7;
  localparam int MARK_LEN = 32;
  localparam logic [31:0] SM1 = 32'h0b0b_0b0b;
  localparam logic [31:0] SM2 = 32'h7272_7272;
  localparam int SM1_GAP = 4;
  localparam int SM2_GAP = 8;
  localparam int SYNC_START = 96;
  localparam int SYNC_LEN = 160;
  localparam int SYNC_MARGIN = 64;
  localparam int TOLERANCE = 3;
  localparam int PREAMBLE_END = 88;
  localparam int CODE_MB = 17;
  localparam int CODEWORD_BEATS = 4100 + 32 * CODE_MB + 1;

  // Run shape and limits
  localparam int LATENCY = 5;
  localparam int CHECKED_BEATS = 6;
  localparam int MAX_CASES = 16;
  localparam int MAX_RUNS = 4;
  localparam int MAX_RUN_LEN = 8;
  localparam int MAX_BEATS = 64;
  localparam int MAX_BITS = MAX_BEATS * LANES;
  localparam int IDLE = 12;
  localparam int DRAWS = 4000;
  localparam int WATCHDOG = 5000;

  // Event kinds
  localparam int EVENT_SYNC = 1;
  localparam int EVENT_NOSYNC = 2;
  localparam int EVENT_TRUNC = 3;
  localparam int EVENT_DONE = 4;

  // A case is one gate holding runs of matches one beat apart, all of one mark
  typedef struct {
    string name;
    int mark;
    int runs;
    int run_first[MAX_RUNS];
    int run_length[MAX_RUNS];
    int run_count[MAX_RUNS][MAX_RUN_LEN];
    int intended[$];
  } case_t;

  typedef struct {
    int mark;
    int position;
    int count;
  } match_t;

  // Expected event or codeword beat, by input beat and cycles after it
  typedef struct {
    int beat;
    int delay;
    int kind;
  } event_t;

  typedef struct {
    int beat;
    int delay;
    bit first;
    bit last;
    bit closing;
    bit optional;
    int position;
  } cw_t;

  typedef struct {
    logic valid;
    logic [LANES-1:0] bits;
    logic [LANES-1:0][EQ_W-1:0] y;
    logic [LANES-1:0][SAMPLE_W-1:0] x;
    mark_t mark;
    zrow_t zrow;
  } beat_t;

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

  case_t cases[$];
  bit gate_bits[MAX_CASES][MAX_BITS];
  int gate_first[$];
  int gate_stop[$];
  beat_t beats[$];
  int start_cycle[$];
  event_t expected_events[MAX_CASES][$];
  cw_t expected_beats[MAX_CASES][$];
  int takes[MAX_CASES][$];
  int case_errors[MAX_CASES];
  int cycle = 0;
  int errors = 0;
  int unsigned seed = 32'd7301;
  bit prior_bits[2] = '{1'b0, 1'b0};

  // Events and codeword beats as seen, with their cycles
  int seen_event_cycle[$];
  int seen_event_kind[$];
  logic [TAG_W-1:0] seen_event_tag[$];
  logic [RECORD_W-1:0] seen_event_record[$];
  int seen_beat_cycle[$];
  bit seen_beat_first[$];
  bit seen_beat_last[$];
  int seen_beat_position[$];

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  function automatic string mark_name(int mark);
    return mark == 1 ? "SM1" : "SM2";
  endfunction

  function automatic logic [31:0] pattern(int mark);
    return mark == 1 ? SM1 : SM2;
  endfunction

  function automatic int mark_set(int mark);
    return mark == 1 ? SM1_SET : SM2_SET;
  endfunction

  // Search window of a mark, SM2 only in the SM2 set
  function automatic bit in_window(int mark, int set, int p);
    int first;
    if (mark == 2 && set != SM2_SET) return 1'b0;
    first = (mark == 1) ? SYNC_START : SYNC_START + SM2_GAP + MARK_LEN;
    return p >= first && p < first + SYNC_LEN;
  endfunction

  // Codeword bit 0 of a match
  function automatic int codeword_start(int mark, int set, int p);
    if (mark == 2) return p + 1;
    return (set == SM2_SET) ? p + 1 + SM2_GAP + MARK_LEN : p + 1 + SM1_GAP;
  endfunction

  // Mismatches over the last 32 mark bits, which here are the whole mark
  function automatic int misses(int g, int mark, int p);
    int count = 0;
    logic [31:0] bits;
    bits = pattern(mark);
    for (int i = 0; i < MARK_LEN; i++) if (gate_bits[g][p-MARK_LEN+1+i] != bits[i]) count++;
    return count;
  endfunction

  // Case description
  function automatic void open_case(string name, int mark);
    case_t entry;
    entry.name = name;
    entry.mark = mark;
    entry.runs = 0;
    cases.push_back(entry);
  endfunction

  function automatic void add_run(int first, int counts[$]);
    int c;
    int r;
    c = cases.size() - 1;
    r = cases[c].runs;
    if (r == MAX_RUNS || counts.size() > MAX_RUN_LEN)
      $fatal(1, "mk_frame_replace_tb: case %s has too many runs", cases[c].name);

    // Keep runs apart, by eight data bits when they share a lane
    if (r > 0) begin
      int last;
      int apart;
      last  = cases[c].run_first[r-1] + 8 * (cases[c].run_length[r-1] - 1);
      apart = ((first - last) % 8 == 0) ? 8 : 0;
      if (first - MARK_LEN + 1 <= last + apart)
        $fatal(1, "mk_frame_replace_tb: case %s has runs too close", cases[c].name);
    end

    cases[c].run_first[r]  = first;
    cases[c].run_length[r] = counts.size();
    foreach (counts[j]) cases[c].run_count[r][j] = counts[j];
    cases[c].runs++;
  endfunction

  function automatic void close_case(int intended[$]);
    cases[cases.size()-1].intended = intended;
  endfunction

  // Plant one run of a mark that repeats every eight bits, so that copies one beat apart overlap.
  // The window of copy j covers segments j to j + 3 of eight bits, so segment flips f obey
  // f[t + 4] = f[t] + count[t + 1] - count[t], and the first four are searched.
  function automatic void plant_run(int g, int mark, int first, int length,
                                    int counts[MAX_RUN_LEN]);
    int flips[MAX_RUN_LEN+3];
    int lanes[8] = '{1, 5, 3, 7, 0, 4, 2, 6};
    logic [31:0] bits;
    bit found;
    bits  = pattern(mark);
    found = 1'b0;
    for (int a = 0; a <= counts[0] && !found; a++)
    for (int b = 0; a + b <= counts[0] && !found; b++)
    for (int c = 0; a + b + c <= counts[0] && !found; c++) begin
      bit ok;
      flips[0] = a;
      flips[1] = b;
      flips[2] = c;
      flips[3] = counts[0] - a - b - c;
      ok = 1'b1;
      for (int t = 0; t + 1 < length; t++) begin
        flips[t+4] = flips[t] + counts[t+1] - counts[t];
        if (flips[t+4] < 0 || flips[t+4] > 8) ok = 1'b0;
      end
      found = ok;
    end
    if (!found) $fatal(1, "mk_frame_replace_tb: no flips give the run at %0d", first);

    for (int j = 0; j < length; j++)
    for (int i = 0; i < MARK_LEN; i++) gate_bits[g][first+8*j-MARK_LEN+1+i] = bits[i];
    for (int t = 0; t < length + 3; t++)
    for (int k = 0; k < flips[t]; k++) begin
      int p;
      p = first - MARK_LEN + 1 + 8 * t + lanes[k];
      gate_bits[g][p] = !gate_bits[g][p];
    end
  endfunction

  // Beat from which the preamble is qualified, with no break in 32 bits
  function automatic int qualified_beat(int g);
    int run;
    run = 0;
    for (int p = 0; p < MAX_BITS; p++) begin
      bit earlier;
      earlier = (p < 2) ? prior_bits[p] : gate_bits[g][p-2];
      run = (gate_bits[g][p] == earlier) ? 0 : run + 1;
      if (run >= 32) return p / LANES + 1;
    end
    return MAX_BEATS;
  endfunction

  // Find every match within the tolerance, the window and the qualified beats
  function automatic void find_matches(int g, output match_t found[$]);
    int set;
    int qualified;
    set = mark_set(cases[g].mark);
    qualified = qualified_beat(g);
    found.delete();
    for (int p = MARK_LEN - 1; p < MAX_BITS; p++)
    for (int mark = 1; mark <= 2; mark++) begin
      int count;
      if (!in_window(mark, set, p) || p / LANES < qualified) continue;
      count = misses(g, mark, p);
      if (count <= TOLERANCE) found.push_back('{mark, p, count});
    end
  endfunction

  // List the planted matches by position
  function automatic void planted_matches(int g, output match_t planted[$]);
    planted.delete();
    for (int r = 0; r < cases[g].runs; r++)
    for (int j = 0; j < cases[g].run_length[r]; j++)
    planted.push_back('{cases[g].mark, cases[g].run_first[r] + 8 * j, cases[g].run_count[r][j]});
    planted.sort(m) with (m.position);
  endfunction

  // Candidate rule. The best match of each beat, SM1 first, replaces a candidate of the same mark
  // when it lies in the tentative span and has strictly fewer mismatches. The span is measured
  // from the first candidate or from the present one.
  function automatic void candidates(match_t found[$], bit from_present, output match_t taken[$]);
    taken.delete();
    for (int b = 0; b < MAX_BEATS; b++) begin
      match_t best;
      bit any;
      int span_end;
      any = 1'b0;
      foreach (found[m])
      if (found[m].position / LANES == b) begin
        if (!any || found[m].mark < best.mark ||
            (found[m].mark == best.mark && found[m].count < best.count))
          best = found[m];
        any = 1'b1;
      end
      if (!any) continue;
      if (taken.size() == 0) begin
        taken.push_back(best);
        continue;
      end
      span_end = (from_present ? taken[$].position : taken[0].position) + SYNC_MARGIN + MARK_LEN;
      if (best.mark == taken[$].mark && best.position <= span_end && best.count < taken[$].count)
        taken.push_back(best);
    end
  endfunction

  function automatic void stop_case(int g, string reason);
    $fatal(1, "mk_frame_replace_tb: case %s %s", cases[g].name, reason);
  endfunction

  function automatic bit same_match(match_t a, match_t b);
    return a.mark == b.mark && a.position == b.position && a.count == b.count;
  endfunction

  function automatic string match_list(match_t list[$]);
    string text;
    text = "";
    foreach (list[m]) text = {text, $sformatf(" %0d(%0d)", list[m].position, list[m].count)};
    return list.size() == 0 ? " none" : text;
  endfunction

  // Build the gate's bits, redrawing the data until it holds only the planted matches
  function automatic void build_gate(int g, output match_t taken[$]);
    match_t planted[$];
    match_t found[$];
    match_t other[$];
    int draw;
    planted_matches(g, planted);
    for (draw = 0; draw < DRAWS; draw++) begin
      bit same;
      for (int p = 0; p < MAX_BITS; p++)
      gate_bits[g][p] = (p < PREAMBLE_END) ? ((p % 4) < 2) : 1'(next_random() % 2);
      for (int r = 0; r < cases[g].runs; r++)
      plant_run(g, cases[g].mark, cases[g].run_first[r], cases[g].run_length[r],
                cases[g].run_count[r]);
      find_matches(g, found);
      same = found.size() == planted.size();
      foreach (planted[m]) if (same && !same_match(found[m], planted[m])) same = 1'b0;
      if (same) break;
    end
    if (draw == DRAWS)
      stop_case(g, {"has matches", match_list(found), ", planted", match_list(planted)});
    if (qualified_beat(g) > SYNC_START / LANES)
      stop_case(g, $sformatf("qualifies in beat %0d", qualified_beat(g)));

    // Derive the candidates with the span from the first and from the present candidate. The rule
    // does not say which after a replacement, so a case must give the same list both ways.
    candidates(found, 1'b0, taken);
    candidates(found, 1'b1, other);
    if (taken.size() != other.size()) stop_case(g, "depends on where the span starts");
    foreach (taken[m])
    if (!same_match(taken[m], other[m])) stop_case(g, "depends on where the span starts");

    // Check that the case takes the candidates it was written for
    if (taken.size() != cases[g].intended.size()) stop_case(g, {"takes", match_list(taken)});
    foreach (taken[m])
    if (taken[m].position != cases[g].intended[m]) stop_case(g, {"takes", match_list(taken)});
    $display("mk_frame_replace_tb: case %s, %s matches%s, candidates%s, %0d draws", cases[g].name,
             mark_name(cases[g].mark), match_list(found), match_list(taken), draw + 1);
  endfunction

  // Expected events and codeword beats of gate g. Codeword beats of a candidate leave while their
  // last bit lies before the beat that replaces it. Whether the beat whose last bit lies in the
  // replacing beat itself leaves is not stated, so that beat is optional.
  function automatic void expect_gate(int g, match_t taken[$]);
    int set;
    int stop;
    int last_match;
    int final_start;

    // Place the stop beat after the checked beats and the last match
    set = mark_set(cases[g].mark);
    final_start = codeword_start(taken[$].mark, set, taken[$].position);
    last_match = taken[$].position;
    for (int r = 0; r < cases[g].runs; r++)
    for (int j = 0; j < cases[g].run_length[r]; j++)
    if (cases[g].run_first[r] + 8 * j > last_match) last_match = cases[g].run_first[r] + 8 * j;
    stop = (final_start + LANES * CHECKED_BEATS - 1) / LANES + 1;
    if (stop < last_match / LANES + 4) stop = last_match / LANES + 4;
    if (stop >= MAX_BEATS) stop_case(g, "is too long");
    gate_stop.push_back(stop);

    // Expect the sync event, the beats of each candidate, then the truncation and its closing beat
    expected_events[g].push_back('{taken[0].position / LANES, LATENCY, EVENT_SYNC});
    foreach (taken[t]) begin
      int start;
      int limit;
      start = codeword_start(taken[t].mark, set, taken[t].position);
      limit = (t + 1 < taken.size()) ? taken[t+1].position / LANES : stop;
      takes[g].push_back(start);
      for (int k = 0; k < CODEWORD_BEATS; k++) begin
        int end_beat;
        end_beat = (start + LANES * k + LANES - 1) / LANES;
        if (end_beat > limit || (end_beat == limit && t + 1 == taken.size())) break;
        expected_beats[g].push_back('{end_beat, LATENCY, k == 0, 1'b0, 1'b0, end_beat == limit,
                                    start + LANES * k});
      end
    end
    if (expected_beats[g].size() == 0 || expected_beats[g][$].position < final_start)
      stop_case(g, "sends no beat of its last candidate");
    expected_events[g].push_back('{stop, LATENCY, EVENT_TRUNC});
    expected_beats[g].push_back('{stop, LATENCY + 1, 1'b0, 1'b1, 1'b1, 1'b0, 0});
  endfunction

  // Rows 2 and 3 of a set, as the row bus carries them
  function automatic zrow_t frame_row(int set);
    logic [ZROW_W-1:0] row;
    row = '0;
    row[21:16] = MARK_LEN;
    row[31:24] = (set == SM2_SET) ? SM2_GAP : SM1_GAP;
    row[63:32] = SM1;
    return '{valid: 1'b1, set: SET_W'(set), index: ZROW_IDX_W'(ZROW_FRAME), data: row};
  endfunction

  function automatic zrow_t marks_row(int set);
    logic [ZROW_W-1:0] row;
    row = '0;
    row[5:0] = MARK_LEN;
    row[7] = set == SM2_SET;
    row[63:32] = SM2;
    row[79:64] = SYNC_START;
    row[95:80] = SYNC_LEN;
    row[103:96] = SYNC_MARGIN;
    row[107:104] = TOLERANCE;
    row[111:108] = TOLERANCE;
    return '{valid: 1'b1, set: SET_W'(set), index: ZROW_IDX_W'(ZROW_MARKS), data: row};
  endfunction

  // Queue the gate's rows on idle cycles, then its beats from start beat to stop beat
  function automatic void queue_gate(int g);
    int stop;
    stop = gate_stop[g];
    for (int i = 0; i < IDLE; i++) begin
      beat_t idle;
      idle = '{valid: 1'b0, bits: '0, y: '0, x: '0, mark: '0, zrow: '0};
      if (i == 2) idle.zrow = frame_row(mark_set(cases[g].mark));
      if (i == 3) idle.zrow = marks_row(mark_set(cases[g].mark));
      beats.push_back(idle);
    end
    gate_first.push_back(beats.size());
    for (int b = 0; b <= stop; b++) begin
      beat_t beat;
      beat.valid = 1'b1;
      beat.mark  = '0;
      beat.zrow  = '0;
      if (b == 0 || b == stop)
        beat.mark = '{
            start: b == 0,
            stop: b == stop,
            prior_stop: 1'b0,
            set: SET_W'(mark_set(cases[g].mark)),
            tag: TAG_W'(16'h7300 + g),
            record: RECORD_W'(g)
        };
      for (int l = 0; l < LANES; l++) begin
        beat.bits[l] = gate_bits[g][LANES*b+l];
        beat.y[l] = EQ_W'(LANES * b + l);
        beat.x[l] = SAMPLE_W'((LANES * b + l) >> EQ_W);
      end
      beats.push_back(beat);
    end
    prior_bits[0] = gate_bits[g][LANES*stop+LANES-2];
    prior_bits[1] = gate_bits[g][LANES*stop+LANES-1];
  endfunction

  // Cases, each in a gate of its own with input beats on consecutive cycles
  function automatic void build_cases();
    open_case("a1 SM1 equal count next beat and later", 1);
    add_run(128, '{1, 1});
    add_run(172, '{1});
    close_case('{128});

    open_case("a2 SM1 more mismatches next beat and later", 1);
    add_run(130, '{0, 2});
    add_run(178, '{1});
    add_run(218, '{3});
    close_case('{130});

    open_case("a3 SM1 equal count after beats without match", 1);
    add_run(129, '{1});
    add_run(164, '{1});
    close_case('{129});

    open_case("b1 SM1 fewer mismatches next beat", 1);
    add_run(131, '{2, 0});
    close_case('{131, 139});

    open_case("b2 SM1 replaced next beat, kept at equal count, replaced again", 1);
    add_run(132, '{2, 1, 1});
    add_run(198, '{0});
    close_case('{132, 140, 198});

    open_case("b3 SM1 kept at more and equal counts, then replaced", 1);
    add_run(133, '{2, 3});
    add_run(175, '{2});
    add_run(215, '{1});
    close_case('{133, 215});

    open_case("e1 SM1 better match on the last span position", 1);
    add_run(134, '{2, 3});
    add_run(230, '{0});
    close_case('{134, 230});

    open_case("e2 SM1 better match one past the span", 1);
    add_run(134, '{2, 3});
    add_run(231, '{0});
    close_case('{134});

    open_case("c1 SM2 more mismatches next beat and later", 2);
    add_run(150, '{1, 3});
    add_run(198, '{2});
    close_case('{150});

    open_case("c2 SM2 equal count next beat and later", 2);
    add_run(151, '{2, 2});
    add_run(195, '{2});
    close_case('{151});

    open_case("c3 SM2 fewer mismatches next beat", 2);
    add_run(152, '{2, 0});
    close_case('{152, 160});

    open_case("c4 SM2 replaced next beat, kept at equal count, replaced again", 2);
    add_run(153, '{3, 2, 2});
    add_run(210, '{1});
    close_case('{153, 161, 210});
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Collect events and codeword beats, sampled at the edge that ends their cycle
  always @(posedge clk) begin
    if (rst_n) begin
      int kinds;
      kinds = int'(o_sync) + int'(o_nosync) + int'(o_trunc) + int'(o_done);
      if (kinds > 1) begin
        $display("mk_frame_replace_tb: %0d events in cycle %0d", kinds, cycle - 1);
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
        int position;
        bit lanes_ok;
        position = (int'(o_x[0][0]) << EQ_W) + int'(o_y[0]);
        lanes_ok = 1'b1;
        for (int l = 0; l < LANES; l++)
        if ((int'(o_x[0][l]) << EQ_W) + int'(o_y[l]) != position + l) lanes_ok = 1'b0;
        seen_beat_cycle.push_back(cycle - 1);
        seen_beat_first.push_back(o_first);
        seen_beat_last.push_back(o_last);
        seen_beat_position.push_back(lanes_ok ? position : -1);
      end
    end
  end

  // Seen item in cycle c belongs to gate g
  function automatic bit owned(int g, int c);
    if (g > 0 && c < start_cycle[gate_first[g]] + LATENCY) return 1'b0;
    if (g + 1 < cases.size() && c >= start_cycle[gate_first[g+1]] + LATENCY) return 1'b0;
    return 1'b1;
  endfunction

  // Compare the events of gate g in order and in their cycles
  task automatic check_events(int g);
    int seen  [$];
    int count;
    foreach (seen_event_cycle[e]) if (owned(g, seen_event_cycle[e])) seen.push_back(e);
    count = expected_events[g].size();
    if (seen.size() != count) begin
      $display("mk_frame_replace_tb: case %s: %0d events seen, %0d expected", cases[g].name,
               seen.size(), count);
      case_errors[g]++;
    end
    if (seen.size() < count) count = seen.size();
    for (int i = 0; i < count; i++) begin
      event_t want;
      int want_cycle;
      int e;
      want = expected_events[g][i];
      want_cycle = start_cycle[gate_first[g]+want.beat] + want.delay;
      e = seen[i];
      if (seen_event_cycle[e] != want_cycle || seen_event_kind[e] != want.kind ||
          seen_event_tag[e] !== TAG_W'(16'h7300 + g) || seen_event_record[e] !== RECORD_W'(g))
      begin
        $display(
            "mk_frame_replace_tb: case %s: event %0d is kind %0d tag %h record %0d in cycle %0d, expected kind %0d in cycle %0d",
            cases[g].name, i, seen_event_kind[e], seen_event_tag[e], seen_event_record[e],
            seen_event_cycle[e], want.kind, want_cycle);
        case_errors[g]++;
      end
    end
  endtask

  // Compare the codeword beats of gate g in order and in their cycles
  task automatic check_beats(int g);
    int seen[$];
    int i;
    int j;
    foreach (seen_beat_cycle[k]) if (owned(g, seen_beat_cycle[k])) seen.push_back(k);
    i = 0;
    j = 0;
    while (i < expected_beats[g].size()) begin
      cw_t want;
      int  want_cycle;
      int  k;
      bit  ok;
      want = expected_beats[g][i];
      want_cycle = start_cycle[gate_first[g]+want.beat] + want.delay;
      i++;
      if (want.optional && (j >= seen.size() || seen_beat_cycle[seen[j]] != want_cycle)) begin
        $display("mk_frame_replace_tb: case %s: beat from %0d in the replacing beat not sent",
                 cases[g].name, want.position);
        continue;
      end
      if (j >= seen.size()) begin
        $display("mk_frame_replace_tb: case %s: codeword beat from %0d in cycle %0d missing",
                 cases[g].name, want.position, want_cycle);
        case_errors[g]++;
        continue;
      end
      k = seen[j];
      j++;
      ok = seen_beat_cycle[k] == want_cycle && seen_beat_first[k] == want.first &&
          seen_beat_last[k] == want.last && (want.closing || seen_beat_position[k] == want.position);
      if (want.optional)
        $display(
            "mk_frame_replace_tb: case %s: beat from %0d in the replacing beat sent",
            cases[g].name,
            want.position
        );
      if (!ok) begin
        $display(
            "mk_frame_replace_tb: case %s: codeword beat in cycle %0d first %0b last %0b from %0d, expected cycle %0d first %0b last %0b from %0d",
            cases[g].name, seen_beat_cycle[k], seen_beat_first[k], seen_beat_last[k],
            seen_beat_position[k], want_cycle, want.first, want.last,
            want.closing ? -1 : want.position);
        case_errors[g]++;
      end
    end
    for (; j < seen.size(); j++) begin
      $display("mk_frame_replace_tb: case %s: extra codeword beat in cycle %0d first %0b from %0d",
               cases[g].name, seen_beat_cycle[seen[j]], seen_beat_first[seen[j]],
               seen_beat_position[seen[j]]);
      case_errors[g]++;
    end
  endtask

  initial begin
    int failed;

    // Build the gates and their expected outputs
    build_cases();
    foreach (cases[g]) begin
      match_t taken[$];
      build_gate(g, taken);
      expect_gate(g, taken);
      queue_gate(g);
    end
    $display("mk_frame_replace_tb: %0d cases in %0d beats", cases.size(), beats.size());

    // Release reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Present every beat, a gate's beats on consecutive cycles
    foreach (beats[b]) begin
      foreach (gate_first[g])
      if (gate_first[g] == b) $display("mk_frame_replace_tb: gate %0d, case %s", g, cases[g].name);
      i_valid <= beats[b].valid;
      i_bits  <= beats[b].bits;
      i_y     <= beats[b].y;
      i_x[0]  <= beats[b].x;
      i_mark  <= beats[b].mark;
      i_zrow  <= beats[b].zrow;
      start_cycle.push_back(cycle);
      @(posedge clk);
    end
    i_valid <= 1'b0;
    i_mark  <= '0;
    i_zrow  <= '0;
    repeat (20) @(posedge clk);

    // Check and report each case
    failed = 0;
    foreach (cases[g]) begin
      string starts;
      check_events(g);
      check_beats(g);
      starts = "";
      foreach (takes[g][t]) starts = {starts, $sformatf(" %0d", takes[g][t])};
      $display("mk_frame_replace_tb: case %s: codeword from%s, %0d events, %0d beats, %s",
               cases[g].name, starts, expected_events[g].size(), expected_beats[g].size(),
               case_errors[g] == 0 ? "pass" : $sformatf("FAIL %0d mismatches", case_errors[g]));
      errors += case_errors[g];
      failed += int'(case_errors[g] != 0);
    end
    if (errors != 0)
      $fatal(1, "mk_frame_replace_tb: FAIL %0d cases, %0d mismatches", failed, errors);
    $display("mk_frame_replace_tb: PASS %0d cases", cases.size());
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_frame_replace_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
