// Servo gate between back-to-back read gates

module rt_servo_tb;
  import mk_pkg::*;

  // Run only when selected, at the generator's own offset or at the one that +servo_offset gives
  bit active = 1'b0;
  string name = "rt_servo";
  string offset_option = "";
  initial begin
    bit offset_run;
    real offset;
    offset_run = h.selected("rt_servo_offset");
    active = h.selected("rt_servo") || offset_run;
    if (offset_run) begin
      name = "rt_servo_offset";
      if (!$value$plusargs("servo_offset=%f", offset)) h.fail("missing +servo_offset=<tracks>");
      offset_option = $sformatf(" --offsets %0.3f", offset);
    end
    if (active) rt.active = 1'b1;
  end

  localparam int SET_READ = 6;
  localparam int SET_SERVO = 9;
  localparam logic [15:0] SERVO_TAG = 16'h5E70;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_0009_5E70_0001;
  localparam int SEED_CHANNEL = 2901;
  localparam int SEED_SERVO = 2902;
  localparam int GAP = 900;
  localparam int SERVO_LEAD = 30;
  localparam int SERVO_AFTER_TAIL = 40;
  localparam int MARK_WORD = 96;
  localparam int FRAME_WORDS = 6;
  localparam real PES_TOLERANCE = 0.03;
  localparam logic [APB_ADDR_W-1:0] SERVO_DROP = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] SERVO_MISS = 16'h0074;

  logic [DATA_W-1:0] data[$];
  logic [SERVO_W-1:0] ss_log[$];
  longint rise_cycle;

  // Log every servo word taken
  always @(negedge h.clk iff active) begin
    if (h.rst_n && h.ss_tvalid && h.ss_tready) begin
      if (h.ss_tlast != (ss_log.size() % FRAME_WORDS == FRAME_WORDS - 1)) begin
        h.fail($sformatf("servo TLAST %0b on word %0d", h.ss_tlast, ss_log.size()));
      end
      ss_log.push_back(h.ss_tdata);
    end
  end

  // Read a file of sample words at the conditioned scale back to ADC codes
  task automatic read_words(input string path, output logic [LANES-1:0][ADC_W-1:0] words[$],
                            output int gate, output int stop);
    int fd;
    int cycles;
    int readers;
    string line;
    logic [63:0] word;
    logic [LANES-1:0][ADC_W-1:0] adc;
    gate = -1;
    stop = -1;
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0) continue;
      if (line[0] == "#") begin
        void'($sscanf(line, "# cycles %d readers %d gate %d stop %d", cycles, readers, gate, stop));
        continue;
      end
      if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed sample line: %s", line));
      for (int l = 0; l < LANES; l++) begin
        if (word[8*l+:2] != 2'b00) h.fail($sformatf("sample in %s is not an ADC code", path));
        adc[l] = word[8*l+2+:ADC_W];
      end
      words.push_back(adc);
    end
    $fclose(fd);
  endtask

  initial begin
    logic [LANES-1:0][ADC_W-1:0] read_words_q[$];
    logic [LANES-1:0][ADC_W-1:0] servo_words[$];
    int file_gate;
    int file_stop;
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    int servo_first;
    int servo_gate;
    int servo_stop;
    int servo_last;
    int edges;
    int fd;
    string line;
    string command;
    logic [127:0] rows[2];
    int nrows;
    int truth_gate;
    int truth_stop;
    string kind;
    int track;
    int sector;
    int mark;
    real pes_true;
    real qpes_true;
    int spikes;
    int wrong;
    int frame;
    longint servo_rise;
    logic [APB_DATA_W-1:0] value;
    real pes;
    real qpes;

    wait (active);
    h.watchdog_limit = 300000;
    h.reset(8);
    @(negedge h.clk);
    rise_cycle = h.cycle;
    rt.program_set(SET_READ, 1.5, 16'h1D2C);
    rt.program_set(SET_SERVO, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("servo", SET_READ, 16'h5E71, data);

    // Two read gates of one sector with room for a servo wedge between them
    rt.render("servo_rd", $sformatf(
             "--bits-file %s/servo.bits --ratio 1.5 --next-ratio 1.5 --gap %0d --seed %0d --tail 200",
             rt.outdir,
             GAP,
             SEED_CHANNEL
             ));

    // One servo wedge from the servo generator, with the read channel's asymmetry
    command = $sformatf(
        "cd %s && %s dv/gen/servo.py --frames 1 --lead %0d --space 0 --asym 0.05 --seed %0d%s --out %s/wedge > %s/wedge.gen.log 2>&1",
        rt.root,
        rt.python,
        SERVO_LEAD,
        SEED_SERVO,
        offset_option,
        rt.outdir,
        rt.outdir
    );
    h.note($sformatf("rt: %s", command));
    if ($system(command) != 0) h.fail("servo generator failed");

    // Program the servo rows of the servo set
    fd = $fopen({rt.outdir, "/wedge.zone"}, "r");
    if (fd == 0) h.fail("cannot open wedge.zone");
    nrows = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (nrows < 2 && $sscanf(line, "%h", rows[nrows]) == 1) nrows++;
    end
    $fclose(fd);
    if (nrows != 2) h.fail("wedge.zone needs two rows");
    rt.zone_write(SET_SERVO, ZROW_SERVO, rows[0]);
    rt.zone_write(SET_SERVO, ZROW_SERVO + 1, rows[1]);

    // Read the generator's values for the wedge
    fd = $fopen({rt.outdir, "/wedge.truth"}, "r");
    if (fd == 0) h.fail("cannot open wedge.truth");
    frame = -1;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %s %d %d %d %f %f %d %d", frame, truth_gate, truth_stop, kind,
                  track, sector, mark, pes_true, qpes_true, spikes, wrong) < 11) begin
        h.fail($sformatf("unparsed truth line: %s", line));
      end
    end
    $fclose(fd);
    if (frame != 0 || kind != "frame" || mark != MARK_WORD) h.fail("unexpected wedge truth");

    // Splice the wedge into the gap after the first gate's tail
    read_words({rt.outdir, "/servo_rd.samples"}, read_words_q, gate, stop);
    fd = $fopen({rt.outdir, "/servo_rd.samples"}, "r");
    next_gate = -1;
    while ($fgets(line, fd) != 0) begin
      void'($sscanf(line, "# next gate %d stop %d", next_gate, next_stop));
    end
    $fclose(fd);
    read_words({rt.outdir, "/wedge.samples"}, servo_words, file_gate, file_stop);
    if (gate < 0 || next_gate < 0) h.fail("read samples lack their gate lines");
    servo_first = stop + 24 + SERVO_AFTER_TAIL;
    servo_gate = servo_first + truth_gate;
    servo_stop = servo_first + truth_stop;
    servo_last = servo_first + servo_words.size();
    if (servo_last + 10 > next_gate) h.fail("servo wedge does not fit the gap");
    foreach (servo_words[i]) read_words_q[servo_first+i] = servo_words[i];
    h.note($sformatf("rt: servo wedge spliced over words %0d to %0d, gate %0d to %0d",
                       servo_first, servo_last - 1, servo_gate, servo_stop - 1));

    // Play the words with read, servo and read gates
    @(negedge h.clk);
    foreach (read_words_q[i]) h.adc_words.push_back(read_words_q[i]);
    edges = 0;
    rt.gate_words_of(gate, stop + 24 - 1, SET_READ, 16'h5E71, read_words_q[gate], edges);
    repeat (servo_gate - edges) @(posedge h.clk);
    h.gate_rise(h.GATE_SERVO, 4'(SET_SERVO), SERVO_TAG);
    servo_rise = h.last_rise_cycle;
    edges = servo_gate + 2;
    repeat (servo_stop - 1 + 1 - edges) @(posedge h.clk);
    h.gate_fall(h.GATE_SERVO);
    edges = servo_stop + 1;
    rt.gate_words_of(next_gate, next_stop + 24 - 1, SET_READ, 16'h5E72, read_words_q[next_gate],
                    edges);
    while (h.adc_words.size() != 0) @(posedge h.clk);

    // Both sectors decode around the wedge
    rt.expect_record("servo_first", 16'h5E71, rt.STATUS_OK, data);
    rt.expect_record("servo_second", 16'h5E72, rt.STATUS_OK, data);
    rt.expect_quiet(2000);

    // One servo frame with the generator's numbers
    if (ss_log.size() != FRAME_WORDS) h.fail($sformatf("%0d servo words, expected 6",
                                                          ss_log.size()));
    pes = real'($signed(ss_log[5][15:0])) / 16384.0;
    qpes = real'($signed(ss_log[5][31:16])) / 16384.0;
    h.note($sformatf(
             "rt: servo frame tag 0x%04x set %0d stamp %0d track %0d sector %0d pes %.4f qpes %.4f",
             ss_log[0][15:0], ss_log[0][19:16], ss_log[1], ss_log[2][15:0], ss_log[2][23:16], pes,
             qpes));
    if (ss_log[0] != {12'd0, 4'(SET_SERVO), SERVO_TAG}) h.fail("servo frame header");
    if (ss_log[1] != 32'(servo_rise + MARK_WORD - rise_cycle)) begin
      h.fail($sformatf("servo stamp %0d, expected %0d", ss_log[1],
                         servo_rise + MARK_WORD - rise_cycle));
    end
    if (ss_log[2] != {8'd0, 8'(sector), 16'(track)}) begin
      h.fail($sformatf("servo track and sector 0x%08x, expected %0d and %0d", ss_log[2], track,
                         sector));
    end
    if (pes - pes_true > PES_TOLERANCE || pes_true - pes > PES_TOLERANCE) begin
      h.fail($sformatf("servo PES %.4f against %.4f", pes, pes_true));
    end
    if (qpes - qpes_true > PES_TOLERANCE || qpes_true - qpes > PES_TOLERANCE) begin
      h.fail($sformatf("servo QPES %.4f against %.4f", qpes, qpes_true));
    end
    h.read_expect(SERVO_DROP, 32'h0);
    h.read_expect(SERVO_MISS, 32'h0);

    // Compare the frame with the servo model fed through the conditioning model
    begin
      logic [127:0] cond_row;
      logic [SERVO_W-1:0] model_words[FRAME_WORDS];
      int model_mark;
      cond_row = '0;
      cond_row[15:8] = 8'(rt.ASYM);
      cond_row[23:16] = 8'(rt.AGC_GAIN0);
      command = $sformatf(
          "%s/../model/bin/servo_chain_vectors %s/wedge %032x 0x%04x %0d %s/wedge.model > %s/wedge.model.log 2>&1",
          rt.outdir, rt.outdir, cond_row, SERVO_TAG, SET_SERVO, rt.outdir, rt.outdir);
      h.note($sformatf("rt: %s", command));
      if ($system(command) != 0) h.fail("servo model failed");
      fd = $fopen({rt.outdir, "/wedge.model"}, "r");
      if (fd == 0) h.fail("cannot open wedge.model");
      if ($fgets(line, fd) == 0 || $sscanf(line, "mark %d", model_mark) != 1) begin
        h.fail("unparsed mark line in wedge.model");
      end
      if ($fgets(line, fd) == 0 || $sscanf(
              line,
              "words %h %h %h %h %h %h",
              model_words[0],
              model_words[1],
              model_words[2],
              model_words[3],
              model_words[4],
              model_words[5]
          ) != 6) begin
        h.fail("unparsed words line in wedge.model");
      end
      $fclose(fd);
      model_words[1] = model_words[1] + 32'(servo_rise - rise_cycle);
      for (int w = 0; w < FRAME_WORDS; w++) begin
        if (ss_log[w] !== model_words[w]) begin
          h.fail($sformatf("servo word %0d is 0x%08x, model 0x%08x", w, ss_log[w], model_words[w]));
        end
      end
      h.note($sformatf("rt: servo frame equals the model word for word, mark word %0d", model_mark));
    end

    h.note({name, ": PASS"});
    $finish;
  end

endmodule

bind mk_tb_top rt_servo_tb test_rt_servo ();
