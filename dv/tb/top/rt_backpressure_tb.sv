// Read stream under TREADY backpressure

module rt_backpressure_tb;
  import mk_pkg::*;

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_BACKPRESSURE = 64'h52D7_0005_BAC4_0001;
  localparam int SEED_CHANNEL_BACKPRESSURE = 505;
  localparam int unsigned SEED_READY = 32'h7EAD_0001;

  rt_env e ();

  logic [DATA_W-1:0] data[$];

  initial begin
    e.h.watchdog_limit = 400000;
    e.h.reset(8);
    e.program_set(SET_MID, 1.5, 16'h1D2C);
    e.load("code_23x152");
    e.make_payload(SEED_PAYLOAD_BACKPRESSURE, data);
    e.write_sector("backpressure", SET_MID, 16'hB001, data);
    e.render("backpressure", $sformatf(
             "--bits-file %s/backpressure.bits --ratio 1.5 --seed %0d --tail 200",
             e.outdir,
             SEED_CHANNEL_BACKPRESSURE
             ));

    // Random TREADY, then TREADY one cycle in three
    e.h.rs_ready_seed = SEED_READY;
    e.h.rs_ready_mode = 1;
    e.play("backpressure", SET_MID, 16'hB002, 0);
    e.expect_record("backpressure_random", 16'hB002, e.STATUS_OK, data);

    e.h.rs_ready_mode   = 2;
    e.h.rs_ready_period = 3;
    e.play("backpressure", SET_MID, 16'hB003, 0);
    e.expect_record("backpressure_period", 16'hB003, e.STATUS_OK, data);

    e.expect_quiet(2000);
    e.h.note("rt_backpressure: PASS");
    $finish;
  end

endmodule
