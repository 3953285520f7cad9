// Recovery result after a one-cycle read gate

module rec_gate_short_tb;
  import mk_pkg::*;

  // Run only when selected, as the SR or the TDMR test
  bit active = 1'b0;
  bit two_readers = 1'b0;
  string name = "rec_gate_short";
  initial begin
    bit sr;
    bit tdmr;
    sr = h.selected("rec_gate_short");
    tdmr = h.selected("rt_tdmr_rec_gate_short");
    two_readers = tdmr;
    if (tdmr) name = "rt_tdmr_rec_gate_short";
    active = sr || tdmr;
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam int SET_FAST = 9;
  localparam real RATIO_FAST = 1.02;
  localparam logic [TAG_W-1:0] TAG_SHORT = 16'h5C01;

  // Cycles after the command at which the short gate rises, well inside the job
  localparam int GATE_DELAY = 200;

  // Bound on the NOSYNC record and on the result after the short gate
  localparam int NOSYNC_LIMIT = 2000;
  localparam int RESULT_LIMIT = 150000;

  // Cycles in which the channel sampled the read gate high
  int gate_high = 0;
  always @(posedge h.clk) if (active && h.rd_gate) gate_high++;

  // Raise the read gate for exactly one rising edge, with its set and tag on that edge
  task automatic short_gate(input int set, input logic [TAG_W-1:0] tag);
    int high_before;
    high_before = gate_high;
    @(posedge h.clk);
    h.rd_gate  <= 1'b1;
    h.gate_set <= SET_W'(set);
    h.gate_tag <= tag;
    @(posedge h.clk);
    h.rd_gate  <= 1'b0;
    h.gate_set <= ~SET_W'(set);
    h.gate_tag <= ~tag;
    repeat (4) @(posedge h.clk);
    if (gate_high - high_before != 1)
      h.fail($sformatf("%s: the short gate was high for %0d cycles", name, gate_high - high_before));
    h.note($sformatf("%s: read gate tag 0x%04x on set %0d high for one cycle", name, tag, set));
  endtask

  // Drive timing recovery of the starved set from both readers with the gains of +rec_gains
  task automatic program_both_readers();
    string text;
    int gain[9];
    logic [127:0] row;
    if (!$value$plusargs("rec_gains=%s", text))
      h.fail(
          "missing +rec_gains=KP,KP_FRAC,KI,KI_FRAC,KP_ACQ,KP_ACQ_FRAC,KI_ACQ,KI_ACQ_FRAC,ACQ_LEN");
    if ($sscanf(
            text,
            "%d,%d,%d,%d,%d,%d,%d,%d,%d",
            gain[0],
            gain[1],
            gain[2],
            gain[3],
            gain[4],
            gain[5],
            gain[6],
            gain[7],
            gain[8]
        ) != 9)
      h.fail($sformatf("unparsed +rec_gains=%s", text));
    row = rt.zone_image[rec.SET_STARVED][ZROW_ITR];
    row[52:48] = 5'(gain[0]);
    row[90:89] = 2'(gain[1]);
    row[57:53] = 5'(gain[2]);
    row[92:91] = 2'(gain[3]);
    row[93] = 1'b1;
    row[98:94] = 5'(gain[4]);
    row[105:104] = 2'(gain[5]);
    row[103:99] = 5'(gain[6]);
    row[107:106] = 2'(gain[7]);
    row[115:108] = 8'(gain[8]);
    rt.zone_write(rec.SET_STARVED, ZROW_ITR, row);
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    longint gate_cycle;
    int line_status;

    wait (active);
    rec.test_name = name;
    if (two_readers) td.start();
    h.watchdog_limit = 1500000;
    h.reset(8);

    // Hold the starved sector in slot 0, as the re-decode tests do
    if (two_readers) begin
      rec.readers = 2;
      if (!$value$plusargs("rec_seed=%d", rec.tdmr_seed)) h.fail("missing +rec_seed=<channel seed>");
    end
    rec.setup_starved();
    if (two_readers) program_both_readers();
    rt.program_set(SET_FAST, RATIO_FAST, 16'h1D2C);
    rec.play_starved(rec.TAG, "line", line_status);
    h.wait_cycles(10);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    h.write_ok(ERRORS, 32'hFFFF_FFFF);

    // Start the re-decode and take the model's result
    h.note($sformatf("%s: re-decode, then a one-cycle gate at ratio %0.2f", name, RATIO_FAST));
    rec.write_limits(0, 32'(rec.JOB_ITER_LIMIT));
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    rec.model_job("result", 0, rec.CMD_REDECODE_LIMITS);

    // Raise the short gate while the job still runs, and no gate after it
    h.wait_cycles(GATE_DELAY);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_JOB)});
    if (h.rs_log.size() != rt.rs_taken) h.fail($sformatf("%s: the result left before the gate", name));
    short_gate(SET_FAST, TAG_SHORT);
    gate_cycle = h.cycle;
    h.read_expect(ERRORS, 32'h0, 32'h17);

    // The short gate's NOSYNC record comes first
    rec.next_record("short", NOSYNC_LIMIT, beats, status);
    if (status[15:0] !== TAG_SHORT || status[19:16] !== 4'(rt.STATUS_NOSYNC) || status[20] !== 1'b0
        || beats.size() != 0 || status[63:21] !== '0)
      h.fail($sformatf("%s: short gate record 0x%016x with %0d data beats", name, status,
                       beats.size()));

    // Then the result of the held sector, within the bound
    rec.next_record("result", RESULT_LIMIT, beats, status);
    rec.compare_job("result", beats, status);
    if (status[15:0] !== rec.TAG)
      h.fail($sformatf("%s: result has tag 0x%04x, expected 0x%04x", name, status[15:0], rec.TAG));
    h.note($sformatf("%s: result %0d cycles after the short gate", name, h.cycle - gate_cycle));

    // The slot is back in HELD
    h.wait_cycles(4);
    h.read_expect(rec.SLOT0 + rec.RSTATUS, {rec.TAG, 13'd0, 3'(rec.STATE_HELD)});
    rec.command(rec.SLOT0, rec.CMD_RELEASE, rec.ERR_NONE);
    h.read_expect(rec.FORCED, '0);
    rt.expect_quiet(5000);
    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rec_gate_short_tb test_rec_gate_short ();
