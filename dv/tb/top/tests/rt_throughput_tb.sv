// Throughput at the fastest zone

module rt_throughput_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_throughput");
    if (active) rt.active = 1'b1;
  end

  string run_dir = "";

  initial begin
    wait (active);
    model.start_run(420000, run_dir);

    // Play every sector back to back with the read stream always ready
    fork
      model.play_run();
      model.check_records("rt_throughput", 60000);
    join
    model.read_forced();

    // Report the target first, then fail on any difference
    h.note($sformatf(
           "rt_throughput: %0d sectors, model decodes %0d within the budget, %0d of them delivered OK in order",
           model.sectors.size(), model.model_ok, model.delivered_ok));
    h.note($sformatf(
           "rt_throughput: force-ends %0d, global iterations %0d (model %0d), status mismatches %0d, field mismatches %0d",
           model.forced_count, model.rtl_globals, model.model_globals, model.status_mismatches,
           model.field_mismatches));
    if (model.forced_count != 0) h.fail("force-ends during the run");
    if (model.delivered_ok != model.model_ok) h.fail("a sector the model decodes was not delivered OK");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_throughput: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_throughput_tb test_rt_throughput ();
