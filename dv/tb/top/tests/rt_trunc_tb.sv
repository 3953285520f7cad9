// Read gate that falls inside the codeword

module rt_trunc_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_trunc");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_TRUNC = 64'h52D7_0004_7C0D_0006;
  localparam int SEED_CHANNEL_TRUNC = 606;

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] none[$];

  initial begin
    wait (active);
    h.watchdog_limit = 300000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_TRUNC, data);
    rt.write_sector("trunc", SET_MID, 16'h7001, data);
    rt.render(
        "trunc", $sformatf(
        "--bits-file %s/trunc.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL_TRUNC
        ));

    // Fall about a third of the way into the codeword
    rt.play("trunc", SET_MID, 16'h7002, 2500);
    rt.expect_record("trunc_short", 16'h7002, rt.STATUS_TRUNC, none);

    // The same sector read whole afterwards
    rt.play("trunc", SET_MID, 16'h7003, 0);
    rt.expect_record("trunc_whole", 16'h7003, rt.STATUS_OK, data);

    rt.expect_quiet(2000);
    h.note("rt_trunc: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_trunc_tb test_rt_trunc ();
