// Reset in the middle of a recovery job

module rec_reset_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rec_reset");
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
  localparam logic [APB_ADDR_W-1:0] RTARGET = 16'h1C;
  localparam logic [APB_ADDR_W-1:0] FORCED = 16'h0034;

  // Commands and outcomes
  localparam logic [31:0] CMD_REDECODE_LIMITS = 32'h0000_0801;
  localparam logic [31:0] CMD_RELEASE = 32'h0000_0002;
  localparam int ERR_NONE = 0;
  localparam int ERR_EMPTY = 1;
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
           "rec_reset: record %s, tag 0x%04x, status %0d, recovery %0b, %0d data beats, %0d iterations",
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

  initial begin
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    logic [127:0] row;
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

    // Fail a sector at the line and hold it
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("starved", SET_STARVED, TAG, data);
    rt.render(
        "starved", $sformatf(
        "--bits-file %s/starved.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL));
    rt.play("starved", SET_STARVED, TAG, 0);
    next_record("line", 200000, beats, status);
    line_status = int'(status[19:16]);
    if (line_status == 0) h.fail("the starved line decode passed, so the test shows nothing");
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_HELD)});

    // Start a re-decode and reset while the engine runs it
    h.write_ok(SLOT0 + RLIMITS, 32'(JOB_ITER_LIMIT));
    h.write_ok(SLOT0 + RTARGET, 32'h0000_1234);
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    h.wait_cycles(2000);
    h.read_expect(SLOT0 + RSTATUS, {TAG, 13'd0, 3'(STATE_JOB)});
    if (h.rs_log.size() != rt.rs_taken) h.fail("the job ended before the reset");
    h.note("rec_reset: reset in mid-job");
    h.reset(8);

    // Access the region in the first cycle after reset, then check every slot field is cleared
    h.read_expect(SLOT0 + RSTATUS, '0);
    h.read_expect(SLOT0 + RFIRST, '0);
    h.read_expect(SLOT0 + RERROR, '0);
    h.read_expect(SLOT0 + RLIMITS, '0);
    h.read_expect(SLOT0 + RTARGET, '0);
    h.read_expect(SLOT1 + RSTATUS, '0);
    h.read_expect(16'h003C, '0);
    command(SLOT0, CMD_RELEASE, ERR_EMPTY);

    // The aborted job leaves nothing on the stream
    rt.expect_quiet(20000);

    // Recovery holds the next failed sector again after the reset
    h.note("rec_reset: second failure after reset");
    rt.load("code_23x152");
    rt.play("starved", SET_STARVED, TAG + 1'b1, 0);
    next_record("line_again", 200000, beats, status);
    if (status[19:16] == 4'd0) h.fail("the starved line decode passed after the reset");
    h.wait_cycles(10);
    h.read_expect(SLOT0 + RSTATUS, {TAG + 1'b1, 13'd0, 3'(STATE_HELD)});
    h.read_expect(SLOT0 + RFIRST, 32'(status[19:16]));
    h.write_ok(SLOT0 + RLIMITS, 32'(JOB_ITER_LIMIT));
    command(SLOT0, CMD_REDECODE_LIMITS, ERR_NONE);
    next_record("result", 400000, beats, status);
    if (status[15:0] !== TAG + 1'b1 || status[20] !== 1'b1 || status[19:16] !== 4'd0)
      h.fail($sformatf("result status beat 0x%016x", status));
    if (beats.size() != DATA_BEATS) h.fail("the result lacks its data beats");
    foreach (beats[k])
    if (beats[k] !== data[k]) h.fail($sformatf("result data beat %0d differs", k));
    h.read_expect(FORCED, '0);
    rt.expect_quiet(20000);
    h.note("rec_reset: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rec_reset_tb test_rec_reset ();
