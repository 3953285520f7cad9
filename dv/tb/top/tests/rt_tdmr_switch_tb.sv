// Two-reader zone switch between back-to-back gates

module rt_tdmr_switch_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_switch");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 5;
  localparam int SET_FAST = 10;
  localparam logic [63:0] SEED_PAYLOAD_SWITCH = 64'h7D40_0005_5A17_0001;
  localparam int SEED_CHANNEL_SWITCH = 4305;

  logic [DATA_W-1:0] data[$];
  int status;

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h2C1D);
    rt.program_set(SET_FAST, 1.02, 16'h2C1D);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_SWITCH, data);
    rt.write_sector("switch", SET_MID, 16'h5A10, data);

    // Read it at 1.5 and then at 1.02, each gate with its own reader delay, 80 cycles apart
    td.render("switch", $sformatf(
              "--ratio 1.5 --reader-delay 1.5 --next-ratio 1.02 --next-reader-delay -1.0 --gap 80 --seed %0d --tail 200",
              SEED_CHANNEL_SWITCH
              ));
    td.program_delay(SET_MID, "switch", 0);
    td.program_delay(SET_FAST, "switch", 1);
    td.play("switch", SET_MID, 16'h5A11, 24, 16'h5A12, 1'b1, SET_FAST);
    rt.expect_record("switch_first", 16'h5A11, rt.STATUS_OK, data);
    td.check_model("switch", 0, rt.last_status, 2, status);
    rt.expect_record("switch_second", 16'h5A12, rt.STATUS_OK, data);
    td.check_model("switch", 1, rt.last_status, 2, status);

    rt.expect_quiet(2000);
    h.note("rt_tdmr_switch: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_switch_tb test_rt_tdmr_switch ();
