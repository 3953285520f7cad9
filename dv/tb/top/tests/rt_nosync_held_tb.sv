// Status-only record under a held read stream

module rt_nosync_held_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_nosync_held");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_MID = 6;
  localparam int SEED_CHANNEL_PREAMBLE = 9611;
  localparam int HOLD_PERIOD = 1 << 30;
  localparam int HOLD_AFTER_GATE = 2000;

  logic [DATA_W-1:0] none[$];

  // Cycles in which the record's status beat waits on TREADY
  int stalled = 0;

  always @(negedge h.clk iff active) begin
    if (h.rst_n === 1'b1 && h.rs_tvalid === 1'b1 && h.rs_tready !== 1'b1) stalled++;
  end

  initial begin
    wait (active);
    h.watchdog_limit = 200000;
    h.reset(8);
    rt.program_set(SET_MID, 1.5, 16'h1D2C);
    rt.load("code_23x152");
    rt.render("preamble", $sformatf(
              "--ratio 1.5 --pre-bits 5000 --bits 2000 --seed %0d --tail 40", SEED_CHANNEL_PREAMBLE
              ));

    // Hold TREADY low through the gate and well past it, then release it
    h.rs_ready_period = HOLD_PERIOD;
    h.rs_ready_mode = 2;
    rt.play("preamble", SET_MID, 16'h5E11, 300);
    h.wait_cycles(HOLD_AFTER_GATE);
    if (h.rs_log.size() != rt.rs_taken) h.fail("a beat was taken while TREADY was low");
    if (stalled == 0) h.fail("the status beat was not offered while TREADY was low");
    h.note($sformatf("rt_nosync_held: status beat offered for %0d cycles under a low TREADY", stalled));
    h.rs_ready_mode = 0;
    rt.expect_record("preamble_held", 16'h5E11, rt.STATUS_NOSYNC, none, 20000);

    rt.expect_quiet(2000);
    h.note("rt_nosync_held: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_nosync_held_tb test_rt_nosync_held ();
