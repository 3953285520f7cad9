// Write-read round trip through the top

module rt_write_read_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_write_read");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam int SET_FAST = 11;
  localparam logic [15:0] SCRAMBLER_MID = 16'h1D2C;
  localparam logic [15:0] SCRAMBLER_FAST = 16'hB00F;
  localparam logic [63:0] SEED_PAYLOAD_WIDE = 64'h52D7_0001_C0DE_0023;
  localparam logic [63:0] SEED_PAYLOAD_NARROW = 64'h52D7_0002_C0DE_0017;
  localparam logic [63:0] SEED_PAYLOAD_FAST = 64'h52D7_0003_FA57_0102;
  localparam int SEED_CHANNEL_WIDE = 2301;
  localparam int SEED_CHANNEL_NARROW = 1701;
  localparam int SEED_CHANNEL_FAST = 10201;

  // Write one sector, render it and read it back
  task automatic round_trip(input string name, input string code, input int set, input real ratio,
                            input logic [15:0] tag, input logic [63:0] payload_seed,
                            input int channel_seed);
    logic [DATA_W-1:0] data[$];
    h.wait_cycles(50);
    rt.load(code);
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, set, tag, data);
    rt.render(name, $sformatf(
              "--bits-file %s/%s.bits --ratio %0.4f --seed %0d --tail 200",
              rt.outdir,
              name,
              ratio,
              channel_seed
              ));
    rt.play(name, set, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);
  endtask

  initial begin
    wait (active);
    h.watchdog_limit = 600000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, SCRAMBLER_MID);
    rt.program_set(SET_FAST, 1.02, SCRAMBLER_FAST);

    // Both codes at a ratio of 1.5, then the wide code at 1.02
    round_trip("wide_r150", "code_23x152", SET_MID, 1.5, 16'h2301, SEED_PAYLOAD_WIDE,
               SEED_CHANNEL_WIDE);
    round_trip("narrow_r150", "code_17x152", SET_MID, 1.5, 16'h1702, SEED_PAYLOAD_NARROW,
               SEED_CHANNEL_NARROW);
    round_trip("wide_r102", "code_23x152", SET_FAST, 1.02, 16'h2303, SEED_PAYLOAD_FAST,
               SEED_CHANNEL_FAST);

    rt.expect_quiet(2000);
    h.note("rt_write_read: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_write_read_tb test_rt_write_read ();
