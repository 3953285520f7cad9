// Back-to-back read gates

module rt_b2b_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_b2b");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam int SET_FAST = 11;
  localparam int SEED_CHANNEL_SWITCH = 2203;
  localparam logic [63:0] SEED_PAYLOAD_B2B = 64'h52D7_0006_B2B0_0001;
  localparam int SEED_CHANNEL_B2B = 2202;

  logic [DATA_W-1:0] data[$];

  initial begin
    wait (active);
    h.watchdog_limit = 300000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_B2B, data);
    rt.write_sector("b2b", SET_MID, 16'hB2B0, data);

    // Render the sector twice, the second gate 80 cycles after the first one's bits end
    rt.render("b2b", $sformatf(
              "--bits-file %s/b2b.bits --ratio 1.5 --next-ratio 1.5 --gap 80 --seed %0d --tail 200",
              rt.outdir,
              SEED_CHANNEL_B2B
              ));
    rt.play("b2b", SET_MID, 16'hB2B1, 0, 24, 16'hB2B2, 1'b1);
    rt.expect_record("b2b_first", 16'hB2B1, rt.STATUS_OK, data);
    rt.expect_record("b2b_second", 16'hB2B2, rt.STATUS_OK, data);

    // Switch from the set at 1.5 to the set at 1.02 between the gates
    rt.program_set(SET_FAST, 1.02, 16'h1D2C);
    rt.render("switch", $sformatf(
              "--bits-file %s/b2b.bits --ratio 1.5 --next-ratio 1.02 --gap 80 --seed %0d --tail 200",
              rt.outdir,
              SEED_CHANNEL_SWITCH
              ));
    rt.play("switch", SET_MID, 16'hB2B3, 0, 24, 16'hB2B4, 1'b1, SET_FAST);
    rt.expect_record("switch_first", 16'hB2B3, rt.STATUS_OK, data);
    rt.expect_record("switch_second", 16'hB2B4, rt.STATUS_OK, data);

    rt.expect_quiet(2000);
    h.note("rt_b2b: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_b2b_tb test_rt_b2b ();
