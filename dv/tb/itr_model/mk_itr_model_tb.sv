// Timing recovery comparison with the model

module mk_itr_model_tb;
  import mk_pkg::*;
  import mk_itr_pkg::*;

  parameter int READERS = 1;

  localparam int CYCLE_LIMIT = 200000;
  localparam int REPORT_LIMIT = 20;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_data = '0;
  logic [READERS-1:0][LANES-1:0] i_erase = '0;
  mark_t i_mark = '0;
  zrow_t i_zrow = '0;
  logic o_valid;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_data;
  logic [READERS-1:0][LANES-1:0] o_erase;
  mark_t o_mark;
  logic [2:0] o_start_lane;
  logic [2:0] o_stop_lane;

  mk_itr #(
      .READERS(READERS)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data      (i_data),
      .i_erase     (i_erase),
      .i_mark      (i_mark),
      .i_zrow      (i_zrow),
      .o_valid     (o_valid),
      .o_data      (o_data),
      .o_erase     (o_erase),
      .o_mark      (o_mark),
      .o_start_lane(o_start_lane),
      .o_stop_lane (o_stop_lane)
  );

  always #1 i_clk = ~i_clk;

  // One line of the vector file
  typedef struct packed {
    logic rst_n;
    logic start;
    logic stop;
    logic [3:0] set;
    logic [15:0] tag;
    logic [7:0] record;
    logic zrow_valid;
    logic [3:0] zrow_set;
    logic [7:0] zrow_index;
    logic [127:0] zrow_data;
    logic [1:0][63:0] data;
    logic [1:0][7:0] erase;
    logic valid;
    logic [1:0][7:0] data_known;
    logic [1:0][7:0] erase_known;
    logic [1:0][63:0] want_data;
    logic [1:0][7:0] want_erase;
    logic want_start;
    logic want_stop;
    logic [2:0] start_lane;
    logic [2:0] stop_lane;
    logic [3:0] want_set;
    logic [15:0] want_tag;
    logic [7:0] want_record;
  } vector_t;

  vector_t v;
  int cycle;
  int mismatches;
  longint beats;
  longint samples_compared;
  longint erasures_compared;
  int starts;
  int stops;

  task automatic mismatch(input string text);
    mismatches++;
    if (mismatches <= REPORT_LIMIT) $display("mk_itr_model_tb: cycle %0d: %s", cycle, text);
  endtask

  // Read one vector line, skipping comments
  function automatic bit read_vector(input int fd, output vector_t item);
    string line;
    int n;
    logic f_rst_n;
    logic f_start;
    logic f_stop;
    logic [3:0] f_set;
    logic [15:0] f_tag;
    logic [7:0] f_record;
    logic f_zrow_valid;
    logic [3:0] f_zrow_set;
    logic [7:0] f_zrow_index;
    logic [127:0] f_zrow_data;
    logic [63:0] f_data0;
    logic [63:0] f_data1;
    logic [7:0] f_erase0;
    logic [7:0] f_erase1;
    logic f_valid;
    logic [7:0] f_data_known0;
    logic [7:0] f_data_known1;
    logic [7:0] f_erase_known0;
    logic [7:0] f_erase_known1;
    logic [63:0] f_want_data0;
    logic [63:0] f_want_data1;
    logic [7:0] f_want_erase0;
    logic [7:0] f_want_erase1;
    logic f_want_start;
    logic f_want_stop;
    logic [2:0] f_start_lane;
    logic [2:0] f_stop_lane;
    logic [3:0] f_want_set;
    logic [15:0] f_want_tag;
    logic [7:0] f_want_record;
    item = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      n = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f_rst_n,
          f_start,
          f_stop,
          f_set,
          f_tag,
          f_record,
          f_zrow_valid,
          f_zrow_set,
          f_zrow_index,
          f_zrow_data,
          f_data0,
          f_data1,
          f_erase0,
          f_erase1,
          f_valid,
          f_data_known0,
          f_data_known1,
          f_erase_known0,
          f_erase_known1,
          f_want_data0,
          f_want_data1,
          f_want_erase0,
          f_want_erase1,
          f_want_start,
          f_want_stop,
          f_start_lane,
          f_stop_lane,
          f_want_set,
          f_want_tag,
          f_want_record
      );
      if (n != 30) $fatal(1, "mk_itr_model_tb: vector line with %0d fields: %s", n, line);
      item.rst_n = f_rst_n;
      item.start = f_start;
      item.stop = f_stop;
      item.set = f_set;
      item.tag = f_tag;
      item.record = f_record;
      item.zrow_valid = f_zrow_valid;
      item.zrow_set = f_zrow_set;
      item.zrow_index = f_zrow_index;
      item.zrow_data = f_zrow_data;
      item.data[0] = f_data0;
      item.data[1] = f_data1;
      item.erase[0] = f_erase0;
      item.erase[1] = f_erase1;
      item.valid = f_valid;
      item.data_known[0] = f_data_known0;
      item.data_known[1] = f_data_known1;
      item.erase_known[0] = f_erase_known0;
      item.erase_known[1] = f_erase_known1;
      item.want_data[0] = f_want_data0;
      item.want_data[1] = f_want_data1;
      item.want_erase[0] = f_want_erase0;
      item.want_erase[1] = f_want_erase1;
      item.want_start = f_want_start;
      item.want_stop = f_want_stop;
      item.start_lane = f_start_lane;
      item.stop_lane = f_stop_lane;
      item.want_set = f_want_set;
      item.want_tag = f_want_tag;
      item.want_record = f_want_record;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive the inputs of one cycle
  task automatic drive(input vector_t item);
    i_rst_n <= item.rst_n;
    i_mark <= '0;
    i_mark.start <= item.start;
    i_mark.stop <= item.stop;
    i_mark.set <= item.set;
    i_mark.tag <= item.tag;
    i_mark.record <= RECORD_W'(item.record);
    i_zrow.valid <= item.zrow_valid;
    i_zrow.set <= item.zrow_set;
    i_zrow.index <= ZROW_IDX_W'(item.zrow_index);
    i_zrow.data <= item.zrow_data;
    for (int r = 0; r < READERS; r++) begin
      i_data[r]  <= item.data[r];
      i_erase[r] <= item.erase[r];
    end
  endtask

  // Compare the outputs after the clock edge with the model
  task automatic compare(input vector_t item);
    if (o_valid !== item.valid) begin
      mismatch($sformatf("valid %b, model %b", o_valid, item.valid));
      return;
    end
    if (!item.valid) return;
    beats++;
    if ($test$plusargs("dump")) $display("mk_itr_model_tb: cycle %0d beat %h", cycle, o_data);

    // Compare every known baud sample and erasure flag
    for (int r = 0; r < READERS; r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (item.data_known[r][lane]) begin
          logic signed [7:0] want;
          logic signed [7:0] got;
          want = item.want_data[r][8*lane+:8];
          got  = o_data[r][lane];
          samples_compared++;
          if (got !== want)
            mismatch($sformatf("reader %0d lane %0d data %0d, model %0d", r, lane, got, want));
        end
        if (item.erase_known[r][lane]) begin
          erasures_compared++;
          if (o_erase[r][lane] !== item.want_erase[r][lane])
            mismatch($sformatf(
                     "reader %0d lane %0d erase %b, model %b",
                     r,
                     lane,
                     o_erase[r][lane],
                     item.want_erase[r][lane]
                     ));
        end
      end
    end

    // Compare the markers
    if (o_mark.start !== item.want_start)
      mismatch($sformatf("start marker %b, model %b", o_mark.start, item.want_start));
    else if (item.want_start) begin
      starts++;
      if (o_start_lane !== item.start_lane)
        mismatch($sformatf("start lane %0d, model %0d", o_start_lane, item.start_lane));
      if (o_mark.set !== item.want_set || o_mark.tag !== item.want_tag ||
          o_mark.record !== RECORD_W'(item.want_record))
        mismatch($sformatf(
                 "start set %0d tag %h record %0d, model %0d %h %0d",
                 o_mark.set,
                 o_mark.tag,
                 o_mark.record,
                 item.want_set,
                 item.want_tag,
                 item.want_record
                 ));
    end
    if (o_mark.stop !== item.want_stop)
      mismatch($sformatf("stop marker %b, model %b", o_mark.stop, item.want_stop));
    else if (item.want_stop) begin
      stops++;
      if (o_stop_lane !== item.stop_lane)
        mismatch($sformatf("stop lane %0d, model %0d", o_stop_lane, item.stop_lane));
    end
  endtask

  initial begin
    string name;
    int fd;

    if (!$value$plusargs("vectors=%s", name)) $fatal(1, "mk_itr_model_tb: no +vectors=<file>");
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "mk_itr_model_tb: cannot open %s", name);
    $display("mk_itr_model_tb: %0d reader(s), vectors %s", READERS, name);
    mismatches = 0;
    beats = 0;
    samples_compared = 0;
    erasures_compared = 0;
    starts = 0;
    stops = 0;

    // Run every cycle of the file
    cycle = 0;
    @(negedge i_clk);
    while (read_vector(
        fd, v
    )) begin
      drive(v);
      @(posedge i_clk);
      @(negedge i_clk);
      compare(v);
      cycle++;
      if (cycle % 2000 == 0)
        $display(
            "mk_itr_model_tb: cycle %0d, %0d beats, %0d samples compared, %0d mismatches",
            cycle,
            beats,
            samples_compared,
            mismatches
        );
    end
    $fclose(fd);

    // Judge the run
    $display(
        "mk_itr_model_tb: %0d cycles, %0d beats, %0d samples and %0d erasures compared, %0d start and %0d stop markers",
        cycle, beats, samples_compared, erasures_compared, starts, stops);
    if (cycle == 0 || samples_compared == 0 || starts == 0 || stops == 0)
      $fatal(1, "mk_itr_model_tb: nothing compared");
    if (mismatches != 0) $fatal(1, "mk_itr_model_tb: FAIL, %0d mismatches", mismatches);
    $display("mk_itr_model_tb: PASS");
    $finish;
  end

  // Fail a hung run
  initial begin
    #(2 * CYCLE_LIMIT);
    $fatal(1, "mk_itr_model_tb: watchdog expired after %0d cycles", CYCLE_LIMIT);
  end

endmodule
