// Two-reader write-read round trip

module rt_tdmr_write_read_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_write_read");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 3;
  localparam int SET_FAST = 12;
  localparam logic [15:0] SCRAMBLER_MID = 16'h2C1D;
  localparam logic [15:0] SCRAMBLER_FAST = 16'hF00B;
  localparam logic [63:0] SEED_PAYLOAD_WIDE = 64'h7D40_0001_C0DE_0023;
  localparam logic [63:0] SEED_PAYLOAD_NARROW = 64'h7D40_0002_C0DE_0017;
  localparam logic [63:0] SEED_PAYLOAD_FAST = 64'h7D40_0003_FA57_0102;
  localparam int SEED_CHANNEL_WIDE = 4301;
  localparam int SEED_CHANNEL_NARROW = 4302;
  localparam int SEED_CHANNEL_FAST = 4303;

  // Write one sector, render both readers, read it back and compare with the model
  task automatic round_trip(input string name, input string code, input int set, input real ratio,
                            input real delay, input logic [15:0] tag,
                            input logic [63:0] payload_seed, input int channel_seed);
    logic [DATA_W-1:0] data[$];
    int status;
    h.wait_cycles(50);
    rt.load(code);
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, set, tag, data);
    td.render(name, $sformatf(
              "--ratio %0.4f --reader-delay %0.5f --seed %0d --tail 200", ratio, delay, channel_seed
              ));
    td.program_delay(set, name);
    td.play(name, set, tag);
    rt.expect_record(name, tag, rt.STATUS_OK, data);
    td.check_model(name, 0, rt.last_status, 2, status);
  endtask

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 600000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, SCRAMBLER_MID);
    rt.program_set(SET_FAST, 1.02, SCRAMBLER_FAST);

    // Both codes at a ratio of 1.5, then the wide code at 1.02 with reader 1 ahead
    round_trip("wide_r150", "code_23x152", SET_MID, 1.5, 1.25, 16'h7D01, SEED_PAYLOAD_WIDE,
               SEED_CHANNEL_WIDE);
    round_trip("narrow_r150", "code_17x152", SET_MID, 1.5, 2.5, 16'h7D02, SEED_PAYLOAD_NARROW,
               SEED_CHANNEL_NARROW);
    round_trip("wide_r102", "code_23x152", SET_FAST, 1.02, -0.75, 16'h7D03, SEED_PAYLOAD_FAST,
               SEED_CHANNEL_FAST);

    rt.expect_quiet(2000);
    h.note($sformatf("rt_tdmr_write_read: %0d records equal to the model", td.model_checks));
    h.note("rt_tdmr_write_read: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_write_read_tb test_rt_tdmr_write_read ();
