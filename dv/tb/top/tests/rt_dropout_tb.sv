// Round trip with a drop-out inside the codeword

module rt_dropout_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_dropout");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_ERASE = 7;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_000D_0D00_0001;
  localparam int SEED_CHANNEL = 3131;
  localparam logic [15:0] TAG = 16'h0D01;

  // Generator placement: ratio 1.5, first bit centre 0.5 bits after the gate
  localparam real PERIOD = 1.5;
  localparam real PHASE = 0.5;
  localparam int CW_OFFSET = 176;
  localparam int CW_BITS = 38688;
  localparam int DROP_BIT = CW_OFFSET + 20000;
  localparam int DROP_BITS = 150;

  // Detector fields
  localparam int AGC_TARGET = 50;
  localparam int DROP_THRESHOLD = 64;
  localparam int DROP_COUNT = 2;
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
               "rt_dropout: sector %0d has %0d flagged codeword bits", counts.size(), flagged));
      end else begin
        flagged += $countones(h.dut.u_read.cw_erase);
      end
    end
  end

  function automatic logic [127:0] cond_row();
    logic [127:0] row;
    row = '0;
    row[15:8] = 8'(rt.ASYM);
    row[23:16] = 8'(rt.AGC_GAIN0);
    row[30:24] = 7'(AGC_TARGET);
    row[55:48] = 8'(DROP_THRESHOLD);
    row[57] = 1'b1;
    row[61:60] = 2'(DROP_COUNT);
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
  task automatic placement(input string name, output int gate_word, output int first,
                           output int last);
    int fd;
    string line;
    string kind;
    int values[5];
    gate_word = -1;
    first = -1;
    fd = $fopen({rt.outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s.samples", name));
    while ($fgets(
        line, fd
    ) != 0 && line[0] == "#") begin
      void'($sscanf(line, "# cycles %d readers %d gate %d stop %d", values[0], values[1], gate_word,
                    values[2]));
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
    if (gate_word < 0 || first < 0) h.fail($sformatf("no gate or event in %s", name));
  endtask

  initial begin
    logic [DATA_W-1:0] data[$];
    int gate_word;
    int first;
    int last;
    int inner;
    int outer;
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_ERASE, PERIOD, SCRAMBLER);
    rt.zone_write(SET_ERASE, ZROW_COND, cond_row());
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("dropout", SET_ERASE, TAG, data);
    rt.render("dropout", $sformatf(
              "--bits-file %s/dropout.bits --ratio 1.5 --seed %0d --tail 200 --dropout 1:%0d:%0d:0.9",
              rt.outdir,
              SEED_CHANNEL,
              DROP_BIT,
              DROP_BITS
              ));
    placement("dropout", gate_word, first, last);
    bounds(gate_word, first, last, inner, outer);
    h.note($sformatf(
           "rt_dropout: drop-out over samples %0d to %0d, expecting %0d to %0d flagged bits",
           first,
           last - 1,
           inner,
           outer
           ));

    rt.play("dropout", SET_ERASE, TAG, 0);
    rt.expect_record("dropout", TAG, rt.STATUS_OK, data);
    rt.expect_quiet(2000);

    // Compare the erased-bit count with the placement
    if (counts.size() != 1)
      h.fail($sformatf("%0d codewords reached the slots, expected 1", counts.size()));
    if (counts[0] < inner || counts[0] > outer)
      h.fail($sformatf("%0d flagged codeword bits, expected %0d to %0d", counts[0], inner, outer));
    h.note("rt_dropout: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_dropout_tb test_rt_dropout ();
