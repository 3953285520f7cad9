// Reset in the middle of a record

module rt_reset_tb;
  import mk_pkg::*;

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_RESET = 64'h52D7_0007_5E7E_0001;
  localparam int SEED_CHANNEL_RESET = 707;
  localparam int RESET_AFTER_BEATS = 100;

  rt_env e ();

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] none[$];
  logic [31:0] errors;
  bit checking = 1'b0;
  int low_cycles = 0;

  // Nothing may be offered on the read stream from the second cycle of reset to the cycle it
  // rises, because the first cycle with reset low still shows the registers of the cycle before
  always @(negedge e.h.clk) begin
    if (checking && (!e.h.rst_n && low_cycles >= 1 || e.h.rst_n && low_cycles != 0)
        && e.h.rs_tvalid !== 1'b0) begin
      e.h.fail("o_rs_tvalid high during reset");
    end
    low_cycles = e.h.rst_n ? 0 : low_cycles + 1;
  end

  initial begin
    int waited;
    e.h.watchdog_limit = 400000;
    e.h.reset(8);
    checking = 1'b1;
    e.program_set(SET_MID, 1.5, 16'h1D2C);
    e.load("code_23x152");
    e.make_payload(SEED_PAYLOAD_RESET, data);
    e.write_sector("reset", SET_MID, 16'h5E70, data);
    e.render(
        "reset", $sformatf(
        "--bits-file %s/reset.bits --ratio 1.5 --seed %0d --tail 200", e.outdir, SEED_CHANNEL_RESET
        ));

    // Slow the stream, then reset once part of the record has left
    e.h.rs_ready_mode   = 2;
    e.h.rs_ready_period = 4;
    e.play("reset", SET_MID, 16'h5E71, 0);
    waited = 0;
    while (e.h.rs_log.size() < e.rs_taken + RESET_AFTER_BEATS) begin
      @(negedge e.h.clk);
      waited++;
      if (waited > 200000) e.h.fail("record before the reset never started");
    end
    e.h.note($sformatf("rt: reset after %0d beats of the record", e.h.rs_log.size() - e.rs_taken));
    e.h.reset(8);
    e.rs_taken = e.h.rs_log.size();

    // A read gate in the first cycle after reset finds no valid code
    e.h.gate_pulse(e.h.GATE_READ, 4'(SET_MID), 16'h5E72, 100);
    e.h.read_ok(e.ERRORS, errors);
    if (errors[2:0] !== 3'b100)
      e.h.fail($sformatf("ERRORS 0x%08x, expected GATE_REFUSED alone", errors));
    e.h.write_ok(e.ERRORS, errors);
    e.expect_quiet(500);
    e.h.note("rt: gate after reset refused");

    // Reload and read the same sector again
    e.load("code_23x152");
    e.h.rs_ready_mode = 0;
    e.play("reset", SET_MID, 16'h5E73, 0);
    e.expect_record("reset_again", 16'h5E73, e.STATUS_OK, data);

    e.expect_quiet(2000);
    e.h.note("rt_reset: PASS");
    $finish;
  end

endmodule
