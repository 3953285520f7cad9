// Hard sectors under a global limit of three

module rt_global_limit_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_global_limit");
    if (active) rt.active = 1'b1;
  end

  localparam int GLOBAL_LIMIT = 3;

  string run_dir = "";

  initial begin
    int at_limit;
    wait (active);
    model.start_run(300000, run_dir);

    fork
      model.play_run();
      model.check_records("rt_global_limit", 80000);
    join
    model.read_forced();

    // Count the sectors that the model runs up to the limit
    at_limit = 0;
    foreach (model.sectors[i]) at_limit += model.sectors[i].globals >= GLOBAL_LIMIT;
    h.note($sformatf(
           "rt_global_limit: %0d sectors, %0d at the global limit in the model, global iterations %0d (model %0d)",
           model.sectors.size(), at_limit, model.rtl_globals, model.model_globals));
    h.note($sformatf("rt_global_limit: force-ends %0d, status mismatches %0d, field mismatches %0d",
                     model.forced_count, model.status_mismatches, model.field_mismatches));
    if (at_limit == 0) h.fail("the model runs no sector up to the limit, so the run shows nothing");
    if (model.forced_count != 0) h.fail("force-ends while the controller reads");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_global_limit: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_global_limit_tb test_rt_global_limit ();
