// Reset in the middle of a record

module rt_reset_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_reset");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam logic [63:0] SEED_PAYLOAD_RESET = 64'h52D7_0007_5E7E_0001;
  localparam int SEED_CHANNEL_RESET = 707;
  localparam int RESET_AFTER_BEATS = 100;

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] none[$];
  logic [31:0] errors;
  bit checking = 1'b0;
  int low_cycles = 0;

  // Nothing may be offered on the read stream from the second cycle of reset to the cycle it
  // rises, because the first cycle with reset low still shows the registers of the cycle before
  always @(negedge h.clk iff active) begin
    if (checking && (!h.rst_n && low_cycles >= 1 || h.rst_n && low_cycles != 0)
        && h.rs_tvalid !== 1'b0) begin
      h.fail("o_rs_tvalid high during reset");
    end
    low_cycles = h.rst_n ? 0 : low_cycles + 1;
  end

  initial begin
    int waited;
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    checking = 1'b1;
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_RESET, data);
    rt.write_sector("reset", SET_MID, 16'h5E70, data);
    rt.render(
        "reset", $sformatf(
        "--bits-file %s/reset.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL_RESET
        ));

    // Slow the stream, then reset once part of the record has left
    h.rs_ready_mode   = 2;
    h.rs_ready_period = 4;
    rt.play("reset", SET_MID, 16'h5E71, 0);
    waited = 0;
    while (h.rs_log.size() < rt.rs_taken + RESET_AFTER_BEATS) begin
      @(negedge h.clk);
      waited++;
      if (waited > 200000) h.fail("record before the reset never started");
    end
    h.note($sformatf("rt: reset after %0d beats of the record", h.rs_log.size() - rt.rs_taken));
    h.reset(8);
    rt.rs_taken = h.rs_log.size();

    // A read gate in the first cycle after reset finds no valid code
    h.gate_pulse(h.GATE_READ, 4'(SET_MID), 16'h5E72, 100);
    h.read_ok(rt.ERRORS, errors);
    if (errors[2:0] !== 3'b100)
      h.fail($sformatf("ERRORS 0x%08x, expected GATE_REFUSED alone", errors));
    h.write_ok(rt.ERRORS, errors);
    rt.expect_quiet(500);
    h.note("rt: gate after reset refused");

    // Reload and read the same sector again
    rt.load("code_23x152");
    h.rs_ready_mode = 0;
    rt.play("reset", SET_MID, 16'h5E73, 0);
    rt.expect_record("reset_again", 16'h5E73, rt.STATUS_OK, data);

    rt.expect_quiet(2000);
    h.note("rt_reset: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_reset_tb test_rt_reset ();
