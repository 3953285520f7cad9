// Read stream under TREADY backpressure

module rt_backpressure_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_backpressure");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_BACKPRESSURE = 64'h52D7_0005_BAC4_0001;
  localparam int SEED_CHANNEL_BACKPRESSURE = 505;
  localparam int unsigned SEED_READY = 32'h7EAD_0001;

  logic [DATA_W-1:0] data[$];

  initial begin
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_BACKPRESSURE, data);
    rt.write_sector("backpressure", SET_MID, 16'hB001, data);
    rt.render("backpressure", $sformatf(
              "--bits-file %s/backpressure.bits --ratio 1.5 --seed %0d --tail 200",
              rt.outdir,
              SEED_CHANNEL_BACKPRESSURE
              ));

    // Random TREADY, then TREADY one cycle in three
    h.rs_ready_seed = SEED_READY;
    h.rs_ready_mode = 1;
    rt.play("backpressure", SET_MID, 16'hB002, 0);
    rt.expect_record("backpressure_random", 16'hB002, rt.STATUS_OK, data);

    h.rs_ready_mode   = 2;
    h.rs_ready_period = 3;
    rt.play("backpressure", SET_MID, 16'hB003, 0);
    rt.expect_record("backpressure_period", 16'hB003, rt.STATUS_OK, data);

    rt.expect_quiet(2000);
    h.note("rt_backpressure: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_backpressure_tb test_rt_backpressure ();
