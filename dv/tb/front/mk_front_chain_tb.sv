// Equalizer and framing chain testbench

// This bench stands in for the top-level front-end tests until the read path runs at the top
// level. It drives mk_eq with the beats of front_vectors and compares every beat and event of
// mk_eq and mk_frame with the model.
module mk_front_chain_tb
  import mk_pkg::*;
#(
    parameter int READERS = 1
);

  localparam int X_W = READERS * LANES * SAMPLE_W;
  localparam int DRAIN = 64;
  localparam int REPORT_LIMIT = 20;

  typedef struct {
    logic               reset;
    logic               row_valid;
    logic [SET_W-1:0]   row_set;
    int                 row_index;
    logic [ZROW_W-1:0]  row_data;
    logic               valid;
    logic [127:0]       x;
    logic [LANES-1:0]   erase;
    mark_t              mark;
    logic [LAYER_W-1:0] mb;
  } stim_t;

  typedef struct {
    int               cycle;
    logic             check;
    logic [63:0]      y;
    logic [LANES-1:0] bits;
    logic [LANES-1:0] known;
    logic [LANES-1:0] erase;
    logic [127:0]     x;
    mark_t            mark;
  } eq_expect_t;

  typedef struct {
    logic                known;
    int                  value;
    logic [TAG_W-1:0]    tag;
    logic [RECORD_W-1:0] record;
  } energy_expect_t;

  typedef struct {
    int               cycle;
    logic             first;
    logic             last;
    logic             check;
    logic [63:0]      y;
    logic [LANES-1:0] erase;
    logic [127:0]     x;
  } frame_expect_t;

  typedef struct {
    int                  cycle;
    int                  kind;
    logic [TAG_W-1:0]    tag;
    logic [RECORD_W-1:0] record;
  } event_expect_t;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;

  // Equalizer inputs and outputs
  logic                                          in_valid;
  logic  [ READERS-1:0][LANES-1:0][SAMPLE_W-1:0] in_x;
  logic  [   LANES-1:0]                          in_erase;
  mark_t                                         in_mark;
  zrow_t                                         zrow;
  logic  [ LAYER_W-1:0]                          code_mb;

  logic                                          eq_valid;
  logic  [   LANES-1:0][ EQ_W-1:0]               eq_y;
  logic  [   LANES-1:0]                          eq_bits;
  logic  [   LANES-1:0]                          eq_erase;
  logic  [ READERS-1:0][LANES-1:0][SAMPLE_W-1:0] eq_x;
  mark_t                                         eq_mark;
  logic                                          energy_valid;
  logic  [        15:0]                          energy;
  logic  [   TAG_W-1:0]                          energy_tag;
  logic  [RECORD_W-1:0]                          energy_record;

  // Framing outputs
  logic                                          cw_valid;
  logic                                          cw_first;
  logic                                          cw_last;
  logic  [   LANES-1:0][ EQ_W-1:0]               cw_y;
  logic  [   LANES-1:0]                          cw_erase;
  logic  [ READERS-1:0][LANES-1:0][SAMPLE_W-1:0] cw_x;
  logic                                          ev_sync;
  logic                                          ev_nosync;
  logic                                          ev_trunc;
  logic                                          ev_done;
  logic  [   TAG_W-1:0]                          ev_tag;
  logic  [RECORD_W-1:0]                          ev_record;

  mk_eq #(
      .READERS(READERS)
  ) u_eq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (in_valid),
      .i_x            (in_x),
      .i_erase        (in_erase),
      .i_mark         (in_mark),
      .i_zrow         (zrow),
      .i_zrow_work    (1'b0),
      .i_adapt        (1'b0),
      .i_wb_ready     (1'b1),
      .i_cap_req       (1'b0),
      .i_cap_req_record('0),
      .o_valid        (eq_valid),
      .o_y            (eq_y),
      .o_bits         (eq_bits),
      .o_erase        (eq_erase),
      .o_x            (eq_x),
      .o_mark         (eq_mark),
      .o_energy_valid (energy_valid),
      .o_energy       (energy),
      .o_energy_tag   (energy_tag),
      .o_energy_record(energy_record)
  );

  mk_frame #(
      .READERS(READERS)
  ) u_frame (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (eq_valid),
      .i_y      (eq_y),
      .i_bits   (eq_bits),
      .i_erase  (eq_erase),
      .i_x      (eq_x),
      .i_mark   (eq_mark),
      .i_zrow   (zrow),
      .i_code_mb(code_mb),
      .o_valid  (cw_valid),
      .o_first  (cw_first),
      .o_last   (cw_last),
      .o_y      (cw_y),
      .o_erase  (cw_erase),
      .o_x      (cw_x),
      .o_sync   (ev_sync),
      .o_nosync (ev_nosync),
      .o_trunc  (ev_trunc),
      .o_done   (ev_done),
      .o_tag    (ev_tag),
      .o_record (ev_record)
  );

  always #1 clk = ~clk;

  stim_t stim[$];
  eq_expect_t eq_expected[$];
  energy_expect_t energy_expected[$];
  frame_expect_t frame_expected[$];
  event_expect_t event_expected[$];
  string vectors = ".";

  // Failure counts by kind
  int eq_data_errors = 0;
  int eq_time_errors = 0;
  int energy_errors = 0;
  int frame_data_errors = 0;
  int frame_time_errors = 0;
  int event_errors = 0;
  int eq_checked = 0;
  int frame_checked = 0;
  int closing_checked = 0;
  int events_checked = 0;
  int energy_checked = 0;
  int energy_unknown = 0;
  int cycle = 0;

  // Latency offsets for diagnosis only; the registered test runs with none
  int eq_skew = 0;
  int frame_skew = 0;

  // Cycle watchdog
  longint unsigned edges = 0;
  longint unsigned watchdog = 0;
  always @(posedge clk) begin
    edges <= edges + 1;
    if (watchdog != 0 && edges > watchdog) begin
      $fatal(1, "front_chain: watchdog, no end after %0d cycles", watchdog);
    end
  end

  function automatic int open_vectors(string name);
    int fd;
    string header;
    fd = $fopen({vectors, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "front_chain: cannot open %s/%s", vectors, name);
    end
    void'($fgets(header, fd));
    return fd;
  endfunction

  // Read the stimulus and every expected result
  task automatic load_vectors();
    int fd;
    int read;
    stim_t s;
    eq_expect_t e;
    energy_expect_t n;
    frame_expect_t f;
    event_expect_t v;
    int start, stop, set, tag, record, mb, check, first, last, known, kind, row_valid, valid, reset;

    fd = open_vectors("chain_stim.txt");
    forever begin
      read = $fscanf(
          fd,
          "%d %h %d %h %d %h %h %d %d %h %h %d %d %d\n",
          row_valid,
          s.row_set,
          s.row_index,
          s.row_data,
          valid,
          s.x,
          s.erase,
          start,
          stop,
          set,
          tag,
          record,
          mb,
          reset
      );
      if (read != 14) break;
      s.reset = reset[0];
      s.row_valid = row_valid[0];
      s.valid = valid[0];
      s.mark = '{
          start: start[0],
          stop: stop[0],
          prior_stop: 1'b0,
          set: set[SET_W-1:0],
          tag: tag[TAG_W-1:0],
          record: record[RECORD_W-1:0]
      };
      s.mb = mb[LAYER_W-1:0];
      stim.push_back(s);
    end
    $fclose(fd);

    fd = open_vectors("chain_eq.txt");
    forever begin
      read = $fscanf(
          fd,
          "%d %d %h %h %h %h %h %d %d %h %h %d\n",
          e.cycle,
          check,
          e.y,
          e.bits,
          e.known,
          e.erase,
          e.x,
          start,
          stop,
          set,
          tag,
          record
      );
      if (read != 12) break;
      e.check = check[0];
      e.mark = '{
          start: start[0],
          stop: stop[0],
          prior_stop: 1'b0,
          set: set[SET_W-1:0],
          tag: tag[TAG_W-1:0],
          record: record[RECORD_W-1:0]
      };
      eq_expected.push_back(e);
    end
    $fclose(fd);

    fd = open_vectors("chain_energy.txt");
    forever begin
      read = $fscanf(fd, "%d %d %h %d\n", known, n.value, n.tag, record);
      if (read != 4) break;
      n.record = record[RECORD_W-1:0];
      n.known  = known[0];
      energy_expected.push_back(n);
    end
    $fclose(fd);

    fd = open_vectors("chain_frame.txt");
    forever begin
      read = $fscanf(fd, "%d %d %d %d %h %h %h\n", f.cycle, first, last, check, f.y, f.erase, f.x);
      if (read != 7) break;
      f.first = first[0];
      f.last  = last[0];
      f.check = check[0];
      frame_expected.push_back(f);
    end
    $fclose(fd);

    fd = open_vectors("chain_events.txt");
    forever begin
      read = $fscanf(fd, "%d %d %h %d\n", v.cycle, v.kind, v.tag, record);
      if (read != 4) break;
      v.record = record[RECORD_W-1:0];
      event_expected.push_back(v);
    end
    $fclose(fd);

    $display("front_chain: %0d readers", READERS);
    $display(
        "front_chain: %0d cycles of stimulus, %0d equalizer beats, %0d codeword beats, %0d events, %0d energy reports",
        stim.size(), eq_expected.size(), frame_expected.size(), event_expected.size(),
        energy_expected.size());
    if (stim.size() == 0 || eq_expected.size() == 0 || frame_expected.size() == 0 ||
        event_expected.size() == 0 || energy_expected.size() == 0) begin
      $fatal(1, "front_chain: empty vector file");
    end
  endtask

  // Drive the inputs of one cycle, idle past the end of the stimulus
  task automatic drive(int index);
    stim_t s;
    if (index < stim.size()) begin
      s = stim[index];
    end else begin
      s = '{default: '0};
      s.mb = stim[stim.size()-1].mb;
    end
    zrow <= '{
        valid: s.row_valid,
        set: s.row_set,
        index: s.row_index[ZROW_IDX_W-1:0],
        data: s.row_data
    };
    rst_n <= !s.reset;
    in_valid <= s.valid;
    in_x <= s.x[X_W-1:0];
    in_erase <= s.erase;
    in_mark <= s.mark;
    code_mb <= s.mb;
  endtask

  function automatic bit mark_equal(mark_t seen, mark_t expected);
    if (seen.start != expected.start || seen.stop != expected.stop) return 1'b0;
    if (!(expected.start || expected.stop)) return 1'b1;
    return seen.set == expected.set && seen.tag == expected.tag && seen.record == expected.record;
  endfunction

  // Compare one equalizer beat with the beat expected in this cycle
  task automatic check_eq();
    eq_expect_t e;
    logic [LANES-1:0] bit_errors;
    if (eq_expected.size() == 0 || eq_expected[0].cycle + eq_skew != cycle) begin
      eq_time_errors++;
      if (eq_time_errors <= REPORT_LIMIT)
        $display(
            "front_chain: cycle %0d: equalizer beat y %h x %h mark %p where the model has none",
            cycle,
            eq_y,
            eq_x,
            eq_mark
        );
      return;
    end
    e = eq_expected.pop_front();
    eq_checked++;
    bit_errors = (eq_bits ^ e.bits) & e.known;
    if (eq_x != e.x[X_W-1:0] || eq_erase != e.erase || !mark_equal(
            eq_mark, e.mark
        ) || (e.check && (eq_y != e.y || bit_errors != '0))) begin
      eq_data_errors++;
      if (eq_data_errors <= REPORT_LIMIT)
        $display(
            "front_chain: cycle %0d: equalizer beat y %h bits %h x %h erase %h mark %p, expected y %h bits %h (known %h) x %h erase %h mark %p",
            cycle,
            eq_y,
            eq_bits,
            eq_x,
            eq_erase,
            eq_mark,
            e.y,
            e.bits,
            e.known,
            e.x,
            e.erase,
            e.mark
        );
    end
    if (eq_mark.start) begin
      $display("front_chain: cycle %0d: equalizer starts tag %h", cycle, eq_mark.tag);
    end
  endtask

  // Compare one energy report
  task automatic check_energy();
    energy_expect_t n;
    if (energy_expected.size() == 0) begin
      energy_errors++;
      $display("front_chain: cycle %0d: energy report beyond the model", cycle);
      return;
    end
    n = energy_expected.pop_front();
    energy_checked++;
    if (n.known) begin
      $display("front_chain: cycle %0d: energy %0d tag %h record %0d, model %0d", cycle, energy,
               energy_tag, energy_record, n.value);
    end else begin
      $display(
          "front_chain: cycle %0d: energy %0d tag %h, not compared because it depends on state before the first gate",
          cycle, energy, energy_tag);
    end
    if (energy_tag != n.tag || energy_record != n.record || (n.known && energy != 16'(n.value)))
    begin
      energy_errors++;
      $display("front_chain: cycle %0d: energy mismatch, expected tag %h record %0d", cycle, n.tag,
               n.record);
    end
    if (!n.known) energy_unknown++;
  endtask

  // Compare one codeword beat with the beat expected in this cycle
  task automatic check_frame();
    frame_expect_t f;
    if (frame_expected.size() == 0 || frame_expected[0].cycle + frame_skew != cycle) begin
      frame_time_errors++;
      if (frame_time_errors <= REPORT_LIMIT)
        $display(
            "front_chain: cycle %0d: codeword beat first %b last %b where the model has none",
            cycle,
            cw_first,
            cw_last
        );
      return;
    end
    f = frame_expected.pop_front();
    frame_checked++;

    // Report a closing beat, whose lanes carry no meaning and are not compared
    if (!f.check) begin
      closing_checked++;
      $display("front_chain: cycle %0d: closing beat first %b last %b, expected first %b last %b",
               cycle, cw_first, cw_last, f.first, f.last);
    end
    if (cw_first != f.first || cw_last != f.last ||
        (f.check && (cw_y != f.y || cw_erase != f.erase || cw_x != f.x[X_W-1:0]))) begin
      frame_data_errors++;
      if (frame_data_errors <= REPORT_LIMIT)
        $display(
            "front_chain: cycle %0d: codeword beat first %b last %b y %h erase %h x %h, expected first %b last %b y %h erase %h x %h",
            cycle,
            cw_first,
            cw_last,
            cw_y,
            cw_erase,
            cw_x,
            f.first,
            f.last,
            f.y,
            f.erase,
            f.x
        );
    end
  endtask

  // Compare one event with the event expected in this cycle
  task automatic check_event(int kind, string name);
    event_expect_t v;
    $display("front_chain: cycle %0d: %s tag %h record %0d", cycle, name, ev_tag, ev_record);
    if (event_expected.size() == 0 || event_expected[0].cycle + frame_skew != cycle) begin
      event_errors++;
      $display("front_chain: cycle %0d: the model has no event in this cycle", cycle);
      return;
    end
    v = event_expected.pop_front();
    events_checked++;
    if (v.kind != kind || v.tag != ev_tag || v.record != ev_record) begin
      event_errors++;
      $display("front_chain: cycle %0d: expected event %0d tag %h record %0d", cycle, v.kind,
               v.tag, v.record);
    end
  endtask

  // Check every output of the cycle that just ended
  task automatic check_cycle();
    if (eq_valid) check_eq();
    if (energy_valid) check_energy();
    if (cw_valid) check_frame();
    if (ev_sync) check_event(1, "sync");
    if (ev_nosync) check_event(2, "nosync");
    if (ev_trunc) check_event(3, "trunc");
    if (ev_done) check_event(4, "done");

    // Count what the model expected in this cycle and did not see
    while (eq_expected.size() != 0 && eq_expected[0].cycle + eq_skew <= cycle) begin
      eq_time_errors++;
      if (eq_time_errors <= REPORT_LIMIT)
        $display("front_chain: cycle %0d: equalizer beat missing", eq_expected[0].cycle);
      void'(eq_expected.pop_front());
    end
    while (frame_expected.size() != 0 && frame_expected[0].cycle + frame_skew <= cycle) begin
      frame_time_errors++;
      if (frame_time_errors <= REPORT_LIMIT)
        $display("front_chain: cycle %0d: codeword beat missing", frame_expected[0].cycle);
      void'(frame_expected.pop_front());
    end
    while (event_expected.size() != 0 && event_expected[0].cycle + frame_skew <= cycle) begin
      event_errors++;
      $display("front_chain: cycle %0d: event %0d tag %h missing", event_expected[0].cycle,
               event_expected[0].kind, event_expected[0].tag);
      void'(event_expected.pop_front());
    end
  endtask

  initial begin
    int total;
    void'($value$plusargs("vectors=%s", vectors));
    void'($value$plusargs("eq_skew=%d", eq_skew));
    void'($value$plusargs("frame_skew=%d", frame_skew));
    if (eq_skew != 0 || frame_skew != 0) begin
      $display("front_chain: diagnosis run with latency offsets %0d and %0d, not a pass", eq_skew,
               frame_skew);
    end
    load_vectors();
    total = stim.size() + DRAIN;
    watchdog = longint'(total) + 100;

    // Hold reset with idle inputs
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_x = '0;
    in_erase = '0;
    in_mark = '0;
    zrow = '0;
    code_mb = stim[0].mb;
    repeat (8) @(posedge clk);

    // Run the stimulus, checking the outputs of each cycle at its closing edge
    drive(0);
    for (cycle = 0; cycle < total; cycle++) begin
      @(posedge clk);

      // Check nothing while reset is low, because the model has no outputs there
      if (cycle >= stim.size() || !stim[cycle].reset) begin
        check_cycle();
      end else if (cycle == 0 || !stim[cycle-1].reset) begin
        $display("front_chain: cycle %0d: reset in mid-traffic", cycle);
      end
      drive(cycle + 1);
      if (cycle % 5000 == 0) begin
        $display("front_chain: cycle %0d: %0d equalizer beats and %0d codeword beats compared",
                 cycle, eq_checked, frame_checked);
      end
    end

    // Report
    $display(
        "front_chain: %0d equalizer beats, %0d codeword beats (%0d closing beats by flags only), %0d events, %0d energy reports compared (%0d energy values not comparable)",
        eq_checked, frame_checked, closing_checked, events_checked, energy_checked, energy_unknown);
    $display(
        "front_chain: errors: equalizer data %0d extra or missing %0d, energy %0d, codeword data %0d extra or missing %0d, events %0d",
        eq_data_errors, eq_time_errors, energy_errors, frame_data_errors, frame_time_errors,
        event_errors);
    $display(
        "front_chain: left over: %0d equalizer beats, %0d codeword beats, %0d events, %0d energy reports",
        eq_expected.size(), frame_expected.size(), event_expected.size(), energy_expected.size());
    if (eq_data_errors + eq_time_errors + energy_errors + frame_data_errors + frame_time_errors +
        event_errors != 0 || eq_expected.size() + frame_expected.size() + event_expected.size() +
        energy_expected.size() != 0) begin
      $fatal(1, "front_chain: FAIL");
    end
    if (eq_skew != 0 || frame_skew != 0) begin
      $fatal(1, "front_chain: no errors with latency offsets, which is not a pass");
    end
    $display("front_chain: PASS");
    $finish;
  end

endmodule
