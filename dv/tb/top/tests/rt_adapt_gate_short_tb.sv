// Equalizer adaptation around a one-cycle read gate at ratio 2.4

module rt_adapt_gate_short_tb;
  import mk_pkg::*;

  // Run only when selected, as the SR or the TDMR test
  bit active = 1'b0;
  bit two_readers = 1'b0;
  string name = "rt_adapt_gate_short";
  initial begin
    bit sr;
    bit tdmr;
    sr = h.selected("rt_adapt_gate_short");
    tdmr = h.selected("rt_tdmr_adapt_gate_short");
    two_readers = tdmr;
    if (tdmr) name = "rt_tdmr_adapt_gate_short";
    active = sr || tdmr;
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] PROGRAMMED = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] WORKING = 16'h4000;
  localparam logic [31:0] ADAPT_EQ = 32'h1;

  // Set S adapts at ratio 2.4, set T takes the later gate
  localparam int SET_S = 10;
  localparam int SET_T = 11;
  localparam real RATIO_S = 2.4;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [TAG_W-1:0] TAG_WRITE = 16'hA5C0;
  localparam logic [TAG_W-1:0] TAG_SHORT = 16'hA5C1;
  localparam logic [TAG_W-1:0] TAG_LATER = 16'hA5C2;
  localparam logic [TAG_W-1:0] TAG_CONTROL = 16'hA5C3;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00A5_C000_0001;
  localparam int SEED_MEDIA = 9701;
  localparam int SEED_CONTROL = 9702;

  // Steps and limits of row 8, both units adapting
  localparam logic [127:0] ROW8 = 128'(9) | 128'(9) << 4 | 128'(127) << 10 | 128'(127) << 17;

  // Random media: bits, the word of the short gate, and the later gate's words
  localparam int MEDIA_BITS = 14000;
  localparam int LATER_WORD = 3240;
  localparam int LATER_WORDS = 300;

  // Write-backs land within this many cycles of a gate's close
  localparam int SETTLE = 1500;

  logic [127:0] programmed[ZROW_FIR:ZROW_EQ_CTRL];
  int errors = 0;

  // Cycles in which the channel sampled the read gate high
  int gate_high = 0;
  always @(posedge h.clk) if (active && h.rd_gate) gate_high++;

  // Read one row of set S from a copy
  task automatic read_row(input logic [APB_ADDR_W-1:0] base, input int row,
                          output logic [127:0] value);
    logic [31:0] word;
    for (int w = 0; w < 4; w++) begin
      h.read_ok(base + APB_ADDR_W'(16'h200 * SET_S + 16'h10 * row + 4 * w), word);
      value[32*w+:32] = word;
    end
  endtask

  // Count the rows 4 to 7 of the working copy that differ from the programmed copy
  task automatic moved_rows(input string step, input bit report, output int moved);
    logic [127:0] value;
    moved = 0;
    for (int row = ZROW_FIR; row <= ZROW_TARGET; row++) begin
      read_row(WORKING, row, value);
      if (value !== programmed[row]) begin
        moved++;
        if (report)
          h.note($sformatf(
                 "%s: %s: working row %0d is 0x%032x, programmed 0x%032x",
                 name,
                 step,
                 row,
                 value,
                 programmed[row]
                 ));
      end
    end
    h.note($sformatf("%s: %s: %0d of rows 4 to 7 differ from the programmed copy", name, step,
                     moved));
  endtask

  // Take the next record and require its tag and status and no data beats
  task automatic expect_status_only(input string step, input logic [TAG_W-1:0] tag,
                                    input int status, input int limit);
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] word;
    rec.next_record(step, limit, beats, word);
    if (word[15:0] !== tag || int'(word[19:16]) != status || beats.size() != 0) begin
      errors++;
      h.note($sformatf(
             "%s: FAIL record %s is 0x%016x with %0d data beats, expected tag 0x%04x status %0d",
             name,
             step,
             word,
             beats.size(),
             tag,
             status
             ));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data[$];
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] word;
    int gate_word;
    int media_words;
    int high_before;
    int moved;
    string media_args;

    wait (active);
    rec.test_name = name;
    if (two_readers) td.start();
    h.watchdog_limit = 800000;
    h.reset(8);

    // Program S at 2.4 with adaptation steps, and T at 1.5
    rt.program_set(SET_S, RATIO_S, SCRAMBLER);
    rt.zone_write(SET_S, ZROW_EQ_CTRL, ROW8);
    rt.program_set(SET_T, 1.5, SCRAMBLER);
    rt.load("code_23x152");
    for (int row = ZROW_FIR; row <= ZROW_EQ_CTRL; row++) read_row(PROGRAMMED, row, programmed[row]);

    // Write the control sector first, so that its write gate is the first gate on S
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("control", SET_S, TAG_WRITE, data);
    if (two_readers) begin
      td.render("control", $sformatf(
                "--ratio %0.2f --reader-delay 1.25 --seed %0d --tail 200", RATIO_S, SEED_CONTROL));
      td.program_delay(SET_S, "control");
    end else begin
      rt.render("control", $sformatf(
                "--bits-file %s/control.bits --ratio %0.2f --seed %0d --tail 200",
                rt.outdir,
                RATIO_S,
                SEED_CONTROL
                ));
    end

    // Random media at the rate of S
    media_args = $sformatf(
        "--ratio %0.2f --pre-bits 0 --bits %0d --seed %0d --tail 40", RATIO_S, MEDIA_BITS, SEED_MEDIA
    );
    if (two_readers) media_args = {media_args, " --readers 2 --reader-delay 1.25 ", td.channel};
    rt.render("media", media_args);
    h.write_ok(ERRORS, 32'hFF);
    h.write_ok(ADAPT_CTRL, ADAPT_EQ);

    // One-cycle gate on S at the media's gate word, then the later gate on T
    td.queue_words("media", gate_word, media_words);
    if (LATER_WORD + LATER_WORDS >= media_words)
      h.fail($sformatf("%s: the media holds only %0d words", name, media_words));
    h.note($sformatf("%s: one-cycle gate on set %0d, %0d words of media, gate on set %0d", name,
                     SET_S, LATER_WORD - gate_word, SET_T));
    repeat (gate_word) @(posedge h.clk);
    high_before = gate_high;
    @(posedge h.clk);
    h.rd_gate  <= 1'b1;
    h.gate_set <= SET_W'(SET_S);
    h.gate_tag <= TAG_SHORT;
    @(posedge h.clk);
    h.rd_gate  <= 1'b0;
    h.gate_set <= ~SET_W'(SET_S);
    h.gate_tag <= ~TAG_SHORT;
    repeat (LATER_WORD - gate_word - 3) @(posedge h.clk);
    if (gate_high - high_before != 1)
      h.fail($sformatf("%s: the short gate was high for %0d cycles", name, gate_high - high_before));
    h.gate_pulse(h.GATE_READ, SET_W'(SET_T), TAG_LATER, LATER_WORDS);
    while (h.adc_words.size() != 0) @(posedge h.clk);
    h.read_expect(ERRORS, 32'h0, 32'h17);

    // Only the NOSYNC of the short gate, then the later gate's record
    expect_status_only("short", TAG_SHORT, rt.STATUS_NOSYNC, 2000);
    expect_status_only("later", TAG_LATER, rt.STATUS_NOSYNC, 20000);
    h.wait_cycles(SETTLE);
    rt.expect_quiet(2000);

    // A gate without update instants leaves the working copy as programmed
    moved_rows("after the short gate", 1'b1, moved);
    if (moved != 0) begin
      errors++;
      h.note($sformatf("%s: FAIL the one-cycle gate changed %0d equalizer rows of set %0d", name,
                       moved, SET_S));
    end

    // Control: reload the programmed rows, read the sector on S and require adapted rows
    for (int row = ZROW_FIR; row <= ZROW_TARGET; row++) rt.zone_write(SET_S, row, programmed[row]);
    if (two_readers) td.play("control", SET_S, TAG_CONTROL);
    else rt.play("control", SET_S, TAG_CONTROL, 0);
    rec.next_record("control", 200000, beats, word);
    if (word[15:0] !== TAG_CONTROL || beats.size() != DATA_BEATS) begin
      errors++;
      h.note($sformatf("%s: FAIL control record 0x%016x with %0d data beats", name, word,
                       beats.size()));
    end else if (word[19:16] == 4'(rt.STATUS_OK)) begin
      foreach (beats[k]) begin
        if (beats[k] !== data[k]) begin
          errors++;
          h.note($sformatf("%s: FAIL control data beat %0d differs from the payload", name, k));
          break;
        end
      end
    end
    h.wait_cycles(SETTLE);
    moved_rows("after the control gate", 1'b0, moved);
    if (moved == 0) begin
      errors++;
      h.note($sformatf("%s: FAIL the control gate adapted no equalizer row", name));
    end

    rt.expect_quiet(2000);
    if (errors != 0) h.fail($sformatf("%s: %0d checks failed", name, errors));
    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_gate_short_tb test_rt_adapt_gate_short ();
