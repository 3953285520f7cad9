// Equalizer energy window testbench

module mk_eq_energy_tb;
  import mk_pkg::*;
  import mk_eq_pkg::*;

  localparam int LEAD_BEATS = 10;
  localparam int GAP_BEATS = 20;
  localparam int ROWS_FIRST = ZROW_FIR;
  localparam int ROWS_LAST = ZROW_EQ_CTRL;
  localparam int WATCHDOG = 20000;

  // How a gate's energy window closes
  typedef enum int {
    END_STOP,
    END_NEXT_START,
    END_START_BEAT
  } close_e;

  typedef struct {
    int beats;
    close_e close;
    int g1;
  } gate_t;

  typedef struct {
    logic [15:0] energy;
    logic [TAG_W-1:0] tag;
    logic [RECORD_W-1:0] record;
  } report_t;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          i_valid = 1'b0;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] i_x = '0;
  logic  [   LANES-1:0]                          i_erase = '0;
  mark_t                                         i_mark = '0;
  zrow_t                                         i_zrow = '0;
  logic                                          o_valid;
  logic  [   LANES-1:0][ EQ_W-1:0]               o_y;
  logic  [   LANES-1:0]                          o_bits;
  logic  [   LANES-1:0]                          o_erase;
  logic  [         0:0][LANES-1:0][SAMPLE_W-1:0] o_x;
  mark_t                                         o_mark;
  logic                                          o_energy_valid;
  logic  [        15:0]                          o_energy;
  logic  [   TAG_W-1:0]                          o_energy_tag;
  logic  [RECORD_W-1:0]                          o_energy_record;

  mk_eq #(
      .READERS(1)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (i_valid),
      .i_x             (i_x),
      .i_erase         (i_erase),
      .i_mark          (i_mark),
      .i_zrow          (i_zrow),
      .i_zrow_work     (1'b0),
      .i_adapt         (1'b0),
      .i_wb_ready      (1'b1),
      .i_cap_req       (1'b0),
      .i_cap_req_record('0),
      .o_valid         (o_valid),
      .o_y             (o_y),
      .o_bits          (o_bits),
      .o_erase         (o_erase),
      .o_x             (o_x),
      .o_mark          (o_mark),
      .o_energy_valid  (o_energy_valid),
      .o_energy        (o_energy),
      .o_energy_tag    (o_energy_tag),
      .o_energy_record (o_energy_record)
  );

  always #1 clk = ~clk;

  // Gates in order, with the FIR taps all zero so every equalized sample is 0. A target of
  // [1, g1, 0] with g1 >= 0 then makes each decision the opposite of the one before, so every
  // slicer error is exactly 64 - g1 in magnitude and a beat adds 8 (64 - g1)^2.
  gate_t gates[] = '{
      '{beats: 100, close: END_STOP, g1: 0},
      '{beats: 37, close: END_NEXT_START, g1: 16},
      '{beats: 64, close: END_NEXT_START, g1: 32},
      '{beats: 1, close: END_START_BEAT, g1: 0},
      '{beats: 1, close: END_STOP, g1: 0},
      '{beats: 4200, close: END_STOP, g1: 0},
      '{beats: 300, close: END_STOP, g1: 48},
      '{beats: 50, close: END_STOP, g1: 0},
      '{beats: 1, close: END_START_BEAT, g1: 8},
      '{beats: 20, close: END_STOP, g1: 0}
  };

  report_t expected[$];
  int reports = 0;
  int errors = 0;
  int cycle = 0;
  int unsigned seed = 32'd4096;

  function automatic int unsigned next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed >> 8;
  endfunction

  // Expected report of one gate
  function automatic report_t expect_gate(int g);
    longint  counted;
    longint  sum;
    report_t r;
    counted = (gates[g].beats > ENERGY_BEATS) ? ENERGY_BEATS : gates[g].beats;
    sum = counted * LANES * (64 - gates[g].g1) * (64 - gates[g].g1);
    r.energy = ((sum >> ENERGY_SHIFT) > 65535) ? 16'hffff : 16'(sum >> ENERGY_SHIFT);
    r.tag = TAG_W'(16'h4e00 + g);
    r.record = RECORD_W'(3 * g + 1);
    return r;
  endfunction

  function automatic mark_t gate_mark(int g, bit start, bit stop);
    mark_t m;
    m.start = start;
    m.stop = stop;
    m.set = SET_W'(g % 16);
    m.tag = TAG_W'(16'h4e00 + g);
    m.record = RECORD_W'(3 * g + 1);
    return m;
  endfunction

  // Send one beat of random samples, with idle cycles now and then
  task automatic beat(mark_t mark);
    while (next_random() % 8 == 0) idle();
    i_valid <= 1'b1;
    i_mark  <= mark;
    for (int l = 0; l < LANES; l++) i_x[0][l] <= SAMPLE_W'(next_random());
    i_erase <= LANES'(next_random());
    @(posedge clk);
    cycle++;
  endtask

  // Drive an idle cycle. Write each input once per cycle, because under Verilator 5.052 a
  // second nonblocking write after the task resumed from the clock was seen to lose.
  task automatic idle();
    i_valid <= 1'b0;
    i_mark  <= '0;
    @(posedge clk);
    cycle++;
  endtask

  // Broadcast the equalizer rows of the next gate: zero taps and target g1
  task automatic send_rows(int g);
    for (int row = ROWS_FIRST; row <= ROWS_LAST; row++) begin
      i_valid <= 1'b0;
      i_mark <= '0;
      i_zrow.valid <= 1'b1;
      i_zrow.set <= SET_W'(g % 16);
      i_zrow.index <= ZROW_IDX_W'(row);
      i_zrow.data <= (row == ZROW_TARGET) ? ZROW_W'(gates[g].g1) : '0;
      @(posedge clk);
      cycle++;
    end
    i_zrow <= '0;
    @(posedge clk);
    cycle++;
  endtask

  // Collect the reports
  always @(posedge clk) begin
    if (rst_n && o_energy_valid) begin
      report_t want;
      reports++;
      if (expected.size() == 0) begin
        errors++;
        $display("mk_eq_energy_tb: unexpected report %0d, tag %h, energy %0d", reports,
                 o_energy_tag, o_energy);
      end else begin
        want = expected.pop_front();
        if (o_energy !== want.energy || o_energy_tag !== want.tag
            || o_energy_record !== want.record) begin
          errors++;
          $display("mk_eq_energy_tb: report %0d tag %h record %0d energy %0d, expected %h %0d %0d",
                   reports, o_energy_tag, o_energy_record, o_energy, want.tag, want.record,
                   want.energy);
        end else begin
          $display("mk_eq_energy_tb: report %0d tag %h energy %0d", reports, o_energy_tag,
                   o_energy);
        end
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("mk_eq_energy_tb: %0d gates", gates.size());
    for (int b = 0; b < LEAD_BEATS; b++) beat('0);

    for (int g = 0; g < gates.size(); g++) begin
      bit open;
      open = (g > 0) && gates[g-1].close == END_NEXT_START;

      // Rows of a gate that follows an open one are sent while that one still runs
      if (!open) send_rows(g);
      expected.push_back(expect_gate(g));
      beat(gate_mark(g, 1'b1, gates[g].close == END_START_BEAT));
      for (int b = 1; b < gates[g].beats; b++) begin
        if (b == gates[g].beats / 2 && g + 1 < gates.size() && gates[g].close != END_STOP)
          send_rows(g + 1);
        beat('0);
      end

      // Close the window
      if (gates[g].close == END_STOP) beat(gate_mark(g, 1'b0, 1'b1));
      if (gates[g].close != END_NEXT_START) begin
        for (int b = 0; b < GAP_BEATS; b++) beat('0);
      end
      $display("mk_eq_energy_tb: gate %0d sent, %0d beats, cycle %0d", g, gates[g].beats, cycle);
    end
    for (int b = 0; b < GAP_BEATS; b++) beat('0);
    repeat (40) idle();

    $display("mk_eq_energy_tb: %0d reports for %0d gates, %0d wrong, %0d missing", reports,
             gates.size(), errors, expected.size());
    if (errors != 0 || expected.size() != 0 || reports != gates.size())
      $fatal(1, "mk_eq_energy_tb: FAIL energy reports differ from the gate windows");
    $display("mk_eq_energy_tb: PASS");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "mk_eq_energy_tb: FAIL watchdog after %0d cycles", WATCHDOG);
  end

endmodule
