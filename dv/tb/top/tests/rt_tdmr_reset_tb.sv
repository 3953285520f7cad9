// Two-reader reset in the middle of a sector

module rt_tdmr_reset_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_reset");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 7;
  localparam logic [63:0] SEED_PAYLOAD_RESET = 64'h7D40_0007_5E7E_0001;
  localparam int SEED_CHANNEL_RESET = 4307;

  // Reset this many cycles after the read gate rises, inside the codeword at a ratio of 1.5
  localparam int RESET_AFTER_CYCLES = 3000;

  logic [DATA_W-1:0] data[$];
  logic [31:0] errors;
  int status;
  bit checking = 1'b0;
  int low_cycles = 0;

  // Nothing may be offered on the read stream from the second cycle of reset to the cycle it rises
  always @(negedge h.clk iff active) begin
    if (checking && (!h.rst_n && low_cycles >= 1 || h.rst_n && low_cycles != 0)
        && h.rs_tvalid !== 1'b0) begin
      h.fail("o_rs_tvalid high during reset");
    end
    low_cycles = h.rst_n ? 0 : low_cycles + 1;
  end

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 400000;
    h.reset(8);
    checking = 1'b1;
    rt.program_set(SET_MID, 1.5, 16'h2C1D);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_RESET, data);
    rt.write_sector("reset", SET_MID, 16'h5E70, data);
    td.render("reset", $sformatf(
              "--ratio 1.5 --reader-delay 1.25 --seed %0d --tail 200", SEED_CHANNEL_RESET));
    td.program_delay(SET_MID, "reset");

    // Reset while the line pass runs, the gate and both readers' words going on through it
    fork
      begin
        wait (h.rd_gate);
        repeat (RESET_AFTER_CYCLES) @(posedge h.clk);
        h.note("tdmr: reset inside the codeword");
        h.reset(8);
      end
    join_none
    td.play("reset", SET_MID, 16'h5E71);

    // The gate still high after reset rises again and is refused, because the code is invalid
    h.read_ok(rt.ERRORS, errors);
    if (errors[2:0] !== 3'b100)
      h.fail($sformatf("ERRORS 0x%08x, expected GATE_REFUSED alone", errors));
    h.write_ok(rt.ERRORS, errors);
    rt.rs_taken = h.rs_log.size();
    rt.expect_quiet(2000);
    h.note("tdmr: no record after the reset");

    // Reload the code and read the sector again on the rows kept through reset
    rt.load("code_23x152");
    td.play("reset", SET_MID, 16'h5E72);
    rt.expect_record("reset_again", 16'h5E72, rt.STATUS_OK, data);
    td.check_model("reset", 0, rt.last_status, 2, status);

    rt.expect_quiet(2000);
    h.note("rt_tdmr_reset: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_reset_tb test_rt_tdmr_reset ();
