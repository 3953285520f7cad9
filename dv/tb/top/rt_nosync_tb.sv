// Read gates without a sync mark

module rt_nosync_tb;
  import mk_pkg::*;

  localparam int SET_MID = 6;
  localparam int SEED_CHANNEL_PREAMBLE = 9601;
  localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'h52D7_000A_AF7E_0001;
  localparam int SEED_CHANNEL_AFTER = 9602;

  rt_env e ();

  logic [DATA_W-1:0] none[$];
  logic [DATA_W-1:0] data[$];

  initial begin
    e.h.watchdog_limit = 200000;
    e.h.reset(8);
    e.program_set(SET_MID, 1.5, 16'h1D2C);
    e.load("code_23x152");

    // Preamble through both windows
    e.render("preamble", $sformatf(
             "--ratio 1.5 --pre-bits 5000 --bits 2000 --seed %0d --tail 40", SEED_CHANNEL_PREAMBLE
             ));
    e.play("preamble", SET_MID, 16'h5E01, 300);
    e.expect_record("preamble_window", 16'h5E01, e.STATUS_NOSYNC, none, 20000);

    // Gate that falls before the window opens
    e.play("preamble", SET_MID, 16'h5E02, 20);
    e.expect_record("preamble_short", 16'h5E02, e.STATUS_NOSYNC, none, 20000);

    // A written sector read after both
    e.make_payload(SEED_PAYLOAD_AFTER, data);
    e.write_sector("after", SET_MID, 16'h5E03, data);
    e.render(
        "after", $sformatf(
        "--bits-file %s/after.bits --ratio 1.5 --seed %0d --tail 200", e.outdir, SEED_CHANNEL_AFTER
        ));
    e.play("after", SET_MID, 16'h5E04, 0);
    e.expect_record("after", 16'h5E04, e.STATUS_OK, data);

    e.expect_quiet(2000);
    e.h.note("rt_nosync: PASS");
    $finish;
  end

endmodule
