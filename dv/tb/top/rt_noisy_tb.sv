// Round trip with first-pass errors

module rt_noisy_tb;
  import mk_pkg::*;

  localparam int SET_MID = 6;
  localparam logic [15:0] SCRAMBLER_MID = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD_WIDE = 64'h52D7_0008_0E15_0023;
  localparam logic [63:0] SEED_PAYLOAD_NARROW = 64'h52D7_0009_0E15_0017;
  localparam int SEED_CHANNEL_WIDE = 2323;
  localparam int SEED_CHANNEL_NARROW = 1717;

  rt_env e ();

  // Write, render at the test's SNR and read back, expecting the decoder to correct bits
  task automatic round_trip(input string name, input string code, input logic [15:0] tag,
                            input logic [63:0] payload_seed, input int channel_seed);
    logic [DATA_W-1:0] data[$];
    e.h.wait_cycles(50);
    e.load(code);
    e.make_payload(payload_seed, data);
    e.write_sector(name, SET_MID, tag, data);
    e.render(
        name, $sformatf(
        "--bits-file %s/%s.bits --ratio 1.5 --seed %0d --tail 200", e.outdir, name, channel_seed));
    e.play(name, SET_MID, tag, 0);
    e.expect_record(name, tag, e.STATUS_OK, data);

    // A sector without first-pass errors would not exercise the decoder
    if (e.last_status[47:32] == '0) e.h.fail($sformatf("sector %s had no corrected bits", name));
  endtask

  initial begin
    e.h.watchdog_limit = 400000;
    e.h.reset(8);
    e.program_set(SET_MID, 1.5, SCRAMBLER_MID);
    round_trip("noisy_wide", "code_23x152", 16'h0E23, SEED_PAYLOAD_WIDE, SEED_CHANNEL_WIDE);
    round_trip("noisy_narrow", "code_17x152", 16'h0E17, SEED_PAYLOAD_NARROW, SEED_CHANNEL_NARROW);
    e.expect_quiet(2000);
    e.h.note("rt_noisy: PASS");
    $finish;
  end

endmodule
