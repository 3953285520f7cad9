// Read gates without a sync mark

module rt_nosync_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_nosync");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam int SEED_CHANNEL_PREAMBLE = 9601;
  localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'h52D7_000A_AF7E_0001;
  localparam int SEED_CHANNEL_AFTER = 9602;

  logic [DATA_W-1:0] none[$];
  logic [DATA_W-1:0] data[$];

  initial begin
    wait (active);
    h.watchdog_limit = 200000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");

    // Preamble through both windows
    rt.render("preamble", $sformatf(
              "--ratio 1.5 --pre-bits 5000 --bits 2000 --seed %0d --tail 40", SEED_CHANNEL_PREAMBLE
              ));
    rt.play("preamble", SET_MID, 16'h5E01, 300);
    rt.expect_record("preamble_window", 16'h5E01, rt.STATUS_NOSYNC, none, 20000);

    // Gate that falls before the window opens
    rt.play("preamble", SET_MID, 16'h5E02, 20);
    rt.expect_record("preamble_short", 16'h5E02, rt.STATUS_NOSYNC, none, 20000);

    // A written sector read after both
    rt.make_payload(SEED_PAYLOAD_AFTER, data);
    rt.write_sector("after", SET_MID, 16'h5E03, data);
    rt.render(
        "after", $sformatf(
        "--bits-file %s/after.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL_AFTER
        ));
    rt.play("after", SET_MID, 16'h5E04, 0);
    rt.expect_record("after", 16'h5E04, rt.STATUS_OK, data);

    rt.expect_quiet(2000);
    h.note("rt_nosync: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_nosync_tb test_rt_nosync ();
