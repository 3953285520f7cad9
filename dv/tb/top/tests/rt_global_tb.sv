// Round trip through global iterations

module rt_global_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_global");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 5;
  localparam logic [15:0] SCRAMBLER_MID = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD_WIDE = 64'h52D7_0008_0E15_0023;
  localparam logic [63:0] SEED_PAYLOAD_NARROW = 64'h52D7_0009_0E15_0017;
  localparam int SEED_CHANNEL_WIDE = 2323;
  localparam int SEED_CHANNEL_NARROW = 1717;
  localparam int GLOBAL_LIMIT = 7;

  // Allow one LDPC iteration per decoder run and every global iteration the limit gives
  task automatic program_back_end(input int set);
    logic [127:0] row;
    row = '0;
    row[7:0] = 8'd1;
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'(rt.SECTOR_TIME);
    row[59:44] = 16'(rt.COMMIT_TIME);
    row[75:60] = 16'd1;
    row[78:76] = 3'(GLOBAL_LIMIT);
    rt.zone_write(set, ZROW_BACK + 1, row);
  endtask

  // Write, render with first-pass errors and read back through at least one global iteration
  task automatic round_trip(input string name, input string code, input logic [15:0] tag,
                            input logic [63:0] payload_seed, input int channel_seed);
    logic [DATA_W-1:0] data[$];
    int globals;
    int iterations;
    h.wait_cycles(50);
    rt.load(code);
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, SET_MID, tag, data);
    rt.render(
        name, $sformatf(
        "--bits-file %s/%s.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, name, channel_seed));
    rt.play(name, SET_MID, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);

    // A first run that corrects bits flips signs, so it cannot meet the stop rule in one iteration
    globals = int'(rt.last_status[23:21]);
    iterations = int'(rt.last_status[31:24]);
    if (rt.last_status[47:32] == '0) h.fail($sformatf("sector %s had no corrected bits", name));
    if (globals == 0) h.fail($sformatf("sector %s decoded without a global iteration", name));
    if (iterations != globals + 1)
      h.fail($sformatf("sector %s reports %0d iterations for %0d runs", name, iterations,
                       globals + 1));
    h.note($sformatf("rt_global: sector %s decoded after %0d global iterations", name, globals));
  endtask

  initial begin
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, SCRAMBLER_MID);
    program_back_end(SET_MID);
    round_trip("global_wide", "code_23x152", 16'h0C23, SEED_PAYLOAD_WIDE, SEED_CHANNEL_WIDE);
    round_trip("global_narrow", "code_17x152", 16'h0C17, SEED_PAYLOAD_NARROW, SEED_CHANNEL_NARROW);
    rt.expect_quiet(2000);
    h.note("rt_global: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_global_tb test_rt_global ();
