// Servo gate between two-reader read gates

module rt_tdmr_servo_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_servo");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_READ = 6;
  localparam int SET_SERVO = 9;
  localparam logic [15:0] SERVO_TAG = 16'h5E80;
  localparam logic [15:0] TAG_FIRST = 16'h5E81;
  localparam logic [15:0] TAG_SECOND = 16'h5E82;
  localparam logic [63:0] SEED_PAYLOAD = 64'h7D40_0005_5E80_0001;
  localparam int SEED_CHANNEL = 4601;
  localparam int GAP = 900;
  localparam int SERVO_AFTER_TAIL = 40;
  localparam int FRAME_WORDS = 6;

  // The wedge under each reader: reader 1 sees another track and sector, so a frame taken from
  // reader 1 cannot match the model of reader 0
  localparam string WEDGE_OPTIONS[2] = '{
      "--tracks 1234 --sectors 17 --offsets 0.1 --seed 4602",
      "--tracks 2345 --sectors 42 --offsets -0.2 --seed 4603"
  };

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

  // Render one wedge, returning its words and the gate of its frame
  task automatic wedge(input int reader, output logic [LANES-1:0][ADC_W-1:0] words[$],
                       output int gate, output int stop);
    string command;
    string name;
    string line;
    string kind;
    int fd;
    int cycles;
    int readers;
    int frame;
    logic [63:0] word;
    logic [LANES-1:0][ADC_W-1:0] adc;
    name = $sformatf("wedge%0d", reader);
    command = $sformatf(
        "cd %s && %s dv/gen/servo.py --frames 1 --lead 30 --space 0 --asym 0.05 %s --out %s/%s > %s/%s.gen.log 2>&1",
        rt.root,
        rt.python,
        WEDGE_OPTIONS[reader],
        rt.outdir,
        name,
        rt.outdir,
        name
    );
    h.note($sformatf("rt: %s", command));
    if ($system(command) != 0) h.fail("servo generator failed");

    // Gate of the frame from the generator's truth
    fd = $fopen({rt.outdir, "/", name, ".truth"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.truth", name));
    frame = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %s", frame, gate, stop, kind) != 4)
        h.fail($sformatf("unparsed truth line: %s", line));
    end
    $fclose(fd);
    if (frame != 0 || kind != "frame") h.fail($sformatf("unexpected truth in %s", name));

    words = {};
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.samples", name));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed sample line: %s", line));
      for (int l = 0; l < LANES; l++) begin
        if (word[8*l+:2] != 2'b00) h.fail($sformatf("sample in %s is not an ADC code", name));
        adc[l] = word[8*l+2+:ADC_W];
      end
      words.push_back(adc);
    end
    $fclose(fd);
  endtask

  // Stop of the first gate and start of the second from a sample file's header
  task automatic read_gates(input string name, output int stop, output int next_gate);
    int fd;
    string line;
    int values[4];
    stop = -1;
    next_gate = -1;
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.samples", name));
    while ($fgets(
        line, fd
    ) != 0 && line[0] == "#") begin
      void'($sscanf(
          line, "# cycles %d readers %d gate %d stop %d", values[0], values[1], values[2], stop
      ));
      void'($sscanf(line, "# next gate %d stop %d", next_gate, values[3]));
    end
    $fclose(fd);
    if (stop < 0 || next_gate < 0) h.fail($sformatf("%s lacks its gate lines", name));
  endtask

  // Run the servo model on one wedge through the conditioning model
  task automatic servo_model(input int reader, output logic [SERVO_W-1:0] words[FRAME_WORDS]);
    logic [127:0] cond_row;
    string command;
    string line;
    int fd;
    int mark;
    cond_row = '0;
    cond_row[15:8] = 8'(rt.ASYM);
    cond_row[23:16] = 8'(rt.AGC_GAIN0);
    command = $sformatf(
        "%s/../model/bin/servo_chain_vectors %s/wedge%0d %032x 0x%04x %0d %s/wedge%0d.model > %s/wedge%0d.model.log 2>&1",
        rt.outdir,
        rt.outdir,
        reader,
        cond_row,
        SERVO_TAG,
        SET_SERVO,
        rt.outdir,
        reader,
        rt.outdir,
        reader
    );
    h.note($sformatf("rt: %s", command));
    if ($system(command) != 0) h.fail("servo model failed");
    fd = $fopen($sformatf("%s/wedge%0d.model", rt.outdir, reader), "r");
    if (fd == 0) h.fail("cannot open the servo model output");
    if ($fgets(line, fd) == 0 || $sscanf(line, "mark %d", mark) != 1)
      h.fail("unparsed mark line in the servo model output");
    if ($fgets(
            line, fd
        ) == 0 || $sscanf(
            line,
            "words %h %h %h %h %h %h",
            words[0],
            words[1],
            words[2],
            words[3],
            words[4],
            words[5]
        ) != 6)
      h.fail("unparsed words line in the servo model output");
    $fclose(fd);
  endtask

  initial begin
    logic [LANES-1:0][ADC_W-1:0] wedge_words[2][$];
    logic [SERVO_W-1:0] model_words[2][FRAME_WORDS];
    int wedge_gate[2];
    int wedge_stop[2];
    int stop;
    int next_gate;
    int servo_first;
    logic [DATA_W-1:0] word;
    int status;
    int differ;
    int frame_differs;

    wait (active);
    td.start();
    h.watchdog_limit = 300000;
    h.reset(8);
    @(negedge h.clk);
    rise_cycle = h.cycle;
    rt.program_set(SET_READ, 1.5, 16'h1D2C);
    rt.program_set(SET_SERVO, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("servo", SET_READ, 16'h5E80, data);

    // Two read gates of one sector with room for a servo wedge between them
    td.render("servo_rd", $sformatf(
              "--ratio 1.5 --reader-delay 1.25 --next-ratio 1.5 --gap %0d --seed %0d --tail 200",
              GAP,
              SEED_CHANNEL
              ), "servo");
    td.program_delay(SET_READ, "servo_rd");

    // Servo rows of the servo set from reader 0's wedge, the same in both
    for (int r = 0; r < 2; r++) wedge(r, wedge_words[r], wedge_gate[r], wedge_stop[r]);
    if (wedge_words[0].size() != wedge_words[1].size() || wedge_gate[0] != wedge_gate[1] ||
        wedge_stop[0] != wedge_stop[1])
      h.fail("the two wedges differ in length or gate");
    begin
      int fd;
      string line;
      logic [127:0] rows[2];
      int count;
      fd = $fopen({rt.outdir, "/wedge0.zone"}, "r");
      if (fd == 0) h.fail("cannot open wedge0.zone");
      count = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if (count < 2 && $sscanf(line, "%h", rows[count]) == 1) count++;
      end
      $fclose(fd);
      if (count != 2) h.fail("wedge0.zone needs two rows");
      rt.zone_write(SET_SERVO, ZROW_SERVO, rows[0]);
      rt.zone_write(SET_SERVO, ZROW_SERVO + 1, rows[1]);
    end

    // Splice each reader's wedge into the gap after the first gate's tail, and keep the file
    read_gates("servo_rd", stop, next_gate);
    servo_first = stop + 24 + SERVO_AFTER_TAIL;
    if (servo_first + wedge_words[0].size() + 10 > next_gate)
      h.fail("servo wedge does not fit the gap");
    td.splice("servo_rd", "servo_tdmr", servo_first, wedge_words);
    h.note($sformatf(
           "rt_tdmr_servo: wedges spliced over words %0d to %0d",
           servo_first,
           servo_first + wedge_words[0].size() - 1
           ));

    // Read gate, servo gate, read gate
    td.play("servo_tdmr", SET_READ, TAG_FIRST, 24, TAG_SECOND, 1'b1, SET_READ,
            servo_first + wedge_gate[0], servo_first + wedge_stop[0] - 1, SET_SERVO, SERVO_TAG);

    // Both records against the two-reader model, which reads the wedges between the gates too
    for (int g = 0; g < 2; g++) begin
      td.take_record(g == 0 ? "servo_first" : "servo_second", data, word, differ);
      td.check_model("servo_tdmr", g, word, 2, status);
      if (status != rt.STATUS_OK) h.fail($sformatf("the model fails read gate %0d", g));
      if (differ != 0) h.fail($sformatf("read gate %0d has %0d data beats wrong", g, differ));
    end
    rt.expect_quiet(2000);

    // One frame, equal to the servo model of reader 0's wedge and not of reader 1's
    if (ss_log.size() != FRAME_WORDS)
      h.fail($sformatf("%0d servo words, expected %0d", ss_log.size(), FRAME_WORDS));
    for (int r = 0; r < 2; r++) begin
      servo_model(r, model_words[r]);
      model_words[r][1] = model_words[r][1] + 32'(td.played_servo_rise - rise_cycle);
    end
    frame_differs = 0;
    for (int w = 0; w < FRAME_WORDS; w++) begin
      if (ss_log[w] !== model_words[0][w])
        h.fail($sformatf("servo word %0d is 0x%08x, model 0x%08x", w, ss_log[w], model_words[0][w]
               ));
      frame_differs += (model_words[1][w] !== model_words[0][w]);
    end
    if (frame_differs == 0) h.fail("the two wedges give the same frame, so the test shows nothing");
    h.note($sformatf(
           "rt_tdmr_servo: frame track %0d sector %0d equals the model of reader 0 word for word",
           ss_log[2][15:0],
           ss_log[2][23:16]
           ));
    h.note("rt_tdmr_servo: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_servo_tb test_rt_tdmr_servo ();
