// Back-to-back round trip with an asperity across both sectors

module rt_asperity_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_asperity");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_ERASE = 7;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_000A_0A00_0001;
  localparam int SEED_CHANNEL = 3232;
  localparam logic [15:0] TAG = 16'h0A01;
  localparam logic [15:0] NEXT_TAG = 16'h0A02;

  // Generator placement: ratio 1.5, first bit centre 0.5 bits after the gate
  localparam real PERIOD = 1.5;
  localparam real PHASE = 0.5;
  localparam int CW_OFFSET = 176;
  localparam int CW_BITS = 38688;
  localparam int GAP = 40;

  // Asperity from 400 bits before the second gate to its bit 7, saturating the ADC
  localparam int TA_BIT = -400;
  localparam int TA_BITS = 408;

  // Diagnosis overrides, never a pass: +ta_bits=N shortens the asperity, +detect_off clears TA_EN
  int ta_bits = TA_BITS;
  bit detect = 1'b1;
  bit diagnosis = 1'b0;

  // Detector fields
  localparam int TA_THRESHOLD = 112;
  localparam int TA_COUNT = 1;
  localparam int PRE = 1;
  localparam int POST = 2;

  // Count the flagged codeword bits of each sector at the slot write
  int flagged = 0;
  int counts[$];
  always @(negedge h.clk iff active) begin
    if (h.dut.u_read.cw_valid) begin
      if (h.dut.u_read.cw_first) flagged = 0;
      if (h.dut.u_read.cw_last) begin
        counts.push_back(flagged);
        h.note($sformatf(
               "rt_asperity: sector %0d has %0d flagged codeword bits", counts.size(), flagged));
      end else begin
        flagged += $countones(h.dut.u_read.cw_erase);
      end
    end
  end

  // Report every status beat as it leaves
  always @(negedge h.clk iff active) begin
    if (h.rst_n && h.rs_tvalid && h.rs_tready && h.rs_tuser)
      h.note($sformatf(
             "rt_asperity: status beat 0x%016x, tag 0x%04x, status %0d",
             h.rs_tdata,
             h.rs_tdata[15:0],
             h.rs_tdata[19:16]
             ));
  end

  function automatic logic [127:0] cond_row();
    logic [127:0] row;
    row = '0;
    row[15:8] = 8'(rt.ASYM);
    row[23:16] = 8'(rt.AGC_GAIN0);
    row[47:40] = 8'(TA_THRESHOLD);
    row[56] = detect;
    row[59:58] = 2'(TA_COUNT);
    row[63:62] = 2'(PRE);
    row[71:64] = 8'(POST);
    return row;
  endfunction

  // Bound the flagged codeword bits from the event's sample span
  task automatic bounds(input int gate_word, input int first, input int last, output int inner,
                        output int outer);
    real centre;
    inner = 0;
    outer = 0;
    for (int k = 0; k < CW_BITS; k++) begin
      centre = 8.0 * gate_word + (PHASE + CW_OFFSET + k) * PERIOD;
      if (centre >= first + 8 && centre < last - 8) inner++;
      if (centre >= first - 8 * (PRE + 1) - 1 && centre < last + 8 * (POST + 1) + 1) outer++;
    end
  endtask

  // Read the gate word and the event span back from the generator's files
  task automatic placement(input string name, output int gate_word, output int next_word,
                           output int first, output int last);
    int fd;
    string line;
    string kind;
    int values[5];
    gate_word = -1;
    next_word = -1;
    first = -1;
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.samples", name));
    while ($fgets(
        line, fd
    ) != 0 && line[0] == "#") begin
      void'($sscanf(
          line, "# cycles %d readers %d gate %d stop %d", values[0], values[1], gate_word, values[2]
      ));
      void'($sscanf(line, "# next gate %d stop %d", next_word, values[3]));
    end
    $fclose(fd);
    fd = $fopen({rt.outdir, "/", name, ".events"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.events", name));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line[0] == "#") continue;
      if ($sscanf(
              line, "%s %d %d %d %d %d", kind, values[0], values[1], values[2], first, last
          ) != 6)
        h.fail($sformatf("unparsed event line: %s", line));
    end
    $fclose(fd);
    if (gate_word < 0 || next_word < 0 || first < 0)
      h.fail($sformatf("no gate or event in %s", name));
  endtask

  initial begin
    logic [DATA_W-1:0] data[$];
    int gate_word;
    int next_word;
    int first;
    int last;
    int inner[2];
    int outer[2];
    wait (active);
    if ($value$plusargs("ta_bits=%d", ta_bits)) diagnosis = 1'b1;
    if ($test$plusargs("detect_off")) begin
      detect = 1'b0;
      diagnosis = 1'b1;
    end
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_ERASE, PERIOD, SCRAMBLER);
    rt.zone_write(SET_ERASE, ZROW_COND, cond_row());
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("asperity", SET_ERASE, TAG, data);
    rt.render("asperity", $sformatf(
              "--bits-file %s/asperity.bits --ratio 1.5 --next-ratio 1.5 --next-phase 0.5 --gap %0d --seed %0d --tail 200 --asperity 2:%0d:%0d:3:2000",
              rt.outdir,
              GAP,
              SEED_CHANNEL,
              TA_BIT,
              ta_bits
              ));
    placement("asperity", gate_word, next_word, first, last);
    bounds(gate_word, first, last, inner[0], outer[0]);
    bounds(next_word, first, last, inner[1], outer[1]);
    h.note($sformatf(
           "rt_asperity: asperity over samples %0d to %0d, expecting %0d to %0d and %0d to %0d flagged bits",
           first,
           last - 1,
           inner[0],
           outer[0],
           inner[1],
           outer[1]
           ));

    rt.play("asperity", SET_ERASE, TAG, 0, 24, NEXT_TAG, 1'b1);
    rt.expect_record("asperity_first", TAG, rt.STATUS_OK, data);
    rt.expect_record("asperity_second", NEXT_TAG, rt.STATUS_OK, data);
    rt.expect_quiet(2000);

    // Compare the erased-bit counts with the placement
    if (counts.size() != 2)
      h.fail($sformatf("%0d codewords reached the slots, expected 2", counts.size()));
    for (int s = 0; s < 2; s++) begin
      if (counts[s] < inner[s] || counts[s] > outer[s])
        h.fail($sformatf(
               "sector %0d: %0d flagged codeword bits, expected %0d to %0d",
               s + 1,
               counts[s],
               inner[s],
               outer[s]
               ));
    end
    if (diagnosis) h.fail("rt_asperity: diagnosis run with overrides, not a pass");
    h.note("rt_asperity: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_asperity_tb test_rt_asperity ();
