// Read gate that falls inside the codeword

module rt_trunc_tb;
  import mk_pkg::*;

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_TRUNC = 64'h52D7_0004_7C0D_0006;
  localparam int SEED_CHANNEL_TRUNC = 606;

  rt_env e ();

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] none[$];

  initial begin
    e.h.watchdog_limit = 300000;
    e.h.reset(8);
    e.program_set(SET_MID, 1.5, 16'h1D2C);
    e.load("code_23x152");
    e.make_payload(SEED_PAYLOAD_TRUNC, data);
    e.write_sector("trunc", SET_MID, 16'h7001, data);
    e.render(
        "trunc", $sformatf(
        "--bits-file %s/trunc.bits --ratio 1.5 --seed %0d --tail 200", e.outdir, SEED_CHANNEL_TRUNC
        ));

    // Fall about a third of the way into the codeword
    e.play("trunc", SET_MID, 16'h7002, 2500);
    e.expect_record("trunc_short", 16'h7002, e.STATUS_TRUNC, none);

    // The same sector read whole afterwards
    e.play("trunc", SET_MID, 16'h7003, 0);
    e.expect_record("trunc_whole", 16'h7003, e.STATUS_OK, data);

    e.expect_quiet(2000);
    e.h.note("rt_trunc: PASS");
    $finish;
  end

endmodule
