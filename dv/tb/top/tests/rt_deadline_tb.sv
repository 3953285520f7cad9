// Hard sectors ended at their deadlines

module rt_deadline_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_deadline");
    if (active) rt.active = 1'b1;
  end

  string run_dir = "";

  initial begin
    int deadlines;
    wait (active);
    model.start_run(400000, run_dir);

    fork
      model.play_run();
      model.check_records("rt_deadline", 80000);
    join
    model.read_forced();

    // Every sector the model ends at its deadline must come out failed
    deadlines = 0;
    foreach (model.sectors[i]) deadlines += model.sectors[i].status == model.STATUS_DEADLINE;
    h.note($sformatf(
           "rt_deadline: %0d sectors, %0d ended at the deadline by the model, force-ends %0d, status mismatches %0d",
           model.sectors.size(), deadlines, model.forced_count, model.status_mismatches));
    if (deadlines == 0) h.fail("the model ends no sector at its deadline, so the run shows nothing");
    if (model.forced_count != 0) h.fail("force-ends while the controller reads");
    if (model.status_mismatches != 0) h.fail("statuses differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_deadline: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_deadline_tb test_rt_deadline ();
