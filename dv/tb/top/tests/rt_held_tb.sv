// Read stream held off during back-to-back reads

module rt_held_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_held");
    if (active) rt.active = 1'b1;
  end

  localparam int HOLD_PERIOD = 1 << 30;

  string run_dir = "";
  int held_words = 0;

  // Keep TREADY low until the run's word held_words has been driven
  task automatic hold_stream();
    int total;
    while (h.adc_words.size() == 0) @(negedge h.clk);
    total = h.adc_words.size();
    while (h.adc_words.size() > total - held_words) @(negedge h.clk);
    h.rs_ready_mode = 0;
    h.note($sformatf("rt_held: read stream released after %0d words", held_words));
  endtask

  initial begin
    int forced;
    wait (active);
    if (!$value$plusargs("held=%d", held_words)) h.fail("missing +held=<words>");
    model.start_run(300000, run_dir);

    h.rs_ready_period = HOLD_PERIOD;
    h.rs_ready_mode = 2;
    fork
      model.play_run();
      hold_stream();
      model.check_records("rt_held", 120000);
    join
    model.read_forced();

    // The model's force-ends, and the sectors it keeps, must match
    forced = 0;
    foreach (model.sectors[i]) forced += model.sectors[i].status == model.STATUS_FORCED;
    h.note($sformatf(
           "rt_held: %0d sectors, force-ends %0d (model %0d), delivered OK %0d (model %0d), status mismatches %0d, field mismatches %0d",
           model.sectors.size(), model.forced_count, forced, model.delivered_ok, model.model_ok,
           model.status_mismatches, model.field_mismatches));
    if (forced == 0) h.fail("the model ends no sector, so the run shows nothing");
    if (model.forced_count != forced) h.fail("the FORCED count differs from the model");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_held: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_held_tb test_rt_held ();
