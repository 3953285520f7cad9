// Re-decode of a sector that failed at the line

module rec_redecode_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_redecode");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_STARVED = 3;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00EC_0DE0_0001;
  localparam int SEED_CHANNEL = 7301;
  localparam logic [TAG_W-1:0] TAG = 16'hEC01;

  // Recovery region of slot 0 and slot 1
  localparam logic [APB_ADDR_W-1:0] SLOT0 = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] SLOT1 = 16'h1100;
  localparam logic [APB_ADDR_W-1:0] RSTATUS = 16'h00;
  localparam logic [APB_ADDR_W-1:0] RFIRST = 16'h04;
  localparam logic [APB_ADDR_W-1:0] RCMD = 16'h08;
  localparam logic [APB_ADDR_W-1:0] RERROR = 16'h0C;
  localparam logic [APB_ADDR_W-1:0] RLIMITS = 16'h10;
  localparam logic [APB_ADDR_W-1:0] RERASE = 16'h14;
  localparam logic [APB_ADDR_W-1:0] RWINDOW = 16'h18;
  localparam logic [APB_ADDR_W-1:0] RTARGET = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] RTAP = 16'h40;
  localparam logic [APB_ADDR_W-1:0] CODE_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;

  // Commands and outcomes
  localparam logic [31:0] CMD_REDECODE_LIMITS = 32'h0000_0801;
  localparam logic [31:0] CMD_REDECODE_FIR = 32'h0000_0101;
  localparam logic [31:0] CMD_REDECODE_ALL = 32'h0000_0B01;
  localparam logic [31:0] CMD_RELEASE = 32'h0000_0002;
  localparam int TAPS = 16;
  localparam int ERR_NONE = 0;
  localparam int ERR_EMPTY = 1;
  localparam int ERR_BUSY = 2;
  localparam int ERR_OP = 4;
  localparam int STATE_HELD = 1;
  localparam int STATE_JOB = 3;

  // Line decode starved to one LDPC iteration, re-decode with the usual limit
  localparam int LINE_ITER_LIMIT = 1;
  localparam int JOB_ITER_LIMIT = 20;

  logic [DATA_W-1:0] data[$];

  // Take the next record off the read stream
  task automatic next_record(input string name, input int limit, output logic [DATA_W-1:0] beats[$],
                             output logic [DATA_W-1:0] status);
    int waited;
    int end_index;
    waited = 0;
    end_index = -1;
    while (end_index < 0) begin
      for (int i = rt.rs_taken; i < h.rs_log.size(); i++) begin
        if (h.rs_log[i].user || h.rs_log[i].last) begin
          end_index = i;
          break;
        end
      end
      if (end_index >= 0) break;
      @(negedge h.clk);
      waited++;
      if (waited > limit) h.fail($sformatf("record %s did not arrive in %0d cycles", name, limit));
    end
    beats = {};
    for (int i = rt.rs_taken; i < end_index; i++) beats.push_back(h.rs_log[i].data);
    if (!(h.rs_log[end_index].user && h.rs_log[end_index].last))
      h.fail($sformatf("record %s status beat lacks TUSER or TLAST", name));
    status = h.rs_log[end_index].data;
    rt.rs_taken = end_index + 1;
    h.note($sformatf(
           "rec_redecode: record %s, tag 0x%04x, status %0d, recovery %0b, %0d data beats, %0d iterations",
           name,
           status[15:0],
           status[19:16],
           status[20],
           beats.size(),
           status[31:24]
           ));
  endtask

  // Command a slot and check the outcome in RERROR
  task automatic command(input logic [APB_ADDR_W-1:0] slot, input logic [31:0] value,
                         input int code);
    h.write_ok(slot + RCMD, value);
    h.read_expect(slot + RERROR, 32'(code));
  endtask

  // Check a result record against the payload and RFIRST
  task automatic expect_result(input string name, input int first);
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [31:0] value;
    next_record(name, 400000, beats, status);
    if (status[15:0] !== TAG) h.fail($sformatf("%s has tag 0x%04x", name, status[15:0]));
    if (status[20] !== 1'b1) h.fail($sformatf("%s lacks the recovery flag", name));
    if (status[19:16] !== 4'd0) h.fail($sformatf("%s has status %0d", name, status[19:16]));
    if (status[63:48] !== 16'd0) h.fail($sformatf("%s has energy %0d", name, status[63:48]));
    if (beats.size() != DATA_BEATS) h.fail($sformatf("%s has %0d data beats", name, beats.size()));
    foreach (beats[k]) begin
      if (beats[k] !== data[k]) begin
        h.fail($sformatf("%s data beat %0d is 0x%016x, expected 0x%016x", name, k, beats[k], data[k]
               ));
      end
    end

    // Wait for the slot to leave RESULT, then compare the latest job's fields
    h.wait_cycles(4);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_ok(SLOT0 + RFIRST, value);
    if (value[3:0] != 4'(first) || value[7:4] != 4'd0 || value[15:8] != status[31:24]
        || value[18:16] != status[23:21] || value[19] != 1'b1) begin
      h.fail($sformatf("RFIRST 0x%08x after %s, status beat 0x%016x", value, name, status));
    end
  endtask

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [127:0] row;
    logic [31:0] value;
    logic [3*128-1:0] fir;
    logic [3:0] last;
    int line_status;

    wait (active);
    h.watchdog_limit = 3000000;
    h.reset(8);
    rt.program_set(SET_STARVED, 1.5, SCRAMBLER);

    // Starve the line decode of its set
    row = '0;
    row[7:0] = 8'(LINE_ITER_LIMIT);
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'(rt.SECTOR_TIME);
    row[59:44] = 16'(rt.COMMIT_TIME);
    row[75:60] = 16'(rt.GLOBAL_COST);
    rt.zone_write(SET_STARVED, 25, row);
    rt.load("code_23x152");

    // Check the empty region and its unmapped words
    h.note("rec_redecode: empty slots");
    h.read_expect(SLOT0 + RERROR, '0);
    h.read_expect(SLOT0 + RSTATUS, '0);
    h.read_expect(SLOT0 + RFIRST, '0);
    h.read_expect(SLOT1 + RSTATUS, '0);
    h.read_err(SLOT0 + RCMD);
    h.read_err(SLOT0 + 16'h20);
    h.read_err(16'h1200);
    h.write_err(SLOT0 + RSTATUS, '0);
    h.write_err(SLOT0 + RLIMITS, 32'h14, 4'h3);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_EMPTY);
    command(SLOT0, CMD_RELEASE, ERR_EMPTY);

    // Check the settings registers
    h.write_ok(SLOT0 + RERASE, 32'hFFFF_FFFF);
    h.read_expect(SLOT0 + RERASE, 32'h3);
    h.write_ok(SLOT0 + RWINDOW, 32'h1234_5678);
    h.read_expect(SLOT0 + RWINDOW, 32'h1234_5678);
    h.write_ok(SLOT0 + RTARGET, 32'hFFFF_A5C3);
    h.read_expect(SLOT0 + RTARGET, 32'h0000_A5C3);
    h.write_ok(SLOT0 + RTAP + 16'h7C, 32'hFFFF_FABC);
    h.read_expect(SLOT0 + RTAP + 16'h7C, 32'h0000_0ABC);
    h.write_ok(SLOT0 + RERASE, '0);
    h.write_ok(SLOT0 + RWINDOW, '0);
    h.write_ok(SLOT0 + RTARGET, '0);
    h.write_ok(SLOT0 + RTAP + 16'h7C, '0);

    // Write and read the sector on the starved set
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("starved", SET_STARVED, TAG, data);
    rt.render(
        "starved", $sformatf(
        "--bits-file %s/starved.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL));
    rt.play("starved", SET_STARVED, TAG, 0);
    next_record("line", 200000, beats, status);
    line_status = int'(status[19:16]);
    if (status[15:0] !== TAG || status[20] !== 1'b0)
      h.fail($sformatf("line record status beat 0x%016x", status));
    if (line_status == 0) h.fail("the starved line decode passed, so the test shows nothing");
    if (beats.size() != DATA_BEATS) h.fail("the failed line record lacks its data beats");

    // The buffer is held in slot 0 with the line status
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});
    h.read_expect(SLOT0 + RFIRST, 32'(line_status));
    h.read_expect(SLOT1 + RSTATUS, '0);

    // A code load is refused while recovery holds a buffer, so CODE cannot occur here
    h.write_ok(ERRORS, 32'hFF);
    h.write_ok(CODE_CTRL, 32'h1);
    h.read_expect(ERRORS, 32'h8, 32'h8);
    h.read_expect(16'h0018, 32'h1, 32'h7);

    // Refuse bad operations in HELD
    command(SLOT0, 32'h0000_0800, ERR_OP);
    command(SLOT0, 32'h0000_0803, ERR_OP);
    command(SLOT1, CMD_REDECODE_LIMITS, ERR_EMPTY);

    // Re-decode with the usual iteration limit
    h.note("rec_redecode: first re-decode");
    h.write_ok(SLOT0 + RLIMITS, 32'(JOB_ITER_LIMIT));
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_BUSY);
    command(SLOT0, CMD_RELEASE, ERR_BUSY);
    command(SLOT0, 32'h0, ERR_BUSY);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_JOB)});
    expect_result("result_1", line_status);

    // Re-command the same slot
    h.note("rec_redecode: second re-decode");
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    expect_result("result_2", line_status);

    // Re-decode with every FIR tap at zero, which leaves the engine nothing to decode from
    h.note("rec_redecode: re-decode with zero taps");
    command(SLOT0, CMD_REDECODE_FIR, ERR_NONE);
    next_record("zero_taps", 400000, beats, status);
    if (status[15:0] !== TAG || status[20] !== 1'b1 || status[19:16] === 4'd0)
      h.fail($sformatf("zero-tap result status beat 0x%016x, expected a failure", status));
    if (beats.size() != ((status[19:16] == 4'd3) ? DATA_BEATS : 0))
      h.fail($sformatf("zero-tap result has %0d data beats", beats.size()));

    // A job that ended OK but fails its CRC shows OK in LAST and CRC on the stream
    last = (status[19:16] == 4'd3) ? 4'd0 : status[19:16];
    h.wait_cycles(4);
    h.read_expect(SLOT0 + RFIRST, {
                  12'd0, 1'b1, 3'(status[23:21]), status[31:24], last, 4'(line_status)});

    // Write the set's own taps and target and re-decode with all of them
    fir = {
      rt.zone_image[SET_STARVED][ZROW_FIR+2],
      rt.zone_image[SET_STARVED][ZROW_FIR+1],
      rt.zone_image[SET_STARVED][ZROW_FIR]
    };
    for (int j = 0; j < 2 * TAPS; j++) h.write_ok(SLOT0 + RTAP + 16'(4 * j), 32'(fir[12*j+:12]));
    h.write_ok(SLOT0 + RTARGET, 32'(rt.zone_image[SET_STARVED][ZROW_TARGET][15:0]));
    h.note("rec_redecode: re-decode with the set's taps and target");
    command(SLOT0, CMD_REDECODE_ALL, ERR_NONE);
    expect_result("result_3", line_status);

    // Release and check the slot is empty again
    command(SLOT0, CMD_RELEASE, ERR_NONE);
    h.wait_cycles(2);
    h.read_expect(SLOT0 + RSTATUS, '0);
    h.read_expect(SLOT0 + RFIRST, '0);
    command(SLOT0, CMD_RELEASE, ERR_EMPTY);

    h.read_expect(FORCED, '0);
    rt.expect_quiet(20000);
    h.note("rec_redecode: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_redecode_tb test_rec_redecode ();
