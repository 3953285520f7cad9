// Round trip with first-pass errors

module rt_noisy_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_noisy");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam logic [15:0] SCRAMBLER_MID = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD_WIDE = 64'h52D7_0008_0E15_0023;
  localparam logic [63:0] SEED_PAYLOAD_NARROW = 64'h52D7_0009_0E15_0017;
  localparam int SEED_CHANNEL_WIDE = 2323;
  localparam int SEED_CHANNEL_NARROW = 1717;

  // Write, render at the test's SNR and read back, expecting the decoder to correct bits
  task automatic round_trip(input string name, input string code, input logic [15:0] tag,
                            input logic [63:0] payload_seed, input int channel_seed);
    logic [DATA_W-1:0] data[$];
    h.wait_cycles(50);
    rt.load(code);
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, SET_MID, tag, data);
    rt.render(
        name, $sformatf(
        "--bits-file %s/%s.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, name, channel_seed));
    rt.play(name, SET_MID, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);

    // A sector without first-pass errors would not exercise the decoder
    if (rt.last_status[47:32] == '0) h.fail($sformatf("sector %s had no corrected bits", name));
  endtask

  initial begin
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, SCRAMBLER_MID);
    round_trip("noisy_wide", "code_23x152", 16'h0E23, SEED_PAYLOAD_WIDE, SEED_CHANNEL_WIDE);
    round_trip("noisy_narrow", "code_17x152", 16'h0E17, SEED_PAYLOAD_NARROW, SEED_CHANNEL_NARROW);
    rt.expect_quiet(2000);
    h.note("rt_noisy: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_noisy_tb test_rt_noisy ();
