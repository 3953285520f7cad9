// Equalizer adaptation against the reference model

module mk_eq_model_tb;
  import mk_pkg::*;
  import mk_eq_pkg::*;

  parameter int READERS = 1;

  localparam int MAX_CYCLES = 120000;
  localparam int MAX_CAPS = 64;
  localparam int MAX_WB = 256;
  localparam int MAX_ENERGY = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] x;
  mark_t mark;
  zrow_t zrow;
  logic zrow_work;
  logic adapt;
  logic o_valid;
  logic [LANES-1:0][EQ_W-1:0] o_y;
  logic [LANES-1:0] o_bits;
  logic [LANES-1:0] o_erase;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_x;
  mark_t o_mark;
  logic energy_valid;
  logic [15:0] energy;
  logic [TAG_W-1:0] energy_tag;
  logic [RECORD_W-1:0] energy_record;
  logic wb_valid;
  logic [SET_W-1:0] wb_set;
  logic [ZROW_IDX_W-1:0] wb_row;
  logic [ZROW_W-1:0] wb_data;
  logic cap_req;
  logic [RECORD_W-1:0] cap_req_record;
  logic cap_valid;
  logic [RECORD_W-1:0] cap_record;
  logic [SET_W-1:0] cap_set;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] cap_taps;
  logic [TARGET_W-1:0] cap_g1;
  logic [TARGET_W-1:0] cap_g2;

  mk_eq #(
      .READERS(READERS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (valid),
      .i_x            (x),
      .i_erase        ('0),
      .i_mark         (mark),
      .i_zrow         (zrow),
      .i_zrow_work    (zrow_work),
      .i_adapt        (adapt),
      .o_valid        (o_valid),
      .o_y            (o_y),
      .o_bits         (o_bits),
      .o_erase        (o_erase),
      .o_x            (o_x),
      .o_mark         (o_mark),
      .o_energy_valid (energy_valid),
      .o_energy       (energy),
      .o_energy_tag   (energy_tag),
      .o_energy_record(energy_record),
      .o_wb_valid     (wb_valid),
      .i_wb_ready     (1'b1),
      .o_wb_set       (wb_set),
      .o_wb_row       (wb_row),
      .o_wb_data      (wb_data),
      .i_cap_req       (cap_req),
      .i_cap_req_record(cap_req_record),
      .o_cap_valid    (cap_valid),
      .o_cap_record   (cap_record),
      .o_cap_set      (cap_set),
      .o_cap_taps     (cap_taps),
      .o_cap_g1       (cap_g1),
      .o_cap_g2       (cap_g2)
  );

  always #1 clk = ~clk;

  // Stimulus per cycle
  typedef struct {
    logic valid;
    logic [2*LANES*SAMPLE_W-1:0] x;
    mark_t mark;
    zrow_t zrow;
    logic work;
    logic adapt;
  } stim_t;
  stim_t stim[MAX_CYCLES];
  int cycles;

  // Model outputs
  typedef struct {
    int cycle;
    int known;
    logic [7:0] bits;
    logic [7:0] bits_known;
    int y[LANES];
  } beat_t;
  beat_t beats[$];
  typedef struct {
    int cycle;
    int record;
    int set;
    int g1;
    int g2;
    int taps[2][TAPS];
  } cap_t;
  cap_t caps[$];
  typedef struct {
    int set;
    int row;
    logic [ZROW_W-1:0] data;
  } wb_t;
  wb_t wbs[$];
  typedef struct {
    int value;
    int tag;
    int record;
    int known;
  } energy_t;
  energy_t energies[$];

  // Capture requests by cycle, when the case has them
  bit requests_on;
  int request_record[int];

  int cycle = -8;
  int show_limit = 20;
  int errors;
  int checks;
  int beat_index;
  int cap_index;
  int wb_index;
  int energy_index;

  // Sign-extend a field of a packed array
  function automatic int sext(input logic [31:0] value, input int width);
    return value[width-1] ? int'(value) - (1 << width) : int'(value);
  endfunction

  task automatic check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= show_limit) $display("mk_eq_model_tb: FAIL %s", text);
    end
  endtask

  // Read a capture line: cycle, record, set, g1, g2, known, then the taps
  function automatic cap_t parse_cap(input string line);
    cap_t c;
    int known;
    string rest;
    int offset;
    int n;
    n = $sscanf(line, "cap %d %d %d %d %d %d", c.cycle, c.record, c.set, c.g1, c.g2, known);
    if (n != 6 || known != 1) $fatal(1, "mk_eq_model_tb: bad cap line: %s", line);

    // Skip the six leading numbers, then read the taps
    offset = 0;
    for (int field = 0; field < 7; field++) begin
      while (offset < line.len() && line[offset] == " ") offset++;
      while (offset < line.len() && line[offset] != " ") offset++;
    end
    rest = line.substr(offset, line.len() - 1);
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        if ($sscanf(rest, "%d", c.taps[r][j]) != 1) $fatal(1, "mk_eq_model_tb: short cap line");
        while (rest.len() > 0 && rest[0] == " ") rest = rest.substr(1, rest.len() - 1);
        while (rest.len() > 0 && rest[0] != " ") rest = rest.substr(1, rest.len() - 1);
      end
    end
    return c;
  endfunction

  // Read the requests and the captures they leave, in place of the close captures
  task automatic load_requests(input string dir);
    int fd;
    string line;
    string key;
    fd = $fopen({dir, "/eq_request.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_eq_model_tb: cannot open %s/eq_request.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "req") begin
        int at;
        int record;
        if ($sscanf(line, "req %d %d", at, record) != 2) $fatal(1, "mk_eq_model_tb: bad req line: %s", line);
        if (request_record.exists(at)) $fatal(1, "mk_eq_model_tb: two requests in cycle %0d", at);
        request_record[at] = record;
      end else if (key == "cap") begin
        caps.push_back(parse_cap(line));
      end else if (key != "end") begin
        $fatal(1, "mk_eq_model_tb: unknown line: %s", line);
      end
    end
    $fclose(fd);
    if (request_record.num() == 0) $fatal(1, "mk_eq_model_tb: no requests in %s", dir);
    $display("mk_eq_model_tb: %0d capture requests", request_record.num());
  endtask

  // Read the stimulus and the model's expected outputs
  task automatic load_case(input string dir);
    int fd;
    string line;
    string key;
    int n;
    fd = $fopen({dir, "/eq_adapt_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_eq_model_tb: cannot open %s/eq_adapt_stim.txt", dir);
    cycles = 0;
    while ($fgets(
        line, fd
    )) begin
      int v, start, stop, set, tag, record, row_valid, row_set, row_index, work, adapt_bit;
      logic [2*LANES*SAMPLE_W-1:0] samples;
      logic [ZROW_W-1:0] row;
      if (line.substr(0, 0) == "#") continue;
      if (cycles >= MAX_CYCLES) $fatal(1, "mk_eq_model_tb: stimulus too long");
      n = $sscanf(
          line,
          "%d %h %d %d %d %h %d %d %d %d %d %h %d",
          v,
          samples,
          start,
          stop,
          set,
          tag,
          record,
          row_valid,
          row_set,
          row_index,
          work,
          row,
          adapt_bit
      );
      if (n != 13) $fatal(1, "mk_eq_model_tb: bad stimulus line %0d", cycles);
      stim[cycles].valid = 1'(v);
      stim[cycles].x = samples;
      stim[cycles].mark = '{
          start: 1'(start),
          stop: 1'(stop),
          prior_stop: 1'b0,
          set: SET_W'(set),
          tag: TAG_W'(tag),
          record: RECORD_W'(record)
      };
      stim[cycles].zrow = '{
          valid: 1'(row_valid),
          set: SET_W'(row_set),
          index: ZROW_IDX_W'(row_index),
          data: row
      };
      stim[cycles].work = 1'(work);
      stim[cycles].adapt = 1'(adapt_bit);
      cycles++;
    end
    $fclose(fd);

    fd = $fopen({dir, "/eq_adapt_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "mk_eq_model_tb: cannot open %s/eq_adapt_expect.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "y") begin
        beat_t b;
        n = $sscanf(
            line,
            "y %d %d %h %h %d %d %d %d %d %d %d %d",
            b.cycle,
            b.known,
            b.bits,
            b.bits_known,
            b.y[0],
            b.y[1],
            b.y[2],
            b.y[3],
            b.y[4],
            b.y[5],
            b.y[6],
            b.y[7]
        );
        if (n != 12) $fatal(1, "mk_eq_model_tb: bad y line: %s", line);
        beats.push_back(b);
      end else if (key == "cap") begin
        if (!requests_on) caps.push_back(parse_cap(line));
      end else if (key == "wb") begin
        wb_t w;
        n = $sscanf(line, "wb %d %d %h", w.set, w.row, w.data);
        if (n != 3) $fatal(1, "mk_eq_model_tb: bad wb line: %s", line);
        wbs.push_back(w);
      end else if (key == "energy") begin
        energy_t e;
        n = $sscanf(line, "energy %d %d %d %d", e.value, e.tag, e.record, e.known);
        if (n != 4) $fatal(1, "mk_eq_model_tb: bad energy line: %s", line);
        energies.push_back(e);
      end else if (key != "end") begin
        $fatal(1, "mk_eq_model_tb: unknown line: %s", line);
      end
    end
    $fclose(fd);
    if (requests_on) load_requests(dir);
    if (beats.size() == 0 || caps.size() == 0) $fatal(1, "mk_eq_model_tb: empty expected file");
    $display(
        "mk_eq_model_tb: %0d reader(s), %0d cycles, %0d beats, %0d captures, %0d write-back rows",
        READERS, cycles, beats.size(), caps.size(), wbs.size());
  endtask

  // Drive one cycle of stimulus
  always @(posedge clk) cycle <= cycle + 1;

  always_comb begin
    valid = 1'b0;
    x = '0;
    mark = '0;
    zrow = '0;
    zrow_work = 1'b0;
    adapt = 1'b0;
    cap_req = 1'b0;
    cap_req_record = '0;
    if (requests_on && request_record.exists(cycle)) begin
      cap_req = 1'b1;
      cap_req_record = RECORD_W'(request_record[cycle]);
    end
    if (cycle >= 0 && cycle < cycles) begin
      valid = stim[cycle].valid;
      x = stim[cycle].x[READERS*LANES*SAMPLE_W-1:0];
      mark = stim[cycle].mark;
      zrow = stim[cycle].zrow;
      zrow_work = stim[cycle].work;
      adapt = stim[cycle].adapt;
    end
  end

  // Compare output beats, captures, write-back rows and energy in order
  always @(posedge clk) begin
    if (rst_n && o_valid) begin
      if (beat_index >= beats.size()) begin
        check(1'b0, $sformatf("extra output beat at cycle %0d", cycle));
      end else begin
        beat_t b;
        b = beats[beat_index];
        check(cycle == b.cycle, $sformatf(
              "beat %0d at cycle %0d, model %0d", beat_index, cycle, b.cycle));
        if (b.known != 0) begin
          for (int l = 0; l < LANES; l++) begin
            check(
                sext(32'(o_y[l]), EQ_W) == b.y[l], $sformatf(
                "beat %0d lane %0d y %0d, model %0d", beat_index, l, sext(32'(o_y[l]), EQ_W), b.y[l]
                ));
          end
        end
        check(
            (o_bits & b.bits_known) == (b.bits & b.bits_known), $sformatf(
            "beat %0d bits %02h, model %02h (known %02h)", beat_index, o_bits, b.bits, b.bits_known
            ));
      end
      beat_index <= beat_index + 1;
    end
    if (rst_n && cap_valid) begin
      if (cap_index >= caps.size()) begin
        check(1'b0, $sformatf("extra capture at cycle %0d", cycle));
      end else begin
        cap_t c;
        c = caps[cap_index];
        check(cycle == c.cycle, $sformatf(
              "capture %0d at cycle %0d, model %0d", cap_index, cycle, c.cycle));
        check(int'(cap_record) == c.record && int'(cap_set) == c.set, $sformatf(
              "capture %0d record %0d set %0d, model %0d %0d",
              cap_index,
              cap_record,
              cap_set,
              c.record,
              c.set
              ));
        check(sext(32'(cap_g1), TARGET_W) == c.g1 && sext(32'(cap_g2), TARGET_W) == c.g2, $sformatf(
              "capture %0d target %0d %0d, model %0d %0d",
              cap_index,
              sext(
                  32'(cap_g1), TARGET_W
              ),
              sext(
                  32'(cap_g2), TARGET_W
              ),
              c.g1,
              c.g2
              ));
        for (int r = 0; r < READERS; r++) begin
          for (int j = 0; j < TAPS; j++) begin
            check(sext(32'(cap_taps[r][j]), TAP_W) == c.taps[r][j], $sformatf(
                  "capture %0d reader %0d tap %0d is %0d, model %0d",
                  cap_index,
                  r,
                  j,
                  sext(
                      32'(cap_taps[r][j]), TAP_W
                  ),
                  c.taps[r][j]
                  ));
          end
        end
        $display("mk_eq_model_tb: capture %0d record %0d set %0d g1 %0d g2 %0d centre %0d",
                 cap_index, cap_record, cap_set, sext(32'(cap_g1), TARGET_W), sext(
                 32'(cap_g2), TARGET_W), sext(32'(cap_taps[0][8]), TAP_W));
      end
      cap_index <= cap_index + 1;
    end
    if (rst_n && wb_valid) begin
      if (wb_index >= wbs.size()) begin
        check(1'b0, $sformatf("extra write-back set %0d row %0d at cycle %0d", wb_set, wb_row, cycle
              ));
      end else begin
        wb_t w;
        w = wbs[wb_index];
        check(int'(wb_set) == w.set && int'(wb_row) == w.row && wb_data == w.data, $sformatf(
              "write-back %0d set %0d row %0d data %h, model %0d %0d %h",
              wb_index,
              wb_set,
              wb_row,
              wb_data,
              w.set,
              w.row,
              w.data
              ));
      end
      wb_index <= wb_index + 1;
    end
    if (rst_n && energy_valid) begin
      if (energy_index >= energies.size()) begin
        check(1'b0, $sformatf("extra energy report at cycle %0d", cycle));
      end else begin
        energy_t e;
        e = energies[energy_index];
        if (e.known != 0) begin
          check(
              int'(energy) == e.value && int'(energy_tag) == e.tag &&
                int'(energy_record) == e.record,
              $sformatf(
              "energy %0d is %0d tag %h record %0d, model %0d %h %0d",
              energy_index,
              energy,
              energy_tag,
              energy_record,
              e.value,
              e.tag,
              e.record
              ));
        end
      end
      energy_index <= energy_index + 1;
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    if (!$value$plusargs("show=%d", show_limit)) show_limit = 20;
    requests_on = $test$plusargs("requests");
    load_case(dir);
    errors = 0;
    checks = 0;
    beat_index = 0;
    cap_index = 0;
    wb_index = 0;
    energy_index = 0;

    // Leave reset just before cycle 0
    wait (cycle == -1);
    #0.1 rst_n = 1'b1;
    wait (cycle >= cycles + 50);
    @(posedge clk);

    check(beat_index == beats.size(), $sformatf("%0d beats out, model %0d", beat_index, beats.size()
          ));
    check(cap_index == caps.size(), $sformatf("%0d captures, model %0d", cap_index, caps.size()));
    check(wb_index == wbs.size(), $sformatf("%0d write-back rows, model %0d", wb_index, wbs.size()
          ));
    check(energy_index == energies.size(), $sformatf(
          "%0d energy reports, model %0d", energy_index, energies.size()));
    if (errors == 0 && checks > 0) begin
      $display("mk_eq_model_tb: PASS, %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "mk_eq_model_tb: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
