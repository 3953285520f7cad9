// Adaptation from mistuned taps and flat predictors, sector by sector against the model

module rt_adapt_converge_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_adapt_converge");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_BOTH = 32'h3;
  localparam int SET = 0;

  // Write-backs land within this many cycles of the gate's fall
  localparam int SETTLE = 700;

  string run_dir = "";
  int row_mismatches = 0;
  int rows_checked = 0;

  `include "adapt_follow.svh"

  initial begin
    int first_energy;
    int last_energy;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // The run must show adaptation at work, or it checks nothing
    energy_span(first_energy, last_energy);
    if (model.writebacks.size() == 0 || first_energy < 0 || last_energy >= first_energy)
      h.fail($sformatf(
             "rt_adapt_converge: the model shows no convergence (energy %0d to %0d, %0d rows)",
             first_energy,
             last_energy,
             model.writebacks.size()
             ));

    fork
      model.play_run();
      follow_gates("rt_adapt_converge", SET, SETTLE, ADAPT_CTRL, ADAPT_BOTH, row_mismatches,
                   rows_checked);
      model.check_records("rt_adapt_converge", 60000);
    join
    judge_run("rt_adapt_converge", row_mismatches, rows_checked);
    rt.expect_quiet(2000);
    h.note("rt_adapt_converge: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_converge_tb test_rt_adapt_converge ();
